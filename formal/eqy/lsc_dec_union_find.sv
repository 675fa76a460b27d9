// Growth and peeling with the cluster table and lists

module lsc_dec_union_find
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             grow_start,
    input  logic                                             grow_clean,
    input  layer_t                                           base,
    input  win_count_t                                       layers,
    input  logic           [ NumSlots-1:0]                   carry,
    input  logic           [MaxWindow-1:0][ErasureWords-1:0] erased_of,
    output logic                                             grow_done,
    output logic                                             grow_overflow,
    output logic                                             clean_done,
    output cluster_count_t                                   clusters,
    input  logic                                             peel_start,
    input  win_count_t                                       commit_layers,
    input  logic           [MaxWindow-1:0]                   bank_valid_of,
    input  logic           [MaxWindow-1:0]                   bank_of,
    output logic                                             peel_done,

    lsc_dec_lrd_if.client    rows,
    lsc_dec_fetch_if.client  fetch_grow,
    lsc_dec_vstate_if.client vstate_grow,
    lsc_dec_fetch_if.client  fetch_peel,
    lsc_dec_vstate_if.client vstate_peel,
    lsc_dec_gvert_if.engine  gvert,
    lsc_dec_corr_if.peel     corr
);

  lsc_dec_ctab_if ctab_grow ();
  lsc_dec_ctab_if ctab_peel ();
  lsc_dec_list_if #(.Width(VertexW)) members ();
  lsc_dec_list_if #(.Width($bits(order_entry_t))) order ();

  lsc_dec_grow u_grow (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (grow_start),
      .clean     (grow_clean),
      .base      (base),
      .layers    (layers),
      .carry     (carry),
      .erased_of (erased_of),
      .done      (grow_done),
      .overflow  (grow_overflow),
      .clean_done(clean_done),
      .clusters  (clusters),
      .rows      (rows),
      .fetch     (fetch_grow),
      .vstate    (vstate_grow),
      .ctab      (ctab_grow.client),
      .members   (members.client)
  );

  lsc_dec_peel u_peel (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (peel_start),
      .commit_layers(commit_layers),
      .bank_valid_of(bank_valid_of),
      .bank_of      (bank_of),
      .clusters     (clusters),
      .done         (peel_done),
      .fetch        (fetch_peel),
      .vstate       (vstate_peel),
      .ctab         (ctab_peel.client),
      .gvert        (gvert),
      .corr         (corr),
      .order        (order.client)
  );

  // Share the cluster table as the engine does
  logic           ctab_en;
  logic           ctab_we;
  cluster_t       ctab_addr;
  cluster_entry_t ctab_wdata;
  cluster_entry_t ctab_rdata;

  assign ctab_en = ctab_grow.en || ctab_peel.en;
  assign ctab_we = ctab_grow.en ? ctab_grow.we : ctab_peel.we;
  assign ctab_addr = ctab_grow.en ? ctab_grow.addr : ctab_peel.addr;
  assign ctab_wdata = ctab_grow.en ? ctab_grow.wdata : ctab_peel.wdata;
  assign ctab_grow.rdata = ctab_rdata;
  assign ctab_peel.rdata = ctab_rdata;

  lsc_dec_ctab_ram u_clusters (
      .clk  (clk),
      .en   (ctab_en),
      .we   (ctab_we),
      .addr (ctab_addr),
      .wdata(ctab_wdata),
      .wmask('1),
      .rdata(ctab_rdata)
  );

  // Share the list RAM as the engine does
  localparam int unsigned ListW = $bits(order_entry_t) + VertexW;

  logic                list_en;
  logic                list_we;
  member_t             list_addr;
  logic    [ListW-1:0] list_wdata;
  logic    [ListW-1:0] list_wmask;
  logic    [ListW-1:0] list_rdata;

  assign list_en = members.en || order.en;
  assign list_we = order.en ? order.we : members.we;
  assign list_addr = order.en ? order.addr : members.addr;
  assign list_wdata = {order.wdata, members.wdata};
  assign list_wmask = order.en ? {{$bits(
      order_entry_t
  ) {1'b1}}, {VertexW{1'b0}}} : {{$bits(
      order_entry_t
  ) {1'b0}}, {VertexW{1'b1}}};
  assign members.rdata = list_rdata[VertexW-1:0];
  assign order.rdata = list_rdata[ListW-1:VertexW];

  lsc_dec_lists_ram u_lists (
      .clk  (clk),
      .en   (list_en),
      .we   (list_we),
      .addr (list_addr),
      .wdata(list_wdata),
      .wmask(list_wmask),
      .rdata(list_rdata)
  );

endmodule
