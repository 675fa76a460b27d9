// Decoder commit checks

module lsc_dec_commit_checker
  import lsc_dec_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        rec_tvalid,
    input logic        rec_tready,
    input logic [31:0] rec_tdata,
    input logic        frm_tvalid,
    input logic        frm_tready,
    input logic [31:0] frm_tdata,
    input logic        corr_valid,
    input logic        running,
    input logic        win_start,
    input logic        win_done,
    input logic        release_valid,
    input logic        rec_push,
    input logic        rec_full
);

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

  c_window_released :
  cover property (@(posedge clk) disable iff (!rst_n) release_valid);

endmodule

bind lsc_dec_commit lsc_dec_commit_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rec_tvalid   (rec_tvalid),
    .rec_tready   (rec_tready),
    .rec_tdata    (rec_tdata),
    .frm_tvalid   (frm_tvalid),
    .frm_tready   (frm_tready),
    .frm_tdata    (frm_tdata),
    .corr_valid   (corr.valid),
    .running      (state_q == StRun),
    .win_start    (win.start),
    .win_done     (win.done),
    .release_valid(lrd.release_valid),
    .rec_push     (rec_push),
    .rec_full     (rec_full)
);
