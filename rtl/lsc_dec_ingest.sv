// Event ingest

module lsc_dec_ingest
  import lsc_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Mask monitor
    input logic                mask_valid,
    input logic [WordBits-1:0] mask_data,
    input logic                mask_last,

    // Event input
    input  logic                ev_tvalid,
    output logic                ev_tready,
    input  logic [WordBits-1:0] ev_tdata,
    input  logic                ev_tlast,

    lsc_dec_cfg_if.unit     cfg,
    lsc_dec_gword_if.ingest gword,
    lsc_dec_optab_if.client optab,
    lsc_dec_lwr_if.ingest   lwr,
    lsc_dec_event_if.ingest events
);

  localparam int unsigned MaskSlots = 8;
  localparam int unsigned MaskPages = 128;
  localparam int unsigned MaskPageW = $clog2(MaskPages);
  localparam int unsigned FrameSlots = StoreLayers;
  localparam int unsigned FrameSlotW = $clog2(FrameSlots);
  localparam int unsigned QueueDepth = StoreLayers;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned BeatW = $clog2(EventFrameBeats);
  localparam int unsigned InflightW = CountW;

  // Header beat fields
  localparam int unsigned HdrLostBit = 16;
  localparam int unsigned HdrParityLsb = 20;
  localparam int unsigned HdrOpLsb = 24;
  localparam int unsigned HdrSessionLsb = 56;

  // Frame or flush waiting for the layer pipeline
  typedef struct packed {
    logic                 frame;
    logic                 flush_after;
    logic                 gap;
    logic                 malformed;
    logic                 paired;
    logic [MaskPageW-1:0] mask_page;
    logic                 bank_valid;
    logic                 bank;
  } entry_t;

  // Header fields that the frame needs until it is complete
  typedef struct packed {
    round_t   round;
    session_t session;
    logic     bank_valid;
    logic     bank;
  } recv_t;

  // Header fields that the layer needs from its second stage on
  typedef struct packed {
    round_t                 round;
    session_t               session;
    logic                   lost;
    layer_op_t [NumCtx-1:0] ops;
  } header_t;

  // Layer context carried along the pipeline
  typedef struct packed {
    entry_t entry;
    logic   first;
  } layer_ctx_t;

  typedef enum logic [1:0] {
    ProcIdle,
    ProcFrame,
    ProcFlush
  } proc_state_e;

  // Event receive
  logic                               ready_en_q;
  logic                               skip_q;
  logic        [           BeatW-1:0] beat_q;
  logic                               accept;
  logic                               at_header;
  logic                               frame_end;
  logic                               malformed;
  logic                               in_frame;
  logic                               hold_header;
  recv_t                              recv_q;
  recv_t                              recv_hdr;
  entry_t                             done_entry;
  logic                               recv_gap;
  logic                               recv_flush_q;
  logic                               prev_valid_q;
  round_t                             expected_round_q;
  session_t                           prev_session_q;
  logic        [      FrameSlotW-1:0] recv_slot_q;
  logic        [       InflightW-1:0] inflight_q;
  logic        [            CountW:0] fill;

  // Frame slots: event words, header and erasure beats
  logic                               event_wr_en;
  logic        [FrameSlotW+WordW-1:0] event_wr_addr;
  logic        [FrameSlotW+WordW-1:0] event_rd_addr;
  word_t                              event_rd_data;
  logic                               header_wr_en;
  logic                               erasure_wr_en;
  logic                               header_rd_en;
  word_t                              header_rd_data;
  word_t                              erasure_rd_data;

  // Mask frames
  logic                               pair_found;
  logic        [       MaskPageW-1:0] pair_page;
  logic                               mask_rd_en;
  word_t                              mask_rd_data;
  logic                               mask_done;
  logic                               mask_drop;
  logic        [          MaskKeep:0] unused_kept_count;

  // Entry queue
  entry_t                             queue_q           [QueueDepth];
  logic        [       QueuePtrW-1:0] queue_head_q;
  logic        [       QueuePtrW-1:0] queue_tail_q;
  logic        [         QueuePtrW:0] queue_count_q;
  logic                               enqueue;
  entry_t                             enqueue_entry;
  logic                               dequeue;
  logic                               flush_to_tail;
  logic                               flush_to_proc;
  logic                               flush_alone;

  // Layer pipeline, issue stage
  proc_state_e                        state_q;
  layer_ctx_t                         proc_q;
  word_idx_t                          word_q;
  logic        [      FrameSlotW-1:0] start_slot_q;
  logic        [      FrameSlotW-1:0] proc_slot_q;
  logic                               proc_flush_q;
  logic                               restart_q;
  logic                               issue;
  logic                               issue_last;
  logic                               start;
  logic                               drained;
  logic                               flush_exec;

  // Read stage
  logic                               s1_valid_q;
  word_idx_t                          s1_word_q;
  layer_ctx_t                         s1_q;
  word_t                              s1_mask;
  word_t                              s1_prev;
  word_t                              s1_results;
  header_t                            s1_header;

  // Compute stage
  logic                               s2_valid_q;
  word_idx_t                          s2_word_q;
  layer_ctx_t                         s2_q;
  header_t                            s2_header_q;
  logic        [    ErasureWords-1:0] s2_erased_q;
  logic                               s2_lost;
  word_t                              s2_mask_q;
  word_t                              s2_prev_q;
  word_t                              s2_results_q;
  word_t                              s2_events_q;
  word_t                              s2_valid_bits_q;
  word_t                              s2_fresh_bits_q;
  seam_t       [        WordBits-1:0] s2_seam_q;
  logic        [        NumWords-1:0] defect_words_q;

  logic        [          NumCtx-1:0] opens;
  word_t                              opens_hit;
  word_t                              fresh_round;
  word_t                              events_used;
  word_t                              results_after;
  word_t                              compare_zero;
  word_t                              detector;
  word_t                              defect;
  logic        [        NumWords-1:0] defect_words;
  logic                               push;

  // Running results and previous mask
  word_t                              results_q         [  NumWords];
  word_t                              prev_mask_q       [  NumWords];

  // Accept beats outside reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Hold a header only while the store and the frames in flight fill 64 layers
  assign fill = (CountW + 1)'(lwr.count) + (CountW + 1)'(inflight_q);
  assign hold_header = lwr.full || fill >= (CountW + 1)'(StoreLayers);
  assign at_header = beat_q == '0 && !skip_q;
  assign in_frame = (accept && at_header) || beat_q != '0;
  // Gate with rst_n too, so the port is low from the first reset cycle on
  assign ev_tready = rst_n && ready_en_q && !(at_header && hold_header);
  assign accept = ev_tvalid && ev_tready;
  assign frame_end = accept && !skip_q && (ev_tlast || beat_q == BeatW'(EventFrameBeats - 1));
  assign malformed = !(ev_tlast && beat_q == BeatW'(EventFrameBeats - 1));

  // Take the header fields straight from the beat in its own cycle
  always_comb begin
    recv_hdr = recv_q;
    if (at_header) begin
      recv_hdr.round = ev_tdata[RoundW-1:0];
      recv_hdr.session = ev_tdata[HdrSessionLsb+:SessionW];
      recv_hdr.bank_valid = gword.layer_bank_valid;
      recv_hdr.bank = gword.layer_bank;
    end
  end

  assign gword.layer_start = accept && at_header;
  assign gword.layer_round = ev_tdata[RoundW-1:0];

  // Receive event frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (frame_end) begin
      beat_q <= '0;
    end else if (accept && !skip_q) begin
      beat_q <= beat_q + BeatW'(1);
    end
  end

  // Drop beats up to a last beat after reset and after a frame cut at its 18th beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_q <= 1'b1;
    end else if (accept && skip_q && ev_tlast) begin
      skip_q <= 1'b0;
    end else if (frame_end && !ev_tlast) begin
      skip_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && at_header) begin
      recv_q <= recv_hdr;
    end
  end

  // Give every frame the next slot, in the order that the pipeline takes them.
  // Neither the 64 slots nor the 64 queue entries can run out, because a
  // header is held once the store and the frames in flight reach 64.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recv_slot_q <= '0;
    end else if (frame_end) begin
      recv_slot_q <= recv_slot_q + FrameSlotW'(1);
    end
  end

  // Store the event words, the header and the erasure beat of the frame
  assign event_wr_en   = accept && beat_q >= BeatW'(2);
  assign event_wr_addr = {recv_slot_q, word_idx_t'(beat_q - BeatW'(2))};
  assign header_wr_en  = accept && at_header;
  assign erasure_wr_en = accept && !skip_q && beat_q == BeatW'(1);

  lsc_dec_ram_1r1w #(
      .Depth(FrameSlots * NumWords),
      .Width(WordBits)
  ) u_event_words (
      .clk    (clk),
      .wr_en  (event_wr_en),
      .wr_addr(event_wr_addr),
      .wr_data(ev_tdata),
      .wr_mask('1),
      .rd_en  (issue),
      .rd_addr(event_rd_addr),
      .rd_data(event_rd_data)
  );

  lsc_dec_ram_1r1w #(
      .Depth(FrameSlots),
      .Width(WordBits)
  ) u_headers (
      .clk    (clk),
      .wr_en  (header_wr_en),
      .wr_addr(recv_slot_q),
      .wr_data(ev_tdata),
      .wr_mask('1),
      .rd_en  (header_rd_en),
      .rd_addr(proc_slot_q),
      .rd_data(header_rd_data)
  );

  lsc_dec_ram_1r1w #(
      .Depth(FrameSlots),
      .Width(WordBits)
  ) u_erasures (
      .clk    (clk),
      .wr_en  (erasure_wr_en),
      .wr_addr(recv_slot_q),
      .wr_data(ev_tdata),
      .wr_mask('1),
      .rd_en  (header_rd_en),
      .rd_addr(proc_slot_q),
      .rd_data(erasure_rd_data)
  );

  // Find a gap against the frame before, which the pipeline takes just before it
  assign recv_gap = prev_valid_q
      && (recv_hdr.round != expected_round_q || recv_hdr.session != prev_session_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_q     <= 1'b0;
      expected_round_q <= '0;
      prev_session_q   <= '0;
    end else if (frame_end) begin
      prev_valid_q     <= 1'b1;
      expected_round_q <= recv_hdr.round + round_t'(1);
      prev_session_q   <= recv_hdr.session;
    end
  end

  // Pair the completed frame with its mask frame
  always_comb begin
    done_entry             = '0;
    done_entry.frame       = 1'b1;
    done_entry.flush_after = recv_flush_q || cfg.flush;
    done_entry.gap         = recv_gap;
    done_entry.malformed   = malformed;
    done_entry.paired      = pair_found;
    done_entry.mask_page   = pair_page;
    done_entry.bank_valid  = recv_hdr.bank_valid;
    done_entry.bank        = recv_hdr.bank;
  end

  lsc_dec_ingest_mask #(
      .Slots(MaskSlots),
      .Pages(MaskPages)
  ) u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_valid(mask_valid),
      .mask_data (mask_data),
      .mask_last (mask_last),
      .pair_valid(frame_end),
      .pair_round(recv_hdr.round),
      .pair_found(pair_found),
      .pair_page (pair_page),
      .done_valid(mask_done),
      .done_page (proc_q.entry.mask_page),
      .rd_en     (mask_rd_en),
      .rd_page   (proc_q.entry.mask_page),
      .rd_word   (word_q),
      .rd_data   (mask_rd_data),
      .drop      (mask_drop),
      .kept_count(unused_kept_count)
  );

  // Place a flush after the newest frame not yet stored
  always_comb begin
    flush_to_tail = 1'b0;
    flush_to_proc = 1'b0;
    flush_alone   = 1'b0;
    if (cfg.flush && !frame_end && !in_frame) begin
      if (queue_count_q > (QueuePtrW + 1)'(dequeue)) begin
        flush_to_tail = 1'b1;
      end else if (state_q == ProcFrame || (dequeue && queue_q[queue_head_q].frame)) begin
        flush_to_proc = 1'b1;
      end else if (!(dequeue && !queue_q[queue_head_q].frame) && state_q != ProcFlush) begin
        flush_alone = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recv_flush_q <= 1'b0;
    end else if (frame_end) begin
      recv_flush_q <= 1'b0;
    end else if (cfg.flush && in_frame) begin
      recv_flush_q <= 1'b1;
    end
  end

  // Queue completed frames and flushes
  assign enqueue = frame_end || flush_alone;
  always_comb begin
    enqueue_entry = done_entry;
    if (!frame_end) begin
      enqueue_entry = '0;
      enqueue_entry.flush_after = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (enqueue) begin
        queue_tail_q <= queue_tail_q + QueuePtrW'(1);
      end
      if (dequeue) begin
        queue_head_q <= queue_head_q + QueuePtrW'(1);
      end
      queue_count_q <= queue_count_q + (QueuePtrW + 1)'(enqueue) - (QueuePtrW + 1)'(dequeue);
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue) begin
      queue_q[queue_tail_q] <= enqueue_entry;
    end
    if (flush_to_tail) begin
      queue_q[queue_tail_q-QueuePtrW'(1)].flush_after <= 1'b1;
    end
  end

  // Count the frames taken and not yet stored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(frame_end) - InflightW'(push);
    end
  end

  // Start the next frame or flush from the queue
  assign dequeue = queue_count_q != '0 && (state_q == ProcIdle);
  assign start = dequeue && queue_q[queue_head_q].frame;
  assign issue = state_q == ProcFrame;
  assign issue_last = issue && word_q == word_idx_t'(NumWords - 1);
  assign drained = !s1_valid_q && !s2_valid_q;
  assign flush_exec = state_q == ProcFlush && drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= ProcIdle;
      word_q       <= '0;
      start_slot_q <= '0;
      proc_flush_q <= 1'b0;
      restart_q    <= 1'b1;
    end else begin
      case (state_q)
        ProcIdle: begin
          if (start) begin
            state_q      <= ProcFrame;
            word_q       <= '0;
            start_slot_q <= start_slot_q + FrameSlotW'(1);
            proc_flush_q <= queue_q[queue_head_q].flush_after || flush_to_proc;
            restart_q    <= 1'b0;
          end else if (dequeue) begin
            state_q <= ProcFlush;
          end
        end
        ProcFrame: begin
          word_q <= word_q + word_idx_t'(1);
          if (flush_to_proc) begin
            proc_flush_q <= 1'b1;
          end
          if (issue_last) begin
            state_q <= (proc_flush_q || flush_to_proc) ? ProcFlush : ProcIdle;
          end
        end
        default: begin
          if (drained) begin
            state_q   <= ProcIdle;
            restart_q <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      proc_q.entry <= queue_q[queue_head_q];
      proc_slot_q  <= start_slot_q;
      proc_q.first <= restart_q || queue_q[queue_head_q].gap;
    end
  end

  // Issue the graph, mask, event and header reads of one word
  assign gword.rd_en = issue && proc_q.entry.bank_valid;
  assign gword.rd_bank = proc_q.entry.bank;
  assign gword.rd_word = word_q;
  assign mask_rd_en = issue && proc_q.entry.paired;
  assign mask_done = issue_last && proc_q.entry.paired;
  assign event_rd_addr = {proc_slot_q, word_q};
  assign header_rd_en = issue && word_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_word_q <= word_q;
      s1_q      <= proc_q;
    end
  end

  // Read the words held in flops and take the RAM data
  always_comb begin
    s1_prev = prev_mask_q[s1_word_q];
    s1_results = results_q[s1_word_q];
    if (s1_q.first) begin
      s1_prev = '0;
      s1_results = '0;
    end
    s1_mask = s1_q.entry.paired ? mask_rd_data : s1_prev;
  end

  // Decode the header read with the first word
  always_comb begin
    s1_header.round = header_rd_data[RoundW-1:0];
    s1_header.session = header_rd_data[HdrSessionLsb+:SessionW];
    s1_header.lost = header_rd_data[HdrLostBit];
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      s1_header.ops[ctx].valid = header_rd_data[HdrParityLsb+ctx];
      s1_header.ops[ctx].id = header_rd_data[HdrOpLsb+OpIdW*ctx+:OpIdW];
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_word_q       <= s1_word_q;
      s2_q            <= s1_q;
      s2_mask_q       <= s1_mask;
      s2_prev_q       <= s1_prev;
      s2_results_q    <= s1_results;
      s2_events_q     <= event_rd_data;
      s2_valid_bits_q <= s1_q.entry.bank_valid ? gword.valid : '0;
      s2_fresh_bits_q <= gword.fresh;
      s2_seam_q       <= gword.seam;
    end
    if (s1_valid_q && s1_word_q == '0) begin
      s2_header_q <= s1_header;
      s2_erased_q <= erasure_rd_data;
    end
  end

  assign s2_lost = s2_q.entry.malformed || s2_header_q.lost;

  // Look up the header operations
  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      optab.id[ctx] = s2_header_q.ops[ctx].id;
      opens[ctx] = s2_header_q.ops[ctx].valid && optab.entry[ctx].opens
          && optab.entry[ctx].seam != '0;
    end
  end

  // Apply the fresh rule and form the detector and defect words
  always_comb begin
    for (int bit_idx = 0; bit_idx < WordBits; bit_idx++) begin
      opens_hit[bit_idx] = 1'b0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (opens[ctx] && s2_seam_q[bit_idx] == optab.entry[ctx].seam) begin
          opens_hit[bit_idx] = 1'b1;
        end
      end
    end
    fresh_round = ~s2_prev_q | opens_hit;
    events_used = s2_lost ? s2_results_q : s2_events_q;
    results_after = s2_lost ? '0 : s2_results_q ^ s2_events_q;
    compare_zero = fresh_round & ~s2_fresh_bits_q;
    detector = s2_valid_bits_q & s2_mask_q & ~(fresh_round & s2_fresh_bits_q);
    defect = detector & ((compare_zero & results_after) | (~compare_zero & events_used));
    defect_words = (s2_word_q == '0) ? '0 : defect_words_q;
    defect_words[s2_word_q] = |defect;
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      defect_words_q <= defect_words;
      results_q[s2_word_q] <= results_after;
      prev_mask_q[s2_word_q] <= s2_mask_q;
    end
  end

  // Write the row and push the layer after its last word
  assign push = s2_valid_q && s2_word_q == word_idx_t'(NumWords - 1);
  assign lwr.row_we = s2_valid_q;
  assign lwr.row_word = s2_word_q;
  assign lwr.row = '{mask: s2_mask_q, detector: detector, defect: defect};
  assign lwr.push = push;
  assign lwr.mark_last = (push && s2_q.entry.gap) || flush_exec;

  // Erase every word of a lost layer and of one without a mask frame
  always_comb begin
    lwr.meta = '0;
    lwr.meta.round = s2_header_q.round;
    lwr.meta.session = s2_header_q.session;
    lwr.meta.lost = s2_lost;
    lwr.meta.first = s2_q.first;
    lwr.meta.bank_valid = s2_q.entry.bank_valid;
    lwr.meta.bank = s2_q.entry.bank;
    lwr.meta.erased = (s2_lost || !s2_q.entry.paired) ? '1 : s2_erased_q;
    lwr.meta.defect_words = defect_words;
    lwr.meta.ops = s2_header_q.ops;
  end

  // Counted events
  assign events.layer_stored = push;
  assign events.mask_drop = mask_drop;
  assign events.no_mask = frame_end && !pair_found;
  assign events.malformed = frame_end && malformed;
  assign events.flush = push && s2_q.entry.gap;

endmodule
