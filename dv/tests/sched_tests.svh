// Scheduler tests at the round boundary

//--------------------------------------------------------------------------
// Patch table change while a late mask frame is open
//--------------------------------------------------------------------------

// In round index 4 the test pushes a rotation on patch 5, disables patch 5
// and enables patch 6, whose rotation has waited since the start. The mask
// sink is stalled from phase 50 of round index 3 and released so that the
// frame of round index 5 ends in phase 62 of round index 4 (dut_a) or in
// phase 4 of round index 5 (dut_b). On dut_a the new table takes effect at
// the next phase 0 and the decisions there use it. On dut_b the frame is
// still being sent at that phase 0, so the decisions there use the old table
// and the new one takes effect a round later. The swap variant requests a map
// swap instead, which waits for the same round on dut_b.
localparam int TableRound = 4;

task automatic stall_mask_set(input int side, input bit on);
  if (side == 0) seq_a.stall_mask(on);
  else seq_b.stall_mask(on);
endtask

function automatic longint frame_end_cycle(int side, int index);
  return side == 0 ? seq_a.mask_frame_end[index] : seq_b.mask_frame_end[index];
endfunction

function automatic longint index_cycle(int side, longint index, int phase);
  return model[side].phase0_cycle + index * RoundCycles + phase;
endfunction

task automatic expect_xform(input int side, input int patch, input logic [3:0] expected,
                            input string when);
  logic [31:0] data;
  read_reg(side, RegXform, data);
  if (data[4*patch+:4] !== expected)
    fail($sformatf(
         "block %0d: XFORM of patch %0d is %04b %s, expected %04b",
         side,
         patch,
         data[4*patch+:4],
         when,
         expected
         ));
endtask

