// Cross-instance merge tests

// Link of each block that faces the other block
function automatic int link_to(int side);
  return side == 0 ? LinkEast : LinkWest;
endfunction

task automatic watch_seam(input int side, input int tag, input int ctx);
  if (side == 0) dut_a.seam_monitor.watch(link_to(0), tag, slot_words(seam_slots(ctx)));
  else dut_b.seam_monitor.watch(link_to(1), tag, slot_words(seam_slots(ctx)));
endtask

// One pairing on a tag: the owner's merge and split with conditionals on
// their outcomes, and the partner's merge and split
typedef struct {
  int owner;
  int tag;
  int kind;
  int owner_patch;
  int owner_ctx;
  int partner_patch;
  int partner_ctx;
  int merge_id;
  int split_id;
  bit outcome;
  int cond_patch;
  int cond_tag;
} pairing_plan_t;

task automatic push_pairing(input pairing_plan_t plan);
  int partner, rounds;
  logic [1:0] merge_pauli, split_pauli;
  partner = 1 - plan.owner;
  rounds = dist_of[plan.owner][plan.owner_patch] > dist_of[partner][plan.partner_patch] ?
      dist_of[plan.owner][plan.owner_patch] : dist_of[partner][plan.partner_patch];
  merge_pauli = plan.kind == OpMergeZz ? PauliX : PauliZ;
  split_pauli = plan.kind == OpMergeZz ? PauliZ : PauliX;

  // Owner side
  push(plan.owner, instr_cross(
       plan.kind,
       plan.owner_patch,
       plan.owner_ctx,
       plan.merge_id,
       RoleOwner,
       link_to(
           plan.owner
       ),
       plan.tag,
       merge_pauli
       ));
  push(plan.owner, instr_cross(
       OpSplit,
       plan.owner_patch,
       plan.owner_ctx,
       plan.split_id,
       RoleOwner,
       link_to(
           plan.owner
       ),
       plan.tag,
       split_pauli
       ));
  push(plan.owner, instr_cond_gate(plan.owner_patch, plan.merge_id, 0, CondIf1, GateS, plan.cond_tag
       ));
  push(plan.owner, instr_cond_gate(
       plan.cond_patch,
       plan.merge_id,
       plan.split_id,
       CondXor1,
       3 + draw(
           plan.owner, 13
       ),
       plan.cond_tag + 1
       ));
  push(plan.owner, instr_cond_pauli(
       plan.owner_patch, plan.merge_id, 0, CondIf0, PauliY, plan.cond_tag + 2));
  intend_cross(plan.owner, plan.merge_id, plan.outcome, 1 + draw(plan.owner, 3), rounds, partner,
               plan.partner_ctx);
  intend_cross(plan.owner, plan.split_id, 1'(draw(plan.owner, 2)), 1 + draw(plan.owner, 3), 1,
               partner, plan.partner_ctx);

  // Partner side, whose IDs name no operation of its own
  push(partner, instr_cross(
       plan.kind,
       plan.partner_patch,
       plan.partner_ctx,
       200 + plan.merge_id % 50,
       RolePartner,
       link_to(
           partner
       ),
       plan.tag,
       PauliI
       ));
  push(partner, instr_cross(
       OpSplit,
       plan.partner_patch,
       plan.partner_ctx,
       200 + plan.split_id % 50,
       RolePartner,
       link_to(
           partner
       ),
       plan.tag,
       PauliI
       ));
  watch_seam(partner, plan.tag, plan.partner_ctx);
endtask

