// Row RAM model for the layer store proof

module lsc_dec_layers_ram #(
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

  // Word at the read address
  // The proof script turns this into an input of the top, so that a read can
  // return any word in any cycle, the same on both sides.
  logic [Width-1:0] word;
  logic             unused_ports;

  assign unused_ports = ^{wr_en, wr_addr, wr_data, wr_mask, rd_addr};

  // Hold the word read until the next read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= word;
    end
  end

endmodule
