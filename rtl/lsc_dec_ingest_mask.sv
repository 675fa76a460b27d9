// Mask monitor and kept mask frames

module lsc_dec_ingest_mask
  import lsc_dec_pkg::*;
#(
    parameter int unsigned Slots = 8,
    parameter int unsigned Pages = 128,
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned PageW = $clog2(Pages)
) (
    input logic clk,
    input logic rst_n,

    // Observed mask stream
    input logic                mask_valid,
    input logic [WordBits-1:0] mask_data,
    input logic                mask_last,

    // Pairing with a completed event frame
    input  logic               pair_valid,
    input  round_t             pair_round,
    output logic               pair_found,
    output logic   [PageW-1:0] pair_page,

    // Page read by the layer pipeline, freed once its last word is read
    input  logic                  done_valid,
    input  logic      [PageW-1:0] done_page,
    input  logic                  rd_en,
    input  logic      [PageW-1:0] rd_page,
    input  word_idx_t             rd_word,
    output word_t                 rd_data,

    output logic              drop,
    output logic [MaskKeep:0] kept_count
);

  localparam int unsigned BeatW = $clog2(MaskFrameBeats + 1);
  localparam int unsigned RamDepth = Pages * NumWords;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned GroupPages = 8;
  localparam int unsigned GroupW = $clog2(GroupPages);
  localparam int unsigned PageGroups = Pages / GroupPages;

  typedef enum logic [1:0] {
    MaskSkip,
    MaskHeader,
    MaskBody
  } mask_state_e;

  mask_state_e                  state_q;
  logic        [     BeatW-1:0] beat_q;
  logic                         long_q;
  logic        [  SlotIdxW-1:0] fill_slot_q;
  logic        [  SlotIdxW-1:0] free_slot;
  round_t                       fill_round_q;
  logic        [     Slots-1:0] kept_q;
  logic        [     PageW-1:0] fill_page_q;
  logic        [     PageW-1:0] free_page;
  logic        [     PageW-1:0] page_q       [     Slots];
  logic        [     Pages-1:0] page_busy_q;
  logic        [     Pages-1:0] page_taken;
  logic        [PageGroups-1:0] group_free;
  logic        [    GroupW-1:0] group_pick   [PageGroups];
  logic        [     Slots-1:0] pair_hit;
  round_t                       round_q      [     Slots];
  logic        [     Slots-1:0] release_hit;
  logic        [     Slots-1:0] match;
  logic        [     Slots-1:0] older_q      [     Slots];
  logic        [     Slots-1:0] keep_now;
  round_t                       round_back   [     Slots];
  logic        [    RoundW-3:0] high_back    [     Slots];
  logic        [     Slots-1:0] next_four;
  logic                         frame_end;
  logic                         frame_good;
  logic                         ram_we;
  logic        [  RamAddrW-1:0] ram_wr_addr;
  logic        [  RamAddrW-1:0] ram_rd_addr;

  // Pick the lowest slot not kept, and the lowest page neither busy nor filling
  always_comb begin
    free_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!kept_q[slot]) begin
        free_slot = SlotIdxW'(slot);
      end
    end
  end

  // Search the pages in groups of 8, which keeps the priority chains short
  always_comb begin
    page_taken = page_busy_q;
    if (state_q == MaskBody) begin
      page_taken[fill_page_q] = 1'b1;
    end
    for (int group = 0; group < PageGroups; group++) begin
      group_free[group] = !(&page_taken[GroupPages*group+:GroupPages]);
      group_pick[group] = '0;
      for (int page = GroupPages - 1; page >= 0; page--) begin
        if (!page_taken[GroupPages*group+page]) begin
          group_pick[group] = GroupW'(page);
        end
      end
    end
    free_page = '0;
    for (int group = PageGroups - 1; group >= 0; group--) begin
      if (group_free[group]) begin
        free_page = {(PageW - GroupW)'(group), group_pick[group]};
      end
    end
  end

  // Count the kept frames
  always_comb begin
    kept_count = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      kept_count = kept_count + (MaskKeep + 1)'(kept_q[slot]);
    end
  end

  // Receive mask frames
  assign frame_end = mask_valid && mask_last && state_q != MaskSkip;
  assign frame_good = frame_end && state_q == MaskBody && !long_q
      && beat_q == BeatW'(MaskFrameBeats - 1);
  assign ram_we = mask_valid && state_q == MaskBody && !long_q;
  assign ram_wr_addr = {fill_page_q, word_idx_t'(beat_q - BeatW'(1))};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= MaskSkip;
      beat_q  <= '0;
      long_q  <= 1'b0;
    end else if (mask_valid) begin
      case (state_q)
        MaskSkip: begin
          if (mask_last) begin
            state_q <= MaskHeader;
          end
        end
        MaskHeader: begin
          if (!mask_last) begin
            state_q <= MaskBody;
            beat_q  <= BeatW'(1);
            long_q  <= 1'b0;
          end
        end
        default: begin
          if (mask_last) begin
            state_q <= MaskHeader;
          end else if (beat_q == BeatW'(MaskFrameBeats - 1)) begin
            long_q <= 1'b1;
          end else begin
            beat_q <= beat_q + BeatW'(1);
          end
        end
      endcase
    end
  end

  // Take the slot, page and round at the header
  always_ff @(posedge clk) begin
    if (mask_valid && state_q == MaskHeader) begin
      fill_slot_q  <= free_slot;
      fill_page_q  <= free_page;
      fill_round_q <= mask_data[RoundW-1:0];
    end
  end

  assign drop = frame_end && (!frame_good || kept_count == (MaskKeep + 1)'(MaskKeep));

  // Pair an event frame with the oldest kept frame of its round. Take its page
  // by OR over the one-hot hit, which is a shorter path than a slot index.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      match[slot] = kept_q[slot] && round_q[slot] == pair_round;
    end
    pair_page = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      pair_hit[slot] = match[slot] && (match & older_q[slot]) == '0;
      pair_page = pair_page | (pair_hit[slot] ? page_q[slot] : '0);
    end
    pair_found = |pair_hit;

    // Release every frame that is not one to four rounds ahead. Compare the
    // event round only for equality, against rounds formed from the kept
    // round's flops, because the event round can come late from the port.
    for (int slot = 0; slot < Slots; slot++) begin
      round_back[slot] = round_q[slot] - round_t'(1);
      high_back[slot] = round_back[slot][RoundW-1:2] - (RoundW - 2)'(1);
      next_four[slot] = (pair_round[RoundW-1:2] == round_back[slot][RoundW-1:2]
          && pair_round[1:0] <= round_back[slot][1:0])
          || (pair_round[RoundW-1:2] == high_back[slot] && pair_round[1:0] > round_back[slot][1:0]);
      release_hit[slot] = pair_valid && kept_q[slot] && !next_four[slot];
    end
  end

  // Order the kept frames by arrival, bit j of row i set when j came first
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      keep_now[slot] = frame_good && !drop && fill_slot_q == SlotIdxW'(slot);
    end
  end

  // Load a new row from kept_q alone, which keeps the event header's round
  // off these flops. A bit of a slot released in the same cycle is never read
  // while that slot is free, and is cleared when the slot is kept again.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (keep_now[slot]) begin
        older_q[slot] <= kept_q;
      end else begin
        older_q[slot] <= older_q[slot] & ~keep_now;
      end
    end
  end

  // Keep and release slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (release_hit[slot]) begin
          kept_q[slot] <= 1'b0;
        end else if (keep_now[slot]) begin
          kept_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Keep a page busy from its frame's keep to the last read of a paired frame.
  // A paired frame leaves its slot at once, so up to 64 frames waiting in the
  // layer pipeline hold pages, and 128 pages cover them and the kept frames.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_busy_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (release_hit[slot] && !pair_hit[slot]) begin
          page_busy_q[page_q[slot]] <= 1'b0;
        end
      end
      if (done_valid) begin
        page_busy_q[done_page] <= 1'b0;
      end
      if (|keep_now) begin
        page_busy_q[fill_page_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_good && !drop) begin
      round_q[fill_slot_q] <= fill_round_q;
      page_q[fill_slot_q]  <= fill_page_q;
    end
  end


  // Mask words of every page
  assign ram_rd_addr = {rd_page, rd_word};

  lsc_dec_ram_1r1w #(
      .Depth(RamDepth),
      .Width(WordBits)
  ) u_words (
      .clk    (clk),
      .wr_en  (ram_we),
      .wr_addr(ram_wr_addr),
      .wr_data(mask_data),
      .wr_mask('1),
      .rd_en  (rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(rd_data)
  );

endmodule