// Round index of the first round from a given one in which a patch shows an action
function automatic int first_index_with(int side, int patch, int action, int from);
  for (int i = 0; i < mask_frame_count(side); i++) begin
    int index;
    index = (int'(mask_frame_beat(side, i, 0) [15:0]) - model[side].start_round) & 16'hFFFF;
    if (index >= from && action_in(side, i, patch) == action) return index;
  end
  return -1;
endfunction

// Both halves merge in the same rounds and split in the same round
task automatic check_halves(input pairing_plan_t plan, input int from, output int split_index);
  int partner, action, owner_first, partner_first, owner_split, partner_split;
  partner = 1 - plan.owner;
  action = plan.kind == OpMergeZz ? ActMergeZz : ActMergeXx;
  owner_first = first_index_with(plan.owner, plan.owner_patch, action, from);
  partner_first = first_index_with(partner, plan.partner_patch, action, from);
  owner_split = first_index_with(plan.owner, plan.owner_patch, ActSplit, owner_first);
  partner_split = first_index_with(partner, plan.partner_patch, ActSplit, partner_first);
  $display(
      "%s: tag %0d owner block %0d merges from round index %0d and splits in %0d, partner from %0d and in %0d",
      test_name, plan.tag, plan.owner, owner_first, owner_split, partner_first, partner_split);
  if (owner_first < 0 || owner_first != partner_first || owner_split != partner_split)
    fail($sformatf("tag %0d: the two halves did not merge and split in the same rounds", plan.tag));
  split_index = owner_split;
endtask

function automatic pairing_plan_t pairing_of(int owner, int tag, int kind, int pass, bit outcome);
  pairing_plan_t plan;
  plan.owner = owner;
  plan.tag = tag;
  plan.kind = kind;
  plan.owner_patch = owner == 0 ? 0 : 2;
  plan.owner_ctx = owner == 0 ? 0 : 1;
  plan.partner_patch = owner == 0 ? 1 : 3;
  plan.partner_ctx = plan.owner_ctx;
  plan.merge_id = 10 + 40 * owner + 4 * pass;
  plan.split_id = plan.merge_id + 1;
  plan.outcome = outcome;
  plan.cond_patch = owner == 0 ? 4 : 5;
  plan.cond_tag = 100 + 40 * owner + 4 * pass;
  return plan;
endfunction

//--------------------------------------------------------------------------
// Merge and split across the boundary, in both directions
//--------------------------------------------------------------------------

// dut_a owns tag 0 (its patch 0 with dut_b's patch 1, context 0) and dut_b
// owns tag 1 (its patch 2 with dut_a's patch 3, context 1). The first pass
// has merge outcome 1, so S issues, and the second outcome 0.
task automatic test_cross_merge(input int kind);
  pairing_plan_t plans[$];
  int from[NumBlocks];
  prepare_blocks(0);
  for (int pass = 0; pass < 2; pass++) begin
    plans.push_back(pairing_of(0, 0, kind, pass, pass == 0));
    plans.push_back(pairing_of(1, 1, kind, pass, pass == 1));
  end
  foreach (plans[i]) push_pairing(plans[i]);
  run_blocks();
  fork
    settle(0, 90);
    settle(1, 90);
  join
  from[0] = 0;
  from[1] = 0;
  foreach (plans[i]) begin
    int split_index;
    check_halves(plans[i], from[plans[i].owner], split_index);
    from[plans[i].owner] = split_index + 1;
    expect_issues(plans[i].owner, plans[i].cond_tag, plans[i].outcome ? 1 : 0);
  end
endtask

//--------------------------------------------------------------------------
// Merged rounds before the split
//--------------------------------------------------------------------------

// The splits are pushed three rounds after the last merge round, so the seam
// stays merged for a while. The partner reports no merged round.
task automatic test_cross_split_late();
  pairing_plan_t plan;
  int partner, rounds;
  longint last_merge;
  plan = pairing_of(0, 0, OpMergeZz, 0, 1'b1);
  partner = 1 - plan.owner;
  prepare_blocks(0);
  rounds = merge_rounds(0, 0, 0) > dist_of[partner][plan.partner_patch] ? merge_rounds(0, 0, 0) :
      dist_of[partner][plan.partner_patch];
  push(0, instr_cross(
       OpMergeZz,
       plan.owner_patch,
       plan.owner_ctx,
       plan.merge_id,
       RoleOwner,
       link_to(
           0
       ),
       plan.tag,
       PauliX
       ));
  push(0, instr_cond_gate(4, plan.merge_id, 0, CondIf1, GateS, plan.cond_tag));
  push(partner, instr_cross(
       OpMergeZz,
       plan.partner_patch,
       plan.partner_ctx,
       200,
       RolePartner,
       link_to(
           partner
       ),
       plan.tag,
       PauliI
       ));
  intend_cross(0, plan.merge_id, 1'b1, 1 + draw(0, 3), rounds, partner, plan.partner_ctx);
  watch_seam(partner, plan.tag, plan.partner_ctx);
  run_blocks();

  // Wait out the merge rounds and three merged rounds
  while (!model[0].ops.exists(plan.merge_id)) @(posedge clk);
  last_merge = model[0].ops[plan.merge_id].last_active;
  $display("%s: merge rounds end with round index %0d, splits pushed after index %0d", test_name,
           last_merge, last_merge + 3);
  wait_round(0, last_merge + 3);
  push(0, instr_cross(
       OpSplit,
       plan.owner_patch,
       plan.owner_ctx,
       plan.split_id,
       RoleOwner,
       link_to(
           0
       ),
       plan.tag,
       PauliZ
       ));
  push(partner, instr_cross(
       OpSplit,
       plan.partner_patch,
       plan.partner_ctx,
       201,
       RolePartner,
       link_to(
           partner
       ),
       plan.tag,
       PauliI
       ));
  intend_cross(0, plan.split_id, 1'(draw(0, 2)), 1, 1, partner, plan.partner_ctx);
  fork
    settle(0, 60);
    settle(1, 60);
  join
  expect_issues(0, plan.cond_tag, 1);
endtask

//--------------------------------------------------------------------------
// Partner's seam words last
//--------------------------------------------------------------------------

// The partner's seam words of every parity round come after all of the
// owner's words, at a phase that moves from pass to pass. The monitors and the
// checkers measure the seam parity latency.
task automatic test_cross_partial_last();
  pairing_plan_t plans[$];
  int phases[3] = '{30, 40, 47};
  prepare_blocks(0);
  for (int pass = 0; pass < 3; pass++) begin
    plans.push_back(pairing_of(0, 0, OpMergeZz, pass, 1'(draw(0, 2))));
    plans.push_back(pairing_of(1, 1, OpMergeXx, pass, 1'(draw(1, 2))));
  end
  foreach (plans[i]) push_pairing(plans[i]);
  run_blocks();
  fork
    begin
      for (int pass = 0; pass < 3; pass++) begin
        for (int side = 0; side < NumBlocks; side++) partial_phase[side] = phases[pass];
        $display("%s: partner seam words of parity rounds at phase %0d", test_name, phases[pass]);
        while (model[0].total_commits < 2 * (pass + 1) || model[1].total_commits < 2 * (pass + 1))
        @(posedge clk);
      end
    end
    settle(0, 120);
    settle(1, 120);
  join
  if (dut_a.seam_monitor.samples == 0 || dut_b.seam_monitor.samples == 0)
    fail("no cross-boundary partial was measured on one of the blocks");
endtask

//--------------------------------------------------------------------------
// Cross and local operations mixed, with backpressure
//--------------------------------------------------------------------------

// Patches 0 and 1 and contexts 0 and 1 carry the pairings of tags 0 (dut_a
// owns) and 1 (dut_b owns). Patches 2 to 7 and contexts 2 and 3 run local
// merges, measures, rotations, idles and conditionals, some of them on the
// cross-instance outcomes.
int mixed_pairings;

function automatic int free_mixed_id(int side);
  for (int tries = 0; tries < 120; tries++) begin
    int id;
    id = 60 + (next_id[side] + tries) % 120;
    if (model[side].otab_in_flight[id]) continue;
    if (intents[side][id].valid && !intents[side][id].committed) continue;
    next_id[side] = id + 1;
    return id;
  end
  return -1;
endfunction

task automatic push_mixed_local(input int side);
  int choice, p, q, id;
  choice = draw(side, 100);
  p = 2 + draw(side, 6);
  q = 2 + (p - 2 + 1 + draw(side, 5)) % 6;
  if (model[side].queued_instructions() > 24) return;
  if (choice < 30) begin
    int ctx, merge_id, split_id;
    ctx = 2 + draw(side, 2);
    merge_id = free_mixed_id(side);
    if (merge_id < 0) return;
    intents[side][merge_id].valid = 1'b0;
    split_id = free_mixed_id(side);
    if (split_id < 0) return;
    push(side, instr_merge(
         draw(side, 2) ? OpMergeZz : OpMergeXx, p, q, ctx, merge_id, p, 2'(draw(side, 4))));
    push(side, instr_split(p, q, ctx, split_id, q, 2'(draw(side, 4))));
    intend_random(side, merge_id, merge_rounds(side, p, q));
    intend_random(side, split_id, 1);
  end else if (choice < 42) begin
    id = free_mixed_id(side);
    if (id < 0) return;
    push(side, instr_measure(p, draw(side, 2), 2 + draw(side, 2), id, p, 2'(draw(side, 4))));
    intend_random(side, id, 1);
  end else if (choice < 57) begin
    push(side, instr_rotate(p));
  end else if (choice < 67) begin
    push(side, instr_idle(p, 1 + draw(side, 2)));
  end else begin
    int id0, id1;
    id0 = started_id(side);
    id1 = started_id(side);
    if (id0 < 0 || id1 < 0 || model[side].pending_conditionals() >= 12) return;
    if (choice < 88)
      push(side, instr_cond_gate(p, id0, id1, draw(side, 7), 1 + draw(side, 15), draw(side, 256)));
    else
      push(side, instr_cond_pauli(p, id0, id1, draw(side, 7), 2'(draw(side, 4)), draw(side, 256)));
  end
endtask

task automatic push_mixed_pairing(input int pass);
  for (int owner = 0; owner < NumBlocks; owner++) begin
    pairing_plan_t plan;
    plan.owner = owner;
    plan.tag = owner;
    plan.kind = draw(owner, 2) ? OpMergeZz : OpMergeXx;
    plan.owner_patch = owner;
    plan.owner_ctx = owner;
    plan.partner_patch = owner;
    plan.partner_ctx = owner;
    plan.merge_id = 2 + 20 * owner + 2 * (pass % 10);
    plan.split_id = plan.merge_id + 1;
    plan.outcome = 1'(draw(owner, 2));
    plan.cond_patch = 2 + draw(owner, 6);
    plan.cond_tag = 4 * (pass % 60);
    push_pairing(plan);
    mixed_pairings++;
  end
endtask

// A new pairing on each tag once the last one has left patches 0 and 1 on
// both sides and its IDs are free again
function automatic bit mixed_pairing_ready(int pass);
  for (int side = 0; side < NumBlocks; side++) begin
    for (int t = 0; t < 2; t++) begin
      if (model[side].pairings[link_to(side)][t].step != PairIdle) return 1'b0;
      if (model[side].patch_queue[t].size() > 0) return 1'b0;
    end
    for (int i = 0; i < 2; i++)
    if (model[side].otab_in_flight[2+20*side+2*(pass%10)+i]) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic test_cross_ops_mixed();
  int rounds, pass;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 150;
  max_cycles = longint'(rounds + 200) * RoundCycles;
  prepare_blocks(25);
  for (int side = 0; side < NumBlocks; side++) begin
    shuffle_records[side] = 1'b1;
    next_id[side] = draw(side, 120);
  end
  pass = 0;
  push_mixed_pairing(pass++);
  run_blocks();
  for (int k = 1; k < rounds; k++) begin
    wait_round(0, k);
    wait_phase_window(0, 8, 20);

    if (mixed_pairing_ready(pass)) push_mixed_pairing(pass++);
    for (int side = 0; side < NumBlocks; side++) begin
      push_mixed_local(side);
      if (k % 2 == 0) drain_log(side);
    end
    if (k % 25 == 0)
      $display(
          "%s: round %0d, %0d pairings pushed, %0d and %0d commits",
          test_name,
          k,
          mixed_pairings,
          model[0].total_commits,
          model[1].total_commits
      );
  end
  fork
    settle(0, 150);
    settle(1, 150);
  join
  $display("%s: %0d pairings across the boundary", test_name, mixed_pairings);
  if (mixed_pairings < 4) fail("fewer than 4 pairings ran");
endtask

//--------------------------------------------------------------------------
// Commit to issue with every context in merge rounds
//--------------------------------------------------------------------------

// Every patch covers 128 slots, so all lanes carry 64 words a round. Context
// 0 merges and splits patches 0 and 1 locally and decides the conditionals.
// Contexts 1 to 3 hold long merges across the boundary on patches 2 to 4,
// owned by dut_a on tags 1 and 3 and by dut_b on tag 2. Patches 5 to 7 are
// free, so one commit decides bursts of one to three conditionals.
localparam int TargetPasses = 6;

task automatic target_layout(input int side);
  for (int p = 0; p < NumPatches; p++) set_patch(side, p, 128 * p, 128, p < 2 ? 3 : 15, 1'b1);
  for (int c = 0; c < NumContexts; c++) set_map(side, seam_base(c), 32, c);
  swap_map(side);
endtask

task automatic test_cross_issue_latency();
  int histogram[NumBlocks][16];
  int worst;
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, 300 + 1000 * side, 48, 8'h33 + side);
    target_layout(side);
    set_pressure(side, 0);
  end

  // Long merges across the boundary
  for (int c = 1; c < NumContexts; c++) begin
    int owner, partner;
    owner   = c == 2 ? 1 : 0;
    partner = 1 - owner;
    push(owner, instr_cross(OpMergeZz, c + 1, c, 150 + c, RoleOwner, link_to(owner), c, PauliX));
    push(partner, instr_cross(OpMergeZz, c + 1, c, 210 + c, RolePartner, link_to(partner), c, PauliI
         ));
    intend_cross(owner, 150 + c, 1'(draw(owner, 2)), 1 + draw(owner, 2), 15, partner, c);
    watch_seam(partner, c, c);
  end

  // Local merges on context 0 and the conditionals that wait on them
  for (int side = 0; side < NumBlocks; side++)
    for (int pass = 0; pass < TargetPasses; pass++) begin
      int merge_id, split_id, burst;
      merge_id = 10 + 2 * pass;
      split_id = merge_id + 1;
      burst = 1 + pass % 3;
      push(side, instr_merge(OpMergeZz, 0, 1, 0, merge_id, 0, PauliX));
      push(side, instr_split(0, 1, 0, split_id, 1, PauliZ));
      for (int i = 0; i < burst; i++)
      push(side, instr_cond_gate(5 + i, split_id, 0, CondIf1, 3 + draw(side, 13), 16 * pass + i));
      intend_random(side, merge_id, 3);
      intend(side, split_id, 1'b1, draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1 + draw(
             side, 3), 1);
    end
  run_blocks();

  // Split the long merges once the local passes are done
  for (int side = 0; side < NumBlocks; side++)
    while (model[side].queued_instructions() > 0 || model[side].conditionals_open() > 0)
      @(posedge clk);
  for (int c = 1; c < NumContexts; c++) begin
    int owner, partner;
    owner   = c == 2 ? 1 : 0;
    partner = 1 - owner;
    push(owner, instr_cross(OpSplit, c + 1, c, 160 + c, RoleOwner, link_to(owner), c, PauliZ));
    push(partner, instr_cross(OpSplit, c + 1, c, 220 + c, RolePartner, link_to(partner), c, PauliI
         ));
    intend_cross(owner, 160 + c, 1'(draw(owner, 2)), 1 + draw(owner, 2), 1, partner, c);
  end
  fork
    settle(0, 80);
    settle(1, 80);
  join

  // Distribution of the edges from the final record, or from arming, to iss_tvalid
  worst = 0;
  for (int side = 0; side < NumBlocks; side++) begin
    string line;
    for (int e = 0; e < 16; e++) histogram[side][e] = 0;
    foreach (model[side].target_latency[i]) begin
      int edges;
      edges = model[side].target_latency[i];
      histogram[side][edges>15?15 : edges]++;
      if (edges > worst) worst = edges;
      if (model[side].target_burst[i] < 5 && edges > 6)
        fail($sformatf(
             "block %0d: conditional %0d of its burst valid %0d edges after its final record",
             side,
             model[side].target_burst[i],
             edges
             ));
    end
    line = "";
    for (int e = 0; e < 16; e++)
    if (histogram[side][e] > 0) line = {line, $sformatf(" %0d edges: %0d,", e, histogram[side][e])};
    $display("%s: block %0d commit to issue over %0d issues:%s", test_name, side,
             model[side].target_latency.size(), line);
  end
  $display("%s: worst commit to issue %0d edges, target 6", test_name, worst);
  if (model[0].target_latency.size() == 0 || model[1].target_latency.size() == 0)
    fail("no commit to issue latency was measured on one of the blocks");
endtask

//--------------------------------------------------------------------------
// Patch table held back by a mask frame still open in phase 63
//--------------------------------------------------------------------------

// Both blocks write the same table change as late_frame_table: patch 5
// disabled with a rotation queued on it, and patch 6 enabled with a rotation
// waiting since the start. dut_a's late frame ends in phase 62, so the new
// table takes effect at the next phase 0. dut_b's ends in phase 63, so the
// table waits a round and the decision at that phase 0 uses the old one: the
// rotation on patch 5 runs and patch 6 starts a round later.
localparam int HoldRound = 4;

task automatic table_hold_side(input int side);
  int release_phase, table_number, frame;
  longint last_beat;
  release_phase = side == 0 ? 46 : 47;
  model[side].allow_late = 1'b1;
  model[side].allow_lost = 1'b1;

  while (cycle < index_cycle(side, HoldRound - 1, 50)) @(posedge clk);
  stall_mask_set(side, 1'b1);

  wait_round(side, HoldRound);
  wait_phase_window(side, 8, 30);
  push(side, instr_rotate(5));
  set_patch(side, 5, 640, 96, 3, 1'b0);
  set_patch(side, 6, 768, 96, 3, 1'b1);
  if (model[side].round_index_of(cycle) != HoldRound || model[side].phase_of(cycle) > 44)
    fail($sformatf("block %0d: the table writes ended outside phases 8 to 44", side));

  // Release so that the last of the 17 beats lands in phase 62 or 63
  while (cycle < index_cycle(side, HoldRound, release_phase) - 1) @(negedge clk);
  @(posedge clk);
  stall_mask_set(side, 1'b0);
  while (cycle < index_cycle(side, HoldRound + 1, 10)) @(posedge clk);
  table_number = model[side].round_number(HoldRound + 1);
  frame = mask_frame_of(side, table_number);
  last_beat = frame < 0 ? -1 : frame_end_cycle(side, frame);
  $display("%s: block %0d: frame of round %0d ended in phase %0d", test_name, side, table_number,
           model[side].phase_of(last_beat));
  if (last_beat != index_cycle(side, HoldRound, release_phase + MaskBeats - 1)) begin
    fail($sformatf("block %0d: the late frame did not end in the planned cycle", side));
    return;
  end

  // Check which table the decision at phase 0 of round index 5 used
  wait_round(side, HoldRound + 3);
  wait_phase_window(side, 20, 40);
  if (side == 0) begin
    expect_action(side, model[side].round_number(HoldRound + 2), 5, ActOff);
    expect_action(side, model[side].round_number(HoldRound + 2), 6, ActRotate);
    expect_xform(side, 5, XformIdentity, "after the new table disabled it");
  end else begin
    expect_action(side, model[side].round_number(HoldRound + 2), 5, ActRotate);
    expect_action(side, model[side].round_number(HoldRound + 2), 6, ActOff);
    expect_action(side, model[side].round_number(HoldRound + 3), 5, ActOff);
    expect_action(side, model[side].round_number(HoldRound + 3), 6, ActRotate);
    expect_xform(side, 5, XformH, "after the old table ran its rotation");
  end
  expect_xform(side, 6, XformH, "after the new table enabled it");

  set_patch(side, 5, 640, 96, 3, 1'b1);
  settle(side, 30);
endtask

task automatic test_late_frame_table_hold();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    set_patch(side, 6, 768, 96, 3, 1'b0);
    push(side, instr_rotate(6));
  end
  run_blocks();
  fork
    table_hold_side(0);
    table_hold_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Random operations across the boundary and on each block
//--------------------------------------------------------------------------

// dut_a owns tags 0 and 1 and dut_b tags 2 and 3, so each tag is used in one
// direction. A pairing is pushed on both blocks in the same cycle window, so
// the cross-instance merges of the link keep one order on both. Patches and
// the owner's contexts are drawn over the whole block, so cross-instance and
// local operations meet on them.
int random_cross_pairings;
int random_cross_open[NumLinkTags];

// Owner IDs of cross-instance operations, kept apart from the local ones
function automatic int free_cross_id(int side, int avoid);
  for (int tries = 0; tries < 59; tries++) begin
    int id;
    id = 1 + draw(side, 59);
    if (id == avoid || model[side].otab_in_flight[id]) continue;
    if (intents[side][id].valid && !intents[side][id].committed) continue;
    return id;
  end
  return -1;
endfunction

function automatic int tag_owner(int tag);
  return tag < 2 ? 0 : 1;
endfunction

task automatic push_random_pairing();
  pairing_plan_t plan;
  int tag, partner;
  tag = draw(0, NumLinkTags);
  if (random_cross_open[tag] >= 2) return;
  plan.owner = tag_owner(tag);
  partner = 1 - plan.owner;
  if (model[plan.owner].queued_instructions() > 20 || model[partner].queued_instructions() > 20)
    return;
  if (model[plan.owner].pending_conditionals() > 10) return;
  plan.tag = tag;
  plan.kind = draw(plan.owner, 2) ? OpMergeZz : OpMergeXx;
  plan.owner_patch = draw(plan.owner, NumPatches);
  plan.owner_ctx = draw(plan.owner, NumContexts);
  plan.partner_patch = draw(partner, NumPatches);
  plan.partner_ctx = tag;
  plan.merge_id = free_cross_id(plan.owner, -1);
  plan.split_id = free_cross_id(plan.owner, plan.merge_id);
  if (plan.merge_id < 0 || plan.split_id < 0) return;
  plan.outcome = 1'(draw(plan.owner, 2));
  plan.cond_patch = draw(plan.owner, NumPatches);
  plan.cond_tag = 4 * draw(plan.owner, 60);
  push_pairing(plan);
  random_cross_open[tag]++;
  random_cross_pairings++;
  fork
    count_pairing_done(plan.owner, plan.split_id, tag);
  join_none
endtask

// Two pairings a tag at a time. The partner's context is the tag, so that
// the seam monitor of the partner watches the same words for both.
task automatic count_pairing_done(input int owner, input int split_id, input int tag);
  repeat (2) @(posedge clk);
  while (model[owner].otab_in_flight[split_id]) @(posedge clk);
  random_cross_open[tag]--;
endtask

task automatic push_random_local(input int side);
  int choice, p, q;
  choice = draw(side, 100);
  p = draw(side, NumPatches);
  q = (p + 1 + draw(side, NumPatches - 1)) % NumPatches;
  if (model[side].queued_instructions() > 20) return;
  if (choice < 30) begin
    int ctx, merge_id, split_id;
    ctx = draw(side, NumContexts);
    merge_id = free_mixed_id(side);
    if (merge_id < 0) return;
    intents[side][merge_id].valid = 1'b0;
    split_id = free_mixed_id(side);
    if (split_id < 0) return;
    push(side, instr_merge(
         draw(
             side, 2
         ) ? OpMergeZz : OpMergeXx,
         p,
         q,
         ctx,
         merge_id,
         draw(
             side, 2
         ) ? p : q,
         2'(draw(
             side, 4))
         ));
    push(side, instr_split(p, q, ctx, split_id, draw(side, 2) ? p : q, 2'(draw(side, 4))));
    intend_random(side, merge_id, merge_rounds(side, p, q));
    intend_random(side, split_id, 1);
  end else if (choice < 45) begin
    int id;
    id = free_mixed_id(side);
    if (id < 0) return;
    push(side, instr_measure(p, draw(side, 2), draw(side, NumContexts), id, p, 2'(draw(side, 4))));
    intend_random(side, id, 1);
  end else if (choice < 60) begin
    push(side, instr_rotate(p));
  end else if (choice < 68) begin
    push(side, instr_idle(p, 1 + draw(side, 2)));
  end else begin
    int id0, id1;
    id0 = started_id(side);
    id1 = started_id(side);
    if (id0 < 0 || id1 < 0 || model[side].pending_conditionals() >= 10) return;
    if (choice < 88)
      push(side, instr_cond_gate(p, id0, id1, draw(side, 7), 1 + draw(side, 15), draw(side, 256)));
    else
      push(side, instr_cond_pauli(p, id0, id1, draw(side, 7), 2'(draw(side, 4)), draw(side, 256)));
  end
endtask

task automatic test_random_cross(input int default_rounds = 3000);
  int rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = default_rounds;
  max_cycles = longint'(rounds + 400) * RoundCycles;
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, draw(side, 65536), random_deadline > 0 ? random_deadline : 48, draw(side, 256));
    for (int p = 0; p < NumPatches; p++) set_patch(side, p, 128 * p, 96, 3 + draw(side, 4), 1'b1);
    for (int c = 0; c < NumContexts; c++) set_map(side, seam_base(c), 32, c);
    swap_map(side);
    set_pressure(side, 25);
    shuffle_records[side] = 1'b1;
    next_id[side] = draw(side, 120);
  end
  for (int tag = 0; tag < NumLinkTags; tag++) random_cross_open[tag] = 0;
  run_blocks();
  for (int k = 1; k < rounds; k++) begin
    wait_round(0, k);
    wait_phase_window(0, 8, 20);

    // Stop at the first mismatch, because the stimulus draws its seam
    // results from the model's plan and is wrong from then on
    if (tb_errors + model[0].errors + model[1].errors > 0) begin
      $display("%s: stopping in round %0d at the first mismatch", test_name, k);
      return;
    end
    push_random_pairing();
    for (int side = 0; side < NumBlocks; side++) begin
      push_random_local(side);
      if (k % 2 == 0) drain_log(side);
    end
    if (k % 100 == 0)
      $display(
          "%s: round %0d, %0d pairings pushed, %0d and %0d commits",
          test_name,
          k,
          random_cross_pairings,
          model[0].total_commits,
          model[1].total_commits
      );
  end
  fork
    settle(0, 300);
    settle(1, 300);
  join
  $display("%s: %0d rounds, %0d pairings across the boundary, %0d and %0d commits", test_name,
           rounds, random_cross_pairings, model[0].total_commits, model[1].total_commits);
  if (random_cross_pairings < rounds / 30) fail("fewer pairings ran than one in thirty rounds");
endtask

//--------------------------------------------------------------------------
// Dispatcher
//--------------------------------------------------------------------------

// Dispatch
`LSC_TEST("cross_merge_zz", test_cross_merge(OpMergeZz);)
`LSC_TEST("cross_merge_xx", test_cross_merge(OpMergeXx);)
`LSC_TEST("cross_partial_last", test_cross_partial_last();)
`LSC_TEST("cross_split_late", test_cross_split_late();)
`LSC_TEST("cross_ops_mixed", test_cross_ops_mixed();)
`LSC_TEST("cross_issue_latency", test_cross_issue_latency();)
`LSC_TEST("late_frame_table_hold", test_late_frame_table_hold();)
`LSC_TEST("random_cross", test_random_cross();)
