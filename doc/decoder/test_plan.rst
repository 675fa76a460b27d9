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
seed repeat a run exactly.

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
while you debug.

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
   * - ``ev_tready``, ``rec_tvalid``, ``frm_tvalid``, ``pready`` and ``irq``
       are low in reset and in the cycle that leaves it, and known outside it
     - Reset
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
   * - ``regs_access``
     - Read-write fields and reserved bits, ``CTRL`` over its range,
       ``FLUSH`` reading 0, ``GRAPH_DATA2`` stepping the slot within its bank,
       ``OP_DATA`` stepping ``OP_ADDR``, ``GRAPH_SWAP`` pending bit and
       ``STATUS`` while a swap waits for its round
     - Registers, Graph window, Operation table, Swaps
   * - ``regs_strobes``
     - Writes byte by byte, and a strobed byte that makes ``CTRL`` illegal
     - Registers
   * - ``regs_errors``
     - ``CTRL`` out of range, writes to read-only registers, unlisted
       offsets, ``GRAPH_DATA2`` to a bank named by a pending swap, refusals
       counted in ``CNT_GRAPH_REFUSED`` with the graph cause and leaving
       ``GRAPH_ADDR`` unchanged
     - Registers, Swaps
   * - ``regs_irq``
     - ``IRQ_STATUS`` write-one-to-clear, ``IRQ_ENABLE``, ``irq`` one cycle
       after a change, and a cause raised one edge before, at and after the
       access edge of its clearing write
     - Interrupts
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
     - Erased words in many rounds
     - Edges
   * - ``lost_rounds``
     - Lost rounds, one alone and two in a row
     - Detectors
   * - ``event_without_mask``
     - Event frames whose mask frame was never sent, stored as lost with the
       previous mask and counted in ``CNT_NO_MASK``
     - Event frames
   * - ``malformed_event_frames``
     - Frames of 9, 21 and 1 beats and one with no ``ev_tlast``, delimited,
       counted and stored as lost
     - Event frames
   * - ``malformed_mask_frames``, ``mask_frames_ahead``
     - Mask frames of 16, 18 and 2 beats, and a fifth kept mask frame,
       dropped and counted in ``CNT_MASK_DROP``
     - Mask frames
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
   * - ``window_c1_b0``, ``window_c16_b0``, ``window_c1_b16``,
       ``window_c16_b16``, ``window_c7_b3``, ``window_resize``
     - ``C`` and ``B`` at the ends of their ranges, ``B = 0`` and
       ``W = 32``, and a change of ``CTRL`` between two runs
     - Sliding window
   * - ``outputs_stalled``
     - Record and frame outputs held off until the layer store fills and
       ``ev_tready`` falls, with the mask stream running on
     - Flow control
   * - ``reset_under_traffic``, ``reset_one_cycle``
     - A reset of the decoder alone during an event frame, with a window
       running, then a register read, a mask beat, an event header and both
       ready lines in the first cycle after it, and the graph written again
       under traffic
     - Reset
   * - ``record_latency``, ``record_latency_c16_b16``,
       ``record_latency_c1_b0``
     - Every record by the end of round ``r + W + C + 1``, one operation
       listed every round, frames every 64 cycles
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
     - Records and frame equal to the truth for the weight-2 error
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
       frame flip, and the time-like flip that the truth gives
     - Decoder: Records, Operations and frame
   * - Every operation commits exactly once, its log entry names its parity
       round, its outcome equals the truth, and it is unreliable exactly when
       an erased word of its context falls in one of its active rounds
     - Controller: Commit, Parity, Outcome log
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
       counters, which are not read. The decoder's ``CNT_NO_MASK`` reads 2,
       because its mask monitor takes the first frame after reset to align,
       and its other counters read 0 apart from ``CNT_LAYERS`` and
       ``CNT_WINDOWS``
     - Controller and decoder: Registers
   * - Where a test asks for it, every record leaves by the end of round
       ``r + W + C + 1``
     - Decoder: Latency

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
     - The decoder reset alone in phase 50 of a round once every operation
       has reached its parity round, then configured again, with bank 0
       swapped in 85 rounds later. The operations whose event frames it had
       taken must stay in flight, those whose frames came after the reset
       must commit with a record of seam 0, and merges after the swap must
       commit as usual
   * - ``sys_decoder_no_bank``
     - The decoder reset alone at ``C = B = 4`` with no errors and left with
       no active bank for 100 rounds, with the latency check on the records
       of the operations listed after the reset, then configured again for
       more merges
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
