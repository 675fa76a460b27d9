=========
Test plan
=========

The top-level testbench (``dv/tb``) runs two instances of ``lsc_top`` side by
side. Each has its own models of the APB host, the four readout lanes, the
sequencer and the decoder, and both share one timebase that drives
``round_sync``. A transaction-level reference model, written from the interface
specification, watches every port of both instances at every edge and reports
each mask beat, event beat, commit, log entry, frame bit and issue beat that it
did not predict. Every test checks its own results as well, and it passes only
when neither the test nor the model has reported an error and every assertion
of the bound checkers has held.

Running the tests
=================

``make test`` builds the testbench in the simulator and in Verilator and runs
every line of ``dv/tests/tests.list`` in both, a test name and a seed a line.
A test that fails and stays in the suite is listed with its reason in
``dv/tests/known_issues.list``, and its failure does not fail the target.

To run one test by hand, give the simulator ``-f rtl/lsc.f -f rtl/checkers.f
-f dv/tb.f``, the top module ``tb`` and the plusargs ``+test=NAME`` and
``+seed=N``. Each test prints its progress with the cycle number, and it ends
with ``PASS NAME`` or ``FAIL NAME``. A cycle watchdog ends a hung test with
``FAIL``. No test depends on the start state of the design, because every
test starts from a reset. Verilator runs with a random start state, and the
simulator with every register unknown.

Each test that needs a running cadence starts it with ``CTRL.SYNC_EN`` set, so
that both instances run in phase with the timebase. A test that needs exact
cycles computes the phase of every cycle from the ``round_sync`` pulse that
started the cadence, and it presents lane beats and correction records in
chosen cycles.

Features and tests
==================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Register reset values, read-write fields, byte strobes, read-only
       registers, unlisted addresses, range checks, counter clear
     - ``regs_reset_values``, ``regs_access``
   * - Register header ``sw/lsc_regs.h``: offsets, fields, reset values,
       constants and instruction builders
     - ``regs_header``
   * - Instruction push and every refusal reason, in order of precedence
     - ``regs_push_refusal``, ``push_at_commit``
   * - Interrupt causes, enables, ``irq`` and write-one-to-clear
     - ``regs_irq``
   * - Outcome log, overflow, and a read in the cycle of a commit
     - ``regs_log``
   * - Counter saturation, and a write in the cycle of an event
     - ``regs_counters``
   * - Shadowed configuration taking effect at phase 0
     - ``regs_shadow``, ``patch_table``
   * - Map window layout and map swap
     - ``regs_map_window``, ``map_swap``, ``regs_irq``
   * - Reset: APB access as reset ends, quiet outputs, transfers offered in
       reset, one instance reset under traffic, start from a random state
     - ``reset_first_access``, ``reset_apb_held``, ``reset_outputs``,
       ``reset_mid_traffic``, ``reset_random_start``
   * - Round cadence, sync start and misplaced ``round_sync``
     - ``sync_pulse``, ``regs_irq``, ``round_wrap``
   * - Grants, merge and split, measure, rotation and idle instructions
     - ``merge_zz``, ``merge_xx``, ``seam_after_split``, ``grant_limits``,
       ``split_holds``, ``measure``, ``idle_counts``
   * - Mask stream, late and skipped frames
     - ``mask_late``, every test through the model
   * - Readout lanes: deadline, duplicates, wrong and late tags
     - ``deadline_edge``, ``readout_beats``, ``regs_irq``
   * - Event stream, lost rounds
     - ``lost_round``, every test through the model
   * - Parity and erasures in every active round
     - ``erasure_late_round``, ``deadline_edge``, ``random_rounds``
   * - Correction records, commit and session numbers
     - ``records_interleaved``, ``correction_after_split``,
       ``decoder_errors``, ``session_stale_record``
   * - Pauli frame and transform, byproducts adjusted across H and S
     - ``rotate_frame``, ``pauli_conds``, ``frame_s_gate``,
       ``pauli_after_gate``
   * - Feed-forward arming, issue order and commit-to-issue latency
     - ``ffwd_arm_timing``, ``arm_latency``, ``issue_latency``, ``cond_age``,
       ``two_id_conds``
   * - Backpressure and long random runs
     - ``merge_zz_pressure``, ``merge_xx_pressure``, ``random_rounds``,
       ``random_pauli``

Cover points
============

