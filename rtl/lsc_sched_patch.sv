// Patch rounds and arming

module lsc_sched_patch
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        boundary,
    input  patch_cfg_t                  patch_cfg    [NumPatches],
    input  head_t                       head         [NumPatches],
    input  logic       [NumPatches-1:0] release_patch,
    // Starts of this boundary
    input  queued_t                     instr        [NumPatches],
    input  logic       [NumPatches-1:0] start,
    input  dist_t                       length       [NumPatches],
    input  logic       [NumPatches-1:0] xmerge,
    input  logic       [NumPatches-1:0] xsplit,
    input  dist_t                       xlength      [NumPatches],
    input  logic       [NumPatches-1:0] xmerge_xx,
    input  logic       [NumPatches-1:0] xshorten,
    // Patch views for the requests
    output logic       [NumPatches-1:0] free,
    output logic       [NumPatches-1:0] ends_soon,
    output logic       [NumPatches-1:0] merge_end,
    output logic       [NumPatches-1:0] near_end,
    output ctx_t                        merge_ctx    [NumPatches],
    output logic       [NumPatches-1:0] held,
    // Arming
    output logic       [NumPatches-1:0] arm_valid,
    output cond_idx_t                   arm_idx      [NumPatches],
    // Mask
    output action_e                     action_next  [NumPatches],
    output logic       [NumPatches-1:0] in_mask_next,
    output logic       [NumPatches-1:0] in_mask
);

  // Patch rounds: state is the last decided round, state_cur the one before
  patch_state_e                  state      [NumPatches];
  patch_state_e                  state_cur  [NumPatches];
  logic         [    CountW-1:0] left       [NumPatches];
  logic         [NumPatches-1:0] last_round;
  logic                          merge_xx   [NumPatches];
  logic                          basis_x    [NumPatches];

  // Arming
  logic         [NumPatches-1:0] arm_pop;
  logic         [NumPatches-1:0] arm_hold;

  // Next rounds
  patch_state_e                  state_next [NumPatches];
  logic         [    CountW-1:0] left_next  [NumPatches];
  logic         [NumPatches-1:0] last_next;

  function automatic logic idle_like(patch_state_e value);
    return value == PatchIdle || value == PatchHeld;
  endfunction

  // Find patches free after this round
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      free[p] = state[p] == PatchIdle || state[p] == PatchHeld || state[p] == PatchSplit ||
          state[p] == PatchMeasure ||
          ((state[p] == PatchRotate || state[p] == PatchWait) && last_round[p]);
      ends_soon[p] = free[p] && state[p] != PatchHeld ||
          ((state[p] == PatchRotate || state[p] == PatchWait) && !last_round[p] &&
           left[p] == CountW'(1));
      merge_end[p] = (state[p] == PatchMerge && last_round[p]) || state[p] == PatchMerged;
      near_end[p] = merge_end[p] || (state[p] == PatchMerge && left[p] == CountW'(1));
    end
  end

  // Arm every conditional that may arm in this cycle. In the phase-0 cycle
  // state_cur still holds the round that has just ended, so only state counts.
  always_comb begin
    arm_pop  = '0;
    arm_hold = '0;
    for (int x = 0; x < NumPatches; x++) begin
      logic holding;
      logic round_free;
      holding = held[x] && !release_patch[x];
      round_free = idle_like(state[x]) && (boundary || idle_like(state_cur[x]));
      if (head[x].valid && head[x].instr.opcode == OpCond && !holding) begin
        if (head[x].instr.cond_pauli) begin
          arm_pop[x] = 1'b1;
        end else if (patch_cfg[x].enable && round_free) begin
          arm_pop[x]  = 1'b1;
          arm_hold[x] = 1'b1;
        end
      end
    end
  end

  // Decide each patch's next round
  always_comb begin
    for (int x = 0; x < NumPatches; x++) begin
      state_next[x] = PatchIdle;
      left_next[x]  = '0;
      last_next[x]  = 1'b1;
      if (held[x] || arm_hold[x]) begin
        state_next[x] = PatchHeld;
      end else if (xsplit[x]) begin
        state_next[x] = PatchSplit;
      end else if (xmerge[x]) begin
        state_next[x] = PatchMerge;
        left_next[x]  = CountW'(xlength[x]) - 1'b1;
        last_next[x]  = xlength[x] == dist_t'(1);
      end else if (state[x] == PatchMerge && !last_round[x]) begin
        state_next[x] = PatchMerge;
        left_next[x]  = xshorten[x] ? '0 : left[x] - 1'b1;
        last_next[x]  = xshorten[x] || left[x] == CountW'(1);
      end else if (merge_end[x]) begin
        state_next[x] = start[x] ? PatchSplit : PatchMerged;
      end else if ((state[x] == PatchRotate || state[x] == PatchWait) && !last_round[x]) begin
        state_next[x] = state[x];
        left_next[x]  = left[x] - 1'b1;
        last_next[x]  = left[x] == CountW'(1);
      end else if (start[x]) begin
        case (instr[x].opcode)
          OpMergeZz, OpMergeXx: begin
            state_next[x] = PatchMerge;
            left_next[x]  = CountW'(length[x]) - 1'b1;
            last_next[x]  = length[x] == dist_t'(1);
          end
          OpMeasure: state_next[x] = PatchMeasure;
          OpRotate: begin
            state_next[x] = PatchRotate;
            left_next[x]  = CountW'(patch_cfg[x].distance) - 1'b1;
            last_next[x]  = patch_cfg[x].distance == dist_t'(1);
          end
          default: begin
            state_next[x] = PatchWait;
            left_next[x]  = instr[x].aux - 1'b1;
            last_next[x]  = instr[x].aux == CountW'(1);
          end
        endcase
      end
    end
  end

  // Derive actions for the mask
  always_comb begin
    for (int x = 0; x < NumPatches; x++) begin
      logic xx;
      logic bx;
      xx = xmerge[x] ? xmerge_xx[x] : start[x] ? instr[x].opcode == OpMergeXx : merge_xx[x];
      bx = start[x] ? instr[x].basis_x : basis_x[x];
      in_mask_next[x] = patch_cfg[x].enable && state_next[x] != PatchMeasure;
      case (state_next[x])
        PatchMerge, PatchMerged: action_next[x] = xx ? ActMergeXx : ActMergeZz;
        PatchSplit: action_next[x] = ActSplit;
        PatchMeasure: action_next[x] = bx ? ActMeasureX : ActMeasureZ;
        PatchRotate: action_next[x] = ActRotate;
        default: action_next[x] = ActIdle;
      endcase
      if (!patch_cfg[x].enable) begin
        action_next[x] = ActOff;
      end
    end
  end

  // Step the patches
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int x = 0; x < NumPatches; x++) begin
        state[x] <= PatchIdle;
        state_cur[x] <= PatchIdle;
        left[x] <= '0;
        last_round[x] <= 1'b1;
        merge_xx[x] <= 1'b0;
        basis_x[x] <= 1'b0;
        merge_ctx[x] <= '0;
      end
      in_mask <= '0;
    end else if (boundary) begin
      for (int x = 0; x < NumPatches; x++) begin
        state[x] <= state_next[x];
        state_cur[x] <= state[x];
        left[x] <= left_next[x];
        last_round[x] <= last_next[x];
        if (start[x]) begin
          merge_xx[x]  <= instr[x].opcode == OpMergeXx;
          basis_x[x]   <= instr[x].basis_x;
          merge_ctx[x] <= instr[x].ctx;
        end
        if (xmerge[x]) begin
          merge_xx[x] <= xmerge_xx[x];
        end
      end
      in_mask <= in_mask_next;
    end
  end

  // Hold patches for non-Pauli conditionals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= (held & ~release_patch) | arm_hold;
    end
  end

  // Send the arming strobes unregistered, so that a conditional decided not
  // taken at arming releases its patch in the next cycle.
  always_comb begin
    arm_valid = arm_pop;
    for (int x = 0; x < NumPatches; x++) begin
      arm_idx[x] = head[x].instr.cond_idx;
    end
  end

endmodule
