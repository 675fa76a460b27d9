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
     - ``regs_shadow``, ``patch_table``, ``late_frame_table``
   * - Map window layout and map swap
     - ``regs_map_window``, ``map_swap``, ``regs_irq``, ``late_frame_swap``
   * - Reset: APB access as reset ends, quiet outputs from the cycle in
       which ``rst_n`` falls, transfers offered in reset, one instance reset
       under traffic, an access on every input port in the first cycle after
       reset, start from a random state
     - ``reset_first_access``, ``reset_apb_held``, ``reset_outputs``,
       ``reset_first_cycle``, ``reset_mid_traffic``, ``reset_random_start``
   * - Round cadence, sync start and misplaced ``round_sync``
     - ``sync_pulse``, ``regs_irq``, ``round_wrap``
   * - Grants, merge and split, measure, rotation and idle instructions
     - ``merge_zz``, ``merge_xx``, ``seam_after_split``, ``grant_limits``,
       ``split_holds``, ``measure``, ``idle_counts``
   * - Fields that the encoding does not list for an opcode are ignored
     - ``ignored_fields``, ``unlisted_fields``
   * - Mask stream, late and skipped frames
     - ``mask_late``, ``late_frame_table``, ``late_frame_swap``, every test
       through the model
   * - Readout lanes: deadline, duplicates, wrong and late tags
     - ``deadline_edge``, ``readout_beats``, ``regs_irq``
   * - ``DEADLINE`` of 60, where the parities of a round close in phase 63
     - ``deadline_60_measure``, ``random_deadline_60``,
       ``map_swap_close_phase63``, ``random_map_swap``
   * - Event stream, lost rounds, and a decoder stall longer than the queue
       of 8 closed rounds
     - ``lost_round``, ``long_stall``, every test through the model
   * - A decoder stall of 16,431 rounds from round 65,002, past the 16,383
       waiting rounds that are counted, with exactly one skip in the round
       numbers of the event frames
     - ``event_overflow_limit``
   * - Parity and erasures in every active round
     - ``erasure_late_round``, ``deadline_edge``, ``random_rounds``
   * - Correction records, commit and session numbers
     - ``records_interleaved``, ``correction_after_split``,
       ``decoder_errors``, ``session_stale_record``
   * - Record timeout: withheld records at ``RECORD_TIMEOUT`` 1, 37 and
       the reset value, the commit by phase 48, and a record after it
     - ``record_withheld_t1``, ``record_withheld_mid``,
       ``record_withheld_reset``
   * - Record timeout: final records in the phase-0 cycle of the timeout
       and in phase 2, which either complete the operation or are dropped
     - ``record_timeout_phase0``
   * - Record timeout of eight operations in the round in which a HELLO
       cancels a GO, so that the retire waits beside the timeouts
     - ``record_timeout_beside_retire``
   * - Record timeout of eight operations at one phase 0 while the final
       records of four others are accepted in phases 0 to 3. Each of the four
       commits at the edge after its record, and the non-Pauli conditional
       that it decides is valid on the issue port in the cycle after edge 2
     - ``record_timeout_burst``
   * - ``RECORD_TIMEOUT`` lowered from 256 to 5 after four operations have
       waited 21 rounds, so all four time out at the next phase 0, and a
       write completed in a phase-0 cycle, which applies one round later
     - ``record_timeout_lowered``
   * - Owed IDs: ``OUTCOME`` bit 4 after a timeout, a push of the ID refused
       as ID busy, a late final record dropped and counted that clears the
       bit, ``CLEAR_OWED``, and the ID pushed again and committed as reliable
     - ``record_owed_push``
   * - Owed IDs: a final record with another session number is dropped and
       leaves the bit set, and one of the running session clears it
     - ``record_owed_session``
   * - Record timeout after a decoder stall of 40 rounds, with a measure on
       every context whenever the queue has room: every operation commits
       once, and a measure pushed during the stall commits
     - ``record_stall``
   * - ``RECORD_TIMEOUT`` range and strobes, ``CNT_RECORD_TIMEOUT`` count,
       clear and saturation
     - ``record_timeout_regs``, ``record_withheld_t1``,
       ``record_timeout_saturation``
   * - Clears of ``CNT_RECORD_TIMEOUT`` and ``IRQ_STATUS`` that complete by
       phase 1 of the timeout round leave the count and the decoder cause,
       and clears from phase 53 on remove them
     - ``record_timeout_clear``
   * - Not-decoded records, on the final record, on the others and on all,
       and the unreliable flag of a conditional on such an operation
     - ``not_decoded_final``, ``not_decoded_not_final``, ``not_decoded_all``
   * - Pauli frame and transform, byproducts adjusted across H and S
     - ``rotate_frame``, ``pauli_conds``, ``frame_s_gate``,
       ``pauli_after_gate``, ``commit_at_rotation``
   * - Feed-forward arming, issue order and commit-to-issue latency
     - ``ffwd_arm_timing``, ``arm_latency``, ``issue_latency``, ``cond_age``,
       ``two_id_conds``
   * - Backpressure and long random runs
     - ``merge_zz_pressure``, ``merge_xx_pressure``, ``random_rounds``,
       ``random_pauli``, ``random_rounds_d60``

