// Cases from the design review

// A lost round on a quiet memory of four distance-15 patches must flip nothing
`LSC_DEC_TEST("lost_round_quiet_memory",
              begin
  max_cycles = 600_000;
  setup_tile('{15, 15, 15, 15}, no_seams, no_seams, no_kinds, 16'h0010, 8, 8);
  injections.push_back('{round: 'h1C, kind: 3, index: 0});
  injections.push_back('{round: 'h2B, kind: 3, index: 0});
  build_plan(16'h0010, 48);
  stream_plan();
  finish_run();
  compare_truth(1);
end)

// A patch measured out and prepared again, with two data errors before its
// first measured round; the slots have FRESH clear
// Find two data errors on a patch that leave one defect: the boundary edge of
// a slot with an observable label, and a spatial edge from that slot to a
// neighbor, which is then the only slot flipped an odd number of times
function automatic bit boundary_chain(int patch, output int boundary, output int spatial);
  foreach (graph.mechanisms[first])
  if (graph.mechanisms[first].patch == patch && !graph.mechanisms[first].spatial
      && graph.mechanisms[first].seam < 0 && graph.mechanisms[first].label.present)
    foreach (graph.mechanisms[second])
    if (graph.mechanisms[second].patch == patch && graph.mechanisms[second].spatial
        && graph.mechanisms[second].seam < 0
        && (graph.mechanisms[second].slot_a == graph.mechanisms[first].slot_a
            || graph.mechanisms[second].slot_b == graph.mechanisms[first].slot_a)) begin
      boundary = first;
      spatial  = second;
      return 1'b1;
    end
  return 1'b0;
endfunction

task automatic prepared_again(int error_round_offset);
  int re_entry;
  int boundary;
  int spatial;
  int defects;
  re_entry = 'h30;
  patch_gaps.push_back('{patch: 0, first: 'h2A, last: re_entry - 1});
  setup_tile('{5, 5}, no_seams, no_seams, no_kinds, 16'h0010, 4, 4);
  if (!boundary_chain(0, boundary, spatial)) fail("no boundary chain of two errors on patch 0");
  note($sformatf(
       "data errors on mechanisms %0d and %0d in round %0h",
       boundary,
       spatial,
       re_entry + error_round_offset
       ));
  injections.push_back('{round: re_entry + error_round_offset, kind: 0, index: boundary});
  injections.push_back('{round: re_entry + error_round_offset, kind: 0, index: spatial});
  build_plan(16'h0010, 64);
  stream_plan();
  finish_run();
  compare_truth(1);
  defects = 0;
  foreach (model.windows[index]) defects += model.windows[index].defects;
  note($sformatf("%0d defects over %0d windows", defects, model.windows.size()));
  if (defects == 0) fail("the errors left no defect, so the case was not reached");
endtask

`LSC_DEC_TEST("patch_prepared_again",
              begin
  prepared_again(0);
end)

`LSC_DEC_TEST("patch_prepared_again_late_errors",
              begin
  prepared_again(1);
end)

// A merge that starts in the round after the split on the same seam
task automatic remerge(seam_kind_e kind, int weight);
  seam_kind_e kinds[$];
  kinds.push_back(kind);
  surgeries.push_back(make_surgery(0, 'h20, 'h24, 0, 40, 41));
  surgeries.push_back(make_surgery(0, 'h25, 'h29, 1, 42, 43));
  surgeries.push_back(make_surgery(0, 'h2A, 'h2B, 2, 44, 45));
  surgeries.push_back(make_surgery(0, 'h2C, 'h30, 3, 46, 47));
  setup_tile('{5, 5}, '{0}, '{1}, kinds, 16'h0010, 4, 4);
  if (weight > 0) sparse_errors(16'h0010, 64, 20, weight);
  build_plan(16'h0010, 64);
  stream_plan();
  finish_run();
  compare_truth(1);
endtask

`LSC_DEC_TEST("remerge_after_split_zz",
              begin
  remerge(SeamZZ, 0);
end)

`LSC_DEC_TEST("remerge_after_split_xx",
              begin
  remerge(SeamXX, 1);
end)

// One context moving between two seams every d + 1 rounds, with no graph
// change in between
`LSC_DEC_TEST("context_moves_between_seams",
              begin
  int round;
  round = 'h14;
  for (int step = 0; step < 8; step++) begin
    surgeries.push_back(make_surgery(step % 2, round, round + 4, 0, 2 * step + 1, 2 * step + 2));
    round += 6;
  end
  setup_tile('{5, 5, 5}, '{0, 1}, '{1, 2}, '{SeamZZ, SeamXX}, 16'h0010, 6, 6);
  sparse_errors(16'h0010, 80, 24, 1);
  build_plan(16'h0010, 80);
  stream_plan();
  finish_run();
  compare_truth(1);
  reg_check(RegCntGraphRefused, 0);
end)

// The mask stream runs on through a reset of the decoder alone and through a
// full layer store
`LSC_DEC_TEST("mask_stream_never_stalls",
              begin
  max_cycles = 600_000;
  stream_setup(4, 4, 300);
  rec_sink.set_backpressure(20);
  frm_sink.set_backpressure(20);
  fork
    stream_plan();
    begin
      wait_cycles(64 * 20 + 23);
      note("decoder reset for one round while both streams run");
      @(negedge clk);
      rst_n = 1'b0;
      model_reset();
      repeat (64) @(negedge clk);
      rst_n = 1'b1;
      set_ctrl(4, 4);
      load_graph(0);
      swap_graph(0, event_header_round[$] + 16'd100, 0);
      load_op_table();
      wait_cycles(64 * 30);
      note("outputs stalled until the layer store fills");
      rec_sink.stall(1'b1);
      frm_sink.stall(1'b1);
      wait_cycles(64 * 80);
      rec_sink.stall(1'b0);
      frm_sink.stall(1'b0);
      note("outputs released");
    end
  join
  finish_run();
end)

// Erased words next to measurement errors: only the edge up from an erased
// vertex has weight 0
`LSC_DEC_TEST("erased_word_edge_up",
              begin
  setup_tile('{5, 5}, no_seams, no_seams, no_kinds, 16'h0010, 4, 4);
  for (int round = 'h14; round < 'h40; round += 4) begin
    int slot;
    slot = pick_slot(round % 2);
    injections.push_back('{round: round, kind: 2, index: slot / ErasureWordBits});
    injections.push_back('{round: round - 1 + $urandom_range(2), kind: 1, index: slot});
  end
  build_plan(16'h0010, 64);
  stream_plan();
  finish_run();
  compare_truth(0);
end)
