// Round scheduler

module lsc_sched
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          round_sync,
           lsc_ctrl_if.sched              ctrl,
           lsc_cadence_if.src             cadence,
           lsc_plan_if.src                plan,
           lsc_expect_if.src              expect_words,
           lsc_mask_map_if.sched          mask_map,
           lsc_parity_res_if.sched        parity_res,
           lsc_alloc_if.sched             alloc,
           lsc_otab_if.client             otab,
           lsc_cond_if.sched              cond,
           lsc_frame_if.sched             frame,
           lsc_event_if.sched             events,
           lsc_link_ctl_if.sched          link_ctl,
    output logic                          mask_tvalid,
    input  logic                          mask_tready,
    output logic                   [63:0] mask_tdata,
    output logic                          mask_tlast
);

  logic                        running;
  logic                        boundary;
  phase_t                      phase;
  round_t                      round;
  patch_cfg_t                  patch_cfg        [NumPatches];
  logic       [NumPatches-1:0] enable_next;
  logic                        frame_open;

  logic                        push_accept;
  logic                        push_accept_cond;
  logic                        push_accept_op;
  logic       [NumPatches-1:0] push_patches;
  queued_t                     push_entry;
  logic                        queue_full;
  head_t                       head             [NumPatches];
  qidx_t                       head_rank        [NumPatches];
  logic       [NumPatches-1:0] pop;

  action_e                     action_next      [NumPatches];
  logic       [NumPatches-1:0] in_mask_next;
  logic       [    NumCtx-1:0] ctx_active_next;
  logic       [NumPatches-1:0] in_mask;
  logic       [    NumCtx-1:0] ctx_active;

  // Pairings and order counters
  pairing_t                    pair             [  NumPairs];
  logic       [  NumPairs-1:0] pair_idle;
  logic       [  NumPairs-1:0] ready_latched;
  logic       [    NumCtx-1:0] reserved;
  logic       [  NumPairs-1:0] start_merge;
  logic       [  NumPairs-1:0] start_split;
  logic       [  NumLinks-1:0] hello;
  logic       [  NumLinks-1:0] hello_prev;
  logic       [  NumLinks-1:0] hello_marks;
  logic       [  NumPairs-1:0] grant_reserve;
  logic       [  NumPairs-1:0] grant_go;
  logic       [  NumPairs-1:0] grant_split_go;
  logic       [  NumPairs-1:0] grant_split;
  patch_t                      grant_patch      [  NumPairs];
  ctx_t                        grant_ctx        [  NumPairs];
  logic       [  NumPairs-1:0] grant_xx;
  op_id_t                      grant_id         [  NumPairs];
  entry_t                      grant_entry      [  NumPairs];
  order_t                      pushed_all       [    NumCtx];
  order_t                      pushed_cross     [    NumCtx];
  order_t                      pushed_tag       [  NumPairs];
  order_t                      started_all      [    NumCtx];
  order_t                      started_cross    [    NumCtx];
  order_t                      started_tag      [  NumPairs];
  logic       [  NumPairs-1:0] marked;
  logic       [    NumCtx-1:0] leave_ctx;
  logic       [    NumCtx-1:0] leave_cross;
  logic       [  NumPairs-1:0] leave_tag;
  logic       [NumPatches-1:0] retire_req;
  logic       [NumPatches-1:0] retire_commit;
  op_id_t                      retire_id        [NumPatches];
  logic       [NumPatches-1:0] retire_pop;

  lsc_sched_cadence u_cadence (
      .clk           (clk),
      .rst_n         (rst_n),
      .round_sync    (round_sync),
      .run_set       (ctrl.run_set),
      .sync_en       (ctrl.sync_en),
      .session       (ctrl.session),
      .start_round   (ctrl.start_round),
      .deadline      (ctrl.deadline),
      .link_timeout  (ctrl.link_timeout),
      .patch_sw      (ctrl.patch),
      .frame_open    (frame_open),
      .frame_busy    (mask_map.frame_busy),
      .cadence       (cadence),
      .running       (running),
      .boundary      (boundary),
      .phase         (phase),
      .round         (round),
      .patch_cfg     (patch_cfg),
      .enable_next   (enable_next),
      .session_active(ctrl.session_active),
      .sync_error    (events.sync_error)
  );

  // Report status to the registers
  assign ctrl.running = running;
  assign ctrl.round = round;
  assign ctrl.phase = phase;
  assign ctrl.cond_level = cond.level;

  // Check pushes with the outcome table and conditionals
  assign otab.id[0] = ctrl.push_instr[InstrOpIdLsb+:OpIdW];
  assign cond.push_valid = ctrl.push_valid && ctrl.push_instr[InstrOpLsb+:4] == 4'(OpCond);
  assign cond.push_instr = ctrl.push_instr;

  lsc_sched_push u_push (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (ctrl.push_valid),
      .push_instr  (ctrl.push_instr),
      .cond_idx    (cond.push_idx),
      .queue_full  (queue_full),
      .id_busy     (otab.row[0].in_flight || otab.row[0].owed),
      .cond_ok     (cond.push_ok),
      .cond_reason (cond.push_reason),
      .pushed_all  (pushed_all),
      .pushed_cross(pushed_cross),
      .pushed_tag  (pushed_tag),
      .push_ok     (ctrl.push_ok),
      .push_reason (ctrl.push_reason),
      .accept      (push_accept),
      .accept_cond (push_accept_cond),
      .accept_op   (push_accept_op),
      .entry       (push_entry),
      .push_patches(push_patches)
  );

  assign cond.push_accept = push_accept_cond;
  assign otab.set_valid = push_accept_op;
  assign otab.set_id = push_entry.op_id;

  lsc_sched_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_en     (push_accept),
      .push_entry  (push_entry),
      .push_patches(push_patches),
      .pop         (pop),
      .head        (head),
      .head_rank   (head_rank),
      .level       (ctrl.queue_level),
      .full        (queue_full)
  );

  lsc_sched_order u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push_accept),
      .push_opcode  (push_entry.opcode),
      .push_role    (push_entry.role),
      .push_ctx     (push_entry.ctx),
      .push_pair    (pair_of(push_entry.link_west, push_entry.tag)),
      .leave_ctx    (leave_ctx),
      .leave_cross  (leave_cross),
      .leave_tag    (leave_tag),
      .hello        (hello),
      .pushed_all   (pushed_all),
      .pushed_cross (pushed_cross),
      .pushed_tag   (pushed_tag),
      .started_all  (started_all),
      .started_cross(started_cross),
      .started_tag  (started_tag),
      .marked       (marked),
      .hello_marks  (hello_marks)
  );

  lsc_sched_xlink u_xlink (
      .clk           (clk),
      .rst_n         (rst_n),
      .boundary      (boundary),
      .patch_cfg     (patch_cfg),
      .ctx_done      (parity_res.ctx_done),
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
      .link_error    (events.sched_link_error)
  );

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
      .ctx_done       (parity_res.ctx_done),
      .ctx_busy       (mask_map.ctx_busy),
      .h_start        (frame.h_start),
      .arm_valid      (cond.arm_valid),
      .arm_idx        (cond.arm_idx),
      .release_patch  (cond.release_patch),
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

  lsc_sched_mask u_mask (
      .clk            (clk),
      .rst_n          (rst_n),
      .running        (running),
      .boundary       (boundary),
      .phase          (phase),
      .round          (round),
      .patch_cfg      (patch_cfg),
      .action_next    (action_next),
      .in_mask_next   (in_mask_next),
      .ctx_active_next(ctx_active_next),
      .in_mask        (in_mask),
      .ctx_active     (ctx_active),
      .ctx_words      (mask_map.ctx_words),
      .beat_req       (mask_map.beat_req),
      .beat_idx       (mask_map.beat_idx),
      .beat_ctx       (mask_map.ctx_active),
      .beat_bits      (mask_map.beat_bits),
      .frame_busy     (mask_map.frame_busy),
      .frame_open     (frame_open),
      .expect_words   (expect_words),
      .mask_tvalid    (mask_tvalid),
      .mask_tready    (mask_tready),
      .mask_tdata     (mask_tdata),
      .mask_tlast     (mask_tlast),
      .sched_late     (events.sched_late),
      .sched_skip     (events.sched_skip)
  );

  // A swap needs no action here because frames capture their inputs
  logic unused_swapped;
  assign unused_swapped = mask_map.swapped;

endmodule
