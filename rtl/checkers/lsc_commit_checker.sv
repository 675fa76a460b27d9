// Commit unit assertions

module lsc_commit_checker
  import lsc_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input session_t                      session,
    input logic      [         EntryW:0] free_count,
    input entry_t                        free_idx      [NumCtx],
    input logic                          alloc_valid   [NumCtx],
    input entry_t                        alloc_entry   [NumCtx],
    input op_id_t                        alloc_op_id   [NumCtx],
    input logic                          par_valid     [NumCtx],
    input entry_t                        par_entry     [NumCtx],
    input logic                          end_valid     [NumCtx],
    input entry_t                        end_entry     [NumCtx],
    input logic                          set_valid,
    input op_id_t                        set_id,
    input logic                          commit_valid,
    input op_id_t                        commit_id,
    input logic                          table_valid,
    input op_id_t                        table_id,
    input logic                          decoder_error,
    input logic                          cor_tvalid,
    input logic                          cor_tready,
    input logic      [             31:0] cor_tdata,
    input logic                          boundary,
    input logic                          era_valid     [NumCtx],
    input entry_t                        era_entry     [NumCtx],
    input round_t                        round,
    input logic                          retire_valid,
    input logic                          retire_ready,
    input op_id_t                        retire_id,
    input logic                          retire_frees,
    input entry_t                        retire_entry,
    input logic                          regular_valid,
    input commit_t                       commit_data,
    input phase_t                        phase,
    input timeout_t                      record_timeout,
    input logic      [CommitEntries-1:0] timeout_vec,
    input logic                          timeout_event,
    input logic                          clear_owed,
    input op_id_t                        push_id,
    input otab_row_t                     push_row
);

  localparam int unsigned RecordStages = 2;

  typedef logic [CommitEntries-1:0] entry_vec_t;

  // Entries as seen at the ports
  entry_vec_t live;
  op_id_t     live_id        [CommitEntries];
  entry_vec_t got_par;
  entry_vec_t got_end;
  entry_vec_t got_final;

  // Records in flight to their take or drop
  logic       rec_valid      [ RecordStages];
  op_id_t     rec_id         [ RecordStages];
  logic       rec_final      [ RecordStages];
  logic       rec_bad_session[ RecordStages];
  logic       rec_known      [ RecordStages];
  logic       rec_not_decoded[ RecordStages];

  // Retire handshake
  localparam int unsigned RetireW = OpIdW + 1 + EntryW;

  logic                 retire_take;
  logic   [RetireW-1:0] retire_fields;
  logic   [RetireW-1:0] retire_fields_q;
  logic                 retire_id_live;
  logic   [        1:0] up_cycles;
  logic                 retired_q;
  logic                 final_staged;
  op_id_t               retired_id;
  round_t               retired_round;
  logic                 retire_wait;
  logic                 retire_wait_q;
  logic                 retire_wait_2q;
  round_t               round_q;
  round_t               request_round_q;
  round_t               request_round;

  assign retire_take   = retire_valid && retire_ready;
  assign retire_fields = {retire_id, retire_frees, retire_entry};
  assign retire_wait   = retire_valid && !retire_ready;

  always_comb begin
    retire_id_live = 1'b0;
    for (int e = 0; e < CommitEntries; e++) begin
      retire_id_live |= live[e] && (live_id[e] == retire_id);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_cycles <= '0;
      retired_q <= 1'b0;
    end else begin
      up_cycles <= {up_cycles[0], 1'b1};
      retired_q <= retire_take;
    end
  end

  // Note a final record on its way to the match
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_staged <= 1'b0;
    end else begin
      final_staged <= cor_tvalid && cor_tready && cor_tdata[RecFinalBit];
    end
  end

  // The round of a retire's request is that of the cycle before its first
  // cycle of retire_valid, kept while it waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wait_q  <= 1'b0;
      retire_wait_2q <= 1'b0;
    end else begin
      retire_wait_q  <= retire_wait;
      retire_wait_2q <= retire_wait && retire_wait_q;
    end
  end

  assign request_round = retire_wait_q ? request_round_q : round_q;

  always_ff @(posedge clk) begin
    round_q         <= round;
    request_round_q <= request_round;
    retire_fields_q <= retire_fields;
    retired_id      <= retire_id;
    retired_round   <= request_round;
  end

  a_retire_ready_low_after_reset :
  assert property (@(posedge clk) rst_n && !up_cycles[0] |-> !retire_ready);

  a_retire_apart :
  assert property (@(posedge clk) rst_n && retire_ready |-> !regular_valid);

  a_retire_ready_when_free :
  assert property (@(posedge clk) rst_n && up_cycles[1] && !regular_valid && !final_staged
      |-> retire_ready);

  a_retire_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && !retire_ready |=> retire_valid && (retire_fields == retire_fields_q));

  a_retire_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      retired_q |-> commit_valid && (commit_data.op_id == retired_id) && !commit_data.outcome
      && commit_data.unreliable && (commit_data.round == retired_round));

  // Twin of the proof property a_retire_bound. A retire waits at most two
  // cycles, whatever the decoder sends.
  a_retire_bound :
  assert property (@(posedge clk) disable iff (!rst_n) retire_wait_2q && retire_valid |-> retire_ready)
  else $error("commit: retire of operation %0d waited more than two cycles", retire_id);

  a_retire_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_take && retire_frees |-> live[retire_entry] && (live_id[retire_entry] == retire_id));

  a_retire_without_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_take && !retire_frees |-> !retire_id_live);

  // Entry of the ID committed in this cycle
  entry_vec_t commit_hit;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      commit_hit[e] = commit_valid && live[e] && (live_id[e] == commit_id);
    end
  end

  // Entry of the record taken or dropped in this cycle
  logic       take;
  entry_vec_t id_hit;
  entry_vec_t take_hit;

  assign take = rec_valid[RecordStages-1] && !decoder_error;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      id_hit[e] = live[e] && (live_id[e] == rec_id[RecordStages-1]);
    end
  end

  assign take_hit = take ? id_hit : '0;

  // Entries held now, as the free list must show them
  entry_vec_t held;
  logic [EntryW:0] free_expected;
  entry_t free_idx_expected[NumCtx];

  // A retired entry shows free one cycle after its broadcast
  assign held = live & ~(retired_q ? '0 : commit_hit);

  always_comb begin
    int unsigned found;
    free_expected = '0;
    found = 0;
    for (int k = 0; k < NumCtx; k++) begin
      free_idx_expected[k] = '0;
    end
    for (int e = 0; e < CommitEntries; e++) begin
      if (!held[e]) begin
        free_expected += 1'b1;
        if (found < NumCtx) begin
          free_idx_expected[found] = entry_t'(e);
        end
        found++;
      end
    end
  end

  // Whether a record arriving now names a held or newly allocated entry
  op_id_t cor_id;
  logic   cor_known;

  assign cor_id = cor_tdata[RecIdLsb+:OpIdW];

  always_comb begin
    cor_known = 1'b0;
    for (int e = 0; e < CommitEntries; e++) begin
      cor_known |= live[e] && (live_id[e] == cor_id);
    end
    for (int k = 0; k < NumCtx; k++) begin
      cor_known |= alloc_valid[k] && (alloc_op_id[k] == cor_id);
    end
  end

  // Follow records through the two stages of the unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < RecordStages; s++) begin
        rec_valid[s] <= 1'b0;
      end
    end else begin
      rec_valid[0] <= cor_tvalid && cor_tready;
      for (int s = 1; s < RecordStages; s++) begin
        rec_valid[s] <= rec_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    rec_id[0]          <= cor_id;
    rec_final[0]       <= cor_tdata[RecFinalBit];
    rec_bad_session[0] <= cor_tdata[RecSessionLsb+:SessionW] != session;
    rec_known[0]       <= cor_known;
    rec_not_decoded[0] <= cor_tdata[RecNotDecodedBit];
    for (int s = 1; s < RecordStages; s++) begin
      rec_id[s]          <= rec_id[s-1];
      rec_final[s]       <= rec_final[s-1];
      rec_bad_session[s] <= rec_bad_session[s-1];
      rec_known[s]       <= rec_known[s-1];
      rec_not_decoded[s] <= rec_not_decoded[s-1];
    end
  end

  // Count the boundaries since each entry's last active round closed, an end
  // report in a phase-0 cycle counting that boundary, and find the timeouts
  // due at this boundary. The unit decides on a record a cycle before this
  // checker's take, so a final record in the first stage also keeps its
  // entry from timing out.
  timeout_t   waited       [CommitEntries];
  timeout_t   waited_now   [CommitEntries];
  entry_vec_t end_now;
  entry_vec_t final_near;
  entry_vec_t due;
  entry_vec_t timed_out;
  entry_vec_t timed_out_q;
  entry_vec_t not_decoded;
  entry_vec_t owes;
  entry_vec_t late_final;
  logic       clear_owed_q;

  always_comb begin
    end_now = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (end_valid[c]) begin
        end_now[end_entry[c]] = 1'b1;
      end
    end
    for (int e = 0; e < CommitEntries; e++) begin
      final_near[e] = (take_hit[e] && rec_final[RecordStages-1])
          || (rec_valid[0] && rec_final[0] && !rec_bad_session[0] && live_id[e] == rec_id[0]);
      waited_now[e] = end_now[e] ? '0 : waited[e];
      if (boundary && (got_end[e] || end_now[e]) && waited_now[e] != '1) begin
        waited_now[e] += 1'b1;
      end
      due[e] = boundary && held[e] && (got_end[e] || end_now[e]) && !got_final[e]
          && !timed_out[e] && !final_near[e] && waited_now[e] >= record_timeout;
    end
  end

  always_ff @(posedge clk) begin
    timed_out_q <= timed_out;
    for (int e = 0; e < CommitEntries; e++) begin
      waited[e] <= waited_now[e];
    end
  end

  // Follow the owed bit of each timed-out entry at the broadcast's timing, a
  // cycle behind the unit. A final record of the entry's ID from the
  // phase-0 cycle of its timeout on, or CLEAR_OWED from that cycle on,
  // settles it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_owed_q <= 1'b0;
    end else begin
      clear_owed_q <= clear_owed;
    end
  end

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      late_final[e] = rec_valid[RecordStages-1] && rec_final[RecordStages-1]
          && !rec_bad_session[RecordStages-1] && id_hit[e];
    end
  end

  // Track entries from allocation to commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live        <= '0;
      got_par     <= '0;
      got_end     <= '0;
      got_final   <= '0;
      timed_out   <= '0;
      not_decoded <= '0;
      owes        <= '0;
    end else begin
      for (int e = 0; e < CommitEntries; e++) begin
        if (commit_hit[e]) begin
          live[e] <= 1'b0;
        end
        if (take_hit[e] && rec_final[RecordStages-1]) begin
          got_final[e] <= 1'b1;
        end
        if (late_final[e] || clear_owed_q) begin
          owes[e] <= 1'b0;
        end
        if (due[e]) begin
          timed_out[e] <= 1'b1;
          owes[e]      <= 1'b1;
        end
        if (take_hit[e] && rec_not_decoded[RecordStages-1]) begin
          not_decoded[e] <= 1'b1;
        end
      end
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
          live[alloc_entry[k]]        <= 1'b1;
          got_par[alloc_entry[k]]     <= 1'b0;
          got_end[alloc_entry[k]]     <= 1'b0;
          got_final[alloc_entry[k]]   <= 1'b0;
          timed_out[alloc_entry[k]]   <= 1'b0;
          not_decoded[alloc_entry[k]] <= 1'b0;
          owes[alloc_entry[k]]        <= 1'b0;
        end
      end
    end
  end

  // Twin of the proof property a_timeout_when_due
  a_timeout_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_vec == due)
  else
    $error(
        "commit: timeouts %h where the boundary count gives %h",
        $sampled(
            timeout_vec
        ),
        $sampled(
            due
        )
    );

  a_timeout_unreliable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_hit & (timed_out | not_decoded)) != '0 |-> commit_data.unreliable)
  else
    $error(
        "commit: operation %0d committed reliable after a timeout or a not-decoded record",
        $sampled(
            commit_id
        )
    );

  a_timeout_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_event == ((commit_hit & timed_out) != '0))
  else
    $error("commit: record timeout event %0b disagrees with the commit", $sampled(timeout_event));

  // Timeouts of one boundary commit by phase 33, so their broadcasts are
  // valid by phase 34. This is tighter than the phase 48 of the interface.
  a_timeout_by_phase_33 :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == 6'd34 |-> (live & timed_out & ~commit_hit) == '0)
  else $error("commit: timed-out entries %h not committed by phase 33", $sampled(live & timed_out));

  // Commit a timed-out entry only in a cycle in which no entry whose final
  // record was taken is complete. The parity and end reports of the commit
  // cycle are a cycle older than the broadcast.
  entry_vec_t got_par_q;
  entry_vec_t got_end_q;

  always_ff @(posedge clk) begin
    got_par_q <= got_par;
    got_end_q <= got_end;
  end

  a_timeout_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_hit & timed_out) != '0
      |-> (live & ~timed_out & got_par_q & got_end_q & got_final) == '0)
  else
    $error(
        "commit: timed-out operation %0d committed while entries %h with their records waited",
        $sampled(
            commit_id
        ),
        $sampled(
            live & ~timed_out & got_par_q & got_end_q & got_final
        )
    );

  // Owed bits per ID, at the broadcast's timing. A timeout commit sets the
  // bit unless its entry was settled, and a final record of the ID in the
  // running session or CLEAR_OWED clears it, winning over the commit.
  logic [NumOpIds-1:0] owed;
  logic [NumOpIds-1:0] owed_next;
  logic                owed_set;

  assign owed_set = (commit_hit & timed_out & owes) != '0;

  always_comb begin
    owed_next = owed;
    if (commit_valid) begin
      owed_next[commit_id] = owed_set;
    end
    if (rec_valid[RecordStages-1] && rec_final[RecordStages-1]
        && !rec_bad_session[RecordStages-1]) begin
      owed_next[rec_id[RecordStages-1]] = 1'b0;
    end
    if (clear_owed_q) begin
      owed_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed_next;
    end
  end

  // Compare the table's owed bit at the push port, read a cycle earlier. The
  // port's ID is unknown until software first writes INSTR_HI.
  op_id_t push_id_q;
  logic   push_owed_q;
  logic   push_live_q;
  logic   push_known;

  assign push_known = !$isunknown(push_id);

  always_ff @(posedge clk) begin
    push_id_q   <= push_id;
    push_owed_q <= push_row.owed;
    push_live_q <= rst_n && push_known;
  end

  a_owed_bit :
  assert property (@(posedge clk) disable iff (!rst_n) push_live_q |-> push_owed_q == owed[push_id_q])
  else
    $error(
        "commit: owed bit %0b of operation %0d where the timeouts and records give %0b",
        $sampled(
            push_owed_q
        ),
        $sampled(
            push_id_q
        ),
        $sampled(
            owed[push_id_q]
        )
    );

  a_owed_not_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> !push_row.owed)
  else $error("commit: operation %0d pushed while it is owed a record", $sampled(set_id));

  a_owed_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_known |-> !(push_row.owed && push_row.in_flight))
  else $error("commit: operation %0d owed a record while in flight", $sampled(push_id));

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumCtx; k++) begin
      if (alloc_valid[k]) begin
        live_id[alloc_entry[k]] <= alloc_op_id[k];
      end
    end
  end

  // Correction stream acceptance
  a_cor_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cor_tready);

  a_cor_ready_low_after_reset :
  assert property (@(posedge clk) rst_n && $past(!rst_n) |-> !cor_tready);

  // Full rate but for the cycle after a final record accepted while a retire
  // waits, never two cycles in a row
  logic stall_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_due <= 1'b0;
    end else begin
      stall_due <= retire_wait && cor_tvalid && cor_tready && cor_tdata[RecFinalBit];
    end
  end

  a_cor_full_rate :
  assert property (@(posedge clk) rst_n && up_cycles[1] |-> cor_tready == !stall_due)
  else $error("commit: cor_tready %0b where the retire rule gives %0b", cor_tready, !stall_due);

  a_cor_stall_single :
  assert property (@(posedge clk) disable iff (!rst_n) up_cycles[1] && !cor_tready |=> cor_tready);

  a_error_follows_record :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_error |-> rec_valid[RecordStages-1]);

  a_drop_wrong_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[RecordStages-1] && rec_bad_session[RecordStages-1] |-> decoder_error);

  a_drop_unknown_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[RecordStages-1] && !rec_known[RecordStages-1] |-> decoder_error);

  a_take_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (take_hit & ~(got_final | timed_out_q)) != '0);

  a_drop_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoder_error |-> rec_bad_session[RecordStages-1] || !rec_known[RecordStages-1]
      || (id_hit & ~(got_final | timed_out_q)) == '0);

  // Exactly-once commit
  a_commit_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && !retired_q |-> commit_hit != '0);

  a_commit_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !retired_q |-> (commit_hit & ~(got_par & got_end)) == '0
      && (commit_hit & ~(got_final | timed_out | (rec_final[RecordStages-1] ? take_hit : '0))) == '0);

  // Allocation and free list. An allocation reaches the list one cycle late.
  logic alloc_any;
  logic alloc_any_q;

  always_comb begin
    alloc_any = 1'b0;
    for (int k = 0; k < NumCtx; k++) begin
      alloc_any |= alloc_valid[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_any_q <= 1'b0;
    end else begin
      alloc_any_q <= alloc_any;
    end
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_any_q |-> free_count == free_expected);

  for (genvar k = 0; k < NumCtx; k++) begin : g_port
    a_free_idx :
    assert property (@(posedge clk) disable iff (!rst_n)
        !alloc_any_q && k < free_count |-> free_idx[k] == free_idx_expected[k]);

    a_alloc_free_entry :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[k] |-> !held[alloc_entry[k]]);

    a_alloc_within_count :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[k] |-> k < free_count);

    for (genvar j = 0; j < k; j++) begin : g_other
      a_alloc_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          alloc_valid[k] && alloc_valid[j] |-> alloc_entry[k] != alloc_entry[j]);
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    a_par_held_entry :
    assert property (@(posedge clk) disable iff (!rst_n) par_valid[c] |-> live[par_entry[c]]);

    a_end_held_entry :
    assert property (@(posedge clk) disable iff (!rst_n) end_valid[c] |-> live[end_entry[c]]);
  end

  // Outcome table
  a_set_not_committing :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_valid && table_valid |-> set_id != table_id);

  a_table_before_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_valid |=> commit_valid && commit_id == $past(
      table_id
  ));

  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !commit_valid && !decoder_error);

  // Twin of the proof property a_commit_prompt. A final record that finds its
  // parity and end already in commits at the next edge, so its broadcast is
  // valid two cycles after the record.
  logic       cor_final_ok;
  logic       final_pending;
  entry_vec_t prompt_hit;
  logic       prompt_now;
  logic       prompt_q      [RecordStages];
  op_id_t     prompt_id_q   [RecordStages];

  assign cor_final_ok = cor_tvalid && cor_tready && cor_tdata[RecFinalBit]
      && cor_tdata[RecSessionLsb+:SessionW] == session;

  always_comb begin
    final_pending = 1'b0;
    for (int s = 0; s < RecordStages; s++) begin
      final_pending |= rec_valid[s] && rec_final[s] && !rec_bad_session[s] && rec_id[s] == cor_id;
    end
    for (int e = 0; e < CommitEntries; e++) begin
      prompt_hit[e] = held[e] && live_id[e] == cor_id && got_par[e] && got_end[e] && !got_final[e]
          && !timed_out[e] && !due[e];
    end
  end

  assign prompt_now = cor_final_ok && !final_pending && prompt_hit != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < RecordStages; s++) begin
        prompt_q[s] <= 1'b0;
      end
    end else begin
      prompt_q[0] <= prompt_now;
      for (int s = 1; s < RecordStages; s++) begin
        prompt_q[s] <= prompt_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    prompt_id_q[0] <= cor_id;
    for (int s = 1; s < RecordStages; s++) begin
      prompt_id_q[s] <= prompt_id_q[s-1];
    end
  end

  a_commit_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_q[RecordStages-1] |-> commit_valid && commit_id == prompt_id_q[RecordStages-1])
  else
    $error(
        "commit: operation %0d not committed at the edge after its final record",
        prompt_id_q[RecordStages-1]
    );

  // Twin of the proof property a_commit_once. Every ID commits at most once
  // per push, by a regular commit or by a retire.
  logic [NumOpIds-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      if (commit_valid) begin
        in_flight[commit_id] <= 1'b0;
      end
      if (set_valid) begin
        in_flight[set_id] <= 1'b1;
      end
    end
  end

  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> in_flight[commit_id])
  else $error("commit: operation %0d committed without a push since its last commit", commit_id);

  // Cover points of the test plan
  localparam int unsigned RoundCountW = 3;
  localparam int unsigned ThirdRoundErasure = 4;
  localparam int unsigned FiveRoundEnd = 6;

  logic                              reset_q;
  logic                              cor_stale;
  logic                              cor_current;
  entry_vec_t                        stale_final;
  entry_vec_t                        stale_other;
  entry_vec_t                        cor_hit;
  logic       [     RoundCountW-1:0] rounds      [CommitEntries];
  logic       [(1<<RoundCountW)-1:0] erased_at   [CommitEntries];

  assign cor_stale   = cor_tvalid && cor_tready && cor_tdata[RecSessionLsb+:SessionW] != session;
  assign cor_current = cor_tvalid && cor_tready && cor_tdata[RecSessionLsb+:SessionW] == session;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      cor_hit[e] = held[e] && live_id[e] == cor_id;
    end
  end

  // Note records of an earlier session, and count the boundaries and the
  // erasures of every entry since its allocation. The erasure of active round
  // k is reported after boundary k + 1.
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    if (!rst_n) begin
      stale_final <= '0;
      stale_other <= '0;
    end else begin
      for (int e = 0; e < CommitEntries; e++) begin
        if (cor_stale && cor_hit[e]) begin
          if (cor_tdata[RecFinalBit]) begin
            stale_final[e] <= 1'b1;
          end else begin
            stale_other[e] <= 1'b1;
          end
        end
        if (boundary && rounds[e] != '1) begin
          rounds[e] <= rounds[e] + 1'b1;
        end
        for (int c = 0; c < NumCtx; c++) begin
          if (era_valid[c] && era_entry[c] == entry_t'(e)) begin
            erased_at[e][rounds[e]] <= 1'b1;
          end
        end
      end
      for (int k = 0; k < NumCtx; k++) begin
        if (alloc_valid[k]) begin
          stale_final[alloc_entry[k]] <= 1'b0;
          stale_other[alloc_entry[k]] <= 1'b0;
          rounds[alloc_entry[k]]      <= '0;
          erased_at[alloc_entry[k]]   <= '0;
        end
      end
    end
  end

  c_record_in_reset :
  cover property (@(posedge clk) !rst_n && cor_tvalid);

  c_record_as_reset_ends :
  cover property (@(posedge clk) rst_n && reset_q && cor_tvalid);

  c_stale_final_then_current :
  cover property (@(posedge clk) disable iff (!rst_n) cor_current && (cor_hit & stale_final) != '0);

  c_stale_other_then_current :
  cover property (@(posedge clk) disable iff (!rst_n) cor_current && (cor_hit & stale_other) != '0);

  logic [NumCtx-1:0] third_of_five;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      third_of_five[c] = end_valid[c] && rounds[end_entry[c]] == RoundCountW'(FiveRoundEnd)
          && erased_at[end_entry[c]][ThirdRoundErasure];
    end
  end

  c_erasure_third_of_five :
  cover property (@(posedge clk) disable iff (!rst_n) third_of_five != '0);

  c_commit_prompt :
  cover property (@(posedge clk) disable iff (!rst_n) prompt_q[RecordStages-1]);

  // Timeouts past a lowered RECORD_TIMEOUT, owed bits set and settled
  logic [CommitEntries-1:0] passed;

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      passed[e] = due[e] && waited_now[e] > record_timeout;
    end
  end

  c_timeout_lowered :
  cover property (@(posedge clk) disable iff (!rst_n) passed != '0);

  c_timeout_with_retire :
  cover property (@(posedge clk) disable iff (!rst_n) retired_q && (live & timed_out) != '0);

  c_owed_set :
  cover property (@(posedge clk) disable iff (!rst_n) owed_set);

  c_owed_settled_before_commit :
  cover property (@(posedge clk) disable iff (!rst_n) (commit_hit & timed_out & ~owes) != '0);

  c_owed_settled_after_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_valid[RecordStages-1] && rec_final[RecordStages-1] && !rec_bad_session[RecordStages-1]
      && owed[rec_id[RecordStages-1]]);

  c_clear_owed :
  cover property (@(posedge clk) disable iff (!rst_n) clear_owed_q && owed != '0);

endmodule

bind lsc_commit lsc_commit_checker u_commit_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .session       (session),
    .free_count    (alloc.free_count),
    .free_idx      (alloc.free_idx),
    .alloc_valid   (alloc.valid),
    .alloc_entry   (alloc.entry),
    .alloc_op_id   (alloc.op_id),
    .par_valid     (parity_res.par_valid),
    .par_entry     (parity_res.par_entry),
    .end_valid     (parity_res.end_valid),
    .end_entry     (parity_res.end_entry),
    .set_valid     (otab_push.set_valid),
    .set_id        (otab_push.set_id),
    .commit_valid  (commit_bus.valid),
    .commit_id     (commit_bus.data.op_id),
    .table_valid   (commit_any),
    .table_id      (commit_data.op_id),
    .decoder_error (events.decoder_error),
    .cor_tvalid    (cor_tvalid),
    .cor_tready    (cor_tready),
    .cor_tdata     (cor_tdata),
    .boundary      (cadence.boundary),
    .era_valid     (parity_res.era_valid),
    .era_entry     (parity_res.era_entry),
    .round         (cadence.round),
    .retire_valid  (alloc.retire_valid),
    .retire_ready  (alloc.retire_ready),
    .retire_id     (alloc.retire_op_id),
    .retire_frees  (alloc.retire_entry_valid),
    .retire_entry  (alloc.retire_entry),
    .regular_valid (|commit_vec),
    .commit_data   (commit_bus.data),
    .phase         (cadence.phase),
    .record_timeout(record_timeout),
    .timeout_vec   (timeout_now),
    .timeout_event (events.record_timeout),
    .clear_owed    (clear_owed),
    .push_id       (otab_push.id[0]),
    .push_row      (otab_push.row[0])
);
