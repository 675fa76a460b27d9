=================
Decoder test plan
=================

The decoder's top-level testbench (``dv/dec/tb``, top module ``lsc_dec_tb``)
drives one ``lsc_dec_top`` through its flat ports. Bus-functional models
drive the APB host, the mask stream and the event stream, and two sinks take
the record and frame streams with random backpressure. A reference model,
written from the interface specification, is fed from monitors at the ports:
it sees every mask frame and every event frame as the decoder delimits them,
and every register write that it needs, in the order in which they complete.
A mask frame that ends in the cycle of an event frame's last beat reaches the
model after that event frame, unless 4 mask frames were kept before that
cycle, so that the model applies the order that Mask frames gives.
A scoreboard compares every record and every frame beat that the decoder
sends with the model's prediction, in order. Tests compare the counters and
``IRQ_STATUS`` with the model when a run ends.

The stimulus comes from a tile builder and an error injection that keeps the
truth. The builder places rotated surface-code patches of distance 3 to 15 and
the seams between them on the 1,024 slots and writes the graph table. The
error injection forms each round's mask and event frames as the controller
would, with data errors, measurement errors, erased words and lost rounds that
it draws or that a test names, and it records the true time-like flip of every
listed operation and the true observable flips. Where a test keeps the error
weight of every patch at most (d-1)/2 within any window, it also requires
every record and the XOR of all frame beats to agree with that truth.

Every draw comes from ``$urandom`` on the seed of the run, so a test name and a
seed repeat a run exactly. After power-up the graph RAMs can hold anything, and
a swap check reads the listings of every entry, so every test writes all 1,024
entries of a bank before it swaps to it.

Running the tests
=================

``make test BLOCK=dec`` runs every line of ``dv/dec/tests/tests.list``, a test
name and a seed a line, in the simulator and in Verilator. A test that fails
and stays in the suite is listed with its reason in
``dv/dec/tests/known_issues.list``, and its failure does not fail the target.

To run one test by hand, give the simulator ``-f rtl/lsc_dec_sram_models.f
-f rtl/lsc_dec.f -f rtl/lsc_dec_checkers.f -f dv/lsc_dec_tb.f``, the top
module ``lsc_dec_tb`` and the plusargs ``+test=NAME`` and ``+seed=N``. Each
test prints its progress with the cycle number and ends with ``PASS NAME`` or
``FAIL NAME``. A cycle watchdog ends a hung test with ``FAIL`` and prints the
state of the streams. ``keeps_up`` takes ``+rounds=N`` to run fewer rounds
while you debug. A run ends once every predicted beat has been taken, or
once no beat has come for 600,000 cycles, and ``+drain_idle=N`` changes that
limit. ``+verbose`` makes the model print every window's defects and
corrections, and a build with ``+define+LSC_DEC_TRACE`` prints the design's
window starts and correction edges beside them. The trace reaches into the
design's unit interfaces, so the default build leaves it out.

