// Commit unit proof harness

module lsc_commit_formal
  import lsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input session_t                  session,
    input logic     [    NumCtx-1:0] alloc_valid,
    input entry_t   [    NumCtx-1:0] alloc_entry,
    input op_id_t   [    NumCtx-1:0] alloc_op_id,
    input patch_t   [    NumCtx-1:0] alloc_target,
    input pauli_t   [    NumCtx-1:0] alloc_pauli,
    input logic     [    NumCtx-1:0] par_valid,
    input entry_t   [    NumCtx-1:0] par_entry,
    input logic     [    NumCtx-1:0] par_value,
    input logic     [    NumCtx-1:0] par_erased,
    input round_t   [    NumCtx-1:0] par_round,
    input logic     [    NumCtx-1:0] era_valid,
    input entry_t   [    NumCtx-1:0] era_entry,
    input logic     [    NumCtx-1:0] end_valid,
    input entry_t   [    NumCtx-1:0] end_entry,
    input xform_t   [NumPatches-1:0] xform,
    input op_id_t   [           3:0] otab_id,
    input logic                      set_valid,
    input op_id_t                    set_id,
    input logic                      cor_tvalid,
    input logic     [          31:0] cor_tdata,
    input logic                      retire_valid,
    input op_id_t                    retire_op_id,
    input logic                      retire_entry_valid,
    input entry_t                    retire_entry,
    input round_t                    round,
    input logic                      boundary,
    input timeout_t                  record_timeout,
    input logic                      clear_owed,
    input op_id_t                    watch_id
);

  typedef logic [CommitEntries-1:0] entry_vec_t;

  // Unit under proof
  lsc_cadence_if cadence ();
  lsc_alloc_if alloc ();
  lsc_parity_res_if parity_res ();
  lsc_otab_if otab_push ();
  lsc_otab_if #(.Ports(2)) otab_cond ();
  lsc_otab_if otab_regs ();
  lsc_frame_if frame ();
  lsc_commit_if commit_bus ();
  lsc_event_if events ();
  logic cor_tready;

  lsc_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .session       (session),
      .record_timeout(record_timeout),
      .clear_owed    (clear_owed),
      .cadence       (cadence),
      .alloc         (alloc),
      .parity_res    (parity_res),
      .otab_push     (otab_push),
      .otab_cond     (otab_cond),
      .otab_regs     (otab_regs),
      .frame         (frame),
      .commit_bus    (commit_bus),
      .events        (events),
      .cor_tvalid    (cor_tvalid),
      .cor_tready    (cor_tready),
      .cor_tdata     (cor_tdata)
  );

  // Drive the unit's inputs
  assign cadence.running = 1'b0;
  assign cadence.round = round;
  assign cadence.phase = '0;
  assign cadence.boundary = boundary;
  assign cadence.deadline = 1'b0;
  assign cadence.drain = 1'b0;
  assign cadence.open_round = '0;
  assign cadence.open_valid = 1'b0;
  assign cadence.open_bank = '0;
  assign cadence.prev_bank = '0;
  assign cadence.deadline_phase = '0;

  for (genvar k = 0; k < NumCtx; k++) begin : g_alloc
    assign alloc.valid[k]  = alloc_valid[k];
    assign alloc.entry[k]  = alloc_entry[k];
    assign alloc.op_id[k]  = alloc_op_id[k];
    assign alloc.target[k] = alloc_target[k];
    assign alloc.pauli[k]  = alloc_pauli[k];
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_parity
    assign parity_res.par_valid[c]  = par_valid[c];
    assign parity_res.par_entry[c]  = par_entry[c];
    assign parity_res.par_value[c]  = par_value[c];
    assign parity_res.par_erased[c] = par_erased[c];
    assign parity_res.par_round[c]  = par_round[c];
    assign parity_res.era_valid[c]  = era_valid[c];
    assign parity_res.era_entry[c]  = era_entry[c];
    assign parity_res.end_valid[c]  = end_valid[c];
    assign parity_res.end_entry[c]  = end_entry[c];
  end
  assign parity_res.ctx_done = '0;

  assign alloc.retire_valid = retire_valid;
  assign alloc.retire_op_id = retire_op_id;
  assign alloc.retire_entry_valid = retire_entry_valid;
  assign alloc.retire_entry = retire_entry;

  for (genvar p = 0; p < NumPatches; p++) begin : g_xform
    assign frame.xform[p] = xform[p];
  end
  assign frame.fx = '0;
  assign frame.fz = '0;

  assign otab_push.id[0] = otab_id[0];
  assign otab_cond.id[0] = otab_id[1];
  assign otab_cond.id[1] = otab_id[2];
  assign otab_regs.id[0] = otab_id[3];
  assign otab_push.set_valid = set_valid;
  assign otab_push.set_id = set_id;
  assign otab_cond.set_valid = 1'b0;
  assign otab_cond.set_id = '0;
  assign otab_regs.set_valid = 1'b0;
  assign otab_regs.set_id = '0;

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    m_start_in_reset : assume (!first_cycle || !rst_n);
  end

  // Entries as seen at the ports
  entry_vec_t live;
  op_id_t     live_id    [CommitEntries];
  entry_vec_t got_par;
  entry_vec_t got_end;
  entry_vec_t got_final;

  // Entry of the ID committed in this cycle
  entry_vec_t commit_hit;
  entry_vec_t held;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      commit_hit[e] = commit_bus.valid && live[e] && (live_id[e] == commit_bus.data.op_id);
    end
  end

  assign held = live & ~commit_hit;

  // Retire handshake, and the entry that a retire frees
  localparam int unsigned RetireW = OpIdW + 1 + EntryW;

  logic                     retire_take;
  logic                     retire_wait;
  logic       [RetireW-1:0] retire_fields;
  logic       [RetireW-1:0] retire_fields_q;
  logic                     retire_wait_q;
  logic                     retire_wait_2q;
  logic                     retired_q;
  op_id_t                   retired_id;
  round_t                   request_round_q;
  round_t                   retired_round;
  entry_vec_t               retiring;

  assign retire_take   = retire_valid && alloc.retire_ready;
  assign retire_wait   = retire_valid && !alloc.retire_ready;
  assign retire_fields = {retire_op_id, retire_entry_valid, retire_entry};

  always_comb begin
    retiring = '0;
    if (retire_valid && retire_entry_valid) begin
      retiring[retire_entry] = 1'b1;
    end
  end

  // The round of a retire's request is that of the cycle before its first
  // cycle of retire_valid, kept while it waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wait_q   <= 1'b0;
      retire_wait_2q  <= 1'b0;
      retired_q       <= 1'b0;
      request_round_q <= '0;
    end else begin
      retire_wait_q  <= retire_wait;
      retire_wait_2q <= retire_wait && retire_wait_q;
      retired_q      <= retire_take;
      if (!retire_wait) begin
        request_round_q <= round;
      end
    end
    retire_fields_q <= retire_fields;
    retired_id      <= retire_op_id;
    retired_round   <= request_round_q;
  end

  // Final records of the running session, for held and newly allocated entries
  logic       cor_final;
  op_id_t     cor_id;
  entry_vec_t final_hit;

  assign cor_final = cor_tvalid && cor_tready && cor_tdata[RecFinalBit]
      && (cor_tdata[RecSessionLsb+:SessionW] == session);
  assign cor_id = cor_tdata[RecIdLsb+:OpIdW];

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      final_hit[e] = cor_final && held[e] && (live_id[e] == cor_id);
      for (int k = 0; k < NumCtx; k++) begin
        if (alloc_valid[k] && (alloc_entry[k] == entry_t'(e)) && (alloc_op_id[k] == cor_id)) begin
          final_hit[e] = cor_final;
        end
      end
    end
  end

  // Count the boundaries since each entry's last active round closed. An end
  // report in a phase-0 cycle counts that boundary. An entry with no final
  // record times out at the boundary that brings the count to the timeout.
  timeout_t   waited    [CommitEntries];
  timeout_t   waited_now[CommitEntries];
  entry_vec_t end_now;
  entry_vec_t closed;
  entry_vec_t due;

  always_comb begin
    end_now = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (end_valid[c]) begin
        end_now[end_entry[c]] = 1'b1;
      end
    end
    for (int e = 0; e < CommitEntries; e++) begin
      closed[e] = got_end[e] || end_now[e];
      waited_now[e] = end_now[e] ? '0 : waited[e];
      if (boundary && closed[e] && (waited_now[e] != '1)) begin
        waited_now[e] = waited_now[e] + 1'b1;
      end
      due[e] = boundary && held[e] && closed[e] && !got_final[e]
          && (waited_now[e] >= record_timeout);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < CommitEntries; e++) begin
      waited[e] <= waited_now[e];
    end
  end

  // Track entries from allocation to commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live      <= '0;
      got_par   <= '0;
      got_end   <= '0;
      got_final <= '0;
    end else begin
      live      <= live & ~commit_hit;
      got_final <= got_final | final_hit | due;
      for (int c = 0; c < NumCtx; c++) begin
        if (par_valid[c]) begin
          got_par[par_entry[c]] <= 1'b1;
        end
        if (end_valid[c]) begin
          got_end[end_entry[c]] <= 1'b1;
        end
      end
      for (int k = 0; k < NumCtx; k++) begin
        if (alloc_valid[k]) begin
          live[alloc_entry[k]]      <= 1'b1;
          got_par[alloc_entry[k]]   <= 1'b0;
          got_end[alloc_entry[k]]   <= 1'b0;
          got_final[alloc_entry[k]] <= final_hit[alloc_entry[k]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumCtx; k++) begin
      if (alloc_valid[k]) begin
        live_id[alloc_entry[k]] <= alloc_op_id[k];
      end
    end
  end

  // Allocate free entries under IDs that are not in flight
  logic [NumCtx-1:0] alloc_ok;

  always_comb begin
    for (int k = 0; k < NumCtx; k++) begin
      alloc_ok[k] = !held[alloc_entry[k]];
      for (int e = 0; e < CommitEntries; e++) begin
        if (live[e] && (live_id[e] == alloc_op_id[k])) begin
          alloc_ok[k] = 1'b0;
        end
      end
      for (int j = 0; j < k; j++) begin
        if (alloc_valid[j] && ((alloc_entry[j] == alloc_entry[k])
            || (alloc_op_id[j] == alloc_op_id[k]))) begin
          alloc_ok[k] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    m_alloc_rules : assume (!rst_n || (alloc_valid & ~alloc_ok) == '0);
  end

  // Report parities and ends only for entries in use
  logic [NumCtx-1:0] report_ok;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      report_ok[c] = (!par_valid[c] || (held[par_entry[c]] && !retiring[par_entry[c]]))
          && (!end_valid[c] || (held[end_entry[c]] && !retiring[end_entry[c]]));
    end
  end

  always_comb begin
    m_report_rules : assume (!rst_n || report_ok == '1);
  end

  // Hold a waiting retire steady. Retire an entry that is held and never ran,
  // or else an ID that holds no entry and is not being allocated.
  logic retire_ok;

  always_comb begin
    retire_ok = !retire_wait_q || (retire_valid && (retire_fields == retire_fields_q));
    if (retire_valid && retire_entry_valid) begin
      retire_ok &= held[retire_entry] && (live_id[retire_entry] == retire_op_id)
          && !got_par[retire_entry] && !got_end[retire_entry];
    end
    if (retire_valid && !retire_entry_valid) begin
      for (int e = 0; e < CommitEntries; e++) begin
        if (live[e] && (live_id[e] == retire_op_id)) begin
          retire_ok = 1'b0;
        end
      end
      for (int k = 0; k < NumCtx; k++) begin
        if (alloc_valid[k] && (alloc_op_id[k] == retire_op_id)) begin
          retire_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    m_retire_rules : assume (!rst_n || retire_ok);
  end

  // Follow one ID, any one but the same in every cycle, from push to commit
  op_id_t watch_q;
  logic   watch_flight;
  logic   watch_commit;
  logic   watch_ok;

  always_ff @(posedge clk) begin
    watch_q <= watch_id;
  end

  assign watch_commit = commit_bus.valid && (commit_bus.data.op_id == watch_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_flight <= 1'b0;
    end else if (set_valid && (set_id == watch_id)) begin
      watch_flight <= 1'b1;
    end else if (watch_commit) begin
      watch_flight <= 1'b0;
    end
  end

  // Push an ID only when it is free, and allocate or retire it only in flight
  always_comb begin
    watch_ok = first_cycle || (watch_id == watch_q);
    if (set_valid && (set_id == watch_id)) begin
      watch_ok &= !watch_flight || watch_commit;
    end
    if (retire_valid && (retire_op_id == watch_id)) begin
      watch_ok &= watch_flight && !watch_commit;
    end
    for (int k = 0; k < NumCtx; k++) begin
      if (alloc_valid[k] && (alloc_op_id[k] == watch_id)) begin
        watch_ok &= watch_flight && !watch_commit;
      end
    end
  end

  always_comb begin
    m_watch_rules : assume (!rst_n || watch_ok);
  end

  // Push only an ID that the table shows not owed, as the push check does
  always_comb begin
    m_push_not_owed :
    assume (!rst_n || !set_valid || ((otab_id[0] == set_id) && !otab_push.row[0].owed));
  end

  // The invariants below tie the unit's registers to the tracked entries, so
  // that every property is inductive in one step.

  // Hold one entry per ID in flight
  logic ids_distinct;

  always_comb begin
    ids_distinct = 1'b1;
    for (int e = 0; e < CommitEntries; e++) begin
      for (int f = 0; f < e; f++) begin
        if (live[e] && live[f] && (live_id[e] == live_id[f])) begin
          ids_distinct = 1'b0;
        end
      end
    end
  end

  always_comb begin
    l_ids_distinct : assert (!rst_n || ids_distinct);
  end

  // Relate the unit's entries to the tracked ones
  entry_vec_t entry_agrees;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      entry_agrees[e] = (u_commit.ent_valid[e] == held[e])
          && (!held[e] || (u_commit.ent_op_id[e] == live_id[e]))
          && (!held[e] || (u_commit.ent_has_par[e] == got_par[e]))
          && (!held[e] || (u_commit.ent_has_end[e] == got_end[e]))
          && (!held[e] || !u_commit.ent_has_final[e] || got_final[e])
          && (!held[e] || !got_end[e] || (u_commit.ent_wait[e] == waited[e]))
          && (!u_commit.ent_timed_out[e] || u_commit.ent_has_final[e])
          && (!u_commit.ent_owed[e] || u_commit.ent_timed_out[e]);
    end
  end

  always_comb begin
    l_entries_agree : assert (!rst_n || entry_agrees == '1);
  end

  // Keep the watched ID in flight while an entry holds it or a retire is pending
  logic watch_held;

  always_comb begin
    watch_held = 1'b0;
    for (int e = 0; e < CommitEntries; e++) begin
      watch_held |= live[e] && (live_id[e] == watch_id) && !commit_hit[e];
    end
  end

  always_comb begin
    l_watch_held_in_flight :
    assert (!rst_n || !(watch_held || (retired_q && (retired_id == watch_id))) || watch_flight);
  end

  always_comb begin
    l_retire_one_entry :
    assert (!rst_n || !retired_q || !retire_fields_q[EntryW] || (commit_hit
        == (entry_vec_t'(1) << retire_fields_q[EntryW-1:0])));
  end

  always_comb begin
    l_retire_no_entry :
    assert (!rst_n || !retired_q || retire_fields_q[EntryW] || (commit_hit == '0));
  end

  // Let a record in flight name only held entries of its own ID
  op_id_t     record_id;
  entry_vec_t rec_held;
  entry_vec_t rec_id_ok;

  always_ff @(posedge clk) begin
    record_id <= cor_id;
  end

  assign rec_held = u_commit.rec_match & held;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      rec_id_ok[e] = !rec_held[e] || (live_id[e] == record_id);
    end
  end

  always_comb begin
    l_record_names_id : assert (!rst_n || !u_commit.rec_valid || rec_id_ok == '1);
  end

  always_comb begin
    l_record_matches_one :
    assert (!rst_n || !u_commit.rec_valid || (rec_held & (rec_held - 1'b1)) == '0);
  end

  always_comb begin
    l_record_final_seen :
    assert (!rst_n || !u_commit.rec_valid || !u_commit.rec_session_ok
        || !u_commit.rec_final || (rec_held & ~got_final) == '0);
  end

  // Know a final record of a held entry in the entry or in the record stage
  entry_vec_t final_known;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      final_known[e] = !held[e] || !got_final[e] || u_commit.ent_has_final[e]
          || (u_commit.rec_valid && u_commit.rec_session_ok && u_commit.rec_final && rec_held[e]);
    end
  end

  always_comb begin
    l_final_known : assert (!rst_n || final_known == '1);
  end

  // Commit only an ID that holds an entry, so once per allocation, unless it
  // is the retire of the previous cycle
  always_comb begin
    a_commit_held_entry : assert (!rst_n || !commit_bus.valid || retired_q || commit_hit != '0);
  end

  // Time out exactly the entries due at this boundary
  always_comb begin
    a_timeout_when_due : assert (!rst_n || (u_commit.timeout_now == due));
  end

  // Commit only after the parity, the end and a final record or a timeout
  always_comb begin
    a_commit_complete :
    assert (!rst_n || !commit_bus.valid || retired_q
        || (commit_hit & ~(got_par & got_end & got_final)) == '0);
  end

  // Commit a retire at the next edge, with outcome 0, the unreliable flag and
  // the round of its request
  always_comb begin
    a_retire_broadcast :
    assert (!rst_n || !retired_q || (commit_bus.valid && (commit_bus.data.op_id == retired_id)
        && !commit_bus.data.outcome && commit_bus.data.unreliable
        && (commit_bus.data.round == retired_round)));
  end

  // Tie the unit's retire wait, stream stall and request round to the
  // tracked ones
  always_comb begin
    l_retire_wait : assert (!rst_n || (u_commit.retire_wait_q == retire_wait_q));
  end

  always_comb begin
    l_retire_round : assert (!rst_n || (u_commit.retire_round_q == request_round_q));
  end

  always_comb begin
    l_stall_after_final :
    assert (!rst_n || (u_commit.cor_stall_q
        == (u_commit.retire_wait_q && u_commit.rec_valid && u_commit.rec_final)));
  end

  always_comb begin
    l_ready_after_reset :
    assert (!rst_n || u_commit.ready_q || (!u_commit.retire_wait_q && !u_commit.rec_valid));
  end

  // Take a retire within its first three cycles, whatever the records
  always_comb begin
    a_retire_bound : assert (!rst_n || !retire_wait_2q || !retire_valid || alloc.retire_ready);
  end

  // Lower cor_tready after reset only in the cycle after a final record that
  // came while a retire waited, and never twice in a row
  logic stall_due;
  logic stalled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_due <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      stall_due <= retire_wait && cor_tvalid && cor_tready && cor_tdata[RecFinalBit];
      stalled_q <= u_commit.ready_q && !cor_tready;
    end
  end

  always_comb begin
    a_cor_stall : assert (!rst_n || !u_commit.ready_q || (cor_tready == !stall_due));
  end

  always_comb begin
    a_cor_stall_single : assert (!rst_n || !stalled_q || cor_tready);
  end

  // Commit every pushed ID at most once, by either path
  always_comb begin
    a_commit_once : assert (!rst_n || !watch_commit || watch_flight);
  end

  // Never show an ID owed a record while it is in flight, so that a late
  // record cannot be taken for a later operation
  always_comb begin
    a_owed_not_in_flight :
    assert (!rst_n || !u_commit.u_otab.rows[watch_id].owed || !watch_flight || watch_commit);
  end

  // Set the owed bit of an ID only at the commit of a timed-out entry
  logic watch_owed_q;
  logic timeout_commit_q;

  always_ff @(posedge clk) begin
    watch_owed_q <= u_commit.u_otab.rows[watch_id].owed;
    timeout_commit_q <= u_commit.otab_owed[1] && u_commit.otab_valid[1]
        && (u_commit.otab_data[1].op_id == watch_id);
  end

  always_comb begin
    a_owed_by_timeout :
    assert (first_cycle || !rst_n || watch_owed_q || !u_commit.u_otab.rows[watch_id].owed
        || (timeout_commit_q && watch_commit));
  end

  // Commit at the edge after the final record when the parity and end are in
  logic   prompt_now;
  logic   prompt_q   [2];
  op_id_t prompt_id;

  assign prompt_now = (final_hit & held & got_par & got_end & ~got_final & ~due) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prompt_q[0] <= 1'b0;
      prompt_q[1] <= 1'b0;
    end else begin
      prompt_q[0] <= prompt_now;
      prompt_q[1] <= prompt_q[0];
    end
    prompt_id <= record_id;
  end

  always_comb begin
    l_prompt_record :
    assert (!rst_n || !prompt_q[0] || (u_commit.rec_valid && u_commit.rec_session_ok
        && u_commit.rec_final && ((rec_held & u_commit.ent_has_par & u_commit.ent_has_end
        & ~u_commit.ent_has_final) != '0)));
  end

  always_comb begin
    a_commit_prompt :
    assert (!rst_n || !prompt_q[1] || (commit_bus.valid && (commit_bus.data.op_id == prompt_id)));
  end

  // Free list as the held entries give it. An allocation reaches the list a
  // cycle late, which the grant never sees, as it reads the list at phase 0.
  logic alloc_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_late <= 1'b0;
    end else begin
      alloc_late <= alloc_valid != '0;
    end
  end

  logic   [EntryW:0] free_expected;
  entry_t            free_idx_expected[NumCtx];

  always_comb begin
    logic [EntryW:0] found;
    found = '0;
    for (int k = 0; k < NumCtx; k++) begin
      free_idx_expected[k] = '0;
    end
    for (int e = 0; e < CommitEntries; e++) begin
      if (!(retired_q ? live[e] : held[e])) begin
        for (int k = 0; k < NumCtx; k++) begin
          if (found == (EntryW + 1)'(k)) begin
            free_idx_expected[k] = entry_t'(e);
          end
        end
        found = found + 1'b1;
      end
    end
    free_expected = found;
  end

  // Count and list the free entries
  always_comb begin
    a_free_count : assert (!rst_n || alloc_late || alloc.free_count == free_expected);
  end

  for (genvar k = 0; k < NumCtx; k++) begin : g_free
    always_comb begin
      a_free_idx :
      assert (!rst_n || alloc_late || (EntryW + 1)'(k) >= alloc.free_count
          || alloc.free_idx[k] == free_idx_expected[k]);
    end
  end

  // Reach the cases that the proofs cover
  always_comb begin
    c_commit : cover (rst_n && commit_bus.valid && (commit_hit != '0));
  end

  always_comb begin
    c_commit_prompt : cover (rst_n && prompt_q[1]);
  end

  always_comb begin
    c_all_entries_held : cover (rst_n && (alloc.free_count == '0));
  end

  always_comb begin
    c_retire_entry : cover (rst_n && retired_q && retire_fields_q[EntryW]);
  end

  always_comb begin
    c_timeout_commit : cover (rst_n && u_commit.events.record_timeout);
  end

  always_comb begin
    c_owed_set : cover (rst_n && u_commit.otab_owed[1] && u_commit.otab_valid[1]);
  end

  always_comb begin
    c_retire_waits : cover (rst_n && retire_take && retire_wait_q);
  end

  always_comb begin
    c_retire_waits_twice : cover (rst_n && retire_take && retire_wait_2q);
  end

  always_comb begin
    c_cor_stall : cover (rst_n && u_commit.ready_q && !cor_tready);
  end

endmodule
