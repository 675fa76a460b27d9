// Feed-forward checks

module lsc_ffwd_checker
  import lsc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        iss_tvalid,
    input logic                        iss_tready,
    input logic      [           31:0] iss_tdata,
    input logic                        push_valid,
    input logic                        push_ok,
    input logic                        push_accept,
    input cond_idx_t                   push_idx,
    input logic      [ NumPatches-1:0] arm_valid,
    input cond_idx_t                   arm_idx      [ NumPatches],
    input logic      [        CondW:0] level,
    input logic      [ NumPatches-1:0] release_patch,
    input logic                        cond_valid,
    input logic      [CondEntries-1:0] valid,
    input logic      [CondEntries-1:0] armed,
    input logic      [CondEntries-1:0] older        [CondEntries],
    input logic      [CondEntries-1:0] want_issue,
    input logic                        issue_load,
    input cond_idx_t                   issue_idx,
    input cond_idx_t                   beat_idx
);

  localparam int unsigned LevelW = CondW + 1;
  localparam logic [LevelW-1:0] LevelFull = LevelW'(CondEntries);

  // Hold the issue port low in reset and in the cycle after
  assert property (@(posedge clk) !rst_n |-> !iss_tvalid)
  else $error("ffwd: iss_tvalid high in reset");

  assert property (@(posedge clk) !rst_n |=> !iss_tvalid && !cond_valid && release_patch == '0)
  else $error("ffwd: output high in the cycle after reset");

  logic                   stall_q;
  logic                   transfer_q;
  logic      [      31:0] beat_q;
  cond_idx_t              beat_idx_q;
  logic      [LevelW-1:0] used;

  // Remember the previous port cycle
  always_ff @(posedge clk) begin
    stall_q <= iss_tvalid && !iss_tready;
    transfer_q <= iss_tvalid && iss_tready;
    beat_q <= iss_tdata;
    beat_idx_q <= beat_idx;
  end

  // Keep a stalled beat stable
  assert property (@(posedge clk) disable iff (!rst_n) stall_q |-> iss_tvalid && iss_tdata == beat_q)
  else $error("ffwd: issue beat changed under backpressure");

  // Leave the reserved beat bits at zero
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_tvalid |-> !iss_tdata[3] && iss_tdata[31:17] == '0 && iss_tdata[7:4] != '0)
  else $error("ffwd: malformed issue beat %h", iss_tdata);

  // Free an issued entry once and release its patch in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer_q |-> !valid[beat_idx_q] && release_patch[beat_q[PatchW-1:0]])
  else $error("ffwd: issued entry not freed or patch not released");

  // Bound the level and keep it equal to the entries in use
  assign used = LevelW'($countones(valid));

  assert property (@(posedge clk) disable iff (!rst_n) level <= LevelFull && level == used)
  else $error("ffwd: level %0d disagrees with the entries in use", level);

  // Accept only answered pushes, into a free entry
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_accept |-> push_ok && !valid[push_idx])
  else $error("ffwd: push accepted that was refused or into a used entry");

  // Arm only entries in use, and each once
  for (genvar p = 0; p < NumPatches; p++) begin : g_arm
    assert property (@(posedge clk) disable iff (!rst_n)
        arm_valid[p] |-> valid[arm_idx[p]] && !armed[arm_idx[p]])
    else $error("ffwd: patch %0d arming entry %0d that is not in use or armed", p, arm_idx[p]);
  end

  longint unsigned push_count;
  longint unsigned stamp      [CondEntries];
  logic            order_ok;
  logic            oldest_ok;

  // Stamp accepted pushes in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_count <= '0;
    end else if (push_valid && push_accept) begin
      stamp[push_idx] <= push_count;
      push_count <= push_count + 1;
    end
  end

  // Compare the age matrix and the issue choice with the push stamps
  always_comb begin
    order_ok  = 1'b1;
    oldest_ok = 1'b1;
    for (int i = 0; i < CondEntries; i++) begin
      for (int j = 0; j < CondEntries; j++) begin
        if (i != j && valid[i] && valid[j] && older[i][j] != (stamp[i] < stamp[j])) begin
          order_ok = 1'b0;
        end
      end
      if (issue_load && want_issue[i] && stamp[i] < stamp[issue_idx]) begin
        oldest_ok = 1'b0;
      end
    end
  end

  // Order the entries in use by push
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("ffwd: age matrix disagrees with the push order");

  // Load the oldest waiting conditional into the issue register
  assert property (@(posedge clk) disable iff (!rst_n) oldest_ok)
  else $error("ffwd: entry %0d loaded ahead of an older waiting one", issue_idx);

endmodule

bind lsc_ffwd lsc_ffwd_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .iss_tvalid   (iss_tvalid),
    .iss_tready   (iss_tready),
    .iss_tdata    (iss_tdata),
    .push_valid   (cond.push_valid),
    .push_ok      (cond.push_ok),
    .push_accept  (cond.push_accept),
    .push_idx     (cond.push_idx),
    .arm_valid    (cond.arm_valid),
    .arm_idx      (cond.arm_idx),
    .level        (cond.level),
    .release_patch(cond.release_patch),
    .cond_valid   (frame.cond_valid),
    .valid        (valid_q),
    .armed        (armed_q),
    .older        (older_q),
    .want_issue   (want_issue),
    .issue_load   (port_load && |grant_issue),
    .issue_idx    (issue_idx),
    .beat_idx     (beat_idx_q)
);