Checks in every test
====================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Rule of the interface specification
   * - Every record and frame beat equals the model's, in order, and none is
       missing or extra when the test ends
     - Records, Frame beats, The decoding problem
   * - A record or frame beat that is offered stays offered and unchanged
       until it is taken
     - Ports (stream handshake)
   * - ``ev_tready``, ``rec_tvalid``, ``frm_tvalid``, ``pready``,
       ``pslverr`` and ``irq`` are low in reset, from its first cycle, and in
       the cycle that leaves it, and known outside it
     - Reset
   * - ``ev_tready`` stays high inside an event frame, so that the input
       holds off a header only
     - Flow control
   * - Every access completes with no wait state, a ``GRAPH_DATA`` read within
       4 cycles
     - Registers
   * - ``pslverr`` of every ``CTRL`` and ``GRAPH_DATA2`` write equals the
       model's range check and in-use rule
     - Registers, Swaps

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - What it checks
     - Specification rule
   * - ``regs_reset_values``
     - Reset value of every register, ``pslverr`` on unlisted and unaligned
       offsets, nothing changed by them
     - Registers
   * - ``regs_header``
     - Offsets, reset values, field shifts and masks, causes and sizes of
       ``sw/lsc_dec_regs.h``, read as text, against the register table
     - Registers, Interrupts, Sizes
   * - ``regs_access``
     - Read-write fields and reserved bits, ``CTRL`` over its range,
       ``FLUSH`` reading 0, ``GRAPH_DATA2`` stepping the slot within its bank,
       ``OP_DATA`` stepping ``OP_ADDR``, ``GRAPH_SWAP`` pending bit and
       ``STATUS`` while a swap waits for its round
     - Registers, Graph window, Operation table, Swaps
   * - ``regs_strobes``
     - Writes byte by byte, and a strobed byte that makes ``CTRL`` illegal,
       among them ``B = 0`` alone and with ``FLUSH``
     - Registers
   * - ``regs_errors``
     - ``CTRL`` out of range (``C`` or ``B`` of 0 or over 16, and ``B = 0``
       with ``FLUSH``), writes to read-only registers, unlisted
       offsets, ``GRAPH_DATA2`` to a bank named by a pending swap, refusals
       counted in ``CNT_GRAPH_REFUSED`` with the graph cause and leaving
       ``GRAPH_ADDR`` unchanged
     - Registers, Swaps
   * - ``regs_irq``
     - ``IRQ_STATUS`` write-one-to-clear, ``IRQ_ENABLE``, ``irq`` one cycle
       after a change, and a cause raised one edge before, at and after the
       access edge of its clearing write
     - Interrupts
   * - ``regs_first_cycle``
     - A ``CTRL`` write and a read in the first cycle after resets of 1, 2 and
       3 cycles, with ``pprot`` set
     - Reset, Registers
   * - ``graph_write_swap``
     - A second bank written under traffic and swapped in at a named round,
       ``STATUS`` before and after, decoding with the bank each layer
       recorded
     - Swaps, The decoding problem
   * - ``graph_second_swap_refused``
     - A swap request replaced while pending, refused writes to the active
       bank, to a pending bank and to a bank that stored layers still name,
       and an accepted write once the last of them is released
     - Swaps
   * - ``graph_swap_late``
     - A swap named only 10 rounds ahead, whose check ends 80 rounds after the
       request, taken by the first layer stored after the check
     - Swaps
   * - ``graph_asymmetric_listings``
     - Asymmetric, self, repeated and invalid-slot listings counted once each
       in ``CNT_ASYM`` by the check, and left out of decoding
     - Graph table, Swaps
   * - ``memory_d3_quiet``, ``memory_mixed_sparse``, ``memory_weight_bound``
     - Memory on one to three patches of distance 3 to 11 with errors of weight
       at most (d-1)/2 per patch and window, against the model and the truth
     - The decoding problem
   * - ``memory_d15_four_noise``, ``memory_random``
     - Four distance-15 patches at 0.1% noise, and random tiles of one to four
       patches on random ``C`` and ``B`` with stream gaps and backpressure,
       against the model, with the agreement with the truth printed
     - The decoding problem, Flow control
   * - ``merge_split_zz``, ``merge_split_xx``, ``merge_split_zz_d9``,
       ``merge_split_xx_d7``
     - Merges and splits over a ZZ or an XX seam, with a measure listed in
       a merged round, against the model and the truth
     - Operations and frame, Detectors
   * - ``surgery_random``
     - Random merges, splits and measures over three seams of four patches
     - Operations and frame
   * - ``erasures``
     - Erased 16-slot words in many rounds
     - Edges
   * - ``erasures_high_words``
     - One of the erasure bits 16 to 18 set in every round, on patches placed
       above slot 255, in noise, against the model
     - Event frames, Edges
   * - ``lost_rounds``
     - Lost rounds, one alone and two in a row
     - Detectors
   * - ``event_without_mask``
     - Event frames whose mask frame was never sent, stored as lost with the
       previous mask and counted in ``CNT_NO_MASK``
     - Event frames
   * - ``malformed_event_frames``
     - Frames of 9, 21 and 1 beats and one with no ``ev_tlast``, delimited,
       counted and stored as lost, with the input counters compared after
       each of them
     - Event frames
   * - ``malformed_mask_frames``, ``mask_frames_ahead``
     - Mask frames of 16, 18 and 2 beats, and a fifth kept mask frame,
       dropped and counted in ``CNT_MASK_DROP``
     - Mask frames
   * - ``unpaired_frame_releases_masks``
     - An event frame of a round with no kept mask frame releases the kept mask
       frames of the rounds before it, whose event frames then have no mask
     - Mask frames, Event frames
   * - ``round_gap``, ``session_change``
     - A missing round and a new session number, each flushing what is stored
       and counted in ``CNT_FLUSH``
     - Gaps and sessions
   * - ``ctrl_flush``
     - ``CTRL.FLUSH`` after single rounds and twice in a row
     - Gaps and sessions, Sliding window
   * - ``window_over_capacity``
     - Windows over capacity at 3% noise on four distance-15 patches
     - Capacity
   * - ``operation_seam_zero``
     - Operations whose table seam is 0, with and without opens
     - Operations and frame
   * - ``window_c1_b1``, ``window_c16_b1``, ``window_c1_b16``,
       ``window_c16_b16``, ``window_c7_b3``, ``window_resize``
     - ``C`` and ``B`` at the ends of their ranges, ``W = 32``, and a change
       of ``CTRL`` between two runs
     - Sliding window
   * - ``outputs_stalled``
     - Record and frame outputs held off until the layer store fills and
       ``ev_tready`` falls, with the mask stream running on
     - Flow control
   * - ``decoder_header_hold``
     - 24 two-beat malformed frames back to back with no mask frame, 8 whole
       frames each after its mask frame while the short ones are still being
       stored, 12 two-beat frames each after its mask frame, then whole frames
       every round. Fewer than 64 frames are sent in all, so ``ev_tready``
       must never hold a header, and ``CNT_MALFORMED`` reads 36 and
       ``CNT_NO_MASK`` 24.
     - Flow control, Event frames
   * - ``stress_random``
     - Merges and splits over three seams, errors, erased words, lost rounds,
       missing mask frames, a session change, ``CTRL.FLUSH``, a short frame,
       random ``C`` and ``B``, stream gaps, backpressure and a record stall,
       all drawn in one run
     - The decoding problem, Event frames, Gaps and sessions, Flow control
   * - ``reset_under_traffic``, ``reset_one_cycle``
     - A reset of the decoder alone during an event frame, once ``STATUS``
       shows a window running, then a register read, a mask beat, an event
       beat and both ready lines in the first cycle after it, and the graph
       written again under traffic
     - Reset
   * - ``reset_with_beats_waiting``
     - A reset of the decoder alone while a record and a frame beat wait at
       stalled outputs and ``irq`` is high. Every handshake output and
       ``irq`` must be low just after ``rst_n`` falls, before an edge has
       sampled it, and no beat may come out after the reset
     - Reset
   * - ``reset_outputs_waiting``
     - A reset while a record and a frame beat wait with both ready lines
       low, then three resets at random points of the traffic with 40%
       backpressure. Just after every falling edge from the first cycle with
       ``rst_n`` low to the cycle in which it returns high, ``ev_tready``,
       ``rec_tvalid``, ``frm_tvalid``, ``pready``, ``pslverr`` and ``irq``
       must be low. After the first reset a register read, a mask beat and an
       event beat come in the first cycle, and ``ev_tready`` must be high in
       it
     - Reset
   * - ``not_decoded_seam_zero``, ``not_decoded_no_bank``,
       ``not_decoded_over_capacity``
     - The not-decoded bit and a flip of 0 in the records of operations with
       seam 0, of the layers stored after a reset until the swap that
       follows it, and of the windows over capacity that random event bits
       in eight layers of four distance-15 patches cause, and the bit clear
       in every other record. Each test checks the bit against the rule
       itself as well as against the model
     - Records, Capacity
   * - ``repetition_single_errors``
     - Two repetition codes, of distance 7 and 5, each with a boundary
       label on its first data qubit and operations that read its middle
       check and its first check every round. ``CTRL`` writes with ``B = 0``,
       whole and by the byte of ``B`` alone, must be refused and leave
       ``CTRL`` as it was. Then, for each ``C`` from 1 to 6 at ``B = 1`` in
       one run, one data or measurement error per code in every 2(C + 1) to
       2(C + 1) + 2 rounds, then a flush. Every record and the frame flips of
       each ``C`` must equal the injected truth
     - Sliding window, Registers
   * - ``malformed_burst_headers``
     - Bursts of two-beat malformed event frames, first each after its own
       mask frame and then four back to back after their four mask frames.
       At every header that is offered, ``ev_tready`` must be high unless
       the layers stored, less ``C`` for each frame beat taken, reach 64
     - Flow control
   * - ``record_latency``, ``record_latency_c15_b15``,
       ``record_latency_c16_b16``, ``record_latency_c1_b1``
     - Every record by the end of round ``r + W + C + 1``, one operation
       listed every round, frames every 64 cycles, where every window took
       at most ``C`` x 64 - 64 cycles
     - Latency
   * - ``keeps_up``
     - Four distance-15 patches at 0.1% noise on ``C = B = 15`` for 20,000
       rounds every 64 cycles: ``ev_tready`` never held, the worst window
       against ``C`` x 64 = 960 cycles from ``MAX_DECODE``, and the agreement
       of the records and frame with the truth
     - Flow control, Registers

