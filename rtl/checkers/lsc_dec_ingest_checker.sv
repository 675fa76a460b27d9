// Decoder ingest checks

module lsc_dec_ingest_checker
  import lsc_dec_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ev_tvalid,
    input logic                   ev_tready,
    input logic                   ev_tlast,
    input logic                   skip,
    input logic                   at_header,
    input logic                   frame_end,
    input logic                   layer_start,
    input logic                   store_full,
    input logic      [  CountW:0] fill,
    input logic                   row_we,
    input word_idx_t              row_word,
    input logic                   push,
    input logic      [  LayerW:0] queue_count,
    input logic                   enqueue,
    input logic                   dequeue,
    input logic      [MaskKeep:0] kept_count,
    input logic                   mask_drop,
    input logic                   malformed
);

  localparam int unsigned QueueDepth = StoreLayers;

  // Keep the event input closed from the first reset cycle to the cycle after it
  assert property (@(posedge clk) !rst_n |-> !ev_tready)
  else $error("dec ingest: ev_tready high in reset");

  assert property (@(posedge clk) !rst_n |=> !ev_tready)
  else $error("dec ingest: ev_tready high in the cycle that leaves reset");

  // Hold a header only while the store and the frames in flight fill 64 layers
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && at_header && !ev_tready |-> fill >= (CountW + 1)'(StoreLayers))
  else $error("dec ingest: header held with %0d layers stored or in flight", fill);

  // Hold beats back only at a header
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !at_header |-> ev_tready)
  else $error("dec ingest: ev_tready low inside a frame");

  // Take no frame while beats are dropped
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> !at_header && !frame_end)
  else $error("dec ingest: frame taken while beats are dropped");

  // Drop beats after a frame cut at its 18th beat
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && !ev_tlast |=> skip)
  else $error("dec ingest: beats after a cut frame not dropped");

  // Take the bank of a layer once, with its header
  assert property (@(posedge clk) disable iff (!rst_n)
      layer_start |-> ev_tvalid && ev_tready && at_header)
  else $error("dec ingest: layer start without a header");

  // Never count more layers than the store holds
  assert property (@(posedge clk) disable iff (!rst_n) fill <= (CountW + 1)'(StoreLayers))
  else $error("dec ingest: more than 64 layers stored or in flight");

  // Write rows only while the store has room
  assert property (@(posedge clk) disable iff (!rst_n) row_we |-> !store_full)
  else $error("dec ingest: row written while the store is full");

  // Write the rows of a layer in order and push after the last
  assert property (@(posedge clk) disable iff (!rst_n) row_we && row_word != '0 |-> $past(
      row_we
  ) && row_word == $past(
      row_word
  ) + word_idx_t'(1))
  else $error("dec ingest: rows of a layer not written one a cycle in order");

  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> row_we && row_word == word_idx_t'(NumWords - 1))
  else $error("dec ingest: layer pushed before its last row");

  // Keep the entry queue within its depth
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count <= (LayerW + 1)'(QueueDepth)
      && !(enqueue && !dequeue && queue_count == (LayerW + 1)'(QueueDepth)))
  else $error("dec ingest: entry queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) dequeue |-> queue_count != '0)
  else $error("dec ingest: entry queue underflow");

  // Keep at most four mask frames
  assert property (@(posedge clk) disable iff (!rst_n) kept_count <= (MaskKeep + 1)'(MaskKeep))
  else $error("dec ingest: more than four mask frames kept");

  // Cover points
  c_store_full_header :
  cover property (@(posedge clk) disable iff (!rst_n) ev_tvalid && at_header && !ev_tready);

  c_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end && malformed);

  c_skip_after_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_end && !ev_tlast ##[1:$] skip && ev_tvalid && ev_tready && ev_tlast);

  c_mask_drop :
  cover property (@(posedge clk) disable iff (!rst_n) mask_drop);

endmodule

bind lsc_dec_ingest lsc_dec_ingest_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .ev_tvalid  (ev_tvalid),
    .ev_tready  (ev_tready),
    .ev_tlast   (ev_tlast),
    .skip       (skip_q),
    .at_header  (at_header),
    .frame_end  (frame_end),
    .layer_start(gword.layer_start),
    .store_full (lwr.full),
    .fill       (fill),
    .row_we     (lwr.row_we),
    .row_word   (lwr.row_word),
    .push       (lwr.push),
    .queue_count(queue_count_q),
    .enqueue    (enqueue),
    .dequeue    (dequeue),
    .kept_count (unused_kept_count),
    .mask_drop  (mask_drop),
    .malformed  (malformed)
);
