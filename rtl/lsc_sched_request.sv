// Round requests, ranked ahead of the boundary

module lsc_sched_request
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  head_t                     head         [NumPatches],
    input  qidx_t                     head_rank    [NumPatches],
    // Patch and context state
    input  logic     [NumPatches-1:0] free,
    input  logic     [NumPatches-1:0] ends_soon,
    input  logic     [NumPatches-1:0] merge_end,
    input  logic     [NumPatches-1:0] near_end,
    input  ctx_t                      merge_ctx    [NumPatches],
    input  logic     [NumPatches-1:0] held,
    input  logic     [NumPatches-1:0] release_patch,
    input  logic     [NumPatches-1:0] enable_next,
    input  logic     [    NumCtx-1:0] ctx_free,
    // Pairings and order counters
    input  pairing_t                  pair         [  NumPairs],
    input  logic     [  NumPairs-1:0] pair_idle,
    input  logic     [  NumPairs-1:0] ready_latched,
    input  order_t                    started_all  [    NumCtx],
    input  order_t                    started_cross[    NumCtx],
    input  order_t                    started_tag  [  NumPairs],
    input  logic     [  NumPairs-1:0] marked,
    input  logic     [  NumLinks-1:0] hello,
    input  logic     [  NumLinks-1:0] hello_prev,
    // Decoded heads, registered
    output queued_t                   instr        [NumPatches],
    output logic     [NumPatches-1:0] joined,
    output logic     [NumPatches-1:0] linked,
    output logic     [NumPatches-1:0] needs_entry,
    output logic     [NumPatches-1:0] kind_reserve,
    output logic     [NumPatches-1:0] kind_go,
    output logic     [NumPatches-1:0] kind_split_go,
    output logic     [NumPatches-1:0] kind_split,
    // Ranked requests, registered
    output logic     [NumPatches-1:0] sure,
    output logic     [NumPatches-1:0] late,
    output logic     [           3:0] older_sure   [NumPatches],
    output logic     [    NumCtx-1:0] older_late   [NumPatches],
    // Own splits of broken owner merges, ranked ahead of every request
    output logic     [  NumPairs-1:0] own_sure,
    output logic     [           4:0] own_taken    [  NumPairs],
    output logic     [           3:0] older_take   [NumPatches],
    input  logic     [           3:0] held_entries,
    output logic     [NumPatches-1:0] take_sel     [    NumCtx],
    output logic     [NumPatches-1:0] split_sel    [    NumCtx],
    // Heads to retire
    output logic     [NumPatches-1:0] retire_req,
    output logic     [NumPatches-1:0] retire_commit,
    output op_id_t                    retire_id    [NumPatches]
);

  localparam int unsigned CountBits = 4;
  localparam int unsigned NumWithdraw = 2 ** NumLinks;

  typedef logic [CountBits-1:0] count_t;

  logic   [NumPatches-1:0] ready;
  logic   [NumPatches-1:0] two;
  logic   [NumPatches-1:0] needs_ctx;
  logic   [NumPatches-1:0] ready_q;
  logic   [NumPatches-1:0] split_owner;
  logic   [NumPatches-1:0] broken_split;
  logic   [NumPatches-1:0] valid_q;
  logic   [NumPatches-1:0] older        [ NumPatches];
  logic   [NumPatches-1:0] claim_before [ NumPatches];

  logic   [NumPatches-1:0] request;
  logic   [NumPatches-1:0] older_claim;
  logic   [NumPatches-1:0] cand_sure;
  logic   [NumPatches-1:0] cand_late;
  logic   [NumPatches-1:0] sure_next;
  logic   [NumPatches-1:0] late_next;

  // Older entry counts and late contexts for each set of links withdrawn by
  // a HELLO at phase 0
  count_t                  older_sure_by[ NumPatches] [NumWithdraw];
  logic   [    NumCtx-1:0] older_late_by[ NumPatches] [NumWithdraw];

  logic   [  NumPairs-1:0] own_next;
  count_t                  own_count_by [NumWithdraw];
  count_t                  older_take_by[ NumPatches] [NumWithdraw];

  // Decode the heads
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      logic head_here;
      head_here = head[p].valid && head[p].instr.patch_a == patch_t'(p);
      ready[p]  = 1'b0;
      if (!is_cross(head[p].instr.opcode, head[p].instr.role)) begin
        case (head[p].instr.opcode)
          OpMergeZz, OpMergeXx: ready[p] = free[p] && free[head[p].instr.patch_b];
          OpSplit: begin
            ready[p] = merge_end[p] && merge_end[head[p].instr.patch_b] && merge_ctx[p] == head[p].instr.ctx &&
                merge_ctx[head[p].instr.patch_b] == head[p].instr.ctx;
          end
          OpMeasure, OpRotate, OpIdle: ready[p] = free[p];
          default: ready[p] = 1'b0;
        endcase
        if (takes_ctx(head[p].instr.opcode)) begin
          ready[p] &= started_cross[head[p].instr.ctx] == head[p].instr.aux[OrderCtxLsb+:OrderW];
        end
        if (two_patch(head[p].instr.opcode)) begin
          ready[p] &= head[head[p].instr.patch_b].valid && head[head[p].instr.patch_b].entry == head[p].entry;
        end
      end
      ready[p] &= head_here;
    end
  end

  // Register the heads with their requests and push order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
      split_owner <= '0;
      valid_q <= '0;
      joined <= '0;
      two <= '0;
      linked <= '0;
      needs_ctx <= '0;
      needs_entry <= '0;
      kind_reserve <= '0;
      kind_go <= '0;
      kind_split_go <= '0;
      kind_split <= '0;
      for (int i = 0; i < NumPatches; i++) begin
        instr[i] <= '0;
        older[i] <= '0;
        claim_before[i] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPatches; p++) begin
        pair_t k;
        logic  head_here;
        logic  in_order;
        logic  owner_split;
        logic  link_hello;
        k = pair_of(head[p].instr.link_west, head[p].instr.tag);
        head_here = head[p].valid && head[p].instr.patch_a == patch_t'(p);
        owner_split = head_here && head[p].instr.opcode == OpSplit &&
            head[p].instr.role == RoleOwner && pair[k].role == RoleOwner &&
            pair[k].step == PairRunning && pair[k].patch == patch_t'(p);
        link_hello = hello[head[p].instr.link_west];
        in_order = started_all[head[p].instr.ctx] == head[p].instr.aux[OrderCtxLsb+:OrderW] && started_tag[k] == head[p].instr.aux[OrderTagLsb+:OrderW] &&
            !marked[k] && pair_idle[k];
        instr[p] <= head[p].instr;
        valid_q[p] <= head[p].valid;
        joined[p] <= head[p].valid && head[head[p].instr.patch_a].valid &&
            head[head[p].instr.patch_a].entry == head[p].entry;
        two[p] <= two_patch(
            head[p].instr.opcode
        ) && !is_cross(
            head[p].instr.opcode, head[p].instr.role
        );
        linked[p] <= is_cross(head[p].instr.opcode, head[p].instr.role);
        needs_ctx[p] <= takes_ctx(head[p].instr.opcode);
        needs_entry[p] <= (takes_ctx(
            head[p].instr.opcode
        ) || head[p].instr.opcode == OpSplit) && !(is_cross(
            head[p].instr.opcode, head[p].instr.role
        ) && head[p].instr.role == RolePartner);
        kind_reserve[p] <= head_here && is_cross(
            head[p].instr.opcode, head[p].instr.role
        ) && head[p].instr.opcode != OpSplit && head[p].instr.role == RolePartner && in_order &&
            free[p];
        // A held round whose conditional has released the patch is idle, so
        // it counts as free here like any other round without an operation
        kind_go[p] <= head_here && is_cross(
            head[p].instr.opcode, head[p].instr.role
        ) && head[p].instr.opcode != OpSplit && head[p].instr.role == RoleOwner && in_order &&
            ready_latched[k] && (free[p] || ends_soon[p]);
        kind_split_go[p] <= owner_split && !pair[k].broken && !link_hello && near_end[p];
        // A broken owner leaves its merge at the next decision, in any merge
        // round. A HELLO of this cycle counts as a break already.
        kind_split[p] <= owner_split && (pair[k].broken || link_hello);
        split_owner[p] <= owner_split;
      end
      ready_q <= ready;
      for (int i = 0; i < NumPatches; i++) begin
        for (int j = 0; j < NumPatches; j++) begin
          older[i][j] <= head_rank[i] < head_rank[j];
          claim_before[i][j] <= i != j && takes_ctx(
              head[i].instr.opcode
          ) && takes_ctx(
              head[j].instr.opcode
          ) && head[i].instr.ctx == head[j].instr.ctx && head_rank[i] < head_rank[j];
        end
      end
    end
  end

  // Raise requests from the registered heads. A HELLO in the last two cycles
  // of the round withdraws the link's requests, but raises the split of an
  // owner's merge that it breaks, because that split leaves at this boundary.
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      logic   patch_ok;
      logic   partner_ok;
      patch_t b;
      b = instr[p].patch_b;
      patch_ok = valid_q[p] && !(held[p] && !release_patch[p]) && enable_next[p];
      partner_ok = valid_q[b] && !(held[b] && !release_patch[b]) && enable_next[b];
      broken_split[p] = split_owner[p] &&
          (pair[pair_of(instr[p].link_west, instr[p].tag)].broken || hello[instr[p].link_west]);
      request[p] = ((ready_q[p] || kind_reserve[p] || kind_go[p] || kind_split_go[p]) &&
                    !(linked[p] && (hello[instr[p].link_west] || hello_prev[instr[p].link_west])) ||
                    broken_split[p]) && patch_ok && (!two[p] || partner_ok);
    end
  end

  // Raise the split of an owner's merge that a HELLO broke when no split is
  // queued for it. The patch queue is then empty, because the push refuses
  // every other instruction on the patch until the split comes. A merged
  // patch is never held for a conditional, so the hold is not checked.
  always_comb begin
    for (int k = 0; k < NumPairs; k++) begin
      patch_t p;
      p = pair[k].patch;
      own_next[k] = pair[k].role == RoleOwner && pair[k].step == PairRunning &&
          (pair[k].broken || hello[k/NumLinkTags]) && !valid_q[p] &&
          enable_next[p];
    end
  end

  // Count the own splits for every set of links that a HELLO at phase 0 may
  // withdraw
  always_comb begin
    for (int m = 0; m < NumWithdraw; m++) begin
      logic [NumLinks-1:0] withdraw;
      withdraw = NumLinks'(m);
      own_count_by[m] = '0;
      for (int k = 0; k < NumPairs; k++) begin
        if (own_next[k] && !withdraw[k/NumLinkTags]) begin
          own_count_by[m] += 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_sure <= '0;
    end else begin
      own_sure <= own_next;
    end
  end

  // Claim contexts oldest first. A context that is still busy may free up in
  // the phase-0 cycle, so a request for it is kept as a late candidate.
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      older_claim[i] = 1'b0;
      for (int j = 0; j < NumPatches; j++) begin
        older_claim[i] |= request[j] && claim_before[j][i];
      end
      sure_next[i] = request[i] && (!needs_ctx[i] || (!older_claim[i] && ctx_free[instr[i].ctx]));
      late_next[i] = request[i] && needs_ctx[i] && !older_claim[i] && !ctx_free[instr[i].ctx];
      cand_sure[i] = sure_next[i] && needs_entry[i];
      cand_late[i] = late_next[i] && needs_entry[i];
    end
  end

  // Count the older entry candidates of every request, for its entry port,
  // and with the held entries and the own splits ahead of it, for its room.
  // Select the request that may start or split each context.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sure <= '0;
      late <= '0;
      for (int i = 0; i < NumPatches; i++) begin
        for (int m = 0; m < NumWithdraw; m++) begin
          older_sure_by[i][m] <= '0;
          older_take_by[i][m] <= '0;
          older_late_by[i][m] <= '0;
        end
      end
      for (int c = 0; c < NumCtx; c++) begin
        take_sel[c]  <= '0;
        split_sel[c] <= '0;
      end
    end else begin
      sure <= sure_next;
      late <= late_next;
      for (int i = 0; i < NumPatches; i++) begin
        // Count once for every set of links that a HELLO may withdraw
        for (int m = 0; m < NumWithdraw; m++) begin
          count_t sure_count;
          count_t take_count;
          logic [NumCtx-1:0] late_ctx;
          logic [NumLinks-1:0] withdraw;
          withdraw   = NumLinks'(m);
          sure_count = '0;
          take_count = held_entries + own_count_by[m];
          late_ctx   = '0;
          for (int j = 0; j < NumPatches; j++) begin
            if (j != i && older[j][i] && !(linked[j] && withdraw[instr[j].link_west])) begin
              if (cand_sure[j]) begin
                sure_count += 1'b1;
                take_count += 1'b1;
              end
              if (cand_late[j]) begin
                late_ctx[instr[j].ctx] = 1'b1;
              end
            end
          end
          older_sure_by[i][m] <= sure_count;
          older_take_by[i][m] <= take_count;
          older_late_by[i][m] <= late_ctx;
        end
      end
      for (int c = 0; c < NumCtx; c++) begin
        for (int i = 0; i < NumPatches; i++) begin
          logic here;
          here = instr[i].ctx == ctx_t'(c);
          take_sel[c][i] <= here && (sure_next[i] || late_next[i]) && needs_ctx[i] && !linked[i];
          split_sel[c][i] <= here && sure_next[i] && instr[i].opcode == OpSplit &&
              (!linked[i] || kind_split[i]);
        end
      end
    end
  end

  // Leave out the requests of a link whose HELLO comes in the phase-0 cycle,
  // because the grant step withdraws them. The count of a cross-instance
  // request keeps them, because the HELLO strobe is already late on the way
  // from the grant to the link endpoint.
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      older_sure[i] = older_sure_by[i][hello];
      older_take[i] = older_take_by[i][hello];
      older_late[i] = older_late_by[i][hello];
    end
  end

  // Count the entries held and the own splits ahead of each own split. One
  // that a HELLO withdraws at phase 0 still counts here, because only the
  // local requests behind a withdrawn request are owed its entry. The count
  // is registered from the next own splits, so the phase-0 room compare
  // starts at a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumPairs; k++) begin
        own_taken[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumPairs; k++) begin
        logic [4:0] taken;
        taken = 5'(held_entries);
        for (int j = 0; j < k; j++) begin
          if (own_next[j]) begin
            taken += 1'b1;
          end
        end
        own_taken[k] <= taken;
      end
    end
  end

  // Retire marked merges in order and splits whose pairing is gone
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      pair_t k;
      logic  head_here;
      logic  in_order;
      logic  paired;
      k = pair_of(head[p].instr.link_west, head[p].instr.tag);
      head_here = head[p].valid && head[p].instr.patch_a == patch_t'(p) &&
          is_cross(head[p].instr.opcode, head[p].instr.role);
      in_order = started_all[head[p].instr.ctx] == head[p].instr.aux[OrderCtxLsb+:OrderW] && started_tag[k] == head[p].instr.aux[OrderTagLsb+:OrderW];
      paired = pair[k].step != PairIdle && pair[k].step != PairSplit && pair[k].patch == patch_t'(p) &&
          pair[k].role == head[p].instr.role;
      retire_req[p] = head_here &&
          ((head[p].instr.opcode == OpSplit) ? !paired : (in_order && marked[k]));
      retire_commit[p] = head[p].instr.role == RoleOwner;
      retire_id[p] = head[p].instr.op_id;
    end
  end

endmodule