Design review cases
===================

Each serious case of the decoder's design review has a test that fails
without its fix.

.. list-table::
   :header-rows: 1
   :widths: 35 30 35

   * - Failing case of the review
     - Test
     - What the test requires
   * - A lost round on a quiet memory of four distance-15 patches gives
       false defects
     - ``lost_round_quiet_memory``
     - No record or frame flip, against the truth
   * - A slot with ``FRESH`` clear enters the mask again after a measure, and
       two data errors before its first measured round leave one defect
     - ``patch_prepared_again``, ``patch_prepared_again_late_errors``
     - A boundary edge with a label and the spatial edge next to it, both in
       the round in which the patch enters the mask again (one round later in
       the second test), leave one defect; the frame must equal the truth,
       which a time edge down to the boundary would break
   * - A merge that starts in the round after a split on the same seam
     - ``remerge_after_split_zz``, ``remerge_after_split_xx``
     - Every merge and split outcome equal to the truth
   * - A context that moves between seams every d + 1 rounds
     - ``context_moves_between_seams``
     - Outcomes equal to the truth with no graph write or refusal
   * - A reset of the decoder alone, or a full layer store, stalls the mask
       stream
     - ``mask_stream_never_stalls``, ``outputs_stalled``,
       ``reset_under_traffic``
     - Mask frames after the reset and during the full store taken or
       dropped as the model predicts
   * - An erased word zeroes both time edges of its vertex
     - ``erased_word_edge_up``
     - Records and frame equal to the model next to erased words
   * - With ``B = 0`` a committed time edge up from the top layer carries
       nothing
     - ``decoder_carry_b0``, seeds 1 to 6 for ``C`` = 1 to 6
     - A ``CTRL`` write with ``B = 0`` completes with ``pslverr`` and leaves
       ``CTRL`` unchanged. Then two repetition codes (distance 7 and 5, the
       first slot of each with a labelled boundary edge, an operation on one
       inner slot of each every round) run at ``B = 1`` with one data or
       measurement error per code in any 2(C + B) rounds, half of them in a
       window's last committed layer or its top layer. Every record and the
       XOR of the frame beats equal the model and the truth. Rounds are 384
       cycles apart, so that the two-layer windows keep up
   * - With ``B = 0`` a measurement error in the top layer on a slot with a
       boundary edge is taken as an error on that edge
     - ``decoder_b0_boundary_seam``, seeds 1 to 6 for ``C`` = 1 to 6
     - As ``decoder_carry_b0``, with each operation on the slot of its code's
       labelled end
   * - Records of operations that were not decoded look like decoded ones
     - ``records_not_decoded``
     - Bit 12 set and no flip in the records of a layer stored before a bank
       is active, of an operation with seam 0 and of the two windows over
       capacity, and clear in two decoded records
   * - A layer with no mask frame, or the merge that starts in it, is
       committed as decoded
     - ``records_no_mask_frame``
     - Two distance-5 patches with a ZZ seam and sparse errors, no mask frame
       for three rounds (the first round of a merge among them), and two lost
       rounds, one of them also without a mask frame. Bit 12 set in exactly
       the records of the layers without a mask frame, every record equal to
       the model's, and every record without bit 12 equal to the truth
   * - A malformed layer is committed as decoded
     - ``records_malformed_frame``
     - As ``records_no_mask_frame``, with two short event frames (one in the
       first round of each merge) and one cut at its 18th beat instead of the
       missing mask frames and lost rounds
   * - A window after a window over capacity matches a lone defect at its
       bottom and flips a record
     - ``records_after_over_capacity``
     - Four distance-15 patches, a ZZ seam merged for 15 rounds and a
       measurement error on a seam slot in the last committed layer of a
       window over capacity. Bit 12 set in the records of the next two
       windows, which hand the lone defect on, and clear in the window after
       them and in the first window after a flush that closes a window over
       capacity. Every record without bit 12 equals the truth
   * - A lost round after a malformed frame in the same merge is compared
       with running results that lack the malformed round
     - ``malformed_then_lost_round``, seeds 1 and 2
     - A short event frame in the first round of a merge and the round after
       the next lost, with no injected error. Every record equal to the
       model's and, where bit 12 is clear, to the truth

