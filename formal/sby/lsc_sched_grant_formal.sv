// Scheduler grant proof harness

module lsc_sched_grant_formal
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        boundary,
    input round_t                      round,
    input patch_cfg_t [NumPatches-1:0] patch_cfg,
    input logic       [NumPatches-1:0] enable_next,
    input head_t      [NumPatches-1:0] head,
    input qidx_t      [NumPatches-1:0] head_rank,
    input logic       [NumPatches-1:0] release_patch,
    input logic       [    NumCtx-1:0] ctx_done,
    input logic       [      EntryW:0] free_count,
    input entry_t     [    NumCtx-1:0] free_idx,
    input logic                        retire_ready,
    input order_t     [    NumCtx-1:0] started_all,
    input order_t     [    NumCtx-1:0] started_cross,
    input order_t     [  NumPairs-1:0] started_tag,
    input logic       [  NumPairs-1:0] marked,
    input logic       [  NumLinks-1:0] hello_marks,
    input logic       [  NumLinks-1:0] hello,
    input logic       [  NumLinks-1:0] rx_valid,
    input link_tag_t  [  NumLinks-1:0] rx_tag,
    input link_ctl_t  [  NumLinks-1:0] rx_beat
);

  // Fewest cycles from one boundary to the next. The cadence gives 64. Three
  // is the least at which the properties hold, because a request is ranked two
  // cycles ahead of its grant.
  localparam int unsigned BoundaryGap = 3;
  localparam int unsigned GapW = $clog2(BoundaryGap + 1);

  typedef logic [GapW-1:0] gap_t;

  // Cross-instance merges on one link tag
  function automatic logic same_tag(queued_t a, queued_t b);
    return takes_ctx(a.opcode) && is_cross(a.opcode, a.role) && takes_ctx(b.opcode) &&
        is_cross(b.opcode, b.role) && a.link_west == b.link_west && a.tag == b.tag;
  endfunction

  // Units under proof
  lsc_alloc_if alloc ();
  lsc_plan_if plan ();
  lsc_link_ctl_if link_ctl ();

  patch_cfg_t                  patch_cfg_u     [NumPatches];
  head_t                       head_u          [NumPatches];
  qidx_t                       head_rank_u     [NumPatches];
  order_t                      started_all_u   [    NumCtx];
  order_t                      started_cross_u [    NumCtx];
  order_t                      started_tag_u   [  NumPairs];
  logic       [NumPatches-1:0] pop;
  logic       [    NumCtx-1:0] ctx_busy;
  logic       [NumPatches-1:0] h_start;
  logic       [NumPatches-1:0] arm_valid;
  cond_idx_t                   arm_idx         [NumPatches];
  action_e                     action_next     [NumPatches];
  logic       [NumPatches-1:0] in_mask_next;
  logic       [    NumCtx-1:0] ctx_active_next;
  logic       [NumPatches-1:0] in_mask;
  logic       [    NumCtx-1:0] ctx_active;

  pairing_t                    pair            [  NumPairs];
  logic       [  NumPairs-1:0] pair_idle;
  logic       [  NumPairs-1:0] ready_latched;
  logic       [    NumCtx-1:0] reserved;
  logic       [  NumPairs-1:0] start_merge;
  logic       [  NumPairs-1:0] start_split;
  logic       [  NumLinks-1:0] hello_u;
  logic       [  NumLinks-1:0] hello_prev;
  logic       [  NumPairs-1:0] grant_reserve;
  logic       [  NumPairs-1:0] grant_go;
  logic       [  NumPairs-1:0] grant_split_go;
  logic       [  NumPairs-1:0] grant_split;
  patch_t                      grant_patch     [  NumPairs];
  ctx_t                        grant_ctx       [  NumPairs];
  logic       [  NumPairs-1:0] grant_xx;
  op_id_t                      grant_id        [  NumPairs];
  entry_t                      grant_entry     [  NumPairs];
  logic       [    NumCtx-1:0] leave_ctx;
  logic       [    NumCtx-1:0] leave_cross;
  logic       [  NumPairs-1:0] leave_tag;
  logic       [NumPatches-1:0] retire_req;
  logic       [NumPatches-1:0] retire_commit;
  op_id_t                      retire_id       [NumPatches];
  logic       [NumPatches-1:0] retire_pop;
  logic                        link_error;

  for (genvar p = 0; p < NumPatches; p++) begin : g_patch
    assign patch_cfg_u[p] = patch_cfg[p];
    assign head_u[p]      = head[p];
    assign head_rank_u[p] = head_rank[p];
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_in
    assign started_all_u[c]   = started_all[c];
    assign started_cross_u[c] = started_cross[c];
    assign alloc.free_idx[c]  = free_idx[c];
  end

  for (genvar k = 0; k < NumPairs; k++) begin : g_pair_in
    assign started_tag_u[k] = started_tag[k];
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    assign link_ctl.hello[l]    = hello[l];
    assign link_ctl.rx_valid[l] = rx_valid[l];
    assign link_ctl.rx_tag[l]   = rx_tag[l];
    assign link_ctl.rx_beat[l]  = rx_beat[l];
  end

  assign alloc.free_count   = free_count;
  assign alloc.retire_ready = retire_ready;

  lsc_sched_xlink u_xlink (
      .clk           (clk),
      .rst_n         (rst_n),
      .boundary      (boundary),
      .patch_cfg     (patch_cfg_u),
      .ctx_done      (ctx_done),
      .grant_reserve (grant_reserve),
      .grant_go      (grant_go),
      .grant_split_go(grant_split_go),
      .grant_split   (grant_split),
      .grant_patch   (grant_patch),
      .grant_ctx     (grant_ctx),
      .grant_xx      (grant_xx),
      .grant_id      (grant_id),
      .grant_entry   (grant_entry),
      .pair          (pair),
      .pair_idle     (pair_idle),
      .ready_latched (ready_latched),
      .reserved      (reserved),
      .start_merge   (start_merge),
      .start_split   (start_split),
      .hello_prev    (hello_prev),
      .retire_req    (retire_req),
      .retire_commit (retire_commit),
      .retire_id     (retire_id),
      .retire_pop    (retire_pop),
      .hello_marks   (hello_marks),
      .hello         (hello_u),
      .link_ctl      (link_ctl),
      .alloc         (alloc),
      .link_error    (link_error)
  );

  lsc_sched_grant u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .boundary       (boundary),
      .round          (round),
      .patch_cfg      (patch_cfg_u),
      .enable_next    (enable_next),
      .head           (head_u),
      .head_rank      (head_rank_u),
      .pop            (pop),
      .alloc          (alloc),
      .plan           (plan),
      .ctx_done       (ctx_done),
      .ctx_busy       (ctx_busy),
      .h_start        (h_start),
      .arm_valid      (arm_valid),
      .arm_idx        (arm_idx),
      .release_patch  (release_patch),
      .action_next    (action_next),
      .in_mask_next   (in_mask_next),
      .ctx_active_next(ctx_active_next),
      .in_mask        (in_mask),
      .ctx_active     (ctx_active),
      .pair           (pair),
      .pair_idle      (pair_idle),
      .ready_latched  (ready_latched),
      .reserved       (reserved),
      .start_merge    (start_merge),
      .start_split    (start_split),
      .hello          (hello_u),
      .hello_prev     (hello_prev),
      .grant_reserve  (grant_reserve),
      .grant_go       (grant_go),
      .grant_split_go (grant_split_go),
      .grant_split    (grant_split),
      .grant_patch    (grant_patch),
      .grant_ctx      (grant_ctx),
      .grant_xx       (grant_xx),
      .grant_id       (grant_id),
      .grant_entry    (grant_entry),
      .started_all    (started_all_u),
      .started_cross  (started_cross_u),
      .started_tag    (started_tag_u),
      .marked         (marked),
      .leave_ctx      (leave_ctx),
      .leave_cross    (leave_cross),
      .leave_tag      (leave_tag),
      .retire_req     (retire_req),
      .retire_commit  (retire_commit),
      .retire_id      (retire_id),
      .retire_pop     (retire_pop)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    m_start_in_reset : assume (!first_cycle || !rst_n);
  end

  // Space the boundaries
  gap_t since_boundary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_boundary <= gap_t'(BoundaryGap);
    end else if (boundary) begin
      since_boundary <= '0;
    end else if (since_boundary != gap_t'(BoundaryGap)) begin
      since_boundary <= since_boundary + 1'b1;
    end
  end

  always_comb begin
    m_boundary_gap : assume (!boundary || since_boundary >= gap_t'(BoundaryGap - 1));
  end

  // Keep the heads as the queue gives them. A head changes only once it is
  // popped or while its register is empty, and the queue is empty after a
  // reset.
  logic                   reset_prev;
  head_t                  head_prev  [NumPatches];
  logic  [NumPatches-1:0] pop_prev;

  always_ff @(posedge clk) begin
    reset_prev <= !rst_n;
    pop_prev   <= pop;
    for (int p = 0; p < NumPatches; p++) begin
      head_prev[p] <= head[p];
    end
  end

  always_comb begin
    logic heads_ok;
    heads_ok = 1'b1;
    for (int p = 0; p < NumPatches; p++) begin
      if (!first_cycle && reset_prev) begin
        heads_ok &= !head[p].valid;
      end
      if (!first_cycle && !reset_prev && head_prev[p].valid && !pop_prev[p]) begin
        heads_ok &= head[p] == head_prev[p];
      end
    end
    m_heads_held : assume (heads_ok);
  end

  // Give one payload entry one instruction and one push rank, distinct
  // entries distinct ranks, and cross-instance merges of one link tag
  // distinct tag stamps, as the push counters do
  always_comb begin
    logic entries_ok;
    entries_ok = 1'b1;
    for (int p = 0; p < NumPatches; p++) begin
      for (int q = p + 1; q < NumPatches; q++) begin
        if (head[p].valid && head[q].valid) begin
          if (head[p].entry == head[q].entry) begin
            entries_ok &= head[p].instr == head[q].instr && head_rank[p] == head_rank[q];
          end else begin
            entries_ok &= head_rank[p] != head_rank[q];
            if (same_tag(head[p].instr, head[q].instr)) begin
              entries_ok &= head[p].instr.aux[OrderTagLsb+:OrderW] !=
                  head[q].instr.aux[OrderTagLsb+:OrderW];
            end
          end
        end
      end
    end
    m_entries : assume (entries_ok);
  end

  // Context claims of the phase-0 grant
  logic [NumPatches-1:0] claims[NumCtx];
  logic [  NumPairs-1:0] holds [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      for (int i = 0; i < NumPatches; i++) begin
        claims[c][i] = u_grant.grant[i] && u_grant.u_request.needs_ctx[i] &&
            u_grant.instr[i].ctx == ctx_t'(c);
      end
      for (int k = 0; k < NumPairs; k++) begin
        holds[c][k] = (pair[k].step == PairHeld || pair[k].step == PairGoDecoded ||
                       pair[k].step == PairGoSent) && pair[k].ctx == ctx_t'(c);
      end
    end
  end

  // Reserve a context for one pairing at most
  always_comb begin
    logic one_holder;
    one_holder = 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      one_holder &= (holds[c] & (holds[c] - 1'b1)) == '0;
    end
    a_one_reservation : assert (!rst_n || one_holder);
  end

  // Grant a context to one request at most
  always_comb begin
    logic one_claim;
    one_claim = 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      one_claim &= (claims[c] & (claims[c] - 1'b1)) == '0;
    end
    a_one_grant : assert (!rst_n || one_claim);
  end

  // Grant no context that is open or reserved
  always_comb begin
    logic free_claim;
    free_claim = 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      if (claims[c] != '0) begin
        free_claim &= !(u_grant.u_plan.ctx_open[c] && !ctx_done[c]) && !reserved[c];
      end
    end
    a_busy_grant : assert (!rst_n || free_claim);
  end

  // Reach the cases that the proofs cover
  logic local_claim;
  logic late_claim;
  logic late_link_claim;
  logic two_reserved;
  logic freed_claim;
  logic older_first;
  logic wait_reserved;

  always_comb begin
    local_claim   = 1'b0;
    late_claim    = 1'b0;
    late_link_claim = 1'b0;
    freed_claim   = 1'b0;
    two_reserved  = (reserved & (reserved - 1'b1)) != '0;
    older_first   = |(u_grant.u_request.request & u_grant.u_request.older_claim);
    wait_reserved = 1'b0;
    for (int i = 0; i < NumPatches; i++) begin
      wait_reserved |= u_grant.u_request.request[i] && u_grant.u_request.needs_ctx[i] &&
          reserved[u_grant.instr[i].ctx];
    end
    for (int c = 0; c < NumCtx; c++) begin
      for (int i = 0; i < NumPatches; i++) begin
        if (claims[c][i] && !u_grant.linked[i]) begin
          local_claim = 1'b1;
          late_claim |= u_grant.late[i];
          freed_claim |= u_grant.u_plan.ctx_open[c] && ctx_done[c];
        end
        if (claims[c][i] && u_grant.linked[i]) begin
          late_link_claim |= u_grant.late[i];
        end
      end
    end
  end

  always_comb begin
    c_local_grant : cover (rst_n && local_claim);
  end

  always_comb begin
    c_late_grant : cover (rst_n && late_claim);
  end

  always_comb begin
    c_late_link_grant : cover (rst_n && late_link_claim);
  end

  always_comb begin
    c_freed_grant : cover (rst_n && freed_claim);
  end

  always_comb begin
    c_reserve : cover (rst_n && grant_reserve != '0);
  end

  always_comb begin
    c_go : cover (rst_n && grant_go != '0);
  end

  always_comb begin
    c_two_reserved : cover (rst_n && two_reserved);
  end

  always_comb begin
    c_older_first : cover (rst_n && older_first);
  end

  always_comb begin
    c_wait_reserved : cover (rst_n && wait_reserved);
  end

endmodule
