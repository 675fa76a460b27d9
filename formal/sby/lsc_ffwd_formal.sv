// Feed-forward unit proof harness

module lsc_ffwd_formal
  import lsc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input instr_t                     push_instr,
    input logic                       push_accept,
    input logic      [NumPatches-1:0] arm_valid,
    input cond_idx_t [NumPatches-1:0] arm_idx,
    input otab_row_t [           1:0] otab_row,
    input logic                       commit_valid,
    input commit_t                    commit_data,
    input xform_t    [NumPatches-1:0] xform,
    input logic                       iss_tready,
    input cond_idx_t                  watch,
    input cond_idx_t                  first,
    input cond_idx_t                  second
);

  localparam int unsigned CountW = CondW + 2;

  typedef logic [CondEntries-1:0] cond_vec_t;
  typedef logic [CountW-1:0] count_t;

  // Unit under proof
  lsc_cond_if cond ();
  lsc_otab_if #(.Ports(2)) otab ();
  lsc_commit_if commit_bus ();
  lsc_frame_if frame ();
  logic        iss_tvalid;
  logic [31:0] iss_tdata;

  lsc_ffwd u_ffwd (
      .clk       (clk),
      .rst_n     (rst_n),
      .cond      (cond),
      .otab      (otab),
      .commit_bus(commit_bus),
      .frame     (frame),
      .iss_tvalid(iss_tvalid),
      .iss_tready(iss_tready),
      .iss_tdata (iss_tdata)
  );

  // Drive the unit's inputs
  assign cond.push_valid  = push_valid;
  assign cond.push_instr  = push_instr;
  assign cond.push_accept = push_accept;
  assign cond.arm_valid   = arm_valid;
  for (genvar p = 0; p < NumPatches; p++) begin : g_patch
    assign cond.arm_idx[p] = arm_idx[p];
    assign frame.xform[p]  = xform[p];
  end

  assign otab.row[0] = otab_row[0];
  assign otab.row[1] = otab_row[1];

  assign commit_bus.valid = commit_valid;
  assign commit_bus.data = commit_data;
  assign commit_bus.upd_valid = 1'b0;
  assign commit_bus.upd = '0;

  assign frame.fx = '0;
  assign frame.fz = '0;
  assign frame.h_start = '0;

  // Short names for the unit's state
  cond_vec_t valid;
  cond_vec_t armed;
  cond_vec_t in_port;
  cond_vec_t want_issue;
  cond_vec_t grant_issue;
  cond_vec_t free_now;
  logic      beat_valid;
  cond_idx_t beat_idx;
  logic      port_load;
  logic      port_transfer;
  cond_idx_t push_idx;
  logic      alloc;

  assign valid = u_ffwd.valid_q;
  assign armed = u_ffwd.armed_q;
  assign in_port = u_ffwd.in_port_q;
  assign want_issue = u_ffwd.want_issue;
  assign grant_issue = u_ffwd.grant_issue;
  assign free_now = u_ffwd.free_now;
  assign beat_valid = u_ffwd.beat_valid_q;
  assign beat_idx = u_ffwd.beat_idx_q;
  assign port_load = u_ffwd.port_load;
  assign port_transfer = iss_tvalid && iss_tready;
  assign push_idx = cond.push_idx;

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    m_start_in_reset : assume (!first_cycle || !rst_n);
  end

  // Accept only answered conditionals with a valid condition code
  instr_cond_t push;

  assign push  = instr_cond_t'(push_instr);
  assign alloc = push_valid && push_accept && (push.opcode == OpCond);

  always_comb begin
    m_push_rules :
    assume (!push_accept || (push_valid && cond.push_ok && (push.opcode != OpCond
        || push.code != cond_e'(3'd7))));
  end

  // Arm in-use entries once, each from its own patch
  logic [NumPatches-1:0] arm_ok;

  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      arm_ok[p] = !arm_valid[p] || (valid[arm_idx[p]] && !armed[arm_idx[p]]
          && (u_ffwd.entry_q[arm_idx[p]].patch == patch_t'(p)));
    end
  end

  always_comb begin
    m_arm_rules : assume (!rst_n || arm_ok == '1);
  end

  // Show a commit in the outcome table by the cycle of its broadcast, as the
  // commit unit updates the table at the commit edge
  logic [1:0] table_ok;

  always_comb begin
    op_id_t read_id[2];
    read_id[0] = push.id0;
    read_id[1] = push.id1;
    for (int a = 0; a < 2; a++) begin
      table_ok[a] = !commit_valid || (commit_data.op_id != read_id[a])
          || (!otab_row[a].in_flight && otab_row[a].committed
          && (otab_row[a].outcome == commit_data.outcome)
          && (otab_row[a].unreliable == commit_data.unreliable));
    end
  end

  always_comb begin
    m_table_ahead : assume (table_ok == '1);
  end

  // Watch one entry and one pair of entries, any indices but the same in every cycle
  cond_idx_t watch_q;
  cond_idx_t first_q;
  cond_idx_t second_q;

  always_ff @(posedge clk) begin
    watch_q  <= watch;
    first_q  <= first;
    second_q <= second;
  end

  always_comb begin
    m_watch_fixed :
    assume (first_cycle || ((watch == watch_q) && (first == first_q) && (second == second_q)));
  end

  // Push order of the watched pair
  logic first_older;

  always_ff @(posedge clk) begin
    if (alloc && (push_idx == second)) begin
      first_older <= valid[first] && !free_now[first];
    end else if (alloc && (push_idx == first)) begin
      first_older <= 1'b0;
    end
  end

  // Entries older than each entry, by the age matrix
  cond_vec_t older_than[CondEntries];

  always_comb begin
    for (int e = 0; e < CondEntries; e++) begin
      for (int j = 0; j < CondEntries; j++) begin
        older_than[e][j] = valid[j] && u_ffwd.older_q[j][e];
      end
    end
  end

  // Awaited outcomes as the outcome table and commits give them
  function automatic logic [1:0] awaited(cond_e code);
    case (code)
      CondIfOne, CondIfZero: return 2'b01;
      CondAlways: return 2'b00;
      default: return 2'b11;
    endcase
  endfunction

  function automatic logic condition_holds(cond_e code, logic [1:0] outcome);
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

  // Model of the watched entry
  logic         w_used;
  logic         w_armed;
  logic         w_pauli;
  logic         w_issued;
  cond_e        w_code;
  op_id_t       w_id          [2];
  logic   [1:0] w_known;
  logic   [1:0] w_outcome;
  logic   [1:0] w_known_now;
  logic   [1:0] w_outcome_now;
  logic   [1:0] push_known;
  logic   [1:0] push_outcome;
  logic         w_push;
  logic         w_ready;

  assign w_push = alloc && (push_idx == watch);

  always_comb begin
    op_id_t push_id[2];
    logic [1:0] push_awaits;
    push_id[0]  = push.id0;
    push_id[1]  = push.id1;
    push_awaits = awaited(push.code);
    for (int a = 0; a < 2; a++) begin
      w_known_now[a]   = w_known[a];
      w_outcome_now[a] = w_outcome[a];
      if (!w_known[a] && commit_valid && (commit_data.op_id == w_id[a])) begin
        w_known_now[a]   = 1'b1;
        w_outcome_now[a] = commit_data.outcome;
      end
      push_known[a]   = 1'b1;
      push_outcome[a] = 1'b0;
      if (push_awaits[a]) begin
        if (otab_row[a].in_flight) begin
          push_known[a] = 1'b0;
        end else begin
          push_outcome[a] = otab_row[a].outcome;
        end
      end
    end
  end

  assign w_ready = w_used && w_armed && (&w_known_now) && !w_pauli && condition_holds(
      w_code, w_outcome_now
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_used   <= 1'b0;
      w_armed  <= 1'b0;
      w_issued <= 1'b0;
    end else if (w_push) begin
      w_used    <= 1'b1;
      w_armed   <= 1'b0;
      w_issued  <= 1'b0;
      w_pauli   <= push.is_pauli;
      w_code    <= push.code;
      w_id[0]   <= push.id0;
      w_id[1]   <= push.id1;
      w_known   <= push_known;
      w_outcome <= push_outcome;
    end else begin
      w_known   <= w_known_now;
      w_outcome <= w_outcome_now;
      if (free_now[watch]) begin
        w_used <= 1'b0;
      end
      for (int p = 0; p < NumPatches; p++) begin
        if (arm_valid[p] && (arm_idx[p] == watch)) begin
          w_armed <= 1'b1;
        end
      end
      if (port_transfer && (beat_idx == watch)) begin
        w_issued <= 1'b1;
      end
    end
  end

  // Rank the watched entry while it waits, and count its cycles with iss_tready
  // high. The rank counts every older entry that waited at any time in that
  // window, because a commit that decides an older entry later goes first.
  logic      w_pending;
  logic      pending_q;
  cond_vec_t ahead_vec;
  cond_vec_t ahead_set;
  cond_vec_t ahead_now;
  count_t    rank;
  count_t    age;
  count_t    age_now;

  assign w_pending = w_ready && !(beat_valid && (beat_idx == watch));
  assign ahead_vec = want_issue & older_than[watch];
  assign ahead_now = (pending_q ? ahead_set : '0) | ahead_vec;
  assign rank = count_t'($countones(ahead_now));
  assign age_now = pending_q ? age : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      ahead_set <= '0;
      age       <= '0;
    end else begin
      pending_q <= w_pending;
      ahead_set <= ahead_now;
      age       <= age_now + count_t'(iss_tready);
    end
  end

  // The invariants below tie the unit's registers to the models, so that every
  // property is inductive in one step.

  // Keep the port register, the in-port marks and the entry flags in step
  logic port_agrees;
  logic flags_agree;

  always_comb begin
    port_agrees = (in_port == (beat_valid ? cond_vec_t'(1) << beat_idx : '0))
        && (!beat_valid || valid[beat_idx]);
    for (int e = 0; e < CondEntries; e++) begin
      if (in_port[e]) begin
        port_agrees &= armed[e] && u_ffwd.decided[e] && u_ffwd.taken[e]
            && !u_ffwd.entry_q[e].is_pauli;
      end
    end
  end
  assign flags_agree = (armed & ~valid) == '0;

  always_comb begin
    l_port_register : assert (!rst_n || port_agrees);
  end

  always_comb begin
    l_entry_flags : assert (!rst_n || flags_agree);
  end

  // Order the entries in use strictly and totally
  logic order_total;
  logic order_transitive;

  always_comb begin
    order_total = 1'b1;
    order_transitive = 1'b1;
    for (int i = 0; i < CondEntries; i++) begin
      if (valid[i] && u_ffwd.older_q[i][i]) begin
        order_total = 1'b0;
      end
      for (int j = 0; j < CondEntries; j++) begin
        if ((i != j) && valid[i] && valid[j] && (u_ffwd.older_q[i][j] == u_ffwd.older_q[j][i])) begin
          order_total = 1'b0;
        end
        if (older_than[i][j] && ((older_than[j] & ~older_than[i]) != '0)) begin
          order_transitive = 1'b0;
        end
      end
    end
  end

  always_comb begin
    l_order_total : assert (!rst_n || order_total);
  end

  always_comb begin
    l_order_transitive : assert (!rst_n || order_transitive);
  end

  // Relate the watched entry to its model
  logic watch_agrees;

  always_comb begin
    watch_agrees = (valid[watch] == w_used) && (!w_issued || !w_used);
    if (w_used) begin
      watch_agrees &= (armed[watch] == w_armed)
          && (u_ffwd.entry_q[watch].is_pauli == w_pauli)
          && (u_ffwd.entry_q[watch].code == w_code) && (w_code != cond_e'(3'd7))
          && (u_ffwd.entry_q[watch].id0 == w_id[0])
          && (u_ffwd.entry_q[watch].id1 == w_id[1]);
      for (int a = 0; a < 2; a++) begin
        watch_agrees &= (u_ffwd.await_q[watch][a].known == w_known[a])
            && (!w_known[a] || (u_ffwd.await_q[watch][a].outcome == w_outcome[a]));
      end
    end
  end

  always_comb begin
    l_watch_model : assert (!rst_n || watch_agrees);
  end

  // Count an older entry once, as waiting or as loaded
  always_comb begin
    l_ahead_counted :
    assert (!rst_n || !w_pending || (age_now + count_t'($countones(ahead_vec)) <= rank));
  end

  always_comb begin
    l_ahead_left_by_port :
    assert (!rst_n || !w_pending || (ahead_now & older_than[watch] & ~ahead_vec & ~in_port) == '0);
  end

  // Keep the age matrix in push order
  always_comb begin
    a_age_matches_push_order :
    assert (!rst_n || !valid[first] || !valid[second] || (first == second)
        || (u_ffwd.older_q[first][second] == first_older));
  end

  // Load the oldest waiting conditional
  always_comb begin
    a_issue_oldest_first :
    assert (!rst_n || (first == second)
        || !(port_load && grant_issue[second] && want_issue[first] && first_older));
  end

  // Wait for the port only when armed, decided, taken and not a Pauli
  always_comb begin
    a_ready_as_specified : assert (!rst_n || (want_issue[watch] == (w_ready && !in_port[watch])));
  end

  // Issue each pushed conditional at most once
  always_comb begin
    a_issue_once : assert (!rst_n || !(port_transfer && (beat_idx == watch) && w_issued));
  end

  // Present a waiting conditional within its rank in ready cycles
  always_comb begin
    a_issue_bound : assert (!rst_n || !w_pending || (age_now <= rank));
  end

  // Reach the cases that the proofs cover
  always_comb begin
    c_issue_watched : cover (rst_n && port_transfer && (beat_idx == watch));
  end

  always_comb begin
    c_full_wait_behind_two :
    cover (rst_n && w_pending && (rank == count_t'(2)) && (age_now == count_t'(2)) && iss_tready);
  end

  always_comb begin
    c_pair_in_order :
    cover (rst_n && (first != second) && first_older && port_load && grant_issue[first]
        && want_issue[second]);
  end

endmodule
