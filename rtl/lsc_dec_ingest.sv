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
  localparam int unsigned MaskSlotW = $clog2(MaskSlots);
  localparam int unsigned Buffers = 3;
  localparam int unsigned BufferW = $clog2(Buffers);
  localparam int unsigned QueueDepth = 4;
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
    logic                    frame;
    logic                    flush_after;
    round_t                  round;
    session_t                session;
    logic                    lost;
    logic                    malformed;
    logic                    paired;
    logic [MaskSlotW-1:0]    mask_slot;
    logic                    bank_valid;
    logic                    bank;
    logic [ErasureWords-1:0] erased;
    layer_op_t [NumCtx-1:0]  ops;
    logic [BufferW-1:0]      buffer;
  } entry_t;

  // Layer context carried along the pipeline
  typedef struct packed {
    entry_t entry;
    logic   first;
    logic   gap;
  } layer_ctx_t;

  typedef enum logic [1:0] {
    ProcIdle,
    ProcFrame,
    ProcFlush
  } proc_state_e;

  // Event receive
  logic                        ready_en_q;
  logic                        skip_q;
  logic        [    BeatW-1:0] beat_q;
  logic                        accept;
  logic                        at_header;
  logic                        frame_end;
  logic                        malformed;
  logic                        in_frame;
  logic                        hold_header;
  entry_t                      recv_q;
  entry_t                      recv_hdr;
  entry_t                      done_entry;
  logic                        recv_flush_q;
  logic        [  Buffers-1:0] buffer_busy_q;
  logic        [  BufferW-1:0] free_buffer;
  logic                        buffer_free;
  word_t                       event_buf_q       [   Buffers] [NumWords];
  logic        [InflightW-1:0] inflight_q;
  logic        [     CountW:0] fill;

  // Mask frames
  logic                        pair_found;
  logic        [MaskSlotW-1:0] pair_slot;
  logic                        mask_rd_en;
  word_t                       mask_rd_data;
  logic                        mask_done;
  logic                        mask_drop;
  logic        [   MaskKeep:0] unused_kept_count;

  // Entry queue
  entry_t                      queue_q           [QueueDepth];
  logic        [QueuePtrW-1:0] queue_head_q;
  logic        [QueuePtrW-1:0] queue_tail_q;
  logic        [  QueuePtrW:0] queue_count_q;
  logic                        enqueue;
  entry_t                      enqueue_entry;
  logic                        dequeue;
  logic                        flush_to_tail;
  logic                        flush_to_proc;
  logic                        flush_alone;

  // Layer pipeline, issue stage
  proc_state_e                 state_q;
  layer_ctx_t                  proc_q;
  word_idx_t                   word_q;
  logic                        proc_flush_q;
  logic                        restart_q;
  logic                        prev_valid_q;
  round_t                      prev_round_q;
  session_t                    prev_session_q;
  logic                        issue;
  logic                        issue_last;
  logic                        start;
  logic                        drained;
  logic                        flush_exec;
  logic                        start_gap;

  // Read stage
  logic                        s1_valid_q;
  word_idx_t                   s1_word_q;
  layer_ctx_t                  s1_q;
  word_t                       s1_mask;
  word_t                       s1_prev;
  word_t                       s1_results;
  word_t                       s1_events;

  // Compute stage
  logic                        s2_valid_q;
  word_idx_t                   s2_word_q;
  layer_ctx_t                  s2_q;
  word_t                       s2_mask_q;
  word_t                       s2_prev_q;
  word_t                       s2_results_q;
  word_t                       s2_events_q;
  word_t                       s2_valid_bits_q;
  word_t                       s2_fresh_bits_q;
  seam_t       [ WordBits-1:0] s2_seam_q;
  logic        [ NumWords-1:0] defect_words_q;

  logic        [   NumCtx-1:0] opens;
  word_t                       opens_hit;
  word_t                       fresh_round;
  word_t                       events_used;
  word_t                       results_after;
  word_t                       compare_zero;
  word_t                       detector;
  word_t                       defect;
  logic        [ NumWords-1:0] defect_words;
  logic                        push;

  // Running results and previous mask
  word_t                       results_q         [  NumWords];
  word_t                       prev_mask_q       [  NumWords];

  // Accept beats outside reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Hold a header while the store and the frames in flight fill 64 layers
  assign fill = (CountW + 1)'(lwr.count) + (CountW + 1)'(inflight_q);
  assign hold_header = lwr.full || fill >= (CountW + 1)'(StoreLayers) || !buffer_free
      || queue_count_q > (QueuePtrW + 1)'(QueueDepth - 2);
  assign at_header = beat_q == '0 && !skip_q;
  assign in_frame = (accept && at_header) || beat_q != '0;
  // Gate with rst_n too, so the port is low from the first reset cycle on
  assign ev_tready = rst_n && ready_en_q && !(at_header && hold_header);
  assign accept = ev_tvalid && ev_tready;
  assign frame_end = accept && !skip_q && (ev_tlast || beat_q == BeatW'(EventFrameBeats - 1));
  assign malformed = !(ev_tlast && beat_q == BeatW'(EventFrameBeats - 1));

  // Pick a free event buffer
  always_comb begin
    free_buffer = '0;
    buffer_free = 1'b0;
    for (int buffer = Buffers - 1; buffer >= 0; buffer--) begin
      if (!buffer_busy_q[buffer]) begin
        free_buffer = BufferW'(buffer);
        buffer_free = 1'b1;
      end
    end
  end

  // Decode the header, straight from the beat in its own cycle
  always_comb begin
    recv_hdr = recv_q;
    if (at_header) begin
      recv_hdr.frame = 1'b1;
      recv_hdr.flush_after = 1'b0;
      recv_hdr.round = ev_tdata[RoundW-1:0];
      recv_hdr.session = ev_tdata[HdrSessionLsb+:SessionW];
      recv_hdr.lost = ev_tdata[HdrLostBit];
      recv_hdr.malformed = 1'b0;
      recv_hdr.paired = 1'b0;
      recv_hdr.mask_slot = '0;
      recv_hdr.bank_valid = gword.layer_bank_valid;
      recv_hdr.bank = gword.layer_bank;
      recv_hdr.erased = '0;
      recv_hdr.buffer = free_buffer;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        recv_hdr.ops[ctx].valid = ev_tdata[HdrParityLsb+ctx];
        recv_hdr.ops[ctx].id = ev_tdata[HdrOpLsb+OpIdW*ctx+:OpIdW];
      end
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
    if (accept && beat_q == BeatW'(1)) begin
      recv_q.erased <= ev_tdata[ErasureWords-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (accept && beat_q >= BeatW'(2)) begin
      event_buf_q[recv_q.buffer][word_idx_t'(beat_q-BeatW'(2))] <= ev_tdata;
    end
  end

  // Pair the completed frame with its mask frame
  always_comb begin
    done_entry = recv_hdr;
    done_entry.paired = pair_found;
    done_entry.mask_slot = pair_slot;
    done_entry.lost = recv_hdr.lost || malformed;
    done_entry.malformed = malformed;
    done_entry.flush_after = recv_flush_q || cfg.flush;
    if (beat_q == BeatW'(1)) begin
      done_entry.erased = ev_tdata[ErasureWords-1:0];
    end
    if (!pair_found) begin
      done_entry.erased = '1;
    end
  end

  lsc_dec_ingest_mask #(
      .Slots(MaskSlots)
  ) u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_valid(mask_valid),
      .mask_data (mask_data),
      .mask_last (mask_last),
      .pair_valid(frame_end),
      .pair_round(recv_hdr.round),
      .pair_found(pair_found),
      .pair_slot (pair_slot),
      .done_valid(mask_done),
      .done_slot (proc_q.entry.mask_slot),
      .rd_en     (mask_rd_en),
      .rd_slot   (proc_q.entry.mask_slot),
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

  // Track event buffers and frames not yet stored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_busy_q <= '0;
      inflight_q    <= '0;
    end else begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (accept && at_header && free_buffer == BufferW'(buffer)) begin
          buffer_busy_q[buffer] <= 1'b1;
        end else if (s1_valid_q && s1_word_q == word_idx_t'(NumWords - 1)
            && s1_q.entry.buffer == BufferW'(buffer)) begin
          buffer_busy_q[buffer] <= 1'b0;
        end
      end
      inflight_q <= inflight_q + InflightW'(frame_end) - InflightW'(push);
    end
  end

  // Start the next frame or flush from the queue
  assign dequeue = queue_count_q != '0 && (state_q == ProcIdle);
  assign start = dequeue && queue_q[queue_head_q].frame;
  assign start_gap = prev_valid_q && (queue_q[queue_head_q].round != prev_round_q + round_t'(1)
      || queue_q[queue_head_q].session != prev_session_q);
  assign issue = state_q == ProcFrame;
  assign issue_last = issue && word_q == word_idx_t'(NumWords - 1);
  assign drained = !s1_valid_q && !s2_valid_q;
  assign flush_exec = state_q == ProcFlush && drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= ProcIdle;
      word_q         <= '0;
      proc_flush_q   <= 1'b0;
      restart_q      <= 1'b1;
      prev_valid_q   <= 1'b0;
      prev_round_q   <= '0;
      prev_session_q <= '0;
    end else begin
      case (state_q)
        ProcIdle: begin
          if (start) begin
            state_q        <= ProcFrame;
            word_q         <= '0;
            proc_flush_q   <= queue_q[queue_head_q].flush_after || flush_to_proc;
            restart_q      <= 1'b0;
            prev_valid_q   <= 1'b1;
            prev_round_q   <= queue_q[queue_head_q].round;
            prev_session_q <= queue_q[queue_head_q].session;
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
      proc_q.first <= restart_q || start_gap;
      proc_q.gap   <= start_gap;
    end
  end

  // Issue the graph and mask reads of one word
  assign gword.rd_en = issue && proc_q.entry.bank_valid;
  assign gword.rd_bank = proc_q.entry.bank;
  assign gword.rd_word = word_q;
  assign mask_rd_en = issue && proc_q.entry.paired;
  assign mask_done = issue_last && proc_q.entry.paired;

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
    s1_mask   = s1_q.entry.paired ? mask_rd_data : s1_prev;
    s1_events = '0;
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (s1_q.entry.buffer == BufferW'(buffer)) begin
        s1_events = event_buf_q[buffer][s1_word_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_word_q       <= s1_word_q;
      s2_q            <= s1_q;
      s2_mask_q       <= s1_mask;
      s2_prev_q       <= s1_prev;
      s2_results_q    <= s1_results;
      s2_events_q     <= s1_events;
      s2_valid_bits_q <= s1_q.entry.bank_valid ? gword.valid : '0;
      s2_fresh_bits_q <= gword.fresh;
      s2_seam_q       <= gword.seam;
    end
  end

  // Look up the header operations
  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      optab.id[ctx] = s2_q.entry.ops[ctx].id;
      opens[ctx] = s2_q.entry.ops[ctx].valid && optab.entry[ctx].opens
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
    events_used = s2_q.entry.lost ? s2_results_q : s2_events_q;
    results_after = s2_q.entry.lost ? '0 : s2_results_q ^ s2_events_q;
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
  assign lwr.mark_last = (push && s2_q.gap) || flush_exec;

  always_comb begin
    lwr.meta = '0;
    lwr.meta.round = s2_q.entry.round;
    lwr.meta.session = s2_q.entry.session;
    lwr.meta.lost = s2_q.entry.lost;
    lwr.meta.no_mask = !s2_q.entry.paired;
    lwr.meta.malformed = s2_q.entry.malformed;
    lwr.meta.first = s2_q.first;
    lwr.meta.bank_valid = s2_q.entry.bank_valid;
    lwr.meta.bank = s2_q.entry.bank;
    lwr.meta.erased = s2_q.entry.lost ? '1 : s2_q.entry.erased;
    lwr.meta.defect_words = defect_words;
    lwr.meta.ops = s2_q.entry.ops;
  end

  // Counted events
  assign events.layer_stored = push;
  assign events.mask_drop = mask_drop;
  assign events.no_mask = frame_end && !pair_found;
  assign events.malformed = frame_end && malformed;
  assign events.flush = push && s2_q.gap;

endmodule
