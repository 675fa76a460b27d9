// Decoder commit checks

module lsc_dec_commit_checker
  import lsc_dec_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rec_tvalid,
    input logic                         rec_tready,
    input logic [                 31:0] rec_tdata,
    input logic                         frm_tvalid,
    input logic                         frm_tready,
    input logic [                 31:0] frm_tdata,
    input logic                         corr_valid,
    input logic                         running,
    input logic                         win_start,
    input logic                         win_done,
    input logic                         release_valid,
    input logic                         rec_push,
    input logic                         rec_full,
    input logic [                 31:0] rec_push_data,
    input logic [$clog2(MaxWindow)-1:0] rec_offset,
    input logic                         prep_valid,
    input logic [$clog2(MaxWindow)-1:0] prep_offset,
    input logic                         prep_no_mask,
    input logic                         prep_malformed,
    input logic                         win_overflow,
    input logic                         first_window
);

  // Note the frame faults of each committed layer as it is prepared
  logic [MaxWindow-1:0] no_mask_q;
  logic [MaxWindow-1:0] malformed_q;

  always_ff @(posedge clk) begin
    if (prep_valid) begin
      no_mask_q[prep_offset]   <= prep_no_mask;
      malformed_q[prep_offset] <= prep_malformed;
    end
  end

  // Note whether the window before this one was over capacity
  logic overflow_q;
  logic overflow_before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
      overflow_before_q <= 1'b0;
    end else begin
      if (win_done && running) overflow_q <= win_overflow;
      if (release_valid) overflow_before_q <= overflow_q;
    end
  end

  logic rec_taken;
  logic rec_no_mask;
  logic rec_malformed;
  logic rec_after_overflow;

  assign rec_taken = rec_push && !rec_full;
  assign rec_no_mask = rec_taken && no_mask_q[rec_offset];
  assign rec_malformed = rec_taken && malformed_q[rec_offset];
  assign rec_after_overflow = rec_taken && overflow_before_q && !first_window && !overflow_q;

  // Hold each output beat until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_tvalid && !rec_tready |=> rec_tvalid && $stable(
      rec_tdata
  ))
  else $error("dec commit: record dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      frm_tvalid && !frm_tready |=> frm_tvalid && $stable(
      frm_tdata
  ))
  else $error("dec commit: frame beat dropped or changed while waiting");

  // Send only final records
  assert property (@(posedge clk) disable iff (!rst_n) rec_tvalid |-> rec_tdata[RecFinalBit])
  else $error("dec commit: record without the final flag");

  // Send no flip in a record that was not decoded
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_tvalid && rec_tdata[RecNotDecodedBit] |-> !rec_tdata[RecFlipBit])
  else $error("dec commit: flip in a record that was not decoded");

  // Mark every record of a layer with a frame fault or after a lost carry
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_no_mask |-> rec_push_data[RecNotDecodedBit])
  else $error("dec commit: record of a layer with no mask frame is marked decoded");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_malformed |-> rec_push_data[RecNotDecodedBit])
  else $error("dec commit: record of a malformed layer is marked decoded");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_after_overflow |-> rec_push_data[RecNotDecodedBit])
  else $error("dec commit: record after a window over capacity is marked decoded");

  // Keep outputs quiet in reset
  assert property (@(posedge clk) !rst_n |=> !rec_tvalid && !frm_tvalid)
  else $error("dec commit: output valid in the cycle after reset");

  // Take correction edges only while a window runs
  assert property (@(posedge clk) disable iff (!rst_n) corr_valid |-> running)
  else $error("dec commit: correction edge outside a window");

  // Start a window only when none runs, and end each once
  assert property (@(posedge clk) disable iff (!rst_n) win_start |=> !win_start)
  else $error("dec commit: window started twice in a row");

  assert property (@(posedge clk) disable iff (!rst_n) win_done |-> running)
  else $error("dec commit: engine done outside a window");

  // Cover points of the test plan
  c_record_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) rec_push && rec_full);

  c_frame_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) frm_tvalid && !frm_tready);

  c_record_not_decoded :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_tvalid && rec_tready && rec_tdata[RecNotDecodedBit]);

  c_record_no_mask :
  cover property (@(posedge clk) disable iff (!rst_n) rec_no_mask);

  c_record_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) rec_malformed);

  c_record_after_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) rec_after_overflow);

  c_window_released :
  cover property (@(posedge clk) disable iff (!rst_n) release_valid);

endmodule

bind lsc_dec_commit lsc_dec_commit_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rec_tvalid    (rec_tvalid),
    .rec_tready    (rec_tready),
    .rec_tdata     (rec_tdata),
    .frm_tvalid    (frm_tvalid),
    .frm_tready    (frm_tready),
    .frm_tdata     (frm_tdata),
    .corr_valid    (corr.valid),
    .running       (state_q == StRun),
    .win_start     (win.start),
    .win_done      (win.done),
    .release_valid (lrd.release_valid),
    .rec_push      (rec_push),
    .rec_full      (rec_full),
    .rec_push_data (rec_push_data),
    .rec_offset    (rec_offset_q),
    .prep_valid    (state_q == StPrep),
    .prep_offset   (prep_offset_q),
    .prep_no_mask  (lrd.meta.no_mask),
    .prep_malformed(lrd.meta.malformed),
    .win_overflow  (win.overflow),
    .first_window  (carry_clear_q)
);
