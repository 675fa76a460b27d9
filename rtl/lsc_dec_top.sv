// Ferrite-LSC sliding-window decoder

module lsc_dec_top
  import lsc_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Mask monitor
    input logic        mask_valid,
    input logic [63:0] mask_data,
    input logic        mask_last,

    // Event input
    input  logic        ev_tvalid,
    output logic        ev_tready,
    input  logic [63:0] ev_tdata,
    input  logic        ev_tlast,

    // Record output
    output logic        rec_tvalid,
    input  logic        rec_tready,
    output logic [31:0] rec_tdata,

    // Frame output
    output logic        frm_tvalid,
    input  logic        frm_tready,
    output logic [31:0] frm_tdata
);

  lsc_dec_cfg_if cfg ();
  lsc_dec_gwr_if gwr ();
  lsc_dec_gword_if gword ();
  lsc_dec_gvert_if gvert ();
  lsc_dec_optab_if #(.Ports(NumCtx)) optab_ingest ();
  lsc_dec_optab_if #(.Ports(NumCtx)) optab_commit ();
  lsc_dec_lwr_if lwr ();
  lsc_dec_lrd_if lrd_grow ();
  lsc_dec_lrd_if lrd_peel ();
  lsc_dec_lrd_if lrd_commit ();
  lsc_dec_win_if win ();
  lsc_dec_corr_if corr ();
  lsc_dec_event_if events ();

  lsc_dec_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .cfg         (cfg.regs),
      .gwr         (gwr.regs),
      .optab_ingest(optab_ingest.table_side),
      .optab_commit(optab_commit.table_side),
      .events      (events.regs)
  );

  lsc_dec_graph u_graph (
      .clk  (clk),
      .rst_n(rst_n),
      .gwr  (gwr.graph),
      .gword(gword.graph),
      .gvert(gvert.graph)
  );

  lsc_dec_ingest u_ingest (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_valid(mask_valid),
      .mask_data (mask_data),
      .mask_last (mask_last),
      .ev_tvalid (ev_tvalid),
      .ev_tready (ev_tready),
      .ev_tdata  (ev_tdata),
      .ev_tlast  (ev_tlast),
      .cfg       (cfg.unit),
      .gword     (gword.ingest),
      .optab     (optab_ingest.client),
      .lwr       (lwr.ingest),
      .events    (events.ingest)
  );

  lsc_dec_layers u_layers (
      .clk       (clk),
      .rst_n     (rst_n),
      .lwr       (lwr.layers),
      .lrd_grow  (lrd_grow.layers),
      .lrd_peel  (lrd_peel.layers),
      .lrd_commit(lrd_commit.layers),
      .gword     (gword.layers),
      .events    (events.layers)
  );

  lsc_dec_engine u_engine (
      .clk     (clk),
      .rst_n   (rst_n),
      .win     (win.engine),
      .lrd_grow(lrd_grow.client),
      .lrd_peel(lrd_peel.client),
      .gvert   (gvert.engine),
      .corr    (corr.peel)
  );

  lsc_dec_commit u_commit (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.unit),
      .win       (win.commit),
      .lrd       (lrd_commit.client),
      .corr      (corr.commit),
      .optab     (optab_commit.client),
      .events    (events.commit),
      .rec_tvalid(rec_tvalid),
      .rec_tready(rec_tready),
      .rec_tdata (rec_tdata),
      .frm_tvalid(frm_tvalid),
      .frm_tready(frm_tready),
      .frm_tdata (frm_tdata)
  );

endmodule
