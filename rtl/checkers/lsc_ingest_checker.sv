// Ingest assertions

module lsc_ingest_checker
  import lsc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     drain,
    input logic                     boundary,
    input logic      [NumLanes-1:0] ro_tvalid,
    input logic      [NumLanes-1:0] ro_tready,
    input logic                     beat_valid [NumLanes],
    input word_idx_t                beat_word  [NumLanes],
    input logic                     erase_valid,
    input logic      [         2:0] dup_drops,
    input logic      [         2:0] tag_drops,
    input logic      [         2:0] late_beats,
    input logic                     lost_round,
    input logic                     ev_tvalid,
    input logic                     ev_tready,
    input logic      [        63:0] ev_tdata,
    input logic                     ev_tlast
);

  localparam int unsigned CountW = $clog2(NumLanes + 1);
  localparam int unsigned FrameBeatW = $clog2(EventFrameBeats);
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [NumLanes-1:0] accept;
  logic [NumLanes-1:0] accept_q;
  logic [NumLanes-1:0] written;
  logic same_word_written;
  logic [CountW-1:0] accepted_q;
  logic [CountW-1:0] accepted_qq;
  logic [CountW-1:0] written_q;
  logic [SettleW-1:0] settled;
  logic [FrameBeatW-1:0] frame_beat;
  logic header_seen;
  round_t header_round;

  assign accept = ro_tvalid & ro_tready;

  always_comb begin
    same_word_written = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      written[lane] = beat_valid[lane];
      for (int lower = 0; lower < lane; lower++) begin
        if (beat_valid[lane] && beat_valid[lower] && beat_word[lane] == beat_word[lower]) begin
          same_word_written = 1'b1;
        end
      end
    end
  end

  // Track accepted and written beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
      accept_q <= '0;
      accepted_q <= '0;
      accepted_qq <= '0;
      written_q <= '0;
    end else begin
      if (settled != SettleW'(SettleCycles)) begin
        settled <= settled + 1'b1;
      end
      accept_q <= accept;
      accepted_q <= CountW'($countones(accept));
      accepted_qq <= accepted_q;
      written_q <= CountW'($countones(written));
    end
  end

  // Track event frame beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_beat   <= '0;
      header_seen  <= 1'b0;
      header_round <= '0;
    end else if (ev_tvalid && ev_tready) begin
      frame_beat <= ev_tlast ? '0 : frame_beat + 1'b1;
      if (frame_beat == '0) begin
        header_seen  <= 1'b1;
        header_round <= ev_tdata[RoundW-1:0];
      end
    end
  end

  // Reset behaviour of the ports
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> ro_tready == '0 && !ev_tvalid);

  a_ready_low_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> ro_tready == '0 && !ev_tvalid);

  a_lanes_full_rate :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> ro_tready == '1);

  // Every accepted beat is written or dropped in exactly one class
  a_drop_accounting :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == SettleW'(SettleCycles) |->
      accepted_qq == written_q + dup_drops + tag_drops + late_beats);

  a_written_was_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled != '0 |-> (written & ~accept_q) == '0);

  a_written_words_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !same_word_written);

  a_erase_at_drain :
  assert property (@(posedge clk) disable iff (!rst_n) erase_valid |-> drain);

  a_lost_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) lost_round |-> $past(boundary));

  // Event frames of 18 beats in round order
  a_tlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_tvalid |-> ev_tlast == (frame_beat == FrameBeatW'(EventFrameBeats - 1)));

  a_frames_in_round_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_tvalid && frame_beat == '0 && header_seen |->
      ev_tdata[RoundW-1:0] == header_round + 1'b1);

  // Stream held under backpressure
  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_tvalid && !ev_tready |=> ev_tvalid && $stable(
      ev_tdata
  ) && $stable(
      ev_tlast
  ));

  // Cover points of the test plan
  localparam int unsigned ResetLengths = 12;
  localparam int unsigned ResetCountW = $clog2(ResetLengths + 2);

  logic                   reset_q;
  logic                   ev_tvalid_q;
  logic [ResetCountW-1:0] reset_cycles;

  // Count the cycles of a reset, up to one past the longest length covered
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    ev_tvalid_q <= rst_n && ev_tvalid;
    if (rst_n) begin
      reset_cycles <= '0;
    end else if (reset_cycles != ResetCountW'(ResetLengths + 1)) begin
      reset_cycles <= reset_cycles + 1'b1;
    end
  end

  for (genvar n = 1; n <= ResetLengths; n++) begin : g_reset_length
    c_reset_length :
    cover property (@(posedge clk) rst_n && reset_q && reset_cycles == ResetCountW'(n));
  end

  c_reset_in_event_frame :
  cover property (@(posedge clk) !rst_n && !reset_q && ev_tvalid_q);

  c_beat_in_reset :
  cover property (@(posedge clk) !rst_n && ro_tvalid != '0);

  c_beat_as_reset_ends :
  cover property (@(posedge clk) rst_n && reset_q && ro_tvalid != '0);

endmodule

bind lsc_ingest lsc_ingest_checker u_ingest_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .drain      (cadence.drain),
    .boundary   (cadence.boundary),
    .ro_tvalid  (ro_tvalid),
    .ro_tready  (ro_tready),
    .beat_valid (beats.valid),
    .beat_word  (beats.word),
    .erase_valid(beats.erase_valid),
    .dup_drops  (events.dup_drops),
    .tag_drops  (events.tag_drops),
    .late_beats (events.late_beats),
    .lost_round (events.lost_round),
    .ev_tvalid  (ev_tvalid),
    .ev_tready  (ev_tready),
    .ev_tdata   (ev_tdata),
    .ev_tlast   (ev_tlast)
);
