// Checker repair tests

//--------------------------------------------------------------------------
// DEADLINE 60, where the parities of a round close in phase 63
//--------------------------------------------------------------------------

task automatic deadline_60_measure_test();
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, 100 + 1000 * side, 60, 8'h5A + side);
    standard_layout(side);
    push(side, instr_measure(2, side, 1, 1, 2, PauliX));
    intend_random(side, 1, 1);
  end
  run_blocks();
  fork
    settle(0, 40);
    settle(1, 40);
  join
endtask

task automatic random_deadline_60_test();
  if (!$value$plusargs("rounds=%d", random_rounds)) random_rounds = 2000;
  max_cycles = longint'(random_rounds + 400) * RoundCycles + 2000;
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, draw(side, 65536), 60, draw(side, 256));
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
// HELLO decoded by a partner in the cycle after the capture of merge round 1
//--------------------------------------------------------------------------

// neighbor_w owns a merge with dut_a on tag 3 and resets so that dut_a
// decodes its HELLO in phase 1 of the round whose phase-0 edge captured the
// first merge frame. The pairing is broken, so dut_a sends no more reports.
task automatic link_hello_after_partner_capture_test();
  longint go, hello;
  int go_round, reports;
  link_start();
  neighbor_w.act_as_owner(3, 3);
  push(0, instr_cross(OpMergeZz, 1, 3, 240, RolePartner, LinkWest, 3, PauliI));
  push(0, instr_cross(OpSplit, 1, 3, 241, RolePartner, LinkWest, 3, PauliI));

  // Find the GO of neighbor_w
  go = -1;
  for (int wait_rounds = 0; wait_rounds < 8 && go < 0; wait_rounds++) begin
    wait_cycles(RoundCycles);
    foreach (neighbor_w.sent[i])
    if (go < 0 && neighbor_w.is_kind(neighbor_w.sent[i], KindGo, 3)) go = neighbor_w.sent_cycle[i];
  end
  if (go < 0) begin
    fail("neighbor_w sent no GO on tag 3");
    return;
  end
  go_round = number_at(0, go + 1);
  link_note($sformatf("dut_a decodes GO in round %0d", go_round));

  // HELLO on the wire in phase 0 of the next round, decoded in phase 1
  hello = cycle_at(0, go_round + 1, 0);
  wait_cycle(hello - 2);
  neighbor_w.neighbor_reset();
  wait_cycle(hello + 2);
  expect_neighbor_sent(hello, "HELLO");

  // Merge round 1 runs, and no report follows the HELLO
  wait_number(0, go_round + 8, 0);
  if (first_action(0, 1, ActMergeZz, go_round + 2) != go_round + 2)
    fail($sformatf("dut_a did not merge patch 1 in round %0d", go_round + 2));
  reports = neighbor_w.count_beats(-1, 3, hello + 1, cycle);
  if (reports != 0) fail($sformatf("dut_a sent %0d reports on tag 3 after the HELLO", reports));
  expect_link_errors(0, -1, 1, "after the HELLO broke the pairing");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// LINK_TIMEOUT lowered while owner rounds wait
//--------------------------------------------------------------------------

// dut_b owns a merge of 5 rounds whose partner, neighbor_e, sends no report.
// LINK_TIMEOUT goes from 200 to 8 after merge round 1 has closed, so later
// rounds time out before the older ones and settle one per cycle behind them.
task automatic link_timeout_lowered_test();
  int index, go_round;
  link_start(40, 40, 200);
  push(1, instr_cross(OpMergeZz, 0, 0, 1, RoleOwner, LinkEast, 0, PauliX));
  push(1, instr_cross(OpSplit, 0, 0, 2, RoleOwner, LinkEast, 0, PauliZ));
  add_cross_op(1, 1, 0, 1'b0);
  add_cross_op(1, 2, 0, 1'b1);
  neighbor_e.act_as_partner(0, 5);
  for (int round = 0; round <= 5; round++) neighbor_e.set_partner_round(0, round, 1'b0, 1'b0, 1'b1);
  neighbor_e.wait_beat(KindGo, 0, cycle, 8 * RoundCycles, index);
  if (index < 0) begin
    fail("dut_b sent no GO on tag 0");
    return;
  end
  go_round = number_at(1, neighbor_e.received_cycle[index]);
  link_note($sformatf("dut_b sent GO in round %0d, merge round 1 is %0d", go_round, go_round + 2));

  // Lower the timeout after merge round 1 closes in phase 43 of the round after it
  wait_number(1, go_round + 3, 48);
  write_reg(1, RegLinkTimeout, 32'(LinkTimeoutMin));
  link_timeout_of[1] = LinkTimeoutMin;
  expect_commit(1, 1, 1, 30, "merge");
  expect_commit(1, 2, 1, 30, "split");
  expect_link_errors(1, 6, 1, "after six rounds timed out");
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Decoder stall past the count of waiting rounds
//--------------------------------------------------------------------------

// The decoder holds ev_tready low for 16,431 rounds from phase 20 of round 2.
// The rounds past the 16,383 that wait have no event frame.
task automatic event_overflow_limit_side(input int side);
  int gaps;
  model[side].allow_lost = 1'b1;
  wait_round(side, 2);
  wait_phase_window(side, 20, 20);
  if (side == 0) dec_a.stall_events(1'b1);
  else dec_b.stall_events(1'b1);
  for (int k = 0; k < 16431; k += 2000) begin
    wait_cycles((k + 2000 > 16431 ? 16431 - k : 2000) * RoundCycles);
    $display("%s: block %0d stalled for %0d rounds", test_name, side,
             k + 2000 > 16431 ? 16431 : k + 2000);
  end
  if (side == 0) dec_a.stall_events(1'b0);
  else dec_b.stall_events(1'b0);
  while (model[side].event_frames_checked < 1 || model[side].event_expect.size() > 2)
    wait_cycles(RoundCycles);
  settle(side, 40);

  // Report each skip of the round numbers
  gaps = 0;
  for (int i = 1; i < event_frame_count(side); i++) begin
    int step;
    step = int'(event_header(side, i) [15:0] - event_header(side, i - 1) [15:0]) & 16'hFFFF;
    if (step != 1) begin
      gaps++;
      $display("%s: block %0d: event frames skip from round %0d to %0d", test_name, side,
               event_header(side, i - 1) [15:0], event_header(side, i) [15:0]);
    end
  end
  $display("%s: block %0d: %0d event frames", test_name, side, event_frame_count(side));
  if (gaps != 1)
    fail($sformatf("block %0d: %0d skips in the event frames, expected 1", side, gaps));
endtask

task automatic event_overflow_limit_test();
  max_cycles = 64'd2_000_000;
  for (int side = 0; side < NumBlocks; side++) begin
    configure(side, 65000, 48, 8'h5A + side);
    standard_layout(side);
    set_pressure(side, 0);
  end
  run_blocks();
  fork
    event_overflow_limit_side(0);
    event_overflow_limit_side(1);
  join
endtask

`LSC_TEST("deadline_60_measure", deadline_60_measure_test();)
`LSC_TEST("random_deadline_60", random_deadline_60_test();)
`LSC_TEST("link_hello_after_partner_capture", link_hello_after_partner_capture_test();)
`LSC_TEST("link_timeout_lowered", link_timeout_lowered_test();)
`LSC_TEST("event_overflow_limit", event_overflow_limit_test();)