task automatic late_table_side(input int side, input bit swap);
  int release_phase, frame, table_number, first_new;
  longint last_beat;
  logic [31:0] data;
  release_phase = side == 0 ? 46 : 52;
  model[side].allow_late = 1'b1;
  model[side].allow_lost = 1'b1;

  // Stall the sink once the frame of round index 4 is through
  while (cycle < index_cycle(side, TableRound - 1, 50)) @(posedge clk);
  stall_mask_set(side, 1'b1);

  // Rotation on patch 5 and the table change, or the map swap, in round index 4
  wait_round(side, TableRound);
  wait_phase_window(side, 8, 30);
  if (swap) begin
    clear_map(side, seam_base(3), 32);
    set_map(side, seam_base(3) - 64, 16, 3);
    swap_map(side);
  end else begin
    push(side, instr_rotate(5));
    set_patch(side, 5, 640, 96, 3, 1'b0);
    set_patch(side, 6, 768, 96, 3, 1'b1);
  end
  if (model[side].round_index_of(cycle) != TableRound || model[side].phase_of(cycle) > 45)
    fail($sformatf("block %0d: the writes ended outside phases 8 to 45", side));

  // Release so that the 17 beats end in the chosen cycle
  while (cycle < index_cycle(side, TableRound, release_phase) - 1) @(negedge clk);
  @(posedge clk);
  stall_mask_set(side, 1'b0);
  while (cycle < index_cycle(side, TableRound + 1, 10)) @(posedge clk);
  table_number = model[side].round_number(TableRound + 1);
  frame = mask_frame_of(side, table_number);
  last_beat = frame < 0 ? -1 : frame_end_cycle(side, frame);
  $display("%s: block %0d: frame of round %0d ended in phase %0d of round index %0d", test_name,
           side, table_number, model[side].phase_of(last_beat), model[side].round_index_of(
           last_beat));
  if (last_beat != index_cycle(side, TableRound, release_phase + MaskBeats - 1)) begin
    fail($sformatf("block %0d: the late frame did not end in the planned cycle", side));
    return;
  end

  // The swap is made at phase 0 of round index 5, or a round later on dut_b
  if (swap) begin
    while (cycle < index_cycle(side, TableRound + 1, 20)) @(posedge clk);
    read_reg(side, RegMapCtrl, data);
    if (data[0] !== (side == 1))
      fail($sformatf(
           "block %0d: MAP_CTRL.SWAP reads %0d in round index %0d, expected %0d",
           side,
           data[0],
           TableRound + 1,
           side == 1
           ));
    while (cycle < index_cycle(side, TableRound + 2, 20)) @(posedge clk);
    read_reg(side, RegMapCtrl, data);
    if (data[0] !== 1'b0)
      fail($sformatf(
           "block %0d: MAP_CTRL.SWAP still pending in round index %0d", side, TableRound + 2));
    settle(side, 30);
    return;
  end

  // What the decisions of round index 5 used
  wait_round(side, TableRound + 3);
  wait_phase_window(side, 20, 40);
  if (side == 0) begin
    expect_action(side, model[side].round_number(TableRound + 2), 5, ActOff);
    expect_action(side, model[side].round_number(TableRound + 2), 6, ActRotate);
    expect_xform(side, 5, XformIdentity, "after the new table disabled it");
    expect_xform(side, 6, XformH, "after the new table enabled it");
  end else begin
    if (mask_frame_of(side, model[side].round_number(TableRound + 2)) >= 0)
      fail($sformatf("block %0d: the frame after the late one was not skipped", side));
    expect_action(side, model[side].round_number(TableRound + 3), 5, ActOff);
    expect_action(side, model[side].round_number(TableRound + 3), 6, ActRotate);
    expect_xform(side, 5, XformH, "after the old table still enabled it");
    expect_xform(side, 6, XformH, "a round after the new table enabled it");
  end
  first_new = first_round_with(side, 6, ActRotate);
  $display("%s: block %0d: patch 6 rotates from round %0d, patch 5 from %0d", test_name, side,
           first_new, first_round_with(side, 5, ActRotate));

  // Enable patch 5 again so that every instruction runs
  set_patch(side, 5, 640, 96, 3, 1'b1);
  settle(side, 30);
endtask

task automatic test_late_frame(input bit swap);
  prepare_blocks(0);
  if (!swap)
    for (int side = 0; side < NumBlocks; side++) begin
      set_patch(side, 6, 768, 96, 3, 1'b0);
      push(side, instr_rotate(6));
    end
  run_blocks();
  fork
    late_table_side(0, swap);
    late_table_side(1, swap);
  join
endtask

//--------------------------------------------------------------------------
// Commit in the cycle in which a rotation of its target starts
//--------------------------------------------------------------------------

// A merge and its split both put X on patch a, and two rotations of patch a
// follow. The split's final record is held back and then accepted in phase
// 63, so that the split commits at the phase-0 edge that grants the second
// rotation. The commit's X is taken in the basis before that edge, where it
// reads as Z, and the rotation acts after it, so the frame of patch a ends as
// I with the transform back to the identity.
task automatic commit_at_rotation_side(input int side);
  int a, b, split_round, records;
  longint accept;
  logic [31:0] data;
  a = 2 * side;
  b = a + 1;
  wait_action(side, a, ActSplit, model[side].round_number(0), 30, split_round);
  if (split_round < 0) begin
    fail($sformatf("block %0d: the split never ran", side));
    return;
  end

  // Final record of the split accepted in phase 63 of the split round plus 2
  accept = cycle_at(side, split_round + 2, 63);
  while (cycle < accept - 1) @(negedge clk);
  @(posedge clk);
  records = record_count(side);
  queue_record(side, correction(2, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]));
  while (record_count(side) == records) @(posedge clk);
  $display("%s: block %0d: split in round %0d, its final record accepted in phase %0d of round %0d",
           test_name, side, split_round, model[side].phase_of(record_cycle(side, records)),
           number_at(side, record_cycle(side, records)));
  if (record_cycle(side, records) != accept)
    fail($sformatf("block %0d: the final record was not accepted in the planned cycle", side));
  settle(side, 30);
  if (action_rounds(side, a, ActRotate, split_round + 1, split_round + 6) != 6)
    fail($sformatf(
         "block %0d: patch %0d did not rotate in rounds %0d to %0d, so the second rotation did not start at the commit",
         side,
         a,
         split_round + 1,
         split_round + 6
         ));
  read_reg(side, RegFrame, data);
  if (data[a] !== 1'b0 || data[8+a] !== 1'b0)
    fail($sformatf(
         "block %0d: frame of patch %0d is X %0d Z %0d, expected I", side, a, data[a], data[8+a]));
  expect_xform(side, a, XformIdentity, "after two rotations");
endtask

task automatic test_commit_at_rotation();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    int a, b;
    a = 2 * side;
    b = a + 1;
    push(side, instr_merge(OpMergeZz, a, b, side, 1, a, PauliX));
    push(side, instr_split(a, b, side, 2, a, PauliX));
    push(side, instr_rotate(a));
    push(side, instr_rotate(a));
    intend(side, 1, 1'b1, 0, 1'b0, 1'b0, 1, merge_rounds(side, a, b));
    intend(side, 2, 1'b1, 0, 1'b0, 1'b0, 1, 1, 1000);
  end
  run_blocks();
  fork
    commit_at_rotation_side(0);
    commit_at_rotation_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Fields that an opcode does not list
//--------------------------------------------------------------------------

// Measures carry every role code in bits 38:37 and junk in patch B, link,
// tag and count, and a rotation and an idle count carry junk in every field
// between bit 56 and bit 16. Each must run as if those bits were 0, and
// every measure must commit.
task automatic test_ignored_fields();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    logic [63:0] word;
    for (int i = 0; i < 8; i++) begin
      int p;
      p = 2 + i % 4;
      word = instr_measure(p, (i + side) % 2, i % 4, 1 + i, p, 2'(draw(side, 4)));
      word[38:37] = 2'(i % 4);
      word[56:54] = 3'(7 - i);
      word[36:34] = 3'(i);
      word[15:0] = 16'(i);
      push(side, word);
      intend_random(side, 1 + i, 1);
    end
    word = instr_rotate(0);
    word[56:16] = {21'h1f_ffff, 20'hf_ffff};
    push(side, word);
    word = instr_idle(1, 2);
    word[56:16] = {21'h15_5555, 20'h5_5555};
    push(side, word);
  end
  run_blocks();
  fork
    settle(0, 60);
    settle(1, 60);
  join
  for (int side = 0; side < NumBlocks; side++) check_measure_rounds(side);
endtask

//--------------------------------------------------------------------------
// Random map swaps against contexts that close
//--------------------------------------------------------------------------

// Context c keeps the MAP word of slots seam_base(c) to seam_base(c) + 7, so
// that every parity round has a slot to realize its outcome in. Every other
// word is rewritten at random. Most rewrites land in the 32 free slots above
// each patch, where a context's entries show in the mask.
int swap_writes[NumBlocks];
int swaps_aimed[NumBlocks];
int deadline_writes[NumBlocks];

function automatic bit home_word(int word);
  for (int c = 0; c < NumContexts; c++) if (word == seam_base(c) / 8) return 1'b1;
  return 1'b0;
endfunction

// A context whose last active round is the one before this round, this round
// or the next, so that it frees at one of the next three phase-0 cycles
function automatic int closing_context(int side, longint k);
  int candidates[$];
  for (int c = 0; c < NumContexts; c++)
  if (!model[side].contexts[c].merge_open && model[side].contexts[c].active_to >= k - 1
        && model[side].contexts[c].active_to <= k + 1)
    candidates.push_back(c);
  if (candidates.size() == 0) return -1;
  return candidates[draw(side, candidates.size())];
endfunction

function automatic int map_swap_deadline(int side);
  int pick;
  pick = draw(side, 8);
  if (pick < 4) return 60;
  if (pick < 6) return 59;
  if (pick == 6) return 48;
  return 32;
endfunction

task automatic push_map_swap_program(input int side);
  int p, ctx, id;
  if (draw(side, 4) != 0) begin
    push_random(side);
    return;
  end

  // Measure on a random context
  id = free_id(side);
  if (id < 0) return;
  p   = draw(side, NumPatches);
  ctx = draw(side, NumContexts);
  push(side, instr_measure(p, draw(side, 2), ctx, id, p, 2'(draw(side, 4))));
  intend_random(side, id, 1);
  next_id[side]++;
endtask

task automatic rewrite_map(input int side, input longint k, output bit aimed_at_closing);
  int words, ctx, aimed;
  aimed = closing_context(side, k);
  words = 1 + draw(side, 3);
  for (int n = 0; n < words; n++) begin
    int word;

    // Pick a word, most often in a free gap above a patch
    do begin
      if (draw(side, 4) != 0) word = 16 * draw(side, NumPatches) + 12 + draw(side, 4);
      else word = draw(side, NumSlots / 8);
    end while (home_word(
        word
    ));

    // Point it at the closing context, at any context, or clear it
    ctx = aimed >= 0 && draw(side, 3) != 0 ? aimed : draw(side, NumContexts);
    if (draw(side, 5) == 0) clear_map(side, 8 * word, 8);
    else set_map(side, 8 * word, 8, ctx);
  end
  aimed_at_closing = aimed >= 0;
endtask

task automatic random_map_swap_side(input int side);
  longint start, last_report;
  logic [31:0] data;
  logic [1:0] expected;
  bit rewrite;
  start = model[side].round_index_of(cycle);
  last_report = start;
  for (longint k = start; k < start + random_rounds; k++) begin
    wait_round(side, k);
    wait_phase_window(side, 8, 20);

    // Program
    if (model[side].queued_instructions() < 16) begin
      push_map_swap_program(side);
      if (draw(side, 2)) push_map_swap_program(side);
    end

    // DEADLINE now and then, away from phases 63 and 0
    if (draw(side, 24) == 0) begin
      deadline_of[side] = map_swap_deadline(side);
      write_reg(side, RegDeadline, 32'(deadline_of[side]));
      deadline_writes[side]++;
    end

    // Map rewrite and swap at a random phase, done before phase 56
    rewrite = draw(side, 3) == 0 || closing_context(side, k) >= 0 && draw(side, 2) == 0;
    if (rewrite && model[side].phase_of(cycle) <= 40) begin
      int phase;
      bit aimed;
      phase = 20 + draw(side, 21);
      wait_phase_window(side, phase, 40);
      rewrite_map(side, k, aimed);
      if (draw(side, 6) != 0) begin
        swap_map(side);
        swap_writes[side]++;
        if (aimed) swaps_aimed[side]++;
      end
    end

    // MAP_CTRL and STATUS, compared by the model
    if (model[side].phase_of(cycle) <= 52) begin
      wait_phase_window(side, 44, 52);
      read_reg(side, RegMapCtrl, data);
      read_reg(side, RegStatus, data);
    end

    if (k % 2 == 0) drain_log(side);
    if (k - last_report >= 250) begin
      $display(
          "%s: block %0d at round %0d, %0d commits, %0d SWAP writes, %0d aimed at a closing context",
          test_name, side, k - start, model[side].total_commits, swap_writes[side],
          swaps_aimed[side]);
      last_report = k;
    end
  end
  settle(side, 300);

  // Every context is closed, so a pending swap is made at the next phase 0
  wait_cycles(2 * RoundCycles);
  wait_phase_window(side, 10, 40);
  expected = {model[side].swap_conflict && model[side].swap_pending, model[side].swap_pending};
  read_reg(side, RegMapCtrl, data);
  if (data[1:0] !== expected)
    fail($sformatf(
         "block %0d: MAP_CTRL reads %0d at the end, the model gives %0d", side, data[1:0], expected
         ));
  read_reg(side, RegCntMapConflict, data);
  if (data !== 32'(model[side].counters[CntMapConflict]))
    fail($sformatf(
         "block %0d: CNT_MAP_CONFLICT is %0d at the end, the model gives %0d",
         side,
         data,
         model[side].counters[CntMapConflict]
         ));
  $display(
      "%s: block %0d ran %0d rounds, %0d commits, %0d DEADLINE writes, %0d SWAP writes, %0d aimed at a closing context, %0d conflicts",
      test_name, side, random_rounds, model[side].total_commits, deadline_writes[side],
      swap_writes[side], swaps_aimed[side], model[side].counters[CntMapConflict]);
endtask

task automatic test_random_map_swap();
  if (!$value$plusargs("rounds=%d", random_rounds)) random_rounds = 1000;
  max_cycles = longint'(random_rounds + 400) * RoundCycles + 2000;
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, draw(side, 65536), 60, draw(side, 256));
    for (int p = 0; p < NumPatches; p++) set_patch(side, p, 128 * p, 96, 3 + draw(side, 3), 1'b1);
    for (int c = 0; c < NumContexts; c++) set_map(side, seam_base(c), 32, c);
    swap_map(side);
    set_pressure(side, 25);
    shuffle_records[side] = 1'b1;
    next_id[side] = draw(side, NumIds);
  end
  run_blocks();
  fork
    random_map_swap_side(0);
    random_map_swap_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Dispatcher
//--------------------------------------------------------------------------

// Dispatch
`LSC_TEST("late_frame_table", test_late_frame(1'b0);)
`LSC_TEST("late_frame_swap", test_late_frame(1'b1);)
`LSC_TEST("commit_at_rotation", test_commit_at_rotation();)
`LSC_TEST("ignored_fields", test_ignored_fields();)
`LSC_TEST("random_map_swap", test_random_map_swap();)
