// Ingest unit and layer store testbench

module lsc_dec_ingest_tb;
  import lsc_dec_pkg::*;

  localparam int unsigned Frames = 3000;
  localparam int unsigned WatchdogCycles = 400_000;

  typedef logic [NumSlots-1:0] slot_vec_t;

  typedef struct {
    round_t                  round;
    session_t                session;
    logic                    lost;
    logic                    first;
    logic                    last;
    logic [ErasureWords-1:0] erased;
    logic [NumWords-1:0]     defect_words;
    layer_op_t [NumCtx-1:0]  ops;
    slot_vec_t               mask;
    slot_vec_t               detector;
    slot_vec_t               defect;
  } layer_t_exp;

  typedef struct {
    round_t    round;
    slot_vec_t mask;
  } kept_t;

  logic clk;
  logic rst_n;
  logic mask_valid;
  logic [WordBits-1:0] mask_data;
  logic mask_last;
  logic ev_tvalid;
  logic ev_tready;
  logic [WordBits-1:0] ev_tdata;
  logic ev_tlast;

  lsc_dec_cfg_if cfg ();
  lsc_dec_gword_if gword ();
  lsc_dec_optab_if #(.Ports(NumCtx)) optab ();
  lsc_dec_lwr_if lwr ();
  lsc_dec_lrd_if lrd_grow ();
  lsc_dec_lrd_if lrd_peel ();
  lsc_dec_lrd_if lrd_commit ();
  lsc_dec_event_if events ();

  lsc_dec_ingest u_ingest (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_valid(mask_valid),
      .mask_data (mask_data),
      .mask_last (mask_last),
      .ev_tvalid (ev_tvalid),
      .ev_tready (ev_tready),
      .ev_tdata  (ev_tdata),
      .ev_tlast  (ev_tlast),
      .cfg       (cfg.unit),
      .gword     (gword.ingest),
      .optab     (optab.client),
      .lwr       (lwr.ingest),
      .events    (events.ingest)
  );

  lsc_dec_layers u_layers (
      .clk       (clk),
      .rst_n     (rst_n),
      .lwr       (lwr.layers),
      .lrd_grow  (lrd_grow.layers),
      .lrd_peel  (lrd_peel.layers),
      .lrd_commit(lrd_commit.layers),
      .gword     (gword.layers),
      .events    (events.layers)
  );

  slot_vec_t                   round_mask;
  round_t                      round;
  session_t                    session;

  // Drawn frames
  round_t                      plan_round     [  Frames];
  slot_vec_t                   plan_mask      [  Frames];
  int                          plan_mask_beats[  Frames];
  logic                        plan_mask_twice[  Frames];
  round_t                      plan_mask_ahead[  Frames];
  logic         [WordBits-1:0] plan_beats     [  Frames] [EventFrameBeats];
  int                          plan_length    [  Frames];
  int                          plan_last      [  Frames];
  int                          plan_tail      [  Frames];

  // Graph and operation table stand-ins
  graph_entry_t                graph          [NumSlots];
  op_entry_t                   op_table       [  NumOps];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign cfg.commit_layers = '0;
  assign cfg.buffer_layers = '0;
  assign gword.layer_bank_valid = 1'b1;
  assign gword.layer_bank = 1'b0;

  always_ff @(posedge clk) begin
    if (gword.rd_en) begin
      for (int bit_idx = 0; bit_idx < WordBits; bit_idx++) begin
        gword.valid[bit_idx] <= graph[WordBits*gword.rd_word+bit_idx].valid;
        gword.fresh[bit_idx] <= graph[WordBits*gword.rd_word+bit_idx].fresh;
        gword.seam[bit_idx]  <= graph[WordBits*gword.rd_word+bit_idx].seam;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumCtx; port++) optab.entry[port] = op_table[optab.id[port]];
  end

  // Reference state
  kept_t                     kept            [              $];
  layer_t_exp                expected        [              $];
  slot_vec_t                 results;
  slot_vec_t                 prev_mask;
  logic                      prev_valid;
  logic                      frame_seen;
  round_t                    prev_round;
  session_t                  prev_session;
  logic                      restart;
  logic                      flush_deferred;
  int                        stored;
  int                        errors;
  int                        layers_checked;
  int                        full_holds;
  int                        count_drop;
  int                        count_no_mask;
  int                        count_malformed;
  int                        count_flush;
  int                        seen_drop;
  int                        seen_no_mask;
  int                        seen_malformed;
  int                        seen_flush;
  longint                    cycle;
  logic                      mask_synced;
  logic       [WordBits-1:0] mask_beats      [              $];
  logic       [WordBits-1:0] event_beats     [EventFrameBeats];
  int                        event_count;
  logic                      event_skip;
  int                        skipped_beats;

  task automatic fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR: [%0d] %s", cycle, text);
  endtask

  // Flush as the specification states
  function automatic void flush_now();
    if (expected.size() > 0 && stored > 0) expected[$].last = 1'b1;
    restart = 1'b1;
  endfunction

  // A completed event frame, pairing done against the mask frames kept before this cycle
  function automatic void take_event(input logic [WordBits-1:0] beats[EventFrameBeats],
                                     input int beat_count, input logic tlast);
    layer_t_exp layer;
    logic malformed;
    logic found;
    logic [WordBits-1:0] header;
    slot_vec_t events_in;
    slot_vec_t used;
    kept_t remaining[$];
    header = beats[0];
    malformed = !(beat_count == EventFrameBeats && tlast);
    layer.round = header[15:0];
    layer.session = header[63:56];
    layer.lost = header[16] || malformed;
    layer.last = 1'b0;
    layer.erased = beat_count > 1 ? beats[1][ErasureWords-1:0] : '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      layer.ops[ctx].valid = header[20+ctx];
      layer.ops[ctx].id = header[24+8*ctx+:8];
    end
    events_in = '0;
    for (int word = 0; word < NumWords; word++)
    if (word + 2 < beat_count) events_in[WordBits*word+:WordBits] = beats[word+2];
    if (malformed) count_malformed++;

    // Gap or session change
    if (frame_seen && (layer.round != round_t'(prev_round + 1) || layer.session != prev_session)) begin
      count_flush++;
      flush_now();
    end
    frame_seen   = 1'b1;
    prev_round   = layer.round;
    prev_session = layer.session;
    layer.first  = restart;
    if (restart) begin
      results   = '0;
      prev_mask = '0;
      restart   = 1'b0;
    end

    // Mask of the round
    found = 1'b0;
    foreach (kept[index]) begin
      if (!found && kept[index].round == layer.round) begin
        layer.mask = kept[index].mask;
        found = 1'b1;
      end
    end
    foreach (kept[index]) begin
      round_t ahead;
      ahead = kept[index].round - layer.round;
      if (ahead >= 1 && ahead <= 4) remaining.push_back(kept[index]);
    end
    kept = remaining;
    if (!found) begin
      layer.mask   = prev_mask;
      layer.erased = '1;
      count_no_mask++;
    end
    if (layer.lost) layer.erased = '1;

    // Detectors
    if (layer.lost) begin
      used = results;
      results = '0;
    end else begin
      used = events_in;
      results ^= events_in;
    end
    layer.detector = '0;
    layer.defect   = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic fresh;
      logic opened;
      opened = 1'b0;
      for (int ctx = 0; ctx < NumCtx; ctx++)
      if (layer.ops[ctx].valid && op_table[layer.ops[ctx].id].opens
          && op_table[layer.ops[ctx].id].seam != 0
          && op_table[layer.ops[ctx].id].seam == graph[slot].seam)
        opened = 1'b1;
      fresh = !prev_mask[slot] || opened;
      if (graph[slot].valid && layer.mask[slot] && !(fresh && graph[slot].fresh)) begin
        layer.detector[slot] = 1'b1;
        layer.defect[slot]   = fresh ? results[slot] : used[slot];
      end
    end
    for (int word = 0; word < NumWords; word++)
    layer.defect_words[word] = |layer.defect[WordBits*word+:WordBits];
    prev_mask  = layer.mask;
    prev_valid = 1'b1;
    expected.push_back(layer);
    stored++;
  endfunction

  // Watch both streams as the specification describes them
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      mask_synced = 1'b0;
      mask_beats.delete();
      event_count = 0;
      event_skip  = 1'b1;
    end else begin
      logic  mask_done;
      kept_t new_mask;
      mask_done = 1'b0;
      if (mask_valid) begin
        if (!mask_synced) begin
          if (mask_last) mask_synced = 1'b1;
        end else begin
          mask_beats.push_back(mask_data);
          if (mask_last) begin
            mask_done = 1'b1;
            new_mask.round = mask_beats[0][15:0];
            new_mask.mask = '0;
            for (int word = 0; word < NumWords && word + 1 < mask_beats.size(); word++)
            new_mask.mask[WordBits*word+:WordBits] = mask_beats[word+1];
            if (mask_beats.size() != MaskFrameBeats || kept.size() >= MaskKeep) begin
              count_drop++;
              mask_done = 1'b0;
            end
            mask_beats.delete();
          end
        end
      end

      // Event beats, with the beat rule checked at every offered beat
      if (ev_tvalid && !ev_tready) begin
        if (event_skip) fail("ev_tready low while beats are dropped");
        else if (event_count != 0) fail("ev_tready low inside a frame");
        else if (stored >= StoreLayers) full_holds++;
        else fail($sformatf("ev_tready low at a header with %0d layers stored", stored));
      end
      if (ev_tvalid && ev_tready && event_skip) begin
        skipped_beats++;
        if (ev_tlast) event_skip = 1'b0;
      end else if (ev_tvalid && ev_tready) begin
        event_beats[event_count] = ev_tdata;
        event_count++;
        if (ev_tlast || event_count == EventFrameBeats) begin
          take_event(event_beats, event_count, ev_tlast);
          if (!ev_tlast) event_skip = 1'b1;
          event_count = 0;
          if (flush_deferred) begin
            flush_now();
            flush_deferred = 1'b0;
          end
        end
      end
      if (cfg.flush) begin
        if (event_count != 0) flush_deferred = 1'b1;
        else flush_now();
      end
      if (mask_done) kept.push_back(new_mask);

      // Counted events
      seen_drop += events.mask_drop;
      seen_no_mask += events.no_mask;
      seen_malformed += events.malformed;
      seen_flush += events.flush;
    end
  end

  // Release stored layers after checking them through the read ports
  int   hold_target;
  logic draining;
  initial begin
    lrd_commit.release_valid = 1'b0;
    lrd_commit.release_count = '0;
    lrd_commit.rd_en = 1'b0;
    lrd_commit.rd_layer = '0;
    lrd_commit.rd_word = '0;
    lrd_commit.meta_layer = '0;
    lrd_grow.rd_en = 1'b0;
    lrd_grow.rd_layer = '0;
    lrd_grow.rd_word = '0;
    lrd_grow.meta_layer = '0;
    lrd_grow.release_valid = 1'b0;
    lrd_grow.release_count = '0;
    lrd_peel.rd_en = 1'b0;
    lrd_peel.rd_layer = '0;
    lrd_peel.rd_word = '0;
    lrd_peel.meta_layer = '0;
    lrd_peel.release_valid = 1'b0;
    lrd_peel.release_count = '0;
    hold_target = 8;
    draining = 1'b0;
    @(posedge rst_n);
    forever begin
      layer_t_exp  want;
      layer_meta_t meta;
      layer_row_t  row;
      @(negedge clk);
      if (lrd_commit.count <= layer_count_t'(hold_target)) continue;
      if (expected.size() == 0) begin
        fail("a layer is stored that the reference does not hold");
        continue;
      end
      want = expected.pop_front();
      lrd_commit.meta_layer = lrd_commit.head;
      #1;
      meta = lrd_commit.meta;
      if (meta.round !== want.round || meta.session !== want.session || meta.lost !== want.lost
          || meta.first !== want.first || meta.last !== want.last || meta.erased !== want.erased
          || meta.defect_words !== want.defect_words || meta.ops !== want.ops)
        fail($sformatf(
             "layer of round %0d: meta round %0d lost %0d/%0d first %0d/%0d last %0d/%0d erased %h/%h dw %h/%h",
             want.round,
             meta.round,
             meta.lost,
             want.lost,
             meta.first,
             want.first,
             meta.last,
             want.last,
             meta.erased,
             want.erased,
             meta.defect_words,
             want.defect_words
             ));
      for (int word = 0; word < NumWords; word++) begin
        logic use_peel;
        use_peel = 1'($urandom);
        @(negedge clk);
        lrd_grow.rd_en = !use_peel;
        lrd_peel.rd_en = use_peel;
        lrd_grow.rd_layer = lrd_commit.head;
        lrd_peel.rd_layer = lrd_commit.head;
        lrd_grow.rd_word = word_idx_t'(word);
        lrd_peel.rd_word = word_idx_t'(word);
        @(negedge clk);
        lrd_grow.rd_en = 1'b0;
        lrd_peel.rd_en = 1'b0;
        row = use_peel ? lrd_peel.row : lrd_grow.row;
        if (row.mask !== want.mask[WordBits*word+:WordBits]
            || row.detector !== want.detector[WordBits*word+:WordBits]
            || row.defect !== want.defect[WordBits*word+:WordBits])
          fail($sformatf(
               "layer of round %0d word %0d: mask %h/%h detector %h/%h defect %h/%h",
               want.round,
               word,
               row.mask,
               want.mask[WordBits*word+:WordBits],
               row.detector,
               want.detector[WordBits*word+:WordBits],
               row.defect,
               want.defect[WordBits*word+:WordBits]
               ));
      end
      lrd_commit.release_valid = 1'b1;
      lrd_commit.release_count = win_count_t'(1);
      @(negedge clk);
      lrd_commit.release_valid = 1'b0;
      stored--;
      layers_checked++;
      if (!draining && $urandom_range(99) < 3) hold_target = $urandom_range(0, 1) ? 63 : 8;
    end
  end

  // Mask frames one round ahead, with some dropped, cut or doubled
  task automatic send_mask(input round_t round, input slot_vec_t mask, input int beats);
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      mask_valid = 1'b1;
      mask_data = beat == 0 ? WordBits'(round) : (beat <= NumWords ? mask[WordBits*(beat-1)+:WordBits] : '1);
      mask_last = beat == beats - 1;
    end
    @(negedge clk);
    mask_valid = 1'b0;
    mask_last  = 1'b0;
  endtask

  task automatic send_beat(input logic [WordBits-1:0] data, input logic last,
                           input int gap_percent);
    @(negedge clk);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      ev_tvalid = 1'b0;
      @(negedge clk);
    end
    ev_tvalid = 1'b1;
    ev_tdata  = data;
    ev_tlast  = last;
    @(posedge clk);
    while (!ev_tready) @(posedge clk);
    #1;
    ev_tvalid = 1'b0;
    ev_tlast  = 1'b0;
  endtask

  // Event frame, and the beats after a cut frame up to its last beat
  task automatic send_event(input logic [WordBits-1:0] beats[EventFrameBeats], input int length,
                            input int last_index, input int tail, input int gap_percent);
    for (int index = 0; index < length; index++) begin
      send_beat(beats[index], index == last_index, gap_percent);
    end
    for (int index = 0; index < tail; index++) begin
      send_beat({$urandom, $urandom}, index == tail - 1, gap_percent);
    end
  endtask

  // Mask frame of a planned round, cut, dropped or doubled as drawn
  task automatic send_plan_mask(input int frame);
    if (plan_mask_beats[frame] != 0) begin
      send_mask(plan_round[frame], plan_mask[frame], plan_mask_beats[frame]);
    end
    if (plan_mask_twice[frame]) begin
      send_mask(plan_round[frame] + plan_mask_ahead[frame], plan_mask[frame], MaskFrameBeats);
    end
  endtask


  int stale_beats;

  initial begin
    rst_n = 1'b0;
    mask_valid = 1'b0;
    mask_data = '0;
    mask_last = 1'b0;
    ev_tvalid = 1'b0;
    ev_tdata = '0;
    ev_tlast = 1'b0;
    cfg.flush = 1'b0;
    errors = 0;
    restart = 1'b1;
    frame_seen = 1'b0;
    prev_valid = 1'b0;
    flush_deferred = 1'b0;
    stored = 0;

    // Graph with seams and an operation table with opens
    for (int slot = 0; slot < NumSlots; slot++) begin
      graph[slot] = '0;
      graph[slot].valid = $urandom_range(99) < 80;
      graph[slot].fresh = $urandom_range(99) < 30;
      graph[slot].seam = $urandom_range(99) < 25 ? seam_t'($urandom_range(1, 6)) : '0;
    end
    for (int id = 0; id < NumOps; id++) begin
      op_table[id].seam  = seam_t'($urandom_range(0, 6));
      op_table[id].opens = 1'($urandom);
    end
    round_mask = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };

    skipped_beats = 0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    round   = 16'hFFF0;
    session = 8'h11;

    // Stale tails of a mask frame and an event frame, skipped after reset
    send_mask(16'h1234, '1, 5);
    stale_beats = $urandom_range(1, EventFrameBeats);
    for (int index = 0; index < stale_beats; index++) begin
      send_beat({$urandom, $urandom}, index == stale_beats - 1, 0);
    end
    $display("ingest_tb: %0d frames", Frames);
    // Draw every frame first
    for (int frame = 0; frame < Frames; frame++) begin
      int choice;
      logic [WordBits-1:0] header;
      choice = $urandom_range(99);
      if (choice < 2) round += 16'd5;
      else if (choice < 3) session = session + 8'd1;
      if ($urandom_range(99) < 20) begin
        for (int word = 0; word < NumWords; word++)
        round_mask[WordBits*word+:WordBits] ^= {$urandom, $urandom} & {$urandom, $urandom};
      end
      plan_round[frame] = round;
      plan_mask[frame] = round_mask;
      choice = $urandom_range(99);
      plan_mask_beats[frame] = choice < 4 ?
          0 : (choice < 7 ? $urandom_range(1, 20) : MaskFrameBeats);
      plan_mask_twice[frame] = choice >= 7 && choice < 10;
      // Second copies up to five rounds ahead, and far ahead
      plan_mask_ahead[frame] = $urandom_range(0, 5) == 0 ? 16'd40 : round_t'($urandom_range(1, 5));
      header = {
        session,
        32'($urandom),
        4'($urandom_range(0, 15)),
        3'b000,
        1'($urandom_range(0, 99) < 5),
        round
      };
      plan_beats[frame][0] = header;
      plan_beats[frame][1] = {48'($urandom), 16'($urandom_range(0, 99) < 20 ? $urandom : 0)};
      for (int word = 0; word < NumWords; word++)
      plan_beats[frame][word+2] = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
      plan_length[frame] = EventFrameBeats;
      plan_last[frame] = EventFrameBeats - 1;
      plan_tail[frame] = 0;
      choice = $urandom_range(99);
      if (choice < 2) begin
        plan_length[frame] = $urandom_range(1, EventFrameBeats - 1);
        plan_last[frame]   = plan_length[frame] - 1;
      end else if (choice < 3) begin
        // With no tail beats the next frame is dropped up to its last beat
        plan_last[frame] = EventFrameBeats;
        plan_tail[frame] = $urandom_range(0, 3);
      end

      // Send bursts of two-beat frames with no mask frame, one every two cycles
      if (frame % 500 >= 470) begin
        plan_mask_beats[frame] = 0;
        plan_mask_twice[frame] = 1'b0;
        plan_length[frame] = 2;
        plan_last[frame] = 1;
        plan_tail[frame] = 0;
      end
      round = round + 16'd1;
    end

    // Send the mask frame of the next round beside each event frame
    send_plan_mask(0);
    fork
      begin
        for (int frame = 0; frame < Frames; frame++) begin
          // Let the store drain before a burst, so that its headers must be taken
          if (frame % 500 == 470) begin
            while (stored > 8) begin
              hold_target = 0;
              @(negedge clk);
            end
          end
          fork
            if (frame + 1 < Frames) send_plan_mask(frame + 1);
            send_event(plan_beats[frame], plan_length[frame], plan_last[frame], plan_tail[frame],
                       frame % 600 < 300 ? 0 : 30);
          join
          if ($urandom_range(99) < 2) begin
            @(negedge clk);
            cfg.flush = 1'b1;
            @(negedge clk);
            cfg.flush = 1'b0;
          end
        end
      end
      begin
        // Flush requests in the middle of frames too
        forever begin
          repeat ($urandom_range(200, 2000)) @(negedge clk);
          cfg.flush = 1'b1;
          @(negedge clk);
          cfg.flush = 1'b0;
        end
      end
    join_any
    disable fork;
    repeat (200) @(negedge clk);
    draining = 1'b1;
    hold_target = 0;
    repeat (3000) @(negedge clk);

    if (expected.size() != 0) fail($sformatf("%0d layers never stored", expected.size()));
    if (seen_drop != count_drop)
      fail($sformatf("mask drops %0d, expected %0d", seen_drop, count_drop));
    if (seen_no_mask != count_no_mask)
      fail($sformatf("no-mask frames %0d, expected %0d", seen_no_mask, count_no_mask));
    if (seen_malformed != count_malformed)
      fail($sformatf("malformed frames %0d, expected %0d", seen_malformed, count_malformed));
    if (seen_flush != count_flush)
      fail($sformatf("flushes %0d, expected %0d", seen_flush, count_flush));
    $display(
        "ingest_tb: %0d layers checked, %0d mask drops, %0d without mask, %0d malformed, %0d flushes",
        layers_checked, count_drop, count_no_mask, count_malformed, count_flush);
    $display("ingest_tb: %0d beats dropped after reset and after cut frames", skipped_beats);
    $display("ingest_tb: headers held %0d cycles with the store full", full_holds);
    if (errors == 0) begin
      $display("PASS lsc_dec_ingest_tb");
    end else begin
      $error("ingest_tb: %0d errors", errors);
      $display("FAIL lsc_dec_ingest_tb");
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("ingest_tb: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