Ingest rules
============

These tests cover the rules for an event frame with no mask frame, the
release of kept mask frames, and the event beats that the input drops after a
reset or a frame cut at its 18th beat. The model applies each rule to the
frames as the testbench delimits them at ``ev_tlast`` or the 18th beat, so a
run of dropped beats reaches it as one or more frames, the last of which ends
with ``ev_tlast``. Note that the first event frame of every test is dropped,
because the input drops the beats up to the first ``ev_tlast`` after reset.
``event_without_mask``, ``unpaired_frame_releases_masks`` and
``malformed_event_frames`` take their expectations from the model and follow
these rules too.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - What it checks
     - Specification rule
   * - ``no_mask_nonzero_results``
     - Memory on a distance-5 and a distance-7 patch whose data errors all
       fall in rounds 3 to 5, so that their stabilizers read 1 from then on,
       and no mask frame for rounds 24, 25, 40 and 50 (one with an operation
       listed, and round 50 also lost). Records and frame beats equal the
       model's and the truth, no frame beat after the errors' commit step
       flips anything, and ``CNT_NO_MASK`` reads 4.
     - Event frames, Detectors
   * - ``stale_masks_after_round_restart``
     - Four mask frames kept for rounds 0x2028 to 0x202B, then a new session
       from round 0x0010. Its first mask frame is dropped and its first
       event frame has no mask, but it releases the four, so that every later
       round pairs. ``CNT_MASK_DROP``, ``CNT_NO_MASK`` and ``CNT_FLUSH`` read
       1, and the frame flips equal the truth.
     - Mask frames, Gaps and sessions
   * - ``mask_release_window``
     - Mask frames of rounds 0xFFFE, 0x0000, 0x0002 and 0x0003 kept. The event
       frame of 0xFFFE pairs and releases 0x0003, five rounds ahead, so that
       the frames of 0xFFFF and 0x0003 have no mask and those of 0x0000 to
       0x0002 pair. ``CNT_NO_MASK`` is compared after each step.
     - Mask frames
   * - ``mask_in_event_last_cycle``
     - Mask frames whose last beat comes in the cycle of an event frame's
       last beat (the test checks that they do). One of the event frame's
       round is neither paired nor released and is released by the next
       event frame, one two rounds ahead stays kept and pairs, and a fifth
       is dropped although the event frame releases a kept one in that
       cycle.
     - Mask frames
   * - ``reset_in_event_frame``
     - A reset of the decoder after the seventh beat of an event frame whose
       event beats would list operations if taken as a header. The 11 beats
       of the tail are dropped without being counted, no record names an
       operation that no header listed or the operation of the cut frame, and
       the next frame starts window 0 with its mask frame paired.
     - Reset, Gaps and sessions
   * - ``long_event_frames``
     - Frames of 19, 20 and 40 beats, each stored as one lost layer with the
       rest dropped, and a frame of 18 beats with no ``ev_tlast``, after
       which the next frame is dropped whole and the one after it flushes as
       a gap. ``CNT_MALFORMED`` is compared after each group, and no record
       names an operation that no header listed.
     - Event frames, Gaps and sessions
   * - ``flush_in_dropped_beats``
     - ``CTRL.FLUSH`` written while the input drops the frame after one cut
       at its 18th beat, and again while it drops the tail of a frame cut
       by a reset. ``STATUS`` must show no flush pending and no stored layer
       once the flush has decoded what was stored (within 64 cycles when
       nothing was stored), and the next frames are decoded as the model
       predicts.
     - Gaps and sessions, Reset, Event frames

