// Outcome log FIFO

module lsc_regs_log
  import lsc_pkg::*;
#(
    localparam int unsigned PtrW   = $clog2(LogDepth),
    localparam int unsigned LevelW = PtrW + 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push_valid,
    input  commit_t              push_data,
    input  logic                 pop,
    output commit_t              head,
    output logic    [LevelW-1:0] level,
    output logic                 overflow
);

  logic    [  PtrW-1:0] wr_ptr_q;
  logic    [  PtrW-1:0] rd_ptr_q;
  logic    [  PtrW-1:0] rd_ptr_d;
  logic    [LevelW-1:0] level_q;
  logic                 full;
  logic                 empty;
  logic                 do_pop;
  logic                 do_push;
  logic                 bypass_sel_q;
  commit_t              bypass_q;
  commit_t              ram_data;

  assign full = level_q == LevelW'(LogDepth);
  assign empty = level_q == '0;

  // A full log still takes an entry when a read frees a place in the same cycle
  assign do_pop = pop && !empty;
  assign do_push = push_valid && (!full || do_pop);
  assign overflow = push_valid && !do_push;
  assign rd_ptr_d = do_pop ? rd_ptr_q + 1'b1 : rd_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q <= '0;
      bypass_sel_q <= 1'b0;
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_d;
      level_q <= level_q + LevelW'(do_push) - LevelW'(do_pop);
      bypass_sel_q <= do_push && wr_ptr_q == rd_ptr_d;
    end
  end

  // The RAM returns old data on a same-address write, so an entry written into
  // the next head place is taken from a bypass register instead.
  always_ff @(posedge clk) begin
    if (do_push) begin
      bypass_q <= push_data;
    end
  end

  lsc_ram_1r1w #(
      .Depth(LogDepth),
      .Width($bits(commit_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (do_push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (1'b1),
      .rd_addr(rd_ptr_d),
      .rd_data(ram_data)
  );

  assign head  = bypass_sel_q ? bypass_q : ram_data;
  assign level = level_q;

endmodule
