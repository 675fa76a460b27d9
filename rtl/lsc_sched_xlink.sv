// Cross-instance pairings

module lsc_sched_xlink
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  boundary,
    input  patch_cfg_t                            patch_cfg     [NumPatches],
    input  logic                 [    NumCtx-1:0] ctx_done,
    // Grants of the phase-0 step, one per tag at most
    input  logic                 [  NumPairs-1:0] grant_reserve,
    input  logic                 [  NumPairs-1:0] grant_go,
    input  logic                 [  NumPairs-1:0] grant_split_go,
    input  logic                 [  NumPairs-1:0] grant_split,
    input  patch_t                                grant_patch   [  NumPairs],
    input  ctx_t                                  grant_ctx     [  NumPairs],
    input  logic                 [  NumPairs-1:0] grant_xx,
    input  op_id_t                                grant_id      [  NumPairs],
    input  entry_t                                grant_entry   [  NumPairs],
    // Pairing state
    output pairing_t                              pair          [  NumPairs],
    output logic                 [  NumPairs-1:0] pair_idle,
    output logic                 [  NumPairs-1:0] ready_latched,
    output logic                 [    NumCtx-1:0] reserved,
    output logic                 [  NumPairs-1:0] start_merge,
    output logic                 [  NumPairs-1:0] start_split,
    output logic                 [  NumLinks-1:0] hello_prev,
    // Queue heads to retire, one leaves per cycle
    input  logic                 [NumPatches-1:0] retire_req,
    input  logic                 [NumPatches-1:0] retire_commit,
    input  op_id_t                                retire_id     [NumPatches],
    output logic                 [NumPatches-1:0] retire_pop,
    input  logic                 [  NumLinks-1:0] hello_marks,
    output logic                 [  NumLinks-1:0] hello,
           lsc_link_ctl_if.sched                  link_ctl,
           lsc_alloc_if.sched                     alloc,
    output logic                 [  NumLinks-1:0] link_error
);

  logic     [NumPairs-1:0] tag_epoch;
  dist_t                   ready_dist        [NumPairs];
  logic     [NumPairs-1:0] cancel_pending;

  pairing_t                pair_next         [NumPairs];
  logic     [NumPairs-1:0] tag_epoch_next;
  logic     [NumPairs-1:0] ready_next;
  dist_t                   ready_dist_next   [NumPairs];
  logic     [NumPairs-1:0] cancel_next;
  logic     [NumLinks-1:0] rx_error;
  logic     [NumLinks-1:0] hello_changed;
  logic     [  NumCtx-1:0] reserved_next;
  dist_t                   go_length         [NumPairs];

  logic                    retire_free;
  logic                    cancel_take;
  pair_t                   cancel_pick;
  logic                    retire_load;
  op_id_t                  retire_load_id;
  logic                    retire_load_entry;
  entry_t                  retire_load_idx;

  // Take the HELLO strobes
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      hello[l] = link_ctl.hello[l];
    end
  end

  // Show the tag and context state
  always_comb begin
    for (int k = 0; k < NumPairs; k++) begin
      pair_idle[k] = pair[k].step == PairIdle && !cancel_pending[k];
      start_merge[k] = boundary && !hello[k/NumLinkTags] &&
          pair[k].step inside {PairGoDecoded, PairGoSent};
      start_split[k] = boundary && (pair[k].step == PairSplitGo ||
          (pair[k].step == PairRunning && pair[k].role == RolePartner && pair[k].broken &&
           !hello[k/NumLinkTags]));
      go_length[k] = patch_cfg[grant_patch[k]].distance;
      if (ready_dist[k] > go_length[k]) begin
        go_length[k] = ready_dist[k];
      end
    end
  end

  // Step the pairings
  always_comb begin
    rx_error = '0;
    hello_changed = '0;
    for (int k = 0; k < NumPairs; k++) begin
      logic west;
      logic rx_here;
      link_ctl_t beat;
      west = k >= NumLinkTags;
      rx_here = link_ctl.rx_valid[west] && pair_of(west, link_ctl.rx_tag[west]) == pair_t'(k);
      beat = link_ctl.rx_beat[west];
      pair_next[k] = pair[k];
      tag_epoch_next[k] = tag_epoch[k];
      ready_next[k] = ready_latched[k];
      ready_dist_next[k] = ready_dist[k];
      cancel_next[k] = cancel_pending[k];

      // Phase-0 grants and promised starts
      if (grant_reserve[k]) begin
        pair_next[k] = '{
            step: PairHeld,
            role: RolePartner,
            broken: 1'b0,
            patch: grant_patch[k],
            ctx: grant_ctx[k],
            merge_xx: grant_xx[k],
            epoch: 1'b0,
            length: '0,
            merge_id: '0,
            merge_entry: '0,
            split_id: '0,
            split_entry: '0
        };
      end
      if (grant_go[k]) begin
        pair_next[k] = '{
            step: PairGoSent,
            role: RoleOwner,
            broken: 1'b0,
            patch: grant_patch[k],
            ctx: grant_ctx[k],
            merge_xx: grant_xx[k],
            epoch: tag_epoch[k],
            length: go_length[k],
            merge_id: grant_id[k],
            merge_entry: grant_entry[k],
            split_id: '0,
            split_entry: '0
        };
        tag_epoch_next[k] = !tag_epoch[k];
        ready_next[k] = 1'b0;
      end
      if (start_merge[k]) begin
        pair_next[k].step = PairRunning;
      end
      if (grant_split_go[k]) begin
        pair_next[k].step = PairSplitGo;
        pair_next[k].split_id = grant_id[k];
        pair_next[k].split_entry = grant_entry[k];
      end
      if (start_split[k] || grant_split[k]) begin
        pair_next[k].step = PairSplit;
      end
      if (pair[k].step == PairSplit && ctx_done[pair[k].ctx]) begin
        pair_next[k].step = PairIdle;
      end

      // Apply a received control beat. A READY that crosses our GO carries the
      // old epoch and is dropped.
      if (rx_here && !hello[west]) begin
        case (beat.kind)
          LinkReady: begin
            if (pair[k].role == RolePartner && pair[k].step != PairIdle) begin
              rx_error[west] = 1'b1;
            end else if (beat.epoch == tag_epoch[k] && !grant_go[k]) begin
              ready_next[k] = 1'b1;
              ready_dist_next[k] = beat.value;
            end
          end
          LinkGo: begin
            if (pair[k].role != RolePartner || pair[k].step != PairHeld ||
                beat.epoch != tag_epoch[k]) begin
              rx_error[west] = 1'b1;
            end else begin
              pair_next[k].step   = PairGoDecoded;
              pair_next[k].epoch  = beat.epoch;
              pair_next[k].length = beat.value;
              tag_epoch_next[k]   = !tag_epoch[k];
            end
          end
          LinkSplitGo: begin
            if (pair[k].role != RolePartner || pair[k].step != PairRunning || pair[k].broken ||
                beat.epoch != pair[k].epoch) begin
              rx_error[west] = 1'b1;
            end else begin
              pair_next[k].step = PairSplitGo;
            end
          end
          default: rx_error[west] = 1'b1;
        endcase
      end

      // Cancel what has not started and break what has
      if (hello[west]) begin
        tag_epoch_next[k] = 1'b0;
        ready_next[k] = 1'b0;
        ready_dist_next[k] = '0;
        case (pair[k].step)
          PairIdle: ;
          PairHeld, PairGoDecoded: pair_next[k].step = PairIdle;
          PairGoSent: begin
            pair_next[k].step = PairIdle;
            cancel_next[k] = 1'b1;
          end
          default: pair_next[k].broken = 1'b1;
        endcase
        if (pair[k].step != PairIdle) begin
          hello_changed[west] = 1'b1;
        end
      end
    end
  end

  // Keep the reserved contexts in a register, because the grant reads them late
  always_comb begin
    reserved_next = '0;
    for (int k = 0; k < NumPairs; k++) begin
      if (pair_next[k].step inside {PairHeld, PairGoDecoded, PairGoSent}) begin
        reserved_next[pair_next[k].ctx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      for (int k = 0; k < NumPairs; k++) begin
        pair[k] <= '0;
        ready_dist[k] <= '0;
      end
      tag_epoch <= '0;
      ready_latched <= '0;
      hello_prev <= '0;
      link_error <= '0;
    end else begin
      reserved <= reserved_next;
      for (int k = 0; k < NumPairs; k++) begin
        pair[k] <= pair_next[k];
        ready_dist[k] <= ready_dist_next[k];
      end
      tag_epoch <= tag_epoch_next;
      ready_latched <= ready_next;
      hello_prev <= hello;
      link_error <= rx_error | hello_changed | hello_marks;
    end
  end

  // Send control beats in the phase-0 cycle, none on a link that says HELLO
  always_comb begin
    for (int k = 0; k < NumPairs; k++) begin
      logic west;
      link_tag_t t;
      west = k >= NumLinkTags;
      t = link_tag_t'(k % NumLinkTags);
      link_ctl.tx_valid[west][t] = 1'b0;
      link_ctl.tx_beat[west][t] = '{kind: LinkReady, epoch: tag_epoch[k], value: '0};
      if (boundary && !hello[west]) begin
        if (grant_reserve[k]) begin
          link_ctl.tx_valid[west][t] = 1'b1;
          link_ctl.tx_beat[west][t].value = patch_cfg[grant_patch[k]].distance;
        end else if (pair[k].step == PairHeld) begin
          link_ctl.tx_valid[west][t] = 1'b1;
          link_ctl.tx_beat[west][t].value = patch_cfg[pair[k].patch].distance;
        end else if (grant_go[k]) begin
          link_ctl.tx_valid[west][t] = 1'b1;
          link_ctl.tx_beat[west][t].kind = LinkGo;
          link_ctl.tx_beat[west][t].value = go_length[k];
        end else if (grant_split_go[k]) begin
          link_ctl.tx_valid[west][t] = 1'b1;
          link_ctl.tx_beat[west][t].kind = LinkSplitGo;
          link_ctl.tx_beat[west][t].epoch = pair[k].epoch;
        end
      end
    end
  end

  // Pick what leaves next: a cancelled GO first, then a marked or orphaned
  // head. Heads never leave in the phase-0 cycle, so that the order counters
  // see one leave per context in a cycle.
  always_comb begin
    retire_free = !alloc.retire_valid || alloc.retire_ready;
    cancel_take = 1'b0;
    cancel_pick = '0;
    for (int k = NumPairs - 1; k >= 0; k--) begin
      if (cancel_pending[k]) begin
        cancel_take = retire_free;
        cancel_pick = pair_t'(k);
      end
    end
    retire_pop = '0;
    retire_load = cancel_take;
    retire_load_id = pair[cancel_pick].merge_id;
    retire_load_entry = 1'b1;
    retire_load_idx = pair[cancel_pick].merge_entry;
    if (!boundary) begin
      for (int p = NumPatches - 1; p >= 0; p--) begin
        if (retire_req[p] && (!retire_commit[p] || (retire_free && !cancel_take))) begin
          retire_pop = '0;
          retire_pop[p] = 1'b1;
        end
      end
    end
    for (int p = 0; p < NumPatches; p++) begin
      if (retire_pop[p] && retire_commit[p]) begin
        retire_load = 1'b1;
        retire_load_id = retire_id[p];
        retire_load_entry = 1'b0;
        retire_load_idx = '0;
      end
    end
  end

  // Hold a retired ID until the commit unit takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc.retire_valid <= 1'b0;
      alloc.retire_op_id <= '0;
      alloc.retire_entry_valid <= 1'b0;
      alloc.retire_entry <= '0;
      cancel_pending <= '0;
    end else begin
      if (retire_load) begin
        alloc.retire_valid <= 1'b1;
        alloc.retire_op_id <= retire_load_id;
        alloc.retire_entry_valid <= retire_load_entry;
        alloc.retire_entry <= retire_load_idx;
      end else if (alloc.retire_ready) begin
        alloc.retire_valid <= 1'b0;
      end
      cancel_pending <= cancel_next;
      if (cancel_take) begin
        cancel_pending[cancel_pick] <= 1'b0;
      end
    end
  end

endmodule
