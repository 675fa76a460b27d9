// Erasure words of the event frame

// Erase one of the 16-slot words 16 to 18 (slots 256 to 303) in every round,
// on small patches placed above a distance-15 one, in noise
`LSC_DEC_TEST("erasures_high_words",
              begin
  int distances[$];
  max_cycles = 3_000_000;
  distances = '{15, 5, 5, 5};
  for (int round = 'h102; round < 'h100 + 90; round++)
    injections.push_back('{round: round, kind: 2, index: 16 + $urandom_range(2)});
  rec_sink.set_backpressure(20);
  frm_sink.set_backpressure(20);
  memory_run(distances, 1 + $urandom_range(5), $urandom_range(5, 1), 96, 0, 0.01, 0);
end)