Neighbor link
=============

The link tests run a cross-instance merge either between the two blocks,
whose east and west links are joined, or between one block and the neighbor
model on the outer link of the chain (the west link of ``dut_a`` and the east
link of ``dut_b``). The neighbor model sends any beat in a chosen cycle,
including malformed ones, decodes and checks every beat that the block sends,
and can act as the owner or the partner of one tag, so that you can place a
report or a GO in an exact phase. The protocol monitor
(``dv/tb/lsc_link_monitor.sv``) runs in every test on the link between the
blocks and on both outer links, and checks what each block sends: HELLO in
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
       link cause, and a report beat of two unexpected fields counted once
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
   * - GO and SPLIT-GO in the same decision as an older local measure whose
       context is still open, with one commit entry free
     - ``link_go_late_context``, ``link_split_go_late_context``
   * - Owner's merge behind a non-Pauli conditional that holds its patch,
       and behind a rotation, each requesting at the first phase 0 allowed
     - ``link_go_after_hold``
   * - Two merges of one tag at the heads of their queues on both blocks
     - ``link_tag_order``
   * - HELLO decoded at phase 0 beside a younger local measure, with one
       commit entry free, withdrawing an owner's merge or an owner's split
     - ``link_hello_phase0_entries``, ``link_hello_phase0_split_entries``
   * - A partner's split pushed after its pairing has split, also while the
       next pairing holds the tag, and after a HELLO has broken it, each with
       a rotation behind it
     - ``link_partner_split_late``, ``link_partner_split_after_hello``
   * - A record with both frame flips accepted for an owner's merge after its
       GO, then a HELLO that cancels the GO, so that the retire must leave
       ``FRAME`` as it was
     - ``link_retire_frame``
   * - Two merges on tags 0 and 1 in the same rounds, with the partner's
       reports later than the owner's timeout, so that two timeouts fall in
       each of four cycles and count 8
     - ``link_timeouts_one_cycle``
   * - An unexpected READY from dut_b and an unexpected GO from the neighbor
       model decoded by dut_a in the same cycle, which add 2. Then a HELLO
       from dut_b that cancels a held partner and an unexpected GO in one
       cycle beside two report timeouts, which add 4, and beside three, which
       also add 4 because a cycle counts at most four
     - ``link_errors_both_links``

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
result. Most points are also written as ``cover property`` statements in the
bound checker of their unit, named in the last column, so that ``make
coverage`` counts them among Verilator's user coverage points. A name with
``[k]`` stands for one property per register kind, value or offset.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Cover point
     - Test
     - Cover properties
   * - Every register read in reset, at its own offset and at the header's
     - ``regs_reset_values``, ``regs_header``
     - ``lsc_regs_checker``: ``g_kind[k].c_reset_value_read``, a read of
       each register kind before any write to it since reset
   * - Every read-write field written with four values and each byte strobe
       alone
     - ``regs_access``
     - ``lsc_regs_checker``: ``g_kind[k].g_writable.g_strobe[b].c_strobe_alone``
       for the byte strobes. The four values are not written.
   * - ``DEADLINE`` 0 to 63, ``LINK_TIMEOUT`` 0 to 19 and 255, distance 0 to
       15, base plus count at 1,024 and 1,025, each range also through strobes
     - ``regs_access``
     - ``lsc_regs_checker``: ``g_deadline[k].c_deadline_value``,
       ``g_link_timeout[k].c_link_timeout_value``,
       ``g_distance[k].c_distance_value``, ``g_range_end[k].c_range_end``.
       The ranges through strobes are not written.
   * - Every unlisted word address read and written
     - ``regs_access``
     - ``lsc_regs_checker``: ``c_unlisted_read``, ``c_unlisted_write``, for
       any unlisted address
   * - Refusal reasons 1 to 7, and each pair of reasons where the first one
       in the table must win
     - ``regs_push_refusal``
     - ``lsc_regs_checker``: ``g_refusal[k].c_refusal_reason``. The pairs
       are not written.
   * - Split naming its patches in either order
     - ``regs_push_refusal``
     - ``lsc_regs_checker``: ``c_split_same_order``,
       ``c_split_other_order``
   * - A push of a conditional 2 cycles before to 2 cycles after the commit
       of its ID, and of a measure reusing the ID up to the commit cycle
     - ``push_at_commit``
     - ``lsc_ffwd_checker``: ``g_push_before[k].c_push_before_commit``,
       ``c_push_after_commit``, ``c_push_two_after_commit``;
       ``lsc_regs_checker``: ``g_measure_reuse[k].c_measure_before_commit``
   * - Interrupt causes late round, map conflict, queue, log overflow, decoder
       and sync, each raised by a real event
     - ``regs_irq``, ``regs_log``
     - ``lsc_regs_checker``: ``g_cause[k].g_built.c_cause_raised``
   * - ``irq`` with each enable alone, and a clear without byte 0
     - ``regs_irq``
     - ``lsc_regs_checker``: ``g_cause[k].g_built.c_irq_enable_alone``,
       ``c_clear_without_byte0``
   * - A cause or counter cleared in the cycle of its event and up to 4
       cycles around it
     - ``regs_irq``, ``regs_counters``
     - ``lsc_regs_checker``: ``c_cause_clear_with_event``,
       ``c_counter_clear_with_event``, and for each offset
       ``g_around[k].c_cause_clear_after_event``,
       ``c_cause_clear_before_event``, ``c_counter_clear_after_event`` and
       ``c_counter_clear_before_event``
   * - ``CNT_BEAT_TAG`` and ``CNT_DECODER_ERR`` at 65,535 and counting again
       after a clear
     - ``regs_counters``
     - ``lsc_regs_checker``: ``g_saturate[k].c_counter_saturated``,
       ``g_saturate[k].c_counter_after_saturation``
   * - Log full, overflow, read when empty, and a read in the cycle of a
       commit, 3 cycles before to 4 after, also into a full log
     - ``regs_log``
     - ``lsc_regs_checker``: ``c_log_full``, ``c_log_overflow``,
       ``c_log_read_empty``, ``c_log_read_with_commit``,
       ``c_log_read_with_commit_full``,
       ``g_log_read_before[k].c_log_read_before_commit``,
       ``g_log_read_after[k].c_log_read_after_commit``
   * - Map swap deferred by a conflict, counted once, made at a later
       boundary
     - ``regs_irq``, ``map_swap``
     - ``lsc_bmap_checker``: ``c_swap_deferred``, ``c_swap_deferred_again``,
       ``c_swap_after_deferral``
   * - Map swap made at the phase 0 whose cycle closes a context that a
       changed entry references
     - ``map_swap_close_phase63``, ``map_swap_link_settle_phase63``
     - ``lsc_bmap_checker``: ``c_copy_as_context_closes``
   * - APB read and write set up in the cycle in which ``rst_n`` rises, and
       accesses held over a reset
     - ``reset_first_access``, ``reset_apb_held``
     - ``lsc_regs_checker``: ``c_read_setup_as_reset_ends``,
       ``c_write_setup_as_reset_ends``, ``c_access_held_over_reset``
   * - Reset of each instance alone during a mask frame and during an event
       frame, 1 to 12 cycles long, with lane beats and a record offered from
       inside reset and in the cycle in which it ends
     - ``reset_outputs``
     - ``lsc_ingest_checker``: ``g_reset_length[k].c_reset_length``,
       ``c_reset_in_event_frame``, ``c_beat_in_reset``,
       ``c_beat_as_reset_ends``; ``lsc_commit_checker``:
       ``c_record_in_reset``, ``c_record_as_reset_ends``;
       ``lsc_sched_checker``: ``c_reset_in_mask_frame``
   * - Reset of one instance for 1 to 40 cycles while the other runs a merge
       across it, and a start 6 rounds before the round number wraps
     - ``reset_mid_traffic``, ``link_reset_owner``, ``link_reset_partner``
     - ``lsc_regs_checker``: ``c_start_before_wrap``;
       ``lsc_parity_checker``: ``c_reset_in_cross_merge`` in the block that
       is reset, ``c_hello_in_cross_merge`` in the block that runs on
   * - Frame X turned to Y by S and by S dagger, then a byproduct X or Y
       committed after the gate
     - ``frame_s_gate``
     - ``lsc_frame_checker``: ``c_s_turns_x_to_y``, ``c_byproduct_after_s``;
       ``lsc_ffwd_checker``: ``c_issue_s``, ``c_issue_s_dagger``
   * - A conditional decided by a commit in mid-round, one behind a rotation,
       and one not taken that releases its patch
     - ``ffwd_arm_timing``
     - ``lsc_ffwd_checker``: ``c_cond_decided_by_commit``,
       ``c_cond_armed_after_transform_change``,
       ``c_cond_not_taken_release``
   * - A final record of an earlier session, and a non-final one, before the
       record of the running session
     - ``session_stale_record``
     - ``lsc_commit_checker``: ``c_stale_final_then_current``,
       ``c_stale_other_then_current``
   * - A seam word missing in the third of five merge rounds
     - ``erasure_late_round``
     - ``lsc_commit_checker``: ``c_erasure_third_of_five``

