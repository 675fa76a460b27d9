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
// Dispatcher
//--------------------------------------------------------------------------

task automatic run_flow_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "merge_zz": test_merge(OpMergeZz, 0);
    "merge_xx": test_merge(OpMergeXx, 0);
    "merge_zz_pressure": test_merge(OpMergeZz, 25);
    "merge_xx_pressure": test_merge(OpMergeXx, 25);
    "seam_after_split": test_seam_after_split();
    "grant_limits": test_grant_limits();
    "deadline_edge": test_deadline_edge();
    "round_wrap": test_round_wrap();
    "split_holds": test_split_holds();
    "issue_latency": test_issue_latency();
    default: found = 1'b0;
  endcase
endtask
