// Mask frame builder

module lsc_sched_mask
  import lsc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              running,
    input  logic                              boundary,
    input  phase_t                            phase,
    input  round_t                            round,
    input  patch_cfg_t                        patch_cfg      [NumPatches],
    input  action_e                           action_next    [NumPatches],
    input  logic             [NumPatches-1:0] in_mask_next,
    input  logic             [    NumCtx-1:0] ctx_active_next,
    input  logic             [NumPatches-1:0] in_mask,
    input  logic             [    NumCtx-1:0] ctx_active,
    input  word_vec_t                         ctx_words      [    NumCtx],
    output logic                              beat_req,
    output logic             [           3:0] beat_idx,
    output logic             [    NumCtx-1:0] beat_ctx,
    input  logic             [          63:0] beat_bits,
    output logic                              frame_busy,
    output logic                              frame_open,
           lsc_expect_if.src                  expect_words,
    output logic                              mask_tvalid,
    input  logic                              mask_tready,
    output logic             [          63:0] mask_tdata,
    output logic                              mask_tlast,
    output logic                              sched_late,
    output logic                              sched_skip
);

  localparam int unsigned BeatSlots = 64;
  localparam int unsigned BeatW = $clog2(MaskBeats);
  localparam int unsigned OffsetW = $clog2(BeatSlots + 1);
  localparam int unsigned BufDepth = 3;

  localparam int unsigned SentW = $clog2(MaskFrameBeats);

  // Take the expected words in phase 2, because the per-context word vectors
  // follow the active map one cycle late and a swap lands at the end of phase 0
  localparam int unsigned ExpectPhase = 2;

  typedef logic [63:0] mask_beat_t;

  // Frame in progress and its captured inputs
  logic                        frame_active;
  logic                        late_flagged;
  logic       [       BeatW:0] beats_asked;
  logic       [NumPatches-1:0] frame_patches;
  logic       [    NumCtx-1:0] frame_ctx;
  logic                        skip_next;

  // Patch bits of the beat asked last cycle, joined with the map bits now
  logic                        asked_valid;
  logic       [          63:0] asked_bits;
  logic       [          63:0] patch_bits;

  // Output buffer, entry 0 drives the stream
  mask_beat_t                  buf_beat      [BufDepth];
  logic       [  BufDepth-1:0] buf_valid;

  logic       [     SentW-1:0] beats_sent;
  logic                        frame_start;
  logic                        frame_skip;
  logic                        last_accept;
  logic                        beat_pop;
  logic                        buf_push;
  mask_beat_t                  push_beat;
  logic       [           1:0] buf_level;
  mask_beat_t                  header;

  assign mask_tvalid = buf_valid[0] && rst_n;
  assign mask_tdata  = buf_beat[0];
  assign frame_busy  = frame_active;

  // Start or skip a frame
  always_comb begin
    beat_pop = mask_tvalid && mask_tready;
    last_accept = beat_pop && mask_tlast;
    frame_open = frame_active && !last_accept;
    frame_start = boundary && !frame_open;
    frame_skip = boundary && frame_open;
  end

  // Build the header
  always_comb begin
    header = '0;
    header[RoundW-1:0] = round + 1'b1;
    for (int p = 0; p < NumPatches; p++) begin
      header[RoundW+ActionW*p+:ActionW] = action_next[p];
    end
  end

  function automatic logic [OffsetW-1:0] beat_offset(logic [SlotW:0] slot, logic [BeatW-1:0] beat);
    logic [SlotW:0] low;
    low = {1'b0, beat, 6'b0};
    if (slot <= low) begin
      return '0;
    end else if (slot >= low + (SlotW + 1)'(BeatSlots)) begin
      return OffsetW'(BeatSlots);
    end else begin
      return OffsetW'(slot - low);
    end
  endfunction

  // Mark patch slots in the beat
  always_comb begin
    patch_bits = '0;
    for (int p = 0; p < NumPatches; p++) begin
      logic [OffsetW-1:0] from;
      logic [OffsetW-1:0] to;
      from = beat_offset({1'b0, patch_cfg[p].base}, beat_idx);
      to   = beat_offset({1'b0, patch_cfg[p].base} + patch_cfg[p].count, beat_idx);
      for (int i = 0; i < BeatSlots; i++) begin
        if (frame_patches[p] && OffsetW'(i) >= from && OffsetW'(i) < to) begin
          patch_bits[i] = 1'b1;
        end
      end
    end
  end

  // Ask for beats while there is room
  always_comb begin
    buf_level = 2'(buf_valid[0]) + 2'(buf_valid[1]) + 2'(buf_valid[2]);
    beat_idx = beats_asked[BeatW-1:0];
    beat_ctx = frame_ctx;
    beat_req = frame_active && beats_asked < (BeatW + 1)'(MaskBeats) &&
        (3'(buf_level) + 3'(asked_valid)) < 3'(BufDepth);
  end

  // Track the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_active <= 1'b0;
      late_flagged <= 1'b0;
      beats_asked <= '0;
      frame_patches <= '0;
      frame_ctx <= '0;
      skip_next <= 1'b0;
      asked_valid <= 1'b0;
      asked_bits <= '0;
      sched_late <= 1'b0;
      sched_skip <= 1'b0;
    end else begin
      if (frame_start) begin
        frame_active <= 1'b1;
        late_flagged <= 1'b0;
        beats_asked <= '0;
        frame_patches <= in_mask_next;
        frame_ctx <= ctx_active_next;
      end else begin
        if (last_accept) begin
          frame_active <= 1'b0;
        end
        if (beat_req) begin
          beats_asked <= beats_asked + 1'b1;
        end
      end
      if (boundary) begin
        skip_next <= frame_skip;
      end
      asked_valid <= beat_req;
      asked_bits  <= patch_bits;
      sched_late  <= 1'b0;
      if (phase == phase_t'(MaskLastPhase) && frame_open && !late_flagged) begin
        sched_late   <= 1'b1;
        late_flagged <= 1'b1;
      end
      sched_skip <= frame_skip;
    end
  end

  // Count the beats of the frame on the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_sent <= '0;
      mask_tlast <= 1'b0;
    end else if (beat_pop) begin
      beats_sent <= mask_tlast ? '0 : beats_sent + 1'b1;
      mask_tlast <= !mask_tlast && beats_sent == SentW'(MaskFrameBeats - 2);
    end
  end

  // Select the buffer input
  always_comb begin
    buf_push = frame_start || asked_valid;
    if (frame_start) begin
      push_beat = header;
    end else begin
      push_beat = asked_bits | beat_bits;
    end
  end

  // Shift the output buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < BufDepth; k++) begin
        buf_beat[k] <= '0;
      end
      buf_valid <= '0;
    end else begin
      mask_beat_t                beat_next  [BufDepth];
      logic       [BufDepth-1:0] valid_next;
      for (int k = 0; k < BufDepth; k++) begin
        beat_next[k]  = buf_beat[k];
        valid_next[k] = buf_valid[k];
      end
      if (beat_pop) begin
        for (int k = 0; k < BufDepth - 1; k++) begin
          beat_next[k]  = buf_beat[k+1];
          valid_next[k] = buf_valid[k+1];
        end
        valid_next[BufDepth-1] = 1'b0;
      end
      if (buf_push) begin
        for (int k = BufDepth - 1; k >= 0; k--) begin
          if (!valid_next[k] && (k == 0 || valid_next[k-1])) begin
            beat_next[k]  = push_beat;
            valid_next[k] = 1'b1;
          end
        end
      end
      buf_beat  <= beat_next;
      buf_valid <= valid_next;
    end
  end

  // Send expected words in phase 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_words.valid   <= 1'b0;
      expect_words.round   <= '0;
      expect_words.words   <= '0;
      expect_words.skipped <= 1'b0;
    end else begin
      expect_words.valid <= running && phase == phase_t'(ExpectPhase);
      if (running && phase == phase_t'(ExpectPhase)) begin
        word_vec_t words;
        words = '0;
        for (int p = 0; p < NumPatches; p++) begin
          word_idx_t first_word;
          word_idx_t last_word;
          first_word = patch_cfg[p].base[SlotW-1-:WordW];
          last_word = word_idx_t
              '(({1'b0, patch_cfg[p].base} + patch_cfg[p].count - 1'b1) >> $clog2(WordBits));
          for (int w = 0; w < NumWords; w++) begin
            if (in_mask[p] && patch_cfg[p].count != '0 && word_idx_t'(w) >= first_word &&
                word_idx_t'(w) <= last_word) begin
              words[w] = 1'b1;
            end
          end
        end
        for (int c = 0; c < NumCtx; c++) begin
          if (ctx_active[c]) begin
            words |= ctx_words[c];
          end
        end
        expect_words.round   <= round + 1'b1;
        expect_words.words   <= words;
        expect_words.skipped <= skip_next;
      end
    end
  end

endmodule