The commit checker also covers ``c_commit_prompt``, a final record that
finds its parity and end already in and commits at the next edge, so that
the twin of the proof property of that name is seen to trigger.

Some cover properties are looser than their point or are missing:

* The field values, the ranges written through partial strobes, the refusal
  pairs and the unlisted addresses one by one need the register map's own
  tables in the checker and are left to the tests.
* The feed-forward unit sees neither the phase nor the rotation, so a
  conditional decided in mid-round counts at any phase, and one behind a
  rotation counts as armed on a patch whose transform changed after its
  push.
* The frame sees S and S dagger as the same update, so the gate kind is
  covered at the issue port.
* A reset during a mask frame counts when ``mask_tvalid`` was high in the
  cycle before the reset, and a reset under a merge across the boundary when
  the parity checker followed a cross-instance pairing of the block in that
  cycle.


Cross-instance merges and back-to-back conditionals
===================================================

These tests run the two blocks linked, dut_a's east link to dut_b's west link,
and the reference model predicts both ends. For a cross-instance merge it
follows READY, GO and SPLIT-GO as they are seen on the link ports, predicts the
partner's mask frames and reports and the owner's settlement, timeouts and
outcome, and checks HELLO in the second cycle after every reset and the cycle in
which every control beat leaves. On a HELLO it cancels the pairings whose
merge has not started, breaks the others, splits a broken merge at the next
decision and retires the queued cross-instance instructions of the link. A
cross-instance split whose pairing has split or was cancelled or broken
leaves the queue when it heads it, and of two merges of one tag that request
in one decision only the older takes the tag. A retire changes no frame bit,
and every event that raises the link cause counts once in ``CNT_LINK_ERR``.
The stimulus draws the partner's half of every cross-instance parity and
flips some of its results, and the owner's half then realizes the chosen
outcome, so the decoder model returns the corrections of both halves.