Boundary clusters
=================

These tests place slots by hand in bank 0 (all 1,024 entries are written) and
send event bits directly, so that each defect lies on a chosen vertex. After
the round that the input drops, every slot is in the mask from the first
layer on unless a test says otherwise, so layer 0 is fresh and every later
event bit is a defect. Where a test gives a rule, the record of each named
operation must have the flip and the frame beats the flips that the rule
gives, on top of the scoreboard's comparison with the model. Each test prints
how many records and frame beats carry a flip.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - What it checks
     - Specification rule
   * - ``boundary_edge_order``
     - ``C = B = 2`` on nine layers, one lone defect per group. A spatial edge
       to a valid slot out of the mask is chosen before the defect's own
       boundary edge. A time edge down to a ``FRESH`` slot in its first
       layer is chosen before the boundary edge, and its carry clears the
       defect in the next window. In the top layer of the flush window the
       boundary edge comes before the time edge up, a spatial edge to the
       boundary or a time edge down to a ``FRESH`` slot before both, and the
       time edge up is taken where it is the only one. An erased word puts the layer above into the cluster at
       once, and the boundary edge of the lower layer is then chosen.
     - Spanning forest and peeling, Edges
   * - ``boundary_window_top``
     - ``C = B = 1``. A defect in a committed layer reaches the time edge up
       from the top layer after two steps. With no boundary edge nearby, the
       time edges are carried up to the flush. Where a neighbor in the
       committed layer has a boundary edge (below or above the defect's
       slot), that edge is chosen because its index is smaller. An erased
       word in two layers takes the defect to the top with no growth, and
       its carry meets its own boundary edge at the bottom of the next
       window.
     - Sliding window, Spanning forest and peeling
   * - ``boundary_merges``
     - ``C = B = 4``. Pairs of defects on lines with boundary edges at both
       ends, where the left or the right cluster reaches the boundary first
       and the other merges into it, three clusters that merge and then reach
       the boundary, a ring with no boundary edge growing at the same time,
       defects apart in time and on both sides of the last committed layer,
       and defects in the flush window. Outcomes from the model alone.
     - Growth, Spanning forest and peeling
   * - ``boundary_bank_swap``
     - ``C = B = 3`` with bank 1 from layer 5 on. A boundary label that
       differs between the banks flips the observable of each layer's own
       bank. A slot valid in bank 1 alone has a time edge down to the
       boundary in its first layer of bank 1, which is chosen before its
       boundary edge. A boundary edge present in bank 1 alone on a line.
     - Swaps, Edges
   * - ``boundary_step_limit``
     - ``C = B = 16``. A defect in the bottom layer of a ring with no
       boundary edge reaches the top after exactly 64 steps, so the window
       is not over capacity, and every layer's result of its slot flips
       through the flush. A lone defect on a boundary slot and a pair grow
       at the same time.
     - Capacity, Sliding window
   * - ``boundary_last_vertex``
     - ``C = B = 16`` on 48 layers. A defect in the last committed layer on
       slot 1023 of a line with no boundary edge reaches the boundary only
       at vertex index 32,767 (slot 1023 in layer 31), and its carry meets a
       defect in the top layer of the next window, which touches the
       boundary there too. The result of slot 1023 flips in layers 15 to 46
       and in no other. A defect beside slot 0 takes the boundary edge of
       vertex index 0.
     - Spanning forest and peeling, Sliding window
   * - ``boundary_zero_weight``
     - ``C = B = 3``. An erased word gives a weight-0 time edge from a defect
       to a vertex that is no detector: down to a ``FRESH`` slot in its first
       layer, up to a layer in which the slot has left the mask, and up to a
       ``FRESH`` slot whose seam an operation opens. The cluster touches the
       boundary when the window is loaded, and that time edge is chosen
       before the slot's own boundary edge, which has not grown. A defect on
       a line then grows into such a cluster.
     - Edges, Growth, Spanning forest and peeling
   * - ``boundary_random``, seeds 1 to 4
     - Random lines, a grid and a ring with random boundary edges and labels,
       valid slots out of the mask, slots that enter and leave the mask
       with ``FRESH`` set or clear, erased words, lost layers (whose hidden
       results show up as events of the next layer), random ``C`` and
       ``B``, up to two flushes and 40% backpressure at most. Outcomes from
       the model alone.
     - The decoding problem

Event input edges
=================

