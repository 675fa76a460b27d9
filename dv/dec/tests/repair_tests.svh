// Reset outputs, not-decoded records, carries at B = 0 and held headers

// Write the first count entries of bank 0, which is all that a tile on the
// low slots needs after a reset, and request a swap to it at a round
task automatic load_tile_slots(int count, round_t swap_round);
  note($sformatf("writing slots 0 to %0d into bank 0, swap at round %04h", count - 1, swap_round));
  reg_write(RegGraphAddr, 32'h0);
  for (int slot = 0; slot < count; slot++) begin
    reg_write(RegGraphData0, graph_word(graph.entry[slot], 0));
    reg_write(RegGraphData1, graph_word(graph.entry[slot], 1));
    reg_write(RegGraphData2, graph_word(graph.entry[slot], 2));
  end
  swap_graph(0, swap_round, 0);
endtask

function automatic int tile_slots();
  int count;
  count = 0;
  for (int slot = 0; slot < NumSlots; slot++) if (graph.used[slot]) count = slot + 1;
  return count;
endfunction

//--------------------------------------------------------------------------
// Outputs in every cycle of reset
//--------------------------------------------------------------------------

// Check every handshake and interrupt output from the cycle in which rst_n
// falls to the one in which it returns high, pslverr included. The checks sit
// just after each falling edge, once rst_n has been driven for the cycle.
int reset_cycles_checked;

task automatic check_reset_outputs(string when);
  if (ev_tready !== 1'b0 || rec_tvalid !== 1'b0 || frm_tvalid !== 1'b0 || pready !== 1'b0
      || pslverr !== 1'b0 || irq !== 1'b0)
    fail($sformatf(
         "%s: ev_tready %b rec_tvalid %b frm_tvalid %b pready %b pslverr %b irq %b",
         when,
         ev_tready,
         rec_tvalid,
         frm_tvalid,
         pready,
         pslverr,
         irq
         ));
  reset_cycles_checked++;
endtask

// Reset the decoder for hold cycles from the next falling edge. Before reset
// ends, queue an event frame, a mask frame and a register read, so that every
// port has an access in the first cycle after reset, and leave both sinks
// ready. ev_tready must then rise one cycle after rst_n.
task automatic reset_checked(int hold_cycles, event_frame_t next_frame, mask_frame_t next_mask);
  logic [31:0] data;
  @(negedge clk);
  rst_n = 1'b0;
  #1;
  check_reset_outputs("first cycle of reset");
  model_reset();
  event_bfm.abandon();
  mask_bfm.clear();
  for (int count = 1; count < hold_cycles; count++) begin
    @(negedge clk);
    #1;
    check_reset_outputs($sformatf("cycle %0d of reset", count + 1));
  end

  // Queue the first accesses before rst_n rises
  put_event_frame(next_frame, EventFrameBeats, EventFrameBeats - 1);
  put_mask_frame(next_mask);
  rec_sink.set_backpressure(0);
  frm_sink.set_backpressure(0);
  rec_sink.stall(1'b0);
  frm_sink.stall(1'b0);
  fork
    begin
      reg_read(RegId, data);
      if (data !== 32'h4C44_0001) fail($sformatf("ID reads %08h in the first access", data));
    end
    begin
      @(negedge clk);
      rst_n = 1'b1;
      #1;
      check_reset_outputs("cycle in which rst_n returns high");
      @(posedge clk);
      if (ev_tvalid !== 1'b1 || mask_valid !== 1'b1)
        fail("no event or mask beat offered in the cycle after reset");
      @(negedge clk);
      if (ev_tready !== 1'b1) fail("ev_tready is low in the first cycle after reset");
    end
  join
endtask

// Reset the decoder while the streams go on, checking the outputs in every
// cycle of it
task automatic reset_in_traffic(int hold_cycles);
  @(negedge clk);
  rst_n = 1'b0;
  #1;
  check_reset_outputs("first cycle of reset");
  model_reset();
  for (int count = 1; count < hold_cycles; count++) begin
    @(negedge clk);
    #1;
    check_reset_outputs($sformatf("cycle %0d of reset", count + 1));
  end
  @(negedge clk);
  rst_n = 1'b1;
  #1;
  check_reset_outputs("cycle in which rst_n returns high");
endtask

// Wait until a record and a frame beat wait with both sinks stalled
task automatic wait_outputs_waiting(int limit_cycles);
  for (int count = 0; count < limit_cycles; count++) begin
    @(negedge clk);
    if (rec_tvalid === 1'b1 && frm_tvalid === 1'b1) return;
  end
  fail($sformatf("no record and frame beat waiting after %0d cycles", limit_cycles));
endtask

`LSC_DEC_TEST("reset_outputs_waiting",
              begin
  round_t base;
  max_cycles = 900_000;
  base = 16'h0040;
  for (int index = 0; index < 28; index++)
    surgeries.push_back(make_surgery(index % 2, 'h44 + 16 * index, 'h47 + 16 * index, index % 2,
                                     2 * index + 1, 2 * index + 2));
  setup_tile('{5, 5, 5}, '{0, 1}, '{1, 2}, '{SeamZZ, SeamXX}, base, 2, 2);
  sparse_errors(base, 520, 16, 1);
  build_plan(base, 520);

  note("both sinks stalled until a record and a frame beat wait");
  rec_sink.stall(1'b1);
  frm_sink.stall(1'b1);
  stream_plan(0, 12, 0);
  wait_outputs_waiting(64 * 40);
  note("reset with rec_tvalid and frm_tvalid high and both readies low");
  reset_checked(3, plan[12].frame, plan[13].mask);
  fork
    stream_plan(14, 40, 0);
    begin
      set_ctrl(2, 2);
      load_tile_slots(tile_slots(), base + 16'd14 + 16'd86);
      load_op_table();
    end
  join

  // Resets at random points of the traffic, with backpressure on both sinks
  // and both streams running on through each reset. Each comes some 30
  // rounds after the swap that follows the one before.
  rec_sink.set_backpressure(40);
  frm_sink.set_backpressure(40);
  fork
    stream_plan(40);
    for (int reset_index = 0; reset_index < 3; reset_index++) begin
      wait_cycles(64 * (120 + $urandom_range(20)) + $urandom_range(63));
      note($sformatf("reset %0d under traffic", reset_index + 1));
      reset_in_traffic(1 + $urandom_range(5));
      set_ctrl(2, 2);
      load_tile_slots(tile_slots(), event_header_round[$] + 16'd100);
      load_op_table();
    end
  join
  finish_run();
  note($sformatf("outputs checked in %0d cycles of reset", reset_cycles_checked));
end)

//--------------------------------------------------------------------------
// Records of operations that were not decoded
//--------------------------------------------------------------------------

// Check the not-decoded bit of every record of an operation ID against the
// rule of the decoder interface, as the test gives it
int record_bit_checked;

task automatic check_record_not_decoded(int id, bit expected);
  int seen;
  seen = 0;
  foreach (record_log[index])
    if (int'(record_log[index][7:0]) == id) begin
      seen++;
      record_bit_checked++;
      if (record_log[index][RecNotDecodedBit] !== expected
        || (expected && record_log[index][RecFlipBit] !== 1'b0))
        fail($sformatf(
             "record of op %0d: not decoded %b, flip %b, expected not decoded %0d",
             id,
             record_log[index][RecNotDecodedBit],
             record_log[index][RecFlipBit],
             expected
             ));
    end
  if (seen != 1) fail($sformatf("%0d records of op %0d, expected 1", seen, id));
endtask

// Seam 0 in the operation table, with opens set or clear, beside operations
// of seam 1
`LSC_DEC_TEST("not_decoded_seam_zero",
              begin
  listings.push_back('{round: 'h45, ctx: 1, id: 99, seam: 0, opens: 1'b0});
  listings.push_back('{round: 'h46, ctx: 3, id: 98, seam: 0, opens: 1'b1});
  listings.push_back('{round: 'h46, ctx: 0, id: 97, seam: 1, opens: 1'b1});
  listings.push_back('{round: 'h47, ctx: 2, id: 96, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h52, ctx: 2, id: 95, seam: 0, opens: 1'b0});
  stream_setup(4, 4, 40);
  stream_finish();
  check_record_not_decoded(99, 1);
  check_record_not_decoded(98, 1);
  check_record_not_decoded(97, 0);
  check_record_not_decoded(96, 0);
  check_record_not_decoded(95, 1);
  note($sformatf("%0d records checked for the not-decoded bit", record_bit_checked));
end)

// A reset of the decoder alone under traffic: the layers stored until the
// swap after it record no bank, and the operation table is written again
// at once, so only the missing bank leaves their operations not decoded
`LSC_DEC_TEST("not_decoded_no_bank",
              begin
  round_t base;
  round_t swap_round;
  int reset_slot;
  max_cycles = 600_000;
  base = 16'h0040;
  reset_slot = 30;
  for (int step = 0; step < 99; step++)
    listings.push_back('{round: int'(base) + 2 * step + 1, ctx: step % 4, id: 100 + step, seam: 1,
                         opens: 1'b0});
  surgeries.push_back(make_surgery(0, 'h48, 'h4B, 0, 1, 2));
  stream_setup(4, 4, 200);
  stream_plan(0, reset_slot, 0);
  event_bfm.wait_idle();
  note("resetting the decoder between two event frames");
  reset_dut(3);
  set_ctrl(4, 4);
  load_op_table();

  // Swap well after the first frames, whose layers have no bank
  swap_round = base + round_t'(reset_slot) + 16'd96;
  fork
    stream_plan(reset_slot);
    load_tile_slots(tile_slots(), swap_round);
  join
  finish_run();

  // The windows that commit the first 16 rounds ended before the reset, and
  // the event frame after the reset was dropped. The layers from there to
  // the swap round were not decoded, and the later ones were.
  foreach (listings[index]) begin
    int offset;
    offset = listings[index].round - int'(base);
    if (offset < 16) check_record_not_decoded(listings[index].id, 0);
    else if (offset > reset_slot)
      check_record_not_decoded(listings[index].id, !round_at_or_after(
                        round_t'(listings[index].round), swap_round));
  end
  note($sformatf("%0d records checked for the not-decoded bit", record_bit_checked));
end)

// Four distance-15 patches with random event bits in 8 layers, which puts
// every window that holds 4 of them over 1,024 defects. The first event
// frame is dropped after reset, so layer k is round k + 1 of the plan, and
// C = B = 4 makes the windows that commit layers 4 to 15 over capacity. The
// window after them, which commits layers 16 to 19, is marked too.
`LSC_DEC_TEST("not_decoded_over_capacity",
              begin
  round_t base;
  slot_vec_t patches;
  max_cycles = 800_000;
  base = 16'h0010;
  for (int step = 1; step < 30; step++)
    listings.push_back('{round: int'(base) + step, ctx: step % 4, id: 10 + step, seam: 1,
                         opens: 1'b0});
  setup_tile('{15, 15, 15, 15}, no_seams, no_seams, no_kinds, base, 4, 4);
  build_plan(base, 32);
  patches = graph.all_patches_mask();
  for (int step = 9; step < 17; step++)
    for (int word = 0; word < NumWords; word++)
      plan[step].frame.events[WordBits*word+:WordBits] ^= {$urandom, $urandom} &
          patches[WordBits*word+:WordBits];
  stream_plan();
  finish_run(200000);
  for (int step = 1; step < 30; step++) check_record_not_decoded(10 + step, step >= 5 && step < 21);
  reg_check(RegCntOverflow, 3);
  note($sformatf("%0d records checked for the not-decoded bit", record_bit_checked));
end)

//--------------------------------------------------------------------------
// Single errors at B = 0
//--------------------------------------------------------------------------

// Two repetition codes, distance 7 on slots 0 to 5 and distance 5 on slots
// 6 to 9. Every round lists four operations, each reading one check: the
// middle check of each code (seams 1 and 2) and the check at the labelled end
// (seams 3 and 4). A CTRL write with B = 0 must be refused and leave CTRL as
// it was, because B is 1 to 16. Then, for each C from 1 to 6 at B = 1, one
// data or measurement error per code lands in every 2(C + 1) to 2(C + 1) + 2
// rounds, and the run ends with a flush. Every record and the frame flips of
// each C must equal the injected truth.
`LSC_DEC_TEST("repetition_single_errors",
              begin
  int next_slot;
  int failed_runs;
  max_cycles = 1_500_000;
  graph = new();
  void'(graph.add_repetition(7, 0));
  void'(graph.add_repetition(5, 6));
  graph.slot_seam[3] = 1;
  graph.slot_seam[8] = 2;
  graph.slot_seam[0] = 3;
  graph.slot_seam[6] = 4;
  graph.build();
  errors = new(graph, seed);
  patch_distance = '{7, 5};

  // Refuse B = 0, written whole and by its byte alone
  for (int commit = 1; commit <= 6; commit++)
    reg_write_expect(RegCtrl, {19'h0, 5'd0, 3'h0, 5'(commit)}, 4'hF, 1'b1);
  reg_write_expect(RegCtrl, 32'h0, 4'b0010, 1'b1);
  reg_check(RegCtrl, shadow_ctrl);

  load_graph(0);
  swap_graph(0, 16'h0020);
  for (int id = 1; id <= 4; id++) set_op(id, id, 1'b0);

  // The event input drops the first frame after reset
  build_plan(16'h001F, 1);
  stream_plan(0, 1);
  next_slot = 1;
  failed_runs = 0;
  for (int commit = 1; commit <= 6; commit++) begin
    int count;
    int span;
    int first_truth;
    int first_record;
    int agree;
    obs_vec_t truth_before;
    obs_vec_t truth_flips;
    obs_vec_t seen_flips;
    round_t first_round;
    count = 12 * commit + 24;
    span = 2 * (commit + 1);
    first_round = 16'h001F + round_t'(next_slot);
    set_ctrl(commit, 1);

    // Errors from the third round to W + 3 rounds before the flush
    for (int code = 0; code < 2; code++) begin
      int round;
      round = int'(first_round) + 2 + $urandom_range(span - 1);
      while (round < int'(first_round) + count - commit - 4) begin
        if ($urandom_range(1)) injections.push_back('{round: round, kind: 0,
                                                      index: pick_mechanism(code)});
        else injections.push_back('{round: round, kind: 1, index: pick_slot(code)});
        round += span + $urandom_range(2);
      end
    end
    for (int step = 0; step < count; step++)
      for (int ctx = 0; ctx < 4; ctx++)
        listings.push_back('{round: int'(first_round) + step, ctx: ctx, id: ctx + 1, seam: ctx + 1,
                             opens: 1'b0});
    first_truth  = errors.op_truth.size();
    truth_before = errors.obs_truth;
    build_plan(first_round, count);
    truth_flips  = errors.obs_truth ^ truth_before;
    first_record = record_log.size();
    plan[next_slot+count-1].flush_after = 1'b1;
    stream_plan(next_slot, next_slot + count);
    drain_outputs();

    // Compare this run's records and frame flips with the truth
    agree = 0;
    for (int index = 0; index < count * 4; index++) begin
      if (first_record + index >= record_log.size()) break;
      if (record_log[first_record+index][RecFlipBit] == errors.op_truth[first_truth+index].flip
          && record_log[first_record+index][7:0] == errors.op_truth[first_truth+index].id)
        agree++;
    end
    seen_flips = '0;
    foreach (frame_log[index])
    if (int'(frame_log[index][15:0]) >= int'(first_round)
        && int'(frame_log[index][15:0]) < int'(first_round) + count)
      for (int obs = 0; obs < NumObs; obs++) seen_flips[obs] ^= frame_log[index][16+obs];
    note($sformatf(
         "C %0d, B 1, rounds %04h to %04h: %0d of %0d records agree with the truth, frame flips %04h against %04h injected",
         commit,
         first_round,
         first_round + round_t'(count - 1),
         agree,
         count * 4,
         seen_flips,
         truth_flips
         ));
    if (agree != count * 4 || record_log.size() - first_record != count * 4
        || seen_flips != truth_flips) begin
      failed_runs++;
      fail($sformatf("C %0d, B 1: the records or frame flips differ from the injected truth",
                     commit));
    end
    next_slot += count;
  end
  check_counters();
  report_max_decode();
  reg_check(RegStatus, 32'h0, 32'h0000_037F);
  note($sformatf("%0d of 6 window sizes differ from the truth", failed_runs));
end)

//--------------------------------------------------------------------------
// Headers held only by a full layer store
//--------------------------------------------------------------------------

// At every header beat offered, ev_tready must be high unless the layer store
// can hold 64 layers. A layer is released no later than its window's frame
// beat leaves, so the store holds at most the layers stored less C for each
// frame beat taken. The bound holds while no flush runs. The watch starts
// between frames and counts beats itself.
bit header_watch;
int header_commit;
int header_beats;
int headers_checked;
int headers_held;
int header_held_cycles;

always @(posedge clk) begin
  if (!header_watch) header_beats <= 0;
  else if (rst_n === 1'b1 && ev_tvalid === 1'b1) begin
    if (header_beats == 0) begin
      longint bound;
      bound = longint'(model.counters[CntLayers]) - longint'(header_commit) * frm_sink.taken;
      if (ev_tready !== 1'b1) begin
        if (header_held_cycles == 0) begin
          headers_held++;
          if (bound < 64)
            fail($sformatf(
                 "ev_tready is low at the header of round %04h with at most %0d layers stored (%0d stored, %0d frame beats taken)",
                 ev_tdata[15:0],
                 bound,
                 model.counters[CntLayers],
                 frm_sink.taken
                 ));
        end
        header_held_cycles++;
      end else begin
        if (header_held_cycles > 0)
          note($sformatf(
               "header of round %04h held for %0d cycles", ev_tdata[15:0], header_held_cycles));
        headers_checked++;
        header_held_cycles = 0;
      end
    end
    if (ev_tready === 1'b1)
      header_beats <= (ev_tlast === 1'b1 || header_beats + 1 == EventFrameBeats) ? 0 :
          header_beats + 1;
  end
end

// Bursts of short malformed event frames, each of two beats with ev_tlast on
// the second and each after the mask frame of its round, between normal
// rounds. The first burst sends each event frame after its own mask frame.
// The later ones send the mask frames of four rounds, which the monitor
// keeps, and then their four event frames back to back.
`LSC_DEC_TEST("malformed_burst_headers",
              begin
  round_t base;
  int slot;
  max_cycles = 600_000;
  base = 16'h0040;
  surgeries.push_back(make_surgery(0, 'h44, 'h47, 0, 1, 2));
  setup_tile('{5, 5}, '{0}, '{1}, '{SeamZZ}, base, 4, 4);
  build_plan(base, 200);
  header_commit = 4;
  slot = 0;
  for (int burst = 0; burst < 3; burst++) begin
    int length;
    stream_plan(slot, slot + 8);
    header_watch = 1'b1;
    slot += 8;
    length = 24 + $urandom_range(24);
    note($sformatf("burst of %0d malformed frames from round %04h", length, plan[slot].mask.round));
    if (burst == 0)
      for (int step = 0; step < length; step++) begin
        put_mask_frame(plan[slot].mask);
        mask_bfm.wait_idle();
        put_event_frame(plan[slot].frame, 2, 1);
        event_bfm.wait_idle();
        slot++;
      end
    else
      for (int group = 0; group < length / 4; group++) begin
        for (int step = 0; step < 4; step++) put_mask_frame(plan[slot+step].mask);
        mask_bfm.wait_idle();
        for (int step = 0; step < 4; step++) put_event_frame(plan[slot+step].frame, 2, 1);
        event_bfm.wait_idle();
        slot += 4;
      end
  end
  stream_plan(slot, slot + 8);
  header_watch = 1'b0;
  finish_run();
  note($sformatf("%0d headers checked, %0d of them held", headers_checked, headers_held));
  if (headers_checked < 100) fail("fewer than 100 headers were checked");
end)
