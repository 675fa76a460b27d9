// Two-port SRAM macro behaviour

module lsc_dec_sram_2p_model #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             a_clk,
    input  logic             a_men,
    input  logic             a_wen,
    input  logic             a_ren,
    input  logic [AddrW-1:0] a_addr,
    input  logic [Width-1:0] a_din,
    input  logic [Width-1:0] a_bm,
    input  logic             a_dly,
    input  logic             a_bist_en,
    output logic [Width-1:0] a_dout,
    input  logic             b_clk,
    input  logic             b_men,
    input  logic             b_wen,
    input  logic             b_ren,
    input  logic [AddrW-1:0] b_addr,
    input  logic [Width-1:0] b_din,
    input  logic [Width-1:0] b_bm,
    input  logic             b_dly,
    input  logic             b_bist_en,
    output logic [Width-1:0] b_dout
);

  logic [Width-1:0] mem            [Depth];
  logic             a_write;
  logic             collision;
  logic [Width-1:0] unused_b_write;

  assign a_write = a_men && a_wen;
  assign collision = a_write && b_men && b_ren && a_addr == b_addr;
  assign unused_b_write = b_din & b_bm;

  // Port A: write, read and write-through
  always @(posedge a_clk) begin
    if (a_bist_en) begin
      $error("%m: BIST mode is not modelled");
    end else if (a_men) begin
      if (!a_dly) begin
        $error("%m: A_DLY must be tied to 1");
      end
      if (a_wen) begin
        mem[a_addr] <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
      end
      if (a_ren && a_wen) begin
        a_dout <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
      end else if (a_ren) begin
        a_dout <= mem[a_addr];
      end
    end
  end

  // Port B: read only, both ports on one clock
  // The macro has no conflict handling, so a read of the word that port A
  // writes in the same cycle returns X.
  always @(posedge b_clk) begin
    if (b_bist_en) begin
      $error("%m: BIST mode is not modelled");
    end else if (b_men) begin
      if (!b_dly) begin
        $error("%m: B_DLY must be tied to 1");
      end
      if (b_wen) begin
        $error("%m: writes on port B are not modelled");
      end
      if (b_ren) begin
        b_dout <= collision ? {Width{1'bx}} : mem[b_addr];
      end
    end
  end

endmodule
