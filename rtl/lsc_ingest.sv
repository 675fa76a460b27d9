// Readout ingest and round buffer

module lsc_ingest
  import lsc_pkg::*;
#(
    parameter int unsigned FrameSlots = 8
) (
    input logic               clk,
    input logic               rst_n,
    input session_t           session,
          lsc_cadence_if.dst  cadence,
          lsc_expect_if.dst   expect_words,
          lsc_plan_if.dst     plan,
          lsc_beat_if.src     beats,
          lsc_event_if.ingest events,

    // Readout lanes
    input  logic [NumLanes-1:0]       ro_tvalid,
    output logic [NumLanes-1:0]       ro_tready,
    input  logic [NumLanes-1:0][31:0] ro_tdata,

    // Decoder event stream
    output logic        ev_tvalid,
    input  logic        ev_tready,
    output logic [63:0] ev_tdata,
    output logic        ev_tlast
);

  localparam int unsigned BeatBits = 64;
  localparam int unsigned BeatIdxW = $clog2(MaskBeats);
  localparam int unsigned CountW = $clog2(NumLanes + 1);

  // Expected words and plan of one round, held until its window opens
  typedef struct packed {
    logic                expect_valid;
    round_t              expect_round;
    word_vec_t           words;
    logic                skipped;
    logic                plan_valid;
    round_t              plan_round;
    logic [NumCtx-1:0]   parity;
    op_id_t [NumCtx-1:0] op_id;
  } round_info_t;

  logic lanes_ready;
  logic [NumLanes-1:0] accept;

  // Lane stage, one cycle after the accepting edge
  logic [NumLanes-1:0] lane_valid;
  word_idx_t lane_word[NumLanes];
  word_t lane_bits[NumLanes];
  logic [NumLanes-1:0] lane_open_tag;
  logic [NumLanes-1:0] lane_prev_tag;
  logic lane_running;
  logic lane_late;
  bank_t lane_bank;
  round_t lane_round;

  // Classes
  logic [NumLanes-1:0] candidate;
  logic [NumLanes-1:0] written;
  logic [NumLanes-1:0] duplicate;
  logic [NumLanes-1:0] late;
  logic [NumLanes-1:0] wrong_tag;
  word_vec_t lane_arrival;

  // Window state
  logic past_deadline;
  logic late_now;
  logic boundary;
  logic drain;
  logic open_in_run;
  logic prev_in_run;
  logic open_lost;
  logic prev_lost;
  logic open_skipped;
  logic open_behind;
  logic open_lost_next;
  round_t frame_next;
  logic [NumBanks-1:0] bank_clear;
  round_info_t next_info;
  round_info_t pend_info;
  word_vec_t open_words;
  logic [NumCtx-1:0] open_parity;
  op_id_t open_op_id[NumCtx];
  word_vec_t erasure;

  // Bank ports
  word_vec_t bank_arrival[NumBanks];
  logic [BeatBits-1:0] bank_bits[NumBanks];
  logic [BeatIdxW-1:0] rd_beat;
  logic release_valid;
  round_t release_round;

  // Lanes take beats from the second cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lanes_ready <= 1'b0;
    end else begin
      lanes_ready <= 1'b1;
    end
  end

  assign ro_tready = {NumLanes{lanes_ready && rst_n}};
  assign accept = ro_tvalid & ro_tready;

  // Deadline of the open window
  assign boundary = cadence.running && cadence.boundary;
  assign drain = cadence.running && cadence.drain && open_in_run;
  assign late_now = cadence.deadline || (past_deadline && !boundary);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_deadline <= 1'b0;
    end else if (boundary) begin
      past_deadline <= cadence.deadline;
    end else if (cadence.deadline) begin
      past_deadline <= 1'b1;
    end
  end

  // Register the accepted beats with their tag match
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
      lane_open_tag <= '0;
      lane_prev_tag <= '0;
      lane_running <= 1'b0;
      lane_late <= 1'b0;
      lane_bank <= '0;
      lane_round <= '0;
    end else begin
      lane_valid <= accept;
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_open_tag[lane] <= ro_tdata[lane][LaneTagLsb+:TagW] == cadence.open_round[TagW-1:0];
        lane_prev_tag[lane] <=
            ro_tdata[lane][LaneTagLsb+:TagW] == tag_t'(cadence.open_round - 1'b1);
      end
      lane_running <= cadence.running;
      lane_late <= late_now;
      lane_bank <= cadence.open_bank;
      lane_round <= cadence.open_round;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_word[lane] <= ro_tdata[lane][LaneWordLsb+:WordW];
      lane_bits[lane] <= ro_tdata[lane][WordBits-1:0];
    end
  end

  // Classify each beat. The window flags change at the boundary edge, so in
  // this stage they still describe the round in which the beat was accepted.
  always_comb begin
    lane_arrival = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (lane_bank == bank_t'(bank)) begin
        lane_arrival = bank_arrival[bank];
      end
    end

    for (int lane = 0; lane < NumLanes; lane++) begin
      logic open_window;
      logic prev_window;
      logic same_word;
      open_window = lane_valid[lane] && lane_running && lane_open_tag[lane] && open_in_run &&
          !open_lost;
      prev_window = lane_valid[lane] && lane_running && lane_prev_tag[lane] && prev_in_run &&
          !prev_lost;
      candidate[lane] = open_window && !lane_late;
      same_word = 1'b0;
      for (int lower = 0; lower < lane; lower++) begin
        if (candidate[lower] && lane_word[lower] == lane_word[lane]) begin
          same_word = 1'b1;
        end
      end
      duplicate[lane] = candidate[lane] && (lane_arrival[lane_word[lane]] || same_word);
      written[lane] = candidate[lane] && !duplicate[lane];
      late[lane] = (open_window && lane_late) || (prev_window && !lane_late);
      wrong_tag[lane] = lane_valid[lane] && !candidate[lane] && !late[lane];
    end
  end

  // Written beats go on to the parity unit
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      beats.valid[lane] = written[lane];
      beats.word[lane]  = lane_word[lane];
      beats.bits[lane]  = lane_bits[lane];
    end
  end
  assign beats.round = lane_round;

  // Count drops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.dup_drops  <= '0;
      events.tag_drops  <= '0;
      events.late_beats <= '0;
    end else begin
      events.dup_drops  <= CountW'($countones(duplicate));
      events.tag_drops  <= CountW'($countones(wrong_tag));
      events.late_beats <= CountW'($countones(late));
    end
  end

  // Hold expected words and plan until the window of their round opens
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_info <= '0;
      pend_info <= '0;
    end else if (!cadence.running) begin
      next_info <= '0;
      pend_info <= '0;
    end else begin
      if (boundary) begin
        pend_info <= next_info;
        next_info <= '0;
      end
      if (expect_words.valid) begin
        next_info.expect_valid <= 1'b1;
        next_info.expect_round <= expect_words.round;
        next_info.words <= expect_words.words;
        next_info.skipped <= expect_words.skipped;
      end
      if (plan.valid) begin
        next_info.plan_valid <= 1'b1;
        next_info.plan_round <= plan.round;
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          next_info.parity[ctx] <= plan.ctx[ctx].active && plan.ctx[ctx].entry_valid &&
              plan.ctx[ctx].parity_round;
          next_info.op_id[ctx] <= plan.ctx[ctx].op_id;
        end
      end
    end
  end

  // A round is lost when its mask frame was skipped, or when the frame of the
  // round two before it is not yet fully accepted, because that frame still
  // reads the bank that the round would reuse
  always_comb begin
    logic   expect_match;
    round_t behind;
    expect_match = pend_info.expect_valid && pend_info.expect_round == cadence.open_round;
    behind = cadence.open_round - RoundW'(2) - frame_next;
    open_skipped = expect_match && pend_info.skipped;
    open_behind = !behind[RoundW-1];
    open_lost_next = open_skipped || open_behind;
  end

  // Open the window at the boundary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_in_run <= 1'b0;
      prev_in_run <= 1'b0;
      open_lost <= 1'b0;
      prev_lost <= 1'b0;
      open_words <= '0;
      open_parity <= '0;
      events.lost_round <= 1'b0;
    end else if (!cadence.running) begin
      open_in_run <= 1'b0;
      prev_in_run <= 1'b0;
      open_lost <= 1'b0;
      prev_lost <= 1'b0;
      open_words <= '0;
      open_parity <= '0;
      events.lost_round <= 1'b0;
    end else begin
      events.lost_round <= 1'b0;
      if (boundary) begin
        logic expect_match;
        logic plan_match;
        expect_match = pend_info.expect_valid && pend_info.expect_round == cadence.open_round;
        plan_match   = pend_info.plan_valid && pend_info.plan_round == cadence.open_round;
        open_in_run <= cadence.open_valid;
        prev_in_run <= open_in_run;
        open_lost <= cadence.open_valid && open_lost_next;
        prev_lost <= open_lost;
        open_words <= expect_match ? pend_info.words : '0;
        open_parity <= plan_match ? pend_info.parity : '0;
        // Leave skipped rounds out, because the registers count each one when
        // its mask frame is skipped
        events.lost_round <= cadence.open_valid && open_behind && !open_skipped;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (boundary) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        open_op_id[ctx] <= pend_info.op_id[ctx];
      end
    end
  end

  // Round of the next event frame to be fully accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_next <= '0;
    end else if (boundary && !cadence.open_valid) begin
      frame_next <= cadence.round;
    end else if (release_valid) begin
      frame_next <= release_round + 1'b1;
    end
  end

  always_comb begin
    bank_clear = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_clear[bank] = boundary && cadence.open_valid && !open_lost_next &&
          cadence.open_bank == bank_t'(bank);
    end
  end

  // Erasures at the end of the drain
  always_comb begin
    erasure = open_words;
    if (!open_lost) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (cadence.open_bank == bank_t'(bank)) begin
          erasure = open_words & ~bank_arrival[bank];
        end
      end
    end
  end

  assign beats.erase_valid = drain;
  assign beats.erase_round = cadence.open_round;
  assign beats.erase_words = erasure;

  // Round buffer
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [NumLanes-1:0] wr_valid;

    assign wr_valid = written & {NumLanes{lane_bank == bank_t'(bank)}};

    lsc_ingest_bank u_bank (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (bank_clear[bank]),
        .wr_valid(wr_valid),
        .wr_word (lane_word),
        .wr_bits (lane_bits),
        .arrival (bank_arrival[bank]),
        .rd_beat (rd_beat),
        .rd_bits (bank_bits[bank])
    );
  end

  // Event frames
  lsc_ingest_events #(
      .FrameSlots(FrameSlots)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .session        (session),
      .push_valid     (drain),
      .push_round     (cadence.open_round),
      .push_lost      (open_lost),
      .push_erasure   (erasure),
      .push_parity    (open_parity),
      .push_op_id     (open_op_id),
      .push_cur_bank  (cadence.open_bank),
      .push_cur_valid (!open_lost),
      .push_prev_bank (cadence.prev_bank),
      .push_prev_valid(prev_in_run && !prev_lost),
      .rd_beat        (rd_beat),
      .bank_bits      (bank_bits),
      .release_valid  (release_valid),
      .release_round  (release_round),
      .ev_tvalid      (ev_tvalid),
      .ev_tready      (ev_tready),
      .ev_tdata       (ev_tdata),
      .ev_tlast       (ev_tlast)
  );

  // Fields this unit does not use
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{cadence.phase, cadence.deadline_phase};
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      unused_inputs ^= ^{plan.ctx[ctx].entry, plan.ctx[ctx].last_round};
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      unused_inputs ^= ^ro_tdata[lane][LaneTagLsb-1:LaneWordLsb+WordW];
    end
  end

endmodule
