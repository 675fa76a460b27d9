// Context rounds and plan

module lsc_sched_plan
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            boundary,
    input  round_t                          round,
    input  logic           [    NumCtx-1:0] ctx_done,
    input  logic           [    NumCtx-1:0] reserved,
    output logic           [    NumCtx-1:0] ctx_free,
    output logic           [    NumCtx-1:0] ctx_busy,
    // Grants of this boundary
    input  queued_t                         instr          [NumPatches],
    input  dist_t                           length         [NumPatches],
    input  logic           [NumPatches-1:0] grant,
    input  logic           [NumPatches-1:0] grant_local,
    input  entry_t                          grant_idx      [NumPatches],
    input  logic           [NumPatches-1:0] take_sel       [    NumCtx],
    input  logic           [NumPatches-1:0] split_sel      [    NumCtx],
    // Pairings
    input  pairing_t                        pair           [  NumPairs],
    input  logic           [  NumPairs-1:0] start_merge,
    input  logic           [  NumPairs-1:0] start_split,
    input  logic           [  NumPairs-1:0] grant_split,
    input  logic           [  NumPairs-1:0] own_sure,
    input  op_id_t                          grant_id       [  NumPairs],
    input  entry_t                          grant_entry    [  NumPairs],
    input  logic           [  NumLinks-1:0] hello,
    // Starts promised by the pairings, per patch
    output logic           [NumPatches-1:0] xmerge,
    output logic           [NumPatches-1:0] xsplit,
    output dist_t                           xlength        [NumPatches],
    output logic           [NumPatches-1:0] xmerge_xx,
    output logic           [NumPatches-1:0] xshorten,
    // Plan
           lsc_plan_if.src                  plan,
    output logic           [    NumCtx-1:0] ctx_active_next,
    output logic           [    NumCtx-1:0] ctx_active
);

  // Context rounds
  ctx_mode_e              mode         [NumCtx];
  dist_t                  ctx_left     [NumCtx];
  ctx_link_t              ctx_link     [NumCtx];
  logic      [NumCtx-1:0] ctx_open;
  logic      [NumCtx-1:0] ctx_open_now;

  // Starts promised by the pairings, per context
  logic      [NumCtx-1:0] ctx_shorten;
  logic      [NumCtx-1:0] ctx_xmerge;
  logic      [NumCtx-1:0] ctx_xsplit;
  ctx_plan_t              ctx_xplan    [NumCtx];
  ctx_link_t              ctx_xlink    [NumCtx];
  dist_t                  ctx_xlength  [NumCtx];

  // Next rounds
  ctx_mode_e              mode_next    [NumCtx];
  dist_t                  ctx_left_next[NumCtx];
  ctx_plan_t              plan_next    [NumCtx];
  ctx_link_t              link_next    [NumCtx];
  logic      [NumCtx-1:0] ctx_start;

  // Drop the contexts released in this cycle. With a deadline of 60 the last
  // parity closes at the end of phase 63, so its release lands on phase 0.
  assign ctx_open_now = ctx_open & ~ctx_done;

  // Find free contexts
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_free[c] = !ctx_open_now[c] && !reserved[c] && mode[c] != CtxMerge && mode[c] != CtxMerged;
    end
  end

  // Collect the promised starts of the pairings
  always_comb begin
    xmerge = '0;
    xsplit = '0;
    xmerge_xx = '0;
    xshorten = '0;
    ctx_shorten = '0;
    ctx_xmerge = '0;
    ctx_xsplit = '0;
    for (int x = 0; x < NumPatches; x++) begin
      xlength[x] = '0;
    end
    for (int c = 0; c < NumCtx; c++) begin
      ctx_xplan[c]   = '0;
      ctx_xlink[c]   = '0;
      ctx_xlength[c] = '0;
    end
    for (int k = 0; k < NumPairs; k++) begin
      patch_t x;
      ctx_t   c;
      logic   owner;
      logic   with_id;
      x = pair[k].patch;
      c = pair[k].ctx;
      owner = pair[k].role == RoleOwner;
      // Cut a broken owner's merge short so that its next round is its last.
      // Its commit entry then sees the end of its active rounds in the plan.
      if (boundary && owner && pair[k].step == PairRunning && pair[k].broken &&
          !hello[k/NumLinkTags] && mode[c] == CtxMerge && ctx_left[c] != '0) begin
        xshorten[x] = 1'b1;
        ctx_shorten[c] = 1'b1;
      end
      if (start_merge[k]) begin
        xmerge[x] = 1'b1;
        xlength[x] = pair[k].length;
        xmerge_xx[x] = pair[k].merge_xx;
        ctx_xmerge[c] = 1'b1;
        ctx_xlength[c] = pair[k].length;
        ctx_xplan[c] = '{
            active: 1'b1,
            entry_valid: owner,
            entry: owner ? pair[k].merge_entry : '0,
            op_id: owner ? pair[k].merge_id : '0,
            parity_round: 1'b1,
            last_round: pair[k].length == dist_t'(1)
        };
      end

      // A broken owner's own split has no ID, so it has no entry and no parity.
      // No other split of its pairing can request while it does.
      with_id = owner && !own_sure[k];
      if (start_split[k] || grant_split[k]) begin
        xsplit[x] = 1'b1;
        ctx_xsplit[c] = 1'b1;
        ctx_xplan[c] = '{
            active: 1'b1,
            entry_valid: with_id,
            entry: !with_id ? '0 : grant_split[k] ? grant_entry[k] : pair[k].split_entry,
            op_id: !with_id ? '0 : grant_split[k] ? grant_id[k] : pair[k].split_id,
            parity_round: with_id || !owner,
            last_round: 1'b1
        };
      end
      if (start_merge[k] || start_split[k] || grant_split[k]) begin
        ctx_xlink[c] = '{
            role: pair[k].role,
            link_west: k >= NumLinkTags,
            tag: link_tag_t'(k % NumLinkTags),
            epoch: pair[k].epoch,
            split_round: start_split[k] || grant_split[k]
        };
      end
    end
  end

  // Plan each context's next round
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic   split_start;
      entry_t split_entry;
      op_id_t split_id;
      logic   take_grant;
      logic   take_measure;
      dist_t  take_left;
      entry_t take_entry;
      op_id_t take_id;
      logic   take_last;
      mode_next[c] = CtxNone;
      ctx_left_next[c] = '0;
      plan_next[c] = '0;
      link_next[c] = '0;
      split_start = 1'b0;
      split_entry = '0;
      split_id = '0;
      ctx_start[c] = 1'b0;
      // Take the fields of the one request that may claim the context, and
      // let only its grant wait
      take_grant = 1'b0;
      take_measure = 1'b0;
      take_left = '0;
      take_entry = '0;
      take_id = '0;
      take_last = 1'b0;
      for (int i = 0; i < NumPatches; i++) begin
        if (take_sel[c][i]) begin
          take_grant |= grant[i];
          take_measure |= instr[i].opcode == OpMeasure;
          take_left |= length[i] - 1'b1;
          take_entry |= grant_idx[i];
          take_id |= instr[i].op_id;
          take_last |= instr[i].opcode == OpMeasure || length[i] == dist_t'(1);
        end
        if (split_sel[c][i]) begin
          split_start |= grant_local[i];
          split_entry |= grant_idx[i];
          split_id |= instr[i].op_id;
        end
      end
      if (take_grant) begin
        mode_next[c] = take_measure ? CtxMeasure : CtxMerge;
        ctx_left_next[c] = take_left;
        plan_next[c].entry = take_entry;
        plan_next[c].op_id = take_id;
        plan_next[c].last_round = take_last;
      end
      if (mode_next[c] != CtxNone) begin
        ctx_start[c] = 1'b1;
        plan_next[c].active = 1'b1;
        plan_next[c].entry_valid = 1'b1;
        plan_next[c].parity_round = 1'b1;
      end else if (ctx_xmerge[c]) begin
        ctx_start[c] = 1'b1;
        mode_next[c] = CtxMerge;
        ctx_left_next[c] = ctx_xlength[c] - 1'b1;
        plan_next[c] = ctx_xplan[c];
        link_next[c] = ctx_xlink[c];
      end else if (ctx_xsplit[c] && (mode[c] == CtxMerge || mode[c] == CtxMerged)) begin
        mode_next[c] = CtxSplit;
        plan_next[c] = ctx_xplan[c];
        link_next[c] = ctx_xlink[c];
      end else if (mode[c] == CtxMerge && ctx_left[c] != '0) begin
        mode_next[c] = CtxMerge;
        ctx_left_next[c] = ctx_shorten[c] ? '0 : ctx_left[c] - 1'b1;
        plan_next[c] = plan.ctx[c];
        plan_next[c].parity_round = 1'b0;
        plan_next[c].last_round = ctx_shorten[c] || ctx_left[c] == dist_t'(1);
        link_next[c] = ctx_link[c];
      end else if (mode[c] == CtxMerge || mode[c] == CtxMerged) begin
        plan_next[c].active = 1'b1;
        link_next[c] = ctx_link[c];
        if (split_start) begin
          mode_next[c] = CtxSplit;
          plan_next[c].entry_valid = 1'b1;
          plan_next[c].entry = split_entry;
          plan_next[c].op_id = split_id;
          plan_next[c].parity_round = 1'b1;
          plan_next[c].last_round = 1'b1;
        end else begin
          mode_next[c] = CtxMerged;
          plan_next[c].op_id = plan.ctx[c].op_id;
        end
      end
      ctx_active_next[c] = plan_next[c].active;
    end
  end

  // Step the contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        mode[c] <= CtxNone;
        ctx_left[c] <= '0;
        ctx_link[c] <= '0;
        plan.ctx[c] <= '0;
        plan.xlink[c] <= '0;
      end
      ctx_open   <= '0;
      ctx_active <= '0;
    end else begin
      if (boundary) begin
        for (int c = 0; c < NumCtx; c++) begin
          mode[c] <= mode_next[c];
          ctx_left[c] <= ctx_left_next[c];
          ctx_link[c] <= link_next[c];
          plan.ctx[c] <= plan_next[c];
          plan.xlink[c] <= link_next[c];
        end
        ctx_active <= ctx_active_next;
      end
      ctx_open <= (ctx_open & ~ctx_done) | ctx_start;
    end
  end

  // Show open and reserved contexts to the map swap
  assign ctx_busy = ctx_open_now | reserved;

  // Send the plan in phase 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan.valid <= 1'b0;
      plan.round <= '0;
    end else begin
      plan.valid <= boundary;
      if (boundary) begin
        plan.round <= round + 1'b1;
      end
    end
  end

endmodule
