// Neighbor link tests

import lsc_link_pkg::*;

localparam int LinkStartRound = 100;

typedef struct {
  int id;
  int patch;
  bit split;
  int from_frame;
  bit done;
} cross_op_t;

// Beats on the wire between the blocks, 0 from dut_a to dut_b and 1 back
logic [31:0] wire_beats[2][$];
longint wire_cycles[2][$];
bit wire_logging;

cross_op_t cross_ops[NumBlocks][$];
bit link_traffic_on[NumBlocks];
int link_timeout_of[NumBlocks];
int link_session[NumBlocks];

task automatic link_note(input string text);
  $display("%s: cycle %0d: %s", test_name, cycle, text);
endtask

//--------------------------------------------------------------------------
// Cadence
//--------------------------------------------------------------------------

function automatic longint round_now(int side);
  return model[side].round_index_of(cycle);
endfunction

function automatic int number_of(int side, longint index);
  return model[side].round_number(index);
endfunction

function automatic longint index_of(int side, int number);
  return longint'((number - model[side].start_round) & 16'hFFFF);
endfunction

// Cycle of a phase of a round number, phases past 63 run into the next round
function automatic longint cycle_at(int side, int number, int phase);
  return model[side].phase0_cycle + index_of(side, number) * RoundCycles + phase;
endfunction

function automatic int number_at(int side, longint at_cycle);
  return number_of(side, model[side].round_index_of(at_cycle));
endfunction

function automatic int phase_at(int side, longint at_cycle);
  return model[side].phase_of(at_cycle);
endfunction

task automatic wait_cycle(input longint at_cycle);
  while (cycle < at_cycle) @(posedge clk);
endtask

task automatic wait_number(input int side, input int number, input int phase);
  wait_cycle(cycle_at(side, number, phase));
endtask

//--------------------------------------------------------------------------
// Wire log between the blocks
//--------------------------------------------------------------------------

task automatic take_wire(input int direction, input logic [31:0] beat);
  link_beat_t d;
  d = decode_beat(beat);
  wire_beats[direction].push_back(beat);
  wire_cycles[direction].push_back(cycle);
  link_note($sformatf("%s sent %s", direction == 0 ? "dut_a" : "dut_b", beat_text(beat)));
  if (!d.well_formed)
    fail($sformatf(
         "%s sent the malformed beat %08h: %s", direction == 0 ? "dut_a" : "dut_b", beat, d.problem
         ));
endtask

task automatic log_wire();
  if (wire_logging) return;
  wire_logging = 1'b1;
  fork
    forever begin
      @(posedge clk);
      if (east_tx_valid[0] === 1'b1) take_wire(0, east_tx_data[0]);
      if (west_tx_valid[1] === 1'b1) take_wire(1, west_tx_data[1]);
    end
  join_none
endtask

function automatic bit beat_is(logic [31:0] beat, int kind, int tag);
  link_beat_t d;
  d = decode_beat(beat);
  if (kind < 0) return !d.control && (tag < 0 || d.reports[tag].valid);
  return d.control && d.kind == kind && (tag < 0 || kind == KindHello || d.tag == tag);
endfunction

function automatic int wire_find(int direction, int kind, int tag, longint from_cycle);
  for (int i = 0; i < wire_beats[direction].size(); i++)
  if (wire_cycles[direction][i] >= from_cycle && beat_is(wire_beats[direction][i], kind, tag))
    return i;
  return -1;
endfunction

function automatic int wire_count(int direction, int kind, int tag, longint from_cycle,
                                  longint to_cycle);
  int n;
  n = 0;
  for (int i = 0; i < wire_beats[direction].size(); i++)
  if (wire_cycles[direction][i] >= from_cycle && wire_cycles[direction][i] <= to_cycle && beat_is(
          wire_beats[direction][i], kind, tag
      ))
    n++;
  return n;
endfunction

// Wait for a beat and give its cycle, or -1 after the given rounds
task automatic wait_wire(input int direction, input int kind, input int tag,
                         input longint from_cycle, input int rounds, input string what,
                         output longint at_cycle);
  int index;
  longint limit;
  limit = cycle + rounds * RoundCycles;
  index = wire_find(direction, kind, tag, from_cycle);
  while (index < 0 && cycle < limit) begin
    @(negedge clk);
    index = wire_find(direction, kind, tag, from_cycle);
  end
  at_cycle = index < 0 ? -1 : wire_cycles[direction][index];
  if (index < 0) fail($sformatf("no %s within %0d rounds", what, rounds));
  else link_note($sformatf("%s seen in cycle %0d", what, at_cycle));
endtask

//--------------------------------------------------------------------------
// Traffic
//--------------------------------------------------------------------------

// Words that a mask frame seen at the sequencer port expects
function automatic logic [NumWords-1:0] frame_words(int side, int number);
  int index;
  index = mask_frame_of(side, number);
  if (index < 0) return '0;
  return slot_words(mask_slots(side, index));
endfunction

// Readout of one round. Every word that the block's own mask expects is sent,
// because the reference model may not plan the seam of a cross-instance merge.
task automatic link_send_readout(input int side, input longint index);
  round_plan_t plan;
  logic [NumSlots-1:0] data;
  logic [15:0] results[NumWords];
  logic [NumWords-1:0] expected;
  readout_hook_t hook;
  logic [63:0] bulk;
  int tag;
  longint first_cycle;
  model[side].plan_of(index, plan);
  expected = plan.expected | frame_words(side, number_of(side, index));
  if (expected == 0) return;
  for (int w = 0; w < NumWords; w++) data[16*w+:16] = 16'(rng_next(rng[side]));

  // Realize the outcome of every local operation in its parity round
  for (int c = 0; c < NumContexts; c++) begin
    int id;
    id = plan.parity_id[c];
    if (id < 0 || !intents[side][id].valid || intents[side][id].realized) continue;
    if ((^(data & plan.context_mask[c])) != intents[side][id].outcome)
      data = flip_one(side, data, plan.context_mask[c]);
    for (int f = 0; f < intents[side][id].flips; f++)
    data = flip_one(side, data, plan.context_mask[c]);
    intents[side][id].realized = 1'b1;
  end
  for (int w = 0; w < NumWords; w++) results[w] = data[16*w+:16];

  hook = '{skip: '0, late: '0, at_edge: '0, late_phase: 0};
  if (hooks[side].exists(index)) hook = hooks[side][index];
  tag  = number_of(side, index) & 255;
  bulk = expected & ~hook.skip & ~hook.late & ~hook.at_edge;
  send_words(side, tag, bulk, results);

  // Place held-back words at the deadline edge or later
  first_cycle = model[side].phase0_cycle + (index + 1) * RoundCycles;
  for (int w = 0, lane = 0; w < NumWords; w++)
    if ((hook.at_edge[w] || hook.late[w]) && expected[w]) begin
      queue_beat_at(
          side, lane, readout_beat(tag, w, results[w]),
          first_cycle + model[side].deadline_active + (hook.at_edge[w] ? -1 : hook.late_phase));
      lane = (lane + 1) % NumReadoutLanes;
    end
  wait_lanes(side);
endtask

// Restart from round 2 of every new cadence, and keep still while stopped
task automatic link_readout_driver(input int side);
  longint sent, cadence;
  sent = 0;
  cadence = -1;
  forever begin
    longint k;
    @(negedge clk);
    if (!model[side].started || !link_traffic_on[side]) continue;
    if (model[side].phase0_cycle != cadence) begin
      cadence = model[side].phase0_cycle;
      sent = 0;
    end
    k = model[side].round_index_of(cycle);
    if (k < 2 || k - 1 <= sent || model[side].phase_of(cycle) != 1) continue;
    sent = k - 1;
    link_send_readout(side, k - 1);
  end
endtask

// A cross-instance operation takes its final record in mid-round of its
// first round, once the mask frame shows it started. Each start of a merge or
// split on a patch serves the oldest operation waiting for it.
int record_frame_used[NumBlocks][NumPatches][2];

task automatic cross_record_sender(input int side);
  for (int p = 0; p < NumPatches; p++) record_frame_used[side][p] = '{-1, -1};
  forever begin
    int phase, number, index;
    @(negedge clk);
    if (!model[side].started || cycle < model[side].phase0_cycle) continue;
    phase = phase_at(side, cycle);
    if (phase < 10 || phase > 40) continue;
    number = number_at(side, cycle);
    index  = mask_frame_of(side, number);
    if (index < 0) continue;
    for (int i = 0; i < cross_ops[side].size(); i++) begin
      int action, patch, kind, previous;
      if (cross_ops[side][i].done || index < cross_ops[side][i].from_frame) continue;
      patch = cross_ops[side][i].patch;
      kind  = cross_ops[side][i].split;
      if (record_frame_used[side][patch][kind] >= index) continue;
      action = action_in(side, index, patch);
      if (kind ? action != ActSplit : action != ActMergeZz) continue;
      previous = mask_frame_of(side, number - 1);
      if (!kind && previous >= 0 && action_in(side, previous, patch) == ActMergeZz) continue;
      record_frame_used[side][patch][kind] = index;
      queue_record(side, correction(cross_ops[side][i].id, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]
                   ));
      cross_ops[side][i].done = 1'b1;
      link_note($sformatf(
                "block %0d: final record of cross-instance ID %0d sent", side, cross_ops[side][i].id
                ));
    end
  end
endtask

function automatic void add_cross_op(int side, int id, int patch, bit split);
  cross_op_t op;
  op.id = id;
  op.patch = patch;
  op.split = split;
  op.from_frame = mask_frame_count(side);
  op.done = 1'b0;
  cross_ops[side].push_back(op);
endfunction

function automatic void forget_cross_ops(int side);
  for (int i = 0; i < cross_ops[side].size(); i++) cross_ops[side][i].done = 1'b1;
endfunction

task automatic link_traffic(input int side);
  link_traffic_on[side] = 1'b1;
  fork
    link_readout_driver(side);
    decoder_model(side);
    record_sender(side);
    cross_record_sender(side);
  join_none
endtask

//--------------------------------------------------------------------------
// Setup
//--------------------------------------------------------------------------

