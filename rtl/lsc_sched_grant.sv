// Round decisions and grants

module lsc_sched_grant
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               boundary,
    input  round_t                             round,
    input  patch_cfg_t                         patch_cfg      [NumPatches],
    input  head_t                              head           [NumPatches],
    input  qidx_t                              head_rank      [NumPatches],
    output logic              [NumPatches-1:0] pop,
           lsc_alloc_if.sched                  alloc,
           lsc_plan_if.src                     plan,
    input  logic              [    NumCtx-1:0] ctx_done,
    output logic              [    NumCtx-1:0] ctx_busy,
    output logic              [NumPatches-1:0] h_start,
    output logic              [NumPatches-1:0] arm_valid,
    output cond_idx_t                          arm_idx        [NumPatches],
    input  logic              [NumPatches-1:0] release_patch,
    output action_e                            action_next    [NumPatches],
    output logic              [NumPatches-1:0] in_mask_next,
    output logic              [    NumCtx-1:0] ctx_active_next,
    output logic              [NumPatches-1:0] in_mask,
    output logic              [    NumCtx-1:0] ctx_active
);

  localparam int unsigned PortW = $clog2(NumCtx);

  // Patch rounds: state is the last decided round, state_cur the one before
  patch_state_e                  state           [NumPatches];
  patch_state_e                  state_cur       [NumPatches];
  logic         [    CountW-1:0] left            [NumPatches];
  logic         [NumPatches-1:0] last_round;
  logic                          merge_xx        [NumPatches];
  logic                          basis_x         [NumPatches];
  ctx_t                          merge_ctx       [NumPatches];
  logic         [NumPatches-1:0] held;

  // Context rounds
  ctx_mode_e                     mode            [    NumCtx];
  dist_t                         ctx_left        [    NumCtx];

  // Request view of each head, indexed by the instruction's patch A
  queued_t                       instr           [NumPatches];
  opcode_e                       opcode          [NumPatches];
  patch_t                        patch_b         [NumPatches];
  ctx_t                          ctx             [NumPatches];
  dist_t                         length          [NumPatches];
  logic         [NumPatches-1:0] two;
  logic         [NumPatches-1:0] free;
  logic         [NumPatches-1:0] merge_end;
  logic         [NumPatches-1:0] needs_ctx;
  logic         [NumPatches-1:0] needs_entry;
  logic         [NumPatches-1:0] ready;
  logic         [NumPatches-1:0] joined;

  // The same, registered a cycle ahead of the boundary
  logic         [NumPatches-1:0] ready_q;
  logic         [NumPatches-1:0] joined_q;
  logic         [NumPatches-1:0] older           [NumPatches];
  logic         [NumPatches-1:0] claim_before    [NumPatches];

  logic         [NumPatches-1:0] request;
  logic         [NumPatches-1:0] ctx_ok;
  logic         [NumPatches-1:0] entry_candidate;
  logic         [NumPatches-1:0] grant;
  logic         [       PortW:0] port            [NumPatches];
  logic         [    NumCtx-1:0] ctx_free;

  // Per-patch start and next round
  logic         [NumPatches-1:0] start;
  patch_state_e                  state_next      [NumPatches];
  logic         [    CountW-1:0] left_next       [NumPatches];
  logic         [NumPatches-1:0] last_next;
  logic         [NumPatches-1:0] arm_pop;
  logic         [NumPatches-1:0] arm_hold;

  // Per-context next round
  ctx_mode_e                     mode_next       [    NumCtx];
  dist_t                         ctx_left_next   [    NumCtx];
  ctx_plan_t                     plan_next       [    NumCtx];
  logic         [    NumCtx-1:0] ctx_grant;

  function automatic logic idle_like(patch_state_e value);
    return value == PatchIdle || value == PatchHeld;
  endfunction

  // Find patches free after this round
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      free[p] = state[p] == PatchIdle || state[p] == PatchHeld || state[p] == PatchSplit ||
          state[p] == PatchMeasure ||
          ((state[p] == PatchRotate || state[p] == PatchWait) && last_round[p]);
      merge_end[p] = (state[p] == PatchMerge && last_round[p]) || state[p] == PatchMerged;
    end
  end

  // Decode the heads
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      instr[p] = head[p].instr;
      opcode[p] = instr[p].opcode;
      patch_b[p] = instr[p].patch_b;
      ctx[p] = instr[p].ctx;
      two[p] = two_patch(opcode[p]);
      needs_ctx[p] = opcode[p] inside {OpMergeZz, OpMergeXx, OpMeasure};
      needs_entry[p] = needs_ctx[p] || opcode[p] == OpSplit;
      length[p] = patch_cfg[p].distance;
      if (two[p] && patch_cfg[patch_b[p]].distance > length[p]) begin
        length[p] = patch_cfg[patch_b[p]].distance;
      end
    end
  end

  // Evaluate the steady request conditions
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      logic owner;
      owner = head[p].valid && instr[p].patch_a == patch_t'(p);
      joined[p] = head[p].valid && head[instr[p].patch_a].valid &&
          head[instr[p].patch_a].entry == head[p].entry;
      case (opcode[p])
        OpMergeZz, OpMergeXx: ready[p] = free[p] && free[patch_b[p]];
        OpSplit: begin
          ready[p] = merge_end[p] && merge_end[patch_b[p]] && merge_ctx[p] == ctx[p] &&
              merge_ctx[patch_b[p]] == ctx[p];
        end
        OpMeasure, OpRotate, OpIdle: ready[p] = free[p];
        default: ready[p] = 1'b0;
      endcase
      ready[p] = ready[p] && owner &&
          (!two[p] || (head[patch_b[p]].valid && head[patch_b[p]].entry == head[p].entry));
    end
  end

  // Register them with the push order of the heads. A head must stay in place
  // for a cycle before it requests, so these are never stale at the boundary.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q  <= '0;
      joined_q <= '0;
      for (int i = 0; i < NumPatches; i++) begin
        older[i] <= '0;
        claim_before[i] <= '0;
      end
    end else begin
      ready_q  <= ready;
      joined_q <= joined;
      for (int i = 0; i < NumPatches; i++) begin
        for (int j = 0; j < NumPatches; j++) begin
          older[i][j] <= head_rank[i] < head_rank[j];
          claim_before[i][j] <= i != j && needs_ctx[i] && needs_ctx[j] && ctx[i] == ctx[j] &&
              head_rank[i] < head_rank[j];
        end
      end
    end
  end

  // Raise requests at the boundary
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      logic patch_ok;
      logic partner_ok;
      patch_ok   = head[p].valid && !held[p] && patch_cfg[p].enable;
      partner_ok = head[patch_b[p]].valid && !held[patch_b[p]] && patch_cfg[patch_b[p]].enable;
      request[p] = boundary && ready_q[p] && patch_ok && (!two[p] || partner_ok);
    end
  end

  // Find free contexts. A release in this cycle counts, because with a deadline
  // of 60 the last parity closes at the end of phase 63 and its release lands on
  // phase 0.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_free[c] = !(ctx_busy[c] && !ctx_done[c]) && mode[c] != CtxMerge && mode[c] != CtxMerged;
    end
  end

  // Grant oldest first within contexts and entries
  always_comb begin
    for (int i = 0; i < NumPatches; i++) begin
      logic older_claim;
      older_claim = 1'b0;
      for (int j = 0; j < NumPatches; j++) begin
        older_claim |= request[j] && claim_before[j][i];
      end
      ctx_ok[i] = !needs_ctx[i] || (ctx_free[ctx[i]] && !older_claim);
      entry_candidate[i] = request[i] && needs_entry[i] && ctx_ok[i];
    end
    for (int i = 0; i < NumPatches; i++) begin
      port[i] = '0;
      for (int j = 0; j < NumPatches; j++) begin
        if (j != i && entry_candidate[j] && older[j][i]) begin
          port[i] += 1'b1;
        end
      end
      grant[i] = request[i] && ctx_ok[i] &&
          (!needs_entry[i] || (EntryW + 1)'(port[i]) < alloc.free_count);
    end
  end

  // Start the granted patches
  always_comb begin
    for (int x = 0; x < NumPatches; x++) begin
      start[x]   = joined_q[x] && head[x].valid && grant[instr[x].patch_a];
      h_start[x] = start[x] && opcode[x] == OpRotate;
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
      if (head[x].valid && opcode[x] == OpCond && !holding) begin
        if (instr[x].cond_pauli) begin
          arm_pop[x] = 1'b1;
        end else if (patch_cfg[x].enable && round_free) begin
          arm_pop[x]  = 1'b1;
          arm_hold[x] = 1'b1;
        end
      end
    end
    pop = start | arm_pop;
  end

  // Decide each patch's next round
  always_comb begin
    for (int x = 0; x < NumPatches; x++) begin
      state_next[x] = PatchIdle;
      left_next[x]  = '0;
      last_next[x]  = 1'b1;
      if (held[x] || arm_hold[x]) begin
        state_next[x] = PatchHeld;
      end else if (state[x] == PatchMerge && !last_round[x]) begin
        state_next[x] = PatchMerge;
        left_next[x]  = left[x] - 1'b1;
        last_next[x]  = left[x] == CountW'(1);
      end else if (merge_end[x]) begin
        state_next[x] = start[x] ? PatchSplit : PatchMerged;
      end else if ((state[x] == PatchRotate || state[x] == PatchWait) && !last_round[x]) begin
        state_next[x] = state[x];
        left_next[x]  = left[x] - 1'b1;
        last_next[x]  = left[x] == CountW'(1);
      end else if (start[x]) begin
        case (opcode[x])
          OpMergeZz, OpMergeXx: begin
            state_next[x] = PatchMerge;
            left_next[x]  = CountW'(length[instr[x].patch_a]) - 1'b1;
            last_next[x]  = length[instr[x].patch_a] == dist_t'(1);
          end
          OpMeasure: state_next[x] = PatchMeasure;
          OpRotate: begin
            state_next[x] = PatchRotate;
            left_next[x]  = CountW'(patch_cfg[x].distance) - 1'b1;
            last_next[x]  = patch_cfg[x].distance == dist_t'(1);
          end
          default: begin
            state_next[x] = PatchWait;
            left_next[x]  = instr[x].count - 1'b1;
            last_next[x]  = instr[x].count == CountW'(1);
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
      xx = start[x] ? opcode[x] == OpMergeXx : merge_xx[x];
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

  // Plan each context's next round
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic split_start;
      logic [PortW-1:0] split_port;
      op_id_t split_id;
      mode_next[c] = CtxNone;
      ctx_left_next[c] = '0;
      plan_next[c] = '0;
      split_start = 1'b0;
      split_port = '0;
      split_id = '0;
      ctx_grant[c] = 1'b0;
      for (int i = 0; i < NumPatches; i++) begin
        if (grant[i] && ctx[i] == ctx_t'(c)) begin
          case (opcode[i])
            OpMergeZz, OpMergeXx: begin
              mode_next[c] = CtxMerge;
              ctx_left_next[c] = length[i] - 1'b1;
              plan_next[c].entry = alloc.free_idx[port[i][PortW-1:0]];
              plan_next[c].op_id = instr[i].op_id;
              plan_next[c].last_round = length[i] == dist_t'(1);
            end
            OpMeasure: begin
              mode_next[c] = CtxMeasure;
              plan_next[c].entry = alloc.free_idx[port[i][PortW-1:0]];
              plan_next[c].op_id = instr[i].op_id;
              plan_next[c].last_round = 1'b1;
            end
            OpSplit: begin
              split_start = 1'b1;
              split_port = port[i][PortW-1:0];
              split_id = instr[i].op_id;
            end
            default: ;
          endcase
        end
      end
      if (mode_next[c] != CtxNone) begin
        ctx_grant[c] = 1'b1;
        plan_next[c].active = 1'b1;
        plan_next[c].entry_valid = 1'b1;
        plan_next[c].parity_round = 1'b1;
      end else if (mode[c] == CtxMerge && ctx_left[c] != '0) begin
        mode_next[c] = CtxMerge;
        ctx_left_next[c] = ctx_left[c] - 1'b1;
        plan_next[c] = plan.ctx[c];
        plan_next[c].parity_round = 1'b0;
        plan_next[c].last_round = ctx_left[c] == dist_t'(1);
      end else if (mode[c] == CtxMerge || mode[c] == CtxMerged) begin
        plan_next[c].active = 1'b1;
        if (split_start) begin
          mode_next[c] = CtxSplit;
          plan_next[c].entry_valid = 1'b1;
          plan_next[c].entry = alloc.free_idx[split_port];
          plan_next[c].op_id = split_id;
          plan_next[c].parity_round = 1'b1;
          plan_next[c].last_round = 1'b1;
        end else begin
          mode_next[c] = CtxMerged;
          plan_next[c].op_id = plan.ctx[c].op_id;
        end
      end
      ctx_active_next[c] = plan_next[c].active;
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
          merge_xx[x]  <= opcode[x] == OpMergeXx;
          basis_x[x]   <= instr[x].basis_x;
          merge_ctx[x] <= ctx[x];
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

  // Step the contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        mode[c] <= CtxNone;
        ctx_left[c] <= '0;
        plan.ctx[c] <= '0;
        plan.xlink[c] <= '0;
      end
      ctx_busy   <= '0;
      ctx_active <= '0;
    end else begin
      if (boundary) begin
        for (int c = 0; c < NumCtx; c++) begin
          mode[c] <= mode_next[c];
          ctx_left[c] <= ctx_left_next[c];
          plan.ctx[c] <= plan_next[c];
          plan.xlink[c] <= '0;
        end
        ctx_active <= ctx_active_next;
      end
      ctx_busy <= (ctx_busy & ~ctx_done) | ctx_grant;
    end
  end

  // Send the plan in phase 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan.valid <= 1'b0;
      plan.round <= '0;
    end else begin
      plan.valid <= boundary;
      if (boundary) begin
        plan.round <= round + 1'b1;
      end
    end
  end

  // Claim commit entries in phase 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumCtx; k++) begin
        alloc.valid[k]  <= 1'b0;
        alloc.entry[k]  <= '0;
        alloc.op_id[k]  <= '0;
        alloc.target[k] <= '0;
        alloc.pauli[k]  <= '0;
      end
    end else begin
      for (int k = 0; k < NumCtx; k++) begin
        alloc.valid[k] <= 1'b0;
        for (int i = 0; i < NumPatches; i++) begin
          if (grant[i] && needs_entry[i] && port[i] == (PortW + 1)'(k)) begin
            alloc.valid[k]  <= 1'b1;
            alloc.entry[k]  <= alloc.free_idx[k];
            alloc.op_id[k]  <= instr[i].op_id;
            alloc.target[k] <= instr[i].target;
            alloc.pauli[k]  <= instr[i].pauli;
          end
        end
      end
    end
  end

endmodule