The table lists the cases that the tests must reach. Each test drives its
cover points by construction, and the test and the reference model check the
result. The coverage target does not yet collect these points, so the table is
the record of which test reaches each one.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test
   * - Every register read in reset, at its own offset and at the header's
     - ``regs_reset_values``, ``regs_header``
   * - Every read-write field written with four values and each byte strobe
       alone
     - ``regs_access``
   * - ``DEADLINE`` 0 to 63, ``LINK_TIMEOUT`` 0 to 19 and 255, distance 0 to
       15, base plus count at 1,024 and 1,025, each range also through strobes
     - ``regs_access``
   * - Every unlisted word address read and written
     - ``regs_access``
   * - Refusal reasons 1 to 7, and each pair of reasons where the first one
       in the table must win
     - ``regs_push_refusal``
   * - Split naming its patches in either order
     - ``regs_push_refusal``
   * - A push of a conditional 2 cycles before to 2 cycles after the commit
       of its ID, and of a measure reusing the ID up to the commit cycle
     - ``push_at_commit``
   * - Interrupt causes late round, map conflict, queue, log overflow, decoder
       and sync, each raised by a real event
     - ``regs_irq``, ``regs_log``
   * - ``irq`` with each enable alone, and a clear without byte 0
     - ``regs_irq``
   * - A cause or counter cleared in the cycle of its event and up to 4
       cycles around it
     - ``regs_irq``, ``regs_counters``
   * - ``CNT_BEAT_TAG`` and ``CNT_DECODER_ERR`` at 65,535 and counting again
       after a clear
     - ``regs_counters``
   * - Log full, overflow, read when empty, and a read in the cycle of a
       commit, 3 cycles before to 4 after, also into a full log
     - ``regs_log``
   * - Map swap deferred by a conflict, counted once, made at a later
       boundary
     - ``regs_irq``, ``map_swap``
   * - APB read and write set up in the cycle in which ``rst_n`` rises, and
       accesses held over a reset
     - ``reset_first_access``, ``reset_apb_held``
   * - Reset of each instance alone during a mask frame and during an event
       frame, 1 to 12 cycles long, with lane beats and a record offered from
       inside reset and in the cycle in which it ends
     - ``reset_outputs``
   * - Reset of one instance for 1 to 40 cycles while the other runs a merge
       across it, and a start 6 rounds before the round number wraps
     - ``reset_mid_traffic``
   * - Frame X turned to Y by S and by S dagger, then a byproduct X or Y
       committed after the gate
     - ``frame_s_gate``
   * - A conditional decided by a commit in mid-round, one behind a rotation,
       and one not taken that releases its patch
     - ``ffwd_arm_timing``
   * - A final record of an earlier session, and a non-final one, before the
       record of the running session
     - ``session_stale_record``
   * - A seam word missing in the third of five merge rounds
     - ``erasure_late_round``

Cross-instance merges and back-to-back conditionals
===================================================

These tests run the two blocks linked, dut_a's east link to dut_b's west link,
and the reference model predicts both ends. For a cross-instance merge it
follows READY, GO and SPLIT-GO as they are seen on the link ports, predicts the
partner's mask frames and reports and the owner's settlement, timeouts and
outcome, and checks HELLO in the second cycle after every reset and the cycle in
which every control beat leaves. It does not follow the cancel and break rules
of a HELLO that finds a pairing, and it reports an error when a test reaches
them. The stimulus draws the partner's half of every cross-instance parity and
flips some of its results, and the owner's half then realizes the chosen
outcome, so the decoder model returns the corrections of both halves.

A monitor bound into every block measures, for each partial report that a
block sends as partner, the edges from its last seam beat to the decode at the
owner, which the link timing places one edge after the beat leaves. Every test
prints the worst figure and fails above 7 edges, and it fails when a local
seam parity measured by the checkers closes later than 4 edges.

The model checks issue timing exactly in every test. A conditional's beat is
due in the cycle after edge 2, where edge 1 is the commit that decides it or
the edge that ends its first armed cycle, and it must be valid then or in the
first later cycle in which the port is free of older beats. An older
conditional that is due is never passed by a younger one.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``cross_merge_zz``, ``cross_merge_xx``
     - dut_a owns tag 0 with dut_b as partner, and dut_b owns tag 1 with dut_a
       as partner, two pairings each, with outcome 1 and then 0. Each is
       followed by its split, an S conditional on the merge, a non-Pauli
       conditional on both IDs and a Pauli conditional. Both halves must merge
       and split in the same rounds.
   * - ``cross_split_late``
     - The splits are pushed three rounds after the last merge round, so the
       seam stays merged. The partner must report no merged round.
   * - ``cross_partial_last``
     - The partner's seam words of every parity round arrive after all of the
       owner's words, at phase 30, 40 and 47 in turn.
   * - ``cross_ops_mixed``
     - Pairings on tags 0 and 1 in turn, with local merges, measures,
       rotations, idles and conditionals on the other patches and contexts,
       and 25% backpressure on every stream, over 150 rounds.
   * - ``cross_issue_latency``
     - Target (a). Every patch covers 128 slots, so every lane is busy. Context
       0 merges and splits locally, contexts 1 to 3 hold long merges across
       the boundary, and each split decides a burst of one to three non-Pauli
       conditionals on the free patches 5 to 7. The test prints the
       distribution of the edges from the deciding final record, or from
       arming when that is later, to ``iss_tvalid``, and fails above 6 for the
       first five of a burst.
   * - ``cond_back_to_back``
     - Five non-Pauli conditionals queued on one patch, the first decided by a
       measure's commit, with some not taken.
   * - ``cond_back_to_back_multi``, ``cond_back_to_back_pressure``
     - Three conditionals on each of five patches, decided together by one
       commit, without and with 50% backpressure on the issue port.
