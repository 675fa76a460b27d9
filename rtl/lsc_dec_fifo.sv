// Decoder output queue

module lsc_dec_fifo #(
    parameter  int unsigned Depth = 16,
    parameter  int unsigned Width = 32,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push,
    input  logic [Width-1:0] push_data,
    output logic             full,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [Width-1:0] pop_data
);

  logic [Width-1:0] mem[Depth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW:0] level_q;
  logic pop;

  assign full = level_q == (PtrW + 1)'(Depth);
  // Gate with rst_n too, so the port is low from the first reset cycle on
  assign pop_valid = rst_n && level_q != '0;
  assign pop_data = mem[read_ptr_q];
  assign pop = pop_valid && pop_ready;

  // Store entries
  always_ff @(posedge clk) begin
    if (push && !full) begin
      mem[write_ptr_q] <= push_data;
    end
  end

  // Move pointers and level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (push && !full) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      level_q <= level_q + (PtrW + 1)'(push && !full) - (PtrW + 1)'(pop);
    end
  end

endmodule
