// RAM model for the ingest proof

module lsc_dec_ingest_ram #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned AddrW = $clog2(Depth)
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

  // Return any word in any cycle
  // The proof script turns the word into an input of the top, the same on
  // both sides.
  logic [Width-1:0] word;
  logic             unused_ports;

  assign unused_ports = ^{clk, wr_en, wr_addr, wr_data, wr_mask, rd_en, rd_addr};
  assign rd_data = word;

endmodule
