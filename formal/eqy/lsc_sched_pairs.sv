// Scheduler pairings with their grants

module lsc_sched_pairs
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  boundary,
    input  round_t                                round,
    input  patch_cfg_t                            patch_cfg      [NumPatches],
    input  logic                 [NumPatches-1:0] enable_next,
    input  head_t                                 head           [NumPatches],
    input  qidx_t                                 head_rank      [NumPatches],
    output logic                 [NumPatches-1:0] pop,
           lsc_alloc_if.sched                     alloc,
           lsc_plan_if.src                        plan,
           lsc_link_ctl_if.sched                  link_ctl,
    input  logic                 [    NumCtx-1:0] ctx_done,
    output logic                 [    NumCtx-1:0] ctx_busy,
    output logic                 [NumPatches-1:0] h_start,
    output logic                 [NumPatches-1:0] arm_valid,
    output cond_idx_t                             arm_idx        [NumPatches],
    input  logic                 [NumPatches-1:0] release_patch,
    output action_e                               action_next    [NumPatches],
    output logic                 [NumPatches-1:0] in_mask_next,
    output logic                 [    NumCtx-1:0] ctx_active_next,
    output logic                 [NumPatches-1:0] in_mask,
    output logic                 [    NumCtx-1:0] ctx_active,
    input  order_t                                started_all    [    NumCtx],
    input  order_t                                started_cross  [    NumCtx],
    input  order_t                                started_tag    [  NumPairs],
    input  logic                 [  NumPairs-1:0] marked,
    output logic                 [    NumCtx-1:0] leave_ctx,
    output logic                 [    NumCtx-1:0] leave_cross,
    output logic                 [  NumPairs-1:0] leave_tag,
    input  logic                 [  NumLinks-1:0] hello_marks,
    output logic                 [  NumLinks-1:0] hello,
    output logic                 [  NumLinks-1:0] link_error
);

  pairing_t                  pair           [  NumPairs];
  logic     [  NumPairs-1:0] pair_idle;
  logic     [  NumPairs-1:0] ready_latched;
  logic     [    NumCtx-1:0] reserved;
  logic     [  NumPairs-1:0] start_merge;
  logic     [  NumPairs-1:0] start_split;
  logic     [  NumLinks-1:0] hello_prev;
  logic     [  NumPairs-1:0] grant_reserve;
  logic     [  NumPairs-1:0] grant_go;
  logic     [  NumPairs-1:0] grant_split_go;
  logic     [  NumPairs-1:0] grant_split;
  patch_t                    grant_patch    [  NumPairs];
  ctx_t                      grant_ctx      [  NumPairs];
  logic     [  NumPairs-1:0] grant_xx;
  op_id_t                    grant_id       [  NumPairs];
  entry_t                    grant_entry    [  NumPairs];
  logic     [NumPatches-1:0] retire_req;
  logic     [NumPatches-1:0] retire_commit;
  op_id_t                    retire_id      [NumPatches];
  logic     [NumPatches-1:0] retire_pop;

  // Step the pairings and send their beats
  lsc_sched_xlink u_xlink (
      .clk           (clk),
      .rst_n         (rst_n),
      .boundary      (boundary),
      .patch_cfg     (patch_cfg),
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
      .hello         (hello),
      .link_ctl      (link_ctl),
      .alloc         (alloc),
      .link_error    (link_error)
  );

  // Grant the queue heads and plan the rounds
  lsc_sched_grant u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .boundary       (boundary),
      .round          (round),
      .patch_cfg      (patch_cfg),
      .enable_next    (enable_next),
      .head           (head),
      .head_rank      (head_rank),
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
      .hello          (hello),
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
      .started_all    (started_all),
      .started_cross  (started_cross),
      .started_tag    (started_tag),
      .marked         (marked),
      .leave_ctx      (leave_ctx),
      .leave_cross    (leave_cross),
      .leave_tag      (leave_tag),
      .retire_req     (retire_req),
      .retire_commit  (retire_commit),
      .retire_id      (retire_id),
      .retire_pop     (retire_pop)
  );

endmodule
