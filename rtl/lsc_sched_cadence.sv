// Scheduler cadence

module lsc_sched_cadence
  import lsc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               round_sync,
    input  logic                               run_set,
    input  logic                               sync_en,
    input  session_t                           session,
    input  round_t                             start_round,
    input  phase_t                             deadline,
    input  logic              [           7:0] link_timeout,
    input  patch_cfg_t                         patch_sw      [NumPatches],
    input  logic                               frame_open,
    input  logic                               frame_busy,
           lsc_cadence_if.src                  cadence,
    output logic                               running,
    output logic                               boundary,
    output phase_t                             phase,
    output round_t                             round,
    output patch_cfg_t                         patch_cfg     [NumPatches],
    output logic              [NumPatches-1:0] enable_next,
    output session_t                           session_active,
    output logic                               sync_error
);

  localparam phase_t LastPhase = phase_t'(RoundCycles - 1);

  logic armed;
  logic first_round;
  bank_t bank;
  phase_t deadline_active;
  logic [7:0] timeout_active;

  logic start;
  logic round_end;
  logic running_next;
  logic armed_next;
  phase_t phase_next;
  round_t round_next;
  bank_t bank_next;
  logic first_next;
  phase_t deadline_next;
  logic [7:0] timeout_next;
  logic load_patch;

  // Start on a run write or sync pulse
  always_comb begin
    start = !running && ((run_set && !sync_en) || (armed && round_sync));
    armed_next = !running && !start && (armed || (run_set && sync_en));
    round_end = running && phase == LastPhase;
    running_next = running || start;
  end

  // Step the counters
  always_comb begin
    phase_next = phase;
    round_next = round;
    bank_next  = bank;
    first_next = first_round;
    if (start) begin
      phase_next = '0;
      round_next = start_round;
      bank_next  = '0;
      first_next = 1'b1;
    end else if (running) begin
      phase_next = phase + 1'b1;
      if (round_end) begin
        round_next = round + 1'b1;
        bank_next  = (bank == bank_t'(NumBanks - 1)) ? '0 : bank + 1'b1;
        first_next = 1'b0;
      end
    end
  end

  // Take shadowed values at once while stopped, at the boundary while running
  always_comb begin
    deadline_next = deadline_active;
    timeout_next = timeout_active;
    load_patch = 1'b0;
    if (!running) begin
      deadline_next = deadline;
      timeout_next = link_timeout;
      load_patch = 1'b1;
    end else if (round_end) begin
      deadline_next = deadline;
      timeout_next = link_timeout;
      load_patch = !frame_busy;
    end
  end

  function automatic bank_t bank_before(bank_t value);
    return (value == '0) ? bank_t'(NumBanks - 1) : value - 1'b1;
  endfunction

  // Update the cadence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      armed <= 1'b0;
      phase <= '0;
      round <= '0;
      bank <= '0;
      first_round <= 1'b0;
      deadline_active <= phase_t'(DeadlineReset);
      timeout_active <= 8'(LinkTimeoutReset);
      session_active <= '0;
      sync_error <= 1'b0;
    end else begin
      running <= running_next;
      armed <= armed_next;
      phase <= phase_next;
      round <= round_next;
      bank <= bank_next;
      first_round <= first_next;
      deadline_active <= deadline_next;
      timeout_active <= timeout_next;
      if (start) begin
        session_active <= session;
      end
      sync_error <= running && round_sync && phase != LastPhase;
    end
  end

  // Show the enables of the next cycle, which the grant ranks against in phase
  // 63. A frame still being sent in phase 63 holds the table back a round, so
  // that the ranking knows which table the boundary will use. Waiting for the
  // frame's last beat instead would put mask_tready on the ranking path.
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      enable_next[p] = patch_cfg[p].enable;
      if (!running || (round_end && !frame_busy)) begin
        enable_next[p] = patch_sw[p].enable;
      end
    end
  end

  // The patch table follows the frame's state in phase 63, not its end
  logic unused_frame_open;
  assign unused_frame_open = frame_open;

  // Load the active patch table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPatches; p++) begin
        patch_cfg[p] <= '{base: '0, count: '0, distance: dist_t'(DistanceMin), enable: 1'b0};
      end
    end else if (load_patch) begin
      patch_cfg <= patch_sw;
    end
  end

  // Register the strobes and window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary <= 1'b0;
      cadence.deadline <= 1'b0;
      cadence.drain <= 1'b0;
      cadence.open_round <= '0;
      cadence.open_valid <= 1'b0;
      cadence.open_bank <= '0;
      cadence.prev_bank <= '0;
    end else begin
      boundary <= running_next && phase_next == '0;
      cadence.deadline <= running_next && phase_next == deadline_next;
      cadence.drain <= running_next && phase_next == deadline_next + phase_t'(DrainCycles);
      // Leave the open round alone at the start, where open_valid is low
      if (round_end) begin
        cadence.open_round <= round;
      end
      cadence.open_valid <= running_next && !first_next;
      cadence.open_bank  <= bank_before(bank_next);
      cadence.prev_bank  <= bank_before(bank_before(bank_next));
    end
  end

  assign cadence.running = running;
  assign cadence.round = round;
  assign cadence.phase = phase;
  assign cadence.boundary = boundary;
  assign cadence.deadline_phase = deadline_active;
  assign cadence.link_timeout = timeout_active;

endmodule
