// Commit entries and outcome broadcast

module lsc_commit
  import lsc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  session_t                       session,
    input  timeout_t                       record_timeout,
    input  logic                           clear_owed,
           lsc_cadence_if.dst              cadence,
           lsc_alloc_if.commit             alloc,
           lsc_parity_res_if.commit        parity_res,
           lsc_otab_if.commit              otab_push,
           lsc_otab_if.commit              otab_cond,
           lsc_otab_if.commit              otab_regs,
           lsc_frame_if.reader             frame,
           lsc_commit_if.src               commit_bus,
           lsc_event_if.commit             events,
    input  logic                           cor_tvalid,
    output logic                           cor_tready,
    input  logic                    [31:0] cor_tdata
);

  localparam int unsigned AllocPorts = NumCtx;
  localparam int unsigned OtabPorts = 4;
  localparam int unsigned OtabWritePorts = 2;

  typedef logic [CommitEntries-1:0] entry_vec_t;

  // Entry state
  entry_vec_t ent_valid;
  entry_vec_t ent_has_par;
  entry_vec_t ent_has_end;
  entry_vec_t ent_has_final;
  entry_vec_t ent_timed_out;
  entry_vec_t ent_owed;

  // Entry data
  op_id_t     ent_op_id       [CommitEntries];
  patch_t     ent_target      [CommitEntries];
  pauli_t     ent_pauli       [CommitEntries];
  xform_t     ent_xform       [CommitEntries];
  logic       ent_par_value   [CommitEntries];
  round_t     ent_par_round   [CommitEntries];
  logic       ent_unreliable  [CommitEntries];
  logic       ent_time        [CommitEntries];
  pauli_t     ent_flip        [CommitEntries];
  timeout_t   ent_wait        [CommitEntries];

  // Record stage
  logic       rec_valid;
  logic       rec_session_ok;
  op_id_t     rec_id;
  entry_vec_t rec_match;
  logic       rec_final;
  logic       rec_time;
  logic       rec_not_decoded;
  pauli_t     rec_flip;

  // Decode allocations per entry
  entry_vec_t alloc_hit;
  op_id_t     alloc_op_id     [CommitEntries];
  patch_t     alloc_target    [CommitEntries];
  pauli_t     alloc_pauli     [CommitEntries];
  xform_t     alloc_xform     [CommitEntries];

  always_comb begin
    alloc_hit = '0;
    for (int e = 0; e < CommitEntries; e++) begin
      alloc_op_id[e]  = '0;
      alloc_target[e] = '0;
      alloc_pauli[e]  = PauliI;
      alloc_xform[e]  = XformIdentity;
      for (int k = 0; k < AllocPorts; k++) begin
        if (alloc.valid[k] && (alloc.entry[k] == entry_t'(e))) begin
          alloc_hit[e]    = 1'b1;
          alloc_op_id[e]  = alloc.op_id[k];
          alloc_target[e] = alloc.target[k];
          alloc_pauli[e]  = alloc.pauli[k];
          alloc_xform[e]  = frame.xform[alloc.target[k]];
        end
      end
    end
  end

  // Accept records at full rate once out of reset, but for the cycle after a
  // final record is accepted while a retire waits (see the retire below)
  logic ready_q;
  logic cor_stall_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign cor_tready = ready_q && rst_n && !cor_stall_q;

  // Match the record ID, including entries allocated in this cycle
  logic       cor_accept;
  op_id_t     cor_id;
  entry_vec_t cor_match;

  assign cor_accept = cor_tvalid && cor_tready;
  assign cor_id     = cor_tdata[RecIdLsb+:OpIdW];

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      cor_match[e] = (ent_valid[e] && (ent_op_id[e] == cor_id))
          || (alloc_hit[e] && (alloc_op_id[e] == cor_id));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= cor_accept;
    end
  end

  always_ff @(posedge clk) begin
    rec_session_ok  <= cor_tdata[RecSessionLsb+:SessionW] == session;
    rec_id          <= cor_id;
    rec_match       <= cor_match;
    rec_final       <= cor_tdata[RecFinalBit];
    rec_time        <= cor_tdata[RecTimeBit];
    rec_not_decoded <= cor_tdata[RecNotDecodedBit];
    rec_flip        <= {cor_tdata[RecFrameXBit], cor_tdata[RecFrameZBit]};
  end

  // Take the record or drop it
  entry_vec_t rec_hit;
  logic       rec_take;
  entry_vec_t take_vec;

  assign rec_hit  = rec_match & ent_valid;
  assign rec_take = rec_valid && rec_session_ok && (|rec_hit) && !(|(rec_hit & ent_has_final));
  assign take_vec = rec_take ? rec_hit : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.decoder_error <= 1'b0;
    end else begin
      events.decoder_error <= rec_valid && !rec_take;
    end
  end

  // Fold the record into its entry
  entry_vec_t final_now;
  logic       time_now  [CommitEntries];
  pauli_t     flip_now  [CommitEntries];

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      final_now[e] = ent_has_final[e] || (take_vec[e] && rec_final);
      time_now[e]  = ent_time[e] ^ (take_vec[e] && rec_time);
      flip_now[e]  = ent_flip[e] ^ (take_vec[e] ? rec_flip : PauliI);
    end
  end

  // Pick one ready entry, the one the record completes first
  entry_vec_t ready_held;
  entry_vec_t ready_regular;
  entry_vec_t ready_go;
  entry_vec_t ready_first;
  entry_vec_t commit_vec;
  logic       rec_final_staged;
  logic       retire_wait_q;
  logic       held_defer;

  // Entries that were complete before this cycle come from flops alone, so
  // their priority select runs while the record match settles. The record's
  // own entry is never among them, since a record after a final is dropped.
  // They wait a cycle for a retire that waited in the cycle before, unless a
  // final record in the record stage holds the retire off once more.
  // Timed-out entries go only when no entry with its final record is ready,
  // so that they never move the commit of an operation whose record came.
  assign ready_held = ent_valid & ent_has_par & ent_has_end & ent_has_final;
  assign ready_regular = ready_held & ~ent_timed_out;
  assign rec_final_staged = rec_valid && rec_final;
  assign held_defer = retire_wait_q && !rec_final_staged;
  assign ready_go = held_defer ? '0 : ((|ready_regular) ? ready_regular : ready_held);

  always_comb begin
    entry_vec_t below;
    below = '0;
    for (int e = 0; e < CommitEntries; e++) begin
      ready_first[e] = ready_go[e] && !below[e];
      if (e + 1 < CommitEntries) begin
        below[e+1] = below[e] || ready_go[e];
      end
    end
  end

  // Commit the record's entry when the record completes it. The match is
  // one-hot, because the IDs of held entries differ, so the completion test
  // needs no take decision first.
  logic rec_commit;

  assign rec_commit = rec_valid && rec_session_ok && rec_final
      && (|(rec_hit & ent_has_par & ent_has_end & ~ent_has_final));
  assign commit_vec = rec_commit ? rec_hit : ready_first;

  // Take a retire only in a cycle with no regular commit. A final record in
  // the record stage may commit, so it holds the retire off too. This keeps
  // the record match off the path into the scheduler's queues. A retire that
  // waited a cycle goes ahead of the complete entries, and a final record
  // accepted while it waits stalls the stream for the next cycle, so that the
  // record stage is empty in the cycle after. A retire is therefore taken in
  // the first, second or third cycle of retire_valid. A retire taken in the
  // first cycle of reset is cleared with both units.
  logic       retire_take;
  logic       retire_wait;
  entry_vec_t retire_vec;

  assign alloc.retire_ready = ready_q && !rec_final_staged && (!(|ready_held) || retire_wait_q);
  assign retire_take = alloc.retire_valid && alloc.retire_ready;
  assign retire_wait = alloc.retire_valid && !retire_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wait_q <= 1'b0;
      cor_stall_q   <= 1'b0;
    end else begin
      retire_wait_q <= retire_wait;
      cor_stall_q   <= retire_wait && cor_accept && cor_tdata[RecFinalBit];
    end
  end

  // Tag a retire with the round of the cycle in which the scheduler loaded it,
  // the cycle before its first cycle of retire_valid, held while it waits
  round_t retire_round_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_round_q <= '0;
    end else if (!retire_wait) begin
      retire_round_q <= cadence.round;
    end
  end

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      retire_vec[e] = retire_take && alloc.retire_entry_valid
          && (alloc.retire_entry == entry_t'(e));
    end
  end

  // Select the committed entry. The fields of the oldest held entry and of
  // the record's own entry are read from flops, and only the record's commit
  // picks between them.
  commit_t    held_commit;
  frame_upd_t held_upd;
  commit_t    rec_commit_data;
  frame_upd_t rec_upd;
  commit_t    commit_next;
  frame_upd_t upd_next;

  logic       held_owed;

  always_comb begin
    logic outcome;
    outcome = 1'b0;
    held_commit = '0;
    held_upd = '0;
    held_owed = 1'b0;
    for (int e = 0; e < CommitEntries; e++) begin
      if (ready_first[e]) begin
        held_owed              = ent_owed[e];
        outcome                = ent_par_value[e] ^ ent_time[e];
        held_commit.op_id      = ent_op_id[e];
        held_commit.outcome    = outcome;
        held_commit.unreliable = ent_unreliable[e];
        held_commit.round      = ent_par_round[e];
        held_upd.patch         = ent_target[e];
        held_upd.pauli         = (outcome ? ent_pauli[e] : PauliI) ^ ent_flip[e];
        held_upd.xform         = ent_xform[e];
      end
    end
  end

  always_comb begin
    logic outcome;
    outcome = 1'b0;
    rec_commit_data = '0;
    rec_upd = '0;
    for (int e = 0; e < CommitEntries; e++) begin
      if (rec_hit[e]) begin
        outcome                    = ent_par_value[e] ^ ent_time[e] ^ rec_time;
        rec_commit_data.op_id      = ent_op_id[e];
        rec_commit_data.outcome    = outcome;
        rec_commit_data.unreliable = ent_unreliable[e] || rec_not_decoded;
        rec_commit_data.round      = ent_par_round[e];
        rec_upd.patch              = ent_target[e];
        rec_upd.pauli              = (outcome ? ent_pauli[e] : PauliI) ^ ent_flip[e] ^ rec_flip;
        rec_upd.xform              = ent_xform[e];
      end
    end
  end

  assign commit_next = rec_commit ? rec_commit_data : held_commit;
  assign upd_next    = rec_commit ? rec_upd : held_upd;

  // Commit a retired ID with outcome 0, unreliable, in the round of its request
  logic    commit_any;
  commit_t retire_data;
  commit_t commit_data;

  assign commit_any = (|commit_vec) || retire_take;

  assign retire_data = '{
          op_id: alloc.retire_op_id,
          outcome: 1'b0,
          unreliable: 1'b1,
          round: retire_round_q
      };
  assign commit_data = retire_take ? retire_data : commit_next;

  // Give the log the commit of this cycle, so that it appends at the commit
  // edge, as the outcome table does
  assign commit_bus.log_valid = commit_any;
  assign commit_bus.log_data = commit_data;

  // Register the broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_bus.valid     <= 1'b0;
      commit_bus.data      <= '0;
      commit_bus.upd_valid <= 1'b0;
      commit_bus.upd       <= '0;
    end else begin
      commit_bus.valid     <= commit_any;
      commit_bus.data      <= commit_data;
      commit_bus.upd_valid <= (|commit_vec) && (upd_next.pauli != PauliI);
      commit_bus.upd       <= upd_next;
    end
  end

  // Collect parity reports per entry
  entry_vec_t par_hit;
  entry_vec_t end_hit;
  entry_vec_t era_hit;
  logic       par_value [CommitEntries];
  logic       par_erased[CommitEntries];
  round_t     par_round [CommitEntries];

  always_comb begin
    par_hit = '0;
    end_hit = '0;
    era_hit = '0;
    for (int e = 0; e < CommitEntries; e++) begin
      par_value[e]  = 1'b0;
      par_erased[e] = 1'b0;
      par_round[e]  = '0;
      for (int c = 0; c < NumCtx; c++) begin
        if (parity_res.par_valid[c] && (parity_res.par_entry[c] == entry_t'(e))) begin
          par_hit[e]    = 1'b1;
          par_value[e]  = parity_res.par_value[c];
          par_erased[e] = parity_res.par_erased[c];
          par_round[e]  = parity_res.par_round[c];
        end
        if (parity_res.end_valid[c] && (parity_res.end_entry[c] == entry_t'(e))) begin
          end_hit[e] = 1'b1;
        end
        if (parity_res.era_valid[c] && (parity_res.era_entry[c] == entry_t'(e))) begin
          era_hit[e] = 1'b1;
        end
      end
    end
  end

  // Time out an entry whose final record has not come once the boundaries
  // since its last active round closed reach the timeout. The count is
  // compared as at least, so that a lowered timeout still catches entries
  // that have passed it. An end report in a phase-0 cycle closed its round in
  // the cycle before, so that boundary already counts.
  entry_vec_t closed_now;
  entry_vec_t timeout_now;
  timeout_t wait_next[CommitEntries];

  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      closed_now[e] = ent_has_end[e] || end_hit[e];
      wait_next[e]  = end_hit[e] ? '0 : ent_wait[e];
      if (cadence.boundary && closed_now[e] && wait_next[e] != '1) begin
        wait_next[e] = wait_next[e] + 1'b1;
      end
      timeout_now[e] = cadence.boundary && ent_valid[e] && closed_now[e] && !final_now[e]
          && wait_next[e] >= record_timeout;
    end
  end

  // Keep a timed-out entry owing its record until a final record of its ID
  // reaches the record stage or software clears the owed bits
  entry_vec_t late_final;

  assign late_final = (rec_valid && rec_session_ok && rec_final) ? rec_hit : '0;

  // Count a timed-out entry when it commits, which is one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.record_timeout <= 1'b0;
    end else begin
      events.record_timeout <= |(commit_vec & ent_timed_out);
    end
  end

  // Update entry state
  entry_vec_t valid_kept;
  entry_vec_t valid_next;

  assign valid_kept = alloc_hit | (ent_valid & ~commit_vec);
  assign valid_next = valid_kept & ~retire_vec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_valid     <= '0;
      ent_has_par   <= '0;
      ent_has_end   <= '0;
      ent_has_final <= '0;
      ent_timed_out <= '0;
      ent_owed      <= '0;
    end else begin
      ent_valid     <= valid_next;
      ent_has_par   <= ~alloc_hit & (ent_has_par | par_hit);
      ent_has_end   <= ~alloc_hit & (ent_has_end | end_hit);
      ent_has_final <= ~alloc_hit & (final_now | timeout_now);
      ent_timed_out <= ~alloc_hit & (ent_timed_out | timeout_now);
      ent_owed      <= ~alloc_hit & ~late_final & (clear_owed ? '0 : (ent_owed | timeout_now));
    end
  end

  // Update entry data
  always_ff @(posedge clk) begin
    for (int e = 0; e < CommitEntries; e++) begin
      if (alloc_hit[e]) begin
        ent_op_id[e]      <= alloc_op_id[e];
        ent_target[e]     <= alloc_target[e];
        ent_pauli[e]      <= alloc_pauli[e];
        ent_xform[e]      <= alloc_xform[e];
        ent_unreliable[e] <= 1'b0;
        ent_time[e]       <= 1'b0;
        ent_flip[e]       <= PauliI;
        ent_wait[e]       <= '0;
      end else begin
        ent_time[e] <= time_now[e];
        ent_flip[e] <= flip_now[e];
        ent_wait[e] <= wait_next[e];
        ent_unreliable[e] <= ent_unreliable[e] || era_hit[e] || (par_hit[e] && par_erased[e])
            || (take_vec[e] && rec_not_decoded) || timeout_now[e];
        if (par_hit[e]) begin
          ent_par_value[e] <= par_value[e];
          ent_par_round[e] <= par_round[e];
        end
      end
    end
  end

  // Count free entries and list the first four
  typedef logic [AllocPorts:0] tally_t;

  localparam int unsigned TallyLevels = $clog2(CommitEntries);

  entry_vec_t            base_free;
  tally_t                tally           [TallyLevels+1] [CommitEntries];
  tally_t                base_below      [CommitEntries];
  logic       [EntryW:0] base_count;
  entry_t                base_idx        [   AllocPorts];
  entry_vec_t            freed;
  logic                  freed_any;
  tally_t                freed_below;
  entry_t                freed_idx;
  logic       [EntryW:0] free_count_next;
  entry_t                free_idx_next   [   AllocPorts];

  // Add two counts held as thermometers
  function automatic tally_t tally_add(tally_t a, tally_t b);
    tally_add = '0;
    for (int j = 0; j <= AllocPorts; j++) begin
      for (int i = 0; i <= j; i++) begin
        tally_add[j] |= a[i] & b[j-i];
      end
    end
  endfunction

  // List the entries that are free without this cycle's commit first, then
  // slot the committed entry in at its rank. The ranks are counted from flops
  // alone, so the commit select only steers a short merge. An entry taken in
  // phase 1 leaves the list one cycle late, which the grant never sees,
  // because it reads the list in the phase-0 cycle alone. A retired entry
  // counts free one cycle late, so that the free list does not wait on the
  // retire handshake.
  assign base_free = ~ent_valid;
  assign freed = commit_vec;

  // Count free entries below each entry
  // Each rank is a thermometer that saturates at the list length (bit j is set
  // when at least j entries are free), summed by a prefix tree of depth four.
  // A binary count per entry ripples through too many adders for the clock.
  always_comb begin
    for (int e = 0; e < CommitEntries; e++) begin
      tally[0][e] = tally_t'({base_free[e], 1'b1});
    end
    for (int l = 0; l < TallyLevels; l++) begin
      for (int e = 0; e < CommitEntries; e++) begin
        tally[l+1][e] = tally[l][e];
      end
      for (int e = 1 << l; e < CommitEntries; e++) begin
        tally[l+1][e] = tally_add(tally[l][e], tally[l][e-(1<<l)]);
      end
    end
  end

  always_comb begin
    base_below[0] = tally_t'(1);
    for (int e = 1; e < CommitEntries; e++) begin
      base_below[e] = tally[TallyLevels][e-1];
    end
  end

  assign base_count = (EntryW + 1)'($countones(base_free));

  // Pick the free entry of each rank
  always_comb begin
    for (int k = 0; k < AllocPorts; k++) begin
      base_idx[k] = '0;
      for (int e = 0; e < CommitEntries; e++) begin
        if (base_free[e] && base_below[e][k] && !base_below[e][k+1]) begin
          base_idx[k] |= entry_t'(e);
        end
      end
    end
  end

  always_comb begin
    freed_any   = |freed;
    freed_below = '0;
    freed_idx   = '0;
    for (int e = 0; e < CommitEntries; e++) begin
      if (freed[e]) begin
        freed_below |= base_below[e];
        freed_idx |= entry_t'(e);
      end
    end
  end

  // Merge the committed entry into the list
  always_comb begin
    free_count_next  = base_count + (EntryW + 1)'(freed_any);
    free_idx_next[0] = (freed_any && !freed_below[1]) ? freed_idx : base_idx[0];
    for (int k = 1; k < AllocPorts; k++) begin
      free_idx_next[k] = base_idx[k];
      if (freed_any && freed_below[k] && !freed_below[k+1]) begin
        free_idx_next[k] = freed_idx;
      end else if (freed_any && !freed_below[k]) begin
        free_idx_next[k] = base_idx[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc.free_count <= (EntryW + 1)'(CommitEntries);
      for (int k = 0; k < AllocPorts; k++) begin
        alloc.free_idx[k] <= entry_t'(k);
      end
    end else begin
      alloc.free_count <= free_count_next;
      for (int k = 0; k < AllocPorts; k++) begin
        alloc.free_idx[k] <= free_idx_next[k];
      end
    end
  end

  // Outcome table
  op_id_t    otab_id [OtabPorts];
  otab_row_t otab_row[OtabPorts];

  assign otab_id[0] = otab_push.id[0];
  assign otab_id[1] = otab_cond.id[0];
  assign otab_id[2] = otab_cond.id[1];
  assign otab_id[3] = otab_regs.id[0];

  // Write the record's commit through a port of its own, and a held entry's
  // or a retire through the other, so that each row compares IDs that come
  // from flops and only the late record commit picks the port
  logic    otab_valid[OtabWritePorts];
  commit_t otab_data [OtabWritePorts];
  logic    otab_owed [OtabWritePorts];

  assign otab_valid[0] = rec_commit;
  assign otab_data[0]  = rec_commit_data;
  assign otab_owed[0]  = 1'b0;
  assign otab_valid[1] = ((|ready_go) && !rec_commit) || retire_take;
  assign otab_data[1]  = retire_take ? retire_data : held_commit;
  assign otab_owed[1]  = held_owed && !retire_take;

  // Update the table at the commit edge, so that a push in the next cycle finds
  // the ID free, a cycle ahead of the broadcast
  lsc_commit_otab #(
      .ReadPorts (OtabPorts),
      .WritePorts(OtabWritePorts)
  ) u_otab (
      .clk         (clk),
      .rst_n       (rst_n),
      .set_valid   (otab_push.set_valid),
      .set_id      (otab_push.set_id),
      .commit_valid(otab_valid),
      .commit_data (otab_data),
      .commit_owed (otab_owed),
      .settle_valid(rec_valid && rec_session_ok && rec_final),
      .settle_id   (rec_id),
      .clear_owed  (clear_owed),
      .rd_id       (otab_id),
      .rd_row      (otab_row)
  );

  // Only the scheduler's push port sets rows
  logic unused_set;
  assign unused_set = ^{otab_cond.set_valid, otab_cond.set_id, otab_regs.set_valid, otab_regs.set_id};

  assign otab_push.row[0] = otab_row[0];
  assign otab_cond.row[0] = otab_row[1];
  assign otab_cond.row[1] = otab_row[2];
  assign otab_regs.row[0] = otab_row[3];

endmodule
