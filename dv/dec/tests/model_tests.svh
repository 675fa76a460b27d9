// Reference model self-test

module lsc_dec_model_tests;
  import lsc_dec_pkg::*;
  import lsc_dec_tb_pkg::*;
  import lsc_dec_model_pkg::*;
  import lsc_dec_graph_builder_pkg::*;
  import lsc_dec_errors_pkg::*;

  int errors;
  int checks;
  int only;
  bit verbose;

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: %s", message);
    end
  endfunction

  // Load a built tile into bank 0 and swap to it at round 0
  function automatic void load_tile(lsc_dec_model model, lsc_dec_graph_builder tile);
    for (int s = 0; s < NumSlots; s++) void'(model.graph_write(0, slot_t'(s), tile.entry[s]));
    model.graph_swap(0, 16'd0);
  endfunction

  // A model whose event input has passed the first ev_tlast after reset
  function automatic lsc_dec_model new_model();
    lsc_dec_model model;
    event_frame_t tail;
    model = new();
    tail = '{default: 0};
    tail.raw_beats = 1;
    tail.raw_last = 1;
    model.event_frame(tail);
    return model;
  endfunction

  // Feed one round of the error source to the model
  task automatic feed_round(lsc_dec_model model, lsc_dec_errors source);
    mask_frame_t  mask;
    event_frame_t frame;
    source.finish_round(mask, frame);
    model.mask_frame(mask);
    #1;
    model.event_frame(frame);
  endtask

  // Compare every record with the truth, and the total frame flips
  function automatic void compare_truth(lsc_dec_model model, lsc_dec_errors source, string name);
    obs_vec_t total;
    int mismatches;
    mismatches = 0;
    check(model.records.size() == source.op_truth.size(), $sformatf(
          "%s: %0d records for %0d operations", name, model.records.size(), source.op_truth.size()
          ));
    foreach (source.op_truth[i]) begin
      record_t expected;
      if (i >= model.records.size()) break;
      expected =
          make_record(source.op_truth[i].id, source.op_truth[i].flip, source.op_truth[i].session);
      if (model.records[i] != expected) begin
        mismatches++;
        if (mismatches <= 5)
          $display(
              "%s: record %0d of round %0d is %08h, truth %08h",
              name,
              i,
              source.op_truth[i].round,
              model.records[i],
              expected
          );
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d records differ from the truth", name, mismatches));
    total = '0;
    foreach (model.frames[i]) total ^= model.frames[i][31:16];
    check(total == source.obs_truth, $sformatf(
          "%s: frame flips %04h, truth %04h", name, total, source.obs_truth));
  endfunction

  // Random errors of weight at most (d - 1) / 2 per patch in any window, with
  // a ZZ merge and split between patches 0 and 1 every 4d rounds
  task automatic truth_test(int unsigned distance, int unsigned commit, int unsigned buffer,
                            int unsigned rounds, int unsigned seed, bit erasures, int breaks = 0,
                            bit parity_rounds = 0);
    lsc_dec_graph_builder tile;
    lsc_dec_errors        source;
    lsc_dec_model         model;
    int width, span, block, limit, merge_start, merge_rounds, budget, flipped;
    bit quiet;
    round_t round;
    session_t session;
    string name;
    name = $sformatf(
        "truth d=%0d C=%0d B=%0d seed=%0d%s%s",
        distance,
        commit,
        buffer,
        seed,
        erasures ? " erasures" : "",
        breaks == 1 ? " flushes" : breaks == 2 ? " sessions" : parity_rounds ? " parity rounds" : ""
    );
    $display("%s: start", name);

    // Tile of two patches with a ZZ seam, a third patch with an XX seam
    tile = new();
    void'(tile.add_patch(distance, 0));
    void'(tile.add_patch(distance, 256));
    void'(tile.add_patch(distance, 512));
    void'(tile.add_seam(0, 1, SeamZZ, 1, 768));
    void'(tile.add_seam(1, 2, SeamXX, 2, 800));
    tile.build();
    source = new(tile, seed);
    model  = new_model();
    load_tile(model, tile);
    void'(model.ctrl_write(commit, buffer));
    model.op_write(8'd1, 5'd1, 1'b1);
    model.op_write(8'd2, 5'd1, 1'b0);
    model.op_write(8'd3, 5'd2, 1'b1);
    model.op_write(8'd4, 5'd2, 1'b0);
    model.mask_frame(make_mask_frame(16'hFFFF, '0));

    // Errors fall in spans of width / 2 rounds, one span every two windows
    width = commit + buffer;
    span = width / 2 > 0 ? width / 2 : 1;
    block = 2 * width + distance;
    limit = (distance - 1) / 2;
    merge_rounds = distance + 1;
    budget = 0;
    round = 16'd0;
    session = 8'd7;
    for (int r = 0; r < rounds; r++) begin
      slot_vec_t mask;
      int phase, seam_number;
      mask = tile.all_patches_mask();
      phase = r % (4 * distance);
      merge_start = distance;
      seam_number = (r / (4 * distance)) % 2 + 1;
      if (phase >= merge_start && phase <= merge_start + merge_rounds)
        mask |= tile.seam_mask(seam_number - 1);
      // Flush or change the session in a quiet stretch with no seam
      if (r % block == block - 1 && mask == tile.all_patches_mask()) begin
        if (breaks == 1) model.flush();
        if (breaks == 2) begin
          session++;
          round += 16'd100;
          source.restart();
        end
      end
      source.start_round(round, session, mask);
      round++;
      if (phase == merge_start)
        source.list_op(seam_number - 1, 8'(2 * seam_number - 1), seam_number, 1);
      if (phase == merge_start + merge_rounds)
        source.list_op(2 + seam_number - 1, 8'(2 * seam_number), seam_number, 0);

      // At most limit errors in each span, on one patch, or up to limit
      // errors in the opening round of one merge and the split round of the
      // next. The rounds before the final flush stay quiet, because its open
      // top cannot tell a data error from a measurement error.
      quiet = r + width + distance >= rounds;
      if (!quiet && !parity_rounds) begin
        if (r % block == 0) budget = limit;
        if (r % block < span && budget > 0 && source.draw_below(2) == 0) begin
          source.random_error((r / block) % 3);
          budget--;
        end
      end
      if (!quiet && parity_rounds && ((r / (4 * distance)) % 2 == 0 ?
          phase == merge_start : phase == merge_start + merge_rounds))
        repeat (source.draw_below(limit + 1)) source.random_error(seam_number == 1 ? 0 : 1);
      if (erasures && source.draw_below(8) == 0) source.erase_word(source.draw_below(ErasureWords));
      if (erasures && source.draw_below(64) == 0) source.lose_round();
      feed_round(model, source);
    end
    model.flush();
    compare_truth(model, source, name);
    flipped = 0;
    foreach (source.op_truth[i]) flipped += source.op_truth[i].flip;
    $display("%s: %0d rounds, %0d errors, %0d windows, %0d records (%0d flipped), %0d gap flushes",
             name, rounds, source.injected, model.windows.size(), model.records.size(), flipped,
             model.counters[CntFlush]);
  endtask

  // Every single data error and measurement error alone, on a tile whose
  // seams are merged at the error's round
  task automatic single_test(int unsigned distance, int unsigned commit, int unsigned buffer);
    lsc_dec_graph_builder tile;
    string name;
    int failures;
    name = $sformatf("single d=%0d C=%0d B=%0d", distance, commit, buffer);
    $display("%s: start", name);
    failures = 0;
    tile = new();
    void'(tile.add_patch(distance, 0));
    void'(tile.add_patch(distance, 256));
    void'(tile.add_patch(distance, 512));
    void'(tile.add_seam(0, 1, SeamZZ, 1, 768));
    void'(tile.add_seam(1, 2, SeamXX, 2, 800));
    tile.build();
    for (int m = 0; m < tile.mechanisms.size() + NumSlots; m++) begin
      lsc_dec_errors source;
      lsc_dec_model  model;
      int            errors_before;
      if (m >= tile.mechanisms.size() && !tile.used[m-tile.mechanisms.size()]) continue;
      if (only >= 0 && only != m) continue;
      source = new(tile, m + 1);
      model = new_model();
      model.verbose = verbose;
      load_tile(model, tile);
      void'(model.ctrl_write(commit, buffer));
      model.op_write(8'd1, 5'd1, 1'b1);
      model.op_write(8'd2, 5'd1, 1'b0);
      model.op_write(8'd3, 5'd2, 1'b1);
      model.op_write(8'd4, 5'd2, 1'b0);
      model.mask_frame(make_mask_frame(16'hFFFF, '0));
      for (int r = 0; r < 6 * distance; r++) begin
        slot_vec_t mask;
        mask = tile.all_patches_mask();
        if (r >= distance && r <= 3 * distance) mask |= tile.seam_mask(0) | tile.seam_mask(1);
        source.start_round(16'(r), 8'd3, mask);
        if (r == distance) begin
          source.list_op(0, 8'd1, 1, 1);
          source.list_op(1, 8'd3, 2, 1);
        end
        if (r == 3 * distance) begin
          source.list_op(2, 8'd2, 1, 0);
          source.list_op(3, 8'd4, 2, 0);
        end
        if (r == distance + (m % 2) * 2 * distance) begin
          if (m < tile.mechanisms.size()) begin
            if (source.mechanism_active(m)) source.data_error(m);
          end else source.measurement_error(m - tile.mechanisms.size());
        end
        feed_round(model, source);
      end
      model.flush();
      errors_before = errors;
      compare_truth(model, source, $sformatf("%s error %0d", name, m));
      if (errors != errors_before) begin
        failures++;
        if (m < tile.mechanisms.size())
          $display(
              "%s: mechanism %0d slots %0d %0d spatial %0d label %02h patch %0d seam %0d",
              name,
              m,
              tile.mechanisms[m].slot_a,
              tile.mechanisms[m].slot_b,
              tile.mechanisms[m].spatial,
              tile.mechanisms[m].label,
              tile.mechanisms[m].patch,
              tile.mechanisms[m].seam
          );
        else $display("%s: measurement error on slot %0d", name, m - tile.mechanisms.size());
      end
    end
    $display("%s: %0d single errors failed", name, failures);
  endtask

  // Every pair of errors on a ZZ merge of two patches, the first in the
  // opening round and the second in the same round or the next
  task automatic pairs_test(int unsigned distance, int unsigned commit, int unsigned buffer,
                            int unsigned later);
    lsc_dec_graph_builder tile;
    lsc_dec_errors        probe;
    string                name;
    int                   choices[$];
    int failures, runs;
    name = $sformatf("pairs d=%0d C=%0d B=%0d second round +%0d", distance, commit, buffer, later);
    $display("%s: start", name);
    tile = new();
    void'(tile.add_patch(distance, 0));
    void'(tile.add_patch(distance, 256));
    void'(tile.add_seam(0, 1, SeamZZ, 1, 768));
    tile.build();

    // Errors: every mechanism, then every slot for a measurement error
    probe = new(tile, 1);
    probe.start_round(16'd0, 8'd0, tile.all_patches_mask() | tile.seam_mask(0));
    foreach (tile.mechanisms[m]) if (probe.mechanism_active(m)) choices.push_back(m);
    for (int s = 0; s < NumSlots; s++)
      if (tile.used[s]) choices.push_back(tile.mechanisms.size() + s);

    failures = 0;
    runs = 0;
    foreach (choices[first])
      for (int second = later == 0 ? first + 1 : 0; second < choices.size(); second++) begin
        lsc_dec_errors source;
        lsc_dec_model  model;
        int            errors_before;
        source = new(tile, first * 1000 + second + 1);
        model  = new_model();
        load_tile(model, tile);
        void'(model.ctrl_write(commit, buffer));
        model.op_write(8'd1, 5'd1, 1'b1);
        model.op_write(8'd2, 5'd1, 1'b0);
        model.mask_frame(make_mask_frame(16'hFFFF, '0));
        for (int r = 0; r < 5 * distance; r++) begin
          slot_vec_t mask;
          mask = tile.all_patches_mask();
          if (r >= distance && r <= 3 * distance) mask |= tile.seam_mask(0);
          source.start_round(16'(r), 8'd3, mask);
          if (r == distance) source.list_op(0, 8'd1, 1, 1);
          if (r == 3 * distance) source.list_op(1, 8'd2, 1, 0);
          if (r == distance) inject(source, tile, choices[first]);
          if (r == distance + later) inject(source, tile, choices[second]);
          feed_round(model, source);
        end
        model.flush();
        runs++;
        errors_before = errors;
        compare_truth(model, source, $sformatf(
                      "%s errors %0d and %0d", name, choices[first], choices[second]));
        if (errors != errors_before) failures++;
      end
    $display("%s: %0d pairs, %0d failed", name, runs, failures);
  endtask

  // Inject error choice c: a mechanism, or past them a measurement error
  function automatic void inject(lsc_dec_errors source, lsc_dec_graph_builder tile, int c);
    if (c < tile.mechanisms.size()) source.data_error(c);
    else source.measurement_error(c - tile.mechanisms.size());
  endfunction

  // Counters and causes of the rules outside decoding
  task automatic rules_test();
    lsc_dec_model model;
    event_frame_t frame;
    graph_entry_t entry;
    int unsigned  no_mask;
    $display("rules: start");
    model = new();

    // First mask frame after reset is ignored, a fifth kept one is dropped
    for (int r = 0; r < 6; r++) model.mask_frame(make_mask_frame(16'(r), '1));
    #1;
    check(model.kept_masks.size() == 4 && model.counters[CntMaskDrop] == 1, "rules: mask keeping");

    // First event frame after reset is dropped and counts nothing
    frame = '{default: 0};
    frame.round = 16'd3;
    model.event_frame(frame);
    check(model.kept_masks.size() == 4 && model.counters[CntLayers] == 0, "rules: first frame");

    // Frame of round 3 pairs and releases rounds 1 to 3
    model.event_frame(frame);
    check(model.kept_masks.size() == 1 && model.counters[CntNoMask] == 0, "rules: pairing");

    // Round 5 has no mask: the previous mask, every word erased, not lost
    frame.round = 16'd4;
    model.event_frame(frame);
    frame.round = 16'd5;
    frame.events[3] = 1'b1;
    model.event_frame(frame);
    check(model.counters[CntNoMask] == 1 && model.causes[CauseFrame], "rules: no mask");
    check(
        !model.store[$].lost && model.store[$].erased == '1 && model.store[$].mask == '1 &&
          model.running[3],
        "rules: layer without a mask");

    // Unpaired frame of round 6 releases a mask of round 40, keeps round 8
    model.mask_frame(make_mask_frame(16'd8, '1));
    model.mask_frame(make_mask_frame(16'd40, '1));
    #1;
    frame.round  = 16'd6;
    frame.events = '0;
    model.event_frame(frame);
    check(model.kept_masks.size() == 1 && model.kept_masks[0].round == 16'd8,
          "rules: release outside the next four rounds");

    // Round 8 is a gap
    frame.round = 16'd8;
    model.event_frame(frame);
    check(model.counters[CntFlush] == 1 && model.causes[CauseFlush], "rules: gap");

    // Malformed frames are stored as lost; after a cut at the 18th beat the
    // beats up to ev_tlast are dropped
    frame.round = 16'd9;
    frame.raw_beats = 5;
    frame.raw[0] = event_header(frame);
    frame.raw_last = 1;
    model.event_frame(frame);
    check(model.counters[CntMalformed] == 1 && model.store[$].lost, "rules: malformed");
    frame.round = 16'd10;
    frame.raw_beats = EventFrameBeats;
    frame.raw[0] = event_header(frame);
    frame.raw_last = 0;
    model.event_frame(frame);
    frame.raw_beats = 3;
    frame.raw_last  = 1;
    model.event_frame(frame);
    check(model.counters[CntMalformed] == 2 && model.counters[CntLayers] == 7, "rules: long frame");

    // Asymmetric listing, refused write, seam 0 record
    entry = '0;
    entry.valid = 1;
    entry.neighbor[0].present = 1;
    entry.neighbor[0].slot = 10'd5;
    void'(model.graph_write(1, 10'd4, entry));
    model.graph_swap(1, 16'd9);
    check(model.counters[CntAsym] == 1, "rules: asymmetric listing");
    check(model.graph_write(1, 10'd4, entry) && model.counters[CntGraphRefused] == 1,
          "rules: refused write");
    frame.round = 16'd11;
    frame.raw_beats = 0;
    frame.parity = 4'b0001;
    frame.op[0] = 8'd9;

    // A mask frame that ends in the cycle of its event frame is kept, not paired
    #1;
    no_mask = model.counters[CntNoMask];
    model.mask_frame(make_mask_frame(16'd11, '1));
    model.event_frame(frame);
    check(model.counters[CntNoMask] == no_mask + 1 && model.kept_masks.size() == 1,
          "rules: mask frame in the cycle of its event frame");
    model.flush();
    check(model.counters[CntNoSeam] == 1 && model.causes[CauseOperation], "rules: seam 0");
    check(model.records.size() == 1 && model.records[0] == make_record(8'd9, 0, 0, 1),
          "rules: record of seam 0");
    check(model.ctrl_write(16, 17), "rules: CTRL over 32 layers");
    check(model.ctrl_write(4, 0), "rules: CTRL with B 0");
    $display("rules: %0d counters checked", NumCounters);
  endtask

  // High noise with merges: the model's own syndrome check, and capacity
  task automatic stress_test(int unsigned distance, int unsigned commit, int unsigned buffer,
                             real noise, int unsigned rounds, int unsigned seed);
    lsc_dec_graph_builder tile;
    lsc_dec_errors        source;
    lsc_dec_model         model;
    int unsigned overflows, max_defects, max_members, max_steps;
    string name;
    name = $sformatf("stress d=%0d C=%0d B=%0d p=%0.3f seed=%0d", distance, commit, buffer, noise,
                     seed);
    $display("%s: start", name);
    tile = new();
    void'(tile.add_patch(distance, 0));
    void'(tile.add_patch(distance, 256));
    void'(tile.add_patch(distance, 512));
    void'(tile.add_seam(0, 1, SeamZZ, 1, 768));
    void'(tile.add_seam(1, 2, SeamXX, 2, 800));
    tile.build();
    source = new(tile, seed);
    model  = new_model();
    load_tile(model, tile);
    void'(model.ctrl_write(commit, buffer));
    model.op_write(8'd1, 5'd1, 1'b1);
    model.op_write(8'd2, 5'd1, 1'b0);
    model.mask_frame(make_mask_frame(16'hFFFF, '0));
    for (int r = 0; r < rounds; r++) begin
      slot_vec_t mask;
      int phase;
      mask  = tile.all_patches_mask();
      phase = r % (3 * distance);
      if (phase >= distance && phase <= 2 * distance) mask |= tile.seam_mask(0);
      source.start_round(16'(r), 8'd1, mask);
      if (phase == distance) source.list_op(0, 8'd1, 1, 1);
      if (phase == 2 * distance) source.list_op(1, 8'd2, 1, 0);
      source.noise(noise);
      feed_round(model, source);
    end
    model.flush();
    overflows   = 0;
    max_defects = 0;
    max_members = 0;
    max_steps   = 0;
    foreach (model.windows[i]) begin
      overflows += model.windows[i].overflow;
      if (model.windows[i].defects > max_defects) max_defects = model.windows[i].defects;
      if (model.windows[i].members > max_members) max_members = model.windows[i].members;
      if (model.windows[i].steps > max_steps) max_steps = model.windows[i].steps;
    end
    check(model.counters[CntOverflow] == overflows, $sformatf(
          "%s: CNT_OVERFLOW %0d for %0d windows over capacity",
          name,
          model.counters[CntOverflow],
          overflows
          ));
    check(model.records.size() == source.op_truth.size(), $sformatf(
          "%s: %0d records for %0d operations", name, model.records.size(), source.op_truth.size()
          ));
    $display("%s: %0d windows, %0d over capacity, worst %0d defects, %0d members, %0d steps", name,
             model.windows.size(), overflows, max_defects, max_members, max_steps);
  endtask

  // Every word erased and sparse random events: each defect takes its whole
  // column of zero-weight time edges, so the window passes 4,096 members
  task automatic members_test(int unsigned seed);
    lsc_dec_graph_builder tile;
    lsc_dec_errors        source;
    lsc_dec_model         model;
    int unsigned          member_overflows;
    $display("members: start");
    tile = new();
    for (int p = 0; p < 4; p++) void'(tile.add_patch(15, 224 * p));
    tile.build();
    source = new(tile, seed);
    model  = new_model();
    load_tile(model, tile);
    void'(model.ctrl_write(16, 16));
    model.mask_frame(make_mask_frame(16'hFFFF, '0));
    for (int r = 0; r < 64; r++) begin
      event_frame_t frame;
      frame = '{default: 0};
      frame.round = 16'(r);
      frame.erased = '1;
      frame.erasure_flag = 1;
      for (int s = 0; s < 896; s++) frame.events[s] = source.draw_below(100) == 0;
      model.mask_frame(make_mask_frame(16'(r), tile.all_patches_mask()));
      #1;
      model.event_frame(frame);
    end
    model.flush();
    member_overflows = 0;
    foreach (model.windows[i])
      if (model.windows[i].overflow && model.windows[i].defects <= MaxDefects) member_overflows++;
    check(member_overflows > 0, "members: no window passed the member limit");
    check(model.counters[CntOverflow] == member_overflows, $sformatf(
          "members: CNT_OVERFLOW %0d for %0d windows over capacity",
          model.counters[CntOverflow],
          member_overflows
          ));
    foreach (model.frames[i])
      if (model.windows[i].overflow)
        check(model.frames[i][31:16] == '0, "members: flips in an overflow");
    $display("members: %0d windows, %0d over the member limit", model.windows.size(),
             member_overflows);
  endtask

  // Edge operations per window at C = B = 15 on four distance-15 patches and
  // 0.1% noise on every edge
  task automatic load_test(int unsigned windows, int unsigned seed);
    lsc_dec_graph_builder tile;
    lsc_dec_errors        source;
    lsc_dec_model         model;
    real sum_ops, sum_defects, sum_members, sum_steps, sum_grow, sum_forest, sum_peel;
    int unsigned max_ops, max_defects, max_members, max_steps, max_grow, max_forest, max_peel;
    int unsigned counted, overflows, r;
    $display("load: start, %0d windows, seed %0d", windows, seed);
    tile = new();
    for (int p = 0; p < 4; p++) void'(tile.add_patch(15, 224 * p));
    tile.build();
    source = new(tile, seed);
    model  = new_model();
    load_tile(model, tile);
    void'(model.ctrl_write(15, 15));
    model.mask_frame(make_mask_frame(16'hFFFF, '0));
    r = 0;
    while (model.windows.size() < windows) begin
      source.start_round(16'(r), 8'd1, tile.all_patches_mask());
      source.noise(0.001);
      feed_round(model, source);
      r++;
      if (r % 300 == 0) $display("load: round %0d, %0d windows", r, model.windows.size());
    end
    sum_ops = 0;
    sum_defects = 0;
    sum_members = 0;
    sum_steps = 0;
    sum_grow = 0;
    sum_forest = 0;
    sum_peel = 0;
    max_ops = 0;
    max_defects = 0;
    max_members = 0;
    max_steps = 0;
    max_grow = 0;
    max_forest = 0;
    max_peel = 0;
    overflows = 0;
    counted = 0;

    // Skip the first window, which sees only the layers after the start
    foreach (model.windows[i]) begin
      window_stats_t w;
      int unsigned   ops;
      if (i == 0) continue;
      w   = model.windows[i];
      ops = w.grow_ops + w.forest_ops + w.peel_ops;
      counted++;
      overflows += w.overflow;
      sum_ops += ops;
      sum_defects += w.defects;
      sum_members += w.members;
      sum_steps += w.steps;
      sum_grow += w.grow_ops;
      sum_forest += w.forest_ops;
      sum_peel += w.peel_ops;
      if (ops > max_ops) max_ops = ops;
      if (w.defects > max_defects) max_defects = w.defects;
      if (w.members > max_members) max_members = w.members;
      if (w.steps > max_steps) max_steps = w.steps;
      if (w.grow_ops > max_grow) max_grow = w.grow_ops;
      if (w.forest_ops > max_forest) max_forest = w.forest_ops;
      if (w.peel_ops > max_peel) max_peel = w.peel_ops;
    end
    $display("load: %0d windows of 30 layers, %0d rounds, %0d over capacity", counted, r,
             overflows);
    $display("load: quantity          mean    worst");
    $display("load: defects       %8.1f %8d", sum_defects / counted, max_defects);
    $display("load: members       %8.1f %8d", sum_members / counted, max_members);
    $display("load: growth steps  %8.2f %8d", sum_steps / counted, max_steps);
    $display("load: growth ops    %8.1f %8d", sum_grow / counted, max_grow);
    $display("load: forest ops    %8.1f %8d", sum_forest / counted, max_forest);
    $display("load: peeling ops   %8.1f %8d", sum_peel / counted, max_peel);
    $display("load: edge ops      %8.1f %8d", sum_ops / counted, max_ops);
  endtask

  initial begin
    string test;
    int    seed;
    int    windows;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("only=%d", only)) only = -1;
    if (!$value$plusargs("windows=%d", windows)) windows = 201;
    verbose = $test$plusargs("verbose");
    errors  = 0;
    checks  = 0;
    if (test == "rules" || test == "all") rules_test();
    if (test == "truth" || test == "all") begin
      truth_test(3, 2, 4, 400, seed, 0);
      truth_test(5, 4, 6, 400, seed, 0);
      truth_test(7, 4, 8, 300, seed, 0);
      truth_test(15, 15, 15, 300, seed, 0);
    end
    if (test == "erasures" || test == "all") begin
      truth_test(5, 4, 6, 400, seed, 1);
    end
    if (test == "parity" || test == "all") begin
      truth_test(3, 2, 4, 400, seed, 0, 0, 1);
      truth_test(5, 4, 6, 400, seed, 0, 0, 1);
      truth_test(7, 4, 8, 400, seed, 0, 0, 1);
      truth_test(9, 8, 8, 400, seed, 1, 0, 1);
    end
    if (test == "breaks" || test == "all") begin
      truth_test(5, 3, 5, 400, seed, 0, 1);
      truth_test(5, 3, 5, 400, seed, 0, 2);
      truth_test(7, 4, 7, 400, seed, 1, 2);
    end
    if (test == "single" || test == "all") begin
      single_test(3, 2, 4);
      single_test(5, 4, 4);
    end
    if (test == "stress" || test == "all") begin
      stress_test(15, 15, 15, 0.005, 150, seed);
      stress_test(15, 15, 15, 0.02, 100, seed);
      stress_test(9, 16, 16, 0.03, 100, seed);
    end
    if (test == "members" || test == "all") members_test(seed);
    if (test == "pairs") begin
      pairs_test(5, 4, 6, 0);
      pairs_test(5, 4, 6, 1);
    end
    if (test == "load") load_test(windows, seed);
    $display("%s: %0d checks, %0d errors", test, checks, errors);
    if (errors == 0) $display("PASS model_%s", test);
    else $display("FAIL model_%s", test);
    $finish;
  end

endmodule
