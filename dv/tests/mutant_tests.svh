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

// Dispatch
`LSC_TEST("link_parity_report_late", link_parity_report_late_test();)