The order of retires is free, and the cycle in which a retire leaves the
scheduler is not seen at the ports, so the model compares the retires as a
set. It opens a window for a retire when its instruction heads its queue, or
when the HELLO cancels its GO, and places the cycle in which it leaves from
then to 4 cycles later for every retire then open. The retire must commit at
most 3 edges after that cycle, and within the 24 cycles that the link
protocol specification gives (Reset and HELLO). A non-Pauli conditional that
a retire decides must therefore be valid at the issue port by the cycle after
the second edge from the end of that window, unless older beats hold the
port. Every retired ID must commit exactly once, with outcome 0 and
unreliable. In its window ``OUTCOME`` of that
ID may show its old value or the retired one, ``LOG_STATUS`` may count its
entry or not, and the log entry must carry the round of a cycle in which the
retire may have left.

``cor_tready`` may fall only in a cycle that follows an accepted final record
while a retire may be waiting, at most once for each retire and never in two
cycles in a row. Such a drop fixes the retire. It left the scheduler two
cycles before the drop and commits at the edge that ends the cycle after it.
When exactly one open retire can have left in that cycle, the model checks its
log round against that cycle, its ``OUTCOME`` in every cycle, and the commit
of the record beside it at its exact edge. A commit that may wait for a retire
whose cycle is not fixed is compared without its exact cycle, and every other
comparison stays on during the window. The model cannot demand a drop, because
it does not see the cycle in which a retire leaves, so a retire that commits
at its third edge without lowering ``cor_tready`` is caught only when the
test fixes that cycle.

