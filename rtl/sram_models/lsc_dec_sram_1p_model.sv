// Single-port SRAM macro behaviour

module lsc_dec_sram_1p_model #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             men,
    input  logic             wen,
    input  logic             ren,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] din,
    input  logic [Width-1:0] bm,
    input  logic             dly,
    input  logic             bist_en,
    output logic [Width-1:0] dout
);

  logic [Width-1:0] mem[Depth];

  // Write, read and write-through
  always @(posedge clk) begin
    if (bist_en) begin
      $error("%m: BIST mode is not modelled");
    end else if (men) begin
      if (!dly) begin
        $error("%m: A_DLY must be tied to 1");
      end
      if (wen) begin
        mem[addr] <= (mem[addr] & ~bm) | (din & bm);
      end
      if (ren && wen) begin
        dout <= (mem[addr] & ~bm) | (din & bm);
      end else if (ren) begin
        dout <= mem[addr];
      end
    end
  end

endmodule
