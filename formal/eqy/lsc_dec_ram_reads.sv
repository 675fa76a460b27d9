// RAM wrapper with extra reads

module lsc_dec_ram_reads #(
    parameter  int unsigned Depth      = 1024,
    parameter  int unsigned Width      = 32,
    parameter  bit          ExtraReads = 1'b0,
    localparam int unsigned AddrW      = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic [Width-1:0] wr_mask,
    input  logic             rd_en,
    input  logic             extra_rd,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  logic             read_q;
  logic [Width-1:0] ram_data;

  // Read on the extra requests too, at the same address
  lsc_dec_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en || (ExtraReads && extra_rd)),
      .rd_addr(rd_addr),
      .rd_data(ram_data)
  );

  // Show the read data only after a read of this side
  always_ff @(posedge clk) begin
    read_q <= rd_en;
  end

  assign rd_data = read_q ? ram_data : '0;

endmodule
