// RAM wrapper, one read and one write port

module lsc_dec_ram_1r1w #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic [Width-1:0] wr_mask,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  // Macro choice and tiling
  localparam int unsigned MacroDepth = Depth <= 256 ? 256 : Depth <= 512 ? 512 : 1024;
  localparam int unsigned MacroWidth = 32;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileW = DepthTiles > 1 ? $clog2(DepthTiles) : 1;
  localparam int unsigned FullAddrW = MacroAddrW + TileW;
  localparam int unsigned PadWidth = WidthTiles * MacroWidth;

  typedef logic [FullAddrW-1:0] full_addr_t;
  typedef logic [PadWidth-1:0] pad_word_t;

  // Deferred write
  logic                        pend_valid;
  logic       [     AddrW-1:0] pend_addr;
  logic       [     Width-1:0] pend_data;
  logic       [     Width-1:0] pend_mask;
  logic                        pend_hit;
  logic                        new_hit;
  logic                        write_pend;
  logic                        write_new;
  logic                        pend_next;
  logic       [     Width-1:0] merged_data;
  logic       [     Width-1:0] merged_mask;

  // Macro port A write
  logic       [MacroAddrW-1:0] mac_wr_addr;
  pad_word_t                   mac_wr_data;
  pad_word_t                   mac_wr_mask;
  full_addr_t                  mac_rd_addr;

  // Read side
  logic       [     TileW-1:0] rd_tile_q;
  logic       [     Width-1:0] fwd_data_q;
  logic       [     Width-1:0] fwd_mask_q;
  pad_word_t                   tile_dout   [2**TileW];
  pad_word_t                   macro_data;

  // Choose the write for the macro this cycle
  // The macros have no conflict handling between their ports, so a write to
  // the word being read waits in the pending register and is forwarded.
  assign pend_hit = pend_valid && rd_en && rd_addr == pend_addr;
  assign new_hit = wr_en && rd_en && rd_addr == wr_addr;
  assign merged_data = (pend_data & ~wr_mask) | (wr_data & wr_mask);
  assign merged_mask = pend_mask | wr_mask;

  always_comb begin
    write_pend = 1'b0;
    write_new  = 1'b0;
    pend_next  = 1'b0;
    if (pend_valid && !pend_hit) begin
      write_pend = 1'b1;
      pend_next  = wr_en;
    end else if (pend_valid) begin
      write_new = wr_en && wr_addr != pend_addr;
      pend_next = 1'b1;
    end else begin
      write_new = wr_en && !new_hit;
      pend_next = new_hit;
    end
  end

  // Track the pending write
  // It clears itself in any cycle without a read of its word, so it needs no
  // reset as long as the client holds rd_en low in reset. The mask loads in
  // every cycle that does not hold a write back, so that synthesis never
  // takes it for a constant when the client ties wr_mask high.
  always_ff @(posedge clk) begin
    pend_valid <= pend_next;
    if (pend_valid && pend_hit && wr_en && wr_addr == pend_addr) begin
      pend_data <= merged_data;
      pend_mask <= merged_mask;
    end else if (!(pend_valid && pend_hit)) begin
      pend_addr <= wr_addr;
      pend_data <= wr_data;
      pend_mask <= wr_en ? wr_mask : '0;
    end
  end

  // Drive the macro write port
  always_comb begin
    mac_wr_addr = MacroAddrW'(full_addr_t'(wr_addr));
    if (write_pend) begin
      mac_wr_addr = MacroAddrW'(full_addr_t'(pend_addr));
    end
    mac_wr_data = pad_word_t'(wr_data);
    mac_wr_mask = pad_word_t'(wr_mask);
    if (write_pend) begin
      mac_wr_data = pad_word_t'(pend_data);
      mac_wr_mask = pad_word_t'(pend_mask);
    end
  end

  assign mac_rd_addr = full_addr_t'(rd_addr);

  // Remember the tile read and the bits to forward
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_tile_q  <= mac_rd_addr[MacroAddrW+:TileW];
      fwd_data_q <= pend_data & pend_mask;
      fwd_mask_q <= pend_hit ? pend_mask : '0;
    end
  end

  // Tile the macros
  for (genvar tile = 0; tile < DepthTiles; tile++) begin : g_depth
    logic tile_wr;
    logic tile_rd;

    // Decode the tile of each write source apart, so that the read address
    // test picks between two ready enables
    assign tile_wr = (write_pend && full_addr_t'(pend_addr) >> MacroAddrW == full_addr_t'(tile))
        || (write_new && full_addr_t'(wr_addr) >> MacroAddrW == full_addr_t'(tile));
    assign tile_rd = rd_en && mac_rd_addr[MacroAddrW+:TileW] == TileW'(tile);

    for (genvar column = 0; column < WidthTiles; column++) begin : g_width
      logic [MacroWidth-1:0] dout;
      logic [MacroWidth-1:0] unused_a_dout;

      if (MacroDepth == 256) begin : g_256
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (tile_wr),
            .A_WEN      (tile_wr),
            .A_REN      (1'b0),
            .A_ADDR     (mac_wr_addr),
            .A_DIN      (mac_wr_data[column*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_dout),
            .A_BM       (mac_wr_mask[column*MacroWidth+:MacroWidth]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (tile_rd),
            .B_WEN      (1'b0),
            .B_REN      (tile_rd),
            .B_ADDR     (mac_rd_addr[MacroAddrW-1:0]),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (dout),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end else if (MacroDepth == 512) begin : g_512
        RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (tile_wr),
            .A_WEN      (tile_wr),
            .A_REN      (1'b0),
            .A_ADDR     (mac_wr_addr),
            .A_DIN      (mac_wr_data[column*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_dout),
            .A_BM       (mac_wr_mask[column*MacroWidth+:MacroWidth]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (tile_rd),
            .B_WEN      (1'b0),
            .B_REN      (tile_rd),
            .B_ADDR     (mac_rd_addr[MacroAddrW-1:0]),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (dout),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end else begin : g_1024
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (tile_wr),
            .A_WEN      (tile_wr),
            .A_REN      (1'b0),
            .A_ADDR     (mac_wr_addr),
            .A_DIN      (mac_wr_data[column*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_dout),
            .A_BM       (mac_wr_mask[column*MacroWidth+:MacroWidth]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (tile_rd),
            .B_WEN      (1'b0),
            .B_REN      (tile_rd),
            .B_ADDR     (mac_rd_addr[MacroAddrW-1:0]),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (dout),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end

      assign tile_dout[tile][column*MacroWidth+:MacroWidth] = dout;
    end
  end

  // Read zeros from the unused tile indices
  for (genvar tile = DepthTiles; tile < 2 ** TileW; tile++) begin : g_unused
    assign tile_dout[tile] = '0;
  end

  // Select the tile read and merge the forwarded bits
  assign macro_data = tile_dout[rd_tile_q];

  if (PadWidth > Width) begin : g_pad
    logic unused_pad;

    assign unused_pad = ^macro_data[PadWidth-1:Width];
  end
  assign rd_data = (macro_data[Width-1:0] & ~fwd_mask_q) | (fwd_data_q & fwd_mask_q);

endmodule