A monitor bound into every block (``dv/tb/lsc_seam_monitor.sv``) measures
target (b) across the boundary from seam events that the parity checker
exports. It counts the edges from the edge that accepts the later of the two
halves' last seam beats to the edge at which the owner's joint parity reaches
the commit unit. The partner's monitor hands its half to the owner's through
the testbench package. A joint parity later than 7 edges is an error at once,
and every test prints the worst figure beside the local one, which the
checkers assert at 4 edges. A round with an erased half, a report that
missed the link timeout or the neighbor model as partner is counted as
untimed. The monitor also prints the edges from the partner's last seam beat
to the decode of its report at the owner.

The model checks issue timing exactly in every test. A conditional's beat is
due in the cycle after edge 2, where edge 1 is the commit that decides it or
the edge that ends its first armed cycle, and it must be valid then or in the
first later cycle in which the port is free of older beats. An older
conditional that is due is never passed by a younger one. Conditionals arm one
per patch and cycle. When another patch has had more than three instructions
queued in the 24 cycles before, the model allows exactly the 7 cycles of late
arming that the interface specification permits, and no more.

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
   * - ``random_cross``
     - Seeds 1 to 3, 3,000 rounds each. Every round may push a pairing on a
       random tag (dut_a owns tags 0 and 1, dut_b tags 2 and 3), ZZ or XX, on
       random patches and owner contexts, with its split and conditionals, at
       most two pairings a tag. Each block also pushes random local merges and
       splits, measures, rotations, idles and conditionals over every patch
       and context, with 25% backpressure on every output and 25% idle on
       every lane. Everything is checked by the reference model, and the run
       stops at the first mismatch, because the stimulus builds its seam
       results from the model's plan. A run of all 3,000 rounds took about 4
       minutes beside another run on a heavily loaded machine, measured with
       ``make build/sim/runs/random_cross.1.result``. ``+rounds=N`` sets
       another length.
   * - ``random_cross_d60``
     - ``random_cross`` with ``DEADLINE`` at 60 on both blocks, seed 1,
       1,500 rounds.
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

Round boundary cases
====================

