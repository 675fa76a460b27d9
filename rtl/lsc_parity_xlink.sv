// Cross-instance reports and settlement

module lsc_parity_xlink
  import lsc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic         [7:0] link_timeout,
    input  logic               plan_valid,
    input  logic               plan_active      [  NumCtx],
    input  ctx_link_t          plan_xlink       [  NumCtx],
    input  logic               open_start,
    input  round_t             open_round,
    input  logic               open_active      [  NumCtx],
    input  logic               open_entry_valid [  NumCtx],
    input  entry_t             open_entry       [  NumCtx],
    input  logic               open_parity_round[  NumCtx],
    input  logic               open_last_round  [  NumCtx],
    input  ctx_link_t          open_xlink       [  NumCtx],
    input  logic               win_valid,
    input  round_t             win_round,
    input  logic               win_active       [  NumCtx],
    input  logic               win_parity_round [  NumCtx],
    input  ctx_link_t          win_xlink        [  NumCtx],
    input  logic               closed           [  NumCtx],
    input  logic               close            [  NumCtx],
    input  logic               close_parity     [  NumCtx],
    input  logic               close_erased     [  NumCtx],
    input  logic               drain,
    input  link_report_t       rx_report        [NumLinks][NumLinkTags],
    input  logic               hello            [NumLinks],
    output link_report_t       tx_report        [NumLinks][NumLinkTags],
    output logic               settle           [  NumCtx],
    output logic               settle_par       [  NumCtx],
    output logic               settle_value     [  NumCtx],
    output logic               settle_erased    [  NumCtx],
    output logic               settle_era       [  NumCtx],
    output logic               settle_end       [  NumCtx],
    output entry_t             settle_entry     [  NumCtx],
    output round_t             settle_round     [  NumCtx],
    output logic               done             [  NumCtx],
    output link_err_t          link_errors
);

  // Pending rounds per owner context, and read-out timers by round. No more
  // than five rounds can wait at once, because a timeout ends at most 318
  // cycles after its window opens.
  localparam int unsigned Pending = 8;
  localparam int unsigned PendingW = $clog2(Pending);
  localparam int unsigned IndexW = DistW + 1;

  typedef logic [PendingW-1:0] pending_idx_t;
  typedef logic [IndexW-1:0] index_t;

  // Pairing of each context
  logic               pair_run     [  NumCtx];
  logic               pair_owner   [  NumCtx];
  logic               pair_west    [  NumCtx];
  link_tag_t          pair_tag     [  NumCtx];
  logic               pair_epoch   [  NumCtx];
  logic               pair_broken  [  NumCtx];

  // Owner round counters
  index_t             begun        [  NumCtx];
  index_t             settled      [  NumCtx];
  index_t             reports      [  NumCtx];
  logic               tail_live    [  NumCtx];

  // Owner contexts whose next planned round is a split round
  logic               next_split   [  NumCtx];

  // Partner rounds: merged rounds after the last merge round go unreported
  logic               merge_over   [  NumCtx];
  logic               win_reported [  NumCtx];

  // Owner rounds waiting to settle
  pending_idx_t       slot_round   [  NumCtx] [    Pending];
  entry_t             slot_entry   [  NumCtx] [    Pending];
  logic               slot_has_id  [  NumCtx] [    Pending];
  logic               slot_partial [  NumCtx] [    Pending];
  logic               slot_split   [  NumCtx] [    Pending];
  logic               slot_last    [  NumCtx] [    Pending];
  logic               slot_own_in  [  NumCtx] [    Pending];
  logic               slot_own_par [  NumCtx] [    Pending];
  logic               slot_own_era [  NumCtx] [    Pending];
  logic               slot_drained [  NumCtx] [    Pending];

  // Report of the head round that came before its own close
  logic               held         [  NumCtx];
  logic               par_sent     [  NumCtx];
  logic               held_parity  [  NumCtx];
  logic               held_erased  [  NumCtx];

  // Epoch of the last settled pairing per link and tag
  logic               last_epoch   [NumLinks] [NumLinkTags];

  // Read-out timers
  logic               timer_armed  [ Pending];
  logic               timer_expired[ Pending];
  logic         [7:0] timer_count  [ Pending];
  logic               timer_fire   [ Pending];

  // Timers and slots take the low bits of the round
  logic               unused_round;
  assign unused_round = ^open_round[RoundW-1:PendingW];

  // Fire each timer in the cycle of phase D+3+T
  always_comb begin
    for (int j = 0; j < Pending; j++) begin
      timer_fire[j] = timer_armed[j] && (timer_count[j] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < Pending; j++) begin
        timer_armed[j]   <= 1'b0;
        timer_expired[j] <= 1'b0;
        timer_count[j]   <= '0;
      end
    end else begin
      for (int j = 0; j < Pending; j++) begin
        if (open_start && (open_round[PendingW-1:0] == pending_idx_t'(j))) begin
          timer_armed[j]   <= 1'b0;
          timer_expired[j] <= 1'b0;
        end else if (drain && (win_round[PendingW-1:0] == pending_idx_t'(j))) begin
          timer_armed[j] <= 1'b1;
          timer_count[j] <= (link_timeout == '0) ? '0 : link_timeout - 8'd1;
        end else if (timer_fire[j]) begin
          timer_armed[j]   <= 1'b0;
          timer_expired[j] <= 1'b1;
        end else if (timer_armed[j]) begin
          timer_count[j] <= timer_count[j] - 8'd1;
        end
      end
    end
  end

  // Route received reports to their owner pairing
  link_report_t ctx_report[NumCtx];
  logic         ctx_hello [NumCtx];
  logic         claims    [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_report[c] = rx_report[pair_west[c]][pair_tag[c]];
      ctx_hello[c] = hello[pair_west[c]];
      claims[c]     = pair_run[c] && pair_owner[c] && ctx_report[c].valid
          && (ctx_report[c].epoch == pair_epoch[c]);
    end
  end

  // Drop reports that no pairing claims, quietly if they carry the last epoch
  logic stray_error[NumLinks];

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      stray_error[l] = 1'b0;
      for (int t = 0; t < NumLinkTags; t++) begin
        logic claimed;
        claimed = 1'b0;
        for (int c = 0; c < NumCtx; c++) begin
          claimed |= claims[c] && (pair_west[c] == l[0]) && (pair_tag[c] == link_tag_t'(t));
        end
        stray_error[l] |= rx_report[l][t].valid && !claimed
            && (rx_report[l][t].epoch != last_epoch[l][t]);
      end
    end
  end

  // Match the report count against the rounds of each owner pairing
  pending_idx_t head      [NumCtx];
  pending_idx_t tail      [NumCtx];
  logic         head_live [NumCtx];
  logic         own_close [NumCtx];
  logic         not_begun [NumCtx];
  logic         late      [NumCtx];
  logic         bits_ok   [NumCtx];
  logic         take      [NumCtx];
  logic         count     [NumCtx];
  logic         bad_report[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      head[c] = settled[c][PendingW-1:0];
      tail[c] = pending_idx_t'(begun[c] - index_t'(1));
      head_live[c] = settled[c] != begun[c];
      own_close[c] = close[c] && tail_live[c];
      not_begun[c] = reports[c] >= begun[c];
      late[c] = reports[c] < settled[c];
      bits_ok[c]   = (ctx_report[c].split == slot_split[c][head[c]])
          && (ctx_report[c].partial == slot_partial[c][head[c]]);
      take[c] = claims[c] && !pair_broken[c] && !not_begun[c] && !late[c] && bits_ok[c];
      count[c] = claims[c] && !pair_broken[c] && !not_begun[c] && (late[c] || bits_ok[c]);
      bad_report[c] = claims[c] && !pair_broken[c] && !count[c];
    end
  end

  // Settle the head round once its own window has drained, with its report,
  // at its timeout, or at once once broken. The parity of a parity round goes
  // out as soon as both halves are in, which can be ahead of the settlement.
  logic own_in     [NumCtx];
  logic own_par    [NumCtx];
  logic own_era    [NumCtx];
  logic drained    [NumCtx];
  logic rep_in     [NumCtx];
  logic rep_par    [NumCtx];
  logic rep_era    [NumCtx];
  logic timed_out  [NumCtx];
  logic missing    [NumCtx];
  logic owner_done [NumCtx];
  logic timeout_err[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      pending_idx_t timer;
      logic         head_now;
      logic         head_owned;
      timer = slot_round[c][head[c]];
      head_now = tail_live[c] && (head[c] == tail[c]);
      head_owned = pair_run[c] && pair_owner[c] && head_live[c];

      own_in[c] = slot_own_in[c][head[c]] || (own_close[c] && head_now);
      own_par[c] = slot_own_in[c][head[c]] ? slot_own_par[c][head[c]] : close_parity[c];
      own_era[c] = slot_own_in[c][head[c]] ? slot_own_era[c][head[c]] : close_erased[c];
      drained[c] = slot_drained[c][head[c]] || (drain && head_now);
      rep_in[c] = held[c] || take[c];
      rep_par[c] = held[c] ? held_parity[c] : ctx_report[c].parity;
      rep_era[c] = held[c] ? held_erased[c] : ctx_report[c].erased;
      timed_out[c] = timer_fire[timer] || timer_expired[timer];

      settle[c]  = head_owned && own_in[c] && drained[c]
          && (rep_in[c] || pair_broken[c] || timed_out[c]);
      missing[c] = !rep_in[c];

      settle_par[c] = head_owned && slot_has_id[c][head[c]] && slot_partial[c][head[c]]
          && !par_sent[c] && own_in[c]
          && (rep_in[c] || settle[c]);
      settle_value[c] = own_par[c] ^ (rep_in[c] && rep_par[c]);
      settle_erased[c] = own_era[c] || missing[c] || rep_era[c];
      settle_era[c] = settle[c] && slot_has_id[c][head[c]] && settle_erased[c];
      settle_end[c] = settle[c] && slot_has_id[c][head[c]] && slot_last[c][head[c]];
      settle_entry[c] = slot_entry[c][head[c]];
      settle_round[c] = win_round - round_t'(pending_idx_t'(win_round[PendingW-1:0] - timer));

      owner_done[c] = settle[c] && slot_split[c][head[c]];
      timeout_err[c] = settle[c] && missing[c] && !pair_broken[c];
    end
  end

  // Send one report for every round of a partner pairing
  logic partner_close[NumCtx];
  logic partner_send [NumCtx];
  logic partner_done [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic split_wait;
      partner_close[c] = pair_run[c] && !pair_owner[c] && close[c] && win_reported[c];
      partner_send[c] = partner_close[c] && !pair_broken[c] && !ctx_hello[c];
      split_wait = pair_run[c] && !pair_owner[c] && win_valid && win_active[c]
          && (win_xlink[c].role == RolePartner) && win_xlink[c].split_round && !closed[c];
      // A HELLO drops a split report that has not gone out and frees the
      // context in the same cycle, because the owner will never settle it.
      partner_done[c] = split_wait && (close[c] || ctx_hello[c]);
      done[c] = owner_done[c] || partner_done[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NumLinks; l++) begin
        for (int t = 0; t < NumLinkTags; t++) begin
          tx_report[l][t] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        for (int t = 0; t < NumLinkTags; t++) begin
          link_report_t next;
          next = '0;
          for (int c = 0; c < NumCtx; c++) begin
            if (partner_send[c] && (pair_west[c] == l[0]) && (pair_tag[c] == link_tag_t'(t))) begin
              next = '{
                  erased: close_erased[c],
                  parity: win_parity_round[c] && close_parity[c],
                  partial: win_parity_round[c],
                  split: win_xlink[c].split_round,
                  epoch: pair_epoch[c],
                  valid: 1'b1
              };
            end
          end
          tx_report[l][t] <= next;
        end
      end
    end
  end

  // Count link errors: a report beat once, however many of its fields are
  // unexpected, and every timeout
  logic beat_error[NumLinks];

  always_comb begin
    link_errors = '0;
    for (int l = 0; l < NumLinks; l++) begin
      beat_error[l] = stray_error[l];
      for (int c = 0; c < NumCtx; c++) begin
        beat_error[l] |= bad_report[c] && (pair_west[c] == l[0]);
      end
      link_errors += link_err_t'(beat_error[l]);
    end
    for (int c = 0; c < NumCtx; c++) begin
      link_errors += link_err_t'(timeout_err[c]);
    end
  end

  // Start, break and end pairings. A plan that names another pairing while
  // one is still held replaces it, so that a pairing whose split never came
  // cannot hold the context for good.
  logic new_pair[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      new_pair[c] = plan_valid && plan_active[c] && (plan_xlink[c].role != RoleLocal)
          && (!pair_run[c] || (pair_owner[c] != (plan_xlink[c].role == RoleOwner))
          || (pair_west[c] != plan_xlink[c].link_west) || (pair_tag[c] != plan_xlink[c].tag)
          || (pair_epoch[c] != plan_xlink[c].epoch));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        pair_run[c]    <= 1'b0;
        pair_owner[c]  <= 1'b0;
        pair_west[c]   <= 1'b0;
        pair_tag[c]    <= '0;
        pair_epoch[c]  <= 1'b0;
        pair_broken[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (new_pair[c]) begin
          pair_run[c]    <= 1'b1;
          pair_owner[c]  <= plan_xlink[c].role == RoleOwner;
          pair_west[c]   <= plan_xlink[c].link_west;
          pair_tag[c]    <= plan_xlink[c].tag;
          pair_epoch[c]  <= plan_xlink[c].epoch;
          pair_broken[c] <= hello[plan_xlink[c].link_west];
        end else if (done[c]) begin
          pair_run[c] <= 1'b0;
        end else if (pair_run[c] && ctx_hello[c]) begin
          pair_broken[c] <= 1'b1;
        end
      end
    end
  end

  // Keep the last epoch per tag, cleared by a HELLO on its link
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NumLinks; l++) begin
        for (int t = 0; t < NumLinkTags; t++) begin
          last_epoch[l][t] <= 1'b0;
        end
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (owner_done[c]) begin
          last_epoch[pair_west[c]][pair_tag[c]] <= pair_epoch[c];
        end
      end
      for (int l = 0; l < NumLinks; l++) begin
        if (hello[l]) begin
          for (int t = 0; t < NumLinkTags; t++) begin
            last_epoch[l][t] <= 1'b0;
          end
        end
      end
    end
  end

  // Note the owner split rounds as they are planned. A merge broken by a HELLO
  // splits ahead of its planned last round, so a merge round whose next round
  // is the split ends the merge. The plan of a round comes in phase 1 of the
  // round before, so it is still here when the window of that round before
  // opens.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        next_split[c] <= 1'b0;
      end
    end else if (plan_valid) begin
      for (int c = 0; c < NumCtx; c++) begin
        next_split[c] <= plan_active[c] && (plan_xlink[c].role == RoleOwner)
            && plan_xlink[c].split_round;
      end
    end
  end

  // Count owner rounds and reports. The split of a broken merge that no
  // split instruction asked for has no entry, and its round is counted so
  // that it settles and frees the context.
  logic alloc[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      alloc[c] = open_start && open_active[c]
          && (open_entry_valid[c] || open_xlink[c].split_round)
          && (open_xlink[c].role == RoleOwner) && pair_run[c] && pair_owner[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        begun[c]     <= '0;
        settled[c]   <= '0;
        reports[c]   <= '0;
        tail_live[c] <= 1'b0;
        held[c]      <= 1'b0;
        par_sent[c]  <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (!pair_run[c] || new_pair[c]) begin
          begun[c]   <= '0;
          settled[c] <= '0;
          reports[c] <= '0;
          held[c]    <= 1'b0;
          par_sent[c] <= 1'b0;
        end else begin
          if (alloc[c]) begin
            begun[c] <= begun[c] + index_t'(1);
          end
          if (settle[c]) begin
            settled[c] <= settled[c] + index_t'(1);
          end
          if (count[c]) begin
            reports[c] <= reports[c] + index_t'(1);
          end
          held[c] <= !settle[c] && (held[c] || take[c]);
          par_sent[c] <= !settle[c] && (par_sent[c] || settle_par[c]);
        end
        if (open_start) begin
          tail_live[c] <= alloc[c];
        end
      end
    end
  end

  // Mark the partner rounds to report as their windows open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        merge_over[c]   <= 1'b0;
        win_reported[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic partner_round;
        partner_round = open_active[c] && (open_xlink[c].role == RolePartner);
        if (new_pair[c] || !pair_run[c]) begin
          merge_over[c] <= 1'b0;
        end else if (open_start && partner_round && open_last_round[c]) begin
          merge_over[c] <= 1'b1;
        end
        if (open_start) begin
          win_reported[c] <= pair_run[c] && !pair_owner[c] && partner_round
              && (open_xlink[c].split_round || !merge_over[c]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (take[c]) begin
        held_parity[c] <= ctx_report[c].parity;
        held_erased[c] <= ctx_report[c].erased;
      end
    end
  end

  // Record each owner round when its window opens and when it closes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        for (int s = 0; s < Pending; s++) begin
          slot_own_in[c][s]  <= 1'b0;
          slot_drained[c][s] <= 1'b0;
        end
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (alloc[c]) begin
          slot_own_in[c][begun[c][PendingW-1:0]]  <= 1'b0;
          slot_drained[c][begun[c][PendingW-1:0]] <= 1'b0;
        end
        if (drain && tail_live[c]) begin
          slot_drained[c][tail[c]] <= 1'b1;
        end
        if (own_close[c]) begin
          slot_own_in[c][tail[c]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (alloc[c]) begin
        slot_round[c][begun[c][PendingW-1:0]] <= open_round[PendingW-1:0];
        slot_entry[c][begun[c][PendingW-1:0]] <= open_entry[c];
        slot_has_id[c][begun[c][PendingW-1:0]] <= open_entry_valid[c];
        slot_partial[c][begun[c][PendingW-1:0]] <= open_parity_round[c];
        slot_split[c][begun[c][PendingW-1:0]] <= open_xlink[c].split_round;
        slot_last[c][begun[c][PendingW-1:0]]    <= open_last_round[c]
            || (next_split[c] && !open_xlink[c].split_round);
      end
      if (own_close[c]) begin
        slot_own_par[c][tail[c]] <= close_parity[c];
        slot_own_era[c][tail[c]] <= close_erased[c];
      end
    end
  end

endmodule
