// Retire tests

//--------------------------------------------------------------------------
// Retire beside final records in every cycle
//--------------------------------------------------------------------------

// Cycle of the edge that commits the ID a taken conditional awaits, from the
// cycle in which its issue beat is valid, or -1 without a beat
function automatic longint commit_before_issue(int side, int tag);
  for (int i = 0; i < issue_count(side); i++)
  if (int'(issue_beat(side, i) [15:8]) == tag) return issue_valid_cycle(side, i) - 2;
  return -1;
endfunction

// dut_a holds fifteen measures whose final records wait, and owns a merge
// with dut_b whose GO takes the last commit entry. dut_b resets so that its
// HELLO cancels the GO late in the round, while the decoder model sends the
// fifteen final records back to back from the cycle before the HELLO is
// decoded to phase 1 of the next round. The merge may leave the scheduler
// at the edge after the HELLO and the split once the merge has committed,
// and each must commit after at most RetireWaitMax cycles of waiting, so by
// the fourth edge after the HELLO and after the merge. Because a final record
// is accepted in every cycle in which a retire can wait, each retire commits
// at its third edge and lowers cor_tready for the cycle before that edge, so
// dut_a must lower it exactly twice. Both log entries must carry the round of
// the HELLO. A non-Pauli conditional on each ID times its commit through the
// issue port.
task automatic retire_under_records_test();
  int held_patches [$] = '{1, 2, 3, 4, 7};
  int held_contexts[$] = '{1, 2, 3};
  int first_id, ready_round, hello_round;
  longint ready, hello, merge_commit, split_commit;
  longint drops[$];
  logic [31:0] errors;
  bit done;
  first_id = 40;
  link_start();

  // Fifteen closed measures waiting for their final records
  link_note("holding fifteen measures on dut_a");
  hold_entries(0, first_id, 15, held_patches, held_contexts);
  wait_measures(0, held_patches, LinkStartRound, 15, done);
  if (!done) return;
  wait_cycles(2 * RoundCycles);

  // The pairing and a conditional on each of its IDs
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  push(0, instr_cond_gate(5, 1, 0, CondIf0, 3, 8'hA1));
  push(0, instr_cond_gate(6, 2, 0, CondIf0, 3, 8'hA2));
  wait_wire(1, KindReady, 0, cycle, 4, "READY of dut_b", ready);
  if (ready < 0) return;
  ready_round = number_at(0, ready);
  hello_round = ready_round + 1;

  // HELLO decoded by dut_a in phase 52 of the GO round, and the records in
  // phases 51 to 65 of that round
  hello = cycle_at(0, hello_round, 52);
  fork
    reset_window(1, cycle_at(0, ready_round, 20), hello - 2);
    begin
      wait_cycle(hello - 2);
      link_note("sending fifteen final records back to back");
      for (int id = first_id; id < first_id + 15; id++) begin
        queue_record(0, correction(id, 1'b1, 1'b0, 1'b0, 1'b0, session_of[0]));
        intents[0][id].released = 1'b1;
      end
    end
  join
  if (wire_count(0, KindGo, 0, cycle_at(0, hello_round, 0), hello) == 0)
    fail("dut_a sent no GO in the round after the READY");
  dec_a.wait_records();
  for (int i = 0; i < record_count(0); i++)
    if (int'(record_sent(0, i) [7:0]) == first_id)
      link_note($sformatf("the first final record was taken in cycle %0d", record_cycle(0, i)));

  // Both IDs retire, each within its bound
  expect_retired(0, 1, 4, "merge whose GO the HELLO cancelled");
  expect_retired(0, 2, 4, "split of that merge");
  wait_cycles(8);
  merge_commit = commit_before_issue(0, 8'hA1);
  split_commit = commit_before_issue(0, 8'hA2);
  link_note($sformatf(
            "HELLO decoded in cycle %0d, merge retired at the edge ending cycle %0d, split at %0d",
            hello,
            merge_commit,
            split_commit
            ));
  if (merge_commit < 0 || split_commit < 0) fail("a conditional on a retired ID did not issue");
  else begin
    if (merge_commit > hello + 2 + RetireWaitMax)
      fail($sformatf(
           "the merge retired %0d edges after the HELLO, over %0d",
           merge_commit - hello,
           2 + RetireWaitMax
           ));
    if (split_commit > merge_commit + 2 + RetireWaitMax)
      fail($sformatf(
           "the split retired %0d edges after the merge, over %0d",
           split_commit - merge_commit,
           2 + RetireWaitMax
           ));

    // One cor_tready drop in the cycle before each commit edge
    foreach (model[0].ready_drops[i])
    if (model[0].ready_drops[i] >= hello && model[0].ready_drops[i] <= split_commit)
      drops.push_back(model[0].ready_drops[i]);
    foreach (drops[i]) link_note($sformatf("cor_tready was low in cycle %0d", drops[i]));
    if (drops.size() != 2)
      fail($sformatf("cor_tready was low in %0d cycles, expected 1 for each retire", drops.size()));
    else if (drops[0] != merge_commit - 1 || drops[1] != split_commit - 1)
      fail($sformatf(
           "cor_tready was low in cycles %0d and %0d, expected %0d and %0d, before each retire",
           drops[0],
           drops[1],
           merge_commit - 1,
           split_commit - 1
           ));
  end
  read_reg(0, RegCntDecoderErr, errors);
  if (errors !== 0) fail($sformatf("dut_a dropped %0d correction records", errors));
  expect_link_errors(0, 1, 1, "after the cancel");
  clear_link_cause(0);

  // Log rounds, read by the final checks
  link_restart(1, 48, 16);
  link_wrap_up();
  for (int id = 1; id <= 2; id++)
    if (!log_round[0].exists(id)) fail($sformatf("ID %0d has no log entry", id));
    else if (log_round[0][id] != hello_round)
      fail($sformatf(
           "ID %0d logged round %0d, expected %0d, the round of the HELLO",
           id,
           log_round[0][id],
           hello_round
           ));
endtask

//--------------------------------------------------------------------------
// One retire beside final records
//--------------------------------------------------------------------------

// dut_a owns a merge without its split, so the HELLO of dut_b leaves one
// retire, and eight final records are accepted back to back around the HELLO.
// The retire must wait to its third edge and lower cor_tready once, in the
// cycle before that edge. The drop leaves one retire that can have taken it,
// so the reference model fixes the cycle in which it left the scheduler and
// checks its log round and OUTCOME from there.
task automatic retire_alone_under_records_test();
  int held_patches [$] = '{1, 2, 3, 4, 7};
  int held_contexts[$] = '{1, 2, 3};
  int first_id, hello_round;
  longint go, hello, merge_commit;
  longint drops[$];
  bit done;
  first_id = 40;
  link_start();

  // Eight closed measures waiting for their final records
  link_note("holding eight measures on dut_a");
  hold_entries(0, first_id, 8, held_patches, held_contexts);
  wait_measures(0, held_patches, LinkStartRound, 8, done);
  if (!done) return;
  wait_cycles(2 * RoundCycles);

  // The merge alone, and a conditional on its ID
  push_pair(0, 0, 0, 0, 0, 0, 1, 201, 1'b0);
  push(0, instr_cond_gate(5, 1, 0, CondIf0, 3, 8'hA1));
  wait_wire(0, KindGo, 0, cycle, 4, "GO of dut_a", go);
  if (go < 0) return;
  hello_round = number_at(0, go);

  // HELLO decoded by dut_a in phase 52 of the GO round, and the records from
  // phase 50 on
  hello = cycle_at(0, hello_round, 52);
  fork
    reset_window(1, go + 10, hello - 2);
    begin
      wait_cycle(hello - 2);
      link_note("sending eight final records back to back");
      for (int id = first_id; id < first_id + 8; id++) begin
        queue_record(0, correction(id, 1'b1, 1'b0, 1'b0, 1'b0, session_of[0]));
        intents[0][id].released = 1'b1;
      end
    end
  join
  dec_a.wait_records();
  expect_retired(0, 1, 4, "merge whose GO the HELLO cancelled");
  wait_cycles(8);

  // One drop, in the cycle before the commit edge
  merge_commit = commit_before_issue(0, 8'hA1);
  link_note(
      $sformatf(
      "HELLO decoded in cycle %0d, merge retired at the edge ending cycle %0d", hello, merge_commit
      ));
  if (merge_commit < 0) fail("the conditional on the retired ID did not issue");
  else begin
    foreach (model[0].ready_drops[i])
    if (model[0].ready_drops[i] >= hello && model[0].ready_drops[i] <= merge_commit)
      drops.push_back(model[0].ready_drops[i]);
    foreach (drops[i]) link_note($sformatf("cor_tready was low in cycle %0d", drops[i]));
    if (drops.size() != 1 || drops[0] != merge_commit - 1)
      fail($sformatf(
           "cor_tready was low in %0d cycles, expected only in cycle %0d",
           drops.size(),
           merge_commit - 1
           ));
  end
  expect_link_errors(0, 1, 1, "after the cancel");
  clear_link_cause(0);

  // Log round, read by the final checks
  link_restart(1, 48, 16);
  link_wrap_up();
  if (!log_round[0].exists(1)) fail("ID 1 has no log entry");
  else if (log_round[0][1] != hello_round)
    fail($sformatf(
         "ID 1 logged round %0d, expected %0d, the round of the HELLO", log_round[0][1], hello_round
         ));
endtask

`LSC_TEST("retire_under_records", retire_under_records_test();)
`LSC_TEST("retire_alone_under_records", retire_alone_under_records_test();)
