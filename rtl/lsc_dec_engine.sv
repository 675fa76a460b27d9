// Decoding engine

module lsc_dec_engine
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lsc_dec_win_if.engine   win,
    lsc_dec_lrd_if.client   lrd_grow,
    lsc_dec_lrd_if.client   lrd_peel,
    lsc_dec_gvert_if.engine gvert,
    lsc_dec_corr_if.peel    corr
);

  typedef enum logic [2:0] {
    StInit,
    StIdle,
    StGrow,
    StPeel,
    StClean,
    StDone
  } state_e;

  state_e                                           state_q;
  vram_addr_t                                       init_addr_q;
  logic                                             start_pending_q;
  layer_t                                           base_q;
  win_count_t                                       layers_q;
  win_count_t                                       commit_q;
  offset_t                                          meta_offset_q;
  logic           [MaxWindow-1:0]                   bank_of_q;
  logic           [MaxWindow-1:0]                   bank_valid_of_q;
  logic           [MaxWindow-1:0][ErasureWords-1:0] erased_of_q;
  logic                                             overflow_q;
  logic                                             meta_fill_q;
  logic                                             peel_phase;

  logic                                             grow_start;
  logic                                             grow_clean;
  logic                                             grow_done;
  logic                                             grow_overflow;
  logic                                             clean_done;
  cluster_count_t                                   clusters;
  logic                                             peel_start;
  logic                                             peel_done;

  lsc_dec_fetch_if fetch ();
  lsc_dec_fetch_if fetch_grow ();
  lsc_dec_fetch_if fetch_peel ();
  lsc_dec_vstate_if vstate_fetch ();
  lsc_dec_vstate_if vstate_grow ();
  lsc_dec_vstate_if vstate_peel ();
  lsc_dec_ctab_if ctab_grow ();
  lsc_dec_ctab_if ctab_peel ();
  lsc_dec_gvert_if gvert_fetch ();
  lsc_dec_gvert_if gvert_peel ();
  lsc_dec_lrd_if rows_load ();
  lsc_dec_lrd_if rows_fetch ();
  lsc_dec_list_if #(.Width(VertexW)) members ();
  lsc_dec_list_if #(.Width($bits(order_entry_t))) order ();

  assign peel_phase = state_q == StPeel;

  // Window sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StInit;
      init_addr_q <= '0;
      start_pending_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      if (win.start) begin
        start_pending_q <= 1'b1;
        base_q <= win.base;
        layers_q <= win.layers;
        commit_q <= win.commit_layers;
      end
      case (state_q)
        StInit: begin
          init_addr_q <= init_addr_q + 1'b1;
          if (init_addr_q == vram_addr_t'(VramDepth - 1)) begin
            state_q <= StIdle;
          end
        end
        StIdle: begin
          if (start_pending_q) begin
            start_pending_q <= 1'b0;
            state_q <= StGrow;
          end
        end
        StGrow: begin
          if (grow_done) begin
            overflow_q <= grow_overflow;
            state_q <= grow_overflow ? StClean : StPeel;
          end
        end
        StPeel: begin
          if (peel_done) begin
            state_q <= StClean;
          end
        end
        StClean: begin
          if (clean_done) begin
            state_q <= StDone;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Layer metadata of the window, one layer a cycle from the start of growth
  // The load spends at least a cycle on each layer before the first fetch, so
  // every layer's entry is in place before the fetch unit reads it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_fill_q <= 1'b0;
    end else if (meta_fill_q) begin
      meta_offset_q <= meta_offset_q + 1'b1;
      if (win_count_t'(meta_offset_q) + 1'b1 >= layers_q) begin
        meta_fill_q <= 1'b0;
      end
    end else if (state_q == StIdle && start_pending_q) begin
      meta_offset_q <= '0;
      meta_fill_q   <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_fill_q) begin
      bank_of_q[meta_offset_q] <= lrd_peel.meta.bank;
      bank_valid_of_q[meta_offset_q] <= lrd_peel.meta.bank_valid;
      erased_of_q[meta_offset_q] <= lrd_peel.meta.erased | {ErasureWords{lrd_peel.meta.lost}};
    end
  end

  assign grow_start = state_q == StIdle && start_pending_q;
  assign peel_start = state_q == StGrow && grow_done && !grow_overflow;
  assign grow_clean = (state_q == StGrow && grow_done && grow_overflow) ||
      (state_q == StPeel && peel_done);

  assign win.grow_done = state_q == StGrow && grow_done;
  assign win.done = state_q == StDone;
  assign win.overflow = overflow_q;

  lsc_dec_grow u_grow (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (grow_start),
      .clean     (grow_clean),
      .base      (base_q),
      .layers    (layers_q),
      .carry     (win.carry),
      .erased_of (erased_of_q),
      .done      (grow_done),
      .overflow  (grow_overflow),
      .clean_done(clean_done),
      .clusters  (clusters),
      .rows      (rows_load.client),
      .fetch     (fetch_grow.client),
      .vstate    (vstate_grow.client),
      .ctab      (ctab_grow.client),
      .members   (members.client)
  );

  lsc_dec_peel u_peel (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (peel_start),
      .commit_layers(commit_q),
      .bank_valid_of(bank_valid_of_q),
      .bank_of      (bank_of_q),
      .clusters     (clusters),
      .done         (peel_done),
      .fetch        (fetch_peel.client),
      .vstate       (vstate_peel.client),
      .ctab         (ctab_peel.client),
      .gvert        (gvert_peel.engine),
      .corr         (corr),
      .order        (order.client)
  );

  lsc_dec_fetch u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .base     (base_q),
      .layers   (layers_q),
      .bank_of  (bank_of_q),
      .erased_of(erased_of_q),
      .fetch    (fetch.unit),
      .rows     (rows_fetch.client),
      .gvert    (gvert_fetch.engine),
      .vstate   (vstate_fetch.client)
  );

  // Fetch requests from growth or the forest
  assign fetch.req = fetch_grow.req || fetch_peel.req;
  assign fetch.vertex = fetch_peel.req ? fetch_peel.vertex : fetch_grow.vertex;
  assign fetch_grow.done = fetch.done && !peel_phase;
  assign fetch_grow.state = fetch.state;
  assign fetch_grow.edges = fetch.edges;
  assign fetch_peel.done = fetch.done && peel_phase;
  assign fetch_peel.state = fetch.state;
  assign fetch_peel.edges = fetch.edges;

  // Row reads, the load and growth on one port, the forest on the other
  assign lrd_grow.rd_en = rows_load.rd_en || (rows_fetch.rd_en && !peel_phase);
  assign lrd_grow.rd_layer = rows_load.rd_en ? rows_load.rd_layer : rows_fetch.rd_layer;
  assign lrd_grow.rd_word = rows_load.rd_en ? rows_load.rd_word : rows_fetch.rd_word;
  assign lrd_grow.meta_layer = rows_load.meta_layer;
  assign lrd_grow.release_valid = 1'b0;
  assign lrd_grow.release_count = '0;
  assign lrd_peel.rd_en = rows_fetch.rd_en && peel_phase;
  assign lrd_peel.rd_layer = rows_fetch.rd_layer;
  assign lrd_peel.rd_word = rows_fetch.rd_word;
  assign lrd_peel.meta_layer = base_q + layer_t'(meta_offset_q);
  assign lrd_peel.release_valid = 1'b0;
  assign lrd_peel.release_count = '0;

  assign rows_load.row = lrd_grow.row;
  assign rows_load.meta = lrd_grow.meta;
  assign rows_load.head = lrd_grow.head;
  assign rows_load.count = lrd_grow.count;
  assign rows_fetch.row = peel_phase ? lrd_peel.row : lrd_grow.row;
  assign rows_fetch.meta = '0;
  assign rows_fetch.head = '0;
  assign rows_fetch.count = '0;

  // Graph entry reads
  assign gvert.rd_en = gvert_fetch.rd_en || gvert_peel.rd_en;
  assign gvert.rd_bank = gvert_peel.rd_en ? gvert_peel.rd_bank : gvert_fetch.rd_bank;
  assign gvert.rd_slot = gvert_peel.rd_en ? gvert_peel.rd_slot : gvert_fetch.rd_slot;
  assign gvert_fetch.entry = gvert.entry;
  assign gvert_fetch.edge_ok = gvert.edge_ok;
  assign gvert_peel.entry = gvert.entry;
  assign gvert_peel.edge_ok = gvert.edge_ok;

  // Vertex state RAM, cleared once after reset
  logic       vram_en;
  logic       vram_we;
  vram_addr_t vram_addr_mux;
  vram_row_t  vram_wdata;
  vram_row_t  vram_wmask;
  vram_row_t  vram_rdata;

  always_comb begin
    if (state_q == StInit) begin
      vram_en = 1'b1;
      vram_we = 1'b1;
      vram_addr_mux = init_addr_q;
      vram_wdata = '0;
      vram_wmask = '1;
    end else if (vstate_fetch.en) begin
      vram_en = 1'b1;
      vram_we = vstate_fetch.we;
      vram_addr_mux = vstate_fetch.addr;
      vram_wdata = vstate_fetch.wdata;
      vram_wmask = vstate_fetch.wmask;
    end else if (vstate_grow.en) begin
      vram_en = 1'b1;
      vram_we = vstate_grow.we;
      vram_addr_mux = vstate_grow.addr;
      vram_wdata = vstate_grow.wdata;
      vram_wmask = vstate_grow.wmask;
    end else begin
      vram_en = vstate_peel.en;
      vram_we = vstate_peel.we;
      vram_addr_mux = vstate_peel.addr;
      vram_wdata = vstate_peel.wdata;
      vram_wmask = vstate_peel.wmask;
    end
  end

  assign vstate_fetch.rdata = vram_rdata;
  assign vstate_grow.rdata  = vram_rdata;
  assign vstate_peel.rdata  = vram_rdata;

  lsc_dec_ram_1p #(
      .Depth(VramDepth),
      .Width($bits(vram_row_t))
  ) u_vstate (
      .clk  (clk),
      .en   (vram_en),
      .we   (vram_we),
      .addr (vram_addr_mux),
      .wdata(vram_wdata),
      .wmask(vram_wmask),
      .rdata(vram_rdata)
  );

  // Cluster table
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

  lsc_dec_ram_1p #(
      .Depth(MaxDefects),
      .Width($bits(cluster_entry_t))
  ) u_clusters (
      .clk  (clk),
      .en   (ctab_en),
      .we   (ctab_we),
      .addr (ctab_addr),
      .wdata(ctab_wdata),
      .wmask('1),
      .rdata(ctab_rdata)
  );

  // Member list during growth, order list during peeling, in one RAM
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

  lsc_dec_ram_1p #(
      .Depth(MaxMembers),
      .Width(ListW)
  ) u_lists (
      .clk  (clk),
      .en   (list_en),
      .we   (list_we),
      .addr (list_addr),
      .wdata(list_wdata),
      .wmask(list_wmask),
      .rdata(list_rdata)
  );

endmodule