These tests place a mask frame, a register write or a correction record in an
exact cycle around phase 0, where the decisions of the scheduler meet a late
frame or a commit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``late_frame_table``, ``late_frame_swap``
     - The mask sink holds the frame of a round so that it ends in phase 62
       on dut_a and in phase 4 of the next round on dut_b, where the frame
       after it is skipped. Meanwhile a patch is disabled with a rotation
       queued on it and another is enabled with a rotation waiting, or an
       unused context is moved and a map swap requested. The decisions of the
       next phase 0 must use the new table on dut_a and the old one on dut_b,
       and the swap must be made a round later on dut_b.
   * - ``commit_at_rotation``
     - A merge and its split both put X on a patch that then rotates twice.
       The split's final record is accepted in phase 63, so that it commits
       at the edge that starts the second rotation. The frame must end as I
       with the identity transform.
   * - ``ignored_fields``
     - Measures carry every role code in bits 38:37 and junk in patch B,
       link, tag and count, and a rotation and an idle count carry junk in
       every field from bit 56 to bit 16. Each must run as if those fields
       were 0, and every measure must commit.
   * - ``late_frame_table_hold``
     - Both blocks write the table change of ``late_frame_table``. The late
       frame of dut_a ends in phase 62, so the new table takes effect at the
       next phase 0. That of dut_b ends in phase 63, so its table waits a
       round and the decision at that phase 0 uses the old one.
   * - ``map_swap_close_phase63``
     - At ``DEADLINE`` 60 a measure on context 3 runs in round q. In phase 11
       of round q, slot 2, which belongs to no patch, is made an entry of
       context 3, a map swap is requested and a merge on context 3 is pushed.
       The swap must meet a conflict at phase 0 of round q+1 and be made at
       phase 0 of round q+2, after the measure's parity has closed at the
       edge that ends phase 63. ``MAP_CTRL`` must read 0 in phase 1 of round
       q+2, ``CNT_MAP_CONFLICT`` must stay at 1, and the mask of round q+3,
       the merge's first round, must hold slot 2.
   * - ``map_swap_close_phase63_removed``
     - The same, with slot 2 an entry of context 3 in the active bank that
       the shadow removes. The mask of round q must hold slot 2, and that of
       round q+3 must not.
   * - ``map_swap_close_phase62``
     - The input of ``map_swap_close_phase63`` at ``DEADLINE`` 59, where the
       parity closes in phase 62, with the same results.
   * - ``random_map_swap``
     - Random programs with measures run on both blocks for 1,000 rounds,
       seeds 1 to 3, while ``DEADLINE`` moves between 60, 59, 48 and 32. In
       phases 20 to 40 the test rewrites ``MAP`` words of busy and idle
       contexts, most often in the free slots above a patch and toward a
       context whose last active round is near, and requests a swap, so that
       swaps meet contexts whose parity closes at the edge that ends phase 63.
       The model must predict every mask and every ``MAP_CTRL`` read, and
       ``MAP_CTRL`` and ``CNT_MAP_CONFLICT`` must match it at the end.

