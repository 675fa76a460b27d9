// Decoder output queue checks

module lsc_dec_fifo_checker #(
    parameter int unsigned Depth  = 16,
    parameter int unsigned LevelW = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              full,
    input logic              pop_valid,
    input logic              pop_ready,
    input logic [LevelW-1:0] level
);

  // Offer no beat from the first reset cycle to the cycle after it
  assert property (@(posedge clk) !rst_n |-> !pop_valid)
  else $error("dec fifo: pop_valid high in reset");

  assert property (@(posedge clk) !rst_n |=> !pop_valid)
  else $error("dec fifo: pop_valid high in the cycle that leaves reset");

  // Offer a beat exactly while one is held
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (level != '0))
  else $error("dec fifo: pop_valid does not follow the level");

  // Keep the level within the depth
  assert property (@(posedge clk) disable iff (!rst_n) level <= LevelW'(Depth))
  else $error("dec fifo: level above the depth");

  assert property (@(posedge clk) disable iff (!rst_n) full == (level == LevelW'(Depth)))
  else $error("dec fifo: full does not follow the level");

  // Cover points
  c_reset_with_beat :
  cover property (@(posedge clk) rst_n ##1 !rst_n && level != '0);

  c_held_beat :
  cover property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready);

endmodule

bind lsc_dec_fifo lsc_dec_fifo_checker #(
    .Depth (Depth),
    .LevelW(PtrW + 1)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .full     (full),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .level    (level_q)
);
