// Tests that kill mutants

//--------------------------------------------------------------------------
// Late report of a parity round
//--------------------------------------------------------------------------

// The owner must give its parity at the settlement even when the partner's
// report of a parity round misses the timeout, so that the operation commits
// as unreliable.
task automatic link_parity_report_late_test();
  int tie;
  link_start(48, 48, LinkTimeoutMin);
  tie = LinkTimeoutMin - 3;

  // Pass 0 makes the merge's first round late, pass 1 the split round
  for (int pass = 0; pass < 2; pass++) begin
    int id;
    id = 1 + 2 * pass;
    link_note(
        pass == 0 ? "report of the merge's parity round one cycle late" :
                          "report of the split round one cycle late");
    push(1, instr_cross(OpMergeZz, 0, 0, id, RoleOwner, LinkEast, 0, PauliX));
    push(1, instr_cross(OpSplit, 0, 0, id + 1, RoleOwner, LinkEast, 0, PauliZ));
    add_cross_op(1, id, 0, 1'b0);
    add_cross_op(1, id + 1, 0, 1'b1);
    neighbor_e.act_as_partner(0, 3);
    for (int round = 0; round <= 3; round++)
    neighbor_e.set_partner_round(0, round, 1'b0, 1'b0, 1'b0, round == 1 - pass ? tie + 1 : tie);

    // Check the commits and the one link error of the pass
    expect_commit(1, id, pass == 0, 20, "merge");
    expect_commit(1, id + 1, pass == 1, 20, "split");
    expect_link_errors(1, 1, 1, "after the pairing");
    clear_link_cause(1);
  end
  link_wrap_up();
endtask

//--------------------------------------------------------------------------
// Joint parity of an owner well before its deadline
//--------------------------------------------------------------------------

// Both blocks own a merge, and every seam word of both halves arrives in the
// first phases of the readout window, far ahead of phase D+3. Each owner must
// give its joint parity of the merge and of the split within 7 edges of the
// later half's last seam beat, as the seam monitors time it.
task automatic link_joint_parity_latency_test();
  int owned[NumBlocks];
  link_start(48, 48, 16);
  push_pair(0, 0, 0, 0, 0, 0, 1, 201);
  push_pair(1, 1, 4, 2, 4, 2, 11, 211);
  expect_commit(0, 1, 0, 20, "merge owned by dut_a");
  expect_commit(0, 2, 0, 20, "its split");
  expect_commit(1, 11, 0, 20, "merge owned by dut_b");
  expect_commit(1, 12, 0, 20, "its split");

  // Two timed parities for each owner, the merge's and the split's
  owned = '{dut_a.seam_monitor.joint_samples, dut_b.seam_monitor.joint_samples};
  for (int side = 0; side < NumBlocks; side++) begin
    link_note($sformatf(
              "block %0d as owner: %0d joint parities timed, at most %0d edges",
              side,
              owned[side],
              side == 0 ? dut_a.seam_monitor.joint_worst : dut_b.seam_monitor.joint_worst
              ));
    if (owned[side] < 2)
      fail($sformatf("block %0d timed %0d joint parities as owner, expected 2", side, owned[side]));
  end
  expect_link_errors(0, 0, 0, "at the end");
  expect_link_errors(1, 0, 0, "at the end");
  link_wrap_up();
endtask

// Dispatch
`LSC_TEST("link_parity_report_late", link_parity_report_late_test();)
`LSC_TEST("link_joint_parity_latency", link_joint_parity_latency_test();)
