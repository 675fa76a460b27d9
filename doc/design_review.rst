=============
Design review
=============

Before design work started, the architecture plan was reviewed by engineers
who had no part in writing it. They worked concrete cases through the plan,
such as operations that meet on the same state, full queues, and errors and
resets in the middle of an operation, and they recomputed its budgets. Only
faults that could be shown with a failing case were reported. Rows 1 to 19 are
those findings. Rows 20 to 25 were found later by reading the plan against the
specification, and rows 26 and 27 by the verification of release 1.0. Rows 28
to 33 are findings of an independent review of the record timeout and the
not-decoded bit against the specifications. They are handled the same way.

Each row gives the failing case, its severity, how the design avoids it, and
the test in ``dv/tests/tests.list`` that would fail without the fix. A fault is
serious when it can corrupt an outcome, the frame or the round cadence, or
hang the block, and minor otherwise. A test that currently fails is also
listed, with its reason, in ``dv/tests/known_issues.list``.

The rules of the rows about cross-instance merges are settled in the link
protocol specification, whose models were checked before the link logic was
written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - A merge runs in rounds 11 to 13 and splits in round 14, and the mask of
       round 15 still activates the seam. The mask took every open context,
       and a context stays open until its last parity has closed.
     - serious
     - A context is active in the rounds whose mask holds its map entries and
       open until its last parity closes. The mask and the parity round follow
       active, while context reuse and the map swap check follow open.
     - ``seam_after_split``
   * - 2
     - With two free commit entries, four merges at the heads of their queues
       all start, or two merges that name context 0 both open it, because each
       patch checked for a free entry on its own.
     - serious
     - One grant step at phase 0 ranks the requests by push age, grants each
       context to one request at most, and grants no more merges, splits and
       measures than the free entries counted at phase 0.
     - ``grant_limits``
   * - 3
     - A rotation of distance 7 is followed by a conditional S on ID 5, which
       has already committed. The conditional armed when it reached the head
       of its queue, which happens as soon as the rotation starts, so S went
       out before the rotation's rounds. A conditional that was not taken also
       held its patch for good.
     - serious
     - A non-Pauli conditional arms only when its patch has no operation in
       the current or the decided round. It holds the patch until it is
       decided and, if taken, issued, and it releases the patch when it is not
       taken. The issue latency is counted from the later of commit and
       arming.
     - ``ffwd_arm_timing``, ``arm_latency``
   * - 4
     - With 15 of 16 commit entries busy, the owner sends SPLIT-GO, a local
       measure takes the last entry at the next boundary, and the two
       instances fall out of step, because the context and entry were taken
       only at the start.
     - serious
     - The partner reserves its context when it sends READY,
       and the owner reserves its context and commit entry when it sends GO,
       so the promised start cannot fail.
     - ``link_split_entry_reserved``
   * - 5
     - The owner resets after GO, and the partner stays merged waiting for a
       SPLIT-GO that never comes. The partner resets after READY, and the
       stale READY pairs the next merge on that tag, shifting every later
       pairing. A READY sent into a reset is lost.
     - serious
     - HELLO clears all handshake state of its link, a partner that holds
       repeats READY every round, and a stale READY never pairs. The link
       protocol was model-checked before the link logic was written.
     - ``link_reset_owner``, ``link_reset_partner``, ``link_stale_ready``,
       ``link_go_into_reset``
   * - 6
     - The decoder stalls past 128 cycles, the buffer of round k+2 never
       reopens, and its deadline then reads the data of round k-1 as fresh
       results with no erasures.
     - serious
     - A round whose buffer cannot be reused in time is lost. Every expected
       word is an erasure and its event frame has the lost flag and zero
       events. The erasure vector and round number are kept per buffer.
     - ``lost_round``
   * - 7
     - With D = 40 the last seam word is accepted in phase 39, but the parity
       closed at phase 40 while that word was still in the three-stage
       pipeline, so the outcome is unreliable although the word counted.
     - serious
     - A beat counts if it is accepted before phase D, and erasures and parity
       completion are taken at phase D+3.
     - ``deadline_edge``
   * - 8
     - Rounds 65,535 and 0 both used buffer 0, because the buffer was the
       round number modulo 3, and the events of round 0 read as zero.
     - serious
     - A separate buffer pointer steps 0, 1, 2 at every boundary.
     - ``round_wrap``, ``reset_mid_traffic``
   * - 9
     - One commit decides up to eight armed non-Pauli conditionals. With the
       first issue valid after edge 5, only two of them meet the six-cycle
       target.
     - serious
     - The commit is taken at edge 1 and the first issue is valid after edge 2,
       so five of a burst meet six cycles. Six to eight cannot, because the
       port takes one issue per cycle, and the specification says so.
     - ``issue_latency``, ``cond_back_to_back_multi``,
       ``cross_issue_latency``
   * - 10
     - A byproduct committed in the cycle in which a rotation starts landed as
       X where Z was right, and a Pauli conditional did not record the basis of
       its patch.
     - serious
     - Updates are adjusted against the transform before the edge and applied
       together, and a rotation or S of the same cycle acts after them. A
       conditional records the transform when it arms.
     - ``commit_at_rotation``, ``rotate_frame``, ``pauli_conds``,
       ``frame_s_gate``
   * - 11
     - A seam word is erased in the third round of a merge of distance 5, and
       the merge commits as reliable although its correction was decoded
       across that round.
     - serious
     - An erasure of a context's word in any active round sets unreliable, and
       a commit waits for the end of the active rounds.
     - ``erasure_late_round``
   * - 12
     - A split named only its context, so it entered no patch queue and could
       start ahead of the instructions before it.
     - minor
     - A split names its patches and enters both queues.
     - ``regs_push_refusal``, ``merge_zz``
   * - 13
     - A cross-instance merge lasted for the owner's distance even when the
       partner's patch was larger.
     - minor
     - READY carries the partner's distance, and GO carries the
       larger of the two.
     - ``link_merge_length``
   * - 14
     - A deadline written in the middle of a round could skip or repeat a
       deadline.
     - minor
     - The deadline, the link timeout and the patch table are shadowed and take
       effect at phase 0.
     - ``regs_shadow``, ``patch_table``
   * - 15
     - A mask frame still being sent at phase 0 mixed the inputs of two
       rounds.
     - minor
     - A frame captures its inputs when it starts, and map swaps and patch
       table updates wait while a frame is being sent.
     - ``mask_late``, ``late_frame_swap``, ``late_frame_table``
   * - 16
     - A duplicate beat passed on to the parity unit cancelled its word.
     - minor
     - Only beats written to the round buffer reach the parity unit.
     - ``readout_beats``, ``regs_irq``
   * - 17
     - A conditional pushed in the cycle in which one of its IDs commits
       missed that commit and waited for good.
     - minor
     - The lookup at push takes the commit of the same cycle.
     - ``push_at_commit``
   * - 18
     - The map select and the masked reduce in one pipeline stage were
       marginal at the slow corner.
     - minor
     - They are two stages with the same total latency.
     - parity latency assertions in every test, and ``make synth`` for timing
   * - 19
     - A link timeout shorter than the link's own latency gives spurious
       erasures.
     - minor
     - ``LINK_TIMEOUT`` is at least 8, and a smaller write is refused.
     - ``regs_access``, ``link_timeout_minimum``, ``link_report_timeout_tie``
   * - 20
     - An issued S did not change the Pauli frame, although S maps X to Y, and
       an update from an operation that started before the S and committed
       after it was adjusted only for Hadamard.
     - serious
     - Each patch keeps a Clifford transform for H and S. An issued S
       multiplies it, and a late update is adjusted by the transform taken at
       its start and the one at its commit.
     - ``frame_s_gate``, ``rotate_frame``
   * - 21
     - Non-Pauli conditionals armed only at phase 0, so a conditional behind a
       rotation armed during its last round, a round too early, and one
       decided by a commit in mid-round waited up to 62 cycles.
     - serious
     - A non-Pauli conditional arms in the first cycle in which it heads its
       queue and its patch has no operation in the current or the decided
       round.
     - ``ffwd_arm_timing``, ``arm_latency``
   * - 22
     - A cross-instance merge commits as reliable after the partner lost later
       rounds, through a partner reset or a later partner deadline.
     - serious
     - The partner reports every active round as clean or
       erased, the owner ends the active rounds only after the last report or
       the link timeout, and a missing report counts as an erasure.
     - ``link_late_partner_round``
   * - 23
     - A correction record owed from before a reset commits a new operation
       that reuses its ID.
     - serious
     - ``CTRL.SESSION`` is sent in every event header and returned in every
       record, and a record with another session number is dropped as a
       decoder error.
     - ``session_stale_record``, ``decoder_errors``
   * - 24
     - Two tiles that each act as partner for the other's merge on the same
       context hold their reservations and wait for each other for good.
     - serious
     - A cross-instance instruction takes its context only when no older
       queued instruction names it, as the link protocol specification
       settles.
     - ``link_shared_context_order``
   * - 25
     - HELLO after a neighbor reset cancels a merge whose mask was already
       captured, so a seam is driven with no context collecting it.
     - serious
     - A merge counts as started once its mask is captured,
       and the owner completes it as unreliable.
     - ``link_hello_after_capture``
   * - 26
     - The decoder stalls for 40 rounds, longer than the queue of 8 closed
       rounds, so the event frames of the rounds that did not fit carry no
       operation IDs and 16 operations never get a record. They hold all 16
       commit entries, and every later merge, split and measure waits until
       the controller is reset. A reset of the decoder alone strands
       operations in the same way.
     - serious
     - An operation whose final record has not come by the first phase 0
       that lies at least ``RECORD_TIMEOUT`` boundaries after its last active
       round closed times out and commits as if the record had come then, with
       the unreliable flag set. The timeout raises the decoder cause and counts in
       ``CNT_RECORD_TIMEOUT``.
     - ``record_withheld_t1``, ``record_withheld_mid``,
       ``record_withheld_reset``, ``record_stall``,
       ``record_timeout_beside_retire``
   * - 27
     - After a reset of the decoder alone, or in a window over capacity, the
       decoder sends a final record with no flip for an operation that it did
       not decode, and the operation commits as reliable with its raw parity.
     - serious
     - The decoder sets the not-decoded bit (bit 12) in every record of an
       operation that it did not decode, and a record taken with that bit
       makes its operation unreliable.
     - ``not_decoded_final``, ``not_decoded_not_final``,
       ``not_decoded_all`` (controller), ``records_not_decoded``
       (decoder)
   * - 28
     - With ``RECORD_TIMEOUT`` at 256, a measure with ID 5 has its active
       round in round 100, and the host holds the decoder's output back from
       round 90 to round 400. The measure times out at phase 0 of round 357,
       software pushes ID 5 again, and the decoder's final record of the old
       measure arrives in round 401. It is taken for the new operation, which
       commits as reliable with the wrong outcome before its own correction.
     - serious
     - A timeout commit sets the owed bit of its ID (``OUTCOME`` bit 4), and
       a push of an owed ID is refused as ID busy. A final record of the ID in
       the running session is dropped and clears the bit, and a write of 1 to
       ``RECORD_TIMEOUT.CLEAR_OWED`` clears every owed bit.
     - ``record_owed_push``, ``record_owed_session``
   * - 29
     - In the case of row 28 without the reuse, the measure commits in round
       357 and its correction arrives in round 401 and is dropped, so the
       operation commits before its final correction. The decoder states its
       latency only without a backlog, so no value of ``RECORD_TIMEOUT`` is
       safe for every backpressure.
     - serious
     - Accepted and stated in the interface (Commit). Keeping the operation in
       flight until its record comes would bring back the hang of row 26, so
       it commits with the unreliable flag, the late record is dropped and
       counted, and row 28 keeps that record away from a later operation.
     - ``record_owed_push``, ``record_withheld_t1``
   * - 30
     - An operation is stranded by a reset of the decoder, and software then
       lowers ``RECORD_TIMEOUT`` from 256 to 64 after 110 rounds. A count that
       must equal the timeout never meets it again, so the entry is held until
       reset, and 16 such entries stop every merge, split and measure.
     - serious
     - The count of boundaries is compared as at least the timeout, so a
       lowered timeout times out every waiting operation that it has passed
       at the next phase 0. A write completed in a phase-0 cycle applies from
       the next phase 0.
     - ``record_timeout_lowered``
   * - 31
     - Fifteen operations time out at one phase 0, and the final record of
       another is accepted in phase 2 and decides an armed non-Pauli
       conditional. The interface did not say whether that commit may wait
       behind the timeouts, so a model could not predict its commit edge, the
       log order or the issue cycle.
     - minor
     - A record that completes its operation commits at the edge after the
       one that accepts it, a complete operation whose record came goes
       before any timed-out one, and retires keep their edges. The timeouts
       take the other cycles and all commit by phase 48 (by phase 33 in this
       design).
     - ``record_timeout_burst``, ``record_timeout_beside_retire``
   * - 32
     - A retire's edge 0 ends phase 63, a final record is accepted in phase
       63 and another operation times out at phase 0. The interface left open
       whether a timeout counts as an accepted record for the retire's rule
       and for ``cor_tready``, so the retire's commit edge and ``cor_tready``
       in phase 1 could not be predicted.
     - minor
     - A timeout is not a record. A retire counts a timeout commit as another
       commit, as stated under Cross-instance merges, and ``cor_tready``
       follows the records alone.
     - ``record_timeout_beside_retire``
   * - 33
     - A write that clears ``CNT_RECORD_TIMEOUT`` or ``IRQ_STATUS`` in the
       cycle after a timeout's commit edge gives 0 or 1, because the cycle of
       the timeout's count and cause was not given.
     - minor
     - The count and the cause are events of the cycle after the commit
       edge, under the rules for counters and causes of the Registers
       section.
     - ``record_timeout_clear``

