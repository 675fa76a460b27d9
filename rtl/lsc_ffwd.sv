// Feed-forward conditionals

module lsc_ffwd
  import lsc_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           lsc_cond_if.ffwd          cond,
           lsc_otab_if.client        otab,
           lsc_commit_if.dst         commit_bus,
           lsc_frame_if.ffwd         frame,
    output logic                     iss_tvalid,
    input  logic                     iss_tready,
    output logic              [31:0] iss_tdata
);

  localparam int unsigned NumAwait = 2;
  localparam int unsigned NumOutcomes = 2;
  localparam int unsigned LevelW = CondW + 1;

  typedef logic [CondEntries-1:0] cond_vec_t;

  // Outcome of one awaited operation
  typedef struct packed {
    logic known;
    logic outcome;
    logic unreliable;
  } await_t;

  // Conditional fields
  typedef struct packed {
    patch_t patch;
    logic   is_pauli;
    gate_t  gate;
    tag_t   tag;
    cond_e  code;
    op_id_t id0;
    op_id_t id1;
  } cond_entry_t;

  // Issue beat
  typedef struct packed {
    logic [30-IssueUnreliableBit:0] zero_high;
    logic                           unreliable;
    tag_t                           tag;
    gate_t                          gate;
    logic                           zero_low;
    patch_t                         patch;
  } issue_beat_t;

  // Awaited outcomes of a condition
  function automatic logic [NumAwait-1:0] cond_awaits(cond_e code);
    case (code)
      CondIfOne, CondIfZero: return 2'b01;
      CondIfXor, CondIfXnor, CondIfAnd, CondIfOr: return 2'b11;
      default: return 2'b00;
    endcase
  endfunction

  // Condition over the two outcomes
  function automatic logic cond_taken(cond_e code, logic o0, logic o1);
    case (code)
      CondIfOne: return o0;
      CondIfZero: return !o0;
      CondIfXor: return o0 ^ o1;
      CondIfXnor: return !(o0 ^ o1);
      CondIfAnd: return o0 & o1;
      CondIfOr: return o0 | o1;
      CondAlways: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Oldest requester by the age matrix
  function automatic cond_vec_t pick_oldest(cond_vec_t request, cond_vec_t older[CondEntries]);
    cond_vec_t grant;
    for (int e = 0; e < CondEntries; e++) begin
      logic blocked;
      blocked = 1'b0;
      for (int j = 0; j < CondEntries; j++) begin
        blocked |= request[j] & older[j][e];
      end
      grant[e] = request[e] & !blocked;
    end
    return grant;
  endfunction

  cond_vec_t                     valid_q;
  cond_vec_t                     armed_q;
  cond_vec_t                     in_port_q;
  cond_vec_t                     older_q        [CondEntries];
  cond_entry_t                   entry_q        [CondEntries];
  await_t                        await_q        [CondEntries] [NumAwait];
  xform_t                        xform_q        [CondEntries];

  instr_cond_t                   push;
  cond_vec_t                     free_vec;
  cond_idx_t                     free_idx;
  logic                          full;
  await_t                        push_await     [   NumAwait];
  logic                          push_unknown   [   NumAwait];
  logic                          alloc;

  await_t                        await_now      [CondEntries] [NumAwait];
  cond_vec_t                     arm_now;
  cond_vec_t                     decided;
  cond_vec_t                     taken;
  cond_vec_t                     want_issue;
  cond_vec_t                     want_pauli;
  cond_vec_t                     drop;
  cond_vec_t                     grant_issue;
  cond_vec_t                     grant_pauli;

  logic                          port_load;
  logic                          port_transfer;
  issue_beat_t                   beat_q;
  cond_idx_t                     beat_idx_q;
  logic                          beat_valid_q;
  logic                          pauli_valid_q;
  frame_upd_t                    pauli_upd_q;
  issue_beat_t                   issue_next;
  frame_upd_t                    pauli_next;
  cond_idx_t                     issue_idx;

  cond_vec_t                     free_now;
  cond_vec_t                     valid_d;
  logic        [ NumPatches-1:0] release_d;
  logic        [ NumPatches-1:0] release_q;
  logic        [ NumPatches-1:0] release_now;

  // Armed entries that the next commit of one ID can decide not taken
  cond_vec_t                     watch_q;
  op_id_t                        watch_id_q     [CondEntries];
  logic        [NumOutcomes-1:0] watch_drop_q   [CondEntries];
  cond_vec_t                     watch_next;
  op_id_t                        watch_id_next  [CondEntries];
  logic        [NumOutcomes-1:0] watch_drop_next[CondEntries];
  logic        [     LevelW-1:0] level_q;

  // Decode the pushed conditional
  assign push = instr_cond_t'(cond.push_instr);
  assign otab.id[0] = push.id0;
  assign otab.id[1] = push.id1;
  assign otab.set_valid = 1'b0;
  assign otab.set_id = '0;

  // Find the entry that a push would take
  always_comb begin
    free_vec = ~valid_q;
    free_idx = '0;
    for (int e = CondEntries - 1; e >= 0; e--) begin
      if (free_vec[e]) begin
        free_idx = cond_idx_t'(e);
      end
    end
  end

  assign full = &valid_q;

  // Look up awaited outcomes. The table takes a commit at its commit edge, so
  // it already holds the outcome that the broadcast carries in this cycle.
  always_comb begin
    logic [NumAwait-1:0] awaits;
    awaits = cond_awaits(push.code);
    for (int a = 0; a < NumAwait; a++) begin
      push_unknown[a] = 1'b0;
      if (!awaits[a]) begin
        push_await[a] = '{known: 1'b1, outcome: 1'b0, unreliable: 1'b0};
      end else if (otab.row[a].in_flight) begin
        push_await[a] = '{known: 1'b0, outcome: 1'b0, unreliable: 1'b0};
      end else begin
        push_await[a] = '{
            known: 1'b1,
            outcome: otab.row[a].outcome,
            unreliable: otab.row[a].unreliable
        };
        push_unknown[a] = !otab.row[a].committed;
      end
    end
  end

  // Answer the push
  always_comb begin
    cond.push_ok = 1'b1;
    cond.push_reason = RefuseNone;
    if (push.opcode == OpCond) begin
      if (full) begin
        cond.push_ok = 1'b0;
        cond.push_reason = RefuseCondFull;
      end else if (push_unknown[0] || push_unknown[1]) begin
        cond.push_ok = 1'b0;
        cond.push_reason = RefuseIdUnknown;
      end
    end
  end

  assign cond.push_idx = free_idx;
  assign alloc = cond.push_valid && cond.push_accept && push.opcode == OpCond && !full;

  // Merge in a commit of this cycle and evaluate every entry
  always_comb begin
    for (int e = 0; e < CondEntries; e++) begin
      op_id_t ids[NumAwait];
      ids[0] = entry_q[e].id0;
      ids[1] = entry_q[e].id1;
      for (int a = 0; a < NumAwait; a++) begin
        await_now[e][a] = await_q[e][a];
        if (!await_q[e][a].known && commit_bus.valid && commit_bus.data.op_id == ids[a]) begin
          await_now[e][a] = '{
              known: 1'b1,
              outcome: commit_bus.data.outcome,
              unreliable: commit_bus.data.unreliable
          };
        end
      end
      decided[e] = await_now[e][0].known && await_now[e][1].known;
      taken[e]   = cond_taken(entry_q[e].code, await_now[e][0].outcome, await_now[e][1].outcome);
    end
  end

  // Collect the entries armed in this cycle
  always_comb begin
    arm_now = '0;
    for (int p = 0; p < NumPatches; p++) begin
      if (cond.arm_valid[p]) begin
        arm_now[cond.arm_idx[p]] = 1'b1;
      end
    end
  end

  // Drop a not-taken entry in its arming cycle, so that its patch is released
  // in the next. Issues and frame updates wait for the armed register.
  always_comb begin
    for (int e = 0; e < CondEntries; e++) begin
      logic ready;
      ready = valid_q[e] && armed_q[e] && decided[e];
      want_issue[e] = ready && taken[e] && !entry_q[e].is_pauli && !in_port_q[e];
      want_pauli[e] = ready && taken[e] && entry_q[e].is_pauli;
      drop[e] = valid_q[e] && (armed_q[e] || arm_now[e]) && decided[e] && !taken[e];
    end
  end

  assign grant_issue = pick_oldest(want_issue, older_q);
  assign grant_pauli = pick_oldest(want_pauli, older_q);

  // Select the granted fields
  always_comb begin
    issue_next = '0;
    pauli_next = '0;
    issue_idx  = '0;
    for (int e = 0; e < CondEntries; e++) begin
      if (grant_issue[e]) begin
        issue_next.patch = entry_q[e].patch;
        issue_next.gate = entry_q[e].gate;
        issue_next.tag = entry_q[e].tag;
        issue_next.unreliable = await_now[e][0].unreliable || await_now[e][1].unreliable;
        issue_idx = cond_idx_t'(e);
      end
      if (grant_pauli[e]) begin
        pauli_next.patch = entry_q[e].patch;
        pauli_next.pauli = entry_q[e].gate[1:0];
        pauli_next.xform = xform_q[e];
      end
    end
  end

  // Drop the issue port in the first reset cycle too, before its register clears
  assign iss_tvalid = beat_valid_q && rst_n;
  assign port_load = !beat_valid_q || iss_tready;
  assign port_transfer = iss_tvalid && iss_tready;

  // Load the issue register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      beat_idx_q <= '0;
    end else if (port_load) begin
      beat_valid_q <= |grant_issue;
      beat_q <= issue_next;
      beat_idx_q <= issue_idx;
    end
  end

  assign iss_tdata = beat_q;
  assign frame.s_valid = port_transfer && (beat_q.gate == GateS || beat_q.gate == GateSdg);
  assign frame.s_patch = beat_q.patch;

  // Frame update register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pauli_valid_q <= 1'b0;
      pauli_upd_q   <= '0;
    end else begin
      pauli_valid_q <= |grant_pauli;
      pauli_upd_q   <= pauli_next;
    end
  end

  assign frame.cond_valid = pauli_valid_q;
  assign frame.cond_upd   = pauli_upd_q;

  // Entries that leave at this edge
  always_comb begin
    free_now = drop | grant_pauli;
    if (port_transfer) begin
      free_now[beat_idx_q] = 1'b1;
    end
    valid_d = valid_q & ~free_now;
    if (alloc) begin
      valid_d[free_idx] = 1'b1;
    end
  end

  // Find what the next commit can decide. Only an entry with one awaited ID
  // left, or two equal ones, can be decided by a single commit.
  always_comb begin
    for (int e = 0; e < CondEntries; e++) begin
      logic left0;
      logic left1;
      left0 = !await_now[e][0].known;
      left1 = !await_now[e][1].known;
      watch_next[e] = valid_d[e] && (armed_q[e] || arm_now[e]) && !entry_q[e].is_pauli &&
          (left0 || left1) && (!(left0 && left1) || entry_q[e].id0 == entry_q[e].id1);
      watch_id_next[e] = left0 ? entry_q[e].id0 : entry_q[e].id1;
      for (int v = 0; v < NumOutcomes; v++) begin
        logic o0;
        logic o1;
        o0 = left0 ? 1'(v) : await_now[e][0].outcome;
        o1 = left1 ? 1'(v) : await_now[e][1].outcome;
        watch_drop_next[e][v] = !cond_taken(entry_q[e].code, o0, o1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= '0;
    end else begin
      watch_q <= watch_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < CondEntries; e++) begin
      watch_id_q[e]   <= watch_id_next[e];
      watch_drop_q[e] <= watch_drop_next[e];
    end
  end

  // Release a patch in the cycle of the commit that decides its armed
  // conditional not taken. This matches the drop of that cycle, but is taken
  // from registered terms to keep the commit bus off the grant path.
  always_comb begin
    release_now = '0;
    for (int e = 0; e < CondEntries; e++) begin
      if (watch_q[e] && commit_bus.valid && commit_bus.data.op_id == watch_id_q[e] &&
          watch_drop_q[e][commit_bus.data.outcome]) begin
        release_now[entry_q[e].patch] = 1'b1;
      end
    end
  end

  // Release the others a cycle later: an entry dropped as it arms, and an
  // issued one
  always_comb begin
    release_d = '0;
    for (int e = 0; e < CondEntries; e++) begin
      if (drop[e] && !armed_q[e] && !entry_q[e].is_pauli) begin
        release_d[entry_q[e].patch] = 1'b1;
      end
    end
    if (port_transfer) begin
      release_d[beat_q.patch] = 1'b1;
    end
  end

  // Entry control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      armed_q   <= '0;
      in_port_q <= '0;
      release_q <= '0;
      level_q   <= '0;
      for (int e = 0; e < CondEntries; e++) begin
        older_q[e] <= '0;
        for (int a = 0; a < NumAwait; a++) begin
          await_q[e][a] <= '0;
        end
      end
    end else begin
      valid_q   <= valid_d;
      release_q <= release_d;
      level_q   <= LevelW'($countones(valid_d));

      // Capture commits for the waiting entries
      for (int e = 0; e < CondEntries; e++) begin
        for (int a = 0; a < NumAwait; a++) begin
          await_q[e][a] <= await_now[e][a];
        end
      end

      // Arm
      armed_q <= armed_q | arm_now;

      // Mark the entry held in the issue register
      if (port_load && |grant_issue) begin
        in_port_q[issue_idx] <= 1'b1;
      end

      // Clear the state of freed entries
      for (int e = 0; e < CondEntries; e++) begin
        if (free_now[e]) begin
          armed_q[e]   <= 1'b0;
          in_port_q[e] <= 1'b0;
        end
      end

      // Allocate, younger than every entry in use
      if (alloc) begin
        armed_q[free_idx]   <= 1'b0;
        in_port_q[free_idx] <= 1'b0;
        older_q[free_idx]   <= '0;
        for (int e = 0; e < CondEntries; e++) begin
          if (cond_idx_t'(e) != free_idx) begin
            older_q[e][free_idx] <= 1'b1;
          end
        end
        for (int a = 0; a < NumAwait; a++) begin
          await_q[free_idx][a] <= push_await[a];
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk) begin
    if (alloc) begin
      entry_q[free_idx] <= '{
          patch: push.patch_a,
          is_pauli: push.is_pauli,
          gate: push.gate,
          tag: push.tag,
          code: push.code,
          id0: push.id0,
          id1: push.id1
      };
    end
    for (int p = 0; p < NumPatches; p++) begin
      if (cond.arm_valid[p]) begin
        xform_q[cond.arm_idx[p]] <= frame.xform[p];
      end
    end
  end

  assign cond.release_patch = release_q | release_now;
  assign cond.level = level_q;

  // Fields that a conditional does not use
  logic unused;
  assign unused = ^{push.pad_b, push.pad_ctx, push.pad};

endmodule
