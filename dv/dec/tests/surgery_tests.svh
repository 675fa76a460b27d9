// Merge, split and measure over seams

function automatic surgery_t make_surgery(int seam_index, int first, int last, int ctx,
                                          int merge_id, int split_id);
  surgery_t surgery;
  surgery.seam_index = seam_index;
  surgery.first = first;
  surgery.last = last;
  surgery.ctx = ctx;
  surgery.merge_id = merge_id;
  surgery.split_id = split_id;
  return surgery;
endfunction

// Two patches of distance d joined by one seam, merged d rounds from round
// 0x20 on, with sparse errors of weight at most (d-1)/2 per window
task automatic merge_split_run(int distance, seam_kind_e kind, int weight, bit must_agree);
  seam_kind_e kinds[$];
  round_t first_round;
  int count;
  first_round = 16'h0010;
  count = 80;
  kinds.push_back(kind);
  surgeries.push_back(make_surgery(0, 'h20, 'h20 + distance - 1, 0, 10, 11));
  surgeries.push_back(make_surgery(0, 'h40, 'h40 + distance - 1, 2, 12, 13));
  listings.push_back('{round: 'h22, ctx: 1, id: 20, seam: 1, opens: 1'b0});
  note($sformatf("%s merges of two distance-%0d patches", kind == SeamZZ ? "ZZ" : "XX", distance));
  setup_tile('{distance, distance}, '{0}, '{1}, kinds, first_round, 4, 4);
  if (weight > 0) sparse_errors(first_round, count, 20, weight);
  build_plan(first_round, count);
  stream_plan();
  finish_run();
  compare_truth(must_agree);
endtask

`LSC_DEC_TEST("merge_split_zz",
              begin
  merge_split_run(5, SeamZZ, 1, 1);
end)

`LSC_DEC_TEST("merge_split_xx",
              begin
  merge_split_run(5, SeamXX, 1, 1);
end)

`LSC_DEC_TEST("merge_split_zz_d9",
              begin
  rec_sink.set_backpressure(40);
  frm_sink.set_backpressure(40);
  merge_split_run(9, SeamZZ, 2, 1);
end)

`LSC_DEC_TEST("merge_split_xx_d7",
              begin
  rec_sink.set_backpressure(40);
  frm_sink.set_backpressure(40);
  merge_split_run(7, SeamXX, 2, 1);
end)

// Random merges, splits and measures on four patches with two seams each way
`LSC_DEC_TEST("surgery_random",
              begin
  seam_kind_e kinds[$];
  int distance;
  int round;
  int id;
  max_cycles = 600_000;
  distance = 3 + 2 * $urandom_range(3);
  kinds = '{SeamZZ, SeamXX, SeamZZ};
  round = 'h10;
  id = 1;
  while (round < 'h90) begin
    int seam_index;
    int length;
    seam_index = $urandom_range(2);
    length = 2 + $urandom_range(distance - 1);
    surgeries.push_back(make_surgery(seam_index, round, round + length - 1, seam_index, id,
                                     id + 1));
    if ($urandom_range(1))
      listings.push_back('{round: round + length / 2, ctx: 3, id: id + 2, seam: seam_index + 1,
                           opens: 1'b0});
    id += 3;
    round += length + $urandom_range(3);
  end
  rec_sink.set_backpressure($urandom_range(50));
  frm_sink.set_backpressure($urandom_range(50));
  setup_tile('{distance, distance, distance, distance}, '{0, 1, 2}, '{1, 2, 3}, kinds, 16'h0008,
             1 + $urandom_range(7), $urandom_range(8, 1));
  sparse_errors(16'h0008, 'h98, 24, 1);
  noise_rate = 0.0005 * $urandom_range(1);
  build_plan(16'h0008, 'h98);
  stream_plan();
  finish_run();
  compare_truth(0);
end)
