// Event frames without a mask, mask release, and dropped event beats

// Fail unless a counter reads the value that the stimulus was built to give
task automatic expect_counter(logic [11:0] addr, int unsigned expected);
  logic [31:0] data;
  reg_read(addr, data);
  if (data !== expected)
    fail($sformatf("%s reads %0d, the stimulus gives %0d", reg_name(addr), data, expected));
endtask

// Fail on any record of an operation ID that no sent header listed
task automatic check_record_ids(bit listed[int]);
  foreach (record_log[index])
    if (!listed.exists(int'(record_log[index][7:0])))
      fail($sformatf(
           "record %0d is for op %0d, which no header listed", index, record_log[index][7:0]));
endtask

// Memory of a distance-5 and a distance-7 patch whose data errors all fall
// early, so that their stabilizers read 1 from then on; four later rounds
// lose their mask frames, one of them lists an operation and one is lost
task automatic no_mask_run();
  round_t first_round;
  int last_error;
  int count;
  int quiet_from;
  first_round = 16'h0100;
  count = 72;
  last_error = 'h100 + 5;
  listings.push_back('{round: 'h100 + 24, ctx: 0, id: 50, seam: 0, opens: 1'b0});
  listings.push_back('{round: 'h100 + 30, ctx: 1, id: 51, seam: 0, opens: 1'b0});
  listings.push_back('{round: 'h100 + 40, ctx: 2, id: 52, seam: 0, opens: 1'b0});
  injections.push_back('{round: 'h100 + 50, kind: 3, index: 0});
  setup_tile('{5, 7}, no_seams, no_seams, no_kinds, first_round, 4, 4);
  foreach (patch_distance[patch])
    for (int error = 0; error < (patch_distance[patch] - 1) / 2; error++)
      injections.push_back('{round: 'h100 + 3 + error, kind: 0, index: pick_mechanism(patch)});
  build_plan(first_round, count);
  note($sformatf(
       "%0d data errors up to round %0h, then no mask frame for rounds %0h, %0h and %0h",
       injections.size(),
       last_error,
       'h100 + 24,
       'h100 + 25,
       'h100 + 40
       ));
  plan[24].send_mask = 1'b0;
  plan[25].send_mask = 1'b0;
  plan[40].send_mask = 1'b0;
  note("round 132 is lost and has no mask frame either");
  plan[50].send_mask = 1'b0;
  stream_plan();
  finish_run();
  expect_counter(RegCntNoMask, 4);
  compare_truth(1);

  // Check that no frame beat after the errors' windows flips anything
  quiet_from = last_error + 4 + 1;
  foreach (frame_log[index])
    if (int'(frame_log[index][15:0]) >= quiet_from && frame_log[index][31:16] != '0)
      fail($sformatf(
           "frame beat of round %0h flips %04h, after the last error in round %0h",
           frame_log[index][15:0],
           frame_log[index][31:16],
           last_error
           ));
endtask

// Mask frames of four rounds sent ahead and never used, then a session
// whose rounds restart far below them
task automatic stale_masks_run();
  int first_count;
  int second_count;
  first_count  = 40;
  second_count = 60;
  setup_tile('{5, 5}, no_seams, no_seams, no_kinds, 16'h2000, 4, 4);
  build_plan(16'h2000, first_count);
  note("first session from round 2000 with no errors");
  stream_plan(0, first_count);
  note("mask frames of rounds 2028 to 202b, kept");
  for (int index = 0; index < MaskKeep; index++)
    put_mask_frame(make_mask_frame(16'h2000 + 16'(first_count + index), graph.all_patches_mask()));
  mask_bfm.wait_idle();
  wait_cycles(64);
  check_counters(1);
  expect_counter(RegCntMaskDrop, 0);

  // Second session from round 0x0010, its errors well clear of its ends
  session = 8'hC3;
  errors.restart();
  foreach (patch_distance[patch]) begin
    injections.push_back('{round: 'h10 + 8, kind: 0, index: pick_mechanism(patch)});
    injections.push_back('{round: 'h10 + 30, kind: 1, index: pick_slot(patch)});
  end
  build_plan(16'h0010, second_count);
  note("second session from round 0010: its first mask frame meets four kept ones");
  put_mask_frame(plan[first_count].mask);
  mask_bfm.wait_idle();
  wait_cycles(8);
  put_event_frame(plan[first_count].frame, EventFrameBeats, EventFrameBeats - 1);
  event_bfm.wait_idle();
  wait_cycles(64);
  check_counters(1);
  expect_counter(RegCntMaskDrop, 1);
  expect_counter(RegCntNoMask, 1);
  note("the rest of the second session, every round with its mask frame");
  stream_plan(first_count + 1);
  finish_run();
  expect_counter(RegCntMaskDrop, 1);
  expect_counter(RegCntNoMask, 1);
  expect_counter(RegCntFlush, 1);
  compare_truth(1);
endtask

// Event beats that would list operations 0x90 to 0xC0 if taken as a header
function automatic event_frame_t header_like_events(event_frame_t frame);
  for (int word = 0; word < NumWords; word++) begin
    frame.events[WordBits*word+:WordBits] = {
      8'h77, 8'hC0 + 8'(word), 8'hB0, 8'hA0, 8'h90, 4'hF, 4'h0, 16'h1234 + 16'(word)
    };
  end
  return frame;
endfunction

// Send the event frame of plan entry index alone and wait a round
task automatic event_frame_alone(int index);
  put_event_frame(plan[index].frame, EventFrameBeats, EventFrameBeats - 1);
  event_bfm.wait_idle();
  wait_cycles(64);
endtask

// Mask frames kept for the next rounds across the wrap of round numbers:
// the event frame of round fffe pairs, keeps rounds 0000 and 0002 (two and
// four ahead) and releases round 0003 (five ahead)
task automatic release_window_run();
  int index;
  int count;
  index = 14;
  count = 48;
  setup_tile('{5, 5}, '{0}, '{1}, '{SeamZZ}, 16'hFFF0, 4, 4);
  foreach (patch_distance[patch]) begin
    injections.push_back('{round: int'(round_t'(16'hFFF0 + 16'd6)), kind: 0,
                         index: pick_mechanism(patch)});
    injections.push_back('{round: int'(round_t'(16'hFFF0 + 16'd30)), kind: 1,
                         index: pick_slot(patch)});
  end
  build_plan(16'hFFF0, count);
  stream_plan(0, index);

  note("mask frames of rounds fffe, 0000, 0002 and 0003 kept");
  put_mask_frame(plan[index].mask);
  put_mask_frame(plan[index+2].mask);
  put_mask_frame(plan[index+4].mask);
  put_mask_frame(plan[index+5].mask);
  mask_bfm.wait_idle();
  wait_cycles(8);
  expect_counter(RegCntMaskDrop, 0);

  note("round fffe pairs, round ffff has no mask frame");
  event_frame_alone(index);
  expect_counter(RegCntNoMask, 0);
  event_frame_alone(index + 1);
  check_counters(1);
  expect_counter(RegCntNoMask, 1);

  note("rounds 0000 to 0002 pair, round 0003 was released");
  put_mask_frame(plan[index+3].mask);
  mask_bfm.wait_idle();
  event_frame_alone(index + 2);
  event_frame_alone(index + 3);
  event_frame_alone(index + 4);
  check_counters(1);
  expect_counter(RegCntNoMask, 1);
  event_frame_alone(index + 5);
  check_counters(1);
  expect_counter(RegCntNoMask, 2);
  stream_plan(index + 6);
  finish_run();
  expect_counter(RegCntNoMask, 2);
  expect_counter(RegCntMaskDrop, 0);
  expect_counter(RegCntFlush, 0);
  compare_truth(1);
endtask

// Reset of the decoder after the seventh beat of an event frame; the tail
// comes after the reset and must be dropped
task automatic reset_in_frame_run();
  int reset_index;
  longint sent_before;
  event_frame_t frame;
  bit listed[int];
  reset_index = 24;
  surgeries.push_back(make_surgery(0, 'h48, 'h4C, 0, 30, 31));
  surgeries.push_back(make_surgery(0, 'h60, 'h64, 1, 32, 33));
  listings.push_back('{round: 'h40 + reset_index, ctx: 2, id: 40, seam: 1, opens: 1'b0});
  stream_setup(4, 4, 80);
  foreach (plan[index])
    for (int ctx = 0; ctx < NumCtx; ctx++)
      if (plan[index].frame.parity[ctx]) listed[int'(plan[index].frame.op[ctx])] = 1;
  stream_plan(0, reset_index);

  // Send the frame and reset after its seventh beat
  frame = header_like_events(plan[reset_index].frame);
  sent_before = event_bfm.beats_sent;
  put_event_frame(frame, EventFrameBeats, EventFrameBeats - 1);
  while (event_bfm.beats_sent < sent_before + 7) @(posedge clk);
  note("seven beats of the event frame of round 58 taken, resetting the decoder");
  reset_dut(5);
  event_bfm.wait_idle();
  wait_cycles(16);
  note($sformatf(
       "%0d beats of the tail taken after the reset", event_bfm.beats_sent - sent_before - 7));
  expect_counter(RegCntLayers, 0);
  expect_counter(RegCntMalformed, 0);
  reg_check(RegStatus, 32'h0, 32'h0000_007F);
  check_counters(1);

  // Load the graph and table again, and end the mask monitor's first frame
  note("loading the graph again, then the rounds from 59 on");
  set_ctrl(4, 4);
  load_graph(0);
  swap_graph(0, plan[reset_index+1].frame.round);
  load_op_table();
  mask_bfm.put_beat(64'h0, 1'b1);
  mask_bfm.wait_idle();
  stream_plan(reset_index + 1);
  finish_run();
  expect_counter(RegCntNoMask, 0);
  check_record_ids(listed);
  foreach (record_log[index])
    if (record_log[index][7:0] == 8'd40)
      fail("the operation of the frame cut by the reset has a record");
endtask

// Frames of 19 beats and more, and a frame cut at its 18th beat whose tlast
// comes in the next frame
task automatic long_frames_run();
  bit listed[int];
  for (int round = 'h44; round < 'h40 + 44; round += 2)
    listings.push_back('{round: round, ctx: round % 4, id: round, seam: 1, opens: 1'b0});
  stream_setup(4, 4, 48);
  note("frames of 19, 20 and 40 beats, and one of 18 beats with no tlast");
  plan[6].event_beats  = 19;
  plan[6].event_last   = 18;
  plan[12].event_beats = 20;
  plan[12].event_last  = 19;
  plan[18].event_beats = 40;
  plan[18].event_last  = 39;
  plan[26].event_last  = 99;
  foreach (plan[index])
    for (int ctx = 0; ctx < NumCtx; ctx++)
      if (plan[index].frame.parity[ctx]) listed[int'(plan[index].frame.op[ctx])] = 1;

  stream_plan(0, 8);
  check_counters(1);
  expect_counter(RegCntMalformed, 1);
  stream_plan(8, 20);
  check_counters(1);
  expect_counter(RegCntMalformed, 3);
  note("the frame after the one with no tlast is dropped up to its tlast");
  stream_plan(20, 28);
  check_counters(1);
  expect_counter(RegCntMalformed, 4);
  stream_plan(28);
  finish_run();
  expect_counter(RegCntMalformed, 4);
  expect_counter(RegCntFlush, 1);
  check_record_ids(listed);
endtask

// Write CTRL.FLUSH once the input has taken a few beats of a frame
task automatic flush_after_beats(int beats);
  longint sent_before;
  sent_before = event_bfm.beats_sent;
  while (event_bfm.beats_sent < sent_before + longint'(beats)) @(posedge clk);
  reg_write(RegCtrl, shadow_ctrl | 32'h0001_0000);
endtask

// Fail unless STATUS shows no flush pending and no stored layer within a
// number of cycles
task automatic wait_flush_done(int limit_cycles, string where);
  logic [31:0] status;
  longint start;
  start = cycle;
  do begin
    reg_read(RegStatus, status);
  end while ((status[9] || status[6:0] != 0) && cycle < start + longint'(limit_cycles));
  if (status[9] || status[6:0] != 0)
    fail($sformatf(
         "STATUS reads %08h %0d cycles %s, with a flush pending or layers stored",
         status,
         limit_cycles,
         where
         ));
  else note($sformatf("flush done %0d cycles %s", cycle - start, where));
endtask

// CTRL.FLUSH written while the input drops beats, after a frame cut at its
// 18th beat and after a reset inside a frame. Nothing is stored between the
// write and the end of the dropped beats, so the flush must end there.
task automatic flush_in_dropped_run();
  int cut_index;
  int reset_index;
  longint sent_before;
  cut_index   = 10;
  reset_index = 24;
  stream_setup(4, 4, 60);
  plan[cut_index].event_last = 99;
  stream_plan(0, cut_index + 1);

  note("CTRL.FLUSH while the frame after the cut one is dropped");
  put_event_frame(plan[cut_index+1].frame, EventFrameBeats, EventFrameBeats - 1);
  flush_after_beats(5);
  event_bfm.wait_idle();
  wait_flush_done(20000, "after the dropped beats");
  check_counters(1);
  stream_plan(cut_index + 2, reset_index);

  note("reset inside a frame, then CTRL.FLUSH while its tail is dropped");
  event_bfm.set_gap(60);
  put_event_frame(plan[reset_index].frame, EventFrameBeats, EventFrameBeats - 1);
  sent_before = event_bfm.beats_sent;
  while (event_bfm.beats_sent < sent_before + 4) @(posedge clk);
  reset_dut(3);
  flush_after_beats(2);
  event_bfm.wait_idle();
  event_bfm.set_gap(0);
  wait_flush_done(64, "after the dropped tail");
  check_counters(1);

  note("loading the graph again, then the rest of the rounds");
  set_ctrl(4, 4);
  load_graph(0);
  swap_graph(0, plan[reset_index+1].frame.round);
  load_op_table();
  mask_bfm.put_beat(64'h0, 1'b1);
  mask_bfm.wait_idle();
  stream_plan(reset_index + 1);
  finish_run();
  expect_counter(RegCntMalformed, 0);
endtask

// Cycles of the last mask beat and the last event beat, for the test below
longint last_mask_cycle;
longint last_event_cycle;

always @(posedge clk) begin
  if (mask_valid === 1'b1 && mask_last === 1'b1) last_mask_cycle <= cycle;
  if (ev_tvalid === 1'b1 && ev_tready === 1'b1 && ev_tlast === 1'b1) last_event_cycle <= cycle;
end

// Send the event frame of plan entry event_index and a mask frame whose last
// beat comes in the cycle of the event frame's last beat
task automatic same_cycle_frames(int event_index, mask_frame_t mask);
  put_event_frame(plan[event_index].frame, EventFrameBeats, EventFrameBeats - 1);
  repeat (2) @(negedge clk);
  put_mask_frame(mask);
  event_bfm.wait_idle();
  mask_bfm.wait_idle();
  wait_cycles(4);
  if (last_mask_cycle != last_event_cycle)
    fail($sformatf(
         "the last mask beat came in cycle %0d and the last event beat in %0d, not together",
         last_mask_cycle,
         last_event_cycle
         ));
  wait_cycles(60);
endtask

// A mask frame whose last beat comes with the last beat of the event frame
// of its round is not paired, stays kept, and is released by the next event
// frame; one of a round two ahead stays kept and pairs later, and a fifth
// is dropped although the event frame releases one in the same cycle
task automatic same_cycle_run();
  stream_setup(4, 4, 40);
  stream_plan(0, 10);

  note("mask frame of round 4a ends with the event frame of round 4a");
  same_cycle_frames(10, plan[10].mask);
  check_counters(1);
  expect_counter(RegCntNoMask, 1);

  note("mask frame of round 4d ends with the event frame of round 4b");
  put_mask_frame(plan[12].mask);
  mask_bfm.wait_idle();
  same_cycle_frames(11, plan[13].mask);
  check_counters(1);
  expect_counter(RegCntNoMask, 2);
  event_frame_alone(12);
  event_frame_alone(13);
  check_counters(1);
  expect_counter(RegCntNoMask, 2);

  note("mask frames of 4e to 51 kept, one of 52 ends with the event frame of 4e");
  for (int index = 14; index < 18; index++) put_mask_frame(plan[index].mask);
  mask_bfm.wait_idle();
  same_cycle_frames(14, plan[18].mask);
  check_counters(1);
  expect_counter(RegCntMaskDrop, 1);
  for (int index = 15; index < 19; index++) event_frame_alone(index);
  check_counters(1);
  expect_counter(RegCntNoMask, 3);
  stream_plan(19);
  finish_run();
  expect_counter(RegCntMaskDrop, 1);
  expect_counter(RegCntNoMask, 3);
endtask

`LSC_DEC_TEST("no_mask_nonzero_results",
              begin
  no_mask_run();
end)

`LSC_DEC_TEST("stale_masks_after_round_restart",
              begin
  stale_masks_run();
end)

`LSC_DEC_TEST("mask_release_window",
              begin
  release_window_run();
end)

`LSC_DEC_TEST("reset_in_event_frame",
              begin
  reset_in_frame_run();
end)

`LSC_DEC_TEST("long_event_frames",
              begin
  long_frames_run();
end)

`LSC_DEC_TEST("flush_in_dropped_beats",
              begin
  flush_in_dropped_run();
end)

`LSC_DEC_TEST("mask_in_event_last_cycle",
              begin
  same_cycle_run();
end)
