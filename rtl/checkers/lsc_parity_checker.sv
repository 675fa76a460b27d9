// Parity unit assertions

module lsc_parity_checker
  import lsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      boundary,
    input round_t                    open_round,
    input logic                      plan_valid,
    input round_t                    plan_round,
    input ctx_plan_t                 plan_ctx    [  NumCtx],
    input ctx_link_t                 plan_xlink  [  NumCtx],
    input logic                      beat_valid  [NumLanes],
    input word_idx_t                 beat_word   [NumLanes],
    input round_t                    beat_round,
    input logic                      erase_valid,
    input round_t                    erase_round,
    input word_vec_t                 erase_words,
    input word_vec_t                 ctx_words   [  NumCtx],
    input logic                      par_valid   [  NumCtx],
    input entry_t                    par_entry   [  NumCtx],
    input logic                      par_erased  [  NumCtx],
    input round_t                    par_round   [  NumCtx],
    input logic                      era_valid   [  NumCtx],
    input entry_t                    era_entry   [  NumCtx],
    input logic                      end_valid   [  NumCtx],
    input entry_t                    end_entry   [  NumCtx],
    input logic         [NumCtx-1:0] ctx_done,
    input logic         [       7:0] link_timeout,
    input link_report_t              tx_report   [NumLinks][NumLinkTags],
    input logic                      hello       [NumLinks],
    input logic                      settle      [  NumCtx],
    input logic                      settle_par  [  NumCtx],
    input logic                      round_erased[  NumCtx],
    input link_report_t              rx_report   [NumLinks][NumLinkTags],
    input logic                      round_start,
    input logic                      round_active[  NumCtx],
    input logic                      round_entry [  NumCtx],
    input ctx_link_t                 round_xlink [  NumCtx],
    input logic                      pair_start  [  NumCtx],
    input logic                      pair_run    [  NumCtx],
    input logic                      pair_owner  [  NumCtx],
    input logic                      pair_west   [  NumCtx],
    input link_tag_t                 pair_tag    [  NumCtx],
    input logic                      pair_epoch  [  NumCtx]
);

  localparam int unsigned LatencyMax = 4;
  localparam int unsigned PlanSlots = 4;
  localparam int unsigned PlanSlotW = $clog2(PlanSlots);

  // Worst parity latency seen, counted in edges from the edge that accepted
  // the last seam beat. The ingest register adds one edge ahead of this port,
  // so a beat seen here in cycle t and a parity in cycle t+3 count as 4.
  int unsigned worst_latency;
  int unsigned latency_count;

  int unsigned cycle;
  logic        slot_valid    [PlanSlots];
  round_t      slot_round    [PlanSlots];
  ctx_plan_t   slot_ctx      [PlanSlots] [NumCtx];
  ctx_link_t   slot_xlink    [PlanSlots] [NumCtx];
  word_vec_t   seen;
  logic        seam_seen     [   NumCtx];
  int unsigned seam_cycle    [   NumCtx];
  logic        par_done      [   NumCtx];
  logic        drain_q;
  word_vec_t   erase_q;

  // Count cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Keep the plans of the last rounds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < PlanSlots; s++) begin
        slot_valid[s] <= 1'b0;
      end
    end else if (plan_valid) begin
      slot_valid[plan_round[PlanSlotW-1:0]] <= 1'b1;
      slot_round[plan_round[PlanSlotW-1:0]] <= plan_round;
      slot_ctx[plan_round[PlanSlotW-1:0]]   <= plan_ctx;
      slot_xlink[plan_round[PlanSlotW-1:0]] <= plan_xlink;
    end
  end

  // Plans of the open round and the one after it
  round_t    next_round;
  logic      open_known;
  logic      next_known;
  ctx_plan_t open_plan  [NumCtx];
  ctx_plan_t next_plan  [NumCtx];
  ctx_link_t open_xlink [NumCtx];

  assign next_round = open_round + round_t'(1);
  assign open_known = slot_valid[open_round[PlanSlotW-1:0]]
      && (slot_round[open_round[PlanSlotW-1:0]] == open_round);
  assign next_known = slot_valid[next_round[PlanSlotW-1:0]]
      && (slot_round[next_round[PlanSlotW-1:0]] == next_round);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      open_plan[c]  = open_known ? slot_ctx[open_round[PlanSlotW-1:0]][c] : '0;
      next_plan[c]  = next_known ? slot_ctx[next_round[PlanSlotW-1:0]][c] : '0;
      open_xlink[c] = open_known ? slot_xlink[open_round[PlanSlotW-1:0]][c] : '0;
    end
  end

  // Follow cross-instance pairings from their first plan to their release
  localparam int unsigned MaxRounds = 32;

  logic        x_busy      [NumCtx];
  logic        x_owner     [NumCtx];
  logic        x_west      [NumCtx];
  link_tag_t   x_tag       [NumCtx];
  logic        x_broken    [NumCtx];
  logic        local_ctx   [NumCtx];
  logic        tx_now      [NumCtx];
  int unsigned p_opened    [NumCtx];
  int unsigned p_sent      [NumCtx];
  logic        p_split_sent[NumCtx];
  logic        p_merge_over[NumCtx];
  int unsigned o_opened    [NumCtx];
  int unsigned o_settled   [NumCtx];
  int unsigned o_ends      [NumCtx];
  logic        o_due_valid [NumCtx] [MaxRounds];
  int unsigned o_due       [NumCtx] [MaxRounds];
  logic        owner_round [NumCtx];
  logic        own_split   [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      local_ctx[c] = !x_busy[c] && (open_xlink[c].role == RoleLocal);
      tx_now[c] = x_busy[c] && !x_owner[c] && tx_report[x_west[c]][x_tag[c]].valid;
      owner_round[c] = x_busy[c] && x_owner[c] && open_plan[c].active
          && (open_plan[c].entry_valid || open_xlink[c].split_round)
          && (open_xlink[c].role == RoleOwner);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        x_busy[c]   <= 1'b0;
        x_broken[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (ctx_done[c]) begin
          x_busy[c] <= 1'b0;
        end else if (plan_valid && plan_ctx[c].active && (plan_xlink[c].role != RoleLocal)
            && !x_busy[c]) begin
          x_busy[c] <= 1'b1;
          x_owner[c] <= plan_xlink[c].role == RoleOwner;
          x_west[c] <= plan_xlink[c].link_west;
          x_tag[c] <= plan_xlink[c].tag;
          x_broken[c] <= 1'b0;
          p_opened[c] <= 0;
          p_sent[c] <= 0;
          p_split_sent[c] <= 1'b0;
          p_merge_over[c] <= 1'b0;
          o_opened[c] <= 0;
          o_settled[c] <= 0;
          o_ends[c] <= 0;
          own_split[c] <= 1'b0;
          for (int k = 0; k < MaxRounds; k++) begin
            o_due_valid[c][k] <= 1'b0;
          end
        end else if (x_busy[c]) begin
          if (hello[x_west[c]]) begin
            x_broken[c] <= 1'b1;
          end
          // A partner reports its merge rounds and its split round, and
          // none of the merged rounds after its last merge round.
          if (boundary && open_plan[c].active && (open_xlink[c].role == RolePartner)) begin
            if (open_xlink[c].split_round || !p_merge_over[c]) begin
              p_opened[c] <= p_opened[c] + 1;
            end
            if (open_plan[c].last_round) begin
              p_merge_over[c] <= 1'b1;
            end
          end
          if (tx_now[c]) begin
            p_sent[c] <= p_sent[c] + 1;
            if (tx_report[x_west[c]][x_tag[c]].split) begin
              p_split_sent[c] <= 1'b1;
            end
          end
          if (boundary && owner_round[c]) begin
            o_opened[c]  <= o_opened[c] + 1;
            own_split[c] <= !open_plan[c].entry_valid;
          end
          if (settle[c]) begin
            o_settled[c] <= o_settled[c] + 1;
          end
          if (end_valid[c] && x_owner[c]) begin
            o_ends[c] <= o_ends[c] + 1;
          end
          // A round never times out before an older one, so its due cycle is
          // at least that of the round before it.
          if (erase_valid && owner_round[c] && (o_opened[c] > 0) && (o_opened[c] <= MaxRounds))
          begin
            o_due_valid[c][o_opened[c]-1] <= 1'b1;
            o_due[c][o_opened[c]-1] <= cycle + 32'(link_timeout);
            if ((o_opened[c] > 1) && (o_due[c][o_opened[c]-2] > cycle + 32'(link_timeout))) begin
              o_due[c][o_opened[c]-1] <= o_due[c][o_opened[c]-2];
            end
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_xlink

    // Partner reports
    a_partner_round_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        boundary && x_busy[c] && !x_owner[c] && !x_broken[c]
        |-> p_sent[c] + 32'(tx_now[c]) == p_opened[c]);

    a_partner_report_has_round :
    assert property (@(posedge clk) disable iff (!rst_n) tx_now[c] |-> p_sent[c] < p_opened[c]);

    a_partner_report_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_now[c] |-> tx_report[x_west[c]][x_tag[c]].partial
        == ((p_sent[c] == 0) || tx_report[x_west[c]][x_tag[c]].split));

    a_partner_split_last :
    assert property (@(posedge clk) disable iff (!rst_n) tx_now[c] |-> !p_split_sent[c]);

    a_partner_quiet_after_hello :
    assert property (@(posedge clk) disable iff (!rst_n) tx_now[c] |-> !x_broken[c]);

    // Owner settlement
    a_owner_settle_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        settle[c] |-> x_busy[c] && x_owner[c] && (o_settled[c] < o_opened[c]));

    // The merge's active rounds end before the split's, also when a HELLO
    // splits the merge ahead of its planned last round
    a_owner_merge_ends_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_done[c] && x_busy[c] && x_owner[c] |-> o_ends[c] == 1 && (end_valid[c] || own_split[c]));

    a_owner_settle_by_timeout :
    assert property (@(posedge clk) disable iff (!rst_n)
        x_busy[c] && x_owner[c] && (o_settled[c] < o_opened[c]) && (o_settled[c] < MaxRounds)
        && o_due_valid[c][o_settled[c]] |-> cycle <= o_due[c][o_settled[c]]);

    a_owner_round_planned :
    assert property (@(posedge clk) disable iff (!rst_n)
        boundary && open_plan[c].active && (open_xlink[c].role == RoleOwner)
        |-> x_busy[c] && x_owner[c]);

  end

  // Seam events for the testbench's cross-boundary latency monitor
  logic partial_sent  [NumCtx];
  logic partial_erased[NumCtx];
  logic joint_parity  [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      partial_sent[c]   = tx_now[c] && tx_report[x_west[c]][x_tag[c]].partial;
      partial_erased[c] = tx_report[x_west[c]][x_tag[c]].erased;
      joint_parity[c]   = par_valid[c] && x_busy[c] && x_owner[c];
    end
  end

  // Every report sent belongs to a partner pairing
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    for (genvar t = 0; t < NumLinkTags; t++) begin : g_tag
      logic paired;

      always_comb begin
        paired = 1'b0;
        for (int c = 0; c < NumCtx; c++) begin
          paired |= x_busy[c] && !x_owner[c] && (x_west[c] == l[0]) && (x_tag[c] == link_tag_t'(t));
        end
      end

      a_report_paired :
      assert property (@(posedge clk) disable iff (!rst_n) tx_report[l][t].valid |-> paired);
    end
  end

  // Reset of this block while it runs a merge across the boundary, and the
  // HELLO of the neighbor's reset reaching such a merge
  logic cross_running;
  logic cross_hello;

  always_comb begin
    cross_running = 1'b0;
    cross_hello   = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      cross_running |= x_busy[c];
      cross_hello |= x_busy[c] && hello[x_west[c]];
    end
  end

  c_reset_in_cross_merge :
  cover property (@(posedge clk) rst_n && cross_running ##1 !rst_n);

  c_hello_in_cross_merge :
  cover property (@(posedge clk) disable iff (!rst_n) cross_hello);

  a_timeout_floor :
  assert property (@(posedge clk) disable iff (!rst_n) link_timeout >= 8'(LinkTimeoutMin));

  // Track written words and seam beats of the window
  word_vec_t beat_words;
  logic      seam_beat  [NumCtx];

  always_comb begin
    beat_words = '0;
    for (int c = 0; c < NumCtx; c++) begin
      seam_beat[c] = 1'b0;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (beat_valid[l]) begin
        beat_words[beat_word[l]] = 1'b1;
        for (int c = 0; c < NumCtx; c++) begin
          seam_beat[c] |= ctx_words[c][beat_word[l]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen    <= '0;
      drain_q <= 1'b0;
      erase_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        seam_seen[c]  <= 1'b0;
        seam_cycle[c] <= 0;
        par_done[c]   <= 1'b0;
      end
    end else begin
      seen    <= boundary ? '0 : (seen | beat_words);
      drain_q <= erase_valid;
      erase_q <= erase_words;
      for (int c = 0; c < NumCtx; c++) begin
        if (boundary) begin
          seam_seen[c] <= 1'b0;
          par_done[c]  <= 1'b0;
        end else begin
          if (seam_beat[c]) begin
            seam_seen[c]  <= 1'b1;
            seam_cycle[c] <= cycle;
          end
          if (par_valid[c]) begin
            par_done[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Measure the latency of every parity closed by its last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      worst_latency <= 0;
      latency_count <= 0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (par_valid[c] && !par_erased[c] && seam_seen[c] && local_ctx[c]) begin
          latency_count <= latency_count + 1;
          if (cycle - seam_cycle[c] + 1 > worst_latency) begin
            worst_latency <= cycle - seam_cycle[c] + 1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx

    // Parity latency
    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        par_valid[c] && !par_erased[c] && seam_seen[c] && local_ctx[c]
        |-> cycle - seam_cycle[c] + 1 <= LatencyMax);

    // Parity reports
    a_par_planned :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        par_valid[c] |-> open_plan[c].active && open_plan[c].entry_valid
        && open_plan[c].parity_round && (par_entry[c] == open_plan[c].entry));

    a_par_round :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] && par_valid[c] |-> par_round[c] == open_round);

    a_par_once :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] && par_valid[c] |-> !par_done[c]);

    a_par_complete :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        par_valid[c] && !par_erased[c] |-> (ctx_words[c] & ~seen) == '0);

    a_par_erased :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        par_valid[c] && par_erased[c] |-> drain_q && ((ctx_words[c] & (erase_q | ~seen)) != '0));

    a_par_by_drain :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        drain_q && open_plan[c].active && open_plan[c].entry_valid && open_plan[c].parity_round
        |-> par_done[c] || par_valid[c]);

    // Erasure and end reports at the drain
    a_era_at_drain :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        era_valid[c] |-> drain_q && open_plan[c].active && open_plan[c].entry_valid
        && (era_entry[c] == open_plan[c].entry));

    a_era_when_erased :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        drain_q && open_plan[c].active && open_plan[c].entry_valid
        |-> era_valid[c] == ((ctx_words[c] & (erase_q | ~seen)) != '0));

    a_end_at_drain :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        end_valid[c] |-> drain_q && open_plan[c].active && open_plan[c].entry_valid
        && open_plan[c].last_round && (end_entry[c] == open_plan[c].entry));

    a_end_when_last :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        drain_q && open_plan[c].active && open_plan[c].entry_valid && open_plan[c].last_round
        |-> end_valid[c]);

    // Context release
    a_done_when_inactive :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] &&
        drain_q |-> ctx_done[c] == (open_plan[c].active && !next_plan[c].active));

    a_done_at_drain :
    assert property (@(posedge clk) disable iff (!rst_n) local_ctx[c] && ctx_done[c] |-> drain_q);

    // Quiet after reset
    a_quiet_after_reset :
    assert property (@(posedge clk) !rst_n |=> !par_valid[c] && !era_valid[c] && !end_valid[c] && !ctx_done[c]);

  end

  // Inputs from the ingest unit
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    a_beat_open_round :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[l] |-> beat_round == open_round);
  end

  a_erase_open_round :
  assert property (@(posedge clk) disable iff (!rst_n) erase_valid |-> erase_round == open_round);

  // Twins of the cross-instance report proof. An owner pairing uses each
  // report of its epoch for one round at most, settles only rounds that have
  // begun, and gives the combined parity of a round once.
  for (genvar c = 0; c < NumCtx; c++) begin : g_report_twin
    int unsigned reports_left;
    int unsigned rounds_left;
    logic        report_now;
    logic        round_now;
    logic        clean_now;
    logic        par_given;

    assign report_now = pair_run[c] && pair_owner[c] && rx_report[pair_west[c]][pair_tag[c]].valid
        && rx_report[pair_west[c]][pair_tag[c]].epoch == pair_epoch[c];
    assign round_now = round_start && round_active[c]
        && (round_entry[c] || round_xlink[c].split_round) && round_xlink[c].role == RoleOwner;
    assign clean_now = settle[c] && !round_erased[c];

    always_ff @(posedge clk) begin
      if (!rst_n || pair_start[c]) begin
        reports_left <= 0;
        rounds_left  <= 0;
        par_given    <= 1'b0;
      end else begin
        reports_left <= reports_left + (report_now ? 1 : 0)
            - (clean_now && reports_left + (report_now ? 1 : 0) != 0 ? 1 : 0);
        rounds_left <= rounds_left + (round_now ? 1 : 0) - (settle[c] && rounds_left != 0 ? 1 : 0);
        par_given <= !settle[c] && (par_given || settle_par[c]);
      end
    end

    a_report_once :
    assert property (@(posedge clk) disable iff (!rst_n) clean_now |-> reports_left != 0 || report_now)
    else $error("parity: context %0d settled a clean round with no report left", c);

    a_settle_begun :
    assert property (@(posedge clk) disable iff (!rst_n) settle[c] |-> rounds_left != 0)
    else $error("parity: context %0d settled a round that had not begun", c);

    a_partial_once :
    assert property (@(posedge clk) disable iff (!rst_n) settle_par[c] |-> !par_given)
    else $error("parity: context %0d gave the parity of one round twice", c);
  end

