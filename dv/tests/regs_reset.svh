// Reset tests

// Drive one reset low for a number of falling edges and return the cycle in
// which it rises again
task automatic regs_reset_hold(int inst, int cycles, output longint low_cycle,
                               output longint release_cycle);
  @(negedge clk);
  low_cycle = cycle;
  if (inst == 0) rst_n_a = 1'b0;
  else rst_n_b = 1'b0;
  repeat (cycles) @(negedge clk);
  release_cycle = cycle;
  if (inst == 0) rst_n_a = 1'b1;
  else rst_n_b = 1'b1;
endtask

// Drive the bus model's lines directly, for accesses that span a reset
task automatic regs_raw_setup(int inst, bit write, bit [11:0] addr, bit [31:0] data);
  if (inst == 0) begin
    apb_a.busy = 1'b1;
    apb_a.paddr = addr;
    apb_a.pwrite = write;
    apb_a.pwdata = data;
    apb_a.pstrb = write ? 4'hF : 4'h0;
    apb_a.psel = 1'b1;
    apb_a.penable = 1'b0;
  end else begin
    apb_b.busy = 1'b1;
    apb_b.paddr = addr;
    apb_b.pwrite = write;
    apb_b.pwdata = data;
    apb_b.pstrb = write ? 4'hF : 4'h0;
    apb_b.psel = 1'b1;
    apb_b.penable = 1'b0;
  end
endtask

task automatic regs_raw_enable(int inst);
  if (inst == 0) apb_a.penable = 1'b1;
  else apb_b.penable = 1'b1;
endtask

task automatic regs_raw_idle(int inst);
  if (inst == 0) begin
    apb_a.psel = 1'b0;
    apb_a.penable = 1'b0;
    apb_a.busy = 1'b0;
  end else begin
    apb_b.psel = 1'b0;
    apb_b.penable = 1'b0;
    apb_b.busy = 1'b0;
  end
endtask

// Check the quiet outputs at every rising edge of a span of cycles
longint regs_quiet_from[2];
longint regs_quiet_to[2];
int regs_quiet_checked[2];
longint regs_lane_taken[2][4];
longint regs_record_taken[2];

task automatic regs_port_monitor(int inst);
  regs_quiet_from[inst] = -1;
  regs_quiet_to[inst]   = -1;
  forever begin
    string seen;
    @(posedge clk);
    if (cycle >= regs_quiet_from[inst] && cycle <= regs_quiet_to[inst]) begin
      regs_quiet_checked[inst]++;
      seen = regs_quiet_violations(inst);
      if (seen != "")
        regs_fail($sformatf(
                  "instance %s in cycle %0d of its reset span %0d to %0d:%s",
                  regs_inst_name(
                      inst
                  ),
                  cycle,
                  regs_quiet_from[inst],
                  regs_quiet_to[inst],
                  seen
                  ));
    end
    for (int lane = 0; lane < NumReadoutLanes; lane++)
    if (ro_tvalid[inst][lane] === 1'b1 && ro_tready[inst][lane] === 1'b1)
      regs_lane_taken[inst][lane] = cycle;
    if (cor_tvalid[inst] === 1'b1 && cor_tready[inst] === 1'b1) regs_record_taken[inst] = cycle;
  end
endtask

// APB access in the first cycle after reset

