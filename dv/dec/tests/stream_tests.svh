// Stream errors, flushes, capacity, window sizes and resets

// One distance-5 and one distance-7 patch joined by nothing, with sparse
// errors, C and B as given; the test edits the plan before it is sent
task automatic stream_setup(int commit, int buffer, int count);
  setup_tile('{5, 5}, '{0}, '{1}, '{SeamZZ}, 16'h0040, commit, buffer);
  sparse_errors(16'h0040, count, 16, 1);
  build_plan(16'h0040, count);
endtask

task automatic stream_finish();
  stream_plan();
  finish_run();
endtask

`LSC_DEC_TEST("erasures",
              begin
  for (int round = 'h44; round < 'h40 + 60; round += 3) begin
    injections.push_back('{round: round, kind: 2, index: $urandom_range(3)});
    if ($urandom_range(1)) injections.push_back('{round: round, kind: 2, index: $urandom_range(3)});
  end
  stream_setup(4, 4, 64);
  stream_finish();
  compare_truth(0);
end)

`LSC_DEC_TEST("lost_rounds",
              begin
  injections.push_back('{round: 'h48, kind: 3, index: 0});
  injections.push_back('{round: 'h55, kind: 3, index: 0});
  injections.push_back('{round: 'h56, kind: 3, index: 0});
  stream_setup(4, 4, 64);
  stream_finish();
  compare_truth(0);
end)

`LSC_DEC_TEST("event_without_mask",
              begin
  stream_setup(3, 5, 48);
  plan[10].send_mask = 1'b0;
  plan[20].send_mask = 1'b0;
  plan[21].send_mask = 1'b0;
  stream_finish();
end)

`LSC_DEC_TEST("malformed_event_frames",
              begin
  stream_setup(4, 4, 48);
  note("a short frame, a long frame and a frame with no tlast");
  plan[8].event_beats = 9;
  plan[8].event_last = 8;
  plan[16].event_beats = 21;
  plan[16].event_last = 20;
  plan[24].event_last = 99;
  plan[30].event_beats = 1;
  plan[30].event_last = 0;

  stream_plan(0, 10);
  check_counters(1);
  stream_plan(10, 17);
  check_counters(1);
  stream_plan(17, 18);
  check_counters(1);
  stream_plan(18, 19);
  check_counters(1);
  stream_plan(19, 26);
  check_counters(1);
  stream_plan(26, 32);
  check_counters(1);
  stream_plan(32);
  finish_run();
end)

`LSC_DEC_TEST("malformed_mask_frames",
              begin
  stream_setup(4, 4, 40);
  plan[6].mask.beats = 16;
  plan[12].mask.beats = 18;
  plan[18].mask.beats = 2;
  stream_finish();
end)

`LSC_DEC_TEST("mask_frames_ahead",
              begin
  stream_setup(4, 4, 40);
  note("mask frames five rounds ahead of their event frames");
  for (int index = 0; index < 6; index++) put_mask_frame(plan[index].mask);
  for (int index = 0; index < 6; index++) plan[index].send_mask = 1'b0;
  mask_bfm.wait_idle();
  stream_finish();
end)

`LSC_DEC_TEST("round_gap",
              begin
  stream_setup(4, 4, 60);
  note("round 0x50 is never sent");
  plan[16].send_mask  = 1'b0;
  plan[16].send_event = 1'b0;
  stream_finish();
end)

`LSC_DEC_TEST("session_change",
              begin
  stream_setup(4, 4, 60);
  for (int index = 30; index < plan.size(); index++) plan[index].frame.session = 8'hA7;
  stream_finish();
end)

