// Reset, grant and field tests

//--------------------------------------------------------------------------
// Reset in the first cycle
//--------------------------------------------------------------------------

typedef struct {
  int inst;
  int phase;
  bit mask_ready;
  bit waiting;
  int hold;
} reset_cut_t;

// Start one instance with traffic and an interrupt pending
task automatic reset_cut_start(int inst, int first_round);
  bit err;
  regs_layout(inst);
  regs_traffic_on[inst] = 1;
  regs_start(inst, first_round, 8'h60 + first_round % 64, 30);
  regs_set(inst, RegAddrIrqEnable, RegIrqMask);
  push_raw(inst, 64'hF000_0000_0000_0000, err);
  if (!err) regs_fail("a push of opcode 15 was accepted");
endtask

// Wait at falling edges until a condition of the outputs holds
task automatic reset_cut_wait(int inst, reset_cut_t cut, output bit found);
  longint limit = cycle + 20 * RoundCycles;
  found = 0;
  while (cycle < limit) begin
    int phase;
    @(negedge clk);
    phase = regs_phase(inst, cycle);
    if (cut.waiting) begin
      if (iss_tvalid[inst] === 1'b1 && ev_tvalid[inst] === 1'b1 && irq[inst] === 1'b1) found = 1;
    end else if (phase >= cut.phase && phase <= 47 && mask_tvalid[inst] === 1'b1
                 && irq[inst] === 1'b1)
      found = 1;
    if (found) return;
  end
endtask

// Offer the record of a reset cycle or of the release cycle
task automatic reset_cut_record(int inst);
  if (inst == 0) dec_a.send_record(correction(200, 1'b1, 1'b0, 1'b0, 1'b0, 0));
  else dec_b.send_record(correction(200, 1'b1, 1'b0, 1'b0, 1'b0, 0));
endtask

// Hold or release the sinks of one instance
task automatic reset_cut_stall(int inst, bit mask, bit issue, bit events);
  if (inst == 0) begin
    seq_a.stall_mask(mask);
    seq_a.stall_issue(issue);
    dec_a.stall_events(events);
  end else begin
    seq_b.stall_mask(mask);
    seq_b.stall_issue(issue);
    dec_b.stall_events(events);
  end
endtask

// Drive rst_n low in one cycle of traffic, then use every input port in the
// first cycle after reset
task automatic reset_cut_trial(reset_cut_t cut, int first_round);
  int inst = cut.inst;
  longint low_cycle;
  longint release_cycle;
  longint ended;
  logic [31:0] data;
  logic err;
  bit found;

  reset_cut_start(inst, first_round);
  reset_cut_stall(inst, 1'b0, cut.waiting, 1'b0);
  regs_feed(inst, cut.waiting ? 4 : 2);

  // Bring the outputs into the state of the trial
  if (cut.waiting) begin
    regs_note("waiting for an issue beat held by the sequencer");
    while (iss_tvalid[inst] !== 1'b1) begin
      regs_feed(inst, 1);
      if (regs_now_index(inst) > 40) break;
    end
    regs_traffic_stop(inst);
    reset_cut_stall(inst, 1'b0, 1'b1, 1'b1);
  end else begin
    regs_traffic_stop(inst);
    regs_wait_phase(inst, regs_now_index(inst) + 1, 0);
    reset_cut_stall(inst, !cut.mask_ready, 1'b0, 1'b0);
  end
  reset_cut_wait(inst, cut, found);
  if (!found) begin
    regs_fail($sformatf("instance %s never reached the state of the trial", regs_inst_name(inst)));
    return;
  end

  // The record is presented in the cycle in which rst_n falls
  if (cut.waiting) begin
    @(posedge clk);
    reset_cut_record(inst);
    @(negedge clk);
  end
  regs_note($sformatf(
            "instance %s: rst_n low for %0d cycles from phase %0d, %s",
            regs_inst_name(
                inst
            ),
            cut.hold,
            regs_phase(
                inst, cycle
            ),
            cut.waiting ? "with a record, an issue and an event beat waiting" :
            cut.mask_ready ? "mask frame in progress, mask_tready high" :
            "mask frame in progress, mask_tready low"
            ));
  low_cycle = cycle;
  regs_quiet_from[inst] = low_cycle;
  regs_quiet_to[inst] = low_cycle + cut.hold;
  regs_quiet_checked[inst] = 0;
  for (int lane = 0; lane < NumReadoutLanes; lane++) regs_lane_taken[inst][lane] = -1;
  regs_record_taken[inst] = -1;
  if (inst == 0) rst_n_a = 1'b0;
  else rst_n_b = 1'b0;
  repeat (cut.hold) @(negedge clk);
  release_cycle = cycle;
  if (inst == 0) rst_n_a = 1'b1;
  else rst_n_b = 1'b1;
  reset_cut_stall(inst, 1'b0, 1'b0, 1'b0);

  // Every input port in the first cycle after reset
  regs_raw_setup(inst, 0, RegAddrId, 0);
  if (!cut.waiting) reset_cut_record(inst);
  for (int lane = 0; lane < NumReadoutLanes; lane++)
  fork
    automatic int side = inst;
    automatic int lane_index = lane;
    automatic longint at_cycle = release_cycle + 1;
    regs_beat_at(side, lane_index, readout_beat(lane_index, lane_index, 16'hC0DE), at_cycle);
  join_none
  if (inst == 0) neighbor_w.send_at(control_beat(5, 0, 1'b0, 0), release_cycle + 1);
  else neighbor_e.send_at(control_beat(5, 0, 1'b0, 0), release_cycle + 1);
  @(negedge clk);
  regs_raw_enable(inst);
  regs_raw_finish(inst, ended, data, err);
  if (ended != release_cycle + 1 || err !== 1'b0 || data !== 32'h4C53_0001)
    regs_fail($sformatf(
              "read of ID set up as reset ends ended in cycle %0d with pslverr %b and 0x%08h, expected cycle %0d",
              ended,
              err,
              data,
              release_cycle + 1
              ));
  if (inst == 0) dec_a.wait_records();
  else dec_b.wait_records();
  if (inst == 0) lanes_a.wait_idle();
  else lanes_b.wait_idle();
  wait_cycles(4);

  if (regs_quiet_checked[inst] != cut.hold + 1)
    regs_fail($sformatf(
              "%0d quiet cycles checked, expected %0d", regs_quiet_checked[inst], cut.hold + 1));
  for (int lane = 0; lane < NumReadoutLanes; lane++)
    if (regs_lane_taken[inst][lane] != release_cycle + 1)
      regs_fail($sformatf(
                "lane %0d beat was taken in cycle %0d, expected %0d",
                lane,
                regs_lane_taken[inst][lane],
                release_cycle + 1
                ));
  if (regs_record_taken[inst] != release_cycle + 1)
    regs_fail(
        $sformatf(
        "record was taken in cycle %0d, expected %0d", regs_record_taken[inst], release_cycle + 1));
  regs_expect(inst, RegAddrCntBeatTag, 32'd4, 32'hFFFF_FFFF, "beats taken after reset");
  regs_expect(inst, RegAddrCntDecoderErr, 32'd1, 32'hFFFF_FFFF, "record taken after reset");
  regs_expect(inst, RegAddrCntLinkErr, 32'd1, 32'hFFFF_FFFF, "malformed beat after reset");
  regs_expect(inst, RegAddrIrqStatus, 32'((1 << IrqDecoder) | (1 << IrqLink)), 32'hFFFF_FFFF,
              "IRQ_STATUS after reset");
  regs_quiet_from[inst] = -1;
  regs_quiet_to[inst]   = -1;
endtask

task automatic reset_first_cycle_test();
  reset_cut_t cuts[$];
  fork
    reset_a(4);
    reset_b(4);
  join
  for (int inst = 0; inst < 2; inst++) begin
    fork
      automatic int side = inst;
      regs_port_monitor(side);
    join_none
    regs_next_id[inst] = 1;
  end

  // Mask frame in progress with mask_tready high and low, and the three
  // waiting streams
  cuts.push_back('{inst: 0, phase: 1, mask_ready: 1, waiting: 0, hold: 1});
  cuts.push_back('{inst: 1, phase: 4, mask_ready: 1, waiting: 0, hold: 3});
  cuts.push_back('{inst: 0, phase: 9, mask_ready: 1, waiting: 0, hold: 2});
  cuts.push_back('{inst: 1, phase: 16, mask_ready: 1, waiting: 0, hold: 1});
  cuts.push_back('{inst: 0, phase: 2, mask_ready: 0, waiting: 0, hold: 1});
  cuts.push_back('{inst: 1, phase: 12, mask_ready: 0, waiting: 0, hold: 5});
  cuts.push_back('{inst: 0, phase: 0, mask_ready: 1, waiting: 1, hold: 1});
  cuts.push_back('{inst: 1, phase: 0, mask_ready: 1, waiting: 1, hold: 4});
  foreach (cuts[index]) reset_cut_trial(cuts[index], 300 + 50 * index);
endtask

//--------------------------------------------------------------------------
// Fields that an opcode does not list
//--------------------------------------------------------------------------

// Set each field to a random value that is not zero
function automatic logic [63:0] fill_fields(int side, logic [63:0] word, int high[$], int low[$]);
  foreach (high[i]) begin
    int width = high[i] - low[i] + 1;
    logic [63:0] value = rng_draw64(side) & ((64'd1 << width) - 1);
    if (value == 0) value = 1;
    for (int b = 0; b < width; b++) word[low[i]+b] = value[b];
  end
  return word;
endfunction

function automatic logic [63:0] noisy_measure(int side, int patch, int basis, int ctx, int id,
                                              logic [1:0] pauli, int role);
  logic [63:0] word;
  word = fill_fields(
      side,
      instr_measure(
          patch, basis, ctx, id, patch, pauli
      ),
      '{56, 36, 35, 32, 15},
      '{54, 36, 34, 16, 0}
  );
  word[38:37] = 2'(role);
  return word;
endfunction

function automatic logic [63:0] noisy_local(int side, logic [63:0] word);
  return fill_fields(side, word, '{36, 35, 33, 32, 15}, '{36, 34, 33, 16, 0});
endfunction

function automatic logic [63:0] noisy_rotate(int side, int patch, int id, int role);
  logic [63:0] word;
  word = fill_fields(
      side,
      instr_rotate(
          patch
      ),
      '{56, 53, 43, 40, 36, 35, 33, 32, 15},
      '{54, 52, 41, 39, 36, 34, 33, 16, 0}
  );
  word[51:44] = 8'(id);
  word[38:37] = 2'(role);
  return word;
endfunction

function automatic logic [63:0] noisy_idle(int side, int patch, int count, int id, int role);
  logic [63:0] word;
  word = fill_fields(
      side,
      instr_idle(
          patch, count
      ),
      '{56, 53, 43, 40, 36, 35, 33, 32},
      '{54, 52, 41, 39, 36, 34, 33, 16}
  );
  word[51:44] = 8'(id);
  word[38:37] = 2'(role);
  return word;
endfunction

function automatic logic [63:0] noisy_gate(int side, int patch, int id0, int id1, int condition,
                                           int gate, int tag);
  return fill_fields(side, instr_cond_gate(patch, id0, id1, condition, gate, tag), '{56, 53, 27},
                     '{54, 52, 8});
endfunction

function automatic logic [63:0] noisy_pauli(int side, int patch, int id0, int id1, int condition,
                                            logic [1:0] pauli, int tag);
  return fill_fields(
      side,
      instr_cond_pauli(
          patch, id0, id1, condition, pauli, tag
      ),
      '{56, 53, 31, 27},
      '{54, 52, 30, 8}
  );
endfunction

function automatic logic [63:0] noisy_owner(int side, int opcode, int patch, int ctx, int id,
                                            int tag, logic [1:0] pauli);
  return fill_fields(
      side,
      instr_cross(
          opcode, patch, ctx, id, RoleOwner, link_to(side), tag, pauli
      ),
      '{56, 33, 32, 15},
      '{54, 33, 16, 0}
  );
endfunction

// The partner's ID names an operation in flight on its own block
function automatic logic [63:0] noisy_partner(int side, int opcode, int patch, int ctx, int busy_id,
                                              int tag);
  logic [63:0] word;
  word = fill_fields(
      side,
      instr_cross(
          opcode, patch, ctx, busy_id, RolePartner, link_to(side), tag, PauliI
      ),
      '{56, 43, 40, 33, 32, 15},
      '{54, 41, 39, 33, 16, 0}
  );
  word[51:44] = 8'(busy_id);
  return word;
endfunction

task automatic fields_measure(input int side, input int patch, input int basis, input int ctx,
                              input int id, input logic [1:0] pauli, input int role);
  logic [63:0] word;
  word = noisy_measure(side, patch, basis, ctx, id, pauli, role);
  $display("%s: block %0d pushes measure ID %0d as %016h", test_name, side, id, word);
  push(side, word);
  intend(side, id, 1'(draw(side, 2)), draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1 + draw(
         side, 3), 1);
endtask

task automatic fields_merge(input int side, input int kind, input int a, input int b, input int ctx,
                            input int id);
  push(side, noisy_local(side, instr_merge(kind, a, b, ctx, id, a, PauliX)));
  push(side, noisy_local(side, instr_split(a, b, ctx, id + 1, b, PauliZ)));
  intend_random(side, id, merge_rounds(side, a, b));
  intend_random(side, id + 1, 1);
endtask

// Every listed operation, with each field that its opcode does not list set
// to a value that is not zero, runs and commits as with the field at zero.
// Measure ID 64 has role 2, the case of the partner's role.
task automatic unlisted_fields_test();
  int rounds;
  prepare_blocks(0);
  rounds = dist_of[0][0] > dist_of[1][1] ? dist_of[0][0] : dist_of[1][1];

  // Local operations on dut_a
  fields_measure(0, 4, 0, 2, 64, PauliZ, RolePartner);
  fields_measure(0, 5, 1, 3, 65, PauliX, RoleOwner);
  fields_measure(0, 6, 0, 0, 66, PauliY, 3);
  fields_merge(0, OpMergeZz, 0, 1, 0, 80);
  fields_merge(0, OpMergeXx, 2, 3, 1, 82);
  push(0, noisy_rotate(0, 4, 64, RolePartner));
  push(0, noisy_idle(0, 5, 2, 65, RolePartner));
  push(0, noisy_rotate(0, 6, 255, 3));
  push(0, noisy_gate(0, 7, 64, 0, CondIf1, 5, 8'h31));
  push(0, noisy_gate(0, 7, 65, 250, CondIf0, 6, 8'h32));
  push(0, noisy_gate(0, 7, 251, 252, CondAlways, 7, 8'h33));
  push(0, noisy_pauli(0, 4, 66, 0, CondIf0, PauliY, 8'h34));
  push(0, noisy_pauli(0, 0, 80, 81, CondXor1, PauliX, 8'h35));
  fields_measure(0, 7, 1, 3, 67, PauliZ, RolePartner);

  // A merge across the boundary, owned by dut_a, whose partner names an ID
  // that dut_b has in flight
  fields_measure(1, 4, 0, 2, 72, PauliZ, RolePartner);
  push(0, noisy_owner(0, OpMergeZz, 0, 0, 90, 0, PauliX));
  push(0, noisy_owner(0, OpSplit, 0, 0, 91, 0, PauliZ));
  intend_cross(0, 90, 1'b1, 1 + draw(0, 3), rounds, 1, 0);
  intend_cross(0, 91, 1'(draw(0, 2)), 1 + draw(0, 3), 1, 1, 0);
  push(1, noisy_partner(1, OpMergeZz, 1, 0, 72, 0));
  push(1, noisy_partner(1, OpSplit, 1, 0, 72, 0));
  watch_seam(1, 0, 0);
  run_blocks();
  fork
    settle(0, 90);
    settle(1, 90);
  join

  // The IDs are free again
  $display("%s: pushing measures with the partner's role on the same IDs again", test_name);
  fields_measure(0, 4, 1, 2, 64, PauliX, RolePartner);
  fields_measure(1, 4, 1, 2, 72, PauliX, RolePartner);

  // Let the reference model take both pushes before the settle checks
  wait_cycles(8);
  fork
    settle(0, 30);
    settle(1, 30);
  join
endtask

//--------------------------------------------------------------------------
// Linked requests for a context that frees in the phase-0 cycle
//--------------------------------------------------------------------------

// Local merge of patches 2 and 3 on a context, with its split
task automatic late_local_merge(input int side, input int ctx, input int id);
  push(side, instr_merge(OpMergeZz, 2, 3, ctx, id, 2, PauliX));
  push(side, instr_split(2, 3, ctx, id + 1, 3, PauliZ));
  intend_random(side, id, merge_rounds(side, 2, 3));
  intend_random(side, id + 1, 1);
endtask

// Wait for the mask frame that shows a patch's split from a round on
task automatic late_wait_split(input int side, input int patch, input int from_number,
                               output int split_round);
  longint limit;
  limit = cycle + 20 * RoundCycles;
  split_round = first_action(side, patch, ActSplit, from_number);
  while (split_round < 0 && cycle < limit) begin
    wait_cycles(8);
    split_round = first_action(side, patch, ActSplit, from_number);
  end
  if (split_round < 0) fail($sformatf("block %0d never split patch %0d", side, patch));
endtask

// The control beat of a tag must leave in phase 1 of a round, and none before
task automatic late_expect_beat(input int side, input int kind, input int tag, input int number,
                                input string what);
  longint seen, due;
  due = cycle_at(side, number, 1);
  wait_wire(side, kind, tag, 0, 6, what, seen);
  if (seen < 0) return;
  link_note($sformatf(
            "%s left in phase %0d of round %0d, expected in phase 1 of round %0d",
            what,
            phase_at(
                side, seen
            ),
            number_at(
                side, seen
            ),
            number
            ));
  if (seen != due)
    fail($sformatf(
         "%s left in cycle %0d, phase %0d of round %0d, expected cycle %0d",
         what,
         seen,
         phase_at(
             side, seen
         ),
         number_at(
             side, seen
         ),
         due
         ));
endtask

// DEADLINE 60. dut_b's partner merge on context 1 heads its queue on a free
// patch while a local split on that context closes in phase 63, so it
// reserves the context at the next phase 0 and sends READY in phase 1.
task automatic link_late_partner_ready_test();
  int split_round;
  link_start(60, 60, 16);
  late_local_merge(1, 1, 50);
  push_cross(1, OpMergeZz, 0, 1, 250, RolePartner, 0);
  push_cross(1, OpSplit, 0, 1, 251, RolePartner, 0);
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
  late_wait_split(1, 2, LinkStartRound, split_round);
  if (split_round < 0) return;
  link_note($sformatf(
            "the local split on context 1 of dut_b runs in round %0d and closes in phase 63 of round %0d",
            split_round,
            split_round + 1
            ));
  late_expect_beat(1, KindReady, 0, split_round + 2, "READY of dut_b");
  expect_commit(0, 1, 0, 20, "merge across the link");
  expect_commit(0, 2, 0, 20, "its split");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

// DEADLINE 60. dut_a's owner merge on context 1 has the partner's READY
// latched while a local split on that context closes in phase 63, so it is
// granted at the next phase 0 and sends GO in phase 1.
task automatic link_late_owner_go_test();
  int split_round;
  link_start(60, 60, 16);
  late_local_merge(0, 1, 50);
  push_cross(0, OpMergeZz, 0, 1, 1, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 1, 2, RoleOwner, 0);
  push_cross(1, OpMergeZz, 0, 0, 250, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 251, RolePartner, 0);
  late_wait_split(0, 2, LinkStartRound, split_round);
  if (split_round < 0) return;
  link_note($sformatf(
            "the local split on context 1 of dut_a runs in round %0d and closes in phase 63 of round %0d",
            split_round,
            split_round + 1
            ));
  late_expect_beat(0, KindGo, 0, split_round + 2, "GO of dut_a");
  expect_commit(0, 1, 0, 20, "merge across the link");
  expect_commit(0, 2, 0, 20, "its split");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

// DEADLINE 57. dut_b's seam of the split round of tag 0 has no readout, so
// that round closes on dut_b at phase 60 and its erased report is decoded in
// phase 63. dut_a settles the round and frees context 1 at the edge that
// ends phase 63. The owner merge of tag 1 on context 1, with its READY
// latched, is granted at the next phase 0 and sends GO in phase 1.
task automatic link_settle_phase63_go_test();
  readout_hook_t hook;
  int split_round;
  link_start(57, 57, 16);
  push_cross(0, OpMergeZz, 0, 1, 1, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 1, 2, RoleOwner, 0);
  push_cross(0, OpMergeZz, 2, 1, 3, RoleOwner, 1);
  push_cross(0, OpSplit, 2, 1, 4, RoleOwner, 1);
  push_cross(1, OpMergeZz, 0, 0, 250, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 251, RolePartner, 0);
  push_cross(1, OpMergeZz, 2, 2, 252, RolePartner, 1);
  push_cross(1, OpSplit, 2, 2, 253, RolePartner, 1);
  late_wait_split(0, 0, LinkStartRound, split_round);
  if (split_round < 0) return;
  hook = '{skip: slot_words(seam_slots(0)), late: '0, at_edge: '0, late_phase: 0};
  hooks[1][index_of(1, split_round)] = hook;
  link_note($sformatf(
            "the split of tag 0 runs in round %0d, and its report is due in phase 63 of round %0d",
            split_round,
            split_round + 1
            ));
  late_expect_beat(0, KindGo, 1, split_round + 2, "GO of tag 1");
  expect_commit(0, 1, 0, 20, "merge of tag 0");
  expect_commit(0, 2, 1, 20, "split of tag 0, whose partner seam was erased");
  expect_commit(0, 3, 0, 20, "merge of tag 1");
  expect_commit(0, 4, 0, 20, "split of tag 1");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

`LSC_TEST("reset_first_cycle", begin regs_begin("reset_first_cycle"); reset_first_cycle_test(); end)
`LSC_TEST("unlisted_fields", unlisted_fields_test();)
`LSC_TEST("link_late_partner_ready", link_late_partner_ready_test();)
`LSC_TEST("link_late_owner_go", link_late_owner_go_test();)
`LSC_TEST("link_settle_phase63_go", link_settle_phase63_go_test();)
`LSC_TEST("random_rounds_d60", begin random_deadline = 60; test_random(1000); end)
`LSC_TEST("random_cross_d60", begin random_deadline = 60; test_random_cross(1500); end)
