// Parity unit assertions

module lsc_parity_checker
  import lsc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   boundary,
    input round_t                 open_round,
    input logic                   plan_valid,
    input round_t                 plan_round,
    input ctx_plan_t              plan_ctx   [  NumCtx],
    input logic                   beat_valid [NumLanes],
    input word_idx_t              beat_word  [NumLanes],
    input round_t                 beat_round,
    input logic                   erase_valid,
    input round_t                 erase_round,
    input word_vec_t              erase_words,
    input word_vec_t              ctx_words  [  NumCtx],
    input logic                   par_valid  [  NumCtx],
    input entry_t                 par_entry  [  NumCtx],
    input logic                   par_erased [  NumCtx],
    input round_t                 par_round  [  NumCtx],
    input logic                   era_valid  [  NumCtx],
    input entry_t                 era_entry  [  NumCtx],
    input logic                   end_valid  [  NumCtx],
    input entry_t                 end_entry  [  NumCtx],
    input logic      [NumCtx-1:0] ctx_done
);

  localparam int unsigned LatencyMax = 4;
  localparam int unsigned PlanSlots = 4;
  localparam int unsigned PlanSlotW = $clog2(PlanSlots);

  // Worst parity latency seen, counted in edges from the edge that accepted
  // the last seam beat. The ingest register adds one edge ahead of this port,
  // so a beat seen here in cycle t and a parity in cycle t+3 count as 4.
  int unsigned worst_latency;
  int unsigned latency_count;

  int unsigned cycle;
  logic        slot_valid    [PlanSlots];
  round_t      slot_round    [PlanSlots];
  ctx_plan_t   slot_ctx      [PlanSlots] [NumCtx];
  word_vec_t   seen;
  logic        seam_seen     [   NumCtx];
  int unsigned seam_cycle    [   NumCtx];
  logic        par_done      [   NumCtx];
  logic        drain_q;
  word_vec_t   erase_q;

  // Count cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Keep the plans of the last rounds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < PlanSlots; s++) begin
        slot_valid[s] <= 1'b0;
      end
    end else if (plan_valid) begin
      slot_valid[plan_round[PlanSlotW-1:0]] <= 1'b1;
      slot_round[plan_round[PlanSlotW-1:0]] <= plan_round;
      slot_ctx[plan_round[PlanSlotW-1:0]]   <= plan_ctx;
    end
  end

  // Plans of the open round and the one after it
  round_t    next_round;
  logic      open_known;
  logic      next_known;
  ctx_plan_t open_plan  [NumCtx];
  ctx_plan_t next_plan  [NumCtx];

  assign next_round = open_round + round_t'(1);
  assign open_known = slot_valid[open_round[PlanSlotW-1:0]]
      && (slot_round[open_round[PlanSlotW-1:0]] == open_round);
  assign next_known = slot_valid[next_round[PlanSlotW-1:0]]
      && (slot_round[next_round[PlanSlotW-1:0]] == next_round);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      open_plan[c] = open_known ? slot_ctx[open_round[PlanSlotW-1:0]][c] : '0;
      next_plan[c] = next_known ? slot_ctx[next_round[PlanSlotW-1:0]][c] : '0;
    end
  end

  // Track written words and seam beats of the window
  word_vec_t beat_words;
  logic      seam_beat  [NumCtx];

  always_comb begin
    beat_words = '0;
    for (int c = 0; c < NumCtx; c++) begin
      seam_beat[c] = 1'b0;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (beat_valid[l]) begin
        beat_words[beat_word[l]] = 1'b1;
        for (int c = 0; c < NumCtx; c++) begin
          seam_beat[c] |= ctx_words[c][beat_word[l]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen    <= '0;
      drain_q <= 1'b0;
      erase_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        seam_seen[c]  <= 1'b0;
        seam_cycle[c] <= 0;
        par_done[c]   <= 1'b0;
      end
    end else begin
      seen    <= boundary ? '0 : (seen | beat_words);
      drain_q <= erase_valid;
      erase_q <= erase_words;
      for (int c = 0; c < NumCtx; c++) begin
        if (boundary) begin
          seam_seen[c] <= 1'b0;
          par_done[c]  <= 1'b0;
        end else begin
          if (seam_beat[c]) begin
            seam_seen[c]  <= 1'b1;
            seam_cycle[c] <= cycle;
          end
          if (par_valid[c]) begin
            par_done[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Measure the latency of every parity closed by its last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      worst_latency <= 0;
      latency_count <= 0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (par_valid[c] && !par_erased[c] && seam_seen[c]) begin
          latency_count <= latency_count + 1;
          if (cycle - seam_cycle[c] + 1 > worst_latency) begin
            worst_latency <= cycle - seam_cycle[c] + 1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx

    // Parity latency
    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        par_valid[c] && !par_erased[c] && seam_seen[c]
        |-> cycle - seam_cycle[c] + 1 <= LatencyMax);

    // Parity reports
    a_par_planned :
    assert property (@(posedge clk) disable iff (!rst_n)
        par_valid[c] |-> open_plan[c].active && open_plan[c].entry_valid
        && open_plan[c].parity_round && (par_entry[c] == open_plan[c].entry));

    a_par_round :
    assert property (@(posedge clk) disable iff (!rst_n) par_valid[c] |-> par_round[c] == open_round);

    a_par_once :
    assert property (@(posedge clk) disable iff (!rst_n) par_valid[c] |-> !par_done[c]);

    a_par_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        par_valid[c] && !par_erased[c] |-> (ctx_words[c] & ~seen) == '0);

    a_par_erased :
    assert property (@(posedge clk) disable iff (!rst_n)
        par_valid[c] && par_erased[c] |-> drain_q && ((ctx_words[c] & (erase_q | ~seen)) != '0));

    a_par_by_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_q && open_plan[c].active && open_plan[c].entry_valid && open_plan[c].parity_round
        |-> par_done[c] || par_valid[c]);

    // Erasure and end reports at the drain
    a_era_at_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        era_valid[c] |-> drain_q && open_plan[c].active && open_plan[c].entry_valid
        && (era_entry[c] == open_plan[c].entry));

    a_era_when_erased :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_q && open_plan[c].active && open_plan[c].entry_valid
        |-> era_valid[c] == ((ctx_words[c] & (erase_q | ~seen)) != '0));

    a_end_at_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        end_valid[c] |-> drain_q && open_plan[c].active && open_plan[c].entry_valid
        && open_plan[c].last_round && (end_entry[c] == open_plan[c].entry));

    a_end_when_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_q && open_plan[c].active && open_plan[c].entry_valid && open_plan[c].last_round
        |-> end_valid[c]);

    // Context release
    a_done_when_inactive :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_q |-> ctx_done[c] == (open_plan[c].active && !next_plan[c].active));

    a_done_at_drain :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_done[c] |-> drain_q);

    // Quiet after reset
    a_quiet_after_reset :
    assert property (@(posedge clk) !rst_n |=> !par_valid[c] && !era_valid[c] && !end_valid[c] && !ctx_done[c]);

  end

  // Inputs from the ingest unit
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    a_beat_open_round :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[l] |-> beat_round == open_round);
  end

  a_erase_open_round :
  assert property (@(posedge clk) disable iff (!rst_n) erase_valid |-> erase_round == open_round);

endmodule

bind lsc_parity lsc_parity_checker u_parity_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .boundary   (cadence.boundary),
    .open_round (cadence.open_round),
    .plan_valid (plan.valid),
    .plan_round (plan.round),
    .plan_ctx   (plan.ctx),
    .beat_valid (beats.valid),
    .beat_word  (beats.word),
    .beat_round (beats.round),
    .erase_valid(beats.erase_valid),
    .erase_round(beats.erase_round),
    .erase_words(beats.erase_words),
    .ctx_words  (lane_map.ctx_words),
    .par_valid  (parity_res.par_valid),
    .par_entry  (parity_res.par_entry),
    .par_erased (parity_res.par_erased),
    .par_round  (parity_res.par_round),
    .era_valid  (parity_res.era_valid),
    .era_entry  (parity_res.era_entry),
    .end_valid  (parity_res.end_valid),
    .end_entry  (parity_res.end_entry),
    .ctx_done   (parity_res.ctx_done)
);
