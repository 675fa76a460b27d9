// Instruction push checks

module lsc_sched_push
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    input  instr_t                     push_instr,
    input  cond_idx_t                  cond_idx,
    input  logic                       queue_full,
    input  logic                       id_in_flight,
    input  logic                       cond_ok,
    input  refuse_e                    cond_reason,
    input  order_t                     pushed_all  [  NumCtx],
    input  order_t                     pushed_cross[  NumCtx],
    input  order_t                     pushed_tag  [NumPairs],
    output logic                       push_ok,
    output refuse_e                    push_reason,
    output logic                       accept,
    output logic                       accept_cond,
    output logic                       accept_op,
    output queued_t                    entry,
    output logic      [NumPatches-1:0] push_patches
);

  // Merge pushed without its split, per patch
  logic      [NumPatches-1:0] pending;
  patch_t                     partner      [NumPatches];
  ctx_t                       merge_ctx    [NumPatches];
  role_e                      merge_role   [NumPatches];
  logic                       merge_west   [NumPatches];
  link_tag_t                  merge_tag    [NumPatches];

  logic      [           3:0] opcode_raw;
  gate_t                      gate;
  logic      [    CountW-1:0] count;
  logic      [    CountW-1:0] aux;
  logic                       is_merge;
  logic                       is_split;
  logic                       is_measure;
  logic                       is_cond;
  logic                       two;
  logic                       linked;
  logic                       local_two;
  logic                       needs_id;
  logic                       bad_field;
  logic                       bad_sequence;

  // Decode the instruction
  always_comb begin
    opcode_raw = push_instr[InstrOpLsb+:4];
    gate = push_instr[InstrCondGateLsb+:GateW];
    count = push_instr[InstrCountLsb+:CountW];
    entry.opcode = opcode_e'(opcode_raw);
    entry.patch_a = push_instr[InstrPatchALsb+:PatchW];
    entry.patch_b = push_instr[InstrPatchBLsb+:PatchW];
    entry.ctx = push_instr[InstrCtxLsb+:CtxW];
    entry.op_id = push_instr[InstrOpIdLsb+:OpIdW];
    entry.target = push_instr[InstrTargetLsb+:PatchW];
    entry.pauli = push_instr[InstrPauliLsb+:2];
    entry.role = RoleLocal;
    entry.link_west = push_instr[InstrLinkWestBit];
    entry.tag = push_instr[InstrLinkTagLsb+:LinkTagW];
    entry.basis_x = push_instr[InstrBasisXBit];
    entry.aux = aux;
    entry.cond_pauli = push_instr[InstrCondPauliBit];
    entry.cond_idx = cond_idx;
    is_merge = entry.opcode == OpMergeZz || entry.opcode == OpMergeXx;
    is_split = entry.opcode == OpSplit;
    is_measure = entry.opcode == OpMeasure;
    is_cond = entry.opcode == OpCond;
    two = is_merge || is_split;

    // Keep the role of merges and splits only, since other opcodes ignore it
    if (two) begin
      entry.role = role_e'(push_instr[InstrRoleLsb+:2]);
    end
    linked = two && entry.role != RoleLocal;
    local_two = two && !linked;
    needs_id = local_two || is_measure || (two && entry.role == RoleOwner);
  end

  // Stamp takers with the order counters
  always_comb begin
    aux = count;
    if (takes_ctx(entry.opcode)) begin
      aux = '0;
      if (linked) begin
        aux[OrderCtxLsb+:OrderW] = pushed_all[entry.ctx];
        aux[OrderTagLsb+:OrderW] = pushed_tag[pair_of(entry.link_west, entry.tag)];
      end else begin
        aux[OrderCtxLsb+:OrderW] = pushed_cross[entry.ctx];
      end
    end
  end

  // Check the fields
  always_comb begin
    bad_field = opcode_raw > 4'(OpCond);
    if (two) begin
      bad_field |= push_instr[InstrRoleLsb+:2] == 2'd3;
    end
    if (local_two) begin
      bad_field |= entry.patch_a == entry.patch_b;
      bad_field |= entry.target != entry.patch_a && entry.target != entry.patch_b;
    end
    if ((two && entry.role == RoleOwner) || is_measure) begin
      bad_field |= entry.target != entry.patch_a;
    end
    if (entry.opcode == OpIdle) begin
      bad_field |= count == '0;
    end
    if (is_cond) begin
      bad_field |= !entry.cond_pauli && gate == '0;
      bad_field |= push_instr[InstrCondCodeLsb+:3] == 3'd7;
    end
  end

  // Check the merge sequence
  always_comb begin
    if (is_merge) begin
      bad_sequence = pending[entry.patch_a] || (local_two && pending[entry.patch_b]);
    end else if (is_split) begin
      bad_sequence = !pending[entry.patch_a] || merge_role[entry.patch_a] != entry.role ||
          merge_ctx[entry.patch_a] != entry.ctx;
      if (linked) begin
        bad_sequence |= merge_west[entry.patch_a] != entry.link_west ||
            merge_tag[entry.patch_a] != entry.tag;
      end else begin
        bad_sequence |= partner[entry.patch_a] != entry.patch_b;
      end
    end else begin
      bad_sequence = pending[entry.patch_a];
    end
  end

  // Pick the refusal reason
  always_comb begin
    push_reason = RefuseNone;
    if (bad_field) begin
      push_reason = RefuseBadField;
    end else if (bad_sequence) begin
      push_reason = RefuseSequence;
    end else if (queue_full) begin
      push_reason = RefuseQueueFull;
    end else if (is_cond && !cond_ok) begin
      push_reason = (cond_reason == RefuseNone) ? RefuseCondFull : cond_reason;
    end else if (needs_id && id_in_flight) begin
      push_reason = RefuseIdBusy;
    end
    push_ok = push_reason == RefuseNone;
    accept = push_valid && push_ok;
    accept_cond = accept && is_cond;
    accept_op = accept && needs_id;
  end

  // Select the patch queues
  always_comb begin
    push_patches = '0;
    push_patches[entry.patch_a] = 1'b1;
    if (local_two) begin
      push_patches[entry.patch_b] = 1'b1;
    end
  end

  // Track open merges
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      for (int p = 0; p < NumPatches; p++) begin
        partner[p]    <= '0;
        merge_ctx[p]  <= '0;
        merge_role[p] <= RoleLocal;
        merge_west[p] <= 1'b0;
        merge_tag[p]  <= '0;
      end
    end else if (accept && is_merge) begin
      pending[entry.patch_a]    <= 1'b1;
      partner[entry.patch_a]    <= entry.patch_b;
      merge_ctx[entry.patch_a]  <= entry.ctx;
      merge_role[entry.patch_a] <= entry.role;
      merge_west[entry.patch_a] <= entry.link_west;
      merge_tag[entry.patch_a]  <= entry.tag;
      if (local_two) begin
        pending[entry.patch_b]    <= 1'b1;
        partner[entry.patch_b]    <= entry.patch_a;
        merge_ctx[entry.patch_b]  <= entry.ctx;
        merge_role[entry.patch_b] <= RoleLocal;
      end
    end else if (accept && is_split) begin
      pending[entry.patch_a] <= 1'b0;
      if (local_two) begin
        pending[entry.patch_b] <= 1'b0;
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^push_instr[27:16];

endmodule
