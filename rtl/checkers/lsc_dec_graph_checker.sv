// Decoder graph checks

module lsc_dec_graph_checker
  import lsc_dec_pkg::*;
#(
    parameter int unsigned Records  = 4,
    parameter int unsigned ElapsedW = 13,
    parameter int unsigned BacklogW = 13
) (
    input logic                clk,
    input logic                rst_n,
    input logic                wr_valid,
    input logic                wr_bank,
    input logic [NumBanks-1:0] bank_in_use,
    input logic                swap_valid,
    input logic                swap_pending,
    input logic                active_valid,
    input logic                layer_start,
    input logic                layer_bank_valid,
    input logic                swap_apply,
    input logic                check_done,
    input logic                check_running,
    input logic                check_finish,
    input logic                check_bank,
    input logic                check_port_free,
    input logic                check_rd_en,
    input logic                check_wr_en,
    input logic [ElapsedW-1:0] elapsed,
    input logic [         2:0] record_alloc,
    input logic [         2:0] record_issue,
    input logic [         2:0] record_retire,
    input logic [BacklogW-1:0] backlog,
    input logic                vert_rd_en,
    input logic                vert_rd_bank,
    input logic [NumBanks-1:0] checked
);

  localparam logic [2:0] RecordSpan = 3'(Records);

  logic [ElapsedW-1:0] running_cycles;
  logic [         2:0] records_held;
  logic [         2:0] records_issued;

  assign records_held   = record_alloc - record_retire;
  assign records_issued = record_issue - record_retire;

  // Write only banks out of use
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !bank_in_use[wr_bank])
  else $error("dec graph: entry written in a bank in use");

  assert property (@(posedge clk) disable iff (!rst_n) swap_pending |-> bank_in_use != '0)
  else $error("dec graph: pending swap leaves every bank out of use");

  // Apply a swap only once its check is over and its time has passed
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_apply |-> layer_start && check_done && elapsed == ElapsedW'(SwapCheckCycles))
  else $error("dec graph: swap applied before its check ended");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap_apply |=> active_valid && !swap_pending)
  else $error("dec graph: applied swap left no active bank");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && active_valid |=> active_valid)
  else $error("dec graph: active bank lost outside reset");

  assert property (@(posedge clk) disable iff (!rst_n) layer_start && active_valid |-> layer_bank_valid)
  else $error("dec graph: layer given no bank while one is active");

  // Keep the check's records in order and within their count
  assert property (@(posedge clk) disable iff (!rst_n)
      records_held <= RecordSpan
      && records_issued <= records_held)
  else $error("dec graph: check records out of order");

  // Give the engine the entry RAM and let the check wait
  assert property (@(posedge clk) disable iff (!rst_n)
      vert_rd_en && vert_rd_bank == check_bank |-> !check_rd_en)
  else $error("dec graph: check read on a port the engine holds");

  assert property (@(posedge clk) disable iff (!rst_n) check_rd_en |-> check_port_free && check_running)
  else $error("dec graph: check read outside its run");

  assert property (@(posedge clk) disable iff (!rst_n) check_wr_en |-> !(wr_valid && wr_bank == check_bank))
  else $error("dec graph: check result and entry write met in one bank");

  // Finish every check that no request replaces
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && check_finish |=> check_done && !check_running)
  else $error("dec graph: check finished but not marked done");

  assert property (@(posedge clk) disable iff (!rst_n) backlog <= BacklogW'(NumSlots * NumNeighbors))
  else $error("dec graph: more listings pending than a bank holds");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && check_finish |=> checked[$past(
      check_bank
  )])
  else $error("dec graph: finished check did not mark its bank");

  // Count the cycles of a check, to cover one that ran over its time
  always_ff @(posedge clk) begin
    if (!rst_n || swap_valid) begin
      running_cycles <= '0;
    end else if (check_running && running_cycles != '1) begin
      running_cycles <= running_cycles + 1'b1;
    end
  end

  // Cover points of the test plan
  c_swap_applied :
  cover property (@(posedge clk) disable iff (!rst_n) swap_apply);

  c_swap_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) swap_valid && swap_pending);

  c_swap_at_header :
  cover property (@(posedge clk) disable iff (!rst_n) swap_valid && layer_start);

  c_header_before_check_time :
  cover property (@(posedge clk) disable iff (!rst_n)
      layer_start && swap_pending && elapsed != ElapsedW'(SwapCheckCycles));

  c_check_waits_for_engine :
  cover property (@(posedge clk) disable iff (!rst_n) check_running && !check_port_free);

  c_check_finished :
  cover property (@(posedge clk) disable iff (!rst_n) check_finish);

  c_check_over_time :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_finish && running_cycles >= ElapsedW'(SwapCheckCycles));

  c_records_full :
  cover property (@(posedge clk) disable iff (!rst_n) records_held == RecordSpan);

  c_both_banks_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) bank_in_use == '1);

endmodule

bind lsc_dec_graph lsc_dec_graph_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_valid        (gwr.wr_valid),
    .wr_bank         (gwr.wr_bank),
    .bank_in_use     (gwr.bank_in_use),
    .swap_valid      (gwr.swap_valid),
    .swap_pending    (pending_q),
    .active_valid    (active_valid_q),
    .layer_start     (gword.layer_start),
    .layer_bank_valid(gword.layer_bank_valid),
    .swap_apply      (swap_apply),
    .check_done      (check_done),
    .check_running   (u_check.running_q),
    .check_finish    (check_finish),
    .check_bank      (check_bank),
    .check_port_free (check_port_free),
    .check_rd_en     (check_rd_en),
    .check_wr_en     (check_wr_en),
    .elapsed         (elapsed_q),
    .record_alloc    (u_check.alloc_q),
    .record_issue    (u_check.issue_q),
    .record_retire   (u_check.retire_q),
    .backlog         (u_check.backlog_q),
    .vert_rd_en      (gvert.rd_en),
    .vert_rd_bank    (gvert.rd_bank),
    .checked         (checked_q)
);