task automatic link_configure(input int side, input int start_round, input int deadline,
                              input int timeout);
  link_session[side]++;
  configure(side, start_round, deadline, 8'h40 + 8'(16 * side) + 8'(link_session[side]));
  standard_layout(side);
  write_reg(side, RegLinkTimeout, 32'(timeout));
  link_timeout_of[side] = timeout;
endtask

task automatic set_neighbor_cadence();
  neighbor_w.set_cadence(model[0].phase0_cycle, deadline_of[0]);
  neighbor_e.set_cadence(model[1].phase0_cycle, deadline_of[1]);
endtask

// Both blocks on one pulse, with the same round numbers
task automatic link_start(input int deadline_a = 48, input int deadline_b = 48,
                          input int timeout = 16);
  link_configure(0, LinkStartRound, deadline_a, timeout);
  link_configure(1, LinkStartRound, deadline_b, timeout);
  for (int side = 0; side < NumBlocks; side++) begin
    set_pressure(side, 0);
    link_traffic(side);
  end
  log_wire();
  start_blocks();
  set_neighbor_cadence();
endtask

// Start one block again beside the other, on the other's round numbers
task automatic link_restart(input int side, input int deadline, input int timeout);
  int other, number;
  other = 1 - side;
  link_note($sformatf("restarting block %0d", side));
  forget_cross_ops(side);
  pending_records[side].delete();
  for (int id = 0; id < NumIds; id++) intents[side][id].valid = 1'b0;
  link_configure(side, 0, deadline, timeout);
  while (!(timebase.phase >= 4 && timebase.phase <= 40)) @(negedge clk);
  number = number_of(other, round_now(other) + 1);
  write_reg(side, RegStartRound, 32'(number));
  write_reg(side, RegCtrl, {16'h0, 8'(session_of[side]), 8'h03});
  while (!model[side].started) @(posedge clk);
  while (cycle < model[side].phase0_cycle) @(posedge clk);
  if ((model[side].phase0_cycle - model[other].phase0_cycle) % RoundCycles != 0)
    fail($sformatf("block %0d restarted out of phase with block %0d", side, other));
  if (number_of(side, 0) != number_at(other, cycle))
    fail($sformatf(
         "block %0d restarted at round %0d while block %0d runs round %0d",
         side,
         number_of(
             side, 0
         ),
         other,
         number_at(
             other, cycle
         )
         ));
  link_note($sformatf("block %0d runs again from round %0d", side, number_of(side, 0)));
  link_traffic_on[side] = 1'b1;
  set_neighbor_cadence();
endtask

// Hold a reset over a window of cycles: low at the edge that ends the first
// cycle, high from the edge that ends the release cycle on
task automatic reset_window(input int side, input longint low_cycle, input longint release_cycle);
  while (cycle < low_cycle) @(negedge clk);
  link_note($sformatf("block %0d enters reset", side));
  link_traffic_on[side] = 1'b0;
  forget_cross_ops(side);
  if (side == 0) rst_n_a = 1'b0;
  else rst_n_b = 1'b0;
  while (cycle < release_cycle) @(negedge clk);
  if (side == 0) rst_n_a = 1'b1;
  else rst_n_b = 1'b1;
  link_note($sformatf(
            "block %0d leaves reset, cycle %0d is its first cycle after reset", side, cycle));
endtask

//--------------------------------------------------------------------------
// Pairings
//--------------------------------------------------------------------------

function automatic int link_of(int side);
  return side == 0 ? LinkEast : LinkWest;
endfunction

task automatic push_cross(input int side, input int opcode, input int patch, input int ctx,
                          input int id, input int role, input int tag);
  push(side, instr_cross(
       opcode, patch, ctx, id, role, link_of(side), tag, opcode == OpSplit ? PauliZ : PauliX));
  if (role == RoleOwner) add_cross_op(side, id, patch, opcode == OpSplit);
endtask

// A merge and its split on both ends of the link between the blocks
task automatic push_pair(input int owner, input int tag, input int owner_patch, input int owner_ctx,
                         input int partner_patch, input int partner_ctx, input int merge_id,
                         input int partner_id, input bit with_split = 1'b1);
  int partner;
  partner = 1 - owner;
  link_note($sformatf(
            "pushing merge %0d on tag %0d, owner block %0d patch %0d, partner patch %0d",
            merge_id,
            tag,
            owner,
            owner_patch,
            partner_patch
            ));
  push_cross(owner, OpMergeZz, owner_patch, owner_ctx, merge_id, RoleOwner, tag);
  if (with_split) push_cross(owner, OpSplit, owner_patch, owner_ctx, merge_id + 1, RoleOwner, tag);
  push_cross(partner, OpMergeZz, partner_patch, partner_ctx, partner_id, RolePartner, tag);
  push_cross(partner, OpSplit, partner_patch, partner_ctx, partner_id + 1, RolePartner, tag);
endtask

//--------------------------------------------------------------------------
// Checks
//--------------------------------------------------------------------------

task automatic read_outcome(input int side, input int id, output logic [31:0] data);
  read_reg(side, RegOutcome + 12'(4 * id), data);
endtask

// Wait for a commit. Unreliable of -1 takes either value.
task automatic expect_commit(input int side, input int id, input int unreliable, input int rounds,
                             input string what);
  logic [31:0] data;
  longint limit;
  limit = cycle + rounds * RoundCycles;
  read_outcome(side, id, data);
  while (data[1] !== 1'b1 && cycle < limit) begin
    wait_cycles(24);
    read_outcome(side, id, data);
  end
  for (int i = 0; i < cross_ops[side].size(); i++)
    if (cross_ops[side][i].id == id) cross_ops[side][i].done = 1'b1;
  if (data[1] !== 1'b1) begin
    fail($sformatf("block %0d: %s, ID %0d, not committed within %0d rounds", side, what, id, rounds
         ));

    // Look on for a late commit, to tell late from never
    limit = cycle + 16 * RoundCycles;
    while (data[1] !== 1'b1 && cycle < limit) begin
      wait_cycles(32);
      read_outcome(side, id, data);
    end
    if (data[1] === 1'b1)
      link_note($sformatf("block %0d: ID %0d committed late, unreliable %0d", side, id, data[3]));
    else link_note($sformatf("block %0d: ID %0d still not committed 16 rounds later", side, id));
    return;
  end
  link_note($sformatf(
            "block %0d: %s, ID %0d, committed with outcome %0d, unreliable %0d",
            side,
            what,
            id,
            data[2],
            data[3]
            ));
  if (unreliable >= 0 && data[3] !== 1'(unreliable))
    fail($sformatf(
         "block %0d: %s, ID %0d, committed with unreliable %0d, expected %0d",
         side,
         what,
         id,
         data[3],
         unreliable
         ));
endtask

// A retired merge or split commits at once as unreliable with outcome 0
task automatic expect_retired(input int side, input int id, input int rounds, input string what);
  logic [31:0] data;
  expect_commit(side, id, 1, rounds, what);
  read_outcome(side, id, data);
  if (data[1] === 1'b1 && data[2] !== 1'b0)
    fail($sformatf("block %0d: %s, ID %0d, retired with outcome 1", side, what, id));
endtask

task automatic read_link_errors(input int side, output int count, output bit cause);
  logic [31:0] data;
  read_reg(side, RegCntLinkErr, data);
  count = int'(data[15:0]);
  read_reg(side, RegIrqStatus, data);
  cause = data[IrqLink];
endtask

// Count of -1 takes any count, cause of -1 either value
task automatic expect_link_errors(input int side, input int count, input int cause,
                                  input string when);
  int seen_count;
  bit seen_cause;
  read_link_errors(side, seen_count, seen_cause);
  if (count >= 0 && seen_count != count)
    fail($sformatf("block %0d: CNT_LINK_ERR is %0d %s, expected %0d", side, seen_count, when, count
         ));
  if (cause >= 0 && seen_cause != 1'(cause))
    fail($sformatf("block %0d: link cause is %0d %s, expected %0d", side, seen_cause, when, cause));
endtask

task automatic clear_link_cause(input int side);
  write_reg(side, RegIrqStatus, 32'(1 << IrqLink));
  write_reg(side, RegCntLinkErr, 32'h0);
endtask

// First round from a round number on in which a patch shows an action
function automatic int first_action(int side, int patch, int action, int from_number);
  for (int i = 0; i < mask_frame_count(side); i++) begin
    int number;
    number = int'(mask_frame_beat(side, i, 0) [15:0]);
    if (number >= from_number && action_in(side, i, patch) == action) return number;
  end
  return -1;
endfunction

function automatic int action_rounds(int side, int patch, int action, int from_number,
                                     int to_number);
  int n;
  n = 0;
  for (int i = 0; i < mask_frame_count(side); i++) begin
    int number;
    number = int'(mask_frame_beat(side, i, 0) [15:0]);
    if (number >= from_number && number <= to_number && action_in(side, i, patch) == action) n++;
  end
  return n;
endfunction

// Merge rounds and the split round of a pairing on both blocks
task automatic expect_same_rounds(input int patch_a, input int patch_b, input int from_number,
                                  input int length, input string what);
  int first_a, first_b, split_a, split_b;
  first_a = first_action(0, patch_a, ActMergeZz, from_number);
  first_b = first_action(1, patch_b, ActMergeZz, from_number);
  split_a = first_action(0, patch_a, ActSplit, from_number);
  split_b = first_action(1, patch_b, ActSplit, from_number);
  link_note($sformatf(
            "%s: dut_a merges from round %0d and splits in %0d, dut_b from %0d and %0d",
            what,
            first_a,
            split_a,
            first_b,
            split_b
            ));
  if (first_a < 0 || first_a != first_b || split_a != split_b)
    fail($sformatf("%s: the blocks do not run the merge in the same rounds", what));
  if (length > 0 && first_a >= 0 && split_a != first_a + length)
    fail($sformatf(
         "%s: split in round %0d after a merge from round %0d, expected %0d merge rounds",
         what,
         split_a,
         first_a,
         length
         ));
  if (length > 0 && first_a >= 0 && action_rounds(
          0, patch_a, ActMergeZz, first_a, first_a + length - 1
      ) != length)
    fail($sformatf("%s: dut_a does not merge for %0d rounds", what, length));
endtask

task automatic link_wrap_up();
  for (int side = 0; side < NumBlocks; side++)
    if (neighbor_errors(side) > 0)
      fail($sformatf(
           "the neighbor model of block %0d reported %0d errors", side, neighbor_errors(side)));
  fork
    final_checks(0);
    final_checks(1);
  join
endtask

function automatic int neighbor_errors(int side);
  return side == 0 ? neighbor_w.errors : neighbor_e.errors;
endfunction

function automatic bit beat_epoch(logic [31:0] beat);
  link_beat_t d;
  d = decode_beat(beat);
  return d.epoch;
endfunction

function automatic int beat_value(logic [31:0] beat);
  link_beat_t d;
  d = decode_beat(beat);
  return d.value;
endfunction

function automatic int wire_any(int direction, longint from_cycle, longint to_cycle);
  int n;
  n = 0;
  for (int i = 0; i < wire_cycles[direction].size(); i++)
  if (wire_cycles[direction][i] >= from_cycle && wire_cycles[direction][i] <= to_cycle) n++;
  return n;
endfunction

// HELLO alone in the second cycle after a reset, and nothing in the first
task automatic expect_hello(input int direction, input longint released);
  int index;
  index = -1;
  for (int i = 0; i < wire_cycles[direction].size(); i++)
    if (index < 0 && wire_cycles[direction][i] >= released) index = i;
  if (index < 0 || wire_cycles[direction][index] != released + 1 || !beat_is(
          wire_beats[direction][index], KindHello, 0
      ))
    fail($sformatf(
         "%s did not send HELLO in the second cycle after its reset",
         direction == 0 ? "dut_a" : "dut_b"
         ));
endtask

//--------------------------------------------------------------------------
// Stale READY must not pair the next merge on its tag
//--------------------------------------------------------------------------

task automatic link_stale_ready_test();
  longint go_1, go_2, ready_new;
  int go_round_1, go_round_2, start_1, start_2;
  link_start();
  push_pair(0, 0, 0, 0, 2, 1, 1, 201);
  push_pair(0, 0, 0, 0, 2, 1, 3, 203);

  // First pairing, and the repeated READY that crosses its GO
  wait_wire(0, KindGo, 0, 0, 8, "GO of M1", go_1);
  if (go_1 < 0) return;
  go_round_1 = number_at(0, go_1);
  if (wire_count(1, KindReady, 0, cycle_at(0, go_round_1, 0), go_1 + 8) == 0)
    fail("dut_b sent no READY in the round of the GO of M1, so no stale READY crossed it");
  for (int i = 0; i < wire_beats[1].size(); i++)
    if (wire_cycles[1][i] < go_1 && beat_is(
            wire_beats[1][i], KindReady, 0
        ) && beat_epoch(
            wire_beats[1][i]
        ) != 1'b0)
      fail("a READY of M1 carries epoch 1");

  // Second pairing, which needs a READY of the toggled epoch
  wait_wire(0, KindGo, 0, go_1 + 1, 20, "GO of M3", go_2);
  if (go_2 < 0) return;
  go_round_2 = number_at(0, go_2);
  if (beat_epoch(wire_beats[0][wire_find(0, KindGo, 0, go_2)]) != 1'b1)
    fail("the GO of M3 does not carry epoch 1");
  ready_new = -1;
  for (int i = 0; i < wire_beats[1].size(); i++)
    if (ready_new < 0 && wire_cycles[1][i] > go_1 && wire_cycles[1][i] < go_2 && beat_is(
            wire_beats[1][i], KindReady, 0
        ) && beat_epoch(
            wire_beats[1][i]
        ))
      ready_new = wire_cycles[1][i];
  if (ready_new < 0) fail("dut_a sent the GO of M3 before any READY of epoch 1");
  else link_note($sformatf("READY of epoch 1 for M3 in cycle %0d", ready_new));

  expect_commit(0, 1, 0, 20, "M1");
  expect_commit(0, 2, 0, 20, "split of M1");
  expect_commit(0, 3, 0, 20, "M3");
  expect_commit(0, 4, 0, 20, "split of M3");
  start_1 = first_action(0, 0, ActMergeZz, go_round_1);
  start_2 = first_action(0, 0, ActMergeZz, go_round_2);
  if (start_1 != go_round_1 + 2) fail("M1 did not start two rounds after its GO");
  if (start_2 != go_round_2 + 2) fail("M3 did not start two rounds after its GO");
  expect_same_rounds(0, 2, go_round_1, 3, "M1");
  expect_same_rounds(0, 2, go_round_2, 3, "M3");
  expect_link_errors(0, 0, 0, "after two pairings");
  expect_link_errors(1, 0, 0, "after two pairings");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Merges in both directions on one context
//--------------------------------------------------------------------------

task automatic link_shared_context_order_test();
  longint go_1, go_2;
  int split_1_a, split_1_b, start_2_a, start_2_b;
  link_start();

  // M1 owned by dut_a on tag 0, M2 owned by dut_b on tag 1, context 0 on both
  push_cross(0, OpMergeZz, 1, 0, 11, RoleOwner, 0);
  push_cross(0, OpSplit, 1, 0, 12, RoleOwner, 0);
  push_cross(0, OpMergeZz, 2, 0, 213, RolePartner, 1);
  push_cross(0, OpSplit, 2, 0, 214, RolePartner, 1);
  push_cross(1, OpMergeZz, 1, 0, 211, RolePartner, 0);
  push_cross(1, OpSplit, 1, 0, 212, RolePartner, 0);
  push_cross(1, OpMergeZz, 2, 0, 21, RoleOwner, 1);
  push_cross(1, OpSplit, 2, 0, 22, RoleOwner, 1);

  wait_wire(0, KindGo, 0, 0, 10, "GO of M1", go_1);
  wait_wire(1, KindGo, 1, 0, 40, "GO of M2", go_2);
  if (go_1 < 0 || go_2 < 0) return;
  expect_commit(0, 11, 0, 20, "M1");
  expect_commit(0, 12, 0, 20, "split of M1");
  expect_commit(1, 21, 0, 20, "M2");
  expect_commit(1, 22, 0, 20, "split of M2");

  // M1 first, then M2, on both blocks
  split_1_a = first_action(0, 1, ActSplit, LinkStartRound);
  split_1_b = first_action(1, 1, ActSplit, LinkStartRound);
  start_2_a = first_action(0, 2, ActMergeZz, LinkStartRound);
  start_2_b = first_action(1, 2, ActMergeZz, LinkStartRound);
  link_note($sformatf("M1 splits in round %0d, M2 starts in round %0d", split_1_a, start_2_a));
  if (split_1_a < 0 || start_2_a <= split_1_a || start_2_b <= split_1_b)
    fail("M2 did not start after the split of M1");
  expect_same_rounds(1, 1, LinkStartRound, 5, "M1");
  expect_same_rounds(2, 2, split_1_a, 3, "M2");

  // A partner is held at most two rounds without GO
  if (wire_count(1, KindReady, 0, 0, go_1) > 2)
    fail($sformatf(
         "dut_b sent %0d READY beats for M1 before its GO", wire_count(1, KindReady, 0, 0, go_1)));
  if (wire_count(0, KindReady, 1, 0, go_2) > 2)
    fail($sformatf(
         "dut_a sent %0d READY beats for M2 before its GO", wire_count(0, KindReady, 1, 0, go_2)));
  expect_link_errors(0, 0, 0, "after both merges");
  expect_link_errors(1, 0, 0, "after both merges");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Commit entry reserved by SPLIT-GO
//--------------------------------------------------------------------------

task automatic link_split_entry_reserved_test();
  int measures, split_go_round, probe_round;
  longint split_go;
  link_start();

  // The merge first, then fifteen measures whose records are held back
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 202, RolePartner, 0);
  for (int i = 0; i < 15; i++) begin
    push(0, instr_measure(1 + i % 7, 0, 1 + i % 3, 40 + i, 1 + i % 7, PauliX));
    intend(0, 40 + i, 1'(draw(0, 2)), 0, 1'b0, 1'b0, 1, 1, 1000);
  end
  expect_commit(0, 1, 0, 30, "merge");

  // Wait until every measure holds its entry and its context has closed
  measures = 0;
  for (int wait_rounds = 0; wait_rounds < 40 && measures < 15; wait_rounds++) begin
    wait_cycles(RoundCycles);
    measures = 0;
    for (int p = 1; p < NumPatches; p++)
    measures += action_rounds(0, p, ActMeasureZ, LinkStartRound, 65535);
  end
  if (measures < 15) begin
    fail($sformatf("only %0d of 15 measures ran", measures));
    return;
  end
  link_note("fifteen measures hold their commit entries, one entry is free");
  wait_cycles(3 * RoundCycles);

  // The split takes the last entry with SPLIT-GO, and a measure asks next
  push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
  wait_wire(0, KindSplitGo, 0, 0, 4, "SPLIT-GO", split_go);
  if (split_go < 0) return;
  split_go_round = number_at(0, split_go);
  push(0, instr_measure(1, 0, 1, 60, 1, PauliX));
  intend(0, 60, 1'(draw(0, 2)), 0, 1'b0, 1'b0, 1, 1);
  wait_number(0, split_go_round + 4, 10);
  expect_action(0, split_go_round + 2, 0, ActSplit);
  expect_action(1, split_go_round + 2, 0, ActSplit);
  probe_round = first_action(0, 1, ActMeasureZ, split_go_round + 1);
  if (probe_round >= 0)
    fail($sformatf("the measure took the reserved entry and ran in round %0d", probe_round));

  // Release the held records, and the measure runs once an entry is free
  link_note("releasing the records of the fifteen measures");
  for (int i = 0; i < 15; i++) begin
    intents[0][40+i].delay_frames = 1;
    if (intents[0][40+i].delay_left > 1) intents[0][40+i].delay_left = 1;
  end
  expect_commit(0, 2, 0, 20, "split");
  expect_commit(0, 60, 0, 30, "measure behind the split");

  // The merged rounds while the split waited are not reported
  if (wire_count(1, -1, 0, 0, cycle) != 4)
    fail($sformatf(
         "dut_b sent %0d reports for a merge of 3 rounds and its split",
         wire_count(
             1, -1, 0, 0, cycle
         )
         ));
  expect_link_errors(0, 0, 0, "after the split");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// HELLO after the capture of the first merge round
//--------------------------------------------------------------------------

task automatic link_hello_after_capture_test();
  longint ready, go, released;
  int go_round;
  link_start();
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  push(0, instr_measure(3, 0, 0, 30, 3, PauliX));
  intend(0, 30, 1'(draw(0, 2)), 1, 1'b0, 1'b1, 2, 1);
  wait_wire(1, KindReady, 0, 0, 4, "READY of dut_b", ready);
  wait_wire(0, KindGo, 0, 0, 4, "GO of dut_a", go);
  if (go < 0) return;
  go_round = number_at(0, go);

  // HELLO reaches dut_a in phase 10, after the capture in phase 1
  released = cycle_at(0, go_round + 1, 8);
  reset_window(1, cycle_at(0, go_round, 20), released);
  wait_cycles(4);
  expect_hello(1, released);

  // The captured round runs, then the split
  expect_commit(0, 1, 1, 20, "broken merge");
  expect_commit(0, 2, 1, 20, "split of the broken merge");
  expect_action(0, go_round + 2, 0, ActMergeZz);
  expect_action(0, go_round + 3, 0, ActSplit);
  expect_link_errors(0, -1, 1, "after the HELLO broke the merge");
  expect_commit(0, 30, 0, 20, "measure on context 0");
  if (first_action(0, 3, ActMeasureZ, LinkStartRound) <= go_round + 3)
    fail("the measure took context 0 while the broken merge still used it");
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// GO sent into the reset or the quiet time of the partner
//--------------------------------------------------------------------------

task automatic link_go_into_reset_test();
  link_start();
  for (int pass = 0; pass < 2; pass++) begin
    longint ready, go;
    int ready_round, id, number;
    id = 1 + 10 * pass;
    link_note(pass == 0 ? "GO into the quiet time" : "GO into the reset");
    push_pair(0, 0, 0, 0, 0, 0, id, 201 + 10 * pass);
    wait_wire(1, KindReady, 0, model[0].phase0_cycle + round_now(0) * RoundCycles, 4,
              "READY of dut_b", ready);
    if (ready < 0) return;
    ready_round = number_at(0, ready);

    // Release so that HELLO goes out in phase 0 or in phase 7 of the grant round
    reset_window(1, cycle_at(0, ready_round, 20), pass == 0 ? cycle_at(0, ready_round, 63
                 ) : cycle_at(0, ready_round + 1, 6));
    wait_number(0, ready_round + 1, 30);
    if (wire_count(0, KindGo, 0, cycle_at(0, ready_round + 1, 0), cycle) == 0)
      fail("dut_a sent no GO in the round after the READY");
    expect_retired(0, id, 4, "merge cancelled by HELLO");
    expect_retired(0, id + 1, 4, "split cancelled by HELLO");
    expect_link_errors(0, -1, 1, "after the cancel");
    expect_link_errors(1, 0, 0, "after the GO met its reset");
    clear_link_cause(0);

    // Push the merge again on both, after the quiet time
    link_restart(1, 48, 16);
    number = number_at(0, cycle);
    push_pair(0, 0, 0, 0, 0, 0, id + 2, 205 + 10 * pass);
    expect_commit(0, id + 2, 0, 20, "merge pushed again");
    expect_commit(0, id + 3, 0, 20, "split pushed again");
    expect_same_rounds(0, 0, number, 3, "merge pushed again");
  end
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// HELLO decoded in a phase-0 cycle
//--------------------------------------------------------------------------

task automatic link_hello_at_phase0_test();
  longint ready;
  int ready_round, measure_round;
  link_start();
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  push(0, instr_measure(3, 0, 0, 30, 3, PauliX));
  intend(0, 30, 1'(draw(0, 2)), 0, 1'b0, 1'b0, 1, 1);
  wait_wire(1, KindReady, 0, 0, 4, "READY of dut_b", ready);
  if (ready < 0) return;
  ready_round = number_at(0, ready);

  // HELLO on the wire in phase 63, decoded by dut_a in phase 0
  reset_window(1, cycle_at(0, ready_round, 20), cycle_at(0, ready_round, 62));
  wait_number(0, ready_round + 2, 0);
  if (wire_count(0, KindGo, 0, cycle_at(0, ready_round, 0), cycle) != 0)
    fail("dut_a sent GO although HELLO came in its decision cycle");
  expect_retired(0, 1, 4, "merge retired by HELLO");
  expect_retired(0, 2, 4, "split retired by HELLO");
  expect_link_errors(0, -1, 1, "after the HELLO");
  expect_commit(0, 30, 0, 20, "measure on context 0");
  measure_round = first_action(0, 3, ActMeasureZ, ready_round);
  if (measure_round < 0 || measure_round > ready_round + 5)
    fail($sformatf(
         "the measure on context 0 ran in round %0d, context 0 stayed reserved", measure_round));
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Report decoded in the timeout cycle
//--------------------------------------------------------------------------

// dut_b owns the merge and the neighbor model on its east link is the
// partner, so that each report lands in a chosen cycle.
task automatic link_report_timeout_tie_test();
  int tie;
  link_start(48, 48, LinkTimeoutMin);

  // A report on the wire in phase D+2+T is decoded in the timeout cycle
  tie = LinkTimeoutMin - 3;
  for (int pass = 0; pass < 2; pass++) begin
    int id;
    id = 1 + 2 * pass;
    link_note(
        pass == 0 ? "every report decoded in the timeout cycle" :
                  "report of merge round 2 one cycle late");
    push(1, instr_cross(OpMergeZz, 0, 0, id, RoleOwner, LinkEast, 0, PauliX));
    push(1, instr_cross(OpSplit, 0, 0, id + 1, RoleOwner, LinkEast, 0, PauliZ));
    add_cross_op(1, id, 0, 1'b0);
    add_cross_op(1, id + 1, 0, 1'b1);
    neighbor_e.act_as_partner(0, 3);
    for (int round = 0; round <= 3; round++)
    neighbor_e.set_partner_round(0, round, 1'b0, 1'b0, 1'b0,
                                 pass == 1 && round == 2 ? tie + 1 : tie);
    expect_commit(1, id, pass, 20, "merge");
    expect_commit(1, id + 1, 0, 20, "split");
    expect_link_errors(1, pass, pass, "after the pairing");
    clear_link_cause(1);
  end
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Smallest link timeout
//--------------------------------------------------------------------------

task automatic link_timeout_minimum_test();
  logic [31:0] data;
  logic err;
  link_start(40, 40, LinkTimeoutMin);

  // Hold the last seam words of dut_b to its deadline, so that it reports late
  for (longint index = round_now(1); index < round_now(1) + 60; index++) begin
    readout_hook_t hook;
    hook = '{skip: '0, late: '0, at_edge: '0, late_phase: 0};
    hook.at_edge[seam_base(1)/16] = 1'b1;
    hook.at_edge[(seam_base(1)+31)/16] = 1'b1;
    hooks[1][index] = hook;
  end
  for (int pass = 0; pass < 2; pass++) begin
    int id, number;
    id = 1 + 2 * pass;
    if (pass == 1) begin
      link_note("dut_b reads out 5 cycles later than dut_a");
      wait_phase_window(1, 10, 40);
      write_reg(1, RegDeadline, 32'd45);
      deadline_of[1] = 45;
      wait_cycles(RoundCycles);
    end
    number = number_at(0, cycle);
    push_pair(0, 0, 0, 0, 2, 1, id, 201 + 2 * pass);
    expect_commit(0, id, 0, 20, "merge");
    expect_commit(0, id + 1, 0, 20, "split");
    expect_same_rounds(0, 2, number, 3, "merge");
    expect_link_errors(0, 0, 0, "after the pairing");
    expect_link_errors(1, 0, 0, "after the pairing");
  end

  // Every value below the floor is refused and leaves the timeout
  for (int value = 0; value < LinkTimeoutMin; value++) begin
    apb_write(0, RegLinkTimeout, 32'(value), err);
    if (err !== 1'b1)
      fail($sformatf("a write of %0d to LINK_TIMEOUT completed without pslverr", value));
  end
  read_reg(0, RegLinkTimeout, data);
  if (data[7:0] != 8'(LinkTimeoutMin))
    fail($sformatf("LINK_TIMEOUT reads %0d after refused writes", data[7:0]));
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// HELLO empties the control queue
//--------------------------------------------------------------------------

task automatic link_hello_flushes_queue_test();
  longint ready, hello, quiet_end;
  int ready_round, late_beats;
  link_start();

  // dut_a holds a partner on every tag, so four READY beats queue at each phase 0
  for (int tag = 0; tag < NumLinkTags; tag++) begin
    push_cross(0, OpMergeZz, tag, tag, 200 + 2 * tag, RolePartner, tag);
    push_cross(0, OpSplit, tag, tag, 201 + 2 * tag, RolePartner, tag);
  end
  wait_wire(0, KindReady, 3, 0, 4, "READY of tag 3", ready);
  if (ready < 0) return;
  ready_round = number_at(0, ready);
  wait_number(0, ready_round + 1, 10);
  if (wire_count(0, KindReady, -1, cycle_at(0, ready_round + 1, 0), cycle) != NumLinkTags)
    fail("dut_a did not queue a READY for every tag at one phase 0");

  // dut_b's HELLO reaches dut_a in phase 0 and is decoded in phase 1
  reset_window(1, cycle_at(0, ready_round + 1, 20), cycle_at(0, ready_round + 1, 63));
  hello = cycle_at(0, ready_round + 2, 0);
  quiet_end = hello + LinkQuietCycles + 2;
  wait_number(0, ready_round + 4, 10);
  late_beats = wire_count(0, KindReady, -1, quiet_end, cycle);
  link_note($sformatf(
            "dut_a sent %0d READY beats in the quiet time and %0d after it",
            wire_count(
                0, KindReady, -1, hello, quiet_end - 1
            ),
            late_beats
            ));
  if (wire_count(0, KindReady, -1, hello, quiet_end - 1) > 2)
    fail("dut_a sent more than the beat in its transmit register after the HELLO");
  if (late_beats != 0) fail("beats queued before the HELLO reached dut_b after its quiet time");
  expect_link_errors(1, 0, 0, "after its quiet time");
  expect_link_errors(0, -1, 1, "after the HELLO cancelled its partners");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Owner reset before the partner's split report
//--------------------------------------------------------------------------

task automatic link_split_report_at_hello_test();
  longint split_go;
  int split_round, number;
  readout_hook_t hook;
  link_start();
  push_pair(0, 0, 0, 0, 2, 1, 1, 201);
  wait_wire(0, KindSplitGo, 0, 0, 12, "SPLIT-GO", split_go);
  if (split_go < 0) return;
  split_round = number_at(0, split_go) + 2;

  // Hold a seam word of dut_b's split round to the deadline, so that its
  // report would leave late in the next round
  hook = '{skip: '0, late: '0, at_edge: '0, late_phase: 0};
  hook.at_edge[(seam_base(1)+31)/16] = 1'b1;
  hooks[1][index_of(1, split_round)] = hook;

  // dut_a resets in phases 2 to 7 of the round after the split
  reset_window(0, cycle_at(0, split_round + 1, 2), cycle_at(0, split_round + 1, 8));
  wait_number(1, split_round + 3, 0);
  if (wire_count(1, -1, 0, cycle_at(1, split_round + 1, 8), cycle) != 0)
    fail("dut_b sent its split report after the HELLO");
  expect_link_errors(1, -1, 1, "after the HELLO broke its pairing");

  // The context and patch of dut_b are free for the next merge
  link_restart(0, 48, 16);
  number = number_at(0, cycle);
  push_pair(0, 0, 0, 0, 2, 1, 5, 205);
  expect_commit(0, 5, 0, 20, "next merge");
  expect_commit(0, 6, 0, 20, "its split");
  expect_same_rounds(0, 2, number, 3, "next merge");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Reset loses the newest beat
//--------------------------------------------------------------------------

task automatic link_reset_loses_newest_test();
  longint go_0, go_1, first_0, first_1, lost_load;
  int first_round, last_round;
  link_start();
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  push_pair(0, 1, 2, 1, 2, 1, 3, 203);
  wait_wire(0, KindGo, 0, 0, 6, "GO of tag 0", go_0);
  wait_wire(0, KindGo, 1, 0, 6, "GO of tag 1", go_1);
  if (go_0 < 0 || go_1 < 0) return;

  // Last seam words of dut_b at D-2 for tag 0 and D-1 for tag 1
  first_round = number_at(0, go_0 > go_1 ? go_0 : go_1) + 2;
  last_round  = number_at(0, go_0 < go_1 ? go_0 : go_1) + 4;
  for (int number = first_round; number <= last_round; number++) begin
    readout_hook_t hook;
    hook = '{skip: '0, late: '0, at_edge: '0, late_phase: -2};
    hook.late[(seam_base(0)+31)/16] = 1'b1;
    hook.at_edge[(seam_base(1)+31)/16] = 1'b1;
    hooks[1][index_of(1, number)] = hook;
  end

  // Reports of the first shared round show the cycles of the two reports
  wait_number(1, first_round + 1, 63);
  first_0 = -1;
  first_1 = -1;
  for (int i = 0; i < wire_beats[1].size(); i++) begin
    if (wire_cycles[1][i] < cycle_at(1, first_round + 1, 0)) continue;
    if (first_0 < 0 && beat_is(wire_beats[1][i], -1, 0)) first_0 = wire_cycles[1][i];
    if (first_1 < 0 && beat_is(wire_beats[1][i], -1, 1)) first_1 = wire_cycles[1][i];
  end
  link_note($sformatf(
            "reports of round %0d left in phases %0d and %0d",
            first_round,
            phase_at(
                1, first_0
            ),
            phase_at(
                1, first_1
            )
            ));
  if (first_0 < 0 || first_1 != first_0 + 1) begin
    fail("the two reports did not leave in consecutive cycles, so the reset cannot be placed");
    return;
  end

  // Reset low in the cycle after the edge that loads the report of tag 1 a
  // round later. The transmit outputs are low while rst_n is low, so an
  // earlier reset would also hold back the report of tag 0.
  lost_load = first_1 + RoundCycles - 1;
  reset_window(1, lost_load + 1, lost_load + 2);
  wait_cycles(8);
  if (wire_count(1, -1, 0, first_0 + RoundCycles, first_0 + RoundCycles) != 1)
    fail("the report of tag 0 on the wire did not arrive");
  if (wire_count(1, -1, 1, lost_load + 1, cycle) != 0)
    fail("the report of tag 1 left although the reset came as it was loaded");
  expect_commit(0, 3, 1, 20, "merge whose report was lost");
  expect_commit(0, 1, 1, 20, "merge broken by the reset");
  expect_link_errors(0, -1, 1, "after the timeout and the HELLO");
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Partner reports late, or not at all
//--------------------------------------------------------------------------

task automatic link_late_partner_round_test();
  // dut_b reads out 20 cycles after dut_a, past dut_a's deadline plus timeout
  link_start(20, 40, LinkTimeoutMin);

  // Hold the seam words of dut_b to its deadline, so that it closes late
  for (longint index = round_now(1); index < round_now(1) + 80; index++) begin
    readout_hook_t hook;
    hook = '{skip: '0, late: '0, at_edge: '0, late_phase: 0};
    hook.at_edge[seam_base(1)/16] = 1'b1;
    hook.at_edge[(seam_base(1)+31)/16] = 1'b1;
    hooks[1][index] = hook;
  end
  for (int pass = 0; pass < 3; pass++) begin
    longint go, pairing_start;
    int go_round, id, reports;
    id = 1 + 2 * pass;
    link_note(
        pass == 0 ? "seam word of dut_b missing in merge round 3" :
                  pass == 1 ? "no word missing" : "dut_b reset in merge round 3");
    pairing_start = cycle;
    push_pair(0, 0, 0, 0, 2, 1, id, 201 + 2 * pass);
    wait_wire(0, KindGo, 0, pairing_start, 8, "GO", go);
    if (go < 0) return;
    go_round = number_at(0, go);
    if (pass == 0) begin
      readout_hook_t hook;
      hook = '{skip: '0, late: '0, at_edge: '0, late_phase: 0};
      hook.at_edge[seam_base(1)/16] = 1'b1;
      hook.skip[(seam_base(1)+31)/16] = 1'b1;
      hooks[1][index_of(1, go_round+4)] = hook;
    end
    if (pass == 2) reset_window(1, cycle_at(1, go_round + 4, 50), cycle_at(1, go_round + 4, 54));
    expect_commit(0, id, 1, 20, "merge");
    expect_commit(0, id + 1, 1, 20, "split");
    expect_link_errors(0, -1, 1, "after the pairing");
    clear_link_cause(0);

    // One report per merge round and one for the split, while dut_b runs
    if (pass < 2) begin
      reports = wire_count(1, -1, 0, go, cycle);
      if (reports != 4) fail($sformatf("dut_b sent %0d reports for a merge of 3 rounds", reports));
      for (int i = 0, k = 0; i < wire_beats[1].size(); i++) begin
        link_beat_t d;
        report_t field;
        if (wire_cycles[1][i] < go || !beat_is(wire_beats[1][i], -1, 0)) continue;
        k++;
        d = decode_beat(wire_beats[1][i]);
        field = d.reports[0];
        if (field.split != (k == 4) || field.partial != (k == 1 || k == 4))
          fail($sformatf("report %0d has split %0d and partial %0d", k, field.split, field.partial
               ));
        if (field.erased != (pass == 0 && k == 3))
          fail($sformatf("report %0d has erased %0d", k, field.erased));
      end
    end
  end
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Merge length is the larger distance
//--------------------------------------------------------------------------

task automatic link_merge_length_test();
  longint ready, go, from;
  int number;
  link_start();

  // Larger partner, then larger owner
  for (int pass = 0; pass < 2; pass++) begin
    int owner, owner_patch, partner_patch, length, id;
    owner = pass;
    owner_patch = pass == 0 ? 0 : 3;
    partner_patch = pass == 0 ? 1 : 2;
    length = pass == 0 ? 5 : 4;
    id = 1 + 2 * pass;
    number = number_at(0, cycle);
    from = cycle;
    push_pair(owner, pass, owner_patch, pass, partner_patch, pass, id, 201 + 2 * pass);
    wait_wire(1 - owner, KindReady, pass, from, 4, "READY", ready);
    wait_wire(owner, KindGo, pass, from, 4, "GO", go);
    if (ready < 0 || go < 0) return;
    if (beat_value(
            wire_beats[1-owner][wire_find(1-owner, KindReady, pass, ready)]
        ) != LayoutDistance[partner_patch])
      fail("READY does not carry the partner's distance");
    if (beat_value(wire_beats[owner][wire_find(owner, KindGo, pass, go)]) != length)
      fail($sformatf("GO does not carry the merge length %0d", length));
    expect_commit(owner, id, 0, 25, "merge");
    expect_commit(owner, id + 1, 0, 25, "split");
    if (owner == 0) expect_same_rounds(owner_patch, partner_patch, number, length, "merge");
    else expect_same_rounds(partner_patch, owner_patch, number, length, "merge");
  end

  // dut_b owns a merge with the neighbor model, whose patch has distance 9
  number = number_at(1, cycle);
  push(1, instr_cross(OpMergeZz, 4, 2, 11, RoleOwner, LinkEast, 2, PauliX));
  push(1, instr_cross(OpSplit, 4, 2, 12, RoleOwner, LinkEast, 2, PauliZ));
  add_cross_op(1, 11, 4, 1'b0);
  add_cross_op(1, 12, 4, 1'b1);
  neighbor_e.act_as_partner(2, 9);
  expect_commit(1, 11, 0, 30, "merge with the neighbor model");
  expect_commit(1, 12, 0, 30, "split with the neighbor model");
  if (neighbor_e.part_length[2] != 9) fail("GO to the neighbor model does not carry length 9");
  if (action_rounds(1, 4, ActMergeZz, number, 65535) != 9)
    fail($sformatf(
         "dut_b merged for %0d rounds, expected 9", action_rounds(1, 4, ActMergeZz, number, 65535)
         ));

  // dut_a partners a merge owned by the neighbor model on its west link
  number = number_at(0, cycle);
  neighbor_w.act_as_owner(3, 7);
  push(0, instr_cross(OpMergeZz, 6, 2, 240, RolePartner, LinkWest, 3, PauliI));
  push(0, instr_cross(OpSplit, 6, 2, 241, RolePartner, LinkWest, 3, PauliI));
  for (int wait_rounds = 0; wait_rounds < 25; wait_rounds++) begin
    if (neighbor_w.own_pairings[3] == 1 && !neighbor_w.own_active[3]) break;
    wait_cycles(RoundCycles);
  end
  if (neighbor_w.own_pairings[3] != 1 || neighbor_w.own_reports[3].size() != 8)
    fail($sformatf(
         "dut_a sent %0d reports for a merge of 7 rounds with the neighbor model",
         neighbor_w.own_reports[3].size()
         ));
  if (action_rounds(0, 6, ActMergeZz, number, 65535) != 7)
    fail($sformatf(
         "dut_a merged for %0d rounds, expected 7", action_rounds(0, 6, ActMergeZz, number, 65535)
         ));
  if (neighbor_w.find_beat(
          KindReady, 3, 0
      ) < 0 || beat_value(
          neighbor_w.received[neighbor_w.find_beat(KindReady, 3, 0)]
      ) != 3)
    fail("READY of dut_a does not carry its distance of 3");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Beats of the link error table
//--------------------------------------------------------------------------

int link_error_count;

// Send a beat in phase 30 and expect it counted as one link error
task automatic error_beat(input logic [31:0] beat, input string what);
  int number;
  link_note($sformatf("sending %s (%08h)", what, beat));
  number = number_at(1, cycle) + (phase_at(1, cycle) > 24 ? 1 : 0);
  neighbor_e.send_at(beat, cycle_at(1, number, 30));
  wait_number(1, number, 40);
  link_error_count++;
  expect_link_errors(1, 1, 1, $sformatf("after %s", what));
  clear_link_cause(1);
endtask

// dut_b must still repeat READY on tag 0, so the beat before had no effect
task automatic expect_still_held(input string what);
  int index;
  int number;
  number = number_at(1, cycle) + 1;
  wait_number(1, number, 12);
  if (neighbor_e.count_beats(KindReady, 0, cycle_at(1, number, 0), cycle) == 0)
    fail($sformatf("dut_b stopped sending READY on tag 0 after %s", what));
endtask

task automatic link_errors_test();
  longint go_seen;
  int go_round, index;
  logic [31:0] beat;
  link_start();
  link_error_count = 0;

  // dut_b holds a partner on tag 0 and owns a merge on tag 1
  push(1, instr_cross(OpMergeZz, 0, 0, 200, RolePartner, LinkEast, 0, PauliI));
  push(1, instr_cross(OpSplit, 0, 0, 201, RolePartner, LinkEast, 0, PauliI));
  neighbor_e.wait_beat(KindReady, 0, cycle, 3 * RoundCycles, index);
  if (index < 0) begin
    fail("dut_b sent no READY on tag 0");
    return;
  end

  // Control beats that no state expects
  error_beat(ready_beat(0, 1'b0, 3), "READY to a held partner");
  error_beat(go_beat(2, 1'b0, 3), "GO on a tag without a partner");
  error_beat(go_beat(0, 1'b1, 3), "GO with the wrong epoch");
  expect_still_held("a GO with the wrong epoch");
  error_beat(split_go_beat(0, 1'b0), "SPLIT-GO with no started merge");
  // Epoch 1, because a cleared last epoch of 0 would make a late report
  error_beat(report_beat(3, report_field(1'b1, 1'b0, 1'b1, 1'b0, 1'b0)),
             "report with no owner pairing");
  error_beat(report_beat(2, report_field(1'b1, 1'b0, 1'b1, 1'b0, 1'b0)) | report_beat(
             3, report_field(1'b1, 1'b0, 1'b1, 1'b0, 1'b0)),
             "report beat of two unexpected fields");
  for (int kind = 4; kind < 8; kind++)
    error_beat(control_beat(kind, 0, 1'b0, 0), $sformatf("control kind %0d", kind));

  // Nonzero bits in zero fields
  error_beat(ready_beat(3, 1'b0, 3) | 32'h0000_0400, "READY with bit 10 set");
  error_beat(go_beat(0, 1'b0, 3) | 32'h0000_1000, "GO with bit 12 set");
  expect_still_held("a malformed GO");
  error_beat(hello_beat() | 32'h0200_0000, "HELLO with epoch 1");
  error_beat(hello_beat() | 32'h0000_0001, "HELLO with value 1");
  error_beat(hello_beat() | 32'h0400_0000, "HELLO with tag 1");
  expect_still_held("a malformed HELLO");
  error_beat(split_go_beat(0, 1'b0) | 32'h0000_0002, "SPLIT-GO with value 2");
  error_beat(report_beat(3, report_field(1'b0, 1'b0, 1'b1, 1'b0, 1'b0)) | 32'h0100_0000,
             "report with bit 24 set");

  // Reports of a running pairing that do not fit its round
  push(1, instr_cross(OpMergeZz, 1, 1, 11, RoleOwner, LinkEast, 1, PauliX));
  push(1, instr_cross(OpSplit, 1, 1, 12, RoleOwner, LinkEast, 1, PauliZ));
  add_cross_op(1, 11, 1, 1'b0);
  add_cross_op(1, 12, 1, 1'b1);
  neighbor_e.act_as_partner(1, 3);
  neighbor_e.wait_beat(KindGo, 1, cycle, 4 * RoundCycles, index);
  if (index < 0) begin
    fail("dut_b sent no GO on tag 1");
    return;
  end
  go_round = number_at(1, neighbor_e.received_cycle[index]);
  wait_number(1, go_round + 1, 0);
  error_beat(report_beat(1, report_field(1'b0, 1'b0, 1'b1, 1'b0, 1'b0)),
             "report before its round has begun");
  wait_number(1, go_round + 4, 0);
  error_beat(report_beat(1, report_field(1'b0, 1'b0, 1'b1, 1'b0, 1'b0)),
             "partial report for merge round 2");
  error_beat(report_beat(1, report_field(1'b0, 1'b1, 1'b1, 1'b0, 1'b0)),
             "split report for merge round 2");
  expect_commit(1, 11, 0, 20, "merge beside the bad reports");
  expect_commit(1, 12, 0, 20, "its split");
  link_note($sformatf("%0d beats of the link error table sent", link_error_count));
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Beats on the receive port as a reset ends
//--------------------------------------------------------------------------

task automatic neighbor_send(input int side, input logic [31:0] beat, input longint at_cycle);
  if (side == 0) neighbor_w.send_at(beat, at_cycle);
  else neighbor_e.send_at(beat, at_cycle);
endtask

// Unexpected but well-formed beats, and malformed ones
function automatic logic [31:0] unexpected_beat(int which);
  case (which % 3)
    0: return go_beat(2, 1'b0, 3);
    1: return report_beat(3, report_field(1'b0, 1'b0, 1'b1, 1'b0, 1'b0));
    default: return split_go_beat(1, 1'b1);
  endcase
endfunction

function automatic logic [31:0] malformed_beat(int which);
  return which % 2 == 0 ? control_beat(4 + which % 4, 0, 1'b0, 0) : ready_beat(1, 1'b0, 3) | 32'h10;
endfunction

// The cycle in which rst_n returns high is cycle 1 after reset
task automatic link_rx_after_reset_test();
  link_start();
  for (int side = 0; side < NumBlocks; side++) begin
    longint released;
    string  block;
    block = side == 0 ? "dut_a" : "dut_b";
    link_note($sformatf("%s: beats from its neighbor model in reset and in the quiet time", block));
    released = cycle + 20;
    fork
      reset_window(side, released - 6, released);
    join_none

    // Malformed beats in reset are not sampled
    for (int i = 1; i <= 4; i++) neighbor_send(side, malformed_beat(i), released - i);

    // Cycles 1 to 16 drop well-formed beats uncounted, and take HELLO
    for (int c = 1; c <= 16; c++)
    neighbor_send(side, c == 6 ? hello_beat() : c == 4 || c == 11 ? malformed_beat(c
                  ) : unexpected_beat(c), released + c - 1);
    wait_cycle(released + 24);
    expect_link_errors(side, 2, 1, "after beats in its reset and quiet time, two malformed");
    if (side == 0) begin
      if (neighbor_w.count_beats(
              KindHello, 0, released + 1, released + 1
          ) != 1 || neighbor_w.beats_between(
              released - 6, released
          ) != 0)
        fail("dut_a did not send HELLO alone in the second cycle after reset");
    end else begin
      if (neighbor_e.count_beats(
              KindHello, 0, released + 1, released + 1
          ) != 1 || neighbor_e.beats_between(
              released - 6, released
          ) != 0)
        fail("dut_b did not send HELLO alone in the second cycle after reset");
    end

    // The quiet time ends between cycles 16 and 17
    link_note($sformatf("%s: unexpected beats in cycles 16 and 17 after a second reset", block));
    released = cycle + 20;
    fork
      reset_window(side, released - 6, released);
    join_none
    neighbor_send(side, unexpected_beat(0), released + 15);
    neighbor_send(side, unexpected_beat(0), released + 16);
    wait_cycle(released + 24);
    expect_link_errors(side, 1, 1, "after an unexpected beat in cycle 16 and one in cycle 17");
    link_restart(side, 48, 16);
  end
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Reset of the owner or the partner at each handshake step
//--------------------------------------------------------------------------

task automatic link_reset_steps_test(input int reset_side);
  string step_name[4];
  int survivor;
  step_name = '{
      "after READY",
      "after GO",
      "between merge and SPLIT-GO",
      "with a partial in flight"
  };
  survivor = 1 - reset_side;
  link_start();
  for (int step = 0; step < 4; step++) begin
    longint from, ready, go, report, released;
    int id, partner_id, ready_round, go_round, reset_round, number;
    id = 1 + 8 * step;
    partner_id = 200 + 8 * step;
    link_note($sformatf(
              "resetting the %s %s", reset_side == 0 ? "owner" : "partner", step_name[step]));
    from = cycle;
    push_pair(0, 0, 0, 0, 0, 0, id, partner_id);
    wait_wire(1, KindReady, 0, from, 4, "READY", ready);
    if (ready < 0) return;
    ready_round = number_at(0, ready);
    go_round = ready_round + 1;
    if (step > 0) begin
      wait_wire(0, KindGo, 0, from, 4, "GO", go);
      if (go < 0) return;
      go_round = number_at(0, go);
    end

    // Reset in the chosen step
    case (step)
      0: reset_round = ready_round;
      1: reset_round = go_round;
      default: reset_round = go_round + 2;
    endcase
    if (step < 3) begin
      released = cycle_at(0, reset_round, 26);
      reset_window(reset_side, cycle_at(0, reset_round, 20), released);
    end else begin
      wait_wire(1, -1, 0, from, 8, "partial of merge round 1", report);
      if (report < 0) return;
      reset_round = number_at(0, report);
      released = report + 24;
      reset_window(reset_side, report + 1, released);
    end
    wait_cycles(3);
    expect_hello(reset_side, released);

    // What the surviving block still owes
    if (reset_side == 1 && step < 2) begin
      expect_retired(0, id, 6, "merge cancelled by HELLO");
      expect_retired(0, id + 1, 6, "split cancelled by HELLO");
    end else if (reset_side == 1) begin
      expect_commit(0, id, 1, 20, "merge broken by HELLO");
      expect_commit(0, id + 1, 1, 20, "split of the broken merge");
    end else if (step >= 2) begin
      int split_round;
      int hello_round;
      hello_round = number_at(survivor, released + 2);
      wait_number(1, hello_round + 3, 10);
      split_round = first_action(1, 0, ActSplit, go_round + 2);
      link_note($sformatf("dut_b splits the broken merge in round %0d", split_round));
      if (split_round < 0 || split_round > hello_round + 2)
        fail("dut_b did not split the broken merge at its next decision");
    end else wait_cycles(2 * RoundCycles);
    expect_link_errors(survivor, -1, 1, "after the HELLO");
    clear_link_cause(survivor);

    // Both blocks merge again on the same patches and contexts
    link_restart(reset_side, 48, 16);
    number = number_at(0, cycle);
    push_pair(0, 0, 0, 0, 0, 0, id + 2, partner_id + 2);
    expect_commit(0, id + 2, 0, 20, "merge after the reset");
    expect_commit(0, id + 3, 0, 20, "its split");
    expect_same_rounds(0, 0, number, 3, "merge after the reset");
    expect_link_errors(0, 0, 0, "after the merge that followed the reset");
    expect_link_errors(1, 0, 0, "after the merge that followed the reset");
  end
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Reset under traffic while the neighbor holds a pending merge
//--------------------------------------------------------------------------

task automatic link_reset_under_traffic_test();
  longint go, low;
  int go_round, hold, number;
  hold = 1 + draw(0, 40);
  link_start();

  // Local merges on both blocks, and a merge owned by dut_b across the link
  for (int side = 0; side < NumBlocks; side++) begin
    push(side, instr_merge(OpMergeZz, 4, 5, 3, 50 + 10 * side, 4, PauliX));
    push(side, instr_split(4, 5, 3, 51 + 10 * side, 5, PauliZ));
    intend_random(side, 50 + 10 * side, merge_rounds(side, 4, 5));
    intend_random(side, 51 + 10 * side, 1);
  end
  push_pair(1, 1, 0, 0, 0, 0, 20, 220);
  wait_wire(1, KindGo, 1, 0, 6, "GO of dut_b", go);
  if (go < 0) return;
  go_round = number_at(1, go);

  // Reset dut_a at a drawn point of the handshake or the merge
  low = cycle_at(1, go_round, 2) + draw(0, 3 * RoundCycles);
  link_note($sformatf(
            "resetting dut_a in round %0d phase %0d for %0d cycles",
            number_at(
                0, low
            ),
            phase_at(
                0, low
            ),
            hold
            ));
  for (int id = 50; id <= 51; id++) intents[0][id].valid = 1'b0;
  reset_window(0, low, low + hold);

  // dut_b finishes everything, the cross-instance pair as unreliable
  expect_commit(1, 20, 1, 25, "merge across the reset");
  expect_commit(1, 21, 1, 25, "its split");
  expect_commit(1, 60, 0, 25, "local merge of dut_b");
  expect_commit(1, 61, 0, 25, "its split");
  expect_link_errors(1, -1, 1, "after the HELLO of dut_a");

  // dut_a realigns and merges again, locally and across the link
  link_restart(0, 48, 16);
  number = number_at(0, cycle);
  push(0, instr_merge(OpMergeZz, 4, 5, 3, 52, 4, PauliX));
  push(0, instr_split(4, 5, 3, 53, 5, PauliZ));
  intend_random(0, 52, merge_rounds(0, 4, 5));
  intend_random(0, 53, 1);
  push_pair(1, 1, 0, 0, 0, 0, 22, 222);
  expect_commit(1, 22, 0, 25, "merge after the reset");
  expect_commit(1, 23, 0, 25, "its split");
  expect_commit(0, 52, 0, 25, "local merge of dut_a after the reset");
  expect_same_rounds(0, 0, number, 3, "merge after the reset");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Helpers for the grant tests below
//--------------------------------------------------------------------------

// Measures whose final records wait until released, so that each keeps its
// commit entry. They take turns on the given patches and contexts.
task automatic hold_entries(input int side, input int first_id, input int count,
                            input int patches[$], input int contexts[$]);
  for (int i = 0; i < count; i++) begin
    int patch;
    patch = patches[i%patches.size()];
    push(side, instr_measure(patch, 0, contexts[i%contexts.size()], first_id + i, patch, PauliX));
    intend(side, first_id + i, 1'(draw(side, 2)), 0, 1'b0, 1'b0, 1, 1, 1000);
  end
endtask

task automatic release_held(input int side, input int first_id, input int count);
  for (int id = first_id; id < first_id + count; id++) begin
    intents[side][id].delay_frames = 1;
    if (intents[side][id].delay_left > 1) intents[side][id].delay_left = 1;
  end
endtask

function automatic int measures_seen(int side, int patches[$], int from_number);
  int n;
  n = 0;
  foreach (patches[i]) n += action_rounds(side, patches[i], ActMeasureZ, from_number, 65535);
  return n;
endfunction

// Wait until the given measures have all run, and give up after some rounds
task automatic wait_measures(input int side, input int patches[$], input int from_number,
                             input int count, output bit done);
  for (int wait_rounds = 0; wait_rounds < 60; wait_rounds++) begin
    if (measures_seen(side, patches, from_number) >= count) break;
    wait_cycles(RoundCycles);
  end
  done = measures_seen(side, patches, from_number) >= count;
  if (!done)
    fail($sformatf(
         "block %0d: only %0d of %0d held measures ran",
         side,
         measures_seen(
             side, patches, from_number
         ),
         count
         ));
endtask

// Round number of the first mask frame from a round on in which a patch shows
// an action, waiting for it for some rounds
task automatic wait_action(input int side, input int patch, input int action, input int from_number,
                           input int rounds, output int number);
  longint limit;
  limit  = cycle + rounds * RoundCycles;
  number = first_action(side, patch, action, from_number);
  while (number < 0 && cycle < limit) begin
    @(negedge clk);
    number = first_action(side, patch, action, from_number);
  end
endtask

task automatic expect_no_action(input int side, input int number, input int patch, input int action,
                                input string what);
  int index;
  index = mask_frame_of(side, number);
  if (index >= 0 && action_in(side, index, patch) == action)
    fail($sformatf("block %0d: %s in round %0d", side, what, number));
endtask

//--------------------------------------------------------------------------
// GO and SPLIT-GO beside an older local request whose context is open
//--------------------------------------------------------------------------

// Fifteen of dut_a's sixteen commit entries are held, the last one by a
// measure on context 2. In the round of that measure the test pushes another
// measure on context 2 and then the owner's merge or split. At the next
// phase 0 both request. Context 2 is still open, so the measure is not
// granted and takes no entry, and the owner's request takes the last one.
task automatic open_context_race(input bit split, input int first_id, output int open_round);
  int held_patches [$] = '{1, 3, 4, 6, 7};
  int held_contexts[$] = '{1, 3};
  bit done;
  open_round = -1;
  hold_entries(0, first_id, 14, held_patches, held_contexts);
  wait_measures(0, held_patches, number_at(0, cycle), 14, done);
  if (!done) return;
  push(0, instr_measure(2, 0, 2, first_id + 14, 2, PauliX));
  intend(0, first_id + 14, 1'(draw(0, 2)), 0, 1'b0, 1'b0, 1, 1, 1000);
  wait_action(0, 2, ActMeasureZ, number_at(0, cycle), 4, open_round);
  if (open_round < 0) begin
    fail("the measure on context 2 never ran");
    return;
  end
  link_note($sformatf(
            "context 2 measures in round %0d and stays open at the next phase 0", open_round));

  // Older measure on the open context, then the owner's request
  wait_number(0, open_round, 8);
  push(0, instr_measure(5, 0, 2, first_id + 15, 5, PauliX));
  intend(0, first_id + 15, 1'(draw(0, 2)), 0, 1'b0, 1'b0, 1, 1);
  push_cross(0, split ? OpSplit : OpMergeZz, 0, 0, split ? 2 : 1, RoleOwner, 0);
  if (number_at(0, cycle) != open_round || phase_at(0, cycle) > 55) begin
    fail("the pushes did not complete in the round of the open context");
    open_round = -1;
  end
endtask

// The owner's beat leaves in the decision after the pushes, both blocks act
// two rounds later, and the older measure waits for an entry.
task automatic expect_race_won(input int open_round, input int kind, input int action,
                               input string what);
  longint beat;
  int beat_round, start_a, start_b;
  wait_wire(0, kind, 0, cycle_at(0, open_round, 0), 4, what, beat);
  if (beat < 0) begin
    link_note($sformatf(
              "the older measure on context 2 ran in round %0d instead",
              first_action(
                  0, 5, ActMeasureZ, open_round
              )
              ));
    return;
  end
  beat_round = number_at(0, beat);
  if (beat_round != open_round + 1)
    fail($sformatf("%s left in round %0d, expected %0d", what, beat_round, open_round + 1));
  wait_number(0, beat_round + 3, 10);
  start_a = first_action(0, 0, action, beat_round);
  start_b = first_action(1, 0, action, beat_round);
  link_note($sformatf("after %s, round %0d on dut_a and %0d on dut_b", what, start_a, start_b));
  if (start_a != beat_round + 2 || start_b != beat_round + 2)
    fail($sformatf("the blocks did not act two rounds after %s", what));
  expect_no_action(0, open_round + 2, 5, ActMeasureZ, "the measure on the open context ran");
  expect_no_action(0, open_round + 3, 5, ActMeasureZ, $sformatf(
                   "the older measure ran with the entry that %s took", what));
endtask

task automatic link_go_late_context_test();
  int open_round;
  link_start();
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 202, RolePartner, 0);
  open_context_race(1'b0, 40, open_round);
  if (open_round < 0) return;
  expect_race_won(open_round, KindGo, ActMergeZz, "GO");

  // Release the entries, split and drain
  release_held(0, 40, 15);
  push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
  expect_commit(0, 1, 0, 20, "merge");
  expect_commit(0, 2, 0, 20, "split");
  expect_commit(0, 55, 0, 20, "older measure");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

task automatic link_split_go_late_context_test();
  int open_round;
  link_start();

  // The merge runs and commits, and its split comes later
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 202, RolePartner, 0);
  expect_commit(0, 1, 0, 20, "merge");
  open_context_race(1'b1, 40, open_round);
  if (open_round < 0) return;
  expect_race_won(open_round, KindSplitGo, ActSplit, "SPLIT-GO");
  release_held(0, 40, 15);
  expect_commit(0, 2, 0, 20, "split");
  expect_commit(0, 55, 0, 20, "older measure");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// HELLO at phase 0 beside a younger local request
//--------------------------------------------------------------------------

// Fifteen of dut_a's sixteen commit entries are held. dut_a's owner merge has
// dut_b's READY latched, and a younger local measure requests at the same
// phase 0, in which dut_a decodes dut_b's HELLO. The HELLO takes the merge's
// request out of that decision, so the measure gets the last entry.
task automatic link_hello_phase0_entries_test();
  int held_patches [$] = '{1, 2, 3, 4, 6, 7};
  int held_contexts[$] = '{1, 3};
  int ready_round, measure_round;
  longint ready;
  bit done;
  link_start();
  hold_entries(0, 40, 15, held_patches, held_contexts);
  wait_measures(0, held_patches, LinkStartRound, 15, done);
  if (!done) return;

  // Partner's READY, then the owner's merge and the younger measure
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 202, RolePartner, 0);
  wait_wire(1, KindReady, 0, cycle, 4, "READY of dut_b", ready);
  if (ready < 0) return;
  ready_round = number_at(0, ready);
  fork
    begin
      push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
      push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
      push(0, instr_measure(5, 0, 2, 60, 5, PauliX));
      intend(0, 60, 1'(draw(0, 2)), 0, 1'b0, 1'b0, 1, 1);
      if (number_at(0, cycle) != ready_round)
        fail("the pushes did not complete in the round of the READY");
    end
    // HELLO on the wire in phase 63, decoded by dut_a in phase 0
    reset_window(1, cycle_at(0, ready_round, 20), cycle_at(0, ready_round, 62));
  join
  wait_number(0, ready_round + 3, 10);
  if (wire_count(0, KindGo, 0, cycle_at(0, ready_round, 0), cycle) != 0)
    fail("dut_a sent GO although the HELLO came in its decision cycle");
  measure_round = first_action(0, 5, ActMeasureZ, ready_round);
  link_note($sformatf("the younger measure runs in round %0d", measure_round));
  if (measure_round != ready_round + 2)
    fail($sformatf(
         "the younger measure ran in round %0d, expected %0d with the entry the merge left",
         measure_round,
         ready_round + 2
         ));
  expect_retired(0, 1, 4, "merge retired by HELLO");
  expect_retired(0, 2, 4, "split retired by HELLO");
  expect_link_errors(0, -1, 1, "after the HELLO");
  release_held(0, 40, 15);
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Owner's merge behind a held patch and behind a rotation
//--------------------------------------------------------------------------

// dut_b's READY of tag 0 is latched early. On dut_a the owner's merge waits
// first behind an S conditional that holds patch 0 until a measure commits,
// and a second time behind a rotation of patch 0. After the release in round
// c the merge requests at phase 0 of round c+1. Behind the rotation, whose
// rounds are a to a+2, it requests at phase 0 of round a+1, so that it starts
// right after the rotation.
task automatic link_go_after_hold_test();
  longint go, issued;
  int go_round, release_round, rotate_round, start_a, start_b;
  link_start();

  // Held patch
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 202, RolePartner, 0);
  push(0, instr_measure(1, 0, 1, 30, 1, PauliX));
  intend(0, 30, 1'b1, 0, 1'b0, 1'b0, 1, 1);
  push(0, instr_cond_gate(0, 30, 0, CondIf1, 3, 77));
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
  while (issues_with_tag(0, 77) == 0) @(posedge clk);
  issued = seq_a.issue_cycle[issue_count(0)-1];
  release_round = number_at(0, issued + 1);
  link_note($sformatf(
            "S issued in phase %0d of round %0d, patch 0 released",
            phase_at(
                0, issued
            ),
            number_at(
                0, issued
            )
            ));
  wait_wire(0, KindGo, 0, issued, 4, "GO behind the held patch", go);
  if (go < 0) return;
  go_round = number_at(0, go);
  if (go_round != release_round + 1)
    fail($sformatf(
         "GO behind the held patch left in round %0d, expected %0d", go_round, release_round + 1));
  expect_commit(0, 1, 0, 20, "merge behind the held patch");
  expect_commit(0, 2, 0, 20, "its split");
  start_a = first_action(0, 0, ActMergeZz, go_round);
  start_b = first_action(1, 0, ActMergeZz, go_round);
  if (start_a != go_round + 2 || start_b != go_round + 2)
    fail($sformatf(
         "the merge started in round %0d on dut_a and %0d on dut_b, expected %0d",
         start_a,
         start_b,
         go_round + 2
         ));

  // Rotation
  push_cross(1, OpMergeZz, 0, 0, 203, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 204, RolePartner, 0);
  wait_cycles(RoundCycles);
  push(0, instr_rotate(0));
  push_cross(0, OpMergeZz, 0, 0, 3, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 0, 4, RoleOwner, 0);
  wait_action(0, 0, ActRotate, number_at(0, cycle), 4, rotate_round);
  if (rotate_round < 0) begin
    fail("the rotation of patch 0 never ran");
    return;
  end
  wait_wire(0, KindGo, 0, cycle_at(0, rotate_round - 1, 0), 6, "GO behind the rotation", go);
  if (go < 0) return;
  go_round = number_at(0, go);
  link_note($sformatf("rotation from round %0d, GO in round %0d", rotate_round, go_round));
  if (go_round != rotate_round + 1)
    fail($sformatf(
         "GO behind the rotation left in round %0d, expected %0d", go_round, rotate_round + 1));
  expect_commit(0, 3, 0, 20, "merge behind the rotation");
  expect_commit(0, 4, 0, 20, "its split");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

// The same with the owner's split of a running merge as the withdrawn
// request. The HELLO breaks the pairing, so the split needs an entry of its
// own at a later decision and the merge stays merged until one is free.
task automatic link_hello_phase0_split_entries_test();
  int held_patches [$] = '{1, 2, 3, 4, 6, 7};
  int held_contexts[$] = '{1, 3};
  int push_round, measure_round, split_round;
  bit done;
  link_start();
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 202, RolePartner, 0);
  expect_commit(0, 1, 0, 20, "merge");
  hold_entries(0, 40, 15, held_patches, held_contexts);
  wait_measures(0, held_patches, LinkStartRound, 15, done);
  if (!done) return;

  // Owner's split and a younger measure, then HELLO decoded at phase 0
  wait_phase_window(0, 8, 12);
  push_round = number_at(0, cycle);
  fork
    begin
      push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
      push(0, instr_measure(5, 0, 2, 60, 5, PauliX));
      intend(0, 60, 1'(draw(0, 2)), 0, 1'b0, 1'b0, 1, 1);
      if (number_at(0, cycle) != push_round) fail("the pushes did not complete in one round");
    end
    reset_window(1, cycle_at(0, push_round, 20), cycle_at(0, push_round, 62));
  join
  wait_number(0, push_round + 3, 10);
  if (wire_count(0, KindSplitGo, 0, cycle_at(0, push_round, 0), cycle) != 0)
    fail("dut_a sent SPLIT-GO although the HELLO came in its decision cycle");
  measure_round = first_action(0, 5, ActMeasureZ, push_round);
  link_note($sformatf("the younger measure runs in round %0d", measure_round));
  if (measure_round != push_round + 2)
    fail($sformatf(
         "the younger measure ran in round %0d, expected %0d with the entry the split left",
         measure_round,
         push_round + 2
         ));
  expect_no_action(0, push_round + 2, 0, ActSplit, "the broken merge split without an entry");
  expect_link_errors(0, -1, 1, "after the HELLO");

  // Free the entries, and the broken merge splits
  release_held(0, 40, 15);
  wait_action(0, 0, ActSplit, push_round, 12, split_round);
  link_note($sformatf("the broken merge splits in round %0d", split_round));
  if (split_round < 0) fail("the broken merge never split");
  expect_commit(0, 2, 1, 20, "split of the broken merge");
  expect_commit(0, 60, 0, 20, "younger measure");
  link_note($sformatf(
            "the younger measure ran in round %0d", first_action(0, 5, ActMeasureZ, push_round)));
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Two merges of one tag at the heads of their queues
//--------------------------------------------------------------------------

// M1 and M3 use tag 0 on different patches and contexts, so both head their
// queues at once on each block. The tag carries one pairing at a time, so M3
// pairs only after M1 has split, with a READY of the toggled epoch.
task automatic link_tag_order_test();
  longint go_1, go_3;
  int split_1, start_3;
  link_start();
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  push_pair(0, 0, 2, 1, 2, 1, 3, 203);
  wait_wire(0, KindGo, 0, 0, 6, "GO of M1", go_1);
  if (go_1 < 0) return;
  wait_wire(0, KindGo, 0, go_1 + 1, 20, "GO of M3", go_3);
  if (go_3 < 0) return;
  expect_commit(0, 1, 0, 20, "M1");
  expect_commit(0, 2, 0, 20, "split of M1");
  expect_commit(0, 3, 0, 20, "M3");
  expect_commit(0, 4, 0, 20, "split of M3");
  if (wire_count(0, KindGo, 0, go_1 + 1, go_3 - 1) != 0)
    fail("dut_a sent a second GO on tag 0 while M1 held it");
  if (beat_epoch(wire_beats[0][wire_find(0, KindGo, 0, go_3)]) != 1'b1)
    fail("the GO of M3 does not carry epoch 1");
  split_1 = first_action(0, 0, ActSplit, LinkStartRound);
  start_3 = first_action(0, 2, ActMergeZz, LinkStartRound);
  link_note($sformatf("M1 splits in round %0d, M3 starts in round %0d", split_1, start_3));
  if (split_1 < 0 || start_3 <= split_1) fail("M3 started before M1 had split");
  expect_same_rounds(0, 0, LinkStartRound, 3, "M1");
  expect_same_rounds(2, 2, split_1, 0, "M3");
  expect_link_errors(0, 0, 0, "after both merges");
  expect_link_errors(1, 0, 0, "after both merges");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Partner's split pushed after its pairing has split
//--------------------------------------------------------------------------

// A partner's split that heads its queue once its pairing has gone leaves
// the queue with no effect, and the instructions behind it go on. The
// rotation behind it must run in the round after the next phase 0.
task automatic late_split_then_rotate(input int patch, input int tag, input int ctx, input int id,
                                      input string what);
  int push_round, rotate_round, splits_before;
  splits_before = action_rounds(1, patch, ActSplit, LinkStartRound, 65535);
  wait_phase_window(1, 8, 30);
  push_round = number_at(1, cycle);
  push_cross(1, OpSplit, patch, ctx, id, RolePartner, tag);
  push(1, instr_rotate(patch));
  wait_action(1, patch, ActRotate, push_round, 6, rotate_round);
  link_note($sformatf(
            "%s: pushed in round %0d, the rotation behind it runs in round %0d",
            what,
            push_round,
            rotate_round
            ));
  if (rotate_round != push_round + 2)
    fail($sformatf(
         "%s: the rotation behind it ran in round %0d, expected %0d",
         what,
         rotate_round,
         push_round + 2
         ));
  if (action_rounds(1, patch, ActSplit, LinkStartRound, 65535) != splits_before)
    fail($sformatf("%s: patch %0d of dut_b split again", what, patch));
endtask

task automatic link_partner_split_late_test();
  longint go;
  int split_a, split_b, go_round, merge_a, merge_b;
  link_start();

  // M1 on tag 0, with the partner's split left out
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  expect_commit(0, 1, 0, 20, "M1");
  expect_commit(0, 2, 0, 20, "split of M1");
  split_a = first_action(0, 0, ActSplit, LinkStartRound);
  split_b = first_action(1, 0, ActSplit, LinkStartRound);
  if (split_a < 0 || split_a != split_b)
    fail($sformatf(
         "M1 split in round %0d on dut_a and %0d on dut_b without the partner's instruction",
         split_a,
         split_b
         ));
  late_split_then_rotate(0, 0, 0, 202, "split of M1 after its SPLIT-GO");

  // M3 on tag 0, again without the partner's split
  push_cross(0, OpMergeZz, 0, 0, 3, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 0, 4, RoleOwner, 0);
  push_cross(1, OpMergeZz, 4, 2, 203, RolePartner, 0);
  expect_commit(0, 3, 0, 20, "M3");
  expect_commit(0, 4, 0, 20, "split of M3");

  // M5 takes tag 0 on other patches and stays merged, then the split of M3
  push_cross(0, OpMergeZz, 2, 1, 5, RoleOwner, 0);
  push_cross(1, OpMergeZz, 2, 1, 205, RolePartner, 0);
  push_cross(1, OpSplit, 2, 1, 206, RolePartner, 0);
  wait_wire(0, KindGo, 0, cycle, 6, "GO of M5", go);
  if (go < 0) return;
  go_round = number_at(0, go);
  wait_number(1, go_round + 2, 10);
  late_split_then_rotate(4, 0, 2, 204, "split of M3 while M5 holds tag 0");
  merge_a = first_action(0, 2, ActMergeZz, go_round);
  merge_b = first_action(1, 2, ActMergeZz, go_round);
  if (merge_a != go_round + 2 || merge_b != go_round + 2)
    fail($sformatf(
         "M5 started in round %0d on dut_a and %0d on dut_b, expected %0d",
         merge_a,
         merge_b,
         go_round + 2
         ));

  // M5 splits on both blocks in one round
  push_cross(0, OpSplit, 2, 1, 6, RoleOwner, 0);
  expect_commit(0, 5, 0, 20, "M5");
  expect_commit(0, 6, 0, 20, "split of M5");
  split_a = first_action(0, 2, ActSplit, go_round);
  split_b = first_action(1, 2, ActSplit, go_round);
  if (split_a < 0 || split_a != split_b)
    fail($sformatf("M5 split in round %0d on dut_a and %0d on dut_b", split_a, split_b));
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Partner's split pushed after a HELLO has broken its pairing
//--------------------------------------------------------------------------

task automatic link_partner_split_after_hello_test();
  longint go, released;
  int go_round, hello_round, split_b;
  link_start();
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  wait_wire(0, KindGo, 0, 0, 6, "GO of the merge", go);
  if (go < 0) return;
  go_round = number_at(0, go);

  // dut_a resets in merge round 1, and dut_b decodes its HELLO in that round
  released = cycle_at(0, go_round + 2, 26);
  reset_window(0, cycle_at(0, go_round + 2, 20), released);
  hello_round = number_at(1, released + 2);
  wait_number(1, hello_round + 3, 10);
  split_b = first_action(1, 0, ActSplit, go_round);
  link_note($sformatf("dut_b leaves the broken merge with a split in round %0d", split_b));
  if (split_b != hello_round + 2)
    fail($sformatf(
         "dut_b split the broken merge in round %0d, expected %0d", split_b, hello_round + 2));
  expect_link_errors(1, -1, 1, "after the HELLO broke its pairing");
  late_split_then_rotate(0, 0, 0, 202, "split of the broken merge");
  link_restart(0, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// HELLO decoded in phase 63 of a merge round
//--------------------------------------------------------------------------

// B partners a merge of length 3 and resets in its first merge round, so
// that A decodes B's HELLO in phase 63. A HELLO of phase 63 withdraws the
// other requests of its link from the next decision, but A's split of the
// broken merge is decided there: A merges in the first two merge rounds and
// splits in the third.
task automatic link_hello_at_phase63_split_test();
  longint go, released;
  int go_round;
  link_start();
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  wait_wire(0, KindGo, 0, 0, 4, "GO of dut_a", go);
  if (go < 0) return;
  go_round = number_at(0, go);

  // HELLO on the wire in phase 62 of merge round 1, decoded in phase 63
  released = cycle_at(0, go_round + 2, 61);
  reset_window(1, cycle_at(0, go_round + 2, 20), released);
  wait_cycles(4);
  expect_hello(1, released);

  expect_commit(0, 1, 1, 20, "broken merge");
  expect_commit(0, 2, 1, 20, "split of the broken merge");
  expect_action(0, go_round + 2, 0, ActMergeZz);
  expect_action(0, go_round + 3, 0, ActMergeZz);
  expect_action(0, go_round + 4, 0, ActSplit);
  expect_link_errors(0, -1, 1, "after the HELLO broke the merge");
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Retire of a cancelled GO after a record with frame flips
//--------------------------------------------------------------------------

// The owner's merge takes a non-final record with both frame flips after its
// GO, then a HELLO cancels the GO before the merge starts. The retire must
// leave the frame of the patch as it was.
task automatic link_retire_frame_test();
  longint ready;
  logic [31:0] frame_before, frame_after, errors;
  int ready_round;
  link_start();
  read_reg(0, RegFrame, frame_before);
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  wait_wire(1, KindReady, 0, 0, 4, "READY of dut_b", ready);
  if (ready < 0) return;
  ready_round = number_at(0, ready);

  // dut_b's HELLO reaches dut_a in phase 9 of the grant round
  fork
    reset_window(1, cycle_at(0, ready_round, 20), cycle_at(0, ready_round + 1, 6));
    begin
      wait_number(0, ready_round + 1, 2);
      link_note("sending a record of ID 1 with both frame flips");
      queue_record(0, correction(1, 1'b0, 1'b1, 1'b1, 1'b1, session_of[0]));
    end
  join
  if (wire_count(0, KindGo, 0, cycle_at(0, ready_round + 1, 0), cycle) == 0)
    fail("dut_a sent no GO in the round after the READY");
  expect_retired(0, 1, 4, "merge whose GO the HELLO cancelled");
  expect_retired(0, 2, 4, "split of that merge");
  read_reg(0, RegFrame, frame_after);
  link_note($sformatf(
            "FRAME of dut_a is %08h before the merge and %08h after", frame_before, frame_after));
  if (frame_after !== frame_before) fail("the retire changed the frame");
  read_reg(0, RegCntDecoderErr, errors);
  if (errors !== 0) fail($sformatf("dut_a dropped %0d correction records", errors));
  expect_link_errors(0, 1, 1, "after the cancel");
  clear_link_cause(0);
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Report timeouts of two tags in the same cycles
//--------------------------------------------------------------------------

// Two merges run the same rounds, and dut_b reads out past dut_a's deadline
// plus timeout, so every round of both times out in one cycle. Each timeout
// must count once.
task automatic link_timeouts_one_cycle_test();
  longint go;
  link_start(20, 40, LinkTimeoutMin);

  // Hold the seam words of both partner contexts to dut_b's deadline
  for (longint index = round_now(1); index < round_now(1) + 40; index++) begin
    readout_hook_t hook;
    hook = '{skip: '0, late: '0, at_edge: '0, late_phase: 0};
    for (int ctx = 1; ctx <= 2; ctx++) begin
      hook.at_edge[seam_base(ctx)/16] = 1'b1;
      hook.at_edge[(seam_base(ctx)+31)/16] = 1'b1;
    end
    hooks[1][index] = hook;
  end
  push_pair(0, 0, 0, 0, 2, 1, 1, 201);
  push_pair(0, 1, 4, 2, 4, 2, 3, 203);
  wait_wire(0, KindGo, 1, 0, 8, "GO of tag 1", go);
  if (go < 0) return;
  if (wire_count(0, KindGo, 0, go - 4, go + 4) != 1)
    fail("the GO of tag 0 did not leave beside the GO of tag 1");
  expect_commit(0, 1, 1, 20, "merge of tag 0");
  expect_commit(0, 2, 1, 20, "split of tag 0");
  expect_commit(0, 3, 1, 20, "merge of tag 1");
  expect_commit(0, 4, 1, 20, "split of tag 1");
  expect_link_errors(0, 8, 1, "after four rounds of both tags timed out");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Link errors on both links in one cycle
//--------------------------------------------------------------------------

// Read CNT_LINK_ERR of dut_a in a chosen cycle
task automatic link_errors_at(input longint at_cycle, output int count);
  bit cause;
  wait_cycle(at_cycle);
  read_link_errors(0, count, cause);
endtask

// Compare the rise of CNT_LINK_ERR of dut_a over the cycles around one cycle
task automatic expect_errors_around(input longint at_cycle, input int earlier, input int rise,
                                    input string what);
  int after;
  link_errors_at(at_cycle + 10, after);
  link_note($sformatf("CNT_LINK_ERR rose by %0d over %s", after - earlier, what));
  if (after - earlier != rise)
    fail($sformatf(
         "CNT_LINK_ERR of dut_a rose by %0d over %s in cycle %0d, expected %0d",
         after - earlier,
         what,
         at_cycle,
         rise
         ));
endtask

// A beat of neighbor_w on dut_a's west link that must leave in a given cycle
task automatic expect_neighbor_sent(input longint at_cycle, input string what);
  bit found;
  found = 1'b0;
  foreach (neighbor_w.sent_cycle[i]) if (neighbor_w.sent_cycle[i] == at_cycle) found = 1'b1;
  if (!found) fail($sformatf("neighbor_w did not send %s in cycle %0d", what, at_cycle));
endtask

// neighbor_w sends no report for a tag, so every round times out
task automatic skip_reports(int tag);
  for (int k = 0; k <= 3; k++) neighbor_w.set_partner_round(tag, k, 1'b0, 1'b0, 1'b1);
endtask

// dut_b resets so that dut_a decodes its HELLO in a given cycle, which
// cancels the partner that dut_a holds on the east link
task automatic hello_from_b_at(input longint decode_cycle);
  reset_window(1, decode_cycle - 30, decode_cycle - 2);
  wait_cycle(decode_cycle);
  if (wire_count(1, KindHello, 0, decode_cycle - 1, decode_cycle - 1) != 1)
    fail($sformatf("the HELLO of dut_b was not on the wire in cycle %0d", decode_cycle - 1));
endtask

// dut_a decodes an unexpected or counted control beat on each link in the
// same cycle, first alone and then beside two and three report timeouts of
// its own merges with neighbor_w, which skips every report. Each link counts
// its own event, so the pair adds 2, and the four and five events of a cycle
// add 4.
task automatic link_errors_both_links_test();
  longint ready, go[3], target;
  int number, earlier, index, go_round, late_round;
  int timeout_phase;
  link_start(48, 48, LinkTimeoutMin);
  timeout_phase = 48 + 3 + LinkTimeoutMin;

  // Partners on tag 0 at both ends of the inner link, so that each READY
  // meets a held partner
  link_note("pushing a partner merge on tag 0 at both ends of the inner link");
  push(0, instr_cross(OpMergeZz, 6, 3, 90, RolePartner, LinkEast, 0, PauliI));
  push(0, instr_cross(OpSplit, 6, 3, 91, RolePartner, LinkEast, 0, PauliI));
  push(1, instr_cross(OpMergeZz, 6, 3, 92, RolePartner, LinkWest, 0, PauliI));
  push(1, instr_cross(OpSplit, 6, 3, 93, RolePartner, LinkWest, 0, PauliI));
  wait_wire(1, KindReady, 0, cycle, 4, "READY of dut_b", ready);
  if (ready < 0) return;

  // A READY of dut_b and a GO of neighbor_w decoded in the same cycle
  number = number_at(0, ready) + 2;
  target = cycle_at(0, number, phase_at(0, ready));
  link_note($sformatf("both links carry an unexpected control beat in cycle %0d", target));
  neighbor_w.send_at(go_beat(3, 1'b0, 3), target);
  link_errors_at(target - 10, earlier);
  expect_errors_around(target, earlier, 2, "a READY and a GO on the two links");
  if (wire_count(1, KindReady, 0, target, target) != 1)
    fail($sformatf("dut_b sent no READY on tag 0 in cycle %0d", target));
  expect_neighbor_sent(target, "the GO on tag 3");

  // Owner merges on the west link, tags 0 and 1 in the same rounds and tag 2
  // two rounds later
  neighbor_w.act_as_partner(0, 3);
  neighbor_w.act_as_partner(1, 3);
  skip_reports(0);
  skip_reports(1);
  for (int t = 0; t < 3; t++) begin
    push(0, instr_cross(OpMergeZz, 2 * t, t, 10 + 2 * t, RoleOwner, LinkWest, t, PauliX));
    push(0, instr_cross(OpSplit, 2 * t, t, 11 + 2 * t, RoleOwner, LinkWest, t, PauliZ));
    add_cross_op(0, 10 + 2 * t, 2 * t, 1'b0);
    add_cross_op(0, 11 + 2 * t, 2 * t, 1'b1);
  end
  for (int t = 0; t < 2; t++) begin
    neighbor_w.wait_beat(KindGo, t, cycle, 4 * RoundCycles, index);
    if (index < 0) begin
      fail($sformatf("dut_a sent no GO on tag %0d of its west link", t));
      return;
    end
    go[t] = neighbor_w.received_cycle[index];
  end
  neighbor_w.act_as_partner(2, 3);
  skip_reports(2);
  neighbor_w.wait_beat(KindGo, 2, cycle, 4 * RoundCycles, index);
  if (index < 0) begin
    fail("dut_a sent no GO on tag 2 of its west link");
    return;
  end
  go[2] = neighbor_w.received_cycle[index];
  go_round = number_at(0, go[0]);
  late_round = number_at(0, go[2]);
  link_note($sformatf("GO of tags 0 and 1 in round %0d, of tag 2 in round %0d", go_round, late_round
            ));
  if (number_at(0, go[1]) != go_round || late_round != go_round + 2) begin
    fail("the GOs of the west link did not leave in the rounds planned");
    return;
  end

  // Merge round k after GO in round g is round g+1+k, and times out in the
  // round after it. Two timeouts with the two link events make four.
  target = cycle_at(0, go_round + 3, timeout_phase);
  link_note($sformatf("two timeouts and a beat on each link in cycle %0d", target));
  fork
    hello_from_b_at(target);
    begin
      wait_cycle(target - 20);
      neighbor_w.send_at(go_beat(3, 1'b0, 3), target - 1);
      link_errors_at(target - 12, earlier);
    end
  join
  expect_errors_around(target, earlier, 4, "two timeouts, a HELLO and a GO");
  expect_neighbor_sent(target - 1, "the GO on tag 3");

  // Hold the partner again, after the quiet time of dut_b
  wait_number(0, go_round + 4, 20);
  link_note("pushing the partner merge of dut_a on tag 0 again");
  push(0, instr_cross(OpMergeZz, 6, 3, 94, RolePartner, LinkEast, 0, PauliI));
  push(0, instr_cross(OpSplit, 6, 3, 95, RolePartner, LinkEast, 0, PauliI));
  wait_wire(0, KindReady, 0, cycle, 2, "READY of dut_a again", ready);
  if (ready < 0) return;

  // Three timeouts with the two link events make five, which add 4
  target = cycle_at(0, go_round + 5, timeout_phase);
  link_note($sformatf("three timeouts and a beat on each link in cycle %0d", target));
  fork
    hello_from_b_at(target);
    begin
      wait_cycle(target - 20);
      neighbor_w.send_at(go_beat(3, 1'b0, 3), target - 1);
      link_errors_at(target - 12, earlier);
    end
  join
  expect_errors_around(target, earlier, 4, "three timeouts, a HELLO and a GO");
  expect_neighbor_sent(target - 1, "the GO on tag 3");

  // Every merge and split commits unreliable without reports
  for (int id = 10; id < 16; id++) expect_commit(0, id, 1, 20, "west link operation");
  link_restart(1, 48, LinkTimeoutMin);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Broken owner merge with no split queued
//--------------------------------------------------------------------------

// dut_a owns a merge of length 3 and has not pushed its split. dut_b resets
// so that dut_a decodes its HELLO in a chosen round and phase after the GO,
// which breaks the started merge. The broken merge requests its own split at
// the next phase 0, so patch 0 shows split in the round decided there, the
// merge's active rounds end with the round before it, and ID 1 commits as
// unreliable once that round has closed. A non-Pauli conditional on the
// merge times the commit at the issue port.
task automatic broken_no_split_case(input int pair, input int merge_id, input int after_go,
                                    input int hello_phase, input int deadline);
  longint go, hello, merge_commit;
  int go_round, hello_round, split_round, last_active, commit_round, commit_phase;
  int tag_if1, tag_if0, patch;
  patch   = 2 * pair;
  tag_if1 = 8'hA0 + 2 * merge_id;
  tag_if0 = tag_if1 + 1;
  push_pair(0, pair, patch, pair, patch, pair, merge_id, 200 + merge_id, 1'b0);
  push(0, instr_cond_gate(5, merge_id, 0, CondIf0, 3, tag_if0));
  push(0, instr_cond_gate(6, merge_id, 0, CondIf1, 3, tag_if1));
  wait_wire(0, KindGo, pair, cycle, 4, "GO of dut_a", go);
  if (go < 0) return;
  go_round = number_at(0, go);

  // Merge rounds run from the round after next of the GO
  hello_round = go_round + after_go;
  split_round = hello_round + 2;
  last_active = split_round - 1 < go_round + 4 ? split_round - 1 : go_round + 4;
  hello = cycle_at(0, hello_round, hello_phase);
  link_note($sformatf(
            "dut_a decodes the HELLO in cycle %0d, phase %0d of round %0d, merge rounds from %0d",
            hello,
            hello_phase,
            hello_round,
            go_round + 2
            ));
  reset_window(1, hello - 12, hello - 2);
  expect_commit(0, merge_id, 1, 12, "broken merge with no split");
  wait_number(0, split_round + 2, 10);

  // Split in the round decided at the phase 0 after the HELLO
  for (int number = go_round + 2; number < split_round; number++)
    expect_action(0, number, patch, ActMergeZz);
  expect_action(0, split_round, patch, ActSplit);
  expect_action(0, split_round + 1, patch, ActIdle);
  if ((mask_slots(0, mask_frame_of(0, split_round)) & seam_slots(pair)) != seam_slots(pair))
    fail($sformatf(
         "the seam of context %0d is not in the mask of split round %0d", pair, split_round));
  if ((mask_slots(0, mask_frame_of(0, split_round + 1)) & seam_slots(pair)) != '0)
    fail($sformatf(
         "the seam of context %0d is still in the mask of round %0d", pair, split_round + 1));

  // The merge commits once its last active round has closed
  merge_commit = commit_before_issue(0, tag_if1);
  if (merge_commit < 0) merge_commit = commit_before_issue(0, tag_if0);
  if (merge_commit < 0) begin
    fail($sformatf("no conditional on ID %0d issued", merge_id));
    return;
  end
  commit_round = number_at(0, merge_commit);
  commit_phase = phase_at(0, merge_commit);
  link_note($sformatf(
            "the broken merge committed at the edge ending phase %0d of round %0d, its last active round is %0d",
            commit_phase,
            commit_round,
            last_active
            ));
  if (commit_round != last_active + 1 || commit_phase < deadline + 3)
    fail($sformatf(
         "ID %0d committed in phase %0d of round %0d, expected from phase %0d of round %0d on, in that round",
         merge_id,
         commit_phase,
         commit_round,
         deadline + 3,
         last_active + 1
         ));
  expect_link_errors(0, 1, 1, "after the HELLO broke the merge");
  clear_link_cause(0);
  link_restart(1, deadline, 16);
endtask

// The HELLO comes before merge round 1, in merge round 1 and in the last
// merge round, where the split follows one merged round. Each case takes a
// patch, context and link tag of its own, because the merge on its patch
// stays pushed without a split.
task automatic link_broken_merge_no_split_test();
  link_start(30, 30, 16);
  broken_no_split_case(0, 1, 1, 52, 30);
  broken_no_split_case(1, 3, 2, 53, 30);
  broken_no_split_case(2, 5, 4, 53, 30);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// READY for a context that frees in the phase-0 cycle
//--------------------------------------------------------------------------

// With DEADLINE 60 on both blocks, dut_b measures on context 0, so the
// measure's parity closes in phase 63 of the round after it and the context
// is done in the phase-0 cycle that follows. dut_b's partner merge on that
// context waits on a free patch meanwhile. It must reserve the context at
// that phase 0 and send READY there, as a local merge would be granted the
// context.
task automatic link_ready_freed_context_test();
  int measure_round, ready_round;
  longint ready;
  link_start(60, 60);
  push(1, instr_measure(1, 0, 0, 90, 1, PauliI));
  intend(1, 90, 1'b0, 0, 1'b0, 1'b0, 1, 1);
  wait_action(1, 1, ActMeasureZ, number_at(1, cycle), 4, measure_round);
  if (measure_round < 0) begin
    fail("the measure on context 0 never ran");
    return;
  end
  link_note($sformatf("dut_b measures on context 0 in round %0d", measure_round));

  // Partner merge on the measure's context, pushed in the measure's round
  wait_number(1, measure_round, 8);
  push_cross(1, OpMergeZz, 0, 0, 201, RolePartner, 0);
  push_cross(1, OpSplit, 0, 0, 202, RolePartner, 0);
  wait_wire(1, KindReady, 0, cycle_at(1, measure_round, 0), 4, "READY of dut_b", ready);
  if (ready < 0) return;
  ready_round = number_at(1, ready);
  if (ready_round != measure_round + 2)
    fail($sformatf("READY left in round %0d, expected %0d", ready_round, measure_round + 2));

  // Let the owner take the pairing, and drain
  push_cross(0, OpMergeZz, 0, 0, 1, RoleOwner, 0);
  push_cross(0, OpSplit, 0, 0, 2, RoleOwner, 0);
  expect_commit(1, 90, 0, 20, "measure");
  expect_commit(0, 1, 0, 20, "merge");
  expect_commit(0, 2, 0, 20, "split");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Map swap at the phase 0 that releases a linked context
//--------------------------------------------------------------------------

// New map entries for a context, in slots of no patch and of no other context
localparam int SwapSlotBase = 480;
localparam int SwapSlotCount = 16;

// In the round after the split round, map new entries to the pairing's
// context, request the swap and push a measure on that context. The split's
// last parity closes at the edge that ends phase 63 of that round, so the
// copy must be made at the next phase 0, where the measure is granted, and
// the mask of the measure's round must hold the new entries.
task automatic swap_at_release(input int side, input int ctx, input int split_round,
                               input int measure_patch, input int measure_id);
  logic [31:0] data;
  logic [NumSlots-1:0] slots;
  int release_round, index;

  // Shadow entries, swap request and measure
  release_round = split_round + 2;
  wait_number(side, split_round + 1, 10);
  set_map(side, SwapSlotBase, SwapSlotCount, ctx);
  swap_map(side);
  read_reg(side, RegMapCtrl, data);
  link_note($sformatf(
            "block %0d: swap requested for context %0d in phase %0d of round %0d, MAP_CTRL %0h",
            side,
            ctx,
            phase_at(
                side, cycle
            ),
            split_round + 1,
            data[1:0]
            ));
  if (data[1:0] != 2'b01)
    fail($sformatf("block %0d: MAP_CTRL reads %0h after the request, expected 1", side, data[1:0]));
  push(side, instr_measure(measure_patch, 0, ctx, measure_id, measure_patch, PauliI));
  intend(side, measure_id, 1'b0, 0, 1'b0, 1'b0, 1, 1);

  // Copy at the releasing phase 0, with no conflict
  wait_number(side, release_round, 1);
  read_reg(side, RegMapCtrl, data);
  link_note($sformatf(
            "block %0d: MAP_CTRL reads %0h in phase 1 of round %0d", side, data[1:0], release_round
            ));
  if (data[1:0] != 2'b00)
    fail($sformatf(
         "block %0d: MAP_CTRL reads %0h in phase 1 of round %0d, expected the copy made at its phase 0",
         side,
         data[1:0],
         release_round
         ));
  read_reg(side, RegCntMapConflict, data);
  if (data[15:0] != 0)
    fail($sformatf("block %0d: CNT_MAP_CONFLICT is %0d, expected 0", side, data[15:0]));
  read_reg(side, RegIrqStatus, data);
  if (data[IrqMapConflict]) fail($sformatf("block %0d: map-conflict cause raised", side));

  // The measure's round and its mask
  wait_number(side, release_round, 50);
  index = mask_frame_of(side, release_round + 1);
  if (index < 0) begin
    fail($sformatf("block %0d: no mask frame of round %0d", side, release_round + 1));
    return;
  end
  if (action_in(side, index, measure_patch) != ActMeasureZ)
    fail($sformatf(
         "block %0d: the measure on context %0d does not run in round %0d",
         side,
         ctx,
         release_round + 1
         ));
  slots = slot_range(SwapSlotBase, SwapSlotCount);
  link_note($sformatf(
            "block %0d: the mask of round %0d holds %0d of the %0d new slots",
            side,
            release_round + 1,
            $countones(
                mask_slots(side, index) & slots
            ),
            SwapSlotCount
            ));
  if ((mask_slots(side, index) & slots) != slots)
    fail($sformatf(
         "block %0d: the mask of round %0d lacks the new entries of context %0d",
         side,
         release_round + 1,
         ctx
         ));
endtask

// DEADLINE 60 on both blocks. dut_a owns a merge on context 1, and its own
// seam words of the split round are missing, so its split parity closes with
// the erased flag at the edge that ends phase 63. The partner's report came
// earlier, so the round is settled at that edge and context 1 is free at the
// next phase 0.
task automatic map_swap_link_settle_phase63_test();
  int split_round;
  link_start(60, 60, 16);
  push_pair(0, 0, 0, 1, 0, 0, 1, 250);
  late_wait_split(0, 0, LinkStartRound, split_round);
  if (split_round < 0) return;
  hooks[0][index_of(0, split_round)] = '{skip: slot_words(seam_slots(1)), late: '0, at_edge: '0,
                                         late_phase: 0};
  link_note($sformatf(
            "the split of tag 0 runs in round %0d, and dut_a settles it in phase 63 of round %0d",
            split_round,
            split_round + 1
            ));
  swap_at_release(0, 1, split_round, 3, 5);
  expect_commit(0, 1, 0, 20, "merge across the link");
  expect_commit(0, 2, 1, 20, "its split, whose own seam was erased");
  expect_commit(0, 5, 0, 20, "measure on the released context");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

// DEADLINE 60 on both blocks. dut_b partners a merge on context 1, and its
// seam words of the split round are missing, so that round closes on dut_b
// at the edge that ends phase 63 and its split report leaves in the cycle
// after. Context 1 of dut_b is free at the next phase 0.
task automatic map_swap_link_partner_phase63_test();
  int split_round;
  link_start(60, 60, 16);
  push_pair(0, 0, 0, 0, 0, 1, 1, 250);
  late_wait_split(1, 0, LinkStartRound, split_round);
  if (split_round < 0) return;
  hooks[1][index_of(1, split_round)] = '{skip: slot_words(seam_slots(1)), late: '0, at_edge: '0,
                                         late_phase: 0};
  link_note($sformatf(
            "the split of tag 0 runs in round %0d, and dut_b closes it in phase 63 of round %0d",
            split_round,
            split_round + 1
            ));
  swap_at_release(1, 1, split_round, 3, 90);
  expect_commit(0, 1, 0, 20, "merge across the link");
  expect_commit(0, 2, 1, 20, "its split, whose partner seam was erased");
  expect_commit(1, 90, 0, 20, "measure on the released context");
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

// Dispatch
`LSC_TEST("link_late_partner_round", link_late_partner_round_test();)
`LSC_TEST("link_stale_ready", link_stale_ready_test();)
`LSC_TEST("link_shared_context_order", link_shared_context_order_test();)
`LSC_TEST("link_split_entry_reserved", link_split_entry_reserved_test();)
`LSC_TEST("link_hello_after_capture", link_hello_after_capture_test();)
`LSC_TEST("link_go_into_reset", link_go_into_reset_test();)
`LSC_TEST("link_hello_at_phase0", link_hello_at_phase0_test();)
`LSC_TEST("link_report_timeout_tie", link_report_timeout_tie_test();)
`LSC_TEST("link_timeout_minimum", link_timeout_minimum_test();)
`LSC_TEST("link_hello_flushes_queue", link_hello_flushes_queue_test();)
`LSC_TEST("link_split_report_at_hello", link_split_report_at_hello_test();)
`LSC_TEST("link_reset_loses_newest", link_reset_loses_newest_test();)
`LSC_TEST("link_merge_length", link_merge_length_test();)
`LSC_TEST("link_errors", link_errors_test();)
`LSC_TEST("link_rx_after_reset", link_rx_after_reset_test();)
`LSC_TEST("link_reset_owner", link_reset_steps_test(0);)
`LSC_TEST("link_reset_partner", link_reset_steps_test(1);)
`LSC_TEST("link_reset_under_traffic", link_reset_under_traffic_test();)
`LSC_TEST("link_go_late_context", link_go_late_context_test();)
`LSC_TEST("link_split_go_late_context", link_split_go_late_context_test();)
`LSC_TEST("link_hello_phase0_entries", link_hello_phase0_entries_test();)
`LSC_TEST("link_hello_phase0_split_entries", link_hello_phase0_split_entries_test();)
`LSC_TEST("link_partner_split_late", link_partner_split_late_test();)
`LSC_TEST("link_go_after_hold", link_go_after_hold_test();)
`LSC_TEST("link_tag_order", link_tag_order_test();)
`LSC_TEST("link_partner_split_after_hello", link_partner_split_after_hello_test();)
`LSC_TEST("link_hello_at_phase63_split", link_hello_at_phase63_split_test();)
`LSC_TEST("link_retire_frame", link_retire_frame_test();)
`LSC_TEST("link_timeouts_one_cycle", link_timeouts_one_cycle_test();)
`LSC_TEST("link_errors_both_links", link_errors_both_links_test();)
`LSC_TEST("link_broken_merge_no_split", link_broken_merge_no_split_test();)
`LSC_TEST("link_ready_freed_context", link_ready_freed_context_test();)
`LSC_TEST("map_swap_link_settle_phase63", map_swap_link_settle_phase63_test();)
`LSC_TEST("map_swap_link_partner_phase63", map_swap_link_partner_phase63_test();)