Further link cases
==================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``link_hello_at_phase63_split``
     - The partner of a merge of length 3 resets in its first merge round, so
       that the owner decodes its HELLO in phase 63. The owner's split of the
       broken merge is still decided at the next phase 0, so the owner merges
       in two rounds and splits in the third.
   * - ``link_broken_merge_no_split``
     - dut_a owns a merge of length 3 whose split is not pushed, with
       ``DEADLINE`` at 30, and the HELLO of dut_b breaks it in phase 52 of the
       round whose phase 0 captured its first merge round, then in phase 53
       of merge round 1, then in phase 53 of the last merge round. The patch
       must show split in the round decided at the next phase 0, merge
       before it, and idle with the seam out of the mask after it. The merge
       must commit as unreliable in the round after its last active round,
       which is the round before the split or merge round 3 if that comes
       first, timed by a non-Pauli conditional at the issue port.
   * - ``link_late_partner_ready``
     - Two linked blocks at ``DEADLINE`` 60. dut_b's partner merge heads its
       queue on a free patch while a local split on its context closes in
       phase 63. It must reserve the context at the next phase 0 and send
       READY in phase 1 of that round.
   * - ``link_late_owner_go``
     - The same with dut_a's owner merge, whose partner's READY is latched.
       It must be granted at the next phase 0 and send GO in phase 1.
   * - ``link_settle_phase63_go``
     - Two linked blocks at ``DEADLINE`` 57. dut_b's seam of the split round
       of dut_a's first merge has no readout, so its erased report is decoded
       in phase 63 and the split round settles at the edge that ends it. The
       owner merge of another tag on the same context must send GO in phase 1
       of the next round.
   * - ``link_ready_freed_context``
     - With ``DEADLINE`` at 60 on both blocks, dut_b measures on context 0,
       whose parity closes in phase 63 of the next round, and a partner
       merge on context 0 waits behind it on a free patch. The partner must
       reserve the context and send READY at the phase 0 that follows, two
       rounds after the measure's round.
   * - ``map_swap_link_settle_phase63``
     - Two linked blocks at ``DEADLINE`` 60. dut_a's own seam words of the
       split round of its owner merge on context 1 have no readout, so the
       split parity closes erased and the round settles at the edge that ends
       phase 63 of the next round. In that round, new map entries of context
       1 are written, ``MAP_CTRL.SWAP`` is requested and a measure on context
       1 is pushed. ``MAP_CTRL`` must read 0 in phase 1 of the round after,
       with no map conflict counted or raised, and the mask of the measure's
       round, the one after that, must hold the new entries.
   * - ``map_swap_link_partner_phase63``
     - The same on the partner side. dut_b's seam words of the split round of
       its partner merge on context 1 have no readout, so that round closes
       at the edge that ends phase 63 and the split report leaves in the
       cycle after. dut_b must make the copy at that phase 0.
   * - ``link_hello_after_partner_capture``
     - dut_a partners a merge of the neighbor model on tag 3, context 3 and
       patch 1. The neighbor model resets so that dut_a decodes its HELLO in
       phase 1 of the round whose phase-0 edge captured the first merge
       frame. Merge round 1 must run, the pairing is broken, and dut_a must
       send no report after the HELLO and raise the link cause.
   * - ``link_timeout_lowered``
     - dut_b owns a merge of length 5 with the neighbor model, which sends
       no report, at ``DEADLINE`` 40 and ``LINK_TIMEOUT`` 200. Once merge
       round 1 has closed, ``LINK_TIMEOUT`` is written to 8. Later rounds
       time out before round 1 and settle one per cycle after it. Both IDs
       must commit as unreliable with six link errors.
   * - ``link_parity_report_late``
     - The partner's report of the merge's parity round, then of the split
       round, arrives one cycle after the link timeout. The owner must settle
       the round as erased, raise one link error and commit the operation as
       unreliable.
   * - ``link_joint_parity_latency``
     - Target (b) across the boundary. Each block owns a merge with the
       other, and every seam word of both halves arrives in the first phases
       of the readout window with ``DEADLINE`` at 48. Each owner must give the
       joint parity of the merge and of the split within 7 edges of the
       later half's last seam beat, long before phase ``D+3``, and the test
       fails unless both are timed.
   * - ``retire_under_records``
     - dut_a holds fifteen closed measures whose final records wait, and owns
       a merge whose GO takes its last commit entry. dut_b resets so that
       dut_a decodes its HELLO in phase 52, while the decoder model sends the
       fifteen final records in every cycle from phase 51 to phase 1 of the
       next round. Each retire may wait at most 2 cycles once it leaves the
       scheduler, so the merge must commit by the fourth edge after the HELLO
       and the split by the fourth edge after the merge, timed by a
       non-Pauli conditional on each ID at the issue port. Because a final
       record is accepted in every cycle in which a retire can wait, each
       retire must commit at its third edge and lower ``cor_tready`` once, in
       the cycle before that edge. Both log entries must carry the round of
       the HELLO.
   * - ``retire_alone_under_records``
     - dut_a owns a merge without its split, so the HELLO of dut_b in phase
       52 leaves one retire, while eight final records are accepted back to
       back around it. The retire must lower ``cor_tready`` once and commit at
       the next edge, and the reference model, which can tell the retire from
       the drop alone, checks its log round and ``OUTCOME`` from the cycle in
       which it left the scheduler.

Coverage closing tests
======================

These tests reach cover points that the other tests leave unreached. They are
checked by the reference model like every other test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``strobe_writes``
     - Every read-write register written through each byte strobe alone,
       with the range checks at and beside their limits.
   * - ``clear_beside_events``
     - Clears of the decoder cause and of ``CNT_DECODER_ERR`` from 10 cycles
       before to 8 cycles after a dropped record.
   * - ``counter_resaturation``
     - ``CNT_BEAT_TAG`` and ``CNT_DECODER_ERR`` saturated, cleared and
       counting again.
   * - ``reset_lengths``
     - Resets of 1 to 12 cycles on each block alone, with lane beats and a
       record offered inside the reset and in the cycle in which it ends.
   * - ``measure_reuse_timing``
     - A measure that reuses the ID of a measure about to commit, pushed from
       6 cycles before to 4 cycles after the final record that commits it.
   * - ``log_read_at_commit``
     - The log filled to 32 entries, then read beside further commits from 6
       cycles before to 6 after.
   * - ``irq_enable_alone``
     - Late round, map conflict and log overflow raised, with ``irq`` driven
       through each of their enables alone.
