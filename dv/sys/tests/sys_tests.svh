// System tests

// One ZZ merge and its split on two distance-3 patches, no errors
`LSC_SYS_TEST("sys_merge_zz",
              begin
  groups = 1;
  check_latency = 1'b1;
  add_merge(0, 1'b1);
  run_program();
end)

// Three ZZ merges with measurement and data errors, one on the seam in
// every merge's first round
`LSC_SYS_TEST("sys_merge_zz_errors",
              begin
  groups = 1;
  error_permille = 300;
  seam_error_percent = 100;
  data_errors = 1'b1;
  add_merge(0, 1'b1);
  add_merge(0, 1'b0);
  add_merge(0, 1'b1);
  run_program();
end)

// XX merges beside ZZ merges, with errors in both groups
`LSC_SYS_TEST("sys_merge_xx_errors",
              begin
  groups = 2;
  error_permille = 300;
  seam_error_percent = 100;
  data_errors = 1'b1;
  add_merge(1, 1'b1);
  add_merge(0, 1'b0);
  add_merge(1, 1'b0);
  add_merge(0, 1'b1);
  add_merge(1, 1'b1);
  run_program();
end)

// Measures on both readout lines between merges, with errors
`LSC_SYS_TEST("sys_measure",
              begin
  groups = 2;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  add_measure(2, 0, 1'b1);
  add_measure(3, 1, 1'b0);
  add_merge(0, 1'b1);
  add_measure(0, 0, 1'b0);
  add_measure(1, 1, 1'b1);
  add_merge(1, 1'b1);
  add_merge(0, 1'b0);
  add_measure(3, 0, 1'b1);
  run_program();
end)

// Distance-5 patches, two errors a group and span
`LSC_SYS_TEST("sys_merge_d5",
              begin
  groups = 2;
  distance = 5;
  commit_layers = 3;
  buffer_layers = 3;
  error_permille = 400;
  seam_error_percent = 100;
  data_errors = 1'b1;
  add_merge(0, 1'b1);
  add_merge(1, 1'b1);
  add_merge(0, 1'b0);
  add_measure(1, 0, 1'b1);
  add_merge(1, 1'b0);
  run_program();
end)

// Random merges and measures with conditionals, errors and backpressure, on
// C of 2 to 4 (sys_window_c1 takes C = 1)
`LSC_SYS_TEST("sys_random",
              begin
  int steps;
  groups = 2;
  commit_layers = 2 + draw(3);
  buffer_layers = 1 + draw(4);
  error_permille = 100 + draw(301);
  seam_error_percent = draw(101);
  data_errors = 1'b1;
  frame_backpressure = draw(51);
  sequencer.set_mask_backpressure(draw(26));
  sequencer.set_issue_backpressure(draw(26));
  steps = 12 + draw(7);
  for (int step = 0; step < steps; step++) begin
    if (draw(3) == 0) add_measure(draw(4), draw(2), 1'(draw(2)));
    else add_merge(draw(2), 1'(draw(2)), 1'(draw(2)));
  end
  run_program();
end)

// Operation IDs from a pool of five, each written to the decoder's operation
// table before its push
`LSC_SYS_TEST("sys_id_reuse",
              begin
  groups = 2;
  id_pool = 5;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 16; step++) begin
    if (step % 4 == 3) add_measure(draw(4), draw(2), 1'(draw(2)));
    else add_merge(step % 2, 1'(draw(2)));
  end
  run_program();
end)

// The frame output held off for 40 rounds, so that the decoder's outputs back
// up while the controller goes on
`LSC_SYS_TEST("sys_frame_stall",
              begin
  groups = 2;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 10; step++) add_merge(step % 2, 1'(draw(2)));
  fork
    begin
      wait (running);
      while (round_now < start_round + 8) @(posedge clk);
      note("holding the frame output");
      frame_backpressure = 100;
      while (round_now < start_round + 48) @(posedge clk);
      note("releasing the frame output");
      frame_backpressure = 0;
    end
  join_none
  run_program();
end)

// Erased seam words in every merge's second round, which make the merge
// unreliable, and erased words of patch slots alone
`LSC_SYS_TEST("sys_erasure",
              begin
  groups = 2;
  erase_merge_round = 1;
  erase_patch_percent = 20;
  for (int step = 0; step < 8; step++) begin
    if (step % 4 == 3) add_measure(draw(4), draw(2), 1'(draw(2)));
    else add_merge(step % 2, 1'(draw(2)));
  end
  run_program();
end)

// Records by the end of round r + W + C + 1 at the reset window size, with
// sparse errors, the controller's event frame of round r arriving in round
// r + 1
`LSC_SYS_TEST("sys_record_latency",
              begin
  groups = 2;
  commit_layers = 4;
  buffer_layers = 4;
  deadline = 32;
  check_latency = 1'b1;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 8; step++) add_merge(step % 2, 1'(draw(2)));
  run_program();
end)

// One commit layer a window, with errors in both groups, so that every window
// must end within a round
`LSC_SYS_TEST("sys_window_c1",
              begin
  groups = 2;
  commit_layers = 1;
  buffer_layers = 3;
  error_permille = 300;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 16; step++) begin
    if (step % 4 == 3) add_measure(draw(4), draw(2), 1'(draw(2)));
    else add_merge(step % 2, 1'(draw(2)), 1'(draw(2)));
  end
  run_program();
end)

// A reset after another tile was written, then only the new tile's entries
// written: the entries above it must read as empty, with no listing counted
`LSC_SYS_TEST("sys_graph_after_reset",
              begin
  groups = 2;
  distance = 5;
  build_tile();
  write_graph(used_slots);
  note("resetting both blocks");
  @(negedge clk);
  ctl_rst_n = 1'b0;
  dec_rst_n = 1'b0;
  repeat (4) @(negedge clk);
  ctl_rst_n = 1'b1;
  dec_rst_n = 1'b1;
  repeat (2) @(negedge clk);
  distance = 3;
  graph_slots = -1;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 4; step++) add_merge(step % 2, 1'(draw(2)));
  run_program();
end)

// The controller reset alone in mid-run and started again with a new session
// and first round, while the decoder holds layers and records of the old run
`LSC_SYS_TEST("sys_controller_restart",
              begin
  groups = 2;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 10; step++) add_merge(step % 2, 1'(draw(2)));
  error_span = commit_layers + buffer_layers + 2;
  error_budget = (distance - 1) / 2;
  error_first = start_round + 4;
  error_last = start_round + 28;
  prepare();
  start_traffic();
  while (round_now < start_round + 2) @(posedge clk);
  push_program();
  while (round_now < start_round + 36) @(posedge clk);

  // The mask frame of the second round after the restart arrives while the
  // decoder keeps three of the old run and the first of the new one, so it
  // is dropped. The event frame of the first round then releases the old
  // ones. The first and second rounds find no mask, after the one of the
  // start of the test.
  restart_controller(start_round + 'h100, session + 1);
  expected_no_mask = 3;
  expected_mask_drop = 1;
  expected_flush = 1;
  for (int step = 0; step < 6; step++) add_merge(step % 2, 1'(draw(2)));
  while (round_now < start_round + 2) @(posedge clk);
  push_program();
  finish_run();
  final_checks();
end)

// Bank 1 written with the same tile under traffic and swapped in 90 rounds
// after the write, with merges before and after the swap, at an error rate
// that the decoder keeps up with at C = 4
`LSC_SYS_TEST("sys_graph_swap",
              begin
  logic [31:0] status;
  int swap_round;
  groups = 2;
  commit_layers = 4;
  buffer_layers = 4;
  error_permille = 50;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 12; step++) add_merge(step % 2, 1'(draw(2)));
  start_run();
  write_graph(0, 1'b1);
  swap_round = round_now + 90;
  note($sformatf("requesting the swap to bank 1 at round %04h", swap_round));
  dec_write(DecGraphSwap, {15'h0, 1'b1, 16'(swap_round)});
  push_program();
  while (round_now < swap_round) @(posedge clk);
  for (int step = 0; step < 12; step++) add_merge(step % 2, 1'(draw(2)));
  push_program();
  finish_run();
  final_checks();
  dec_read(12'h008, status);
  if (status[12:10] !== 3'b011)
    fail($sformatf("decoder STATUS reads %08h at the end, bank 1 is not active", status));
end)

// Distance-7 patches, three errors a group and span
`LSC_SYS_TEST("sys_merge_d7",
              begin
  groups = 2;
  distance = 7;
  commit_layers = 3;
  buffer_layers = 4;
  error_permille = 500;
  seam_error_percent = 100;
  data_errors = 1'b1;
  for (int step = 0; step < 6; step++) begin
    if (step == 4) add_measure(1, 1, 1'(draw(2)));
    else add_merge(step % 2, 1'(draw(2)));
  end
  run_program();
end)

// Merges with errors for about 450 rounds at C = B = 2
`LSC_SYS_TEST("sys_long_run",
              begin
  groups = 2;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 80; step++) add_merge(step % 2, 1'(draw(2)));
  run_program();
end)

// The decoder reset alone in the last round that lists operations, then
// configured again. The operations whose records it dropped commit unreliable
// by the controller's record timeout, the ones listed in that round commit
// unreliable through the not-decoded bit, and new merges after the swap
// commit as usual.
`LSC_SYS_TEST("sys_decoder_restart",
              begin
  int swap_round;
  groups = 2;
  error_permille = 200;
  seam_error_percent = 50;
  data_errors = 1'b1;
  for (int step = 0; step < 8; step++) add_merge(step % 2, 1'(draw(2)));
  start_run();
  error_last = start_round + 24;
  push_program();
  reset_decoder_in_last_round();

  // The mask frame of the next round was sent before the reset and the one
  // after it aligns the monitor, so the event frames of the round of the
  // reset and of the two after it find no mask. The corrections of the
  // layers that the reset dropped never reach the frame beats.
  expected_no_mask = 3;
  check_frames = 1'b0;
  dec_write(DecCtrl, {19'h0, 5'(buffer_layers), 3'h0, 5'(commit_layers)});
  write_graph(graph_slots);
  swap_round = round_now + 85;
  note($sformatf("requesting bank 0 again at round %04h", swap_round));
  dec_write(DecGraphSwap, {15'h0, 1'b0, 16'(swap_round)});
  while (round_now < swap_round + 2) @(posedge clk);
  error_first = swap_round + 4;
  error_last  = 32'h7FFF_FFFF;
  for (int step = 0; step < 8; step++) add_merge(step % 2, 1'(draw(2)));
  push_program();
  finish_run();
  final_checks();
end)

// The decoder reset alone at C = B = 4 with no errors, then left with no
// active bank for 100 rounds before it is configured again. Its windows of
// layers with no valid slot must keep up with the stream, and the records of
// the operations listed in the round of the reset must leave by r + W + C + 1.
`LSC_SYS_TEST("sys_decoder_no_bank",
              begin
  int swap_round;
  groups = 2;
  commit_layers = 4;
  buffer_layers = 4;
  check_latency = 1'b1;
  for (int step = 0; step < 8; step++) add_merge(step % 2, 1'(draw(2)));
  start_run();
  push_program();
  reset_decoder_in_last_round();
  expected_no_mask = 3;
  swap_round = round_now + 100;
  while (round_now < swap_round) @(posedge clk);
  dec_write(DecCtrl, {19'h0, 5'(buffer_layers), 3'h0, 5'(commit_layers)});
  write_graph(graph_slots);
  swap_round = round_now + 85;
  note($sformatf("requesting bank 0 again at round %04h", swap_round));
  dec_write(DecGraphSwap, {15'h0, 1'b0, 16'(swap_round)});
  while (round_now < swap_round + 2) @(posedge clk);
  for (int step = 0; step < 4; step++) add_merge(step % 2, 1'(draw(2)));
  push_program();
  finish_run();
  final_checks();
end)
