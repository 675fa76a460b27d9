// Flow tests

// Patch p holds slots 128p to 128p+95, and context c the 32 slots above
// patch 2c, which belong to no patch.
localparam int LayoutDistance[NumPatches] = '{3, 5, 3, 4, 3, 3, 3, 3};

function automatic int seam_base(int ctx);
  return 256 * ctx + 96;
endfunction

task automatic standard_layout(input int side);
  for (int p = 0; p < NumPatches; p++) set_patch(side, p, 128 * p, 96, LayoutDistance[p], 1'b1);
  for (int c = 0; c < NumContexts; c++) set_map(side, seam_base(c), 32, c);
  swap_map(side);
endtask

task automatic prepare_blocks(input int pressure, input int first_round = 100);
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, first_round + 1000 * side, 48, 8'h5A + side);
    standard_layout(side);
    set_pressure(side, pressure);
  end
endtask

task automatic run_blocks();
  for (int side = 0; side < NumBlocks; side++) start_traffic(side);
  start_blocks();
endtask

// Check at quiet points until every operation has committed
task automatic settle(input int side, input int rounds);
  longint limit;
  limit = cycle + longint'(rounds) * RoundCycles;
  while (cycle < limit
           && (model[side].queued_instructions() > 0 || model[side].operations_open() > 0
               || model[side].conditionals_open() > 0 || pending_records[side].size() > 0)) begin
    check_state(side);
    wait_cycles(3 * RoundCycles);
  end
  wait_settled(side, 4);
  final_checks(side);
endtask

function automatic int issues_with_tag(int side, int tag);
  int n;
  n = 0;
  for (int i = 0; i < issue_count(side); i++) if (int'(issue_beat(side, i) [15:8]) == tag) n++;
  return n;
endfunction

task automatic expect_issues(input int side, input int tag, input int count);
  if (issues_with_tag(side, tag) != count)
    fail($sformatf(
         "block %0d: %0d issues with tag %0d, expected %0d",
         side,
         issues_with_tag(
             side, tag
         ),
         tag,
         count
         ));
endtask

//--------------------------------------------------------------------------
// Merge, split and an S conditional on the merge outcome
//--------------------------------------------------------------------------

// Two passes per block, the first with merge outcome 1 so that S issues, the
// second with outcome 0 so that it does not.
task automatic push_merge_passes(input int side, input int kind);
  int a, b, ctx, rounds;
  logic [1:0] merge_pauli, split_pauli;
  a = 2 * side;
  b = 2 * side + 1;
  ctx = side;
  rounds = merge_rounds(side, a, b);
  merge_pauli = kind == OpMergeZz ? PauliX : PauliZ;
  split_pauli = kind == OpMergeZz ? PauliZ : PauliX;
  for (int pass = 0; pass < 2; pass++) begin
    int merge_id, split_id;
    merge_id = 32 * side + 2 * pass + 1;
    split_id = merge_id + 1;
    push(side, instr_merge(kind, a, b, ctx, merge_id, a, merge_pauli));
    push(side, instr_split(a, b, ctx, split_id, b, split_pauli));
    push(side, instr_cond_gate(a, merge_id, 0, CondIf1, GateS, 64 + 16 * side + pass));
    intend(side, merge_id, pass == 0, draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1 + draw(
           side, 3), rounds);
    intend_random(side, split_id, 1);
  end
endtask

task automatic test_merge(input int kind, input int pressure);
  prepare_blocks(pressure);
  for (int side = 0; side < NumBlocks; side++) push_merge_passes(side, kind);
  run_blocks();
  fork
    settle(0, 60);
    settle(1, 60);
  join
  for (int side = 0; side < NumBlocks; side++) begin
    expect_issues(side, 64 + 16 * side, 1);
    expect_issues(side, 64 + 16 * side + 1, 0);
  end
endtask

//--------------------------------------------------------------------------
// Helpers for the tests below
//--------------------------------------------------------------------------

function automatic logic [NumSlots-1:0] seam_slots(int ctx);
  return slot_range(seam_base(ctx), 32);
endfunction

function automatic int last_seam_word(int ctx);
  return (seam_base(ctx) + 31) / 16;
endfunction

// Round index whose plan names an operation in its parity round
task automatic wait_parity_round(input int side, input int id, output longint index);
  round_plan_t plan;
  index = -1;
  while (index < 0) begin
    @(posedge clk);
    for (longint k = model[side].round_index; k <= model[side].round_index + 1; k++) begin
      model[side].plan_of(k, plan);
      if (plan.planned)
        for (int c = 0; c < NumContexts; c++) if (plan.parity_id[c] == id) index = k;
    end
  end
endtask

// First round number, from the start, in which a patch shows an action
function automatic int first_round_with(int side, int patch, int action);
  for (int i = 0; i < mask_frame_count(side); i++)
  if (action_in(side, i, patch) == action) return int'(mask_frame_beat(side, i, 0) [15:0]);
  return -1;
endfunction

function automatic int last_round_with(int side, int patch, int action);
  for (int i = mask_frame_count(side) - 1; i >= 0; i--)
  if (action_in(side, i, patch) == action) return int'(mask_frame_beat(side, i, 0) [15:0]);
  return -1;
endfunction

task automatic expect_action(input int side, input int round, input int patch, input int action);
  int index;
  index = mask_frame_of(side, round);
  if (index < 0) fail($sformatf("block %0d: no mask frame of round %0d", side, round));
  else if (action_in(side, index, patch) != action)
    fail($sformatf(
         "block %0d: round %0d patch %0d has action %0d, expected %0d",
         side,
         round,
         patch,
         action_in(
             side, index, patch
         ),
         action
         ));
endtask

//--------------------------------------------------------------------------
// Seam leaves the mask with the split
//--------------------------------------------------------------------------

task automatic check_seam_rounds(input int side, input int patch, input int ctx);
  int first_merge, last_merge, split_round, index;
  logic [NumSlots-1:0] seam;
  seam = seam_slots(ctx);
  first_merge = first_round_with(side, patch, ActMergeZz);
  last_merge = last_round_with(side, patch, ActMergeZz);
  split_round = first_round_with(side, patch, ActSplit);
  $display("%s: block %0d merges in rounds %0d to %0d and splits in round %0d", test_name, side,
           first_merge, last_merge, split_round);
  if (first_merge < 0 || split_round < 0) begin
    fail($sformatf("block %0d: no merge or no split in the mask stream", side));
    return;
  end
  if (split_round != last_merge + 1)
    fail($sformatf("block %0d: split in round %0d, not right after the merge", side, split_round));
  for (int round = first_merge; round <= split_round; round++) begin
    index = mask_frame_of(side, round);
    if (index < 0 || (mask_slots(side, index) & seam) != seam)
      fail($sformatf("block %0d: seam not in the mask of active round %0d", side, round));
  end
  index = mask_frame_of(side, split_round + 1);
  if (index < 0) fail($sformatf("block %0d: no mask frame after the split", side));
  else if ((mask_slots(side, index) & seam) != 0)
    fail($sformatf(
         "block %0d: seam still in the mask of round %0d after the split", side, split_round + 1));
endtask

task automatic test_seam_after_split();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    int a, b;
    a = 2 * side;
    b = a + 1;
    push(side, instr_merge(OpMergeZz, a, b, side, 1, a, PauliX));
    push(side, instr_split(a, b, side, 2, b, PauliZ));
    intend_random(side, 1, merge_rounds(side, a, b));
    intend_random(side, 2, 1);
  end
  run_blocks();
  fork
    settle(0, 40);
    settle(1, 40);
  join
  for (int side = 0; side < NumBlocks; side++) check_seam_rounds(side, 2 * side, side);
endtask

//--------------------------------------------------------------------------
// More requests than free commit entries and than contexts at one boundary
//--------------------------------------------------------------------------

task automatic grant_limits_side(input int side);
  longint index;
  int round;

  // Hold 14 of the 16 commit entries with measures whose records come late
  for (int i = 0; i < 14; i++) begin
    push(side, instr_measure(4 + i % 4, i % 2, 3, 100 + i, 4 + i % 4, 2'(draw(side, 4))));
    intend(side, 100 + i, 1'(draw(side, 2)), draw(side, 2), 1'(draw(side, 2)), 1'(draw(side, 2)),
           1 + draw(side, 2), 1, 50);
  end
  while (model[side].queued_instructions() > 0) @(posedge clk);
  if (model[side].operations_open() != 14)
    fail($sformatf(
         "block %0d: %0d operations hold entries, the test needs 14",
         side,
         model[side].operations_open()
         ));

  // Four requests at one boundary, two of them on context 0
  wait_phase_window(side, 8, 12);
  index = model[side].round_index_of(cycle);
  push(side, instr_merge(OpMergeZz, 0, 1, 0, 1, 0, PauliX));
  push(side, instr_measure(2, 0, 0, 2, 2, PauliZ));
  push(side, instr_measure(3, 0, 1, 3, 3, PauliZ));
  push(side, instr_measure(4, 0, 2, 4, 4, PauliZ));
  push(side, instr_split(0, 1, 0, 5, 1, PauliZ));
  if (model[side].round_index_of(cycle) != index)
    fail($sformatf("block %0d: the four pushes did not fit in one round", side));
  intend_random(side, 1, merge_rounds(side, 0, 1));
  intend_random(side, 2, 1);
  intend_random(side, 3, 1);
  intend_random(side, 4, 1);
  intend_random(side, 5, 1);

  // The oldest merge and the measure on a free context take the two entries
  wait_round(side, index + 2);
  wait_cycles(RoundCycles / 2);
  round = model[side].round_number(index + 2);
  $display("%s: block %0d checks the grants of round %0d", test_name, side, round);
  expect_action(side, round, 0, ActMergeZz);
  expect_action(side, round, 1, ActMergeZz);
  expect_action(side, round, 2, ActIdle);
  expect_action(side, round, 3, ActMeasureZ);
  expect_action(side, round, 4, ActIdle);
  settle(side, 150);
endtask

task automatic test_grant_limits();
  prepare_blocks(0);
  run_blocks();
  fork
    grant_limits_side(0);
    grant_limits_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Seam word at the last counting phase, and one after the deadline
//--------------------------------------------------------------------------

task automatic deadline_edge_side(input int side);
  longint index;
  int a, b, ctx, word;
  a = 2 * side;
  b = a + 1;
  ctx = side;
  word = last_seam_word(ctx);
  wait_parity_round(side, 1, index);
  hooks[side][index] = '{skip: '0, late: '0, at_edge: 64'(1) << word, late_phase: 0};
  $display("%s: block %0d sends seam word %0d of round %0d in phase D-1", test_name, side, word,
           model[side].round_number(index));
  wait_parity_round(side, 3, index);
  hooks[side][index] = '{skip: '0, late: 64'(1) << word, at_edge: '0, late_phase: 0};
  $display("%s: block %0d sends seam word %0d of round %0d in phase D", test_name, side, word,
           model[side].round_number(index));
  settle(side, 60);
endtask

task automatic test_deadline_edge();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    int a, b;
    a = 2 * side;
    b = a + 1;
    write_reg(side, RegDeadline, 40);
    for (int pass = 0; pass < 2; pass++) begin
      push(side, instr_merge(OpMergeZz, a, b, side, 2 * pass + 1, a, PauliX));
      push(side, instr_split(a, b, side, 2 * pass + 2, b, PauliZ));
      intend_random(side, 2 * pass + 1, merge_rounds(side, a, b));
      intend_random(side, 2 * pass + 2, 1);
    end
    intents[side][3].expect_unreliable = 1'b1;
  end
  run_blocks();
  fork
    deadline_edge_side(0);
    deadline_edge_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Run across the 16-bit round wrap
//--------------------------------------------------------------------------

task automatic test_round_wrap();
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, side == 0 ? 65530 : 65535, 48, 8'h5A + side);
    standard_layout(side);
    push_merge_passes(side, side == 0 ? OpMergeZz : OpMergeXx);
  end
  run_blocks();
  fork
    settle(0, 60);
    settle(1, 60);
  join
  for (int side = 0; side < NumBlocks; side++)
    if (model[side].round_number(model[side].round_index) > 1000)
      fail($sformatf("block %0d: the run did not cross the round wrap", side));
endtask

//--------------------------------------------------------------------------
// A split holds the patches that it names
//--------------------------------------------------------------------------

task automatic test_split_holds();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    int a, b;
    a = 2 * side;
    b = a + 1;
    push(side, instr_merge(OpMergeXx, a, b, side, 1, b, PauliZ));
    push(side, instr_split(a, b, side, 2, a, PauliX));
    push(side, instr_rotate(b));
    push(side, instr_idle(a, 2));
    intend_random(side, 1, merge_rounds(side, a, b));
    intend_random(side, 2, 1);
  end
  run_blocks();
  fork
    settle(0, 40);
    settle(1, 40);
  join
  for (int side = 0; side < NumBlocks; side++) begin
    int split_round, rotate_round;
    split_round  = first_round_with(side, 2 * side, ActSplit);
    rotate_round = first_round_with(side, 2 * side + 1, ActRotate);
    $display("%s: block %0d splits in round %0d and rotates from round %0d", test_name, side,
             split_round, rotate_round);
    if (split_round < 0 || rotate_round != split_round + 1)
      fail($sformatf(
           "block %0d: rotation in round %0d, expected right after the split in %0d",
           side,
           rotate_round,
           split_round
           ));
  end
endtask

//--------------------------------------------------------------------------
// Commit to issue latency
//--------------------------------------------------------------------------

int worst_latency[NumBlocks];

// Edges from the one that accepts the deciding final record to iss_tvalid
task automatic measure_latency(input int side, input int tag, input int id);
  longint accepted, valid;
  int edges;
  accepted = -1;
  valid = -1;
  for (int i = 0; i < record_count(side); i++)
    if (int'(record_sent(side, i) [7:0]) == id && record_sent(side, i) [8])
      accepted = record_cycle(side, i);
  for (int i = 0; i < issue_count(side); i++)
    if (int'(issue_beat(side, i) [15:8]) == tag) valid = issue_valid_cycle(side, i);
  if (accepted < 0 || valid < 0) begin
    fail($sformatf("block %0d: tag %0d has no final record or no issue", side, tag));
    return;
  end
  edges = int'(valid - accepted - 1);
  $display(
      "%s: block %0d tag %0d: final record of ID %0d in cycle %0d, iss_tvalid from cycle %0d, edge %0d",
      test_name, side, tag, id, accepted, valid, edges);
  if (edges > worst_latency[side]) worst_latency[side] = edges;
  if (edges > 2)
    fail($sformatf(
         "block %0d: tag %0d became valid after edge %0d, later than edge 2", side, tag, edges));
endtask

// Three long merges stay active on contexts 1 to 3 while patches 0 and 1
// merge and split on context 0. Each conditional waits on the split, whose
// final record comes after the conditional has armed.
localparam int LatencyPasses = 6;

task automatic latency_setup(input int side);
  for (int p = 2; p < NumPatches; p++) set_patch(side, p, 128 * p, 96, 15, 1'b1);
  for (int c = 1; c < NumContexts; c++) begin
    push(side, instr_merge(OpMergeZz, 2 * c, 2 * c + 1, c, 100 + c, 2 * c, PauliX));
    intend_random(side, 100 + c, 15);
  end
  for (int pass = 0; pass < LatencyPasses; pass++) begin
    push(side, instr_merge(OpMergeZz, 0, 1, 0, 10 + 2 * pass, 0, PauliX));
    push(side, instr_split(0, 1, 0, 11 + 2 * pass, 1, PauliZ));
    push(side, instr_cond_gate(0, 11 + 2 * pass, 0, CondIf1, pass % 2 ? 5 : GateS, 32 + pass));
    intend_random(side, 10 + 2 * pass, merge_rounds(side, 0, 1));
    intend(side, 11 + 2 * pass, 1'b1, draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1 + draw(
           side, 3), 1);
  end
endtask

task automatic latency_side(input int side);
  while (model[side].queued_instructions() > 0) @(posedge clk);
  for (int c = 1; c < NumContexts; c++) begin
    push(side, instr_split(2 * c, 2 * c + 1, c, 110 + c, 2 * c + 1, PauliZ));
    intend_random(side, 110 + c, 1);
  end
  settle(side, 80);
  for (int pass = 0; pass < LatencyPasses; pass++) measure_latency(side, 32 + pass, 11 + 2 * pass);
  $display("%s: block %0d worst commit to issue latency: iss_tvalid after edge %0d", test_name,
           side, worst_latency[side]);
endtask

task automatic test_issue_latency();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) latency_setup(side);
  run_blocks();
  fork
    latency_side(0);
    latency_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Measures in both bases
//--------------------------------------------------------------------------

// A measuring patch leaves the mask, and its readout line enters it
task automatic check_measure_rounds(input int side);
  int measured;
  measured = 0;
  for (int i = 0; i < mask_frame_count(side); i++)
    for (int p = 0; p < NumPatches; p++)
      if (action_in(side, i, p) == ActMeasureZ || action_in(side, i, p) == ActMeasureX) begin
        measured++;
        if ((mask_slots(side, i) & slot_range(128 * p, 96)) != 0)
          fail($sformatf(
               "block %0d: patch %0d slots in the mask of its measure round %0d",
               side,
               p,
               mask_frame_beat(
                   side, i, 0
               ) [15:0]
               ));
      end
  $display("%s: block %0d saw %0d measure rounds", test_name, side, measured);
  if (measured < 6) fail($sformatf("block %0d: only %0d measure rounds", side, measured));
endtask

task automatic test_measure();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    for (int i = 0; i < 8; i++) begin
      int p;
      p = 2 + i % 4;
      push(side, instr_measure(p, (i + side) % 2, i % 4, 1 + i, p, 2'(draw(side, 4))));
      intend_random(side, 1 + i, 1);
    end
    push(side, instr_merge(OpMergeXx, 0, 1, 0, 20, 1, PauliZ));
    push(side, instr_split(0, 1, 0, 21, 0, PauliX));
    intend_random(side, 20, merge_rounds(side, 0, 1));
    intend_random(side, 21, 1);
  end
  run_blocks();
  fork
    settle(0, 60);
    settle(1, 60);
  join
  for (int side = 0; side < NumBlocks; side++) check_measure_rounds(side);
endtask

//--------------------------------------------------------------------------
// Rotations swap the frame
//--------------------------------------------------------------------------

// Byproduct X from a merge, then H, a Pauli conditional, S, H again and a
// Pauli conditional that is not taken
task automatic test_rotate_frame();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    int a, b;
    a = 2 * side;
    b = a + 1;
    push(side, instr_merge(OpMergeZz, a, b, side, 1, a, PauliX));
    push(side, instr_split(a, b, side, 2, a, PauliZ));
    intend(side, 1, 1'b1, draw(side, 3), 1'b0, 1'b0, 1 + draw(side, 3), merge_rounds(side, a, b));
    intend(side, 2, 1'b1, draw(side, 3), 1'b1, 1'b0, 1 + draw(side, 3), 1);
    push(side, instr_rotate(a));
    push(side, instr_cond_pauli(a, 1, 0, CondIf1, PauliY, 1));
    push(side, instr_cond_gate(a, 0, 0, CondAlways, GateS, 2));
    push(side, instr_rotate(a));
    push(side, instr_cond_pauli(a, 2, 0, CondIf0, PauliX, 3));
    push(side, instr_rotate(b));
  end
  run_blocks();
  fork
    settle(0, 60);
    settle(1, 60);
  join
  for (int side = 0; side < NumBlocks; side++) begin
    logic [31:0] data;
    logic [ 3:0] expected;
    expected = xform_times(xform_times(xform_times(XformIdentity, XformH), XformS), XformH);
    read_reg(side, RegXform, data);
    if (data[8*side+:4] !== expected || data[8*side+4+:4] !== XformH)
      fail($sformatf(
           "block %0d: XFORM %08h, patches %0d and %0d should hold %b and %b",
           side,
           data,
           2 * side,
           2 * side + 1,
           expected,
           XformH
           ));
  end
endtask

//--------------------------------------------------------------------------
// Pauli conditionals on one and two outcomes
//--------------------------------------------------------------------------

task automatic pauli_conds_side(input int side);
  for (int i = 0; i < 4; i++) begin
    push(side, instr_measure(2 + i, i % 2, i, 1 + i, 2 + i, 2'(draw(side, 4))));
    intend_random(side, 1 + i, 1);
  end

  // Pushed before the outcomes are known, one across a rotation
  push(side, instr_cond_pauli(6, 1, 0, CondIf1, PauliX, 1));
  push(side, instr_rotate(6));
  push(side, instr_cond_pauli(6, 1, 2, CondXor1, PauliZ, 2));
  push(side, instr_cond_pauli(7, 3, 4, CondAnd, PauliY, 3));
  push(side, instr_cond_pauli(7, 2, 3, CondOr, PauliX, 4));
  push(side, instr_cond_pauli(7, 1, 4, CondXor0, PauliZ, 5));
  push(side, instr_cond_pauli(6, 4, 0, CondIf0, PauliY, 6));
  while (model[side].operations_open() > 0 || model[side].queued_instructions() > 0) @(posedge clk);
  check_state(side);

  // Pushed after the outcomes are known
  push(side, instr_cond_pauli(6, 1, 3, CondXor1, PauliX, 7));
  push(side, instr_rotate(7));
  push(side, instr_cond_pauli(7, 2, 4, CondAnd, PauliZ, 8));
  push(side, instr_cond_pauli(7, 3, 0, CondAlways, PauliY, 9));
  settle(side, 40);
endtask

task automatic test_pauli_conds();
  prepare_blocks(0);
  run_blocks();
  fork
    pauli_conds_side(0);
    pauli_conds_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Non-Pauli conditionals on two outcomes
//--------------------------------------------------------------------------

task automatic two_id_side(input int side);
  push(side, instr_merge(OpMergeZz, 0, 1, 0, 1, 0, PauliX));
  push(side, instr_split(0, 1, 0, 2, 1, PauliZ));
  push(side, instr_measure(2, 0, 1, 3, 2, PauliX));
  push(side, instr_measure(3, 1, 2, 4, 3, PauliZ));
  intend_random(side, 1, merge_rounds(side, 0, 1));
  intend_random(side, 2, 1);
  intend_random(side, 3, 1);
  intend_random(side, 4, 1);
  for (int condition = CondXor1; condition <= CondOr; condition++) begin
    push(side, instr_cond_gate(
         4 + condition - CondXor1, 1, 3, condition, 3 + condition, 16 + condition));
    push(side, instr_cond_gate(4 + condition - CondXor1, 2, 4, condition, GateS, 32 + condition));
  end
  while (model[side].operations_open() > 0 || model[side].queued_instructions() > 0) @(posedge clk);
  for (int condition = CondXor1; condition <= CondOr; condition++)
    push(side, instr_cond_gate(4 + condition - CondXor1, 1, 4, condition, GateSdg, 48 + condition));
  settle(side, 40);
endtask

task automatic test_two_id_conds();
  prepare_blocks(25);
  run_blocks();
  fork
    two_id_side(0);
    two_id_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Idle instructions
//--------------------------------------------------------------------------

task automatic test_idle_counts();
  int counts[3] = '{1, 2, 5};
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++)
    foreach (counts[i]) begin
      push(side, instr_idle(4 + side, counts[i]));
      push(side, instr_rotate(4 + side));
    end
  run_blocks();
  fork
    settle(0, 40);
    settle(1, 40);
  join

  // Each rotation starts after its idle count, counted from the last one
  for (int side = 0; side < NumBlocks; side++) begin
    int previous_end, rotation, expected_start;
    previous_end = model[side].start_round;
    rotation = 0;
    for (int i = 0; i < mask_frame_count(side) && rotation < 3; i++) begin
      int round;
      round = int'(mask_frame_beat(side, i, 0) [15:0]);
      if (action_in(side, i, 4 + side) != ActRotate) continue;
      if (i > 0 && action_in(side, i - 1, 4 + side) == ActRotate) continue;
      expected_start = previous_end + counts[rotation] + 1;
      $display("%s: block %0d rotation %0d starts in round %0d after %0d idle rounds", test_name,
               side, rotation, round, counts[rotation]);
      if (round != expected_start)
        fail($sformatf(
             "block %0d: rotation %0d starts in round %0d, expected %0d",
             side,
             rotation,
             round,
             expected_start
             ));
      previous_end = round + LayoutDistance[4+side] - 1;
      rotation++;
    end
    if (rotation != 3) fail($sformatf("block %0d: %0d rotations seen, expected 3", side, rotation));
  end
endtask

//--------------------------------------------------------------------------
// Decoder corrections for the merge arrive after its split
//--------------------------------------------------------------------------

task automatic test_correction_after_split();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    int a, b;
    a = 2 * side;
    b = a + 1;
    push(side, instr_merge(OpMergeZz, a, b, side, 1, b, PauliX));
    push(side, instr_split(a, b, side, 2, a, PauliZ));
    push(side, instr_cond_gate(a, 1, 0, CondIf1, GateS, 9));
    intend(side, 1, 1'b1, 1 + draw(side, 2), 1'(draw(side, 2)), 1'(draw(side, 2)), 3, merge_rounds(
           side, a, b), 3);
    intend_random(side, 2, 1);
  end
  run_blocks();
  fork
    settle(0, 60);
    settle(1, 60);
  join
  for (int side = 0; side < NumBlocks; side++) begin
    longint merge_final, split_final;
    int split_round;
    merge_final = -1;
    split_final = -1;
    for (int i = 0; i < record_count(side); i++)
    if (record_sent(side, i) [8]) begin
      if (record_sent(side, i) [7:0] == 1) merge_final = record_cycle(side, i);
      if (record_sent(side, i) [7:0] == 2) split_final = record_cycle(side, i);
    end
    split_round = first_round_with(side, 2 * side, ActSplit);
    $display("%s: block %0d split in round %0d, split final in cycle %0d, merge final in cycle %0d",
             test_name, side, split_round, split_final, merge_final);
    if (merge_final < model[side].phase0_cycle
        + longint'(split_round + 1 - model[side].start_round) * RoundCycles)
      fail($sformatf("block %0d: the merge's final record came before the split ended", side));
    expect_issues(side, 9, 1);
  end
endtask

//--------------------------------------------------------------------------
// Records of several operations interleaved
//--------------------------------------------------------------------------

task automatic test_records_interleaved();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    shuffle_records[side] = 1'b1;
    for (int pass = 0; pass < 3; pass++)
    for (int i = 0; i < 4; i++) begin
      int id;
      id = 1 + 4 * pass + i;
      push(side, instr_measure(2 + i, i % 2, i, id, 2 + i, 2'(draw(side, 4))));
      intend(side, id, 1'(draw(side, 2)), draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)),
             3 + draw(side, 3), 1, draw(side, 3));
    end
    push(side, instr_merge(OpMergeXx, 0, 1, 0, 20, 0, PauliZ));
    push(side, instr_split(0, 1, 0, 21, 1, PauliX));
    intend(side, 20, 1'(draw(side, 2)), 2, 1'b1, 1'b1, 5, merge_rounds(side, 0, 1));
    intend_random(side, 21, 1);
  end
  run_blocks();
  fork
    settle(0, 80);
    settle(1, 80);
  join

  // At least one record sits between two records of another operation
  for (int side = 0; side < NumBlocks; side++) begin
    int interleaved;
    interleaved = 0;
    for (int i = 2; i < record_count(side); i++)
    if (record_sent(
            side, i
        ) [7:0] == record_sent(
            side, i - 2
        ) [7:0] && record_sent(
            side, i - 1
        ) [7:0] != record_sent(
            side, i
        ) [7:0])
      interleaved++;
    $display("%s: block %0d sent %0d records, %0d of them between two of another operation",
             test_name, side, record_count(side), interleaved);
    if (interleaved == 0) fail($sformatf("block %0d: the records never interleaved", side));
  end
endtask

//--------------------------------------------------------------------------
// Records the block must drop
//--------------------------------------------------------------------------

// A wrong session, an ID without an entry and a second final record. The
// early final record of ID 3 comes before its measure round has closed, so
// the second one finds the entry still open.
task automatic decoder_errors_side(input int side);
  longint index;
  logic [31:0] data;
  push(side, instr_merge(OpMergeZz, 0, 1, 0, 1, 0, PauliX));
  push(side, instr_split(0, 1, 0, 2, 1, PauliZ));
  intend_random(side, 1, merge_rounds(side, 0, 1));
  intend_random(side, 2, 1);
  wait_round(side, 2);
  wait_phase_window(side, 10, 20);
  queue_record(side, correction(1, 1'b1, 1'b1, 1'b1, 1'b1, session_of[side] ^ 1));
  queue_record(side, correction(77, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]));
  push(side, instr_measure(4, 0, 3, 3, 4, PauliX));
  wait_parity_round(side, 3, index);
  wait_round(side, index);
  wait_phase_window(side, 10, 20);
  queue_record(side, correction(3, 1'b1, 1'b0, 1'b1, 1'b0, session_of[side]));
  wait_cycles(2);
  queue_record(side, correction(3, 1'b1, 1'b1, 1'b0, 1'b1, session_of[side]));
  settle(side, 40);
  read_reg(side, RegCntDecoderErr, data);
  $display("%s: block %0d counted %0d dropped records", test_name, side, data);
  if (data != 3) fail($sformatf("block %0d: CNT_DECODER_ERR is %0d, expected 3", side, data));
  read_reg(side, RegIrqStatus, data);
  if (!data[IrqDecoder]) fail($sformatf("block %0d: decoder cause not raised", side));
  read_reg(side, RegOutcome + 12'(4 * 3), data);
  if (data[1:0] != 2'b10)
    fail($sformatf("block %0d: ID 3 did not commit, OUTCOME %08h", side, data));
endtask

task automatic test_decoder_errors();
  prepare_blocks(0);
  run_blocks();
  fork
    decoder_errors_side(0);
    decoder_errors_side(1);
  join
endtask

//--------------------------------------------------------------------------
// A stalled decoder loses rounds
//--------------------------------------------------------------------------

task automatic lost_round_side(input int side);
  int lost_frames;
  model[side].allow_lost = 1'b1;
  push(side, instr_merge(OpMergeZz, 0, 1, 0, 1, 0, PauliX));
  push(side, instr_split(0, 1, 0, 2, 1, PauliZ));
  intend_random(side, 1, merge_rounds(side, 0, 1));
  intend_random(side, 2, 1);
  while (model[side].operations_open() > 0 || model[side].queued_instructions() > 0) @(posedge clk);

  // Hold ev_tready low for three rounds
  wait_phase_window(side, 20, 30);
  $display("%s: block %0d stalls the event stream in round %0d", test_name, side,
           model[side].round_number(model[side].round_index_of(cycle)));
  if (side == 0) dec_a.stall_events(1'b1);
  else dec_b.stall_events(1'b1);
  wait_cycles(3 * RoundCycles);
  if (side == 0) dec_a.stall_events(1'b0);
  else dec_b.stall_events(1'b0);

  // Operations after the stall commit as usual
  wait_cycles(4 * RoundCycles);
  push(side, instr_merge(OpMergeXx, 0, 1, 0, 3, 1, PauliZ));
  push(side, instr_split(0, 1, 0, 4, 0, PauliX));
  intend_random(side, 3, merge_rounds(side, 0, 1));
  intend_random(side, 4, 1);
  settle(side, 40);

  lost_frames = 0;
  for (int i = 0; i < event_frame_count(side); i++)
    if (event_header(side, i) [16]) begin
      lost_frames++;
      for (int b = 2; b < EventBeats; b++)
      if ((side == 0 ? dec_a.event_frames[i][b] : dec_b.event_frames[i][b]) != 0)
        fail($sformatf(
             "block %0d: lost round %0d carries events", side, event_header(side, i) [15:0]));
      if ((side == 0 ? dec_a.event_frames[i][1] : dec_b.event_frames[i][1]) == 0)
        fail($sformatf(
             "block %0d: lost round %0d has no erasures", side, event_header(side, i) [15:0]));
    end
  $display("%s: block %0d saw %0d lost rounds, the model %0d", test_name, side, lost_frames,
           model[side].rounds_lost);
  if (lost_frames == 0 || lost_frames != model[side].rounds_lost)
    fail($sformatf(
         "block %0d: %0d lost rounds in the event stream, %0d expected",
         side,
         lost_frames,
         model[side].rounds_lost
         ));
endtask

task automatic test_lost_round();
  prepare_blocks(0);
  run_blocks();
  fork
    lost_round_side(0);
    lost_round_side(1);
  join
endtask

//--------------------------------------------------------------------------
// A decoder stall longer than the queue of closed rounds
//--------------------------------------------------------------------------

// With the event stream held for twelve rounds, rounds that close while 8
// rounds still wait come out with every word erased and no parity bits
task automatic long_stall_side(input int side);
  int full_frames;
  model[side].allow_lost = 1'b1;
  push(side, instr_merge(OpMergeZz, 0, 1, 0, 1, 0, PauliX));
  push(side, instr_split(0, 1, 0, 2, 1, PauliZ));
  intend_random(side, 1, merge_rounds(side, 0, 1));
  intend_random(side, 2, 1);
  while (model[side].operations_open() > 0 || model[side].queued_instructions() > 0) @(posedge clk);
  wait_phase_window(side, 20, 30);
  if (side == 0) dec_a.stall_events(1'b1);
  else dec_b.stall_events(1'b1);
  wait_cycles(12 * RoundCycles);
  if (side == 0) dec_a.stall_events(1'b0);
  else dec_b.stall_events(1'b0);
  wait_cycles(4 * RoundCycles);
  push(side, instr_merge(OpMergeXx, 0, 1, 0, 3, 1, PauliZ));
  push(side, instr_split(0, 1, 0, 4, 0, PauliX));
  intend_random(side, 3, merge_rounds(side, 0, 1));
  intend_random(side, 4, 1);
  settle(side, 40);
  full_frames = 0;
  for (int i = 0; i < event_frame_count(side); i++)
    if ((side == 0 ? dec_a.event_frames[i][1] : dec_b.event_frames[i][1]) == '1) full_frames++;
  $display("%s: block %0d saw %0d lost rounds, %0d of them with every word erased", test_name,
           side, model[side].rounds_lost, full_frames);
  if (full_frames == 0)
    fail($sformatf("block %0d: no round came out with every word erased", side));
endtask

task automatic test_long_stall();
  prepare_blocks(0);
  run_blocks();
  fork
    long_stall_side(0);
    long_stall_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Readout beats that the block must drop or count
//--------------------------------------------------------------------------

// In the readout window of round m: word 0 from lanes 0 and 2 in one cycle
// (lane 0 wins), word 0 again (duplicate), a wrong tag, a tag of the round
// before m (late), and word 14, which no mask holds but which still counts.
task automatic readout_beats_side(input int side);
  longint m, window;
  int tag;
  logic [31:0] data;
  m = 4;
  hooks[side][m] = '{skip: 64'h1, late: '0, at_edge: '0, late_phase: 0};
  wait_round(side, m + 1);
  window = model[side].phase0_cycle + (m + 1) * RoundCycles;
  tag = model[side].round_number(m) & 255;
  queue_beat_at(side, 0, readout_beat(tag, 0, 16'hA5A5), window + 30);
  queue_beat_at(side, 2, readout_beat(tag, 0, 16'h5A5A), window + 30);
  queue_beat_at(side, 3, readout_beat((tag + 7) & 255, 1, 16'h1111), window + 31);
  queue_beat_at(side, 1, readout_beat(tag, 0, 16'hFFFF), window + 32);
  queue_beat_at(side, 3, readout_beat((tag + 255) & 255, 1, 16'h2222), window + 33);
  queue_beat_at(side, 2, readout_beat(tag, 14, 16'h0F0F), window + 34);
  wait_lanes(side);
  settle(side, 20);
  read_reg(side, RegCntBeatDup, data);
  if (data != 2) fail($sformatf("block %0d: CNT_BEAT_DUP is %0d, expected 2", side, data));
  read_reg(side, RegCntBeatTag, data);
  if (data != 1) fail($sformatf("block %0d: CNT_BEAT_TAG is %0d, expected 1", side, data));
  read_reg(side, RegCntBeatLate, data);
  if (data != 1) fail($sformatf("block %0d: CNT_BEAT_LATE is %0d, expected 1", side, data));
endtask

task automatic test_readout_beats();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    push(side, instr_merge(OpMergeZz, 0, 1, 0, 1, 0, PauliX));
    push(side, instr_split(0, 1, 0, 2, 1, PauliZ));
    intend_random(side, 1, merge_rounds(side, 0, 1));
    intend_random(side, 2, 1);
  end
  run_blocks();
  fork
    readout_beats_side(0);
    readout_beats_side(1);
  join
endtask

//--------------------------------------------------------------------------
// A late mask frame, then one so late that the next is skipped
//--------------------------------------------------------------------------

task automatic stall_mask_for(input int side, input int cycles);
  if (side == 0) seq_a.stall_mask(1'b1);
  else seq_b.stall_mask(1'b1);
  wait_cycles(cycles);
  if (side == 0) seq_a.stall_mask(1'b0);
  else seq_b.stall_mask(1'b0);
endtask

task automatic mask_late_side(input int side);
  longint k;
  logic [31:0] data;
  model[side].allow_late = 1'b1;
  model[side].allow_lost = 1'b1;

  // Late: the frame of round k+1 finishes after phase 47 of round k
  k = 4;
  wait_round(side, k);
  stall_mask_for(side, 40);
  wait_round(side, k + 2);
  if (mask_frame_of(side, model[side].round_number(k + 1)) < 0)
    fail($sformatf(
         "block %0d: the late frame of round %0d never came", side, model[side].round_number(k + 1)
         ));

  // Skipped: the frame of round k+1 is still open at phase 1 of round k+1
  k = 8;
  wait_round(side, k);
  stall_mask_for(side, 62);
  settle(side, 20);
  if (mask_frame_of(side, model[side].round_number(k + 2)) >= 0)
    fail($sformatf(
         "block %0d: the frame of round %0d came although it should be skipped",
         side,
         model[side].round_number(
             k + 2
         )
         ));
  read_reg(side, RegCntMaskLate, data);
  $display("%s: block %0d counted %0d late mask frames, %0d lost rounds", test_name, side, data,
           model[side].rounds_lost);
  if (data != 3) fail($sformatf("block %0d: CNT_MASK_LATE is %0d, expected 3", side, data));
  read_reg(side, RegCntRoundLost, data);
  if (data != 1) fail($sformatf("block %0d: CNT_ROUND_LOST is %0d, expected 1", side, data));
endtask

task automatic test_mask_late();
  prepare_blocks(0);
  run_blocks();
  fork
    mask_late_side(0);
    mask_late_side(1);
  join
endtask

//--------------------------------------------------------------------------
// A misplaced sync pulse and a silent timebase
//--------------------------------------------------------------------------

task automatic test_sync_pulse();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) push_merge_passes(side, OpMergeXx);
  run_blocks();
  wait_round(0, 3);
  timebase.pulse_at_phase(20);
  wait_round(0, 5);
  timebase.enable(1'b0);
  wait_round(0, 9);
  timebase.enable(1'b1);
  fork
    settle(0, 60);
    settle(1, 60);
  join
  for (int side = 0; side < NumBlocks; side++) begin
    logic [31:0] data;
    read_reg(side, RegCntSyncErr, data);
    if (data != 1) fail($sformatf("block %0d: CNT_SYNC_ERR is %0d, expected 1", side, data));
    read_reg(side, RegIrqStatus, data);
    if (!data[IrqSync]) fail($sformatf("block %0d: sync cause not raised", side));
  end
endtask

//--------------------------------------------------------------------------
// Map swaps while running, with and without a conflict
//--------------------------------------------------------------------------

task automatic map_swap_side(input int side);
  logic [31:0] data;
  int a, b;
  a = 2 * side;
  b = a + 1;
  push(side, instr_merge(OpMergeZz, a, b, side, 1, a, PauliX));
  intend_random(side, 1, merge_rounds(side, a, b));
  wait_round(side, 3);

  // Move context 3, which no open operation references
  wait_phase_window(side, 10, 30);
  clear_map(side, seam_base(3), 32);
  set_map(side, seam_base(3) - 64, 16, 3);
  swap_map(side);
  wait_round(side, 5);
  read_reg(side, RegMapCtrl, data);
  if (data[0]) fail($sformatf("block %0d: swap still pending without a conflict", side));

  // Move the open context, which defers the swap until the split has closed
  wait_phase_window(side, 10, 30);
  clear_map(side, seam_base(side), 32);
  set_map(side, seam_base(side), 16, side);
  swap_map(side);
  wait_round(side, 8);
  read_reg(side, RegMapCtrl, data);
  if (data[1:0] != 2'b11)
    fail($sformatf("block %0d: MAP_CTRL %08h, expected a pending conflict", side, data));
  push(side, instr_split(a, b, side, 2, b, PauliZ));
  intend_random(side, 2, 1);
  push(side, instr_measure(a, 1, side, 3, a, PauliZ));
  intend_random(side, 3, 1);
  settle(side, 40);
  read_reg(side, RegMapCtrl, data);
  if (data[0]) fail($sformatf("block %0d: swap still pending after the split", side));
  read_reg(side, RegCntMapConflict, data);
  if (data != 1) fail($sformatf("block %0d: CNT_MAP_CONFLICT is %0d, expected 1", side, data));
endtask

task automatic test_map_swap();
  prepare_blocks(0);
  run_blocks();
  fork
    map_swap_side(0);
    map_swap_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Patch table changes while running
//--------------------------------------------------------------------------

// Patch 4 gets distance 6 before its rotation, and patch 5 is off for a few
// rounds with an idle instruction waiting for it
task automatic patch_table_side(input int side);
  wait_round(side, 2);
  wait_phase_window(side, 10, 30);
  set_patch(side, 4, 512, 96, 6, 1'b1);
  set_patch(side, 5, 640, 96, 3, 1'b0);
  push(side, instr_rotate(4));
  push(side, instr_idle(5, 2));
  push(side, instr_rotate(5));
  wait_round(side, 8);
  wait_phase_window(side, 10, 30);
  set_patch(side, 5, 640, 96, 3, 1'b1);
  settle(side, 40);
  if (last_round_with(side, 4, ActRotate) - first_round_with(side, 4, ActRotate) != 5)
    fail($sformatf(
         "block %0d: rotation of patch 4 ran rounds %0d to %0d, expected 6 rounds",
         side,
         first_round_with(
             side, 4, ActRotate
         ),
         last_round_with(
             side, 4, ActRotate
         )
         ));
  if (first_round_with(side, 5, ActOff) < 0)
    fail($sformatf("block %0d: patch 5 never showed as off", side));
  if (first_round_with(side, 5, ActRotate) < last_round_with(side, 5, ActOff))
    fail($sformatf("block %0d: patch 5 rotated while off", side));
endtask

task automatic test_patch_table();
  prepare_blocks(0);
  run_blocks();
  fork
    patch_table_side(0);
    patch_table_side(1);
  join
endtask

//--------------------------------------------------------------------------
// A Pauli conditional queued behind a held S conditional
//--------------------------------------------------------------------------

// The S conditional holds patch 4 until the measure of patch 2 commits, and
// the Pauli conditional behind it is pushed while it holds. In queue order
// the X is taken after S, so the frame of patch 4 ends as X with transform S.
task automatic pauli_after_gate_side(input int side);
  logic [31:0] data;
  push(side, instr_measure(2, 0, 0, 1, 2, PauliI));
  intend(side, 1, 1'b1, 0, 1'b0, 1'b0, 1, 1, 2);
  push(side, instr_cond_gate(4, 1, 0, CondIf1, GateS, 1));
  push(side, instr_cond_pauli(4, 0, 0, CondAlways, PauliX, 2));
  settle(side, 30);
  read_reg(side, RegFrame, data);
  $display("%s: block %0d FRAME %08h", test_name, side, data);
  if ({data[4], data[12]} != PauliX)
    fail($sformatf("block %0d: patch 4 frame is %0d, expected X", side, {data[4], data[12]}));
endtask

task automatic test_pauli_after_gate();
  prepare_blocks(0);
  run_blocks();
  fork
    pauli_after_gate_side(0);
    pauli_after_gate_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Two conditionals armed in one cycle leave oldest first
//--------------------------------------------------------------------------

// B (older, patch 7) and C (younger, patch 6) both wait behind the split of a
// long merge of patches 6 and 7, so they arm in the same cycle. C is pushed
// after X has left, so that it may take the conditional slot that X held.
task automatic cond_age_side(input int side);
  int first_b, first_c;
  set_patch(side, 6, 768, 96, 8, 1'b1);
  set_patch(side, 7, 896, 96, 8, 1'b1);
  push(side, instr_merge(OpMergeZz, 6, 7, 3, 1, 6, PauliX));
  push(side, instr_split(6, 7, 3, 2, 7, PauliZ));
  push(side, instr_measure(2, 0, 0, 10, 2, PauliX));
  intend_random(side, 1, 8);
  intend_random(side, 2, 1);
  intend_random(side, 10, 1);
  run_blocks_once();
  push(side, instr_cond_gate(0, 10, 0, CondIf1, 3, 1));
  push(side, instr_cond_gate(7, 0, 0, CondAlways, 4, 2));
  while (model[side].ops.exists(10) || model[side].conditionals_open() > 1) @(posedge clk);
  push(side, instr_cond_gate(6, 0, 0, CondAlways, 5, 3));
  settle(side, 40);
  first_b = -1;
  first_c = -1;
  for (int i = 0; i < issue_count(side); i++) begin
    if (issue_beat(side, i) [15:8] == 2 && first_b < 0) first_b = i;
    if (issue_beat(side, i) [15:8] == 3 && first_c < 0) first_c = i;
  end
  $display("%s: block %0d issued the older conditional as beat %0d and the younger as beat %0d",
           test_name, side, first_b, first_c);
  if (first_b < 0 || first_c < 0 || first_c < first_b)
    fail($sformatf("block %0d: the younger conditional left ahead of the older one", side));
endtask

bit blocks_running;

// Start both blocks once, from whichever side gets here first
task automatic run_blocks_once();
  if (!blocks_running) begin
    blocks_running = 1'b1;
    run_blocks();
  end
  while (!(model[0].started && model[1].started && cycle >= model[0].phase0_cycle)) @(posedge clk);
endtask

task automatic test_cond_age();
  prepare_blocks(0);
  fork
    cond_age_side(0);
    cond_age_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Issue latency counted from arming
//--------------------------------------------------------------------------

// A conditional that is decided at push waits behind a rotation and arms in
// phase 0 of the round after it. Its beat must be valid after edge 2 from
// there, which is phase 3.
task automatic arm_latency_side(input int side);
  for (int pass = 0; pass < 4; pass++) begin
    push(side, instr_rotate(0));
    push(side, instr_cond_gate(0, 0, 0, CondAlways, pass % 2 ? 6 : GateS, 16 + pass));
  end
  settle(side, 60);
  for (int pass = 0; pass < 4; pass++) begin
    longint valid, arming;
    int index, last_rotation;
    index = -1;
    for (int i = 0; i < issue_count(side); i++)
    if (issue_beat(side, i) [15:8] == 16 + pass) index = i;
    if (index < 0) begin
      fail($sformatf("block %0d: no issue with tag %0d", side, 16 + pass));
      continue;
    end
    valid = issue_valid_cycle(side, index);
    last_rotation = -1;
    for (int i = 0; i < mask_frame_count(side); i++) begin
      int round;
      round = int'(mask_frame_beat(side, i, 0) [15:0]);
      if (action_in(
              side, i, 0
          ) == ActRotate && model[side].phase0_cycle +
              longint'(round - model[side].start_round) * RoundCycles < valid)
        last_rotation = round;
    end
    arming = model[side].phase0_cycle
        + longint'(last_rotation + 1 - model[side].start_round) * RoundCycles;
    $display("%s: block %0d tag %0d armed in cycle %0d, phase 0 of round %0d, valid from cycle %0d",
             test_name, side, 16 + pass, arming, last_rotation + 1, valid);
    if (valid > arming + 3)
      fail($sformatf(
           "block %0d: tag %0d valid %0d cycles after arming, expected 3 at most",
           side,
           16 + pass,
           valid - arming
           ));
  end
endtask

task automatic test_arm_latency();
  prepare_blocks(0);
  run_blocks();
  fork
    arm_latency_side(0);
    arm_latency_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Non-Pauli conditionals back to back
//--------------------------------------------------------------------------

// Every patch in the list gets a queue of non-Pauli conditionals. The first
// ones arm at once and wait for a measure, so that its commit decides them
// together. Each later one arms in the cycle after the one ahead of it is
// released, by its issue transfer or by a not-taken decision.
task automatic back_to_back_side(input int side, input int patches[$], input int depth);
  int measure_id, issued, taken;
  measure_id = 5;
  push(side, instr_measure(2, 0, 0, measure_id, 2, PauliI));
  intend(side, measure_id, 1'b1, draw(side, 3), 1'b0, 1'b0, 1 + draw(side, 2), 1);
  taken = 0;
  for (int i = 0; i < depth; i++)
    foreach (patches[j]) begin
      int condition;
      // Mostly taken, with a not-taken one now and then
      condition = draw(side, 4) == 0 ? CondIf0 : (draw(side, 2) ? CondIf1 : CondAlways);
      if (condition != CondIf0) taken++;
      push(side, instr_cond_gate(
           patches[j], measure_id, 0, condition, 3 + draw(side, 13), 16 * j + i));
    end
  run_blocks_once();
  settle(side, 40);
  issued = issue_count(side);
  $display("%s: block %0d issued %0d of %0d conditionals on %0d patches", test_name, side, issued,
           depth * patches.size(), patches.size());
  if (issued != taken)
    fail($sformatf("block %0d: %0d conditionals issued, expected %0d", side, issued, taken));

  // Gaps behind a transfer on the same patch, for the log
  for (int i = 1; i < issue_count(side); i++)
    for (int k = i - 1; k >= 0; k--)
      if (issue_beat(side, k) [2:0] == issue_beat(side, i) [2:0]) begin
        longint taken_at;
        taken_at = side == 0 ? seq_a.issue_cycle[k] : seq_b.issue_cycle[k];
        $display("%s: block %0d patch %0d tag %0d valid %0d cycles after the transfer ahead of it",
                 test_name, side, issue_beat(side, i) [2:0], issue_beat(side, i) [15:8],
                 issue_valid_cycle(side, i) - taken_at);
        break;
      end
endtask

// At most 16 conditionals are pending, so several patches get 3 each
task automatic test_cond_back_to_back(input int patch_count, input int issue_pressure);
  int patches[$];
  int choices[5] = '{0, 1, 4, 5, 6};
  prepare_blocks(0);
  for (int i = 0; i < patch_count; i++) patches.push_back(choices[i]);
  seq_a.set_issue_backpressure(issue_pressure);
  seq_b.set_issue_backpressure(issue_pressure);
  fork
    back_to_back_side(0, patches, patch_count > 1 ? 3 : 5);
    back_to_back_side(1, patches, patch_count > 1 ? 3 : 5);
  join
endtask

//--------------------------------------------------------------------------
// Random rounds with every slot expected
//--------------------------------------------------------------------------

// Every patch covers 128 slots, so all 64 words are expected in every round,
// and context c owns the 32 slots around the border of patches 2c and 2c+1.
task automatic full_layout(input int side);
  for (int p = 0; p < NumPatches; p++) set_patch(side, p, 128 * p, 128, 3 + draw(side, 4), 1'b1);
  for (int c = 0; c < NumContexts; c++) set_map(side, 256 * c + 112, 32, c);
  swap_map(side);
endtask

int random_rounds;
int next_id[NumBlocks];
int missed_boundaries[NumBlocks];

// An ID is free once its last commit was read back from the log
function automatic int free_id(int side);
  for (int tries = 0; tries < NumIds; tries++) begin
    int id;
    id = 1 + (next_id[side] + tries) % (NumIds - 1);
    if (model[side].otab_in_flight[id]) continue;
    if (intents[side][id].valid && !intents[side][id].committed) continue;
    next_id[side] = id;
    return id;
  end
  return -1;
endfunction

// An ID whose operation has started or committed, so that waiting on it
// cannot hold the patch that the operation itself needs
function automatic int started_id(int side);
  int candidates[$];
  for (int id = 1; id < NumIds; id++)
  if (intents[side][id].valid && (model[side].ops.exists(
          id
      ) || (model[side].otab_committed[id] && !model[side].otab_in_flight[id])))
    candidates.push_back(id);
  if (candidates.size() == 0) return -1;
  return candidates[draw(side, candidates.size())];
endfunction

bit random_gates = 1'b1;

// DEADLINE of the random tests, drawn when 0
int random_deadline = 0;

task automatic push_random(input int side);
  int choice, p, q, id, id0, id1;
  choice = draw(side, 100);
  p = draw(side, NumPatches);
  q = (p + 1 + draw(side, NumPatches - 1)) % NumPatches;
  if (choice < 35) begin
    int ctx, merge_id, split_id;
    merge_id = free_id(side);
    if (merge_id < 0) return;
    intents[side][merge_id].valid = 1'b0;
    next_id[side]++;
    split_id = free_id(side);
    if (split_id < 0) return;
    ctx = draw(side, NumContexts);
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
    next_id[side]++;
  end else if (choice < 55) begin
    push(side, instr_rotate(p));
  end else if (choice < 70) begin
    push(side, instr_idle(p, 1 + draw(side, 3)));
  end else begin
    int condition;
    id0 = started_id(side);
    id1 = started_id(side);
    if (id0 < 0 || id1 < 0 || model[side].pending_conditionals() >= 12) return;
    condition = draw(side, 7);
    if (choice < 88 && random_gates)
      push(side, instr_cond_gate(p, id0, id1, condition, 1 + draw(side, 15), draw(side, 256)));
    else push(side, instr_cond_pauli(p, id0, id1, condition, 2'(draw(side, 4)), draw(side, 256)));
  end
endtask

task automatic random_side(input int side);
  round_plan_t plan;
  longint start, last_report;
  start = model[side].round_index_of(cycle);
  last_report = start;
  for (longint k = start; k < start + random_rounds; k++) begin
    wait_round(side, k);
    wait_phase_window(side, 8, 20);

    // Every word is expected
    model[side].plan_of(k, plan);
    if (k > 0 && plan.planned && plan.expected != '1)
      fail($sformatf(
           "block %0d: round %0d expects %0d words, not all 64",
           side,
           model[side].round_number(
               k
           ),
           $countones(
               plan.expected
           )
           ));

    if (model[side].queued_instructions() < 16) begin
      push_random(side);
      if (draw(side, 2)) push_random(side);
    end
    if (k % 2 == 0) drain_log(side);
    if (k % 16 == 0) begin
      logic [31:0] data;
      read_reg(side, RegFrame, data);
      read_reg(side, RegXform, data);
    end
    if (k - last_report >= 500) begin
      $display("%s: block %0d at round %0d, %0d commits", test_name, side, k - start,
               model[side].total_commits);
      last_report = k;
    end
  end
  settle(side, 300);
  missed_boundaries[side] = model[side].masks_late + model[side].masks_skipped
      + model[side].rounds_lost;
  $display("%s: block %0d ran %0d rounds with %0d commits and %0d missed round boundaries",
           test_name, side, random_rounds, model[side].total_commits, missed_boundaries[side]);
endtask

task automatic test_random(input int default_rounds);
  if (!$value$plusargs("rounds=%d", random_rounds)) random_rounds = default_rounds;
  max_cycles = longint'(random_rounds + 400) * RoundCycles + 2000;
  for (int side = 0; side < NumBlocks; side++) begin
    int start_round, deadline;
    start_round = draw(side, 65536);
    deadline = 40 + draw(side, 13);
    if (random_deadline > 0) deadline = random_deadline;
    configure(side, start_round, deadline, draw(side, 256));
    full_layout(side);
    set_pressure(side, 25);
    shuffle_records[side] = 1'b1;
    next_id[side] = draw(side, NumIds);
  end
  run_blocks();
  fork
    random_side(0);
    random_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Dispatcher
//--------------------------------------------------------------------------

// Dispatch
`LSC_TEST("merge_zz", test_merge(OpMergeZz, 0);)
`LSC_TEST("merge_xx", test_merge(OpMergeXx, 0);)
`LSC_TEST("merge_zz_pressure", test_merge(OpMergeZz, 25);)
`LSC_TEST("merge_xx_pressure", test_merge(OpMergeXx, 25);)
`LSC_TEST("seam_after_split", test_seam_after_split();)
`LSC_TEST("grant_limits", test_grant_limits();)
`LSC_TEST("deadline_edge", test_deadline_edge();)
`LSC_TEST("round_wrap", test_round_wrap();)
`LSC_TEST("split_holds", test_split_holds();)
`LSC_TEST("issue_latency", test_issue_latency();)
`LSC_TEST("random_rounds", test_random(2000);)
`LSC_TEST("random_pauli", begin random_gates = 1'b0; test_random(2000); end)
`LSC_TEST("cond_age", test_cond_age();)
`LSC_TEST("arm_latency", test_arm_latency();)
`LSC_TEST("cond_back_to_back", test_cond_back_to_back(1, 0);)
`LSC_TEST("cond_back_to_back_multi", test_cond_back_to_back(5, 0);)
`LSC_TEST("cond_back_to_back_pressure", test_cond_back_to_back(5, 50);)
`LSC_TEST("measure", test_measure();)
`LSC_TEST("rotate_frame", test_rotate_frame();)
`LSC_TEST("pauli_conds", test_pauli_conds();)
`LSC_TEST("two_id_conds", test_two_id_conds();)
`LSC_TEST("idle_counts", test_idle_counts();)
`LSC_TEST("correction_after_split", test_correction_after_split();)
`LSC_TEST("records_interleaved", test_records_interleaved();)
`LSC_TEST("decoder_errors", test_decoder_errors();)
`LSC_TEST("lost_round", test_lost_round();)
`LSC_TEST("readout_beats", test_readout_beats();)
`LSC_TEST("mask_late", test_mask_late();)
`LSC_TEST("sync_pulse", test_sync_pulse();)
`LSC_TEST("map_swap", test_map_swap();)
`LSC_TEST("patch_table", test_patch_table();)
`LSC_TEST("pauli_after_gate", test_pauli_after_gate();)
`LSC_TEST("long_stall", test_long_stall();)
