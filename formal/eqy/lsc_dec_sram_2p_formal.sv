// Two-port SRAM macro for proofs

module lsc_dec_sram_2p_formal #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned AddrW = $clog2(Depth)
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
  logic [Width-1:0] collision_word;
  logic             unused_pins;

  assign a_write = a_men && a_wen;
  assign collision = a_write && b_men && b_ren && a_addr == b_addr;
  assign collision_word = $anyseq;
  assign unused_pins = ^{a_dly, a_bist_en, b_clk, b_wen, b_din, b_bm, b_dly, b_bist_en};

  // Port A: write, read and write-through
  always @(posedge a_clk) begin
    if (a_men) begin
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

  // Port B: read only, on the clock of port A
  // A read of the word that port A writes in the same cycle returns any word.
  always @(posedge a_clk) begin
    if (b_men && b_ren) begin
      b_dout <= collision ? collision_word : mem[b_addr];
    end
  end

endmodule
