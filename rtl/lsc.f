rtl/lsc_pkg.sv
rtl/lsc_cadence_if.sv
rtl/lsc_plan_if.sv
rtl/lsc_expect_if.sv
rtl/lsc_mask_map_if.sv
rtl/lsc_lane_map_if.sv
rtl/lsc_beat_if.sv
rtl/lsc_parity_res_if.sv
rtl/lsc_alloc_if.sv
rtl/lsc_otab_if.sv
rtl/lsc_commit_if.sv
rtl/lsc_cond_if.sv
rtl/lsc_frame_if.sv
rtl/lsc_ctrl_if.sv
rtl/lsc_mapwin_if.sv
rtl/lsc_event_if.sv
rtl/lsc_link_ctl_if.sv
rtl/lsc_link_rep_if.sv
rtl/lsc_ram_1r1w.sv
rtl/lsc_sched_pkg.sv
rtl/lsc_sched_cadence.sv
rtl/lsc_sched_push.sv
rtl/lsc_sched_queue.sv
rtl/lsc_sched_order.sv
rtl/lsc_sched_xlink.sv
rtl/lsc_sched_request.sv
rtl/lsc_sched_patch.sv
rtl/lsc_sched_plan.sv
rtl/lsc_sched_grant.sv
rtl/lsc_sched_mask.sv
rtl/lsc_sched.sv
rtl/lsc_ingest_bank.sv
rtl/lsc_ingest_events.sv
rtl/lsc_ingest.sv
rtl/lsc_bmap.sv
rtl/lsc_parity_xlink.sv
rtl/lsc_parity.sv
rtl/lsc_commit_otab.sv
rtl/lsc_commit.sv
rtl/lsc_frame.sv
rtl/lsc_ffwd.sv
rtl/lsc_regs_log.sv
rtl/lsc_regs.sv
rtl/lsc_link.sv
rtl/lsc_top.sv
