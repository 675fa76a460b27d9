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
  localparam int unsigned RoomW = EntryW + 2;

  // Patch views for the requests
  logic    [NumPatches-1:0] free;
  logic    [NumPatches-1:0] ends_soon;
  logic    [NumPatches-1:0] merge_end;
  logic    [NumPatches-1:0] near_end;
  ctx_t                     merge_ctx     [NumPatches];
  logic    [NumPatches-1:0] held;
  logic    [    NumCtx-1:0] ctx_free;

  // Registered requests
  queued_t                  instr         [NumPatches];
  logic    [NumPatches-1:0] joined;
  logic    [NumPatches-1:0] linked;
  logic    [NumPatches-1:0] needs_entry;
  logic    [NumPatches-1:0] kind_reserve;
  logic    [NumPatches-1:0] kind_go;
  logic    [NumPatches-1:0] kind_split_go;
  logic    [NumPatches-1:0] kind_split;
  logic    [NumPatches-1:0] sure;
  logic    [NumPatches-1:0] late;
  logic    [ CountBits-1:0] older_sure    [NumPatches];
  logic    [NumPatches-1:0] take_sel      [    NumCtx];
  logic    [NumPatches-1:0] split_sel     [    NumCtx];
  dist_t                    length        [NumPatches];
  logic    [    NumCtx-1:0] older_late    [NumPatches];

  // Phase-0 grant
  logic    [ CountBits-1:0] port          [NumPatches];
  logic    [    NumCtx-1:0] late_free     [NumPatches];
  logic    [    NumCtx : 0] room          [NumPatches] [NumCtx+1];
  entry_t                   port_entry    [NumPatches] [NumCtx+1];
  logic    [    NumCtx : 0] late_count    [NumPatches];
  logic    [NumPatches-1:0] entry_ok;
  entry_t                   grant_idx     [NumPatches];
  logic    [NumPatches-1:0] link_cand;
  logic    [NumPatches-1:0] claim         [    NumCtx];
  op_id_t                   claim_id      [    NumCtx];
  patch_t                   claim_target  [    NumCtx];
  pauli_t                   claim_pauli   [    NumCtx];
  logic    [NumPatches-1:0] grant;
  logic    [NumPatches-1:0] grant_local;
  logic    [NumPatches-1:0] grant_link;
  logic    [NumPatches-1:0] start;
  logic    [NumPatches-1:0] xpop;

  // Own splits of broken owner merges, each holding an entry's place until
  // its split round settles, and how many do so at this phase 0
  logic    [  NumPairs-1:0] grant_own;
  logic    [  NumPairs-1:0] own_sure;
  logic    [ CountBits : 0] own_taken     [  NumPairs];
  logic    [ CountBits-1:0] older_take    [NumPatches];
  logic    [    NumCtx : 0] own_room      [  NumPairs];
  logic    [  NumPairs-1:0] own_held;
  logic    [  NumPairs-1:0] own_freed;
  logic    [    NumCtx-1:0] own_ctx;
  logic    [ CountBits-1:0] held_count;
  logic    [    NumCtx : 0] freed_count;

  // Starts promised by the pairings
  logic    [NumPatches-1:0] xmerge;
  logic    [NumPatches-1:0] xsplit;
  dist_t                    xlength       [NumPatches];
  logic    [NumPatches-1:0] xmerge_xx;
  logic    [NumPatches-1:0] xshorten;

  function automatic dist_t larger(dist_t a, dist_t b);
    return (b > a) ? b : a;
  endfunction

  lsc_sched_patch u_patch (
      .clk          (clk),
      .rst_n        (rst_n),
      .boundary     (boundary),
      .patch_cfg    (patch_cfg),
      .head         (head),
      .release_patch(release_patch),
      .instr        (instr),
      .start        (start),
      .length       (length),
      .xmerge       (xmerge),
      .xsplit       (xsplit),
      .xlength      (xlength),
      .xmerge_xx    (xmerge_xx),
      .xshorten     (xshorten),
      .free         (free),
      .ends_soon    (ends_soon),
      .merge_end    (merge_end),
      .near_end     (near_end),
      .merge_ctx    (merge_ctx),
      .held         (held),
      .arm_valid    (arm_valid),
      .arm_idx      (arm_idx),
      .action_next  (action_next),
      .in_mask_next (in_mask_next),
      .in_mask      (in_mask)
  );

  lsc_sched_plan u_plan (
      .clk            (clk),
      .rst_n          (rst_n),
      .boundary       (boundary),
      .round          (round),
      .ctx_done       (ctx_done),
      .reserved       (reserved),
      .ctx_free       (ctx_free),
      .ctx_busy       (ctx_busy),
      .instr          (instr),
      .length         (length),
      .grant          (grant),
      .grant_local    (grant_local),
      .grant_idx      (grant_idx),
      .take_sel       (take_sel),
      .split_sel      (split_sel),
      .pair           (pair),
      .start_merge    (start_merge),
      .start_split    (start_split),
      .grant_split    (grant_split),
      .own_sure       (own_sure),
      .grant_id       (grant_id),
      .grant_entry    (grant_entry),
      .hello          (hello),
      .xmerge         (xmerge),
      .xsplit         (xsplit),
      .xlength        (xlength),
      .xmerge_xx      (xmerge_xx),
      .xshorten       (xshorten),
      .plan           (plan),
      .ctx_active_next(ctx_active_next),
      .ctx_active     (ctx_active)
  );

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
      .own_sure     (own_sure),
      .own_taken    (own_taken),
      .older_take   (older_take),
      .held_entries (held_count),
      .retire_req   (retire_req),
      .retire_commit(retire_commit),
      .retire_id    (retire_id)
  );

  // Find the entries that own splits hold. An own split takes no entry of
  // the commit unit, because it has no ID to commit, so its place is kept
  // here until its context is done, and one done in this cycle is free.
  always_comb begin
    own_ctx = '0;
    held_count = '0;
    for (int k = 0; k < NumPairs; k++) begin
      own_freed[k] = own_held[k] && ctx_done[pair[k].ctx];
      if (own_held[k]) begin
        own_ctx[pair[k].ctx] = 1'b1;
      end
      if (own_held[k] && !own_freed[k] && pair[k].step == PairSplit) begin
        held_count += 1'b1;
      end
    end
  end

  // Count the held entries freed in this cycle, one-hot
  always_comb begin
    logic [CountBits-1:0] count;
    count = CountBits'($countones(own_ctx & ctx_done));
    for (int r = 0; r <= NumCtx; r++) begin
      freed_count[r] = count == CountBits'(r);
    end
  end

  // Hold the place of every granted own split
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_held <= '0;
    end else begin
      for (int k = 0; k < NumPairs; k++) begin
        if (grant_split[k] && grant_own[k]) begin
          own_held[k] <= 1'b1;
        end else if (own_freed[k] || pair[k].step != PairSplit) begin
          own_held[k] <= 1'b0;
        end
      end
    end
  end

  // Work out, from registers alone, whether each request still finds a free
  // entry and which entry it takes for every number of older late takers,
  // and for every number of held entries freed. Only the counts of late
  // takers whose context is free now and of held entries freed now then
  // select among them, which keeps the adders and the compare off the
  // phase-0 path. The held entries and the own splits count ahead of every
  // request.
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      for (int n = 0; n <= NumCtx; n++) begin
        logic [    PortW-1:0] slot;
        logic [CountBits-1:0] taken;
        slot  = PortW'(older_sure[i] + CountBits'(n));
        taken = older_take[i] + CountBits'(n);
        for (int r = 0; r <= NumCtx; r++) begin
          room[i][n][r] = RoomW'(taken) < RoomW'(alloc.free_count) + RoomW'(r);
        end
        port_entry[i][n] = alloc.free_idx[slot];
      end
    end
    for (int k = 0; k < NumPairs; k++) begin
      for (int r = 0; r <= NumCtx; r++) begin
        own_room[k][r] = RoomW'(own_taken[k]) < RoomW'(alloc.free_count) + RoomW'(r);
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
      entry_ok[i] = 1'b0;
      for (int n = 0; n <= NumCtx; n++) begin
        entry_ok[i] |= late_count[i][n] && |(room[i][n] & freed_count);
      end
      grant_idx[i] = '0;
      for (int n = 0; n <= NumCtx; n++) begin
        if (late_count[i][n]) begin
          grant_idx[i] = port_entry[i][n];
        end
      end
      masked = linked[i] && hello[instr[i].link_west];
      ok = (sure[i] || (late[i] && ctx_free[instr[i].ctx])) && !masked;
      grant[i] = boundary && ok && (!needs_entry[i] || entry_ok[i]);
      grant_link[i] = grant[i] && linked[i];
      grant_local[i] = grant[i] && !linked[i];
    end
  end

  // Hand linked-instance grants to the pairings. At most one request per
  // pairing is a candidate, so the fields are ORed from the candidate and
  // only the strobes wait for the grant. The own split of a broken owner
  // merge is granted from its pairing, and its fields are the pairing's.
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      link_cand[i] = linked[i] && (sure[i] || late[i]);
    end
    for (int k = 0; k < NumPairs; k++) begin
      grant_reserve[k] = 1'b0;
      grant_go[k] = 1'b0;
      grant_split_go[k] = 1'b0;
      grant_own[k] = boundary && own_sure[k] && !hello[k/NumLinkTags] &&
          |(own_room[k] & freed_count);
      grant_split[k] = grant_own[k];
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
  // request leaves on its own grant, and a local one when its first patch
  // starts.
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

  // Pop the heads that leave the queues
  assign pop = start | xpop | arm_valid | retire_pop;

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
