// Ferrite-LSC tile controller

module lsc_top
  import lsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic round_sync,

    // Register bus
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // Readout lanes
    input  logic [NumLanes-1:0]       ro_tvalid,
    output logic [NumLanes-1:0]       ro_tready,
    input  logic [NumLanes-1:0][31:0] ro_tdata,

    // Sequencer mask stream
    output logic        mask_tvalid,
    input  logic        mask_tready,
    output logic [63:0] mask_tdata,
    output logic        mask_tlast,

    // Sequencer issue port
    output logic        iss_tvalid,
    input  logic        iss_tready,
    output logic [31:0] iss_tdata,

    // Decoder event stream
    output logic        ev_tvalid,
    input  logic        ev_tready,
    output logic [63:0] ev_tdata,
    output logic        ev_tlast,

    // Decoder correction stream
    input  logic        cor_tvalid,
    output logic        cor_tready,
    input  logic [31:0] cor_tdata,

    // Neighbor links
    output logic        east_tx_valid,
    output logic [31:0] east_tx_data,
    input  logic        east_rx_valid,
    input  logic [31:0] east_rx_data,
    output logic        west_tx_valid,
    output logic [31:0] west_tx_data,
    input  logic        west_rx_valid,
    input  logic [31:0] west_rx_data
);

  lsc_cadence_if cadence ();
  lsc_plan_if plan ();
  lsc_expect_if expect_words ();
  lsc_mask_map_if mask_map ();
  lsc_lane_map_if lane_map ();
  lsc_beat_if beats ();
  lsc_parity_res_if parity_res ();
  lsc_alloc_if alloc ();
  lsc_otab_if #(.Ports(1)) otab_push ();
  lsc_otab_if #(.Ports(2)) otab_cond ();
  lsc_otab_if #(.Ports(1)) otab_regs ();
  lsc_commit_if commit_bus ();
  lsc_cond_if cond ();
  lsc_frame_if frame ();
  lsc_ctrl_if ctrl ();
  lsc_mapwin_if mapwin ();
  lsc_event_if events ();
  lsc_link_ctl_if link_ctl ();
  lsc_link_rep_if link_rep ();

  lsc_sched u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .round_sync  (round_sync),
      .ctrl        (ctrl.sched),
      .cadence     (cadence.src),
      .plan        (plan.src),
      .expect_words(expect_words.src),
      .mask_map    (mask_map.sched),
      .parity_res  (parity_res.sched),
      .alloc       (alloc.sched),
      .otab        (otab_push.client),
      .cond        (cond.sched),
      .frame       (frame.sched),
      .events      (events.sched),
      .link_ctl    (link_ctl.sched),
      .mask_tvalid (mask_tvalid),
      .mask_tready (mask_tready),
      .mask_tdata  (mask_tdata),
      .mask_tlast  (mask_tlast)
  );

  lsc_ingest u_ingest (
      .clk         (clk),
      .rst_n       (rst_n),
      .session     (ctrl.session_active),
      .cadence     (cadence.dst),
      .expect_words(expect_words.dst),
      .plan        (plan.dst),
      .beats       (beats.src),
      .events      (events.ingest),
      .ro_tvalid   (ro_tvalid),
      .ro_tready   (ro_tready),
      .ro_tdata    (ro_tdata),
      .ev_tvalid   (ev_tvalid),
      .ev_tready   (ev_tready),
      .ev_tdata    (ev_tdata),
      .ev_tlast    (ev_tlast)
  );

  lsc_bmap u_bmap (
      .clk     (clk),
      .rst_n   (rst_n),
      .cadence (cadence.dst),
      .mask_map(mask_map.bmap),
      .lane_map(lane_map.bmap),
      .mapwin  (mapwin.bmap)
  );

  lsc_parity u_parity (
      .clk       (clk),
      .rst_n     (rst_n),
      .cadence   (cadence.dst),
      .plan      (plan.dst),
      .beats     (beats.dst),
      .lane_map  (lane_map.parity),
      .parity_res(parity_res.parity),
      .link_rep  (link_rep.parity),
      .events    (events.parity)
  );

  lsc_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .session       (ctrl.session_active),
      .record_timeout(ctrl.record_timeout),
      .clear_owed    (ctrl.clear_owed),
      .cadence       (cadence.dst),
      .alloc         (alloc.commit),
      .parity_res    (parity_res.commit),
      .otab_push     (otab_push.commit),
      .otab_cond     (otab_cond.commit),
      .otab_regs     (otab_regs.commit),
      .frame         (frame.reader),
      .commit_bus    (commit_bus.src),
      .events        (events.commit),
      .cor_tvalid    (cor_tvalid),
      .cor_tready    (cor_tready),
      .cor_tdata     (cor_tdata)
  );

  lsc_frame u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .commit_bus(commit_bus.dst),
      .frame     (frame.frame)
  );

  lsc_ffwd u_ffwd (
      .clk       (clk),
      .rst_n     (rst_n),
      .cond      (cond.ffwd),
      .otab      (otab_cond.client),
      .commit_bus(commit_bus.dst),
      .frame     (frame.ffwd),
      .iss_tvalid(iss_tvalid),
      .iss_tready(iss_tready),
      .iss_tdata (iss_tdata)
  );

  lsc_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .ctrl      (ctrl.regs),
      .mapwin    (mapwin.regs),
      .otab      (otab_regs.client),
      .commit_bus(commit_bus.dst),
      .frame     (frame.reader),
      .events    (events.regs)
  );

  lsc_link u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl          (link_ctl.link),
      .rep          (link_rep.link),
      .events       (events.link),
      .east_tx_valid(east_tx_valid),
      .east_tx_data (east_tx_data),
      .east_rx_valid(east_rx_valid),
      .east_rx_data (east_rx_data),
      .west_tx_valid(west_tx_valid),
      .west_tx_data (west_tx_data),
      .west_rx_valid(west_rx_valid),
      .west_rx_data (west_rx_data)
  );

endmodule
