// Decoder window sequencer and commit

module lsc_dec_commit
  import lsc_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lsc_dec_cfg_if.unit     cfg,
    lsc_dec_win_if.commit   win,
    lsc_dec_lrd_if.client   lrd,
    lsc_dec_corr_if.commit  corr,
    lsc_dec_optab_if.client optab,
    lsc_dec_event_if.commit events,

    // Record output
    output logic        rec_tvalid,
    input  logic        rec_tready,
    output logic [31:0] rec_tdata,

    // Frame output
    output logic        frm_tvalid,
    input  logic        frm_tready,
    output logic [31:0] frm_tdata
);

  localparam int unsigned OffsetW = $clog2(MaxWindow);

  typedef logic [OffsetW-1:0] offset_t;

  typedef enum logic [2:0] {
    StIdle,
    StPrep,
    StRun,
    StDrain,
    StRecords,
    StFrame,
    StRelease,
    StSettle
  } state_e;

  // Operation of one committed layer and context
  typedef struct packed {
    logic     valid;
    op_id_t   id;
    seam_t    seam;
    logic     bank_valid;
    session_t session;
  } slot_op_t;

  state_e state_q;
  state_e state_d;

  // Window being decoded
  layer_t win_base_q;
  win_count_t win_layers_q;
  win_count_t win_commit_q;
  logic win_final_q;
  logic [NumSlots-1:0] carry_q;
  logic [NumSlots-1:0] carry_next_q;
  logic carry_clear_q;
  logic overflow_q;
  round_t last_round_q;
  logic [CounterW-1:0] cycles_q;

  // Committed operations and their flips
  slot_op_t [MaxWindow-1:0][NumCtx-1:0] ops_q;
  logic [MaxWindow-1:0][NumCtx-1:0] flips_q;
  obs_vec_t obs_q;

  // Walk positions
  offset_t prep_offset_q;
  offset_t rec_offset_q;
  logic [CtxW-1:0] rec_ctx_q;

  // Registered correction beat
  logic beat_valid_q;
  win_count_t beat_layer_q;
  logic beat_a_valid_q;
  seam_t beat_a_q;
  logic beat_b_valid_q;
  seam_t beat_b_q;
  label_t beat_label_q;
  logic beat_carry_valid_q;
  slot_t beat_carry_slot_q;

  // Output queues
  logic rec_push;
  logic [31:0] rec_push_data;
  logic rec_full;
  logic frm_push;
  logic [31:0] frm_push_data;
  logic frm_full;

  // Find the first flush mark among the stored layers, counted from head
  logic [StoreLayers-1:0] stored_mask;
  logic [StoreLayers-1:0] rel_last;
  logic last_found;
  layer_count_t last_position;
  win_count_t window_size;

  always_comb begin
    stored_mask = '0;
    for (int i = 0; i < StoreLayers; i++) begin
      stored_mask[i] = layer_count_t'(i) < lrd.count;
    end
  end

  always_comb begin
    for (int i = 0; i < StoreLayers; i++) begin
      rel_last[i] = lrd.last_flags[lrd.head+layer_t'(i)] && stored_mask[i];
    end
  end

  always_comb begin
    last_found = 1'b0;
    last_position = '0;
    for (int i = StoreLayers - 1; i >= 0; i--) begin
      if (rel_last[i]) begin
        last_found = 1'b1;
        last_position = layer_count_t'(i);
      end
    end
  end

  assign window_size = cfg.commit_layers + cfg.buffer_layers;

  // Register the search, so that the ring rotation and the priority encoder
  // end at flops. The registered view is one cycle old, so the sequencer
  // waits a cycle after each release before it decides again.
  logic last_found_q;
  layer_count_t last_position_q;
  layer_count_t count_q;
  win_count_t window_size_q;
  win_count_t commit_size_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_found_q <= 1'b0;
      last_position_q <= '0;
      count_q <= '0;
      window_size_q <= '0;
      commit_size_q <= '0;
    end else begin
      last_found_q <= last_found;
      last_position_q <= last_position;
      count_q <= lrd.count;
      window_size_q <= window_size;
      commit_size_q <= cfg.commit_layers;
    end
  end

  // Decide the next window
  logic start_final;
  logic start_normal;
  win_count_t start_layers;
  win_count_t start_commit;

  assign start_final = last_found_q && (last_position_q + 1'b1 < layer_count_t'(window_size_q));
  assign start_normal = !start_final && (count_q >= layer_count_t'(window_size_q))
      && (window_size_q != '0);
  assign start_layers = start_final ? win_count_t'(last_position_q + 1'b1) : window_size_q;
  assign start_commit = start_final ? win_count_t'(last_position_q + 1'b1) : commit_size_q;

  // Read the operations of the layer being prepared
  // Count the ring index in its own flops instead of adding the offset to the
  // base, which keeps the adder off the metadata and operation table reads.
  layer_t prep_layer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_layer_q <= '0;
    end else if (state_q == StPrep) begin
      prep_layer_q <= prep_layer_q + 1'b1;
    end else begin
      prep_layer_q <= lrd.head;
    end
  end

  assign lrd.meta_layer = (state_q == StIdle) ? lrd.head : prep_layer_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_optab
    assign optab.id[c] = lrd.meta.ops[c].id;
  end

  // Step the sequencer
  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle: begin
        if (start_final || start_normal) begin
          state_d = StPrep;
        end
      end
      StPrep: begin
        if (win_count_t'(prep_offset_q) == win_commit_q - 1'b1) begin
          state_d = StRun;
        end
      end
      StRun: begin
        if (win.done) begin
          state_d = StDrain;
        end
      end
      StDrain:   state_d = StRecords;
      StRecords: begin
        if ((rec_ctx_q == CtxW'(NumCtx - 1)) && (win_count_t'(rec_offset_q) == win_commit_q - 1'b1)
            && (!rec_push || !rec_full)) begin
          state_d = StFrame;
        end
      end
      StFrame: begin
        if (!frm_full) begin
          state_d = StRelease;
        end
      end
      StRelease: state_d = StSettle;
      StSettle:  state_d = StIdle;
      default:   state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // Capture the window at its decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_base_q <= '0;
      win_layers_q <= '0;
      win_commit_q <= '0;
      win_final_q <= 1'b0;
      carry_clear_q <= 1'b0;
    end else if (state_q == StIdle && (start_final || start_normal)) begin
      win_base_q <= lrd.head;
      win_layers_q <= start_layers;
      win_commit_q <= start_commit;
      win_final_q <= start_final;
      carry_clear_q <= lrd.meta.first;
    end
  end

  // Walk the committed layers for their operations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_offset_q <= '0;
    end else if (state_q == StPrep) begin
      prep_offset_q <= prep_offset_q + 1'b1;
    end else begin
      prep_offset_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ops_q <= '0;
      last_round_q <= '0;
    end else if (state_q == StPrep) begin
      for (int c = 0; c < NumCtx; c++) begin
        ops_q[prep_offset_q][c] <= '{
            valid: lrd.meta.ops[c].valid,
            id: lrd.meta.ops[c].id,
            seam: optab.entry[c].seam,
            bank_valid: lrd.meta.bank_valid,
            session: lrd.meta.session
        };
      end
      last_round_q <= lrd.meta.round;
    end
  end

  // Start the engine once the operations are read
  logic start_pulse_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pulse_q <= 1'b0;
    end else begin
      start_pulse_q <= (state_q == StPrep) && (state_d == StRun);
    end
  end

  assign win.start = start_pulse_q;
  assign win.base = win_base_q;
  assign win.layers = win_layers_q;
  assign win.commit_layers = win_commit_q;
  assign win.carry = carry_clear_q ? '0 : carry_q;

  // Register each correction beat
  assign corr.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= corr.valid && state_q == StRun;
    end
  end

  always_ff @(posedge clk) begin
    if (corr.valid) begin
      beat_layer_q <= corr.layer;
      beat_a_valid_q <= corr.seam_a_valid;
      beat_a_q <= corr.seam_a;
      beat_b_valid_q <= corr.seam_b_valid;
      beat_b_q <= corr.seam_b;
      beat_label_q <= corr.label;
      beat_carry_valid_q <= corr.carry_valid;
      beat_carry_slot_q <= corr.carry_slot;
    end
  end

  // Accumulate operation flips, observables and carried defects
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flips_q <= '0;
      obs_q <= '0;
      carry_next_q <= '0;
    end else if (state_q == StIdle) begin
      flips_q <= '0;
      obs_q <= '0;
      carry_next_q <= '0;
    end else if (beat_valid_q && beat_layer_q < win_count_t'(MaxWindow)) begin
      for (int c = 0; c < NumCtx; c++) begin
        flips_q[offset_t'(beat_layer_q)][c] <= flips_q[offset_t'(beat_layer_q)][c]
            ^ (beat_a_valid_q && beat_a_q == ops_q[offset_t'(beat_layer_q)][c].seam)
            ^ (beat_b_valid_q && beat_b_q == ops_q[offset_t'(beat_layer_q)][c].seam);
      end
      if (beat_label_q.present) begin
        obs_q[beat_label_q.obs] <= !obs_q[beat_label_q.obs];
      end
      if (beat_carry_valid_q) begin
        carry_next_q[beat_carry_slot_q] <= !carry_next_q[beat_carry_slot_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if (state_q == StRun && win.done) begin
      overflow_q <= win.overflow;
    end
  end

  // Walk the records in layer and context order
  slot_op_t rec_op;
  logic rec_not_decoded;
  logic rec_flip;

  assign rec_op = ops_q[rec_offset_q][rec_ctx_q];
  assign rec_not_decoded = rec_op.seam == '0 || !rec_op.bank_valid || overflow_q;
  assign rec_flip = !rec_not_decoded && flips_q[rec_offset_q][rec_ctx_q];
  assign rec_push = state_q == StRecords && rec_op.valid;
  always_comb begin
    rec_push_data = '0;
    rec_push_data[OpIdW-1:0] = rec_op.id;
    rec_push_data[RecFinalBit] = 1'b1;
    rec_push_data[RecFlipBit] = rec_flip;
    rec_push_data[RecNotDecodedBit] = rec_not_decoded;
    rec_push_data[RecSessionLsb+:SessionW] = rec_op.session;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_offset_q <= '0;
      rec_ctx_q <= '0;
    end else if (state_q != StRecords) begin
      rec_offset_q <= '0;
      rec_ctx_q <= '0;
    end else if (!rec_push || !rec_full) begin
      rec_ctx_q <= rec_ctx_q + 1'b1;
      if (rec_ctx_q == CtxW'(NumCtx - 1)) begin
        rec_offset_q <= rec_offset_q + 1'b1;
      end
    end
  end

  // Send the frame beat
  assign frm_push = state_q == StFrame && !frm_full;
  assign frm_push_data = {overflow_q ? '0 : obs_q, last_round_q};

  // Release the committed layers and hand on the carried defects
  assign lrd.release_valid = state_q == StRelease;
  assign lrd.release_count = win_commit_q;
  assign lrd.rd_en = 1'b0;
  assign lrd.rd_layer = '0;
  assign lrd.rd_word = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (state_q == StRelease) begin
      carry_q <= (overflow_q || win_final_q) ? '0 : carry_next_q;
    end
  end

  // Count the cycles of each window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (state_q == StIdle) begin
      cycles_q <= '0;
    end else if (cycles_q != '1) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  assign events.window_done = frm_push;
  assign events.decode_cycles = cycles_q;
  assign events.overflow = frm_push && overflow_q;
  assign events.no_seam = rec_push && !rec_full && rec_op.seam == '0;
  assign events.window_busy = state_q != StIdle;
  assign events.flush_pending = last_found_q;

  // Output queues
  lsc_dec_fifo #(
      .Depth(OutDepth),
      .Width(32)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rec_push && !rec_full),
      .push_data(rec_push_data),
      .full     (rec_full),
      .pop_valid(rec_tvalid),
      .pop_ready(rec_tready),
      .pop_data (rec_tdata)
  );

  lsc_dec_fifo #(
      .Depth(OutDepth),
      .Width(32)
  ) u_frm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (frm_push),
      .push_data(frm_push_data),
      .full     (frm_full),
      .pop_valid(frm_tvalid),
      .pop_ready(frm_tready),
      .pop_data (frm_tdata)
  );

endmodule
