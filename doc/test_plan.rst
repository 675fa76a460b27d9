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

Neighbor link
=============

The link tests run a cross-instance merge either between the two blocks,
whose east and west links are joined, or between one block and the neighbor
model on the outer link of the chain (the west link of ``dut_a`` and the east
link of ``dut_b``). The neighbor model sends any beat in a chosen cycle,
including malformed ones, decodes and checks every beat that the block sends,
and can act as the owner or the partner of one tag, so that you can place a
report or a GO in an exact phase. The protocol monitor
(``dv/tb/lsc_link_monitor.sv``), once it is instantiated in ``dv/tb/tb.sv``,
checks the link between the blocks: HELLO in
the second cycle after a reset and nothing before it, the format of every
beat, control beats of a phase-0 decision in phases 1 to 8, reports by phase
``D+5`` of their sender, and the epochs of READY, GO, SPLIT-GO and reports.

Each test computes its expected values from the link protocol specification
and checks them at the ports: the beats on the wire, the action codes of the
mask frames, the committed and unreliable bits in ``OUTCOME``,
``CNT_LINK_ERR`` and the link cause. The outcome values of cross-instance
merges are left to the reference model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Counterexamples of the link protocol models, by the names of the link
       protocol specification
     - ``link_late_partner_round``, ``link_stale_ready``,
       ``link_shared_context_order``, ``link_split_entry_reserved``,
       ``link_hello_after_capture``, ``link_go_into_reset``,
       ``link_hello_at_phase0``, ``link_report_timeout_tie``,
       ``link_timeout_minimum``, ``link_hello_flushes_queue``,
       ``link_split_report_at_hello``, ``link_reset_loses_newest``
   * - Merge length as the larger distance, READY and GO values
     - ``link_merge_length``
   * - Every beat of the link error table dropped, counted and raising the
       link cause
     - ``link_errors``
   * - Beats offered in reset, in the first cycle after it and in the quiet
       time, and HELLO timing
     - ``link_rx_after_reset``
   * - Reset of the owner and of the partner after READY, after GO, between
       merge and SPLIT-GO, and with a partial in flight
     - ``link_reset_owner``, ``link_reset_partner``
   * - One block reset under traffic while its neighbor holds a pending
       merge, then realigned and merging again
     - ``link_reset_under_traffic``

.. list-table:: Link cover points
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test
   * - A repeated READY of the old epoch crossing GO
     - ``link_stale_ready``
   * - A report decoded in the timeout cycle, and one a cycle later
     - ``link_report_timeout_tie``
   * - HELLO decoded in a phase-0 cycle, after the phase-1 capture, and
       while four control beats are queued
     - ``link_hello_at_phase0``, ``link_hello_after_capture``,
       ``link_hello_flushes_queue``
   * - GO arriving in reset and in the quiet time
     - ``link_go_into_reset``
   * - Reset at the edge that loads a report, with the previous report on
       the wire
     - ``link_reset_loses_newest``
   * - Control kinds 4 to 7, and a nonzero bit in a zero field of every beat
       kind
     - ``link_errors``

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
