// RAM wrapper, one read or write port

module lsc_dec_ram_1p #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    input  logic [Width-1:0] wmask,
    output logic [Width-1:0] rdata
);

  // Macro choice and tiling
  localparam int unsigned MacroDepth =
      Depth <= 256 ? 256 : Depth <= 512 ? 512 : Depth <= 1024 ? 1024 : 2048;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileW = DepthTiles > 1 ? $clog2(DepthTiles) : 1;
  localparam int unsigned FullAddrW = MacroAddrW + TileW;
  localparam int unsigned PadWidth = WidthTiles * MacroWidth;

  typedef logic [FullAddrW-1:0] full_addr_t;
  typedef logic [PadWidth-1:0] pad_word_t;

  full_addr_t             mac_addr;
  pad_word_t              mac_data;
  pad_word_t              mac_mask;
  logic                   rd_en;
  logic       [TileW-1:0] rd_tile_q;
  pad_word_t              tile_dout  [2**TileW];
  pad_word_t              macro_data;

  assign mac_addr = full_addr_t'(addr);
  assign mac_data = pad_word_t'(wdata);
  assign mac_mask = pad_word_t'(wmask);
  assign rd_en = en && !we;

  // Remember the tile read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_tile_q <= mac_addr[MacroAddrW+:TileW];
    end
  end

  // Tile the macros
  // A write keeps REN low, so the macro holds the data of the last read.
  for (genvar tile = 0; tile < DepthTiles; tile++) begin : g_depth
    logic tile_en;

    assign tile_en = en && mac_addr[MacroAddrW+:TileW] == TileW'(tile);

    for (genvar column = 0; column < WidthTiles; column++) begin : g_width
      logic [MacroWidth-1:0] dout;

      if (MacroDepth == 256) begin : g_256
        RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (tile_en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (mac_addr[MacroAddrW-1:0]),
            .A_DIN      (mac_data[column*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       (mac_mask[column*MacroWidth+:MacroWidth]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MacroDepth == 512) begin : g_512
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (tile_en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (mac_addr[MacroAddrW-1:0]),
            .A_DIN      (mac_data[column*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       (mac_mask[column*MacroWidth+:MacroWidth]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MacroDepth == 1024) begin : g_1024
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (tile_en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (mac_addr[MacroAddrW-1:0]),
            .A_DIN      (mac_data[column*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       (mac_mask[column*MacroWidth+:MacroWidth]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else begin : g_2048
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (tile_en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (mac_addr[MacroAddrW-1:0]),
            .A_DIN      (mac_data[column*MacroWidth+:MacroWidth]),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       (mac_mask[column*MacroWidth+:MacroWidth]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end

      assign tile_dout[tile][column*MacroWidth+:MacroWidth] = dout;
    end
  end

  // Read zeros from the unused tile indices
  for (genvar tile = DepthTiles; tile < 2 ** TileW; tile++) begin : g_unused
    assign tile_dout[tile] = '0;
  end

  // Select the tile read
  assign macro_data = tile_dout[rd_tile_q];

  if (PadWidth > Width) begin : g_pad
    logic unused_pad;

    assign unused_pad = ^macro_data[PadWidth-1:Width];
  end
  assign rdata = macro_data[Width-1:0];

endmodule
