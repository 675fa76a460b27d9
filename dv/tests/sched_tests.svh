// Scheduler tests at the round boundary

//--------------------------------------------------------------------------
// Patch table change while a late mask frame is open
//--------------------------------------------------------------------------

// In round index 4 the test pushes a rotation on patch 5, disables patch 5
// and enables patch 6, whose rotation has waited since the start. The mask
// sink is stalled from phase 50 of round index 3 and released so that the
// frame of round index 5 ends in phase 63 of round index 4 (dut_a) or in
// phase 4 of round index 5 (dut_b). On dut_a the new table takes effect at
// the next phase 0 and the decisions there use it. On dut_b the frame is
// still being sent at that phase 0, so the decisions there use the old table
// and the new one takes effect a round later.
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

task automatic late_table_side(input int side);
  int release_phase, frame, table_number, first_new;
  longint last_beat;
  release_phase = side == 0 ? 47 : 52;
  model[side].allow_late = 1'b1;
  model[side].allow_lost = 1'b1;

  // Stall the sink once the frame of round index 4 is through
  while (cycle < index_cycle(side, TableRound - 1, 50)) @(posedge clk);
  stall_mask_set(side, 1'b1);

  // Rotation on patch 5 and the table change, both in round index 4
  wait_round(side, TableRound);
  wait_phase_window(side, 8, 30);
  push(side, instr_rotate(5));
  set_patch(side, 5, 640, 96, 3, 1'b0);
  set_patch(side, 6, 768, 96, 3, 1'b1);
  if (model[side].round_index_of(cycle) != TableRound || model[side].phase_of(cycle) > 45)
    fail($sformatf("block %0d: the table writes ended outside phases 8 to 45", side));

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

task automatic test_late_frame_table();
  prepare_blocks(0);
  for (int side = 0; side < NumBlocks; side++) begin
    set_patch(side, 6, 768, 96, 3, 1'b0);
    push(side, instr_rotate(6));
  end
  run_blocks();
  fork
    late_table_side(0);
    late_table_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Dispatcher
//--------------------------------------------------------------------------

task automatic run_sched_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "late_frame_table": test_late_frame_table();
    default: found = 1'b0;
  endcase
endtask
