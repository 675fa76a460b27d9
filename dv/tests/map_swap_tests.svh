// Map swap tests

//--------------------------------------------------------------------------
// Swap retried at the phase 0 after a context's last parity closes
//--------------------------------------------------------------------------

// A measure on context 3 runs in round index q. In phase 11 of q the entry
// of slot 2 changes, a swap is requested and a merge on context 3 is pushed.
// The swap meets a conflict at phase 0 of q+1, because the measure's parity
// closes in phase D+3 of q+1. It must be made at phase 0 of q+2, before the
// merge takes context 3 there, so the merge's first round q+3 uses the new
// map. At DEADLINE 60 the parity closes at the edge that ends phase 63.
localparam int SwapRound = 4;
localparam int SwapSlot = 2;
localparam int SwapContext = 3;
localparam int SwapMeasureId = 5;
localparam int SwapMergeId = 6;
localparam int SwapSplitId = 7;

// Patch p holds the 64 slots from 128p + 64 and context c the 16 slots from
// 256c + 32, so slot 2 belongs to no patch.
function automatic int swap_context_base(int ctx);
  return 256 * ctx + 32;
endfunction

task automatic swap_layout(input int side, input bit slot_mapped);
  for (int p = 0; p < NumPatches; p++) set_patch(side, p, 128 * p + 64, 64, 3, 1'b1);
  for (int c = 0; c < NumContexts; c++) set_map(side, swap_context_base(c), 16, c);
  if (slot_mapped) set_map(side, SwapSlot, 1, SwapContext);
  swap_map(side);
endtask

// Read MAP_CTRL with its access phase in a given cycle, or at once for -1
task automatic expect_map_ctrl(input int side, input longint access_cycle,
                               input logic [1:0] expected, input string when);
  logic [31:0] data;
  do @(negedge clk); while (access_cycle >= 0 && cycle < access_cycle - 2);
  if (access_cycle >= 0 && cycle != access_cycle - 2)
    fail($sformatf("block %0d: MAP_CTRL read %s came too late", side, when));
  access_cycle = cycle + 2;
  read_reg(side, RegMapCtrl, data);
  $display("%s: block %0d: MAP_CTRL reads %0d in phase %0d of round index %0d", test_name, side,
           data, model[side].phase_of(access_cycle), model[side].round_index_of(access_cycle));
  if (data !== {30'h0, expected})
    fail($sformatf("block %0d: MAP_CTRL reads %08h %s, expected %0d", side, data, when, expected));
endtask

task automatic expect_map_conflicts(input int side, input int expected, input string when);
  logic [31:0] data;
  read_reg(side, RegCntMapConflict, data);
  if (data !== 32'(expected))
    fail($sformatf("block %0d: CNT_MAP_CONFLICT is %0d %s, expected %0d", side, data, when, expected
         ));
  read_reg(side, RegIrqStatus, data);
  if (data[IrqMapConflict] !== 1'b1)
    fail($sformatf("block %0d: map conflict cause not raised %s", side, when));
endtask

// Slot 2 and the context's own entries in the mask of a round index
task automatic expect_swap_slots(input int side, input longint index, input bit slot_in,
                                 input bit context_in, input string when);
  int frame;
  logic [NumSlots-1:0] slots, entries;
  frame = mask_frame_of(side, model[side].round_number(index));
  if (frame < 0) begin
    fail($sformatf("block %0d: no mask frame of round index %0d", side, index));
    return;
  end
  slots   = mask_slots(side, frame);
  entries = slot_range(swap_context_base(SwapContext), 16);
  if (slots[SwapSlot] !== slot_in)
    fail($sformatf(
         "block %0d: slot %0d is %0d in the mask of round index %0d %s, expected %0d",
         side,
         SwapSlot,
         slots[SwapSlot],
         index,
         when,
         slot_in
         ));
  if ((slots & entries) !== (context_in ? entries : '0))
    fail($sformatf(
         "block %0d: context %0d entries %s the mask of round index %0d %s",
         side,
         SwapContext,
         context_in ? "missing from" : "in",
         index,
         when
         ));
endtask

task automatic swap_close_side(input int side, input bit remove);
  longint q;
  q = SwapRound;

  // Push the measure for round q
  wait_round(side, q - 2);
  push(side, instr_measure(3, 0, SwapContext, SwapMeasureId, 3, PauliX));
  intend_random(side, SwapMeasureId, 1);
  if (model[side].round_index_of(cycle) != q - 2)
    fail($sformatf("block %0d: the measure was not pushed in round index %0d", side, q - 2));

  // Change the map, request the swap and push the merge in round q
  wait_round(side, q);
  wait_phase_window(side, 11, 11);
  if (remove) clear_map(side, SwapSlot, 1);
  else set_map(side, SwapSlot, 1, SwapContext);
  swap_map(side);
  push(side, instr_merge(OpMergeZz, 0, 1, SwapContext, SwapMergeId, 0, PauliX));
  push(side, instr_split(0, 1, SwapContext, SwapSplitId, 1, PauliZ));
  intend_random(side, SwapMergeId, merge_rounds(side, 0, 1));
  intend_random(side, SwapSplitId, 1);
  if (model[side].round_index_of(cycle) != q || model[side].phase_of(cycle) > 48)
    fail($sformatf("block %0d: the writes of round index %0d ended late", side, q));
  $display("%s: block %0d: %s slot %0d, swap and merge in round %0d, DEADLINE %0d", test_name, side,
           remove ? "removed" : "added", SwapSlot, model[side].round_number(q), deadline_of[side]);

  // Check the conflict at phase 0 of q+1
  wait_round(side, q + 1);
  wait_phase_window(side, 10, 40);
  expect_map_ctrl(side, -1, 2'b11, "after the conflict at phase 0 of round index q+1");
  expect_map_conflicts(side, 1, "after the conflict at phase 0 of round index q+1");

  // Check the copy at phase 0 of q+2
  expect_map_ctrl(side, index_cycle(side, q + 2, 1), 2'b00, "in phase 1 of round index q+2");
  expect_map_conflicts(side, 1, "after the retry at phase 0 of round index q+2");

  // Check the actions and the masks of rounds q to q+3
  while (cycle < index_cycle(side, q + 3, 20)) @(posedge clk);
  expect_action(side, model[side].round_number(q), 3, ActMeasureZ);
  expect_action(side, model[side].round_number(q + 2), 0, ActIdle);
  expect_action(side, model[side].round_number(q + 3), 0, ActMergeZz);
  expect_action(side, model[side].round_number(q + 3), 1, ActMergeZz);
  expect_swap_slots(side, q, remove, 1'b1, "with the old map");
  expect_swap_slots(side, q + 2, 1'b0, 1'b0, "with no context 3 operation");
  expect_swap_slots(side, q + 3, !remove, 1'b1, "with the new map");

  // Let every operation commit
  settle(side, 40);
  expect_map_ctrl(side, -1, 2'b00, "at the end");
  expect_map_conflicts(side, 1, "at the end");
endtask

task automatic swap_close_test(input int deadline, input bit remove);
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, 200 + 1000 * side, deadline, 8'h3C + side);
    swap_layout(side, remove);
  end
  run_blocks();
  fork
    swap_close_side(0, remove);
    swap_close_side(1, remove);
  join
endtask

`LSC_TEST("map_swap_close_phase63", swap_close_test(60, 1'b0);)
`LSC_TEST("map_swap_close_phase63_removed", swap_close_test(60, 1'b1);)
`LSC_TEST("map_swap_close_phase62", swap_close_test(59, 1'b0);)
