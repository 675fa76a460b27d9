// Decoding engine checks

module lsc_dec_engine_checker
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               win_start,
    input win_count_t         win_layers,
    input win_count_t         win_commit_layers,
    input logic               win_grow_done,
    input logic               win_done,
    input logic               win_overflow,
    input logic               idle,
    input win_count_t         commit_layers,
    input logic               corr_valid,
    input logic               corr_ready,
    input logic        [33:0] corr_beat,
    input win_count_t         corr_layer,
    input logic               corr_carry_valid,
    input logic               grow_row_read,
    input logic               peel_row_read,
    input logic               release_valid,
    input logic        [ 2:0] vstate_clients,
    input logic        [ 1:0] ctab_clients,
    input logic        [ 1:0] gvert_clients,
    input logic               fetch_req,
    input logic               fetch_done,
    input logic               meta_fill,
    input peel_state_e        peel_state,
    input logic               peel_parity,
    input logic               peel_has_edge
);

  logic in_window;
  logic grown;
  logic beat_sent;
  logic fetch_busy;

  // Track the window and the fetch in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_window <= 1'b0;
      grown <= 1'b0;
      beat_sent <= 1'b0;
      fetch_busy <= 1'b0;
    end else begin
      if (win_start) begin
        in_window <= 1'b1;
        grown <= 1'b0;
        beat_sent <= 1'b0;
      end else if (win_done) begin
        in_window <= 1'b0;
      end
      if (win_grow_done) begin
        grown <= 1'b1;
      end
      if (corr_valid && corr_ready) begin
        beat_sent <= 1'b1;
      end
      if (fetch_req) begin
        fetch_busy <= 1'b1;
      end else if (fetch_done) begin
        fetch_busy <= 1'b0;
      end
    end
  end

  // Window handshake
  assert property (@(posedge clk) disable iff (!rst_n) win_start |-> !in_window && idle)
  else $error("dec engine: window started while one runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      win_start |-> win_layers >= 1 && win_layers <= win_count_t'(MaxWindow) &&
      win_commit_layers >= 1 && win_commit_layers <= win_layers)
  else $error("dec engine: window size out of range");

  assert property (@(posedge clk) disable iff (!rst_n) win_done |-> in_window && grown)
  else $error("dec engine: done without a window or before growth ended");

  assert property (@(posedge clk) disable iff (!rst_n) win_done |=> !win_done)
  else $error("dec engine: done held for more than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) win_grow_done |=> !win_grow_done)
  else $error("dec engine: growth end held for more than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) win_done && win_overflow |-> !beat_sent)
  else $error("dec engine: correction edge sent in a window over capacity");

  // Correction edges
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid && !corr_ready |=> corr_valid && $stable(
      corr_beat
  ))
  else $error("dec engine: correction edge dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid |-> in_window && grown && corr_layer < commit_layers)
  else $error("dec engine: correction edge outside the committed layers");

  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid && corr_carry_valid |-> corr_layer == commit_layers - 1'b1)
  else $error("dec engine: carried defect from a layer other than the last committed");

  // Shared ports
  assert property (@(posedge clk) disable iff (!rst_n) !(grow_row_read && peel_row_read))
  else $error("dec engine: both row ports read in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !release_valid)
  else $error("dec engine: layers released by the engine");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(vstate_clients))
  else $error("dec engine: two clients on the vertex state RAM");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctab_clients))
  else $error("dec engine: two clients on the cluster table");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gvert_clients))
  else $error("dec engine: two clients on the graph entry port");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_req |-> !fetch_busy)
  else $error("dec engine: fetch requested while one is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_req |-> !meta_fill)
  else $error("dec engine: fetch before the layer metadata of the window is in place");

  // Peeling leaves an even root off the boundary
  assert property (@(posedge clk) disable iff (!rst_n)
      peel_state == PeelRevParity && !peel_has_edge |-> !peel_parity)
  else $error("dec engine: odd root in a cluster that does not touch the boundary");

  // Cover points of the test plan
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) win_done && win_overflow);

  c_carry_edge :
  cover property (@(posedge clk) disable iff (!rst_n) corr_valid && corr_ready && corr_carry_valid);

  c_corr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) corr_valid && !corr_ready);

  c_start_while_clearing :
  cover property (@(posedge clk) disable iff (!rst_n) win_start && !idle);

endmodule

bind lsc_dec_engine lsc_dec_engine_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .win_start(win.start),
    .win_layers(win.layers),
    .win_commit_layers(win.commit_layers),
    .win_grow_done(win.grow_done),
    .win_done(win.done),
    .win_overflow(win.overflow),
    .idle(state_q == StIdle || state_q == StInit),
    .commit_layers(commit_q),
    .corr_valid(corr.valid),
    .corr_ready(corr.ready),
    .corr_beat({
      corr.layer,
      corr.seam_a_valid,
      corr.seam_a,
      corr.seam_b_valid,
      corr.seam_b,
      corr.label,
      corr.carry_valid,
      corr.carry_slot
    }),
    .corr_layer(corr.layer),
    .corr_carry_valid(corr.carry_valid),
    .grow_row_read(lrd_grow.rd_en),
    .peel_row_read(lrd_peel.rd_en),
    .release_valid(lrd_grow.release_valid || lrd_peel.release_valid),
    .vstate_clients({vstate_fetch.en, vstate_grow.en, vstate_peel.en}),
    .ctab_clients({ctab_grow.en, ctab_peel.en}),
    .gvert_clients({gvert_fetch.rd_en, gvert_peel.rd_en}),
    .fetch_req(fetch.req),
    .fetch_done(fetch.done),
    .meta_fill(meta_fill_q),
    .peel_state(u_peel.state_q),
    .peel_parity(u_peel.node_parity),
    .peel_has_edge(u_peel.node_q.has_edge)
);