These tests drive the event input at its edges and change the window sizes
while layers are stored. Expected records, frame beats and counters come from
the model, as in every test. Where a test names it, the idle input carries a
beat in every cycle with ``ev_tvalid`` low, also in the cycle after each last
beat. Such a beat is random data with ``ev_tlast`` random, and often a header
of a round near the last one taken, of the pending swap's round or of the
same session.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - What it checks
     - Specification rule
   * - ``input_idle_beats``
     - Header-like idle beats, with a round left out, a round sent twice, a
       round six back, a session change and ``CTRL.FLUSH`` with the input
       idle, then random idle beats with idle cycles inside frames too. The
       input-side counters are compared halfway.
     - Event frames, Gaps and sessions
   * - ``input_gaps_sessions``
     - Rounds from 0xFFD0 across the wrap, idle beats, ``CTRL.FLUSH`` in the
       gap frame after a missing round, a round sent twice back to back, a
       round six back after a flush with the input idle, a session change in
       a frame that follows the one before at once, and a session change
       with a gap and a flush right after its header.
     - Gaps and sessions
   * - ``input_header_held``
     - The layer store filled to 64 layers at ``C = B = 1`` with both sinks
       stalled, then a header offered with its data and ``ev_tvalid``
       changing for 40 cycles. ``ev_tready`` must stay low in every one of
       them, and the header taken is the one offered once it settles. A
       second time the header keeps changing until it is taken, and the
       model takes what was on ``ev_tdata`` in that cycle.
     - Flow control, Event frames
   * - ``input_header_held_swap``
     - As ``input_header_held``, with a checked swap to a bank with no valid
       slot pending for a round three ahead, and the held header changing
       through that round and the next three during the swap check. Bank 0
       must stay active, and the swap pending, until the named round is
       stored.
     - Swaps, Flow control
   * - ``input_idle_swap_round``
     - Idle beats that name a pending swap's round and the next three, for
       30 rounds after its check ends and before the round comes. ``STATUS``
       and ``GRAPH_SWAP`` must show the swap pending with bank 0 active up to
       the round before it, and bank 1 active once it is stored.
     - Swaps
   * - ``input_reset_points``
     - Resets of the decoder alone with the input idle, after nine beats of
       a frame, right after a header with a new frame offered in the first
       cycle after reset, right after a header with the rest of the frame
       offered after reset, and with layers stored and both outputs stalled.
       After each, an event frame, a mask frame and a register read start in
       the first cycle after reset, and the graph and operation table are
       written again.
     - Reset
   * - ``input_cut_frames``
     - Frames of one, two, ten, 17 and 18 beats, cut by ``ev_tlast`` or
       without it, each followed at once by the next frame, two cut frames
       back to back, a one-beat frame with no mask frame and one with the
       lost bit.
     - Event frames
   * - ``input_window_resize``
     - ``C`` and ``B`` changed after the outputs have drained, with layers
       stored, to a window smaller than the layers stored, larger, 32 layers
       and 2 layers, and twice once ``STATUS`` shows a window running.
       ``STATUS`` must show the model's count of stored layers, refused
       ``CTRL`` writes (one with ``FLUSH`` set) change nothing, and
       ``CTRL.FLUSH`` is written right after a header, after 11 and after 6
       beats and with the input idle.
     - Sliding window, Registers
   * - ``input_flush_header_held``
     - ``CTRL.FLUSH`` written while the store holds 64 layers and a header is
       held, stable or changing, and written with the input idle before a
       header is held. ``STATUS`` must show the flush pending, and the flush
       decodes the 64 layers alone, because the held frame is not being
       received.
     - Gaps and sessions, Flow control
   * - ``input_resize_after_last_beat``
     - ``C`` and ``B`` written so that the write completes 2, 10, 20, 21 and
       25 cycles after the last beat of the frame that completes a window's
       top layer, with no earlier frame waiting. Up to 20 cycles the model
       takes the window that the outputs show, and from 21 the write must
       apply to the next window.
     - Sliding window
   * - ``input_flush_resize``
     - ``CTRL.FLUSH`` with new ``C`` and ``B`` in one write, which the
       flush's windows use, and three flushes whose write completes in the
       second cycle after a last beat, which take that frame in.
     - Sliding window, Gaps and sessions

Targets
=======

The target tests print their figures at the end of the run, and a target that
is missed fails its test, which then stands in ``dv/dec/tests/known_issues.list``
with its figures. The latency tests apply the rule only where every window
took at most ``C`` x 64 - 64 cycles, which is the specification's condition of
no backlog, and print their figures either way. The figures below were
measured by ``make test BLOCK=dec``, seed 1, and were the same in the
simulator and in Verilator except where two are given, the simulator's first.

