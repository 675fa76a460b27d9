// Boundary map, shadow and active banks

module lsc_bmap
  import lsc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          lsc_cadence_if.dst   cadence,
          lsc_mask_map_if.bmap mask_map,
          lsc_lane_map_if.bmap lane_map,
          lsc_mapwin_if.bmap   mapwin
);

  localparam int unsigned EntriesPerWin = 8;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned ValidBit = 2;
  localparam int unsigned EntryIdxW = $clog2(EntriesPerWin);
  localparam int unsigned WinAddrW = $clog2(NumSlots / EntriesPerWin);
  localparam int unsigned BitIdxW = $clog2(WordBits);
  localparam int unsigned BeatBits = 64;
  localparam int unsigned BeatBitW = $clog2(BeatBits);
  localparam int unsigned CheckGroups = 16;
  localparam int unsigned GroupEntries = NumSlots / CheckGroups;
  localparam int unsigned StaleCycles = 2;
  localparam int unsigned StaleW = $clog2(StaleCycles + 1);

  map_entry_t shadow[NumSlots];
  map_entry_t active[NumSlots];

  logic swap_pending;
  logic conflict;
  logic copy;
  logic try_swap;
  logic conflict_now;
  logic [NumCtx-1:0] group_ref[CheckGroups];
  logic [NumCtx-1:0] changed_ref;
  logic [StaleW-1:0] stale;

  // Shadow and active entries. The shadow is written through the register
  // window by byte strobe.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_entry
    localparam int unsigned Index = slot % EntriesPerWin;
    logic write;

    assign write = mapwin.wr_valid && mapwin.wr_strb[Index/2] &&
        mapwin.wr_addr == WinAddrW'(slot / EntriesPerWin);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow[slot] <= '0;
        active[slot] <= '0;
      end else begin
        if (write) begin
          shadow[slot] <= map_entry_t'(mapwin.wr_data[Index*NibbleW+:ValidBit+1]);
        end
        if (copy) begin
          active[slot] <= shadow[slot];
        end
      end
    end
  end

  // Window read
  always_comb begin
    mapwin.rd_data = '0;
    for (int index = 0; index < EntriesPerWin; index++) begin
      mapwin.rd_data[index*NibbleW+:ValidBit+1] = shadow[{mapwin.rd_addr, EntryIdxW'(index)}];
    end
  end

  // Contexts referenced by changed entries, in two register stages. A write
  // or copy leaves the result stale for those two cycles, and a boundary that
  // falls in them defers the swap.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_ref   <= '{default: '0};
      changed_ref <= '0;
    end else begin
      for (int group = 0; group < CheckGroups; group++) begin
        logic [NumCtx-1:0] refs;
        refs = '0;
        for (int index = 0; index < GroupEntries; index++) begin
          map_entry_t new_entry;
          map_entry_t old_entry;
          new_entry = shadow[group*GroupEntries+index];
          old_entry = active[group*GroupEntries+index];
          if (new_entry != old_entry) begin
            if (new_entry.valid) begin
              refs[new_entry.ctx] = 1'b1;
            end
            if (old_entry.valid) begin
              refs[old_entry.ctx] = 1'b1;
            end
          end
        end
        group_ref[group] <= refs;
      end
      changed_ref <= group_ref.or();
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else if (mapwin.wr_valid || copy) begin
      stale <= StaleW'(StaleCycles);
    end else if (stale != '0) begin
      stale <= stale - 1'b1;
    end
  end

  // Swap decision
  assign try_swap = swap_pending && cadence.running && cadence.boundary && stale == '0;
  assign conflict_now = |(changed_ref & mask_map.ctx_busy);
  assign copy = swap_pending && (!cadence.running ||
      (try_swap && !conflict_now && !mask_map.frame_busy));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
      conflict <= 1'b0;
      mask_map.swapped <= 1'b0;
    end else begin
      mask_map.swapped <= copy;
      if (copy) begin
        swap_pending <= 1'b0;
        conflict <= 1'b0;
      end else begin
        if (mapwin.swap_req) begin
          swap_pending <= 1'b1;
        end
        if (try_swap && conflict_now) begin
          conflict <= 1'b1;
        end
      end
    end
  end

  assign mapwin.swap_pending = swap_pending;
  assign mapwin.conflict = conflict;

  // Parity lane reads
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int index = 0; index < WordBits; index++) begin
        lane_map.entry[lane][index] = active[{lane_map.word[lane], BitIdxW'(index)}];
      end
    end
  end

  // Per-context word vectors
  word_vec_t ctx_words[NumCtx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_words <= '{default: '0};
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        for (int word = 0; word < NumWords; word++) begin
          logic hit;
          hit = 1'b0;
          for (int index = 0; index < WordBits; index++) begin
            if (active[word*WordBits+index].valid &&
                active[word*WordBits+index].ctx == ctx_t'(ctx)) begin
              hit = 1'b1;
            end
          end
          ctx_words[ctx][word] <= hit;
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      lane_map.ctx_words[ctx] = ctx_words[ctx];
      mask_map.ctx_words[ctx] = ctx_words[ctx];
    end
  end

  // Mask beat read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_map.beat_bits <= '0;
    end else if (mask_map.beat_req) begin
      for (int index = 0; index < BeatBits; index++) begin
        map_entry_t entry;
        entry = active[{mask_map.beat_idx, BeatBitW'(index)}];
        mask_map.beat_bits[index] <= entry.valid && mask_map.ctx_active[entry.ctx];
      end
    end
  end

  // Fields this unit does not use
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{cadence.round, cadence.phase, cadence.deadline, cadence.drain,
                      cadence.open_round, cadence.open_valid, cadence.open_bank,
                      cadence.prev_bank, cadence.deadline_phase};
    for (int index = 0; index < EntriesPerWin; index++) begin
      unused_inputs ^= mapwin.wr_data[index*NibbleW+NibbleW-1];
    end
  end

endmodule
