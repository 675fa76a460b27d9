// Ingest unit driven by the scheduler cadence

module lsc_ingest_cadence
  import lsc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            round_sync,
    input  logic                            run_set,
    input  logic                            sync_en,
    input  session_t                        session,
    input  round_t                          start_round,
    input  phase_t                          deadline,
    input  logic                [      7:0] link_timeout,
    input  patch_cfg_t                      patch_sw      [NumPatches],
    input  logic                            frame_open,
    output logic                            running,
    output logic                            boundary,
    output phase_t                          phase,
    output round_t                          round,
    output patch_cfg_t                      patch_cfg     [NumPatches],
    output session_t                        session_active,
    output logic                            sync_error,
           lsc_expect_if.dst                expect_words,
           lsc_plan_if.dst                  plan,
           lsc_beat_if.src                  beats,
           lsc_event_if.ingest              events,
    input  logic                [NumLanes-1:0]       ro_tvalid,
    output logic                [NumLanes-1:0]       ro_tready,
    input  logic                [NumLanes-1:0][31:0] ro_tdata,
    output logic                            ev_tvalid,
    input  logic                            ev_tready,
    output logic                [     63:0] ev_tdata,
    output logic                            ev_tlast
);

  lsc_cadence_if cadence ();

  lsc_sched_cadence u_cadence (
      .clk           (clk),
      .rst_n         (rst_n),
      .round_sync    (round_sync),
      .run_set       (run_set),
      .sync_en       (sync_en),
      .session       (session),
      .start_round   (start_round),
      .deadline      (deadline),
      .link_timeout  (link_timeout),
      .patch_sw      (patch_sw),
      .frame_open    (frame_open),
      .cadence       (cadence),
      .running       (running),
      .boundary      (boundary),
      .phase         (phase),
      .round         (round),
      .patch_cfg     (patch_cfg),
      .session_active(session_active),
      .sync_error    (sync_error)
  );

  lsc_ingest u_ingest (
      .clk         (clk),
      .rst_n       (rst_n),
      .session     (session_active),
      .cadence     (cadence),
      .expect_words(expect_words),
      .plan        (plan),
      .beats       (beats),
      .events      (events),
      .ro_tvalid   (ro_tvalid),
      .ro_tready   (ro_tready),
      .ro_tdata    (ro_tdata),
      .ev_tvalid   (ev_tvalid),
      .ev_tready   (ev_tready),
      .ev_tdata    (ev_tdata),
      .ev_tlast    (ev_tlast)
  );

endmodule
