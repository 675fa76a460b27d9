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
    input round_t                   erase_round,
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

  // Follow the queue of closed rounds from the ports. A round is pushed at its
  // drain, and a slot frees when the last beat of its frame is loaded, which
  // shows as a new last beat on the stream a cycle later.
  localparam int unsigned QueueFrames = 8;
  localparam int unsigned WaitingRoundsMax = 16_383;

  logic        last_held;
  logic        last_loaded;
  int unsigned queued_q;
  int unsigned queued;
  logic        queue_full;
  logic        wait_push;
  logic        wait_drain;
  int unsigned waiting;
  round_t      wait_first;
  int unsigned wait_counted;
  int unsigned wait_dropped;
  logic        gap_valid;
  round_t      gap_after;
  round_t      gap_size;
  round_t      gap_now;

  assign last_loaded = ev_tvalid && ev_tlast && !last_held;
  assign queued = queued_q - 32'(last_loaded);
  assign queue_full = queued >= QueueFrames;
  assign wait_push = erase_valid && (queue_full || waiting != 0);
  assign wait_drain = !erase_valid && !queue_full && waiting != 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_held    <= 1'b0;
      queued_q     <= 0;
      waiting      <= 0;
      wait_first   <= '0;
      wait_counted <= 0;
      wait_dropped <= 0;
      gap_valid    <= 1'b0;
      gap_after    <= '0;
      gap_size     <= '0;
    end else begin
      last_held <= ev_tvalid && ev_tlast && !ev_tready;
      queued_q  <= queued + 32'((erase_valid && !wait_push) || wait_drain);

      // Count rounds that wait outside the queue, and drop those past the limit
      if (wait_push && waiting == 0) begin
        waiting      <= 1;
        wait_first   <= erase_round;
        wait_counted <= 1;
        wait_dropped <= 0;
      end else if (wait_push && waiting == WaitingRoundsMax) begin
        wait_dropped <= wait_dropped + 1;
      end else if (wait_push) begin
        waiting      <= waiting + 1;
        wait_counted <= wait_counted + 1;
      end else if (wait_drain) begin
        waiting <= waiting - 1;
      end

      // Note the gap that the dropped rounds leave after the last waiting frame
      if (wait_drain && waiting == 1 && wait_dropped != 0) begin
        gap_valid <= 1'b1;
        gap_after <= wait_first + round_t'(wait_counted - 1);
        gap_size  <= round_t'(wait_dropped);
      end else if (ev_tvalid && ev_tready && frame_beat == '0 && header_seen
          && header_round == gap_after) begin
        gap_valid <= 1'b0;
      end
    end
  end

  assign gap_now = (gap_valid && header_round == gap_after) ? gap_size : '0;

  // Check the follower itself
  a_queue_followed :
  assert property (@(posedge clk) disable iff (!rst_n) last_loaded |-> queued_q != 0);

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

  // Event frames of 18 beats in round order. The frames of waiting rounds
  // are numbered on from the first of them, so the rounds dropped past the
  // limit are missing after the last of those frames.
  a_tlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_tvalid |-> ev_tlast == (frame_beat == FrameBeatW'(EventFrameBeats - 1)));

  a_frames_in_round_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_tvalid && frame_beat == '0 && header_seen |->
      ev_tdata[RoundW-1:0] == header_round + 1'b1 + gap_now);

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
    .erase_round(beats.erase_round),
    .dup_drops  (events.dup_drops),
    .tag_drops  (events.tag_drops),
    .late_beats (events.late_beats),
    .lost_round (events.lost_round),
    .ev_tvalid  (ev_tvalid),
    .ev_tready  (ev_tready),
    .ev_tdata   (ev_tdata),
    .ev_tlast   (ev_tlast)
);
