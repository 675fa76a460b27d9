// Round decisions and grants

module lsc_sched_grant
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               boundary,
    input  round_t                             round,
    input  patch_cfg_t                         patch_cfg      [NumPatches],
    input  logic              [NumPatches-1:0] enable_next,
    input  head_t                              head           [NumPatches],
    input  qidx_t                              head_rank      [NumPatches],
    output logic              [NumPatches-1:0] pop,
           lsc_alloc_if.sched                  alloc,
           lsc_plan_if.src                     plan,
    input  logic              [    NumCtx-1:0] ctx_done,
    output logic              [    NumCtx-1:0] ctx_busy,
    output logic              [NumPatches-1:0] h_start,
    output logic              [NumPatches-1:0] arm_valid,
    output cond_idx_t                          arm_idx        [NumPatches],
    input  logic              [NumPatches-1:0] release_patch,
    output action_e                            action_next    [NumPatches],
    output logic              [NumPatches-1:0] in_mask_next,
    output logic              [    NumCtx-1:0] ctx_active_next,
    output logic              [NumPatches-1:0] in_mask,
    output logic              [    NumCtx-1:0] ctx_active,
    // Pairings
    input  pairing_t                           pair           [  NumPairs],
    input  logic              [  NumPairs-1:0] pair_idle,
    input  logic              [  NumPairs-1:0] ready_latched,
    input  logic              [    NumCtx-1:0] reserved,
    input  logic              [  NumPairs-1:0] start_merge,
    input  logic              [  NumPairs-1:0] start_split,
    input  logic              [  NumLinks-1:0] hello,
    input  logic              [  NumLinks-1:0] hello_prev,
    output logic              [  NumPairs-1:0] grant_reserve,
    output logic              [  NumPairs-1:0] grant_go,
    output logic              [  NumPairs-1:0] grant_split_go,
    output logic              [  NumPairs-1:0] grant_split,
    output patch_t                             grant_patch    [  NumPairs],
    output ctx_t                               grant_ctx      [  NumPairs],
    output logic              [  NumPairs-1:0] grant_xx,
    output op_id_t                             grant_id       [  NumPairs],
    output entry_t                             grant_entry    [  NumPairs],
    // Order counters
    input  order_t                             started_all    [    NumCtx],
    input  order_t                             started_cross  [    NumCtx],
    input  order_t                             started_tag    [  NumPairs],
    input  logic              [  NumPairs-1:0] marked,
    output logic              [    NumCtx-1:0] leave_ctx,
    output logic              [    NumCtx-1:0] leave_cross,
    output logic              [  NumPairs-1:0] leave_tag,
    // Retirement
    output logic              [NumPatches-1:0] retire_req,
    output logic              [NumPatches-1:0] retire_commit,
    output op_id_t                             retire_id      [NumPatches],
    input  logic              [NumPatches-1:0] retire_pop
);

  localparam int unsigned PortW = $clog2(NumCtx);
  localparam int unsigned CountBits = 4;

  // Patch rounds: state is the last decided round, state_cur the one before
  patch_state_e                  state         [NumPatches];
  patch_state_e                  state_cur     [NumPatches];
  logic         [    CountW-1:0] left          [NumPatches];
  logic         [NumPatches-1:0] last_round;
  logic                          merge_xx      [NumPatches];
  logic                          basis_x       [NumPatches];
  ctx_t                          merge_ctx     [NumPatches];
  logic         [NumPatches-1:0] held;

  // Context rounds
  ctx_mode_e                     mode          [    NumCtx];
  dist_t                         ctx_left      [    NumCtx];
  ctx_link_t                     ctx_link      [    NumCtx];
  logic         [    NumCtx-1:0] ctx_open;
  logic         [    NumCtx-1:0] ctx_free;

  // Patch views for the requests
  logic         [NumPatches-1:0] free;
  logic         [NumPatches-1:0] ends_soon;
  logic         [NumPatches-1:0] merge_end;
  logic         [NumPatches-1:0] near_end;

  // Registered requests
  queued_t                       instr         [NumPatches];
  logic         [NumPatches-1:0] joined;
  logic         [NumPatches-1:0] linked;
  logic         [NumPatches-1:0] needs_entry;
  logic         [NumPatches-1:0] kind_reserve;
  logic         [NumPatches-1:0] kind_go;
  logic         [NumPatches-1:0] kind_split_go;
  logic         [NumPatches-1:0] kind_split;
  logic         [NumPatches-1:0] sure;
  logic         [NumPatches-1:0] late;
  logic         [ CountBits-1:0] older_sure    [NumPatches];
  logic         [NumPatches-1:0] take_sel      [    NumCtx];
  logic         [NumPatches-1:0] split_sel     [    NumCtx];
  dist_t                         length        [NumPatches];
  logic         [    NumCtx-1:0] older_late    [NumPatches];

  // Phase-0 grant
  logic         [ CountBits-1:0] port          [NumPatches];
  logic         [    NumCtx-1:0] late_free     [NumPatches];
  logic         [    NumCtx : 0] room          [NumPatches];
  entry_t                        port_entry    [NumPatches] [NumCtx+1];
  logic         [    NumCtx : 0] late_count    [NumPatches];
  logic         [NumPatches-1:0] entry_ok;
  entry_t                        grant_idx     [NumPatches];
  logic         [NumPatches-1:0] link_cand;
  logic         [NumPatches-1:0] claim         [    NumCtx];
  op_id_t                        claim_id      [    NumCtx];
  patch_t                        claim_target  [    NumCtx];
  pauli_t                        claim_pauli   [    NumCtx];
  logic         [NumPatches-1:0] grant;
  logic         [NumPatches-1:0] grant_local;
  logic         [NumPatches-1:0] grant_link;
  logic         [NumPatches-1:0] start;
  logic         [NumPatches-1:0] xpop;
  logic         [NumPatches-1:0] arm_pop;
  logic         [NumPatches-1:0] arm_hold;

  // Starts promised by the pairings, per patch and per context
  logic         [NumPatches-1:0] xmerge;
  logic         [NumPatches-1:0] xsplit;
  dist_t                         xlength       [NumPatches];
  logic         [NumPatches-1:0] xmerge_xx;
  logic         [NumPatches-1:0] xshorten;
  logic         [    NumCtx-1:0] ctx_shorten;
  logic         [    NumCtx-1:0] ctx_xmerge;
  logic         [    NumCtx-1:0] ctx_xsplit;
  ctx_plan_t                     ctx_xplan     [    NumCtx];
  ctx_link_t                     ctx_xlink     [    NumCtx];
  dist_t                         ctx_xlength   [    NumCtx];

  // Next rounds
  patch_state_e                  state_next    [NumPatches];
  logic         [    CountW-1:0] left_next     [NumPatches];
  logic         [NumPatches-1:0] last_next;
  ctx_mode_e                     mode_next     [    NumCtx];
  dist_t                         ctx_left_next [    NumCtx];
  ctx_plan_t                     plan_next     [    NumCtx];
  ctx_link_t                     link_next     [    NumCtx];
  logic         [    NumCtx-1:0] ctx_start;

  function automatic logic idle_like(patch_state_e value);
    return value == PatchIdle || value == PatchHeld;
  endfunction

  function automatic dist_t larger(dist_t a, dist_t b);
    return (b > a) ? b : a;
  endfunction

  // Find patches free after this round
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      free[p] = state[p] == PatchIdle || state[p] == PatchHeld || state[p] == PatchSplit ||
          state[p] == PatchMeasure ||
          ((state[p] == PatchRotate || state[p] == PatchWait) && last_round[p]);
      ends_soon[p] = free[p] && state[p] != PatchHeld ||
          ((state[p] == PatchRotate || state[p] == PatchWait) && !last_round[p] &&
           left[p] == CountW'(1));
      merge_end[p] = (state[p] == PatchMerge && last_round[p]) || state[p] == PatchMerged;
      near_end[p] = merge_end[p] || (state[p] == PatchMerge && left[p] == CountW'(1));
    end
  end

  // Find free contexts. A release in this cycle counts, because with a deadline
  // of 60 the last parity closes at the end of phase 63 and its release lands on
  // phase 0.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_free[c] = !(ctx_open[c] && !ctx_done[c]) && !reserved[c] && mode[c] != CtxMerge &&
          mode[c] != CtxMerged;
    end
  end

  lsc_sched_request u_request (
      .clk          (clk),
      .rst_n        (rst_n),
      .head         (head),
      .head_rank    (head_rank),
      .free         (free),
      .ends_soon    (ends_soon),
      .merge_end    (merge_end),
      .near_end     (near_end),
      .merge_ctx    (merge_ctx),
      .held         (held),
      .release_patch(release_patch),
      .enable_next  (enable_next),
      .ctx_free     (ctx_free),
      .pair         (pair),
      .pair_idle    (pair_idle),
      .ready_latched(ready_latched),
      .started_all  (started_all),
      .started_cross(started_cross),
      .started_tag  (started_tag),
      .marked       (marked),
      .instr        (instr),
      .joined       (joined),
      .linked       (linked),
      .needs_entry  (needs_entry),
      .kind_reserve (kind_reserve),
      .kind_go      (kind_go),
      .kind_split_go(kind_split_go),
      .kind_split   (kind_split),
      .sure         (sure),
      .late         (late),
      .hello        (hello),
      .hello_prev   (hello_prev),
      .older_sure   (older_sure),
      .take_sel     (take_sel),
      .split_sel    (split_sel),
      .older_late   (older_late),
      .retire_req   (retire_req),
      .retire_commit(retire_commit),
      .retire_id    (retire_id)
  );

  // Work out, from registers alone, whether each request still finds a free
  // entry and which entry it takes for every number of older late takers.
  // Only the count of late takers whose context is free now then selects
  // among them, which keeps the adder and the compare off the phase-0 path.
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      for (int n = 0; n <= NumCtx; n++) begin
        logic [CountBits-1:0] slot;
        slot = older_sure[i] + CountBits'(n);
        room[i][n] = (EntryW + 1)'(slot) < alloc.free_count;
        port_entry[i][n] = alloc.free_idx[slot[PortW-1:0]];
      end
    end
  end

  // Count the older late takers whose context is free in this cycle
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      logic [CountBits-1:0] count;
      late_free[i] = older_late[i] & ctx_free;
      count = CountBits'($countones(late_free[i]));
      port[i] = older_sure[i] + count;
      for (int n = 0; n <= NumCtx; n++) begin
        late_count[i][n] = count == CountBits'(n);
      end
    end
  end

  // Grant at the boundary. The requests were ranked in the cycle before, so
  // only a context freed since then, the free entry count and a HELLO of this
  // cycle remain.
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      logic ok;
      logic masked;
      entry_ok[i]  = |(room[i] & late_count[i]);
      grant_idx[i] = '0;
      for (int n = 0; n <= NumCtx; n++) begin
        if (late_count[i][n]) begin
          grant_idx[i] = port_entry[i][n];
        end
      end
      masked = linked[i] && hello[instr[i].link_west];
      ok = (sure[i] || (late[i] && ctx_free[instr[i].ctx])) && !masked;
      // A cross-instance request counts only the older late candidates whose
      // context is free in this cycle, as a local request does.
      grant_link[i] = boundary && linked[i] && sure[i] && !hello[instr[i].link_west] &&
          (!needs_entry[i] || entry_ok[i]);
      grant[i] = linked[i] ? grant_link[i] : boundary && ok && (!needs_entry[i] || entry_ok[i]);
      grant_local[i] = grant[i] && !linked[i];
    end
  end

  // Hand linked-instance grants to the pairings. At most one request per
  // pairing is a candidate, so the fields are ORed from the candidate and
  // only the strobes wait for the grant.
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      link_cand[i] = linked[i] && sure[i];
    end
    for (int k = 0; k < NumPairs; k++) begin
      grant_reserve[k] = 1'b0;
      grant_go[k] = 1'b0;
      grant_split_go[k] = 1'b0;
      grant_split[k] = 1'b0;
      grant_patch[k] = '0;
      grant_ctx[k] = '0;
      grant_xx[k] = 1'b0;
      grant_id[k] = '0;
      grant_entry[k] = '0;
      for (int i = 0; i < NumPatches; i++) begin
        if (link_cand[i] && pair_of(instr[i].link_west, instr[i].tag) == pair_t'(k)) begin
          grant_reserve[k] |= grant_link[i] && kind_reserve[i];
          grant_go[k] |= grant_link[i] && kind_go[i];
          grant_split_go[k] |= grant_link[i] && kind_split_go[i];
          grant_split[k] |= grant_link[i] && kind_split[i];
          grant_patch[k] |= patch_t'(i);
          grant_ctx[k] |= instr[i].ctx;
          grant_xx[k] |= instr[i].opcode == OpMergeXx;
          grant_id[k] |= instr[i].op_id;
          grant_entry[k] |= grant_idx[i];
        end
      end
    end
  end

  // Find the merge length of every head
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      length[i] =
          larger(patch_cfg[instr[i].patch_a].distance, patch_cfg[instr[i].patch_b].distance);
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
      if (start_split[k] || grant_split[k]) begin
        xsplit[x] = 1'b1;
        ctx_xsplit[c] = 1'b1;
        ctx_xplan[c] = '{
            active: 1'b1,
            entry_valid: owner,
            entry: !owner ? '0 : grant_split[k] ? grant_entry[k] : pair[k].split_entry,
            op_id: !owner ? '0 : grant_split[k] ? grant_id[k] : pair[k].split_id,
            parity_round: 1'b1,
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

  // Start the granted patches. A partner's split leaves its queue when its
  // promised split starts.
  always_comb begin
    for (int x = 0; x < NumPatches; x++) begin
      start[x] = joined[x] && grant_local[instr[x].patch_a];
      h_start[x] = start[x] && instr[x].opcode == OpRotate;
      xpop[x] = grant[x] && linked[x];
      if (xsplit[x] && head[x].valid && head[x].instr.opcode == OpSplit &&
          head[x].instr.role == RolePartner && head[x].instr.patch_a == patch_t'(x)) begin
        xpop[x] = 1'b1;
      end
    end
  end

  // Count takers leaving the queue for the order rule. A cross-instance
  // request leaves on its own grant, which comes from the short link terms,
  // and a local one when its first patch starts.
  always_comb begin
    leave_ctx   = '0;
    leave_cross = '0;
    leave_tag   = '0;
    for (int x = 0; x < NumPatches; x++) begin
      if (takes_ctx(instr[x].opcode)) begin
        if (linked[x]) begin
          if (grant_link[x]) begin
            leave_ctx[instr[x].ctx] = 1'b1;
            leave_cross[instr[x].ctx] = 1'b1;
            leave_tag[pair_of(instr[x].link_west, instr[x].tag)] = 1'b1;
          end
        end else if (start[x] && instr[x].patch_a == patch_t'(x)) begin
          leave_ctx[instr[x].ctx] = 1'b1;
        end
      end
      if (retire_pop[x] && takes_ctx(head[x].instr.opcode)) begin
        leave_ctx[head[x].instr.ctx] = 1'b1;
        leave_cross[head[x].instr.ctx] = 1'b1;
        leave_tag[pair_of(head[x].instr.link_west, head[x].instr.tag)] = 1'b1;
      end
    end
  end

  // Arm every conditional that may arm in this cycle. In the phase-0 cycle
  // state_cur still holds the round that has just ended, so only state counts.
  always_comb begin
    arm_pop  = '0;
    arm_hold = '0;
    for (int x = 0; x < NumPatches; x++) begin
      logic holding;
      logic round_free;
      holding = held[x] && !release_patch[x];
      round_free = idle_like(state[x]) && (boundary || idle_like(state_cur[x]));
      if (head[x].valid && head[x].instr.opcode == OpCond && !holding) begin
        if (head[x].instr.cond_pauli) begin
          arm_pop[x] = 1'b1;
        end else if (patch_cfg[x].enable && round_free) begin
          arm_pop[x]  = 1'b1;
          arm_hold[x] = 1'b1;
        end
      end
    end
    pop = start | xpop | arm_pop | retire_pop;
  end

  // Decide each patch's next round
  always_comb begin
    for (int x = 0; x < NumPatches; x++) begin
      state_next[x] = PatchIdle;
      left_next[x]  = '0;
      last_next[x]  = 1'b1;
      if (held[x] || arm_hold[x]) begin
        state_next[x] = PatchHeld;
      end else if (xsplit[x]) begin
        state_next[x] = PatchSplit;
      end else if (xmerge[x]) begin
        state_next[x] = PatchMerge;
        left_next[x]  = CountW'(xlength[x]) - 1'b1;
        last_next[x]  = xlength[x] == dist_t'(1);
      end else if (state[x] == PatchMerge && !last_round[x]) begin
        state_next[x] = PatchMerge;
        left_next[x]  = xshorten[x] ? '0 : left[x] - 1'b1;
        last_next[x]  = xshorten[x] || left[x] == CountW'(1);
      end else if (merge_end[x]) begin
        state_next[x] = start[x] ? PatchSplit : PatchMerged;
      end else if ((state[x] == PatchRotate || state[x] == PatchWait) && !last_round[x]) begin
        state_next[x] = state[x];
        left_next[x]  = left[x] - 1'b1;
        last_next[x]  = left[x] == CountW'(1);
      end else if (start[x]) begin
        case (instr[x].opcode)
          OpMergeZz, OpMergeXx: begin
            state_next[x] = PatchMerge;
            left_next[x]  = CountW'(length[x]) - 1'b1;
            last_next[x]  = length[x] == dist_t'(1);
          end
          OpMeasure: state_next[x] = PatchMeasure;
          OpRotate: begin
            state_next[x] = PatchRotate;
            left_next[x]  = CountW'(patch_cfg[x].distance) - 1'b1;
            last_next[x]  = patch_cfg[x].distance == dist_t'(1);
          end
          default: begin
            state_next[x] = PatchWait;
            left_next[x]  = instr[x].aux - 1'b1;
            last_next[x]  = instr[x].aux == CountW'(1);
          end
        endcase
      end
    end
  end

  // Derive actions for the mask
  always_comb begin
    for (int x = 0; x < NumPatches; x++) begin
      logic xx;
      logic bx;
      xx = xmerge[x] ? xmerge_xx[x] : start[x] ? instr[x].opcode == OpMergeXx : merge_xx[x];
      bx = start[x] ? instr[x].basis_x : basis_x[x];
      in_mask_next[x] = patch_cfg[x].enable && state_next[x] != PatchMeasure;
      case (state_next[x])
        PatchMerge, PatchMerged: action_next[x] = xx ? ActMergeXx : ActMergeZz;
        PatchSplit: action_next[x] = ActSplit;
        PatchMeasure: action_next[x] = bx ? ActMeasureX : ActMeasureZ;
        PatchRotate: action_next[x] = ActRotate;
        default: action_next[x] = ActIdle;
      endcase
      if (!patch_cfg[x].enable) begin
        action_next[x] = ActOff;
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

  // Step the patches
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int x = 0; x < NumPatches; x++) begin
        state[x] <= PatchIdle;
        state_cur[x] <= PatchIdle;
        left[x] <= '0;
        last_round[x] <= 1'b1;
        merge_xx[x] <= 1'b0;
        basis_x[x] <= 1'b0;
        merge_ctx[x] <= '0;
      end
      in_mask <= '0;
    end else if (boundary) begin
      for (int x = 0; x < NumPatches; x++) begin
        state[x] <= state_next[x];
        state_cur[x] <= state[x];
        left[x] <= left_next[x];
        last_round[x] <= last_next[x];
        if (start[x]) begin
          merge_xx[x]  <= instr[x].opcode == OpMergeXx;
          basis_x[x]   <= instr[x].basis_x;
          merge_ctx[x] <= instr[x].ctx;
        end
        if (xmerge[x]) begin
          merge_xx[x] <= xmerge_xx[x];
        end
      end
      in_mask <= in_mask_next;
    end
  end

  // Hold patches for non-Pauli conditionals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= (held & ~release_patch) | arm_hold;
    end
  end

  // Send the arming strobes unregistered, so that a conditional decided not
  // taken at arming releases its patch in the next cycle.
  always_comb begin
    arm_valid = arm_pop;
    for (int x = 0; x < NumPatches; x++) begin
      arm_idx[x] = head[x].instr.cond_idx;
    end
  end

  // Step the contexts. A reserved context shows busy to the map swap.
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

  assign ctx_busy = ctx_open | reserved;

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

  // Claim commit entries in phase 1. Granted requests have ports of their
  // own, so the fields of each port are ORed.
  always_comb begin
    for (int k = 0; k < NumCtx; k++) begin
      claim_id[k] = '0;
      claim_target[k] = '0;
      claim_pauli[k] = PauliI;
      for (int i = 0; i < NumPatches; i++) begin
        claim[k][i] = grant[i] && needs_entry[i] && port[i] == CountBits'(k);
        if (claim[k][i]) begin
          claim_id[k] |= instr[i].op_id;
          claim_target[k] |= instr[i].target;
          claim_pauli[k] |= instr[i].pauli;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumCtx; k++) begin
        alloc.valid[k]  <= 1'b0;
        alloc.entry[k]  <= '0;
        alloc.op_id[k]  <= '0;
        alloc.target[k] <= '0;
        alloc.pauli[k]  <= '0;
      end
    end else begin
      for (int k = 0; k < NumCtx; k++) begin
        alloc.valid[k] <= 1'b0;
        if (claim[k] != '0) begin
          alloc.valid[k]  <= 1'b1;
          alloc.entry[k]  <= alloc.free_idx[k];
          alloc.op_id[k]  <= claim_id[k];
          alloc.target[k] <= claim_target[k];
          alloc.pauli[k]  <= claim_pauli[k];
        end
      end
    end
  end

endmodule