// Wait for pready of a raw access and return the cycle that ends it
task automatic regs_raw_finish(int inst, output longint ended, output logic [31:0] data,
                               output logic err);
  int waits = 0;
  forever begin
    @(posedge clk);
    if (pready[inst] === 1'b1 || waits > 20) break;
    waits++;
  end
  ended = cycle;
  data  = prdata[inst];
  err   = pslverr[inst];
  @(negedge clk);
  regs_raw_idle(inst);
endtask

// The cycle in which rst_n rises is taken as the first cycle after reset, so
// an access set up in it ends in the next cycle with no wait state
task automatic regs_first_access(int inst);
  longint low_cycle;
  longint release_cycle;
  longint ended;
  logic [31:0] data;
  logic err;

  for (int write = 0; write < 2; write++) begin
    regs_note($sformatf(
              "instance %s: %s set up in the cycle in which reset ends",
              regs_inst_name(
                  inst
              ),
              write ? "write" : "read"
              ));
    @(negedge clk);
    low_cycle = cycle;
    if (inst == 0) rst_n_a = 1'b0;
    else rst_n_b = 1'b0;
    repeat (4) @(negedge clk);
    release_cycle = cycle;
    if (inst == 0) rst_n_a = 1'b1;
    else rst_n_b = 1'b1;
    regs_raw_setup(inst, write, write ? RegAddrDeadline : RegAddrId, 32'd21);
    @(negedge clk);
    regs_raw_enable(inst);
    regs_raw_finish(inst, ended, data, err);
    if (ended != release_cycle + 1)
      regs_fail($sformatf(
                "access set up in cycle %0d ended in cycle %0d, expected %0d",
                release_cycle,
                ended,
                release_cycle + 1
                ));
    if (err !== 1'b0) regs_fail("access set up as reset ends gave pslverr");
    if (!write && data !== 32'h4C53_0001)
      regs_fail($sformatf("read of ID set up as reset ends returned 0x%08h", data));
  end
  regs_expect(inst, RegAddrDeadline, 32'd21, 32'hFFFF_FFFF, "DEADLINE written as reset ends");

  regs_note($sformatf("instance %s: read set up in the cycle after", regs_inst_name(inst)));
  regs_reset_hold(inst, 3, low_cycle, release_cycle);
  regs_read(inst, RegAddrId, data, err);
  if (regs_bus_cycle[inst] != release_cycle + 2)
    regs_fail($sformatf(
              "read set up in cycle %0d ended in cycle %0d, expected %0d",
              release_cycle + 1,
              regs_bus_cycle[inst],
              release_cycle + 2
              ));
  if (err || data !== 32'h4C53_0001)
    regs_fail($sformatf("read of ID after reset gave 0x%08h, pslverr %0b", data, err));

endtask

task automatic reset_first_access_test();
  fork
    reset_a(4);
    reset_b(4);
  join
  wait_cycles(4);
  for (int inst = 0; inst < 2; inst++) begin
    regs_quiet_from[inst] = -1;
    regs_first_access(inst);
  end
endtask

// Accesses set up in reset wait for pready. What they then return is not
// specified, so it is only reported.
task automatic reset_apb_held_test();
  longint release_cycle;
  longint ended;
  logic [31:0] data;
  logic err;

  fork
    reset_a(4);
    reset_b(4);
  join
  wait_cycles(4);
  for (int inst = 0; inst < 2; inst++) begin
    for (int write = 0; write < 2; write++) begin
      regs_note($sformatf(
                "instance %s: %s set up in reset", regs_inst_name(inst), write ? "write" : "read"));
      @(negedge clk);
      if (inst == 0) rst_n_a = 1'b0;
      else rst_n_b = 1'b0;
      @(negedge clk);
      regs_raw_setup(inst, write, write ? RegAddrDeadline : RegAddrId, 32'd22);
      @(negedge clk);
      regs_raw_enable(inst);
      repeat (3) @(negedge clk);
      release_cycle = cycle;
      if (inst == 0) rst_n_a = 1'b1;
      else rst_n_b = 1'b1;
      regs_raw_finish(inst, ended, data, err);
      if (ended != release_cycle + 1)
        regs_fail(
            $sformatf(
            "access held over reset ended in cycle %0d, expected %0d", ended, release_cycle + 1));
      regs_note($sformatf(
                "the %s held over reset ended with pslverr %b and read data 0x%08h",
                write ? "write" : "read",
                err,
                data
                ));
    end
  end
endtask

// Traffic for the reset tests

int regs_next_id[2];

task automatic regs_layout(int inst);
  regs_traffic_erase_percent[inst] = 5;
  regs_traffic_flip_percent[inst]  = 30;
  for (int patch = 0; patch < 6; patch++) regs_patch(inst, patch, 128 * patch, 64, 3, 1);
  for (int ctx = 0; ctx < NumContexts; ctx++)
    for (int slot = 0; slot < 8; slot++) regs_map_entry(inst, 128 * ctx + 80 + slot, ctx, 1);
  regs_swap_stopped(inst);
endtask

// Push one round's worth of work: measures, conditionals and a rotation
task automatic regs_feed(int inst, int round_count);
  for (int k = 0; k < round_count; k++) begin
    bit [31:0] queue;
    int patch = $urandom_range(3, 0);
    int id = regs_next_id[inst];
    bit err;

    // Push in phases 8 to 40, where the decision that sees the push is fixed
    if (regs_phase(inst, cycle) > 30) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
    else if (regs_phase(inst, cycle) < 8) regs_wait_phase(inst, regs_now_index(inst), 8);
    regs_get(inst, RegAddrQueue, queue);
    if (queue[6:0] < 24 && queue[12:8] < 10) begin
      regs_next_id[inst] = (regs_next_id[inst] + 1) % 256;
      push_raw(inst, instr_measure(
               patch, $urandom_range(1, 0), patch, id, patch, 2'($urandom_range(3, 0))), err);
      if (err)
        regs_fail($sformatf("measure %0d on instance %s was refused", id, regs_inst_name(inst)));
      push_raw(inst, instr_cond_gate(
               4 + $urandom_range(1, 0), id, 0, $urandom_range(1, 0), $urandom_range(15, 3), id),
               err);
      if (err)
        regs_fail($sformatf(
                  "conditional on %0d on instance %s was refused", id, regs_inst_name(inst)));
      if ($urandom_range(3, 0) == 0) push_raw(inst, instr_rotate($urandom_range(3, 0)), err);
    end
    regs_wait_phase(inst, regs_now_index(inst) + 1, 0);
  end
endtask

// Wait until every pushed operation of an instance has committed
task automatic regs_drain(int inst, int first_id, int rounds);
  bit [31:0] queue;
  for (int k = 0; k < rounds; k++) begin
    regs_get(inst, RegAddrQueue, queue);
    if (queue[6:0] == 0 && queue[12:8] == 0) break;
    wait_cycles(RoundCycles);
  end
  wait_cycles(4 * RoundCycles);
  regs_get(inst, RegAddrQueue, queue);
  if (queue[6:0] != 0 || queue[12:8] != 0)
    regs_fail($sformatf(
              "instance %s still holds %0d instructions and %0d conditionals",
              regs_inst_name(
                  inst
              ),
              queue[6:0],
              queue[12:8]
              ));
  for (int id = first_id; id != regs_next_id[inst]; id = (id + 1) % 256)
    regs_expect(inst, RegAddrOutcome + 12'(4 * id), 32'h2, 32'h3, $sformatf(
                "OUTCOME[%0d] of instance %s committed", id, regs_inst_name(inst)));
endtask

// Stop an instance's stimulus and let what is queued drain out
task automatic regs_traffic_stop(int inst);
  regs_traffic_on[inst] = 0;
  if (inst == 0) begin
    lanes_a.wait_idle();
    dec_a.wait_records();
  end else begin
    lanes_b.wait_idle();
    dec_b.wait_records();
  end
endtask

// Ready and valid outputs in reset, and transfers offered as it ends
task automatic reset_outputs_test();
  longint low_cycle;
  longint release_cycle;
  bit [31:0] status;

  regs_note("resetting both instances and starting traffic");
  fork
    reset_a(4);
    reset_b(4);
  join
  for (int inst = 0; inst < 2; inst++) begin
    fork
      automatic int side = inst;
      regs_port_monitor(side);
    join_none
    regs_layout(inst);
    regs_traffic_on[inst] = 1;
    regs_next_id[inst] = 1;
  end
  fork
    regs_start(0, 40, 8'h71, 24);
    regs_start(1, 900, 8'h72, 30);
  join
  fork
    regs_feed(0, 6);
    regs_feed(1, 6);
  join

  for (int trial = 0; trial < 4; trial++) begin
    int inst = trial % 2;
    int phase = trial < 2 ? $urandom_range(10, 2) : regs_deadline[inst] + $urandom_range(12, 5);
    int hold = $urandom_range(12, 1);
    bit [31:0] beat_tag_before;
    bit early = trial >= 2;

    // Reset while the frames stream
    regs_traffic_stop(inst);
    regs_wait_phase(inst, regs_now_index(inst) + 1, phase);
    regs_note($sformatf(
              "instance %s: reset for %0d cycles from phase %0d, transfers offered %s",
              regs_inst_name(
                  inst
              ),
              hold,
              phase,
              early ? "from inside reset" : "in the cycle in which it ends"
              ));
    @(negedge clk);
    low_cycle = cycle;
    regs_quiet_from[inst] = low_cycle;
    regs_quiet_to[inst] = low_cycle + hold;
    if (inst == 0) rst_n_a = 1'b0;
    else rst_n_b = 1'b0;
    regs_quiet_checked[inst] = 0;
    for (int lane = 0; lane < NumReadoutLanes; lane++) regs_lane_taken[inst][lane] = -1;
    regs_record_taken[inst] = -1;
    fork
      begin
        repeat (hold) @(negedge clk);
        release_cycle = cycle;
        if (inst == 0) rst_n_a = 1'b1;
        else rst_n_b = 1'b1;
      end
      for (int lane = 0; lane < NumReadoutLanes; lane++)
      fork
        automatic int side = inst;
        automatic int lane_index = lane;
        regs_beat_at(side, lane_index, readout_beat(lane_index, lane_index, 16'hBEEF),
                     early ? low_cycle + 1 : low_cycle + hold);
      join_none
      begin
        regs_wait_until(early ? low_cycle + 1 : low_cycle + hold - 1);
        @(posedge clk);
        if (inst == 0) dec_a.send_record(correction(200, 1'b1, 1'b0, 1'b0, 1'b0, 0));
        else dec_b.send_record(correction(200, 1'b1, 1'b0, 1'b0, 1'b0, 0));
      end
    join
    if (inst == 0) dec_a.wait_records();
    else dec_b.wait_records();
    if (inst == 0) lanes_a.wait_idle();
    else lanes_b.wait_idle();
    wait_cycles(2);

    // Check when the offered transfers were taken
    if (regs_quiet_checked[inst] != hold + 1)
      regs_fail($sformatf(
                "%0d quiet cycles checked, expected %0d", regs_quiet_checked[inst], hold + 1));
    for (int lane = 0; lane < NumReadoutLanes; lane++)
    if (regs_lane_taken[inst][lane] != release_cycle + 1)
      regs_fail($sformatf(
                "lane %0d beat offered %s was taken in cycle %0d, expected %0d",
                lane,
                early ? "in reset" : "as reset ends",
                regs_lane_taken[inst][lane],
                release_cycle + 1
                ));
    if (regs_record_taken[inst] != release_cycle + 1)
      regs_fail($sformatf(
                "record offered %s was taken in cycle %0d, expected %0d",
                early ? "in reset" : "as reset ends",
                regs_record_taken[inst],
                release_cycle + 1
                ));
    for (int k = 0; k < 20; k++) begin
      @(posedge clk);
      if (ro_tready[inst] !== 4'hF || cor_tready[inst] !== 1'b1)
        regs_fail($sformatf(
                  "ready dropped in cycle %0d after reset: ro_tready %b cor_tready %b",
                  cycle,
                  ro_tready[inst],
                  cor_tready[inst]
                  ));
    end
    regs_expect(inst, RegAddrCntBeatTag, 32'd4, 32'hFFFF_FFFF, "beats taken after reset");
    regs_expect(inst, RegAddrCntDecoderErr, 32'd1, 32'hFFFF_FFFF, "record taken after reset");
    regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqDecoder), 32'hFFFF_FFFF,
                "IRQ_STATUS after reset");
    regs_expect(inst, RegAddrStatus, 32'h0, 32'hFFFF_FFFF, "STATUS after reset");

    // Restart this instance beside the other
    regs_layout(inst);
    regs_traffic_on[inst] = 1;
    regs_start(inst, 40 + 100 * trial, 8'h80 + trial, 24);
    if ((regs_phase0_cycle[0] - regs_phase0_cycle[1]) % RoundCycles != 0)
      regs_fail("the restarted instance is not aligned with the other one");
    regs_feed(inst, 3);
  end

  for (int inst = 0; inst < 2; inst++) begin
    regs_get(inst, RegAddrStatus, status);
    regs_check_status(inst, status, "STATUS at the end");
  end
endtask

// One instance reset under traffic while the other runs on
task automatic reset_mid_traffic_test();
  longint low_cycle;
  longint release_cycle;
  int first_id[2];
  int b_frames;
  int b_events;
  int hold = $urandom_range(40, 1);
  int merge_id;

  regs_note("resetting both instances and starting traffic on both");
  fork
    reset_a(4);
    reset_b(4);
  join
  for (int inst = 0; inst < 2; inst++) begin
    regs_layout(inst);
    regs_traffic_on[inst] = 1;
    regs_next_id[inst] = 10 + 100 * inst;
    first_id[inst] = regs_next_id[inst];
  end
  fork
    regs_start(0, 65530, 8'h31, 20);
    regs_start(1, 7, 8'h32, 40);
  join
  fork
    regs_feed(0, 4);
    regs_feed(1, 4);
  join

  // Push a merge on b that spans the reset of a
  merge_id = regs_next_id[1];
  regs_next_id[1] = (regs_next_id[1] + 2) % 256;
  regs_wait_phase(1, regs_now_index(1) + 1, 8);
  regs_push(1, instr_merge(OpMergeZz, 4, 5, 3, merge_id, 4, PauliX), "merge on b");
  regs_push(1, instr_split(4, 5, 3, merge_id + 1, 5, PauliZ), "split on b");

  // Reset instance a in mid-round
  regs_traffic_stop(0);
  regs_wait_phase(0, regs_now_index(0) + 1, $urandom_range(60, 1));
  regs_note($sformatf("resetting instance a for %0d cycles while b runs on", hold));
  b_frames = seq_b.mask_frames.size();
  b_events = dec_b.event_frames.size();
  fork
    regs_reset_hold(0, hold, low_cycle, release_cycle);
    regs_feed(1, 3);
  join
  fork
    regs_check_reset_values(0, "instance a after its reset:");
    regs_feed(1, 10);
  join

  // Check that instance b kept every round
  regs_note("checking that instance b went on undisturbed");
  for (int index = b_frames + 1; index < seq_b.mask_frames.size(); index++)
    if (seq_b.mask_frames[index][0][15:0] != seq_b.mask_frames[index-1][0][15:0] + 16'd1)
      regs_fail($sformatf(
                "instance b sent mask frames of rounds %0d and then %0d",
                seq_b.mask_frames[index-1][0][15:0],
                seq_b.mask_frames[index][0][15:0]
                ));
  for (int index = b_events + 1; index < dec_b.event_frames.size(); index++)
    if (dec_b.event_frames[index][0][15:0] != dec_b.event_frames[index-1][0][15:0] + 16'd1)
      regs_fail($sformatf(
                "instance b sent event frames of rounds %0d and then %0d",
                dec_b.event_frames[index-1][0][15:0],
                dec_b.event_frames[index][0][15:0]
                ));
  if (seq_b.mask_frames.size() - b_frames < 12)
    regs_fail(
        $sformatf(
        "instance b sent only %0d mask frames in 13 rounds", seq_b.mask_frames.size() - b_frames));
  for (int index = 0; index < RegCount; index++) begin
    reg_info_t info = reg_info(index);
    if (info.kind == RegKindCounter)
      regs_expect(1, info.addr, 32'h0, 32'hFFFF_FFFF, {"instance b ", info.name});
  end
  regs_expect(1, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "instance b IRQ_STATUS");

  // Start instance a again beside b
  regs_note("restarting instance a");
  regs_layout(0);
  regs_traffic_on[0] = 1;
  first_id[0] = regs_next_id[0];
  regs_start(0, 3, 8'h33, 20);
  if ((regs_phase0_cycle[0] - regs_phase0_cycle[1]) % RoundCycles != 0)
    regs_fail("instance a restarted out of phase with instance b");
  fork
    regs_feed(0, 4);
    regs_feed(1, 2);
  join
  fork
    regs_drain(0, first_id[0], 30);
    regs_drain(1, first_id[1], 30);
  join
endtask

// Reset from whatever state the simulator starts in
task automatic reset_random_start_test();
  regs_note("reading every register after the first reset from the start state");
  for (int inst = 0; inst < 2; inst++) regs_check_reset_values(inst, "after the first reset:");

  regs_note("running both instances");
  for (int inst = 0; inst < 2; inst++) begin
    regs_layout(inst);
    regs_traffic_on[inst] = 1;
    regs_next_id[inst] = 1;
  end
  fork
    regs_start(0, 12, 8'h41, 30);
    regs_start(1, 13, 8'h42, 30);
  join
  fork
    regs_feed(0, 4);
    regs_feed(1, 4);
  join
  fork
    regs_drain(0, 1, 30);
    regs_drain(1, 1, 30);
  join
endtask
