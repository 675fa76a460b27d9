// Growth and fetch units with their row reads

module lsc_dec_rows_taken
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
#(
    parameter bit HideRows = 1'b0
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        start,
    input  logic                                                        clean,
    input  layer_t                                                      base,
    input  win_count_t                                                  layers,
    input  logic                    [   NumSlots-1:0]                   carry,
    input  logic                    [  MaxWindow-1:0]                   bank_of,
    input  logic                    [  MaxWindow-1:0][ErasureWords-1:0] erased_of,
    output logic                                                        done,
    output logic                                                        overflow,
    output logic                                                        clean_done,
    output cluster_count_t                                              clusters,
           lsc_dec_fetch_if.client                                      grow_fetch,
           lsc_dec_vstate_if.client                                     grow_vstate,
           lsc_dec_ctab_if.client                                       grow_ctab,
    output logic                                                        members_en,
    output logic                                                        members_we,
    output member_t                                                     members_addr,
    output logic                    [    VertexW-1:0]                   members_wdata,
    input  logic                    [    VertexW-1:0]                   members_rdata,
           lsc_dec_fetch_if.unit                                        fetch,
           lsc_dec_gvert_if.engine                                      fetch_gvert,
           lsc_dec_vstate_if.client                                     fetch_vstate,
    output logic                                                        rd_en_q      [2],
    output layer_t                                                      rd_layer     [2],
    output word_idx_t                                                   rd_word      [2],
    output layer_t                                                      meta_layer   [2],
    output logic                                                        release_valid[2],
    output win_count_t                                                  release_count[2],
    input  layer_row_t                                                  row          [2],
    input  layer_row_t                                                  stale_row    [2],
    input  layer_meta_t                                                 meta         [2],
    input  logic                    [StoreLayers-1:0]                   last_flags   [2],
    input  layer_t                                                      head         [2],
    input  layer_count_t                                                count        [2]
);

  lsc_dec_lrd_if rows_load ();
  lsc_dec_lrd_if rows_fetch ();
  lsc_dec_list_if #(.Width(VertexW)) members ();

  logic load_read_q;
  logic fetch_read_q;
  logic rd_en        [2];

  lsc_dec_grow u_grow (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .clean     (clean),
      .base      (base),
      .layers    (layers),
      .carry     (carry),
      .erased_of (erased_of),
      .done      (done),
      .overflow  (overflow),
      .clean_done(clean_done),
      .clusters  (clusters),
      .rows      (rows_load.client),
      .fetch     (grow_fetch),
      .vstate    (grow_vstate),
      .ctab      (grow_ctab),
      .members   (members.client)
  );

  lsc_dec_fetch u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .base     (base),
      .layers   (layers),
      .bank_of  (bank_of),
      .erased_of(erased_of),
      .fetch    (fetch),
      .rows     (rows_fetch.client),
      .gvert    (fetch_gvert),
      .vstate   (fetch_vstate)
  );

  // Note each unit's own reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_read_q  <= 1'b0;
      fetch_read_q <= 1'b0;
    end else begin
      load_read_q  <= rows_load.rd_en;
      fetch_read_q <= rows_fetch.rd_en;
    end
  end

  // Compare the read requests a cycle late
  // A port that is an alias of the request would cut the request off from the
  // unit state in every partition, so that the read flags could not be
  // related to that state.
  always_ff @(posedge clk) begin
    rd_en_q <= rd_en;
  end

  // Give another row in every cycle that does not follow the unit's read
  assign rows_load.row = (HideRows && !load_read_q) ? stale_row[0] : row[0];
  assign rows_fetch.row = (HideRows && !fetch_read_q) ? stale_row[1] : row[1];

  // Pass the row ports, indexed growth, fetch
  assign rd_en[0] = rows_load.rd_en;
  assign rd_layer[0] = rows_load.rd_layer;
  assign rd_word[0] = rows_load.rd_word;
  assign meta_layer[0] = rows_load.meta_layer;
  assign release_valid[0] = rows_load.release_valid;
  assign release_count[0] = rows_load.release_count;
  assign rows_load.meta = meta[0];
  assign rows_load.last_flags = last_flags[0];
  assign rows_load.head = head[0];
  assign rows_load.count = count[0];

  assign rd_en[1] = rows_fetch.rd_en;
  assign rd_layer[1] = rows_fetch.rd_layer;
  assign rd_word[1] = rows_fetch.rd_word;
  assign meta_layer[1] = rows_fetch.meta_layer;
  assign release_valid[1] = rows_fetch.release_valid;
  assign release_count[1] = rows_fetch.release_count;
  assign rows_fetch.meta = meta[1];
  assign rows_fetch.last_flags = last_flags[1];
  assign rows_fetch.head = head[1];
  assign rows_fetch.count = count[1];

  // Pass the member list port
  assign members_en = members.en;
  assign members_we = members.we;
  assign members_addr = members.addr;
  assign members_wdata = members.wdata;
  assign members.rdata = members_rdata;

endmodule
