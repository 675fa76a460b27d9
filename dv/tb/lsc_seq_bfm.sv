// Sequencer model, mask sink and issue sink
//
//   set_mask_backpressure(input int percent)
//   set_issue_backpressure(input int percent)
//   set_seed(input logic [63:0] seed)
//   stall_mask(input bit on)
//   stall_issue(input bit on)
//   mask_frames[$], mask_frame_end[$]    frames of 17 beats, cycle of the last beat
//   issues[$], issue_cycle[$]            issue beats and the cycle of each transfer
//   issue_valid_cycle[$]                 first cycle in which each taken beat was valid
//
// A stalled sink holds tready low until it is released.

module lsc_seq_bfm
  import lsc_tb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          mask_tvalid,
    output logic          mask_tready,
    input  logic   [63:0] mask_tdata,
    input  logic          mask_tlast,
    input  logic          iss_tvalid,
    output logic          iss_tready,
    input  logic   [31:0] iss_tdata
);

  typedef logic [63:0] frame_t[$];

  int mask_backpressure;
  int issue_backpressure;
  bit mask_stalled;
  bit issue_stalled;
  logic [63:0] rng;

  logic [63:0] current[$];
  frame_t mask_frames[$];
  longint mask_frame_end[$];
  logic [31:0] issues[$];
  longint issue_cycle[$];
  longint issue_valid_cycle[$];
  longint valid_since;
  bit valid_seen;

  initial begin
    mask_tready = 1'b0;
    iss_tready = 1'b0;
    rng = 64'h5E90_0000_0000_0001;
  end

  task automatic set_mask_backpressure(input int percent);
    mask_backpressure = percent;
  endtask

  task automatic set_issue_backpressure(input int percent);
    issue_backpressure = percent;
  endtask

  task automatic set_seed(input logic [63:0] seed);
    rng = seed;
  endtask

  task automatic stall_mask(input bit on);
    mask_stalled = on;
  endtask

  task automatic stall_issue(input bit on);
    issue_stalled = on;
  endtask

  // Draw the ready lines
  always @(negedge clk) begin
    mask_tready = !mask_stalled && !rng_percent(rng, mask_backpressure);
    iss_tready  = !issue_stalled && !rng_percent(rng, issue_backpressure);
  end

  // Record transfers, and drop a frame cut short by reset
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      current.delete();
      valid_seen = 1'b0;
    end else if (mask_tvalid === 1'b1 && mask_tready === 1'b1) begin
      current.push_back(mask_tdata);
      if (mask_tlast === 1'b1) begin
        mask_frames.push_back(current);
        mask_frame_end.push_back(cycle);
        current.delete();
      end
    end
    if (rst_n === 1'b1 && iss_tvalid === 1'b1 && !valid_seen) begin
      valid_seen  = 1'b1;
      valid_since = cycle;
    end
    if (rst_n === 1'b1 && iss_tvalid === 1'b1 && iss_tready === 1'b1) begin
      issues.push_back(iss_tdata);
      issue_cycle.push_back(cycle);
      issue_valid_cycle.push_back(valid_since);
      valid_seen = 1'b0;
    end
  end

endmodule