endmodule

bind lsc_parity lsc_parity_checker u_parity_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .boundary    (cadence.boundary),
    .open_round  (cadence.open_round),
    .plan_valid  (plan.valid),
    .plan_round  (plan.round),
    .plan_ctx    (plan.ctx),
    .plan_xlink  (plan.xlink),
    .beat_valid  (beats.valid),
    .beat_word   (beats.word),
    .beat_round  (beats.round),
    .erase_valid (beats.erase_valid),
    .erase_round (beats.erase_round),
    .erase_words (beats.erase_words),
    .ctx_words   (lane_map.ctx_words),
    .par_valid   (parity_res.par_valid),
    .par_entry   (parity_res.par_entry),
    .par_erased  (parity_res.par_erased),
    .par_round   (parity_res.par_round),
    .era_valid   (parity_res.era_valid),
    .era_entry   (parity_res.era_entry),
    .end_valid   (parity_res.end_valid),
    .end_entry   (parity_res.end_entry),
    .ctx_done    (parity_res.ctx_done),
    .link_timeout(cadence.link_timeout),
    .tx_report   (link_rep.tx_report),
    .hello       (link_rep.hello),
    .settle      (settle),
    .settle_par  (settle_par),
    .round_erased(settle_erased),
    .rx_report   (link_rep.rx_report),
    .round_start (open_start),
    .round_active(open_active),
    .round_entry (open_entry_valid),
    .round_xlink (open_xlink),
    .pair_start  (u_xlink.new_pair),
    .pair_run    (u_xlink.pair_run),
    .pair_owner  (u_xlink.pair_owner),
    .pair_west   (u_xlink.pair_west),
    .pair_tag    (u_xlink.pair_tag),
    .pair_epoch  (u_xlink.pair_epoch)
);
