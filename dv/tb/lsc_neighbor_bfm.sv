// Neighbor instance model on one link

module lsc_neighbor_bfm (
    input  logic        clk,
    input  longint      cycle,
    input  logic        rx_valid,
    input  logic [31:0] rx_data,
    output logic        tx_valid,
    output logic [31:0] tx_data
);

  initial begin
    tx_valid = 1'b0;
    tx_data  = '0;
  end

endmodule