.. list-table::
   :header-rows: 1
   :widths: 30 25 30 15

   * - Target
     - Required
     - Measured
     - Test
   * - Worst window decode (``MAX_DECODE``), four distance-15 patches, 0.1%
       noise, ``C = B = 15``
     - at most ``C`` x 64 = 960 cycles
     - 7,966 cycles for the first window, 164,285 over 20,000 rounds (missed)
     - ``keeps_up``
   * - ``ev_tready`` never held, same run
     - 0 cycles
     - held in 1,272,060 cycles, first 4,161 cycles into the stream; 275 of
       20,000 event frames taken by the last round (missed)
     - ``keeps_up``
   * - Record latency, no backlog, frames every 64 cycles
     - by the end of round ``r + W + C + 1``
     - met at ``C = B = 15`` (572 and 623 cycles to spare) and ``C = B = 16``
       (634). At ``C = B = 4`` and at ``C = 1``, ``B = 1`` a window took
       longer than ``C`` x 64 - 64 cycles (320 and 296 at ``C = 4``, 272 at
       ``C = 1`` in the simulator, not run in Verilator), so the
       specification's no-backlog condition did not hold and the rule was not
       applied. The tests print the figures: no record late at ``C = B = 4``,
       48 of 116 late at ``C = 1`` in the simulator
     - ``record_latency_c15_b15``, ``record_latency_c16_b16``,
       ``record_latency``, ``record_latency_c1_b1``
   * - Agreement with the injected errors where the weight per patch and window
       is at most (d-1)/2
     - every record and the total frame flips
     - agree in every such test
     - ``memory_d3_quiet``, ``memory_mixed_sparse``, ``memory_weight_bound``,
       ``merge_split_zz``, ``merge_split_xx``, ``merge_split_zz_d9``,
       ``merge_split_xx_d7``, ``lost_round_quiet_memory``,
       ``patch_prepared_again``, ``patch_prepared_again_late_errors``,
       ``remerge_after_split_zz``, ``remerge_after_split_xx``,
       ``context_moves_between_seams``

System test
===========

The system testbench (``dv/sys``, top module ``lsc_sys_tb``) joins one
controller (``lsc_top``) and one decoder (``lsc_dec_top``) as a tile uses
them. The controller's event stream drives the decoder's event input, the
decoder's records return on the controller's correction stream, and the
decoder watches the mask stream as the sequencer model takes it
(``mask_valid`` is ``mask_tvalid && mask_tready``). The controller's
testbench models drive the two APB hosts, the readout lanes, the sequencer
and the timebase, and a sink with optional backpressure takes the decoder's
frame beats. Both blocks leave reset together, and the cadence starts on the
timebase with ``CTRL.SYNC_EN`` set.

Tile and configuration
----------------------

Each test builds its tile with the decoder's graph builder: two or four
patches of one distance from slot 0, a ZZ seam between patches 0 and 1 on
context 0, an XX seam between patches 2 and 3 on context 1, and two readout
lines of two slots on contexts 2 and 3. A readout line is a set of valid slots
with ``FRESH`` set, a seam number of its own and no edge, so a measure's
outcome is the raw parity of its line and no detector reads it. The same tile
is written to the controller's patch table and boundary map and to bank 0 of
the graph table, which is swapped in at ``START_ROUND`` before the cadence
starts. The operation table entry of each ID is written just before the push
of its instruction, once the last operation with that ID has committed.

Truth
-----

The readout driver forms every round from the mask frame that the sequencer
model took, so the results are those of the stabilizers that the sequencer was
told to measure. It keeps them in the decoder's error injection:

* A seam that enters the mask opens the oldest merge queued on it. Its seam
  values are drawn, and one is flipped if their product differs from the
  outcome that the test chose.
* A line that enters the mask opens the oldest measure queued on it whose
  patch left the mask, with values whose product is the chosen outcome.
* A seam that leaves the mask closes the split of its merge, whose outcome is
  the product of the seam values in the split round.
* A measured patch is prepared again with every stabilizer at 0.