Decoder
=======

The decoder plan was reviewed in the same way before its design started, and
rows D1 to D6 are those findings, each fixed in the plan that the decoder
interface specification follows. The specification was then reviewed again by
a reviewer who had no part in it, against the requirements and the plan, and
rows D7 to D18 are that review's findings. Rows D19 and D20 were found later
by the system test, and rows D21 and D22 by an independent review of the
not-decoded bit. Each row names the test in
``dv/dec/tests/tests.list`` that would fail without its fix. A finding that
is not fixed yet is listed in ``dv/dec/tests/known_issues.list`` with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 36 16

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - D1
     - A memory of four distance-15 patches with no error loses round ``r``.
       The controller sends zero events for it and reads its results as 0,
       so the events of ``r + 1`` are raw results, and each cluster's parity
       becomes a raw stabilizer value with hundreds of false defects.
     - serious
     - The ingest unit keeps each slot's running result. A lost layer is
       decoded with every word erased and results of 0, its event bits taken
       as the running results before it.
     - ``lost_round_quiet_memory``
   * - D2
     - A slot with FRESH clear enters the mask again in round ``r``, and two
       X errors before ``r`` leave one defect whose cheapest path is a time
       edge down to the never-measured ``(s, r - 1)``, so the frame flip is
       wrong for a weight-2 error.
     - serious
     - A time edge up from ``(s, r)`` exists only when ``s`` is in the mask
       of round ``r``, so there is none below a slot's first measured round.
     - ``patch_prepared_again``, ``patch_prepared_again_late_errors``
   * - D3
     - A merge splits in round ``q`` and the next merge on the same seam
       starts in ``q + 1``. The seam slots were in the mask of ``q``, so they
       became detectors comparing a new random value with the old one, and
       about half of them became defects with no error.
     - serious
     - A round is also fresh for a slot when the header lists an operation
       whose table entry opens the slot's seam.
     - ``remerge_after_split_zz``, ``remerge_after_split_xx``
   * - D4
     - A context moves from one seam to another every ``d + 1`` rounds, and
       with contexts named per slot in the graph, a merge is decoded on the
       wrong seam or a bank in use is rewritten.
     - serious
     - The graph holds every seam with a fixed seam number, and the operation
       table gives each operation ID its seam and opens flag.
     - ``context_moves_between_seams``
   * - D5
     - The decoder alone is reset for a round under traffic, and a mask input
       with a ready stalls the sequencer's stream, so the controller skips a
       frame and every patch loses a round.
     - serious
     - The mask input is a monitor with no ready. After reset it waits for a
       last beat, and a frame it cannot keep is counted and dropped.
     - ``mask_stream_never_stalls``, ``reset_under_traffic``
   * - D6
     - An erased word in round ``r`` gave both time edges of ``(s, r)``
       weight 0 and merged clusters across a known result.
     - minor
     - Only the time edge up from ``(s, r)`` has weight 0.
     - ``erased_word_edge_up``
   * - D7
     - The mask frame of round 20 is dropped but its event frame is normal.
       The layer is stored as lost, so its events are replaced by the running
       results and the running results are cleared, although the controller
       sent real events. Every X stabilizer whose result is 1 then gives a
       false defect, in this round and at every later lost round.
     - serious
     - A frame with no mask frame keeps its event bits and the running
       results, takes the previous mask and has every word erased. Only the
       controller's lost flag and a malformed frame give a lost layer.
     - ``no_mask_nonzero_results``
   * - D8
     - A reset of the decoder alone, a round gap or ``CTRL.FLUSH`` under
       traffic clears the running results and the previous mask while the
       controller goes on, so a later lost round or a FRESH-clear slot is
       compared with a wrong result.
     - serious
     - Not fixed yet. The fix keeps the running results across a host flush
       and marks them unknown after a reset or a gap until the controller's
       next lost round or session change.
     - known issue ``decoder_flush_results``
   * - D9
     - The decoder is reset after it has taken beat 5 of an event frame, and
       the next beat it takes is read as a header, so records go out for
       operation IDs made of event bits.
     - serious
     - After a reset and after a frame cut at its 18th beat, the input drops
       beats up to the next ``ev_tlast`` without counting them.
     - ``reset_in_event_frame``, ``long_event_frames``
   * - D10
     - ``C`` changes from 4 to 2 between windows, and a window origin of
       ``kC`` decodes two layers again and sends their records twice.
     - serious
     - Each window starts ``C`` layers after the one before it, with the
       ``C`` that window used. The commit unit always starts a window at the
       oldest stored layer.
     - ``window_resize``
   * - D11
     - With ``B = 0`` a committed time edge up from the top layer goes to the
       boundary and carries nothing, so a wrong result at the window edge
       leaves a lone defect in the next window that can flip the frame.
     - serious
     - ``B`` runs from 1 to 16, and a ``CTRL`` write with ``B = 0``
       completes with ``pslverr`` and changes nothing. Without a buffer
       layer, a measurement error in the top layer on a slot with ``BND`` set
       cannot be told from a data error on its boundary edge, so no carry
       rule decodes both. Every committed time edge up from the last
       committed layer is carried, a flush clears the carry, and in the top
       layer the boundary edge ranks before the edge up as a cluster's root
       edge, which sets the frame label in a flush window.
     - ``decoder_carry_b0``, ``decoder_b0_boundary_seam``, ``regs_errors``
   * - D12
     - The controller is reset twice under traffic and four stale mask frames
       of rounds that never come fill the keep, so every later frame is
       dropped and every layer is lost.
     - serious
     - Every event frame of round ``r``, paired or not, releases the kept
       frames whose round is not one of ``r + 1`` to ``r + 4``.
     - ``stale_masks_after_round_restart``, ``mask_release_window``
   * - D13
     - After a reset of the decoder alone, the graph must be written again
       and checked (at least 177 rounds), and the operation table is empty,
       so outcomes and frame flips are wrong meanwhile and records of
       dropped layers never come.
     - serious
     - The interface states what a reset clears. A record of an operation
       whose table seam is 0, whose layer recorded no active bank or whose
       window was over capacity has the not-decoded bit set, and the
       controller commits it as unreliable. The controller's record timeout
       ends the operations of the layers that the reset dropped. Not fixed
       yet for the frame: a window with no bank sends its beat with no flip
       and nothing marks it.
     - ``records_not_decoded``, known issue ``decoder_reset_blind``
   * - D14
     - Two lost rounds in a window of four distance-15 patches give over
       1,024 defects with no physical error, so the window commits nothing.
     - serious
     - Not fixed yet. The fix counts capacity after the first closure over
       zero-weight edges.
     - known issue ``decoder_lost_capacity``
   * - D15
     - ``frm_tready`` tied low stalls the decoder after 16 commit steps, and
       then the event input for good.
     - serious
     - The interface says where frame beats go and that ``frm_tready`` must
       be tied high when they are not used.
     - ``outputs_stalled``
   * - D16
     - The latency bound cannot hold for a window near capacity at
       ``C = 1``.
     - minor
     - The bound is stated for windows that decode within ``C x 64 - 64``
       cycles, with both outputs ready.
     - ``record_latency``
   * - D17
     - The host cannot tell when a stored layer stops listing an operation,
       so the rule on rewriting its table entry cannot be followed.
     - minor
     - The rule now ends when the operation's record is taken on ``rec``.
     - ``context_moves_between_seams``
   * - D18
     - No register shows whether stored layers still use a bank, so a host
       finds out by refused writes, each counted and raising the graph cause.
     - minor
     - Not fixed yet. ``STATUS`` shows the active bank and a pending swap.
     - known issue ``decoder_bank_status``
   * - D19
     - The controller's erasure beat has one bit for each 16-slot word, and
       the decoder read bits 15:0 as 64-slot words, so an erased controller
       word gave weight 0 to the time edges of the wrong 64 slots and words
       16 to 63 were ignored. Found by the system test's author reading both
       interfaces.
     - serious
     - The decoder reads all 64 bits, one for each 16-slot word.
     - ``erasures``, ``erasures_high_words``
   * - D20
     - After a reset only part of a bank is written again, and the swap check
       counted the listings that the old words of entries without VALID still
       hold, thousands of them where a RAM starts with random contents.
     - minor
     - Listings of an entry without VALID are neither used nor counted.
     - ``closure_irq_causes``, ``sys_graph_after_reset``
   * - D21
     - The layer store is full, so ``ev_tready`` is low for 6 rounds from
       round ``r``, and the mask frames of ``r + 4`` and later are dropped
       because only 4 are kept. A merge that starts at ``r + 5`` is taken
       with the previous layer's mask, which has no seam, and every word
       erased, so its record has flip 0 and no mark, and the controller
       commits the raw parity as reliable. A malformed frame, which the
       decoder takes as a lost round while the controller does not, gives
       the same.
     - serious
     - Every operation listed in a layer with no mask frame or a malformed
       frame has the not-decoded bit set. A layer lost by its header alone
       is not marked, because the controller reads its results as zero, as
       the decoder does, and commits its operations as unreliable.
     - ``records_no_mask_frame``, ``records_malformed_frame``
   * - D22
     - Window ``k`` is over capacity, so its carried defects are cleared. A
       measurement error on seam slot ``s`` in layer ``t + C - 1`` leaves a
       lone defect at ``(s, t + C)``, the bottom of window ``k + 1``, and
       every edge that can match it flips the result of ``(s, t + C)``, so a
       measure listed in that layer is committed as reliable and wrong.
     - serious
     - The window after a window over capacity has the not-decoded bit set
       in every record, and so does each later window while the window
       before it was marked and committed a time edge up from its last
       committed layer, because the lone defect can be matched up and carried
       on. Marking only the next window left a measure and a split in the
       window after it flipped with no error. A flush ends the mark. The
       frame beats of marked windows carry their flips with no mark.
     - ``records_after_over_capacity``
