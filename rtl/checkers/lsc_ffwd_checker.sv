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
    input cond_idx_t                   beat_idx,
    input logic                        beat_valid,
    input instr_t                      push_instr,
    input otab_row_t                   otab_row     [          2],
    input logic                        commit_valid,
    input commit_t                     commit_data,
    input logic      [CondEntries-1:0] in_port,
    input logic      [CondEntries-1:0] free_now,
    input xform_t                      xform        [ NumPatches]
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

  // Twins of the proof properties a_ready_as_specified, a_issue_once and
  // a_issue_bound, for every entry rather than one watched entry

  localparam int unsigned NumAwait = 2;
  localparam int unsigned CountW = CondW + 2;

  typedef logic [CondEntries-1:0] cond_vec_t;
  typedef logic [CountW-1:0] count_t;

  function automatic logic [NumAwait-1:0] awaited(cond_e code);
    case (code)
      CondIfOne, CondIfZero: return 2'b01;
      CondAlways: return 2'b00;
      default: return 2'b11;
    endcase
  endfunction

  function automatic logic condition_holds(cond_e code, logic [NumAwait-1:0] outcome);
    case (code)
      CondIfOne: return outcome[0];
      CondIfZero: return !outcome[0];
      CondIfXor: return outcome[0] != outcome[1];
      CondIfXnor: return outcome[0] == outcome[1];
      CondIfAnd: return outcome[0] && outcome[1];
      CondIfOr: return outcome[0] || outcome[1];
      default: return 1'b1;
    endcase
  endfunction

  instr_cond_t                   push;
  logic                          alloc;
  logic        [   NumAwait-1:0] push_known;
  logic        [   NumAwait-1:0] push_outcome;

  // Entry models built from the pushes, the outcome table and the commits
  logic        [CondEntries-1:0] model_used;
  logic        [CondEntries-1:0] model_armed;
  logic        [CondEntries-1:0] model_pauli;
  logic        [CondEntries-1:0] model_issued;
  patch_t                        model_patch   [CondEntries];
  cond_e                         model_code    [CondEntries];
  op_id_t                        model_id      [CondEntries] [NumAwait];
  logic        [   NumAwait-1:0] model_known   [CondEntries];
  logic        [   NumAwait-1:0] model_outcome [CondEntries];
  logic        [   NumAwait-1:0] known_now     [CondEntries];
  logic        [   NumAwait-1:0] outcome_now   [CondEntries];
  logic        [CondEntries-1:0] model_ready;
  logic        [CondEntries-1:0] arm_hit;
  logic                          port_transfer;

  assign push = instr_cond_t'(push_instr);
  assign alloc = push_valid && push_accept && push.opcode == OpCond;
  assign port_transfer = iss_tvalid && iss_tready;

  // Read the awaited outcomes at push
  always_comb begin
    logic [NumAwait-1:0] awaits;
    awaits = awaited(push.code);
    for (int a = 0; a < NumAwait; a++) begin
      push_known[a]   = !awaits[a] || !otab_row[a].in_flight;
      push_outcome[a] = awaits[a] && otab_row[a].outcome;
    end
  end

  // Take commits and find the entries ready for the port
  always_comb begin
    arm_hit = '0;
    for (int p = 0; p < NumPatches; p++) begin
      if (arm_valid[p]) begin
        arm_hit[arm_idx[p]] = 1'b1;
      end
    end
    for (int e = 0; e < CondEntries; e++) begin
      for (int a = 0; a < NumAwait; a++) begin
        known_now[e][a]   = model_known[e][a];
        outcome_now[e][a] = model_outcome[e][a];
        if (!model_known[e][a] && commit_valid && commit_data.op_id == model_id[e][a]) begin
          known_now[e][a]   = 1'b1;
          outcome_now[e][a] = commit_data.outcome;
        end
      end
      model_ready[e] = model_used[e] && model_armed[e] && (&known_now[e]) && !model_pauli[e] &&
          condition_holds(model_code[e], outcome_now[e]);
    end
  end

  // Step the entry models
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_used   <= '0;
      model_armed  <= '0;
      model_issued <= '0;
    end else begin
      for (int e = 0; e < CondEntries; e++) begin
        if (alloc && push_idx == cond_idx_t'(e)) begin
          model_used[e]    <= 1'b1;
          model_armed[e]   <= 1'b0;
          model_issued[e]  <= 1'b0;
          model_pauli[e]   <= push.is_pauli;
          model_patch[e]   <= push.patch_a;
          model_code[e]    <= push.code;
          model_id[e][0]   <= push.id0;
          model_id[e][1]   <= push.id1;
          model_known[e]   <= push_known;
          model_outcome[e] <= push_outcome;
        end else begin
          model_known[e]   <= known_now[e];
          model_outcome[e] <= outcome_now[e];
          if (free_now[e]) begin
            model_used[e] <= 1'b0;
          end
          if (arm_hit[e]) begin
            model_armed[e] <= 1'b1;
          end
          if (port_transfer && beat_idx == cond_idx_t'(e)) begin
            model_issued[e] <= 1'b1;
          end
        end
      end
    end
  end

  // Count each entry's cycles with iss_tready high while it waits, and the
  // older entries that waited at any time in that window
  logic      [CondEntries-1:0] waiting;
  logic      [CondEntries-1:0] waiting_q;
  cond_vec_t                   ahead_set [CondEntries];
  cond_vec_t                   ahead_now [CondEntries];
  count_t                      rank      [CondEntries];
  count_t                      age       [CondEntries];
  count_t                      age_now   [CondEntries];

  always_comb begin
    for (int e = 0; e < CondEntries; e++) begin
      cond_vec_t ahead;
      for (int j = 0; j < CondEntries; j++) begin
        ahead[j] = want_issue[j] && valid[j] && older[j][e];
      end
      waiting[e]   = model_ready[e] && !(beat_valid && beat_idx == cond_idx_t'(e));
      ahead_now[e] = (waiting_q[e] ? ahead_set[e] : '0) | ahead;
      rank[e]      = count_t'($countones(ahead_now[e]));
      age_now[e]   = waiting_q[e] ? age[e] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      for (int e = 0; e < CondEntries; e++) begin
        ahead_set[e] <= '0;
        age[e]       <= '0;
      end
    end else begin
      waiting_q <= waiting;
      for (int e = 0; e < CondEntries; e++) begin
        ahead_set[e] <= ahead_now[e];
        age[e]       <= age_now[e] + count_t'(iss_tready);
      end
    end
  end

  for (genvar e = 0; e < CondEntries; e++) begin : g_twin
    // Wait for the port only when armed, decided, taken and not a Pauli
    a_ready_as_specified :
    assert property (@(posedge clk) disable iff (!rst_n)
        want_issue[e] == (model_ready[e] && !in_port[e]))
    else
      $error(
          "ffwd: entry %0d waits for the port %b, expected %b",
          e,
          want_issue[e],
          model_ready[e] && !in_port[e]
      );

    // Issue each pushed conditional at most once
    a_issue_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_transfer && beat_idx == cond_idx_t'(e) |-> !model_issued[e])
    else $error("ffwd: entry %0d issued twice", e);

    // Present a waiting conditional within its rank in ready cycles
    a_issue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waiting[e] |-> age_now[e] <= rank[e])
    else
      $error(
          "ffwd: entry %0d waited %0d ready cycles behind %0d older entries", e, age_now[e], rank[e]
      );
  end

  // Cover points of the test plan

  // A conditional pushed from 2 cycles before to 2 cycles after the commit of
  // an ID that it awaits. The commit edge ends the cycle before the broadcast.
  localparam int unsigned PushHistory = 3;

  logic   push_q   [PushHistory];
  op_id_t push_id_q[PushHistory] [NumAwait];
  logic   commit_q;
  op_id_t commit_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      for (int k = 0; k < PushHistory; k++) begin
        push_q[k] <= 1'b0;
      end
    end else begin
      commit_q  <= commit_valid;
      push_q[0] <= alloc;
      for (int k = 1; k < PushHistory; k++) begin
        push_q[k] <= push_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    commit_id_q <= commit_data.op_id;
    push_id_q[0][0] <= push.id0;
    push_id_q[0][1] <= push.id1;
    for (int k = 1; k < PushHistory; k++) begin
      push_id_q[k] <= push_id_q[k-1];
    end
  end

  for (genvar k = 0; k < PushHistory; k++) begin : g_push_before
    c_push_before_commit :
    cover property (@(posedge clk) disable iff (!rst_n)
        commit_valid && push_q[k]
        && (push_id_q[k][0] == commit_data.op_id || push_id_q[k][1] == commit_data.op_id));
  end

  c_push_after_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && alloc && (push.id0 == commit_data.op_id || push.id1 == commit_data.op_id));

  c_push_two_after_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_q && alloc && (push.id0 == commit_id_q || push.id1 == commit_id_q));

  // Arming and deciding
  logic   [CondEntries-1:0] decided_by_commit;
  logic   [CondEntries-1:0] not_taken_release;
  xform_t                   push_xform         [CondEntries];
  logic   [ NumPatches-1:0] armed_after_change;

  always_comb begin
    for (int e = 0; e < CondEntries; e++) begin
      decided_by_commit[e] = model_used[e] && model_armed[e] && !(&model_known[e])
          && (&known_now[e]);
      not_taken_release[e] = model_used[e] && (model_armed[e] || arm_hit[e]) && (&known_now[e])
          && !model_pauli[e] && !condition_holds(model_code[e], outcome_now[e]);
    end
    for (int p = 0; p < NumPatches; p++) begin
      armed_after_change[p] = arm_valid[p] && !model_pauli[arm_idx[p]]
          && push_xform[arm_idx[p]] != xform[p];
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      push_xform[push_idx] <= xform[push.patch_a];
    end
  end

  // Release a patch in the cycle of the commit that decides its armed
  // conditional not taken
  logic [NumPatches-1:0] commit_release;

  always_comb begin
    commit_release = '0;
    for (int e = 0; e < CondEntries; e++) begin
      if (decided_by_commit[e] && !model_pauli[e] && !condition_holds(
              model_code[e], outcome_now[e]
          )) begin
        commit_release[model_patch[e]] = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (commit_release & ~release_patch) == '0)
  else $error("ffwd: patch not released in the cycle of its not-taken commit, %b", commit_release);

  c_cond_decided_by_commit :
  cover property (@(posedge clk) disable iff (!rst_n) decided_by_commit != '0);

  c_cond_not_taken_release :
  cover property (@(posedge clk) disable iff (!rst_n) not_taken_release != '0);

  c_cond_armed_after_transform_change :
  cover property (@(posedge clk) disable iff (!rst_n) armed_after_change != '0);

  c_issue_s :
  cover property (@(posedge clk) disable iff (!rst_n) port_transfer && iss_tdata[7:4] == GateS);

  c_issue_s_dagger :
  cover property (@(posedge clk) disable iff (!rst_n) port_transfer && iss_tdata[7:4] == GateSdg);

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
    .beat_idx     (beat_idx_q),
    .beat_valid   (beat_valid_q),
    .push_instr   (cond.push_instr),
    .otab_row     (otab.row),
    .commit_valid (commit_bus.valid),
    .commit_data  (commit_bus.data),
    .in_port      (in_port_q),
    .free_now     (free_now),
    .xform        (frame.xform)
);