`LSC_DEC_TEST("ctrl_flush",
              begin
  stream_setup(5, 3, 60);
  plan[13].flush_after = 1'b1;
  plan[14].flush_after = 1'b1;
  plan[40].flush_after = 1'b1;
  stream_finish();
end)

`LSC_DEC_TEST("window_over_capacity",
              begin
  max_cycles = 800_000;
  note("four distance-15 patches at 3% noise");
  setup_tile('{15, 15, 15, 15}, no_seams, no_seams, no_kinds, 16'h0010, 8, 8);
  listings.push_back('{round: 'h18, ctx: 0, id: 7, seam: 0, opens: 1'b0});
  noise_rate = 0.03;
  build_plan(16'h0010, 48);
  stream_plan();
  finish_run(200000);
end)

`LSC_DEC_TEST("operation_seam_zero",
              begin
  listings.push_back('{round: 'h45, ctx: 1, id: 99, seam: 0, opens: 1'b0});
  listings.push_back('{round: 'h46, ctx: 3, id: 98, seam: 0, opens: 1'b1});
  listings.push_back('{round: 'h46, ctx: 0, id: 97, seam: 1, opens: 1'b1});
  stream_setup(4, 4, 32);
  stream_finish();
end)

// Window sizes at the ends of the ranges of C and B
task automatic window_variant(int commit, int buffer);
  surgeries.push_back(make_surgery(0, 'h48, 'h4C, 0, 30, 31));
  stream_setup(commit, buffer, 80);
  stream_finish();
  compare_truth(0);
endtask

`LSC_DEC_TEST("window_c1_b1",
              begin
  window_variant(1, 1);
end)

`LSC_DEC_TEST("window_c16_b1",
              begin
  window_variant(16, 1);
end)

`LSC_DEC_TEST("window_c1_b16",
              begin
  window_variant(1, 16);
end)

`LSC_DEC_TEST("window_c16_b16",
              begin
  window_variant(16, 16);
end)

`LSC_DEC_TEST("window_c7_b3",
              begin
  window_variant(7, 3);
end)

// A change of C and B between runs, after a flush
`LSC_DEC_TEST("window_resize",
              begin
  stream_setup(2, 9, 60);
  plan[25].flush_after = 1'b1;
  stream_plan(0, 27);
  event_bfm.wait_idle();
  drain_outputs();
  set_ctrl(9, 2);
  stream_plan(27);
  finish_run();
end)

// Outputs held off until the layer store fills, with the mask stream running
`LSC_DEC_TEST("outputs_stalled",
              begin
  max_cycles = 400_000;
  stream_setup(4, 4, 110);
  rec_sink.stall(1'b1);
  frm_sink.stall(1'b1);
  fork
    stream_plan();
    begin
      wait_cycles(64 * 90);
      note("outputs released");
      rec_sink.stall(1'b0);
      frm_sink.stall(1'b0);
    end
  join
  finish_run();
end)

// Wait up to a round for STATUS to show a window running
task automatic wait_window_running();
  logic [31:0] status;
  for (int tries = 0; tries < 20; tries++) begin
    reg_read(RegStatus, status);
    if (status[8]) return;
  end
  note("no window was running in the round before the reset");
endtask

// Reset of the decoder alone under traffic, with an access on every port in
// the first cycle after reset
task automatic reset_under_traffic(int reset_slot, int hold_cycles);
  logic [31:0] data;
  stream_plan(0, reset_slot);
  wait_window_running();
  note("window running and an event frame in progress, resetting the decoder");
  put_event_frame(plan[reset_slot].frame, EventFrameBeats, EventFrameBeats - 1);
  put_mask_frame(plan[reset_slot+1].mask);
  wait_cycles(6);
  rec_sink.set_backpressure(0);
  frm_sink.set_backpressure(0);
  @(negedge clk);
  rst_n = 1'b0;
  model_reset();
  event_bfm.abandon();
  repeat (hold_cycles - 1) @(negedge clk);

  // Queue the first-cycle accesses half a cycle before reset ends
  #1;
  put_event_frame(plan[reset_slot+1].frame, EventFrameBeats, EventFrameBeats - 1);
  note("the mask frame of the first event frame after reset was sent before it");
  mask_bfm.clear();
  mask_bfm.put_beat(64'h0, 1'b0);
  mask_bfm.put_beat(64'h0, 1'b0);
  mask_bfm.put_beat(64'h0, 1'b1);
  fork
    begin
      reg_read(RegId, data);
      if (data !== 32'h4C44_0001) fail($sformatf("ID reads %08h in the first access", data));
    end
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  note("out of reset, loading the graph again");
  check_reset_values_partial();
  fork
    stream_plan(reset_slot + 2);
    begin
      set_ctrl(4, 4);
      load_graph(0);
      swap_graph(0, event_header_round[$] + 16'd100, 0);
      load_op_table();
    end
  join
  finish_run();
endtask

task automatic check_reset_values_partial();
  reg_check(RegCntWindows, 0);
  reg_check(RegIrqStatus, 0);
  reg_check(RegStatus, 0, 32'h0000_1C00);
endtask

`LSC_DEC_TEST("reset_under_traffic",
              begin
  max_cycles = 400_000;
  rec_sink.set_backpressure(30);
  frm_sink.set_backpressure(30);
  stream_setup(4, 4, 320);
  reset_under_traffic(30, 5);
end)

`LSC_DEC_TEST("reset_one_cycle",
              begin
  max_cycles = 400_000;
  stream_setup(6, 2, 320);
  reset_under_traffic(45, 1);
end)

// An event frame with no kept mask frame of its round still releases every
// kept mask frame outside its next four rounds, so two kept frames of earlier
// rounds leave their event frames without a mask
`LSC_DEC_TEST("unpaired_frame_releases_masks",
              begin
  stream_setup(4, 4, 40);
  stream_plan(0, 10);
  note("mask frames of two rounds kept, then an event frame of a later round");
  put_mask_frame(plan[10].mask);
  put_mask_frame(plan[11].mask);
  mask_bfm.wait_idle();
  wait_cycles(8);
  put_event_frame(plan[14].frame, EventFrameBeats, EventFrameBeats - 1);
  event_bfm.wait_idle();
  wait_cycles(64);
  check_counters(1);
  note("the event frames of the two kept rounds");
  put_event_frame(plan[10].frame, EventFrameBeats, EventFrameBeats - 1);
  event_bfm.wait_idle();
  wait_cycles(64);
  put_event_frame(plan[11].frame, EventFrameBeats, EventFrameBeats - 1);
  event_bfm.wait_idle();
  wait_cycles(64);
  check_counters(1);
  stream_plan(12);
  finish_run();
end)

// Merges, errors, erasures, lost rounds, missing mask frames, a session
// change and flushes drawn together, on random C and B and random stalls
`LSC_DEC_TEST("stress_random",
              begin
  seam_kind_e kinds[$];
  int distance;
  int round;
  int id;
  int count;
  max_cycles = 3_000_000;
  distance = 3 + 2 * $urandom_range(2);
  kinds = '{SeamZZ, SeamXX, SeamZZ};
  count = 200;
  round = 'h20;
  id = 1;
  while (round < 'h20 + count - 20) begin
    int seam_index;
    int length;
    seam_index = $urandom_range(2);
    length = 2 + $urandom_range(distance - 1);
    surgeries.push_back(make_surgery(seam_index, round, round + length - 1, seam_index, id,
                                     id + 1));
    id += 2;
    round += length + $urandom_range(6);
  end
  for (int index = 0; index < 12; index++)
    injections.push_back('{round: 'h20 + $urandom_range(count - 1), kind: 2,
                           index: $urandom_range(ErasureWords - 1)});
  for (int index = 0; index < 3; index++)
    injections.push_back('{round: 'h20 + $urandom_range(count - 1), kind: 3, index: 0});
  rec_sink.set_backpressure($urandom_range(70));
  frm_sink.set_backpressure($urandom_range(70));
  event_bfm.set_gap($urandom_range(30));
  mask_bfm.set_gap($urandom_range(10));
  setup_tile('{distance, distance, distance, distance}, '{0, 1, 2}, '{1, 2, 3}, kinds, 16'h0020,
             1 + $urandom_range(15), $urandom_range(16, 1));
  sparse_errors(16'h0020, count, 16, 1);
  noise_rate = 0.0005 * $urandom_range(2);
  build_plan(16'h0020, count);
  for (int index = 0; index < 4; index++) plan[$urandom_range(count - 1)].send_mask = 1'b0;
  plan[$urandom_range(count - 1)].flush_after = 1'b1;
  begin
    int change;
    change = 40 + $urandom_range(count - 80);
    for (int index = change; index < count; index++) plan[index].frame.session = 8'h33;
  end
  if ($urandom_range(1)) begin
    plan[60].event_beats = 5;
    plan[60].event_last  = 4;
  end
  fork
    stream_plan();
    begin
      wait_cycles(64 * (40 + $urandom_range(80)));
      rec_sink.stall(1'b1);
      wait_cycles(64 * $urandom_range(40));
      rec_sink.stall(1'b0);
    end
  join
  finish_run();
end)
