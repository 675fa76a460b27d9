// System tests

// One ZZ merge and its split on two distance-3 patches, no errors
`LSC_SYS_TEST("sys_merge_zz",
              begin
  groups = 1;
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

// Random merges and measures with conditionals, errors and backpressure
`LSC_SYS_TEST("sys_random",
              begin
  int steps;
  groups = 2;
  commit_layers = 1 + $urandom_range(3);
  buffer_layers = 1 + $urandom_range(3);
  error_permille = 100 + $urandom_range(300);
  seam_error_percent = $urandom_range(100);
  data_errors = 1'b1;
  frame_backpressure = $urandom_range(50);
  sequencer.set_mask_backpressure($urandom_range(25));
  sequencer.set_issue_backpressure($urandom_range(25));
  steps = 12 + $urandom_range(6);
  for (int step = 0; step < steps; step++) begin
    if ($urandom_range(2) == 0) add_measure($urandom_range(3), $urandom_range(1), 1'($urandom_range(1)));
    else add_merge($urandom_range(1), 1'($urandom_range(1)), 1'($urandom_range(1)));
  end
  run_program();
end)
