// Memory experiments on rotated surface-code tiles

// Draw one data error on each patch every spacing rounds, at most weight
// errors per patch inside any span of spacing rounds
task automatic sparse_errors(round_t first_round, int count, int spacing, int weight);
  for (int start = 2; start + 1 < count; start += spacing)
    foreach (patch_distance[patch])
      for (int error = 0; error < weight; error++) begin
        injection_t injection;
        injection.round = int'(first_round) + start + $urandom_range(spacing / 4);
        if (injection.round >= int'(first_round) + count - 1) continue;
        if ($urandom_range(3) == 0) begin
          injection.kind  = 1;
          injection.index = pick_slot(patch);
        end else begin
          injection.kind  = 0;
          injection.index = pick_mechanism(patch);
        end
        if (injection.index >= 0) injections.push_back(injection);
      end
endtask

task automatic memory_run(int distances[$], int commit, int buffer, int count, int weight,
                          real rate, bit must_agree);
  round_t first_round;
  first_round = 16'h0100;
  note($sformatf(
       "memory on %0d patches, C %0d, B %0d, %0d rounds", distances.size(), commit, buffer, count));
  setup_tile(distances, no_seams, no_seams, no_kinds, first_round, commit, buffer);
  if (weight > 0) sparse_errors(first_round, count, 2 * (commit + buffer) + 4, weight);
  noise_rate = rate;
  build_plan(first_round, count);
  note($sformatf("%0d errors placed, streaming", injections.size()));
  stream_plan();
  finish_run();
  compare_truth(must_agree);
endtask

`LSC_DEC_TEST("memory_d3_quiet",
              begin
  memory_run('{3}, 4, 4, 40, 0, 0.0, 1);
end)

`LSC_DEC_TEST("memory_mixed_sparse",
              begin
  rec_sink.set_backpressure(25);
  frm_sink.set_backpressure(25);
  memory_run('{3, 5, 7, 9}, 4, 4, 120, 1, 0.0, 1);
end)

`LSC_DEC_TEST("memory_weight_bound",
              begin
  rec_sink.set_backpressure(25);
  frm_sink.set_backpressure(25);
  memory_run('{7, 9, 11}, 4, 6, 120, 3, 0.0, 1);
end)

`LSC_DEC_TEST("memory_d15_four_noise",
              begin
  max_cycles = 3_000_000;
  rec_sink.set_backpressure(25);
  frm_sink.set_backpressure(25);
  memory_run('{15, 15, 15, 15}, 8, 8, 150, 0, 0.001, 0);
end)

// Random tiles of one to four patches of distance 3 to 15 on random windows
`LSC_DEC_TEST("memory_random",
              begin
  int distances[$];
  int used;
  int commit;
  int buffer;
  max_cycles = 3_000_000;
  used = 0;
  repeat (1 + $urandom_range(3)) begin
    int distance;
    distance = 3 + 2 * $urandom_range(6);
    if (used + distance * distance - 1 <= NumSlots) begin
      distances.push_back(distance);
      used += distance * distance - 1;
    end
  end
  commit = 1 + $urandom_range(15);
  buffer = $urandom_range(16, 1);
  rec_sink.set_backpressure($urandom_range(60));
  frm_sink.set_backpressure($urandom_range(60));
  event_bfm.set_gap($urandom_range(30));
  mask_bfm.set_gap($urandom_range(10));
  memory_run(distances, commit, buffer, 100, 1, 0.0005 * $urandom_range(2), 0);
end)
