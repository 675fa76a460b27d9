// Seam parity contexts

module lsc_parity
  import lsc_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          lsc_cadence_if.dst       cadence,
          lsc_plan_if.dst          plan,
          lsc_beat_if.dst          beats,
          lsc_lane_map_if.parity   lane_map,
          lsc_parity_res_if.parity parity_res,
          lsc_link_rep_if.parity   link_rep,
          lsc_event_if.parity      events
);

  localparam int unsigned PlanSlots = 2;

  // Plan fields kept per context
  typedef struct packed {
    logic      active;
    logic      entry_valid;
    entry_t    entry;
    logic      parity_round;
    logic      last_round;
    ctx_link_t xlink;
  } ctx_track_t;

  // Plan store, even and odd rounds
  logic       slot_valid [PlanSlots];
  round_t     slot_round [PlanSlots];
  ctx_track_t slot_ctx   [PlanSlots] [  NumCtx];

  // Readout window
  logic       win_valid;
  round_t     win_round;
  ctx_track_t win_ctx    [   NumCtx];
  logic       next_active[   NumCtx];
  logic       closed     [   NumCtx];

  // Lane pipeline
  logic       map_valid  [ NumLanes];
  word_idx_t  map_word   [ NumLanes];
  word_t      map_bits   [ NumLanes];
  map_entry_t map_entry  [ NumLanes] [WordBits];

  // Accumulators
  logic       acc        [   NumCtx];
  word_vec_t  arrived;

  // Store each plan by round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < PlanSlots; s++) begin
        slot_valid[s] <= 1'b0;
      end
    end else if (plan.valid) begin
      slot_valid[plan.round[0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (plan.valid) begin
      slot_round[plan.round[0]] <= plan.round;
      for (int c = 0; c < NumCtx; c++) begin
        slot_ctx[plan.round[0]][c] <= '{
            active: plan.ctx[c].active,
            entry_valid: plan.ctx[c].entry_valid,
            entry: plan.ctx[c].entry,
            parity_round: plan.ctx[c].parity_round,
            last_round: plan.ctx[c].last_round,
            xlink: plan.xlink[c]
        };
      end
    end
  end

  // Look up the plans of the opening window and the round after it
  round_t open_next;
  logic   open_slot;
  logic   next_slot;
  logic   open_hit;
  logic   next_hit;

  assign open_next = cadence.open_round + round_t'(1);
  assign open_slot = cadence.open_round[0];
  assign next_slot = open_next[0];
  assign open_hit  = slot_valid[open_slot] && (slot_round[open_slot] == cadence.open_round);
  assign next_hit  = slot_valid[next_slot] && (slot_round[next_slot] == open_next);

  ctx_track_t open_ctx[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      open_ctx[c] = open_hit ? slot_ctx[open_slot][c] : '0;
    end
  end

  // The ingest unit only forwards beats and erasures of the open round
  logic unused_round;
  assign unused_round = ^{beats.round, beats.erase_round};

  // Drain closes the window
  logic drain;
  assign drain = beats.erase_valid && win_valid;

  // Open the window at the boundary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_round <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        win_ctx[c]     <= '0;
        next_active[c] <= 1'b0;
      end
    end else if (cadence.boundary) begin
      win_valid <= cadence.open_valid;
      win_round <= cadence.open_round;
      for (int c = 0; c < NumCtx; c++) begin
        win_ctx[c]     <= open_ctx[c];
        next_active[c] <= next_hit && slot_ctx[next_slot][c].active;
      end
    end else if (drain) begin
      win_valid <= 1'b0;
    end
  end

  // Select the map word of each lane
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_word
    assign lane_map.word[l] = beats.word[l];
  end

  // Register the beats with their map entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NumLanes; l++) begin
        map_valid[l] <= 1'b0;
      end
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        map_valid[l] <= beats.valid[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      map_word[l]  <= beats.word[l];
      map_bits[l]  <= beats.bits[l];
      map_entry[l] <= lane_map.entry[l];
    end
  end

  // Reduce each context across the lanes
  logic      beat_par   [NumCtx];
  word_vec_t beat_words;

  always_comb begin
    beat_words = '0;
    for (int c = 0; c < NumCtx; c++) begin
      beat_par[c] = 1'b0;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (map_valid[l]) begin
        beat_words[map_word[l]] = 1'b1;
        for (int i = 0; i < WordBits; i++) begin
          for (int c = 0; c < NumCtx; c++) begin
            beat_par[c] ^= map_bits[l][i] && map_entry[l][i].valid
                && (map_entry[l][i].ctx == ctx_t'(c));
          end
        end
      end
    end
  end

  // Accumulate, cleared when a window opens
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        acc[c] <= 1'b0;
      end
    end else if (cadence.boundary) begin
      arrived <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        acc[c] <= 1'b0;
      end
    end else begin
      arrived <= arrived | beat_words;
      for (int c = 0; c < NumCtx; c++) begin
        acc[c] <= acc[c] ^ beat_par[c];
      end
    end
  end

  // Check completion
  logic missing[NumCtx];
  logic erased [NumCtx];
  logic close  [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      missing[c] = |(lane_map.ctx_words[c] & ~arrived);
      erased[c]  = |(lane_map.ctx_words[c] & (beats.erase_words | ~arrived));
      close[c]   = win_valid && win_ctx[c].active && !closed[c] && (!missing[c] || drain);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        closed[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        closed[c] <= !cadence.boundary && (closed[c] || close[c]);
      end
    end
  end

  // Cross-instance pairings
  logic      open_start;
  logic      open_active      [NumCtx];
  logic      open_entry_valid [NumCtx];
  entry_t    open_entry       [NumCtx];
  logic      open_parity_round[NumCtx];
  logic      open_last_round  [NumCtx];
  ctx_link_t open_xlink       [NumCtx];
  logic      plan_active      [NumCtx];
  logic      win_active       [NumCtx];
  logic      win_parity_round [NumCtx];
  ctx_link_t win_xlink        [NumCtx];
  logic      close_erased     [NumCtx];
  logic      local_ctx        [NumCtx];
  logic      settle           [NumCtx];
  logic      settle_par       [NumCtx];
  logic      settle_value     [NumCtx];
  logic      settle_erased    [NumCtx];
  logic      settle_era       [NumCtx];
  logic      settle_end       [NumCtx];
  entry_t    settle_entry     [NumCtx];
  round_t    settle_round     [NumCtx];
  logic      xlink_done       [NumCtx];
  link_err_t xlink_errors;

  assign open_start = cadence.boundary && cadence.open_valid;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      plan_active[c]       = plan.ctx[c].active;
      open_active[c]       = open_ctx[c].active;
      open_entry_valid[c]  = open_ctx[c].entry_valid;
      open_entry[c]        = open_ctx[c].entry;
      open_parity_round[c] = open_ctx[c].parity_round;
      open_last_round[c]   = open_ctx[c].last_round;
      open_xlink[c]        = open_ctx[c].xlink;
      win_active[c]        = win_ctx[c].active;
      win_parity_round[c]  = win_ctx[c].parity_round;
      win_xlink[c]         = win_ctx[c].xlink;
      close_erased[c]      = drain && erased[c];
      local_ctx[c]         = win_ctx[c].xlink.role == RoleLocal;
    end
  end

  lsc_parity_xlink u_xlink (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_timeout     (cadence.link_timeout),
      .plan_valid       (plan.valid),
      .plan_active      (plan_active),
      .plan_xlink       (plan.xlink),
      .open_start       (open_start),
      .open_round       (cadence.open_round),
      .open_active      (open_active),
      .open_entry_valid (open_entry_valid),
      .open_entry       (open_entry),
      .open_parity_round(open_parity_round),
      .open_last_round  (open_last_round),
      .open_xlink       (open_xlink),
      .win_valid        (win_valid),
      .win_round        (win_round),
      .win_active       (win_active),
      .win_parity_round (win_parity_round),
      .win_xlink        (win_xlink),
      .closed           (closed),
      .close            (close),
      .close_parity     (acc),
      .close_erased     (close_erased),
      .drain            (drain),
      .rx_report        (link_rep.rx_report),
      .hello            (link_rep.hello),
      .tx_report        (link_rep.tx_report),
      .settle           (settle),
      .settle_par       (settle_par),
      .settle_value     (settle_value),
      .settle_erased    (settle_erased),
      .settle_era       (settle_era),
      .settle_end       (settle_end),
      .settle_entry     (settle_entry),
      .settle_round     (settle_round),
      .done             (xlink_done),
      .link_errors      (xlink_errors)
  );

  // Report by commit entry. A local context reports from its read-out
  // window, an owner context when its round settles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_res.ctx_done <= '0;
      events.parity_link_errors <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        parity_res.par_valid[c] <= 1'b0;
        parity_res.era_valid[c] <= 1'b0;
        parity_res.end_valid[c] <= 1'b0;
      end
    end else begin
      events.parity_link_errors <= xlink_errors;
      for (int c = 0; c < NumCtx; c++) begin
        parity_res.par_valid[c] <= settle_par[c] || (local_ctx[c] && close[c]
            && win_ctx[c].entry_valid && win_ctx[c].parity_round);
        parity_res.era_valid[c] <= settle_era[c] || (local_ctx[c] && drain
            && win_ctx[c].active && win_ctx[c].entry_valid && erased[c]);
        parity_res.end_valid[c] <= settle_end[c] || (local_ctx[c] && drain
            && win_ctx[c].active && win_ctx[c].entry_valid && win_ctx[c].last_round);
        parity_res.ctx_done[c] <= xlink_done[c] || (local_ctx[c] && drain
            && win_ctx[c].active && !next_active[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (settle[c] || settle_par[c]) begin
        parity_res.par_entry[c]  <= settle_entry[c];
        parity_res.par_value[c]  <= settle_value[c];
        parity_res.par_erased[c] <= settle_erased[c];
        parity_res.par_round[c]  <= settle_round[c];
        parity_res.era_entry[c]  <= settle_entry[c];
        parity_res.end_entry[c]  <= settle_entry[c];
      end else begin
        parity_res.par_entry[c]  <= win_ctx[c].entry;
        parity_res.par_value[c]  <= acc[c];
        parity_res.par_erased[c] <= close_erased[c];
        parity_res.par_round[c]  <= win_round;
        parity_res.era_entry[c]  <= win_ctx[c].entry;
        parity_res.end_entry[c]  <= win_ctx[c].entry;
      end
    end
  end

endmodule
