// Decoder layer store checks

module lsc_dec_layers_checker
  import lsc_dec_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input layer_count_t                   count,
    input logic                           full,
    input logic                           push,
    input logic                           row_we,
    input logic                           release_valid,
    input win_count_t                     release_count,
    input logic                           grow_release,
    input logic                           peel_release,
    input logic                           grow_rd,
    input logic                           peel_rd,
    input logic                           commit_rd,
    input logic         [StoreLayers-1:0] stored
);

  // Keep the fill count within the ring
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= layer_count_t'(StoreLayers) && full == (count == layer_count_t'(StoreLayers)))
  else $error("dec layers: fill count out of range");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(stored) == int'(count))
  else $error("dec layers: stored flags disagree with the fill count");

  // Push and write rows only with room in the ring
  assert property (@(posedge clk) disable iff (!rst_n) push || row_we |-> !full)
  else $error("dec layers: layer written while the ring is full");

  // Release only stored layers, and only from the commit port
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_count != '0 && layer_count_t'(release_count) <= count)
  else $error("dec layers: release of layers not stored");

  assert property (@(posedge clk) disable iff (!rst_n) !grow_release && !peel_release)
  else $error("dec layers: release from an engine port");

  // Share the row read port one reader at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({grow_rd, peel_rd, commit_rd}))
  else $error("dec layers: two row reads in one cycle");

  // Cover points
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  c_push_release :
  cover property (@(posedge clk) disable iff (!rst_n) push && release_valid);

endmodule

bind lsc_dec_layers lsc_dec_layers_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .count        (count_q),
    .full         (lwr.full),
    .push         (lwr.push),
    .row_we       (lwr.row_we),
    .release_valid(lrd_commit.release_valid),
    .release_count(lrd_commit.release_count),
    .grow_release (lrd_grow.release_valid),
    .peel_release (lrd_peel.release_valid),
    .grow_rd      (lrd_grow.rd_en),
    .peel_rd      (lrd_peel.rd_en),
    .commit_rd    (lrd_commit.rd_en),
    .stored       (stored_q)
);
