// Record timeout and not-decoded record tests

// Configure both blocks with the standard layout at a given deadline
task automatic prepare_records(input int deadline, input int record_timeout = RecordTimeoutReset);
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, 200 + 1000 * side, deadline, 8'h3C + side);
    standard_layout(side);
    set_pressure(side, 0);
    if (record_timeout != RecordTimeoutReset)
      write_reg(side, RegRecordTimeout, 32'(record_timeout));
  end
endtask

task automatic withhold_records(input int side, input int id, input int which = RecordsAll);
  if (side == 0) dec_a.withhold(id, 1'b1, which);
  else dec_b.withhold(id, 1'b1, which);
endtask

task automatic mark_not_decoded(input int side, input int id, input int which = RecordsAll);
  if (side == 0) dec_a.mark_not_decoded(id, 1'b1, which);
  else dec_b.mark_not_decoded(id, 1'b1, which);
endtask

task automatic release_records_of(input int side, input int id);
  if (side == 0) dec_a.withhold(id, 1'b0);
  else dec_b.withhold(id, 1'b0);
endtask

function automatic int records_withheld(int side);
  return side == 0 ? dec_a.records_withheld.size() : dec_b.records_withheld.size();
endfunction

// Wait for the cycle of a round index and phase, at its falling edge
task automatic wait_cycle_at(input int side, input longint index, input int phase);
  while (cycle < index_cycle(side, index, phase)) @(negedge clk);
endtask

// Last active round index of an operation, once it has been granted
task automatic wait_granted(input int side, input int id, output longint last_active);
  while (!model[side].ops.exists(id)) @(posedge clk);
  last_active = model[side].ops[id].last_active;
endtask

task automatic expect_counter(input int side, input logic [11:0] addr, input int expected,
                              input string name);
  logic [31:0] data;
  read_reg(side, addr, data);
  $display("%s: block %0d %s reads %0d", test_name, side, name, data);
  if (data != 32'(expected))
    fail($sformatf("block %0d: %s reads %0d, expected %0d", side, name, data, expected));
endtask

task automatic expect_outcome(input int side, input int id, input logic [3:0] expected,
                              input logic [3:0] care, input string when);
  logic [31:0] data;
  read_reg(side, RegOutcome + 12'(4 * id), data);
  if (((data[3:0] ^ expected) & care) != 0)
    fail($sformatf(
         "block %0d: OUTCOME[%0d] reads %01h %s, expected %01h in bits %04b",
         side,
         id,
         data[3:0],
         when,
         expected,
         care
         ));
endtask

// Read OUTCOME of a withheld ID just before its timeout and after the
// latest commit that the timeout allows
task automatic check_timeout_edges(input int side, input int id, input longint due);
  wait_cycle_at(side, due - 1, 58);
  expect_outcome(side, id, 4'b0001, 4'b0011, "before phase 0 of its timeout round");
  wait_cycle_at(side, due, 50);
  expect_outcome(side, id, 4'b1010, 4'b1011, "at phase 50 of its timeout round");
  $display("%s: block %0d ID %0d timed out in round %0d", test_name, side, id,
           model[side].round_number(due));
endtask

//--------------------------------------------------------------------------
// Withheld records
//--------------------------------------------------------------------------

// ID 1 (measure) gets no record and ID 3 (merge) no final record. Both
// commit unreliable at their timeout, ID 3 with the flips of the records
// that came. A final record for ID 1 after its commit is dropped. The other
// IDs send one record each, so that at RECORD_TIMEOUT 1 their final records
// come before phase 56 and none of them times out.
task automatic withheld_side(input int side, input int record_timeout);
  longint last_1, last_3, due_1, due_3;
  logic [31:0] data;
  intents[side][1].expect_unreliable = 1'b1;
  intents[side][3].expect_unreliable = 1'b1;
  withhold_records(side, 1);
  withhold_records(side, 3, RecordsFinal);
  read_reg(side, RegRecordTimeout, data);
  if (data != 32'(record_timeout))
    fail($sformatf("block %0d: RECORD_TIMEOUT reads %0d, expected %0d", side, data, record_timeout
         ));
  wait_granted(side, 1, last_1);
  wait_granted(side, 3, last_3);
  due_1 = last_1 + 1 + record_timeout;
  due_3 = last_3 + 1 + record_timeout;
  $display("%s: block %0d ID 1 due to time out in round %0d, ID 3 in round %0d", test_name, side,
           model[side].round_number(due_1), model[side].round_number(due_3));
  if (due_1 <= due_3) begin
    check_timeout_edges(side, 1, due_1);
    if (due_3 > due_1) check_timeout_edges(side, 3, due_3);
    else expect_outcome(side, 3, 4'b1010, 4'b1011, "at phase 50 of its timeout round");
  end else begin
    check_timeout_edges(side, 3, due_3);
    check_timeout_edges(side, 1, due_1);
  end

  // A final record after the commit has no entry
  release_records_of(side, 1);
  wait_phase_window(side, 40, 44);
  queue_record(side, correction(1, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]));
  settle(side, 40);
  if (records_withheld(side) == 0) fail($sformatf("block %0d: no record was withheld", side));
  expect_counter(side, RegCntRecordTimeout, 2, "CNT_RECORD_TIMEOUT");
  expect_counter(side, RegCntDecoderErr, 1, "CNT_DECODER_ERR");
  read_reg(side, RegIrqStatus, data);
  if (!data[IrqDecoder]) fail($sformatf("block %0d: the decoder cause was not raised", side));

  // Any write clears the counter
  write_reg(side, RegCntRecordTimeout, 32'hFFFF_FFFF);
  expect_counter(side, RegCntRecordTimeout, 0, "CNT_RECORD_TIMEOUT after a write");
endtask

task automatic test_withheld(input int record_timeout);
  prepare_records(20, record_timeout);
  max_cycles = 200_000 + longint'(record_timeout) * 2 * RoundCycles;
  for (int side = 0; side < NumBlocks; side++) begin
    push(side, instr_measure(2, side, 1, 1, 2, PauliX));
    push(side, instr_measure(4, 1 - side, 2, 2, 4, PauliZ));
    push(side, instr_merge(OpMergeZz, 0, 1, 0, 3, 0, PauliX));
    push(side, instr_split(0, 1, 0, 4, 1, PauliZ));
    push(side, instr_measure(6, 0, 3, 5, 6, PauliY));
    intend_random(side, 1, 1);
    intend(side, 2, 1'(draw(side, 2)), draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1, 1);
    intend(side, 3, 1'(draw(side, 2)), 1 + draw(side, 2), 1'b1, 1'b0, 3, merge_rounds(side, 0, 1));
    intend(side, 4, 1'(draw(side, 2)), draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1, 1);
    intend(side, 5, 1'(draw(side, 2)), draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1, 1);
  end
  run_blocks();
  fork
    withheld_side(0, record_timeout);
    withheld_side(1, record_timeout);
  join
endtask

//--------------------------------------------------------------------------
// A final record in the phase-0 cycle of the timeout
//--------------------------------------------------------------------------

// The final record of ID 1 comes in the phase-0 cycle of its timeout round
// and that of ID 2 in phase 2, both with no flips. Either the record
// completes the operation as usual or it is dropped, and the operation
// commits once either way.
task automatic phase0_record_side(input int side);
  longint last_1, last_2, due;
  logic [31:0] outcome_1, outcome_2, dropped, timeouts;
  int reliable;
  withhold_records(side, 1);
  withhold_records(side, 2);
  intents[side][1].unreliable_free = 1'b1;
  intents[side][2].unreliable_free = 1'b1;
  wait_granted(side, 1, last_1);
  wait_granted(side, 2, last_2);
  if (last_1 != last_2)
    fail($sformatf("block %0d: the two measures were not granted at one phase 0", side));
  due = last_1 + 1 + 3;
  while (records_withheld(side) < 2) @(posedge clk);
  release_records_of(side, 1);
  release_records_of(side, 2);
  wait_records_idle(side);

  // Present the record at the falling edge of phase 0, so it is taken at
  // the edge that ends phase 0
  wait_cycle_at(side, due - 1, 63);
  @(posedge clk);
  queue_record(side, correction(1, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]));
  wait_cycle_at(side, due, 1);
  @(posedge clk);
  queue_record(side, correction(2, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]));
  wait_records_idle(side);
  check_record_cycle(side, 1, index_cycle(side, due, 0));
  check_record_cycle(side, 2, index_cycle(side, due, 2));

  settle(side, 20);
  read_reg(side, RegOutcome + 12'(4 * 1), outcome_1);
  read_reg(side, RegOutcome + 12'(4 * 2), outcome_2);
  read_reg(side, RegCntDecoderErr, dropped);
  read_reg(side, RegCntRecordTimeout, timeouts);
  reliable = int'(!outcome_1[3]) + int'(!outcome_2[3]);
  $display(
      "%s: block %0d OUTCOME[1] %01h, OUTCOME[2] %01h, CNT_DECODER_ERR %0d, CNT_RECORD_TIMEOUT %0d",
      test_name, side, outcome_1[3:0], outcome_2[3:0], dropped, timeouts);
  if (outcome_1[1:0] != 2'b10 || outcome_2[1:0] != 2'b10)
    fail($sformatf("block %0d: an ID of the timeout did not commit", side));
  if (int'(dropped) != 2 - reliable)
    fail($sformatf(
         "block %0d: %0d of the two IDs committed reliable, so %0d records were dropped, but CNT_DECODER_ERR reads %0d",
         side,
         reliable,
         2 - reliable,
         dropped
         ));
  if (int'(timeouts) < 2 - reliable || int'(timeouts) > 2)
    fail($sformatf(
         "block %0d: CNT_RECORD_TIMEOUT reads %0d with %0d IDs committed by the timeout",
         side,
         timeouts,
         2 - reliable
         ));
endtask

task automatic wait_records_idle(input int side);
  while (pending_records[side].size() > 0 || records_outgoing(side) > 0) @(posedge clk);
endtask

// The last record sent for an ID must have been taken in the given cycle
task automatic check_record_cycle(input int side, input int id, input longint expected);
  for (int i = record_count(side) - 1; i >= 0; i--)
    if (int'(record_sent(side, i) [7:0]) == id) begin
      if (record_cycle(side, i) != expected)
        fail($sformatf(
             "block %0d: the record of ID %0d was taken in cycle %0d, the test needs cycle %0d",
             side,
             id,
             record_cycle(
                 side, i
             ),
             expected
             ));
      return;
    end
  fail($sformatf("block %0d: no record of ID %0d was taken", side, id));
endtask

task automatic test_phase0_record();
  prepare_records(20, 3);
  for (int side = 0; side < NumBlocks; side++) begin
    push(side, instr_measure(2, 0, 1, 1, 2, PauliX));
    push(side, instr_measure(4, 1, 2, 2, 4, PauliZ));
    intend(side, 1, 1'(draw(side, 2)), 0, 1'b0, 1'b0, 1, 1);
    intend(side, 2, 1'(draw(side, 2)), 0, 1'b0, 1'b0, 1, 1);
  end
  run_blocks();
  fork
    phase0_record_side(0);
    phase0_record_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Records with the not-decoded bit
//--------------------------------------------------------------------------

// Every ID commits with the raw parity XOR its flips, which the stimulus
// built to give the intended outcome. The marked IDs are unreliable, and so
// is the beat of a conditional on one of them.
task automatic not_decoded_side(input int side);
  logic [31:0] data;
  settle(side, 40);
  for (int id = 1; id <= 3; id++) begin
    read_reg(side, RegOutcome + 12'(4 * id), data);
    $display("%s: block %0d OUTCOME[%0d] reads %01h", test_name, side, id, data[3:0]);
    if (data[3:0] != {id != 3, intents[side][id].outcome, 2'b10})
      fail($sformatf(
           "block %0d: OUTCOME[%0d] reads %01h, expected committed, outcome %0d, unreliable %0d",
           side,
           id,
           data[3:0],
           intents[side][id].outcome,
           id != 3
           ));
  end
  expect_issues(side, 40 + side, 1);
  for (int i = 0; i < issue_count(side); i++)
    if (int'(issue_beat(side, i) [15:8]) == 40 + side && !issue_beat(side, i) [16])
      fail($sformatf("block %0d: the issue on not-decoded ID 1 is not unreliable", side));
  expect_counter(side, RegCntDecoderErr, 0, "CNT_DECODER_ERR");
  expect_counter(side, RegCntRecordTimeout, 0, "CNT_RECORD_TIMEOUT");
endtask

// ID 1 and ID 2 carry the bit in the chosen records, ID 3 in none
task automatic test_not_decoded(input int which);
  prepare_records(20);
  for (int side = 0; side < NumBlocks; side++) begin
    push(side, instr_measure(2, 0, 1, 1, 2, PauliX));
    push(side, instr_merge(OpMergeXx, 0, 1, 0, 2, 1, PauliZ));
    push(side, instr_split(0, 1, 0, 3, 0, PauliX));
    push(side, instr_cond_gate(6, 1, 0, CondIf1, 3, 40 + side));
    intend(side, 1, 1'b1, 1 + draw(side, 2), 1'b1, 1'b0, 3, 1);
    intend(side, 2, 1'(draw(side, 2)), 1 + draw(side, 2), 1'b0, 1'b1, 3, merge_rounds(side, 0, 1));
    intend(side, 3, 1'(draw(side, 2)), draw(side, 3), 1'b1, 1'b1, 2, 1);
    intents[side][1].expect_unreliable = 1'b1;
    intents[side][2].expect_unreliable = 1'b1;
    mark_not_decoded(side, 1, which);
    mark_not_decoded(side, 2, which);
  end
  run_blocks();
  fork
    not_decoded_side(0);
    not_decoded_side(1);
  join
endtask

//--------------------------------------------------------------------------
// A decoder stall longer than the queue of closed rounds
//--------------------------------------------------------------------------

int stall_ops[NumBlocks];
int stall_next_id[NumBlocks];
bit stall_pushing[NumBlocks];

// Pick an ID that has not been in flight for a round, and push a measure
// on a context with it. The queue is kept below 48 so that the late measure
// always finds room.
task automatic stall_push_one(input int side, input int ctx, input int id);
  int patch;
  patch = 2 * ctx + stall_ops[side] % 2;
  push(side, instr_measure(patch, stall_ops[side] % 2, ctx, id, patch, 2'(draw(side, 4))));
  intend_random(side, id, 1);
  intents[side][id].unreliable_free = 1'b1;
  stall_ops[side]++;
endtask

function automatic int stall_free_id(int side);
  for (int tries = 0; tries < NumIds; tries++) begin
    int id;
    id = stall_next_id[side];
    stall_next_id[side] = stall_next_id[side] % 255 + 1;
    if (!model[side].otab_in_flight[id] && !model[side].otab_owed[id]
        && model[side].commit_cycle_of[id] < cycle - RoundCycles
        && !model[side].ops.exists(
            id
        ))
      return id;
  end
  return -1;
endfunction

task automatic stall_pusher(input int side);
  while (stall_pushing[side]) begin
    for (int ctx = 0; ctx < NumContexts && stall_pushing[side]; ctx++) begin
      int id;
      while (stall_pushing[side] && model[side].queued_instructions() >= 48) @(posedge clk);
      if (!stall_pushing[side]) break;
      id = stall_free_id(side);
      if (id < 0) begin
        wait_cycles(RoundCycles);
        continue;
      end
      stall_push_one(side, ctx, id);
    end
  end
endtask

// Drain the log at quiet points so that it never overflows
task automatic stall_drain(input int side);
  while (stall_pushing[side]) begin
    check_state(side);
    wait_cycles(3 * RoundCycles);
  end
endtask

task automatic stall_side(input int side);
  longint stall_index, late_index;
  logic [31:0] data;
  model[side].allow_lost = 1'b1;
  stall_next_id[side] = 1;
  stall_pushing[side] = 1'b1;
  fork
    stall_pusher(side);
    stall_drain(side);
  join_none

  // Hold ev_tready low for 40 rounds from phase 30
  wait_round(side, 10);
  wait_phase_window(side, 30, 30);
  stall_index = model[side].round_index_of(cycle);
  $display("%s: block %0d stalls the event stream in round %0d", test_name, side,
           model[side].round_number(stall_index));
  if (side == 0) dec_a.stall_events(1'b1);
  else dec_b.stall_events(1'b1);

  // Push the late measure, ID 0 on context 0, 30 rounds into the stall
  wait_round(side, stall_index + 30);
  wait_phase_window(side, 10, 40);
  late_index = model[side].round_index_of(cycle);
  push(side, instr_measure(0, 0, 0, 0, 0, PauliX));
  intend_random(side, 0, 1);
  intents[side][0].unreliable_free = 1'b1;
  stall_ops[side]++;
  $display("%s: block %0d pushed the late measure (ID 0) in round %0d", test_name, side,
           model[side].round_number(late_index));
  wait_cycle_at(side, stall_index + 40, 30);
  if (side == 0) dec_a.stall_events(1'b0);
  else dec_b.stall_events(1'b0);

  // Keep pushing until the late measure has committed and 20 rounds more
  while (!(model[side].otab_committed[0] && !model[side].otab_in_flight[0])) begin
    if (model[side].round_index_of(cycle) > stall_index + 40 + 2 * RecordTimeoutReset) begin
      fail($sformatf("block %0d: the late measure has not committed", side));
      break;
    end
    wait_cycles(RoundCycles);
  end
  $display("%s: block %0d committed the late measure in round %0d", test_name, side,
           model[side].round_number(model[side].round_index_of(model[side].commit_cycle_of[0])));
  wait_cycles(20 * RoundCycles);
  stall_pushing[side] = 1'b0;
  wait_cycles(2 * RoundCycles);
  settle(side, 2 * RecordTimeoutReset);

  // Every measure reached the log once
  $display("%s: block %0d pushed %0d measures, %0d log entries, %0d timeouts in the model",
           test_name, side, stall_ops[side], log_entries[side], model[side].total_timeouts);
  if (log_entries[side] != stall_ops[side])
    fail($sformatf(
         "block %0d: %0d log entries for %0d measures", side, log_entries[side], stall_ops[side]));
  if (model[side].total_timeouts == 0)
    fail($sformatf("block %0d: the stall lost no record, so the test shows nothing", side));
  read_reg(side, RegCntRecordTimeout, data);
  if (int'(data) != model[side].total_timeouts)
    fail($sformatf(
         "block %0d: CNT_RECORD_TIMEOUT reads %0d, the model has %0d timeouts",
         side,
         data,
         model[side].total_timeouts
         ));
endtask

task automatic test_record_stall();
  prepare_records(20);
  max_cycles = 100_000;
  run_blocks();
  fork
    stall_side(0);
    stall_side(1);
  join
endtask

//--------------------------------------------------------------------------
// A timeout while a retire waits
//--------------------------------------------------------------------------

// dut_a holds eight measures that never get a record and owns a merge with
// dut_b. RECORD_TIMEOUT is set in the READY round so that all eight time out
// at phase 0 of the GO round, and dut_b resets so that its HELLO cancels the
// GO in phase 10 of that round, while the timeouts commit. The retire must
// still commit within RetireWaitMax cycles of waiting, and every held
// measure by phase 48.
task automatic timeout_beside_retire_test();
  int held_patches [$] = '{1, 2, 3, 4, 7};
  int held_contexts[$] = '{1, 2, 3};
  int first_id, timeout;
  longint pushed, ready, ready_index, go_index, hello, merge_commit, last;
  logic [31:0] data;
  bit done;
  first_id = 40;
  link_start();

  // Eight closed measures that never get a record
  link_note("holding eight measures on dut_a");
  hold_entries(0, first_id, 8, held_patches, held_contexts);
  for (int id = first_id; id < first_id + 8; id++) intents[0][id].expect_unreliable = 1'b1;
  wait_measures(0, held_patches, LinkStartRound, 8, done);
  if (!done) return;
  wait_cycles(2 * RoundCycles);

  // The merge alone, and a conditional on its ID
  pushed = cycle;
  push_pair(0, 0, 0, 0, 0, 0, 1, 201, 1'b0);
  push(0, instr_cond_gate(5, 1, 0, CondIf0, 3, 8'hA1));
  wait_wire(1, KindReady, 0, pushed, 4, "READY of dut_b", ready);
  if (ready < 0) return;
  ready_index = model[0].round_index_of(ready);
  go_index = ready_index + 1;

  // Time the held measures out at phase 0 of the GO round
  last = 0;
  for (int id = first_id; id < first_id + 8; id++)
    if (!model[0].ops.exists(id)) fail($sformatf("held ID %0d has no commit entry", id));
    else if (model[0].ops[id].last_active > last) last = model[0].ops[id].last_active;
  timeout = int'(go_index - 1 - last);
  wait_phase_window(0, 1, 60);
  if (model[0].round_index_of(cycle) != ready_index || timeout < 1) begin
    fail($sformatf("RECORD_TIMEOUT %0d cannot be set in the READY round", timeout));
    return;
  end
  write_reg(0, RegRecordTimeout, 32'(timeout));
  link_note($sformatf(
            "RECORD_TIMEOUT %0d, the held measures time out in round %0d",
            timeout,
            model[0].round_number(
                go_index
            )
            ));

  // HELLO decoded by dut_a in phase 10 of the GO round
  hello = index_cycle(0, go_index, 10);
  reset_window(1, index_cycle(0, go_index, 2), hello - 2);
  if (wire_count(0, KindGo, 0, index_cycle(0, go_index, 0), hello) == 0)
    fail("dut_a sent no GO in the round after the READY");
  wait_cycle_at(0, go_index, 50);
  for (int id = first_id; id < first_id + 8; id++)
    expect_outcome(0, id, 4'b1010, 4'b1011, "at phase 50 of the timeout round");
  expect_retired(0, 1, 4, "merge whose GO the HELLO cancelled");
  wait_cycles(8);
  merge_commit = commit_before_issue(0, 8'hA1);
  link_note(
      $sformatf(
      "HELLO decoded in cycle %0d, merge retired at the edge ending cycle %0d", hello, merge_commit
      ));
  if (merge_commit < 0) fail("the conditional on the retired ID did not issue");
  else if (merge_commit > hello + 2 + RetireWaitMax)
    fail($sformatf(
         "the merge retired %0d edges after the HELLO, over %0d",
         merge_commit - hello,
         2 + RetireWaitMax
         ));
  expect_counter(0, RegCntRecordTimeout, 8, "CNT_RECORD_TIMEOUT");
  expect_counter(0, RegCntDecoderErr, 0, "CNT_DECODER_ERR");
  expect_link_errors(0, 1, 1, "after the cancel");
  clear_link_cause(0);
  link_restart(1, 48, 16);
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// RECORD_TIMEOUT and CNT_RECORD_TIMEOUT
//--------------------------------------------------------------------------

task automatic record_timeout_write(input logic [31:0] data, input logic [3:0] strobes,
                                    input bit expect_error, input logic [31:0] expected,
                                    input string what);
  logic err;
  logic [31:0] value;
  apb_a.write(RegRecordTimeout, data, strobes, err);
  if (err !== expect_error)
    fail($sformatf(
         "RECORD_TIMEOUT write of %08h with strobes %04b (%s) gave pslverr %b",
         data,
         strobes,
         what,
         err
         ));
  read_reg(0, RegRecordTimeout, value);
  if (value !== expected)
    fail($sformatf("RECORD_TIMEOUT reads %08h after %s, expected %08h", value, what, expected));
endtask

task automatic test_record_timeout_regs();
  logic [31:0] data;
  $display("%s: reset value, range and strobes of RECORD_TIMEOUT", test_name);
  read_reg(0, RegRecordTimeout, data);
  if (data != RecordTimeoutReset)
    fail($sformatf("RECORD_TIMEOUT resets to %0d, expected %0d", data, RecordTimeoutReset));
  expect_counter(0, RegCntRecordTimeout, 0, "CNT_RECORD_TIMEOUT");
  record_timeout_write(32'd0, 4'hF, 1'b1, 32'd256, "0");
  record_timeout_write(32'd1, 4'hF, 1'b0, 32'd1, "1");
  record_timeout_write(32'd4095, 4'hF, 1'b0, 32'd4095, "4,095");
  record_timeout_write(32'd4096, 4'hF, 1'b1, 32'd4095, "4,096, which leaves bits 11:0 at 0");
  record_timeout_write(32'hFFFF_F001, 4'hF, 1'b0, 32'd1, "1 with reserved bits set");
  record_timeout_write(32'd2048, 4'hF, 1'b0, 32'd2048, "2,048");
  for (int value = 1; value <= 4095; value = value * 3 + 1)
    record_timeout_write(32'(value), 4'hF, 1'b0, 32'(value), $sformatf("%0d", value));
  record_timeout_write(32'h0000_0100, 4'hF, 1'b0, 32'h100, "256");
  record_timeout_write(32'h0000_0000, 4'b0001, 1'b0, 32'h100, "0 in byte 0 alone");
  record_timeout_write(32'h0000_0000, 4'b0010, 1'b1, 32'h100, "0 in byte 1 alone, giving 0");
  record_timeout_write(32'h0000_0A05, 4'b0010, 1'b0, 32'hA00, "0x0A in byte 1 alone");
  record_timeout_write(32'h0000_0033, 4'b0001, 1'b0, 32'hA33, "0x33 in byte 0 alone");
  record_timeout_write(32'hFFFF_0000, 4'b1100, 1'b0, 32'hA33, "bytes 2 and 3 alone");
  record_timeout_write(32'h0000_0000, 4'b0000, 1'b0, 32'hA33, "no strobe");
  record_timeout_write(32'h0000_0100, 4'b0011, 1'b0, 32'h100, "256 in bytes 0 and 1");
  record_timeout_write(32'h0000_0000, 4'b0011, 1'b1, 32'h100, "0 in bytes 0 and 1");
  record_timeout_write(32'h8000_0000, 4'hF, 1'b1, 32'h100, "0 with CLEAR_OWED, refused whole");
  for (int side = 0; side < NumBlocks; side++)
    expect_counter(side, RegCntRecordTimeout, 0, "CNT_RECORD_TIMEOUT");
endtask

// 65,540 measures with no record at RECORD_TIMEOUT 1 saturate the counter,
// which counts again after a clear
int saturation_ops;

task automatic saturation_pusher(input int side, input int count);
  int id;
  id = 0;
  for (int n = 0; n < count; n++) begin
    int ctx;
    int patch;
    ctx   = n % NumContexts;
    patch = 2 * ctx + (n / NumContexts) % 2;
    while (model[side].queued_instructions() >= 24 || model[side].otab_in_flight[id]
           || model[side].ops.exists(
        id
    ) || model[side].commit_cycle_of[id] >= cycle - RoundCycles)
    @(posedge clk);

    // Clear the owed bits, because no record will ever come
    if (model[side].otab_owed[id]) write_reg(side, RegRecordTimeout, 32'h8000_0001);
    push(side, instr_measure(patch, 0, ctx, id, patch, PauliI));
    saturation_ops++;
    if (saturation_ops % 8192 == 0)
      $display(
          "%s: %0d measures pushed in round %0d",
          test_name,
          saturation_ops,
          model[side].round_number(
              model[side].round_index_of(cycle)
          )
      );
    id = (id + 1) % NumIds;
  end
endtask

task automatic test_record_timeout_saturation();
  logic [31:0] data;
  int count;
  if (!$value$plusargs("timeouts=%d", count)) count = 65_540;
  max_cycles = 4_000_000;

  // Hold block b in reset, which the test does not need, to save time
  reset_b(4);
  rst_n_b = 1'b0;
  configure(0, 200, 20, 8'h3C);
  standard_layout(0);
  write_reg(0, RegRecordTimeout, 32'd1);
  write_reg(0, RegCtrl, {16'h0, 8'h3C, 8'h01});
  while (!model[0].started || cycle < model[0].phase0_cycle) @(posedge clk);
  saturation_pusher(0, count);
  while (model[0].operations_open() > 0) @(posedge clk);
  wait_phase_window(0, 40, 44);
  expect_counter(0, RegCntRecordTimeout, 65535, "CNT_RECORD_TIMEOUT");
  write_reg(0, RegCntRecordTimeout, 32'h0);
  expect_counter(0, RegCntRecordTimeout, 0, "CNT_RECORD_TIMEOUT after a write");
  saturation_pusher(0, 3);

  // Wait for the grants too, because a queued measure is not yet open
  while (model[0].queued_instructions() > 0 || model[0].operations_open() > 0) @(posedge clk);
  wait_phase_window(0, 40, 44);
  expect_counter(0, RegCntRecordTimeout, 3, "CNT_RECORD_TIMEOUT after three more");
  drain_log(0);
endtask

//--------------------------------------------------------------------------
// RECORD_TIMEOUT lowered while operations wait
//--------------------------------------------------------------------------

task automatic expect_owed(input int side, input int id, input bit owed, input string when);
  logic [31:0] data;
  read_reg(side, RegOutcome + 12'(4 * id), data);
  $display("%s: block %0d OUTCOME[%0d] reads %02h %s", test_name, side, id, data[4:0], when);
  if (data[4] !== owed)
    fail($sformatf(
         "block %0d: OUTCOME[%0d] reads %02h %s, expected owed %0d", side, id, data[4:0], when, owed
         ));
endtask

// Write RECORD_TIMEOUT so that the write completes in the given cycle
task automatic write_timeout_at(input int side, input logic [31:0] value, input longint at);
  logic   err;
  longint done;
  while (cycle < at - 2) @(negedge clk);
  apb_write(side, RegRecordTimeout, value, err);
  wait_cycles(2);
  done = model[side].record_timeout_write_cycle;
  if (err !== 1'b0) fail($sformatf("block %0d: RECORD_TIMEOUT write failed", side));
  if (done != at)
    fail($sformatf(
         "block %0d: the RECORD_TIMEOUT write completed in cycle %0d, the test needs cycle %0d",
         side,
         done,
         at
         ));
endtask

// IDs 1 to 4 get no record at RECORD_TIMEOUT 256. Twenty rounds after they
// close, RECORD_TIMEOUT drops to 5, so all four time out at the next phase
// 0. ID 5 is then pushed, and a write of 6 that completes in the phase-0
// cycle of the round in which ID 5 has waited 6 rounds applies one round
// later.
task automatic lowered_side(input int side);
  longint last[int];
  longint latest, due, due_5;
  for (int id = 1; id <= 4; id++) wait_granted(side, id, last[id]);
  latest = 0;
  foreach (last[id]) if (last[id] > latest) latest = last[id];

  // Lower the timeout mid-round
  wait_cycle_at(side, latest + 1 + 20, 30);
  write_reg(side, RegRecordTimeout, 32'd5);
  due = latest + 1 + 21;
  $display("%s: block %0d RECORD_TIMEOUT 5 written in round %0d, timeouts due in round %0d",
           test_name, side, model[side].round_number(due - 1), model[side].round_number(due));
  wait_cycle_at(side, due - 1, 58);
  for (int id = 1; id <= 4; id++)
    expect_outcome(side, id, 4'b0001, 4'b0011, "before the lowered timeout");
  wait_cycle_at(side, due, 50);
  for (int id = 1; id <= 4; id++) begin
    expect_outcome(side, id, 4'b1010, 4'b1011, "at phase 50 of the lowered timeout");
    expect_owed(side, id, 1'b1, "after the lowered timeout");
  end
  expect_counter(side, RegCntRecordTimeout, 4, "CNT_RECORD_TIMEOUT");

  // A write in the phase-0 cycle applies from the next phase 0
  write_reg(side, RegRecordTimeout, 32'd256);
  withhold_records(side, 5);
  intend_random(side, 5, 1);
  intents[side][5].expect_unreliable = 1'b1;
  push(side, instr_measure(6, 0, 3, 5, 6, PauliI));
  wait_granted(side, 5, last[5]);
  due_5 = last[5] + 1 + 6;
  write_timeout_at(side, 32'd6, index_cycle(side, due_5, 0));
  wait_cycle_at(side, due_5, 50);
  expect_outcome(side, 5, 4'b0001, 4'b0011, "after a write of 6 in its phase-0 cycle");
  wait_cycle_at(side, due_5 + 1, 50);
  expect_outcome(side, 5, 4'b1010, 4'b1011, "one round after the write in the phase-0 cycle");
  expect_owed(side, 5, 1'b1, "after its timeout");
  expect_counter(side, RegCntRecordTimeout, 5, "CNT_RECORD_TIMEOUT");
endtask

task automatic test_lowered_timeout();
  prepare_records(20);
  max_cycles = 400_000;
  for (int side = 0; side < NumBlocks; side++) begin
    for (int id = 1; id <= 4; id++) begin
      push(side, instr_measure(2 * (id - 1) + 1, 0, id - 1, id, 2 * (id - 1) + 1, PauliI));
      intend_random(side, id, 1);
      intents[side][id].expect_unreliable = 1'b1;
      withhold_records(side, id);
    end
  end
  run_blocks();
  fork
    lowered_side(0);
    lowered_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Owed IDs
//--------------------------------------------------------------------------

task automatic expect_refuse(input int side, input int reason, input string what);
  logic [31:0] data;
  read_reg(side, RegQueue, data);
  if (int'(data[18:16]) != reason)
    fail($sformatf(
         "block %0d: QUEUE.REFUSE reads %0d after %s, expected %0d", side, data[18:16], what, reason
         ));
endtask

// Time out a measure of an ID that gets no record
task automatic time_out_measure(input int side, input int id, input int patch, input int ctx);
  longint last;
  withhold_records(side, id);
  intend_random(side, id, 1);
  intents[side][id].expect_unreliable = 1'b1;
  push(side, instr_measure(patch, 0, ctx, id, patch, PauliI));
  wait_granted(side, id, last);
  wait_cycle_at(side, last + 1 + 3, 50);
  expect_outcome(side, id, 4'b1010, 4'b1011, "after its timeout");
  expect_owed(side, id, 1'b1, "after its timeout");
  release_records_of(side, id);
endtask

// Push the ID again, which must be accepted, and let it commit reliable
task automatic measure_again(input int side, input int id, input int patch, input int ctx);
  longint last;
  intend(side, id, 1'(draw(side, 2)), draw(side, 3), 1'b0, 1'b0, 1, 1);
  push(side, instr_measure(patch, 0, ctx, id, patch, PauliI));
  wait_granted(side, id, last);
  while (model[side].ops.exists(id)) @(posedge clk);
  wait_cycles(8);
  expect_outcome(side, id, {1'b0, intents[side][id].outcome, 2'b10}, 4'b1111,
                 "after it was pushed again");
  expect_owed(side, id, 1'b0, "after it was pushed again");
endtask

// ID 1 times out and is owed. A push of ID 1 is refused as ID busy until a
// late final record, which is dropped and counted, clears the bit. ID 2
// times out and is cleared by CLEAR_OWED.
task automatic owed_side(input int side);
  int errors;
  logic [31:0] data, timed_out;
  time_out_measure(side, 1, 1, 0);
  read_reg(side, RegOutcome + 12'(4 * 1), timed_out);
  push(side, instr_measure(1, 0, 0, 1, 1, PauliI), 1'b0);
  expect_refuse(side, RefuseIdBusy, "a push of owed ID 1");
  expect_owed(side, 1, 1'b1, "after the refused push");

  // Late final record
  wait_phase_window(side, 20, 30);
  read_reg(side, RegCntDecoderErr, data);
  errors = int'(data);
  queue_record(side, correction(1, 1'b1, 1'b1, 1'b0, 1'b0, session_of[side]));
  wait_records_idle(side);
  wait_cycles(4);
  expect_counter(side, RegCntDecoderErr, errors + 1, "CNT_DECODER_ERR after the late record");
  expect_owed(side, 1, 1'b0, "after its late final record");
  expect_outcome(side, 1, timed_out[3:0], 4'b1111,
                 "after its late final record, which must be dropped");
  measure_again(side, 1, 1, 0);

  // CLEAR_OWED
  time_out_measure(side, 2, 3, 1);
  push(side, instr_measure(3, 0, 1, 2, 3, PauliI), 1'b0);
  expect_refuse(side, RefuseIdBusy, "a push of owed ID 2");
  write_reg(side, RegRecordTimeout, 32'h8000_0003);
  read_reg(side, RegRecordTimeout, data);
  if (data != 32'd3)
    fail($sformatf("block %0d: RECORD_TIMEOUT reads %08h after CLEAR_OWED, expected 3", side, data
         ));
  expect_owed(side, 2, 1'b0, "after CLEAR_OWED");
  measure_again(side, 2, 3, 1);
endtask

task automatic test_owed();
  prepare_records(20, 3);
  run_blocks();
  fork
    owed_side(0);
    owed_side(1);
  join
endtask

// A final record of ID 1 with another session number is dropped and leaves
// the owed bit set, and a push of ID 1 is still refused
task automatic owed_session_side(input int side);
  int errors;
  logic [31:0] data;
  time_out_measure(side, 1, 5, 2);
  wait_phase_window(side, 20, 30);
  read_reg(side, RegCntDecoderErr, data);
  errors = int'(data);
  queue_record(side, correction(1, 1'b1, 1'b1, 1'b0, 1'b0, 32'(session_of[side] ^ 8'h01)));
  wait_records_idle(side);
  wait_cycles(4);
  expect_counter(side, RegCntDecoderErr, errors + 1, "CNT_DECODER_ERR after the stale record");
  expect_owed(side, 1, 1'b1, "after a final record of another session");
  push(side, instr_measure(5, 0, 2, 1, 5, PauliI), 1'b0);
  expect_refuse(side, RefuseIdBusy, "a push of owed ID 1 after the stale record");

  // The running session clears it
  queue_record(side, correction(1, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]));
  wait_records_idle(side);
  wait_cycles(4);
  expect_owed(side, 1, 1'b0, "after a final record of the running session");
  measure_again(side, 1, 5, 2);
endtask

task automatic test_owed_session();
  prepare_records(20, 3);
  run_blocks();
  fork
    owed_session_side(0);
    owed_session_side(1);
  join
endtask

//--------------------------------------------------------------------------
// Records beside a burst of timeouts
//--------------------------------------------------------------------------

// IDs 10 to 17 get no record and time out together at phase 0 of round R,
// after a lowered RECORD_TIMEOUT. IDs 20 to 23 closed later, and their final
// records are sent back to back from the phase-0 cycle of round R. Each must
// commit at the edge after its record, ahead of the timeouts, and the
// non-Pauli conditional that each decides must be valid on the issue port
// in the cycle after edge 2.
int burst_tag_base = 8'hB0;

function automatic int withheld_for(int side, int id);
  int count;
  count = 0;
  for (int i = 0; i < records_withheld(side); i++) begin
    logic [31:0] record;
    record = side == 0 ? dec_a.records_withheld[i] : dec_b.records_withheld[i];
    if (int'(record[7:0]) == id) count++;
  end
  return count;
endfunction

task automatic burst_side(input int side);
  longint last[int];
  longint latest, earliest, due;
  int timeout;
  for (int id = 10; id <= 17; id++) wait_granted(side, id, last[id]);
  for (int id = 20; id <= 23; id++) wait_granted(side, id, last[id]);
  latest   = 0;
  earliest = '1 >> 1;
  for (int id = 10; id <= 17; id++) if (last[id] > latest) latest = last[id];
  for (int id = 20; id <= 23; id++) if (last[id] < earliest) earliest = last[id];
  if (earliest <= latest) begin
    fail($sformatf("block %0d: IDs 20 to 23 did not close after IDs 10 to 17", side));
    return;
  end
  for (int id = 20; id <= 23; id++) while (withheld_for(side, id) == 0) @(posedge clk);
  for (int id = 20; id <= 23; id++) release_records_of(side, id);

  // Lower the timeout so that IDs 10 to 17 time out at phase 0 of round due
  due = earliest + 4;
  timeout = int'(due - latest - 1);
  wait_cycle_at(side, due - 1, 20);
  write_reg(side, RegRecordTimeout, 32'(timeout));
  $display("%s: block %0d RECORD_TIMEOUT %0d, eight timeouts in round %0d", test_name, side,
           timeout, model[side].round_number(due));

  // Final records from the phase-0 cycle on
  wait_cycle_at(side, due - 1, 63);
  @(posedge clk);
  for (int id = 20; id <= 23; id++)
    queue_record(side, correction(id, 1'b1, 1'b0, 1'b0, 1'b0, session_of[side]));
  wait_records_idle(side);
  for (int id = 20; id <= 23; id++) check_record_cycle(side, id, index_cycle(side, due, id - 20));

  wait_cycle_at(side, due, 50);
  for (int id = 10; id <= 17; id++) begin
    expect_outcome(side, id, 4'b1010, 4'b1011, "at phase 50 of the burst");
    expect_owed(side, id, 1'b1, "after the burst");
  end
  for (int id = 20; id <= 23; id++) begin
    expect_outcome(side, id, {1'b0, intents[side][id].outcome, 2'b10}, 4'b1111,
                   "after its record in the burst");
    expect_owed(side, id, 1'b0, "after its record in the burst");
  end

  // Issue of each conditional
  for (int id = 20; id <= 23; id++) begin
    longint issued;
    issued = -1;
    for (int i = 0; i < issue_count(side); i++)
    if (int'(issue_beat(side, i) [15:8]) == burst_tag_base + id)
      issued = issue_valid_cycle(side, i);
    $display("%s: block %0d the conditional on ID %0d is valid in phase %0d", test_name, side, id,
             issued - index_cycle(side, due, 0));
    if (issued != index_cycle(side, due, id - 20) + 3)
      fail($sformatf(
           "block %0d: the conditional on ID %0d is valid in cycle %0d, expected %0d",
           side,
           id,
           issued,
           index_cycle(
               side, due, id - 20
           ) + 3
           ));
  end
  expect_counter(side, RegCntRecordTimeout, 8, "CNT_RECORD_TIMEOUT");
  expect_counter(side, RegCntDecoderErr, 0, "CNT_DECODER_ERR");
endtask

task automatic burst_pushes(input int side);
  for (int id = 10; id <= 17; id++) begin
    int ctx;
    ctx = (id - 10) % NumContexts;
    push(side, instr_measure(2 * ctx + 1, 0, ctx, id, 2 * ctx + 1, PauliI));
    intend_random(side, id, 1);
    intents[side][id].expect_unreliable = 1'b1;
    withhold_records(side, id);
  end
  while (!model[side].ops.exists(17)) @(posedge clk);
  for (int id = 20; id <= 23; id++) begin
    int ctx;
    bit outcome;
    ctx = id - 20;
    outcome = 1'(draw(side, 2));
    withhold_records(side, id);
    intend(side, id, outcome, 0, 1'b0, 1'b0, 1, 1);
    push(side, instr_measure(2 * ctx, 0, ctx, id, 2 * ctx, PauliI));
    push(side, instr_cond_gate(
         2 * ctx, id, 0, outcome ? CondIf1 : CondIf0, GateS, burst_tag_base + id));
  end
endtask

task automatic test_burst_records();
  prepare_records(20);
  max_cycles = 300_000;
  run_blocks();
  fork
    begin
      burst_pushes(0);
      burst_side(0);
    end
    begin
      burst_pushes(1);
      burst_side(1);
    end
  join
endtask

//--------------------------------------------------------------------------
// Clearing CNT_RECORD_TIMEOUT and IRQ_STATUS around a timeout commit
//--------------------------------------------------------------------------

// A timeout commit is counted in the cycle after its commit edge, which is
// phase 2 at the earliest and phase 49 at the latest. Clears that complete
// by phase 1 of the timeout round leave the count and the cause, and clears
// from phase 53 on remove them.
task automatic clear_side(input int side);
  longint last, due;
  logic [31:0] data;
  withhold_records(side, 1);
  wait_granted(side, 1, last);
  due = last + 1 + 3;
  wait_cycle_at(side, due - 1, 58);
  write_reg(side, RegIrqStatus, 32'h7F);
  write_reg(side, RegCntRecordTimeout, 32'h0);
  if (cycle > index_cycle(side, due, 1))
    fail($sformatf("block %0d: the clears ended in cycle %0d, after phase 1", side, cycle));
  wait_cycle_at(side, due, 56);
  expect_counter(side, RegCntRecordTimeout, 1,
                 "CNT_RECORD_TIMEOUT after a clear before the commit");
  read_reg(side, RegIrqStatus, data);
  if (!data[IrqDecoder])
    fail($sformatf("block %0d: the decoder cause was cleared before the timeout commit", side));

  // Clears after the latest event
  withhold_records(side, 2);
  push(side, instr_measure(3, 0, 1, 2, 3, PauliI));
  wait_granted(side, 2, last);
  due = last + 1 + 3;
  wait_cycle_at(side, due, 53);
  write_reg(side, RegCntRecordTimeout, 32'h0);
  write_reg(side, RegIrqStatus, 32'h7F);
  expect_counter(side, RegCntRecordTimeout, 0, "CNT_RECORD_TIMEOUT after a clear from phase 53");
  read_reg(side, RegIrqStatus, data);
  if (data[IrqDecoder])
    fail($sformatf("block %0d: the decoder cause is still set after a clear from phase 53", side));
  expect_outcome(side, 2, 4'b1010, 4'b1011, "after its timeout");
endtask

task automatic test_clear_around_timeout();
  prepare_records(20, 3);
  for (int side = 0; side < NumBlocks; side++) begin
    push(side, instr_measure(1, 0, 0, 1, 1, PauliI));
    intend_random(side, 1, 1);
    intend_random(side, 2, 1);
    intents[side][1].expect_unreliable = 1'b1;
    intents[side][2].expect_unreliable = 1'b1;
  end
  run_blocks();
  fork
    clear_side(0);
    clear_side(1);
  join
endtask

`LSC_TEST("record_withheld_t1", test_withheld(1);)
`LSC_TEST("record_withheld_reset", test_withheld(RecordTimeoutReset);)
`LSC_TEST("record_withheld_mid", test_withheld(37);)
`LSC_TEST("record_timeout_phase0", test_phase0_record();)
`LSC_TEST("not_decoded_final", test_not_decoded(RecordsFinal);)
`LSC_TEST("not_decoded_not_final", test_not_decoded(RecordsNotFinal);)
`LSC_TEST("not_decoded_all", test_not_decoded(RecordsAll);)
`LSC_TEST("record_stall", test_record_stall();)
`LSC_TEST("record_timeout_beside_retire", timeout_beside_retire_test();)
`LSC_TEST("record_timeout_regs", test_record_timeout_regs();)
`LSC_TEST("record_timeout_saturation", test_record_timeout_saturation();)
`LSC_TEST("record_timeout_lowered", test_lowered_timeout();)
`LSC_TEST("record_owed_push", test_owed();)
`LSC_TEST("record_owed_session", test_owed_session();)
`LSC_TEST("record_timeout_burst", test_burst_records();)
`LSC_TEST("record_timeout_clear", test_clear_around_timeout();)