Errors are measurement errors on patch and seam slots (optionally one on the
seam in every merge's first round), data errors on patch qubits that touch no
seam, and erased readout words, which the lane model leaves out. Each group of
two patches takes at most (d-1)/2 errors or erased rounds within any W + 2
rounds, none in the first four rounds and none after the last parity round, so
every reliable committed outcome must equal the truth. When every parity round
has been driven, the test waits for the event frame of the round W + 2 rounds
later, writes ``CTRL.FLUSH`` to the decoder and waits for every commit. Every
draw comes from one generator seeded by ``+seed``, so a test and a seed repeat
a run exactly in either simulator.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Specification rule
   * - A mask frame for every round from ``START_ROUND + 1`` on, each taken
       whole by the end of phase 47 of the round before its own
     - Controller: Mask stream. Decoder: Ports
   * - Every event frame equals the results driven: event bits, erasure beat
       and flag, lost flag, session, and the parity-round bits and operation
       IDs of the rounds that the truth opened and closed
     - Controller: Event stream
   * - One final record for every listed operation, with the session, no
       frame flip, and the time-like flip that the truth gives. The
       not-decoded bit is set only in the records that a test expects to be
       not decoded, and such a record makes its operation unreliable
     - Decoder: Records, Operations and frame. Controller: Correction stream
   * - Every operation commits exactly once, its log entry names its parity
       round, its outcome equals the truth, and it is unreliable exactly when
       an erased word of its context falls in one of its active rounds, when
       its record was not decoded, or when it commits by the record timeout
     - Controller: Commit, Parity, Outcome log
   * - An operation whose record a decoder reset dropped commits by the
       record timeout, in the log read of the round of its timeout or the
       next, ``CNT_RECORD_TIMEOUT`` counts it, and its ID reads as owed a
       record in ``OUTCOME`` at the end, as no other ID does. Every test writes
       ``RECORD_TIMEOUT`` = 200 rounds, above the longest record latency
       seen in the system tests
     - Controller: Commit, Registers
   * - ``OUTCOME`` of every ID, ``FRAME`` composed from the byproducts of the
       true outcomes, and one issue for every conditional whose merge
       outcome is 1
     - Controller: Pauli frame, Feed-forward
   * - The XOR of every frame beat equals the observable flips of the
       injected data errors, for the patches that were never measured
     - Decoder: Frame beats
   * - Every record and frame beat equals the decoder's reference model, fed
       with the mask and event frames and the register writes as the
       decoder's ports take them, in order, and none is missing when the test
       ends apart from the frame beat of a window that may still run
     - Decoder: Records, Frame beats, The decoding problem
   * - The controller's counters stay 0 apart from the link and sync
       counters, which are not read, and ``CNT_RECORD_TIMEOUT``. The decoder's ``CNT_NO_MASK`` reads 1,
       because its event input drops the frame of ``START_ROUND`` without
       counting it and its mask monitor takes the mask frame of
       ``START_ROUND + 1`` to align. Its other counters read 0 apart from
       ``CNT_LAYERS`` and ``CNT_WINDOWS``
     - Controller and decoder: Registers. Decoder: Reset
   * - Where a test asks for it, every record leaves by the end of round
       ``r + W + C + 1``
     - Decoder: Latency
   * - The decoder's ``ev_tready``, ``rec_tvalid``, ``frm_tvalid``,
       ``pready``, ``pslverr`` and ``irq`` are low in every cycle with its
       ``rst_n`` low and in the cycle in which it returns high
     - Decoder: Reset

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``sys_merge_zz``
     - One ZZ merge and its split on two distance-3 patches, no errors, with
       the latency check
   * - ``sys_merge_zz_errors``
     - Three ZZ merges with measurement and data errors, one on the seam in
       every merge's first round
   * - ``sys_merge_xx_errors``
     - XX merges beside ZZ merges, with errors in both groups
   * - ``sys_measure``
     - Measures on both readout lines between merges, with errors
   * - ``sys_merge_d5``
     - Distance-5 patches with ``C = B = 3`` and two errors a group
   * - ``sys_merge_d7``
     - Distance-7 patches with ``C = 3``, ``B = 4`` and three errors a group
   * - ``sys_id_reuse``
     - Merges and measures on five operation IDs in turn
   * - ``sys_erasure``
     - The seam's words erased in every merge's second round, and words of
       patch slots alone erased in other rounds
   * - ``sys_frame_stall``
     - The frame output held for 40 rounds while merges go on
   * - ``sys_graph_swap``
     - Bank 1 written with the same tile under traffic and swapped in 90
       rounds later, with merges before and after, at ``C = B = 4`` and a low
       error rate, and bank 1 active at the end
   * - ``sys_graph_after_reset``
     - Another tile written, both blocks reset, then only the new tile's
       entries written
   * - ``sys_controller_restart``
     - The controller reset alone in phase 50 of a round with eight operations
       in flight, then configured again and started with a new session and
       first round. Its ``CNT_DECODER_ERR`` must count every record of the
       old run that the decoder sends after the reset, and the decoder must
       drop one mask frame, find no mask for two more rounds and count one
       flush
   * - ``sys_decoder_restart``
     - The decoder reset alone in phase 50 of the last round that lists
       operations, then configured again, with bank 0 swapped in 85 rounds
       later. The event frame of the round before starts after the reset, so
       the decoder drops it. The operations whose records it had not sent by
       the reset and whose frames it had taken or dropped must commit
       unreliable by the record timeout, those listed in the round of the
       reset must get records marked not decoded and commit unreliable, and
       merges after the swap must commit as usual
   * - ``sys_decoder_no_bank``
     - The decoder reset alone at ``C = B = 4`` with no errors and left with
       no active bank for 100 rounds, with the latency check on the records
       of the operations listed in the round of the reset, then configured
       again for more merges. The operations are sorted and checked as in
       ``sys_decoder_restart``
   * - ``sys_record_latency``
     - Merges with sparse errors at ``C = B = 4`` and a deadline of 32, with
       the latency check
   * - ``sys_window_c1``
     - Merges, measures and conditionals at ``C = 1``, ``B = 3`` with errors
   * - ``sys_long_run``
     - 80 merges with errors at ``C = B = 2``, pushed as the instruction
       queue has room, for about 450 rounds
   * - ``sys_random``
     - Random merges, measures and conditionals on ``C`` of 2 to 4 and ``B``
       of 1 to 4, with random error rates and backpressure on the mask,
       issue and frame streams

Running the tests
-----------------

The file list ``dv/lsc_sys_tb.f`` reads the RTL lists of both blocks, their
checkers and the SRAM models, then the testbench files. Run the simulator with
it, the top module ``lsc_sys_tb`` and the plusargs ``+test=NAME`` and
``+seed=N``. The tests and their seeds are listed in
``dv/sys/tests/tests.list``, and the tests that fail and stay in the suite, with
their reasons, in ``dv/sys/tests/known_issues.list``, in the formats of the
block lists. Each test prints its progress with the cycle number and ends with
``PASS NAME`` or ``FAIL NAME``, and a cycle watchdog ends a hung test.

The system test does not cover cross-instance merges or rotations.
