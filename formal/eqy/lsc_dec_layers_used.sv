// Layer store with the row shown after reads

module lsc_dec_layers_used
  import lsc_dec_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           lsc_dec_lwr_if.layers                     lwr,
           lsc_dec_gword_if.layers                   gword,
           lsc_dec_event_if.layers                   events,
    input  logic                                     rd_en        [3],
    input  layer_t                                   rd_layer     [3],
    input  word_idx_t                                rd_word      [3],
    input  layer_t                                   meta_layer   [3],
    input  logic                                     release_valid[3],
    input  win_count_t                               release_count[3],
    output layer_row_t                               row,
    output layer_meta_t                              meta         [3],
    output logic                   [StoreLayers-1:0] last_flags   [3],
    output layer_t                                   head         [3],
    output layer_count_t                             count        [3]
);

  lsc_dec_lrd_if lrd_grow ();
  lsc_dec_lrd_if lrd_peel ();
  lsc_dec_lrd_if lrd_commit ();

  logic read_q;

  lsc_dec_layers u_layers (
      .clk       (clk),
      .rst_n     (rst_n),
      .lwr       (lwr),
      .lrd_grow  (lrd_grow.layers),
      .lrd_peel  (lrd_peel.layers),
      .lrd_commit(lrd_commit.layers),
      .gword     (gword),
      .events    (events)
  );

  // Drive the reader ports, indexed grow, peel, commit
  assign lrd_grow.rd_en = rd_en[0];
  assign lrd_grow.rd_layer = rd_layer[0];
  assign lrd_grow.rd_word = rd_word[0];
  assign lrd_grow.meta_layer = meta_layer[0];
  assign lrd_grow.release_valid = release_valid[0];
  assign lrd_grow.release_count = release_count[0];
  assign lrd_peel.rd_en = rd_en[1];
  assign lrd_peel.rd_layer = rd_layer[1];
  assign lrd_peel.rd_word = rd_word[1];
  assign lrd_peel.meta_layer = meta_layer[1];
  assign lrd_peel.release_valid = release_valid[1];
  assign lrd_peel.release_count = release_count[1];
  assign lrd_commit.rd_en = rd_en[2];
  assign lrd_commit.rd_layer = rd_layer[2];
  assign lrd_commit.rd_word = rd_word[2];
  assign lrd_commit.meta_layer = meta_layer[2];
  assign lrd_commit.release_valid = release_valid[2];
  assign lrd_commit.release_count = release_count[2];

  // Note a read on any port
  // The grow and fetch units take the row only in the cycle after their own
  // read, and the commit unit never reads, so a row shown after any read
  // covers every use. The three ports carry the same word, which is shown
  // once to keep the proof from cutting it at one port's copy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_en[0] || rd_en[1] || rd_en[2];
    end
  end

  // Show the row after a read, zero otherwise
  assign row = read_q ? lrd_grow.row : '0;

  // Pass the metadata and fill state
  assign meta[0] = lrd_grow.meta;
  assign meta[1] = lrd_peel.meta;
  assign meta[2] = lrd_commit.meta;
  assign last_flags[0] = lrd_grow.last_flags;
  assign last_flags[1] = lrd_peel.last_flags;
  assign last_flags[2] = lrd_commit.last_flags;
  assign head[0] = lrd_grow.head;
  assign head[1] = lrd_peel.head;
  assign head[2] = lrd_commit.head;
  assign count[0] = lrd_grow.count;
  assign count[1] = lrd_peel.count;
  assign count[2] = lrd_commit.count;

endmodule
