=====================
Ferrite-LSC interface
=====================

Ferrite-LSC controls lattice surgery on one tile of a surface-code processor.
This document specifies everything that you can see at the ports of
``lsc_top`` and in its registers. It is written so that you can build a
testbench and a reference model from it alone. Unit internals are described in
the design document.

The block has one clock (``clk``, 64 MHz) and one synchronous active-low reset
(``rst_n``). Every port is sampled and driven on the rising edge of ``clk``.
A transfer on a stream port takes place in a cycle in which both ``tvalid``
and ``tready`` are high.

Sizes
=====

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Logical patches
     - 8 (numbered 0 to 7)
   * - Stabilizer slots
     - 1,024, grouped in 64 words of 16 slots
   * - Contexts (concurrent seams or readout lines)
     - 4 (numbered 0 to 3)
   * - Instruction queue
     - 64 instructions
   * - Commit entries (operations awaiting commit)
     - 16
   * - Pending conditionals
     - 16
   * - Operation IDs
     - 256 (8 bits)
   * - Outcome log
     - 32 entries
   * - Patch distance
     - 3 to 15
   * - Round length
     - 64 cycles (1 us at 64 MHz)

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``round_sync``
     - in
     - 1
     - Chip timebase pulse, high in the last cycle of every round.
   * - ``paddr``
     - in
     - 12
     - APB4 address (byte address, bits 1 and 0 ignored).
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes.
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored.
   * - ``prdata``
     - out
     - 32
     - APB4 read data.
   * - ``pready``
     - out
     - 1
     - APB4 ready.
   * - ``pslverr``
     - out
     - 1
     - APB4 error.
   * - ``irq``
     - out
     - 1
     - Level interrupt.
   * - ``ro_tvalid``, ``ro_tready``
     - in, out
     - 4 each
     - Readout lanes 0 to 3, one bit per lane.
   * - ``ro_tdata``
     - in
     - 4 x 32
     - Readout lane data, ``ro_tdata[lane]``.
   * - ``mask_tvalid``, ``mask_tready``, ``mask_tlast``
     - out, in, out
     - 1 each
     - Sequencer mask stream.
   * - ``mask_tdata``
     - out
     - 64
     - Mask stream data.
   * - ``iss_tvalid``, ``iss_tready``
     - out, in
     - 1 each
     - Sequencer issue port.
   * - ``iss_tdata``
     - out
     - 32
     - Issue beat.
   * - ``ev_tvalid``, ``ev_tready``, ``ev_tlast``
     - out, in, out
     - 1 each
     - Decoder event stream.
   * - ``ev_tdata``
     - out
     - 64
     - Event stream data.
   * - ``cor_tvalid``, ``cor_tready``
     - in, out
     - 1 each
     - Decoder correction stream.
   * - ``cor_tdata``
     - in
     - 32
     - Correction record.
   * - ``east_tx_valid``, ``east_tx_data``
     - out
     - 1, 32
     - East link transmit.
   * - ``east_rx_valid``, ``east_rx_data``
     - in
     - 1, 32
     - East link receive.
   * - ``west_tx_valid``, ``west_tx_data``
     - out
     - 1, 32
     - West link transmit.
   * - ``west_rx_valid``, ``west_rx_data``
     - in
     - 1, 32
     - West link receive.

Reset
=====

While ``rst_n`` is low, and in the cycle in which it returns high, every
``tready`` output and ``pready`` are low, and every ``tvalid`` output,
``east_tx_valid``, ``west_tx_valid``, ``pslverr`` and ``irq`` are low. From the
first rising edge at which ``rst_n`` is sampled high, every input stream is
accepted at full rate (``ro_tready`` stays high, and ``cor_tready`` stays high
but for the single cycles given under `Correction stream`_) and every APB
access completes with no wait state.

An APB access whose setup phase falls while ``rst_n`` is low is held by
``pready`` and is not performed. It completes in the first cycle in which
``pready`` is high, with ``pslverr`` high and read data 0, and a write changes
nothing. An access whose access phase falls while ``rst_n`` is low is handled
the same way.

A reset clears all control state of the instance: the cadence stops, the
instruction queue, commit entries, conditionals, outcome table, outcome log,
frame, counters and interrupt status are emptied or cleared, and every register
returns to its reset value. The boundary map, both banks, is cleared to
invalid. Nothing outside the instance is reset with it. The decoder may still
hold corrections for operations of the instance before its reset; those are
told apart by the session number (see `Session number`_).

Round cadence
=============

A round is 64 cycles. Each cycle has a 16-bit round number ``r`` and a 6-bit
phase from 0 to 63, both readable in ``STATUS``. The cadence starts in one of
two ways:

* With ``CTRL.SYNC_EN`` clear, a write of 1 to ``CTRL.RUN``. The cycle after
  the access phase of that write is phase 0.
* With ``CTRL.SYNC_EN`` set, a write of 1 to ``CTRL.RUN`` arms the start. The
  cycle after the next cycle in which ``round_sync`` is high is phase 0. A
  pulse in the cycle of the write itself does not count.

A ``CTRL`` write that sets ``RUN`` also applies the ``SYNC_EN`` and
``SESSION`` values of the same write.

The first round is numbered ``START_ROUND``. Once running, the round number
increments at every phase 0 and wraps from 65,535 to 0. The cadence stops only
at reset. A write of 1 to ``CTRL.RUN`` while running has no effect on the cadence.
``SYNC_EN`` and ``SESSION`` are stored, and the running session number stays
the one taken at the start.

While running, ``round_sync`` is expected high in phase 63 only. A pulse in any
other phase raises the sync-error cause and is counted, and it never moves the
cadence.

The following table gives what happens in round ``r``. ``D`` is the readout
deadline (``DEADLINE``, 1 to 60).

.. list-table::
   :header-rows: 1

   * - Phase
     - Event
   * - 0
     - Round boundary. The decisions for round ``r+1`` are taken. A requested
       map swap and pending configuration writes take effect. The readout
       window of round ``r-1`` opens.
   * - 1 to 47
     - The mask frame of round ``r+1`` is sent. It should be complete by the
       end of phase 47.
   * - ``D``
     - Readout deadline of round ``r-1``. Beats accepted in phases 0 to
       ``D-1`` count.
   * - ``D+3``
     - Missing words of round ``r-1`` become erasures and its parities close.
       Its event frame may start in the next cycle.

The first round of a run (round ``START_ROUND``) is empty. No mask frame is
sent for it and no readout is expected for it. The first mask frame, for round
``START_ROUND + 1``, is sent during round ``START_ROUND``. Event frames are
sent for every round from ``START_ROUND`` on.

Configuration that is shadowed (``DEADLINE``, ``LINK_TIMEOUT``, the patch table)
is written to a shadow copy. While the cadence is stopped a write takes effect
at once. While it runs, a write completed in phases 1 to 62 of round ``r-1``
takes effect at phase 0 of round ``r``. A write completed in phase 63 or phase
0 takes effect at that boundary or at the next one, and which is free. The
patch table waits one more round if the mask frame is still being sent in
phase 63, that is when its last beat is accepted in phase 63 or later. The
decisions at a boundary always use the table that takes effect there, so a
patch whose enable changes takes part as the new table says when the table is
applied, and as the old one says when it waits.

Patches
=======

Each patch has a row in the patch table: a base slot, a slot count, a distance
from 3 to 15, and an enable. The slots ``base`` to ``base + count - 1`` hold
the patch's stabilizers. A disabled patch is off. It is left out of the mask,
its action code is off, and its instructions wait until it is enabled. A
patch that is disabled in the middle of an operation finishes the operation,
but shows off and is left out of the mask from the next round.

Each enabled patch is in one of the states below in every round. The state of
round ``r+1`` is decided at phase 0 of round ``r``.

.. list-table::
   :header-rows: 1

   * - State
     - Rounds
     - Action code
     - Patch slots in mask
   * - Idle
     - any
     - idle
     - yes
   * - Merge (ZZ or XX)
     - ``d`` rounds, where ``d`` is the larger distance of the two patches at
       its grant
     - merge ZZ or merge XX
     - yes
   * - Merged
     - from the round after the last merge round until the split starts
     - merge ZZ or merge XX
     - yes
   * - Split
     - 1
     - split
     - yes
   * - Measure
     - 1
     - measure Z or measure X
     - no
   * - Rotate
     - ``d``, the patch's distance at its grant
     - rotate
     - yes
   * - Wait (idle instruction)
     - the instruction's count
     - idle
     - yes
   * - Held (by a non-Pauli conditional)
     - until it is released
     - idle
     - yes
   * - Off
     - while disabled
     - off
     - no

Instructions
============

Software pushes an instruction by writing its low word to ``INSTR_LO`` and then
its high word to ``INSTR_HI``. The write to ``INSTR_HI`` pushes the 64-bit
instruction ``{INSTR_HI, INSTR_LO}``. A refused push completes with
``pslverr`` high, leaves the queue unchanged, raises the queue cause, counts in
``CNT_PUSH_REFUSED`` and records the reason in ``QUEUE.REFUSE``.

Each instruction enters the queue of every patch that it names, and the
queues keep push order. An instruction starts only when it heads the queue of
every patch that it names. A patch whose head instruction cannot start holds
only its own queue. It spends the round idle, which is safe, and every other
patch goes on.

Encoding
--------

Bits 63 to 60 hold the opcode. Fields not listed for an opcode are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Merge ZZ (1), merge XX (2), split (3)
     - Measure (4)
     - Rotate (5)
     - Idle (0)
   * - 59:57
     - patch A
     - patch
     - patch
     - patch
   * - 56:54
     - patch B
     - -
     - -
     - -
   * - 53:52
     - context
     - context
     - -
     - -
   * - 51:44
     - operation ID
     - operation ID
     - -
     - -
   * - 43:41
     - byproduct target patch
     - byproduct target patch
     - -
     - -
   * - 40:39
     - byproduct Pauli
     - byproduct Pauli
     - -
     - -
   * - 38:37
     - role: 0 local, 1 owner, 2 partner (3 is refused)
     - -
     - -
     - -
   * - 36
     - link: 0 east, 1 west
     - -
     - -
     - -
   * - 35:34
     - link tag
     - -
     - -
     - -
   * - 33
     - -
     - basis: 0 Z, 1 X
     - -
     - -
   * - 15:0
     - -
     - -
     - -
     - round count, 1 to 65,535

A merge or split with role owner or partner is one half of a cross-instance
merge (see the neighbor link specification). It names one local patch in patch
A, its context, the link in bit 36 and the link tag in bits 35:34, and patch B
is ignored. The owner holds the operation ID and the byproduct, and its
byproduct target must be patch A. The partner's operation ID, byproduct target
and byproduct Pauli are ignored. A local merge or split ignores bits 36:34.

A conditional (opcode 6) is encoded as follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 59:57
     - patch
   * - 51:44
     - first awaited operation ID (``id0``)
   * - 43:36
     - second awaited operation ID (``id1``)
   * - 35:33
     - condition
   * - 32
     - kind: 0 non-Pauli gate, 1 Pauli
   * - 31:28
     - gate code (non-Pauli), or the Pauli in bits 29:28 (Pauli)
   * - 7:0
     - tag, returned on the issue port

A Pauli is written as two bits ``{x, z}``: 0 is I, 1 is Z, 2 is X and 3 is Y.

.. list-table:: Conditions over the outcomes ``o0`` of ``id0`` and ``o1`` of ``id1``
   :header-rows: 1

   * - Code
     - Taken when
     - Awaits
   * - 0
     - ``o0 = 1``
     - ``id0``
   * - 1
     - ``o0 = 0``
     - ``id0``
   * - 2
     - ``o0 xor o1 = 1``
     - both
   * - 3
     - ``o0 xor o1 = 0``
     - both
   * - 4
     - ``o0 and o1``
     - both
   * - 5
     - ``o0 or o1``
     - both
   * - 6
     - always
     - none

Gate codes 1 (S) and 2 (S dagger) act on the frame when issued (see `Pauli
frame`_). Codes 3 to 15 are passed to the sequencer and leave the frame
unchanged. Code 0 is refused.

Push checks
-----------

A push is refused for the first reason in this table that applies.

.. list-table::
   :header-rows: 1

   * - Reason (``QUEUE.REFUSE``)
     - Case
   * - 5, bad field
     - Opcode 7 to 15. A merge or split with role 3. A local merge or split
       that names the same patch twice. A byproduct target that is not one of
       the patches of a local merge or split, or that is not patch A of an
       owner's merge or split or of a measure. An idle count of 0. A non-Pauli
       gate code of 0. A condition code of 7.
   * - 6, sequence
     - A merge naming a patch that has a pushed merge without its split (for a
       cross-instance merge, patch A alone). A local split that does not name
       the patches (in either order) and context of the last pushed merge on
       patch A, or whose patch A has no such merge or a cross-instance one. A
       cross-instance split whose role, link, link tag or context differs from
       those of the last pushed merge on patch A, or whose patch A has no such
       merge. Any other instruction on a patch that has a pushed merge without
       its split.
   * - 1, queue full
     - 64 instructions are queued and not yet started.
   * - 2, conditionals full
     - A conditional while 16 conditionals are pending.
   * - 3, ID busy
     - A local merge or split, an owner's merge or split, or a measure, whose
       operation ID is in flight or owed a record.
   * - 4, ID unknown
     - A conditional awaiting an ID that is neither in flight nor committed.

Reason 7 is not used. A cross-instance instruction enters the queue of patch A
only. An accepted local merge or split, owner's merge or split, or measure sets
its operation ID in flight and clears its committed bit. A partner's merge or
split sets nothing. The outcome and unreliable bits keep their last values until
the commit. A commit clears in flight. The ID can then be used again. A push and
a commit of the same ID in the same cycle see the ID still in flight, so the
push is refused. A conditional pushed in the cycle in which one of its IDs
commits sees the commit. A conditional counts as started when it arms. It
stops counting as pending at the edge of its issue transfer or, if it is Pauli
or not taken, at most two edges after it is both armed and decided.

Decisions
---------

At phase 0 of round ``r`` the block decides round ``r+1``. A patch is free for
round ``r+1`` when its current operation ends with round ``r`` or it has none.
An instruction that heads the queues of all its patches, whose patches are
enabled and free (a split also when they are merged on its context, or in the
last round of that merge), raises a request. Requests are granted in push
order, oldest first:

* A merge, split or measure needs a commit entry. No more are granted than
  there are free entries at phase 0.
* A merge or measure needs its context. A context is granted to one request at
  most, and never while it is open. A context is open from its grant until the
  parity of the last active round of its operations has closed (for a merge,
  until its split's parity closes).
* A split uses the context of its merge.
* A rotate or idle instruction is always granted.

A granted instruction runs from round ``r+1``. A request that is not granted
leaves its patches idle (or merged) in round ``r+1``. An instruction pushed in
phases 8 to 55 of round ``r-1`` takes part in the decision at phase 0 of round
``r`` if it then heads its queues. A push in phases 56 to 63 or 0 to 7 takes
part in that decision or the next one, and which is free.

A context is active in the rounds whose mask includes its map entries: a merge
from its first merge round through its split round, and a measure in its one
round. The parity round of a merge is its first round, of a split the split
round, and of a measure its one round.

Cross-instance merges
~~~~~~~~~~~~~~~~~~~~~

A cross-instance merge pairs an owner's merge on one instance with a partner's
merge on its neighbor, and the neighbor link specification gives the protocol
between them. On each instance the merge and its split act on patch A alone,
and the merge lasts the merge length that GO carries (the larger of the two
patch distances). Control beats leave in the phase-0 cycle of the decision that
sends them.

A partner's merge that heads its patch queue, whose patch is enabled, not held
and free for round ``r+1``, whose context is free and not reserved, and whose
link tag holds no pairing on this instance, reserves its context at phase 0 of
round ``r`` and leaves the queue. It sends READY with the distance of its patch,
and again at every phase 0 until GO is decoded, each time with the patch's
distance then. Its patch stays idle meanwhile.
At the first phase 0 after GO the merge is decided for the next round. After
SPLIT-GO the split is decided at the next phase 0, and the partner's split
instruction leaves the queue then if it heads it. A partner uses no commit
entry and sets no operation ID in flight.

An owner's merge raises a request at phase 0 of round ``r-1`` when it heads its
patch queue, its patch is enabled, not held, and busy in round ``r`` at most
with the last round of a rotation or idle count, a READY of the link tag's
current epoch is latched, and the tag holds no pairing. It is granted in push
order with the local requests, and needs its context and a commit entry in the
same way. When granted it reserves both, leaves the queue and sends GO, and the
merge runs from round ``r+1`` whatever the decision at phase 0 of round ``r``
finds. The owner's split raises a request from phase 0 of round ``r+d-1`` (the
merge's last round but one) on, and needs a commit entry. When granted it sends
SPLIT-GO, and the split runs in the round after next. The owner's merge and
split receive their commit entries in phase 1 of the round whose decision
granted them, like local operations.

Two order rules keep two linked instances from waiting on each other. A merge
or measure takes its context (by a grant or, for a partner, by its reservation)
only when no older merge or measure that names the same context is still
queued, if either of the two is cross-instance. A cross-instance merge takes
its link tag only when no older cross-instance merge on the same link and tag is
still queued. A split is not counted, because its merge holds the context until
the split ends. While no cross-instance merge is queued, these rules change
nothing.

A HELLO decoded on a link cancels or breaks the pairings of that link as the
link specification states. Both sides leave a broken pairing at the first
phase 0 after the HELLO, unless the HELLO is decoded in that phase-0 cycle
itself, in which case they leave at the next one. The partner's merge is
decided as split for the next round. The owner's broken merge raises a split
request of its own then, whether or not a split instruction for it has been
pushed, in any merge or merged round, and needs a commit entry like a local
split. If
it is granted, the merge's active rounds end with the round before the split.
If no entry is free, the patch stays merged and the split requests again at
every phase 0, and the merge's active rounds end no later than the round
decided at the first of them, so that its ID can commit. A HELLO decoded in
phase 62 or 63 withdraws the other cross-instance requests of its link from the
phase-0 decision that follows, and one decoded in the phase-0 cycle withdraws
all of them. A withdrawn request takes no commit entry, and the younger local
requests of that decision are given the free entries as if it had not been
raised.

Every cross-instance merge on that link that is queued at the HELLO, and every
cross-instance split whose pairing is gone, leaves the queue once it heads it
(a merge also only in its context and tag order), outside phase 0 and one per
cycle. An owner's merge or split that leaves this way, and an owner's merge
whose GO was cancelled, is committed unreliable with outcome 0 by the commit
unit, and a cancelled GO also frees its commit entry, one cycle after its
commit edge. Such a commit is a retire. It changes no frame bit, even when
correction records with frame flips were accepted for the ID. A partner's
instruction is dropped.

A retire leaves the scheduler at an edge, edge 0: an owner's merge or split at
the edge at which it leaves the queue, a cancelled GO at an edge after the
HELLO is decoded. A retire leaves at the earliest at the commit edge of the
retire before it. Its log entry carries the round number
of the cycle that edge 0 ends, also when it commits in the next round. The
retire commits at edge 1, 2 or 3, whatever the decoder sends:

* At edge 1, unless a final record was accepted in the cycle that edge 0 ends
  or another operation commits at edge 1.
* Else at edge 2, unless a final record was accepted in the cycle that edge 1
  ends. An operation that is complete by edge 1 then waits for the retire.
* Else at edge 3. ``cor_tready`` is low in the cycle that edge 2 ends, so no
  record is accepted in it.

So a retire waits at most 2 cycles, from edge 0 to its commit edge at most 3
edges, and it never shares its commit edge with another commit. The cycles
after edge 0 that do not end with its commit edge are the cycles in which it
waits. Its commit edge is the commit edge of the ID for the outcome table and
the outcome log (see `Commit`_).

A partner's split leaves the queue in the same way when it heads its queue only
after its pairing has split, for example when it was pushed after the SPLIT-GO
had been decoded, or after a HELLO broke the pairing. Its patch then takes part
in the decisions from the next phase 0 on.

Mask stream
===========

During round ``r`` the block sends the mask frame of round ``r+1``: a header
beat and 16 mask beats, with ``mask_tlast`` on the last. The first beat is
valid from phase 1.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - round number ``r+1``
   * - 16 + 4p + 3 : 16 + 4p
     - action code of patch ``p``
   * - 63:48
     - zero

.. list-table:: Action codes
   :header-rows: 1

   * - Code
     - Action
   * - 0
     - off
   * - 1
     - idle
   * - 2
     - merge ZZ
   * - 3
     - merge XX
   * - 4
     - split
   * - 5
     - measure Z
   * - 6
     - measure X
   * - 7
     - rotate

Mask beat ``k`` (0 to 15) carries slots ``64k`` to ``64k + 63``, slot
``64k + i`` in bit ``i``. A slot is 1 when it belongs to an enabled patch that
is in the mask in that round (see the patch state table), or when its map
entry is valid and names a context active in that round.

The frame should be fully accepted by the end of phase 47, 16 cycles before its
round starts. If it is not, it still completes, and the late-round cause is
raised and counted in ``CNT_MASK_LATE``. If the last beat of the frame of
round ``r+1`` is not accepted by the end of phase 0 of round ``r+1``, the frame
of round ``r+2`` is skipped, and the late-round cause is raised and counted again. The decisions
go on. A skipped round is treated as lost (see `Event stream`_). While a frame
stays incomplete, every later boundary skips one more frame.

Readout lanes
=============

Each lane beat carries one 16-slot word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:24
     - round tag, the low 8 bits of the round number
   * - 23:22
     - ignored
   * - 21:16
     - word index (slot base divided by 16)
   * - 15:0
     - results, slot ``16w + i`` in bit ``i``

The readout of round ``r-1`` is accepted in round ``r``. In the first round of
a run no readout window is open, so every beat is dropped as a wrong tag. A beat accepted in
phase ``p`` of round ``r`` with tag ``t`` is handled as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - ``t`` is round ``r-1``, ``p < D``, word not yet written
     - Written. Counts for the events and parities of round ``r-1``.
   * - as above, word already written this round, or written by a lower
       lane in the same cycle
     - Dropped, counted in ``CNT_BEAT_DUP``. The lowest lane wins.
   * - ``t`` is round ``r-1`` and ``p >= D``, or ``t`` is round ``r-2`` and
       ``p < D``
     - Late. Dropped, counted in ``CNT_BEAT_LATE``, raises late round.
   * - any other tag, or the cadence is stopped, or the beat's round is lost
     - Dropped, counted in ``CNT_BEAT_TAG``.

A beat of a round before ``START_ROUND`` has a wrong tag.

Lanes never stall, and four beats can be written in one cycle. Readout of a
round may arrive in any order.

The expected words of a round are those that hold at least one slot of its
mask. At phase ``D+3`` of round ``r``, every expected word of round ``r-1``
that was not written is an erasure.

Event stream
============

For every round ``r`` the block sends one event frame to the decoder, in round
order: a header beat, an erasure beat and 16 event beats, with ``ev_tlast`` on
the last. The frame of round ``r`` starts no earlier than phase ``D+4`` of
round ``r+1``.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - round number
   * - 16
     - lost
   * - 17
     - erasure present
   * - 19:18
     - zero
   * - 23:20
     - parity round of context 0 to 3 (bit 20 is context 0)
   * - 24 + 8c + 7 : 24 + 8c
     - operation ID of context ``c`` if its bit above is set, else zero
   * - 63:56
     - session number

The erasure beat has bit ``w`` set for every erased word ``w``. Event beat
``k`` carries the events of slots ``64k`` to ``64k + 63`` in the layout of the
mask beats. The event of a slot is its result in round ``r`` XOR its result in
round ``r-1``, where a result in a word that was not written, or in a lost
round, reads as 0.

The event frame of round ``r-1`` reads the results of rounds ``r-1`` and
``r-2``, and must be complete before phase 0 of round ``r+2``, when the
buffer of round ``r-2`` is reused. If it is not, round ``r+1`` is lost: its
beats are dropped and counted in ``CNT_BEAT_TAG``, all of its expected words
are erasures, and its event frame has the lost flag set and 16 zero event
beats. A lost round raises late round and is counted in ``CNT_ROUND_LOST``. A
round whose mask frame was skipped is lost in the same way.

Closed rounds wait for the decoder in a queue of 8. If the decoder stalls for
longer, event frames still come one per round and in order, but a frame whose
round did not fit in the queue has every word erased and no parity-round bits
or operation IDs. The block counts at most 16,383 such rounds outside the
queue, and a round that closes while 16,383 wait outside it is not counted.
The frames of the counted rounds carry consecutive round numbers from the
first round that did not fit, so the rounds left without a frame are the
newest of the backlog. The round numbers skip from the last of those frames to
the first round that fits in the queue again, by the number of rounds not
counted.

Parity
======

The raw parity of a context in a round is the XOR of the results of every slot
whose map entry is valid and names that context, for the words written in that
round. It is complete when every word that holds such a slot is written, or at
phase ``D+3`` with the erased flag if any of those words is an erasure. A
context with no valid map entry has parity 0 and is complete early in the
readout window. The
parity of a context closes no later than 4 cycles after the edge that accepts
the last seam beat of its round. This latency is measured inside the block by
its checkers.

An operation is unreliable when its parity round is erased, or when any word
holding a slot of its context is an erasure in any of its active rounds (the
``d`` rounds of a merge, the one round of a split or measure).

Correction stream
=================

Each beat is one record.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - operation ID
   * - 8
     - final
   * - 9
     - time-like flip
   * - 10
     - frame X flip
   * - 11
     - frame Z flip
   * - 12
     - not decoded
   * - 15:13
     - ignored
   * - 23:16
     - session number
   * - 31:24
     - ignored

``cor_tready`` is high from the first rising edge at which ``rst_n`` is
sampled high, except in a cycle that follows one in which a retire waits and a
final record is accepted (see `Cross-instance merges`_). It is then low for
that one cycle. A retire lowers it at most once, and it is never low in two
cycles in a row.

A record is accepted only while its operation has a commit entry, that is from
phase 1 of the round in which it is granted until it commits. The decoder may send any number
of records per operation, in any order across operations, and the last one
must be final. The block drops a record, raises the decoder cause and counts it
in ``CNT_DECODER_ERR`` when its session number differs from the running one,
when its ID has no commit entry, or when a final record was already received
for that entry.

The decoder sets the not-decoded bit in a record of an operation whose
correction it did not compute. An accepted record with that bit set, final or
not, makes its operation unreliable.

Commit
======

An operation commits once its parity round is closed, every active round has
closed, and its final record is in. It commits exactly once. The outcome is the
raw parity XOR every time-like flip received for it. The unreliable flag is set
as given under `Parity`_. A commit clears the ID's in-flight bit, sets
committed, stores the outcome and unreliable flag in the outcome table
(``OUTCOME``), appends an entry to the outcome log, updates the frame, and
frees the commit entry. At most one operation commits per cycle. The order of
operations that become ready in the same cycle is free.

When the parity and active rounds are already closed, the commit takes place
at the edge after the one that accepts the final record. When the final record
is in before the last round closes, the commit takes place at the first or
second edge after that close.

An operation whose final record does not come commits by the record timeout,
so that no behavior of the decoder can keep its commit entry for good. Let
round ``c`` be the round in which the last active round of the operation
closes: round ``q+1`` for a last active round ``q``, or a later round when the
owner of a cross-instance merge settles that round late. If its final record
has not been accepted before phase 0 of round ``c+k``, and ``k`` is at least
``T``, where ``T`` is ``RECORD_TIMEOUT`` at that phase 0, the operation times
out at the first such phase 0. So a lowered ``RECORD_TIMEOUT`` times out every
waiting operation that it has passed, at the next phase 0. A write to
``RECORD_TIMEOUT`` that completes in a phase-0 cycle applies from the next
phase 0.

A timed-out operation commits in that round as if its final record had been
accepted in the phase-0 cycle, with the unreliable flag set: the outcome is the
raw parity XOR every time-like flip accepted for it, and the frame flips
accepted for it are applied. The commits of operations whose final record is in
keep their commit edges as stated, and the timed-out operations commit one per
cycle in the other cycles, in an order that is free, and all by phase 48 of
that round. A retire counts a timeout commit as another commit, so a retire
that waits while one takes place commits as stated in `Cross-instance merges`_.
Each timeout commit raises the decoder cause and counts in
``CNT_RECORD_TIMEOUT`` as an event of the cycle after its commit edge.

A timeout commit sets the owed bit of its ID (``OUTCOME``). The ID is owed a
record from the timeout until a final record of that ID with the running
session number is accepted, or until you write 1 to
``RECORD_TIMEOUT.CLEAR_OWED``, which clears every owed bit. A push of an ID
that is owed a record is refused as ID busy, so a late record can never be
taken for a later operation. A record of the operation accepted in the phase-0
cycle of its timeout or later is dropped, before the commit as one whose final
record was already received, and after it as one with no commit entry. Note
that an operation that times out commits before a correction that may still
come, which the unreliable flag marks. You should therefore set
``RECORD_TIMEOUT`` above the decoder's longest record latency, and clear the
owed bits once you know that no more records will come, for example after a
reset of the decoder.

The edge at which an operation commits is its commit edge. The outcome table
and the outcome log take the commit at that edge, so an APB access in the
cycle after the commit edge sees it in ``OUTCOME``, ``LOG_STATUS`` and
``LOG_DATA``, and an access in the cycle that the commit edge ends does not.

Pauli frame
===========

The frame holds an X bit and a Z bit for each patch, readable in ``FRAME``,
and a transform for each patch, readable in ``XFORM``. The transform is the
product of the Clifford gates applied to the patch since reset, kept as a 2 x 2
matrix over GF(2) whose bit 0 is the x part of the image of X, bit 1 its z
part, bit 2 the x part of the image of Z and bit 3 its z part. Reset sets the
identity (``4'b1001``). A Pauli ``{x, z}`` maps to
``{x m0 ^ z m2, x m1 ^ z m3}``.

The frame changes as follows.

* A rotation multiplies the patch's frame and transform by H (``4'b0110``) at
  the phase-0 edge of the decision that grants it.
* An issued S or S dagger multiplies them by S (``4'b1011``) at the edge of
  its issue transfer, so a frame of X becomes Y.
* A commit applies its byproduct Pauli to the target patch if the outcome is 1,
  and the record's frame flips (the XOR of the X and Z flips of all its
  records) in every case.
* A taken Pauli conditional applies its Pauli to its patch.

A commit or a Pauli conditional records the patch's transform ``T0`` when it
starts (at the grant of a merge, split or measure, and at the arming of a
conditional). Its Pauli ``P`` is applied to the frame as
``P x inverse(T0) x T`` where ``T`` is the transform before the edge. All
updates of one cycle are applied together, and a rotation or S of the same
cycle acts after them.

``FRAME`` and ``XFORM`` show a commit's update from the second cycle after its
commit edge, and that of a Pauli conditional that the commit decides one cycle
later.

Feed-forward
============

A conditional is allocated when it is pushed. Its awaited outcomes are read
from the outcome table at push, and later taken from commits. It is decided
when every awaited outcome is known.

A Pauli conditional is armed as soon as it heads its patch's queue. It records
the transform and leaves the queue, and the patch goes on. When armed and
decided, a taken Pauli conditional updates the frame and a not-taken one is
dropped.

A non-Pauli conditional is armed in the first cycle in which it heads its
patch's queue and the patch has no operation in the current round nor in the
round already decided. A hold for a conditional ahead of it is not an
operation. A Pauli conditional is armed even while its patch is disabled. From
then on the patch is held, idle in every round, until the conditional is
decided and, if taken, issued. The conditional stays at the head of its queue
while it holds the patch, so every instruction behind it waits, Pauli
conditionals included. The patch is released in the cycle after the issue
transfer or the not-taken decision, the conditional leaves the queue, and the
patch is free for other operations at the next phase 0.

An instruction heads its queue from the cycle after the push that brings it
into an empty queue, from the cycle after the instruction ahead of it starts
or, if that is a Pauli conditional, arms, and from the release cycle if that is
a non-Pauli conditional. At most one conditional arms per patch in a cycle.
So a run of Pauli conditionals arms one per cycle, and a non-Pauli conditional
directly behind another one arms in the release cycle when its patch is free.
A conditional that is already decided not taken when it arms releases its
patch in the next cycle, so a run of them also arms one per cycle.

The block keeps the first three instructions of each patch's queue in
registers and reads the others from its instruction store, one per cycle for
all patches in turn. The arming cycles above are exact while no other patch
has had more than three instructions queued in the last 24 cycles. Otherwise
reads for other patches can come first, and a conditional can arm up to 7
cycles later than given above.

An armed, decided, taken non-Pauli conditional waits for the issue port. The
port sends one beat per cycle, always the oldest waiting conditional by push
order. A beat stays unchanged until it is taken, so a conditional that becomes
due while it waits goes after it.

.. list-table:: Issue beat
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - patch
   * - 3
     - zero
   * - 7:4
     - gate code
   * - 15:8
     - tag
   * - 16
     - unreliable (any awaited outcome unreliable)
   * - 31:17
     - zero

Latency. When a commit decides an armed conditional, ``iss_tvalid`` is high
for it in the cycle after edge 2, where edge 0 accepts the deciding final
record and the commit takes place at edge 1. When one commit decides several
armed conditionals, the ``k``-th (from 0, oldest first) is valid by the cycle
after edge ``2 + k`` while ``iss_tready`` is high. The first five therefore
leave within 6 cycles. A burst of six to eight cannot, because the port takes
one issue per cycle. When the conditional is armed after its commit, the count
starts at arming.

Session number
==============

Software writes ``CTRL.SESSION`` before it starts the cadence, and should
change it before each run. The running session number is taken at the start of
the cadence. It goes out in every event header, and the decoder must return it
in each correction record, so records that were owed to an earlier run of the
same instance are dropped after a reset.

Neighbor links
==============

Each instance has an east and a west link. A link carries one 32-bit beat per
cycle in each direction and has no backpressure: a beat is transferred in
every cycle in which its ``tx_valid`` is high. You connect ``east_tx_*`` of an
instance to ``west_rx_*`` of its east neighbor, and ``west_tx_*`` to
``east_rx_*`` of its west neighbor. The beat formats, the messages and the
rules of cross-instance merges are specified in the neighbor link document
(Ferrite-LSC neighbor link, sections Link beats, Reset and HELLO, and Link
errors). This section gives what you see at the link ports.

Transmit
--------

An instance sends three kinds of beat on each link, in this order of
priority:

#. HELLO, in the second cycle after reset (see below).
#. A report beat. A partner's report of a round is on the link in the second
   cycle after the cycle in which the round closes, so in phase ``D+5`` at the
   latest. The reports of all four tags that close in the same cycle share one
   beat, and a field whose tag has no report is zero. A report beat is never
   delayed.
#. A control beat (READY, GO, SPLIT-GO). The control beats of a phase-0
   decision join a queue of four beats per link in tag order. The first can
   be on the link in phase 1, and each beat leaves in the first cycle without
   a report beat after the beats ahead of it have left.

In a cycle with none of these, and in every cycle of reset from its first,
``tx_valid`` is low and ``tx_data`` is 0.

Receive
-------

A beat on ``rx_valid`` and ``rx_data`` in cycle ``c`` is registered at the end
of cycle ``c``, decoded in cycle ``c+1`` and acted on at the end of cycle
``c+1``. A report therefore takes three edges from the transmit register of
the partner to its use at the owner.

A beat that does not follow the format of its type is dropped, raises the link
cause and adds 1 to ``CNT_LINK_ERR``. The two links are checked separately, so
two malformed beats in one cycle add 2. These beats are malformed:

.. list-table::
   :header-rows: 1

   * - Beat
     - Malformed when
   * - Control beat (bit 31 set)
     - The kind (bits 30:28) is 4 to 7, or a bit of 24:4 is set.
   * - HELLO
     - The tag, the epoch or the value is not zero.
   * - SPLIT-GO
     - The value is not zero.
   * - Report beat (bit 31 clear)
     - A bit of 30:24 is set.

A well-formed beat that the protocol state does not expect (the table in
section Link errors of the neighbor link document) is also dropped and
counted.

Reset and HELLO
---------------

While ``rst_n`` is low, ``east_tx_valid`` and ``west_tx_valid`` are low and
the receive ports are not sampled. A reset loses the beats that wait in the
instance's own transmit register and control queue.

Count the cycle in which ``rst_n`` returns high as cycle 1. In cycle 1 both
links are idle, and in cycle 2 each sends HELLO (0xB0000000). Report beats and
control beats can leave from cycle 3 on. A well-formed beat other than HELLO
that is received in cycles 1 to 16 is dropped and not counted. The first such
beat that is decoded is the one received in cycle 17. HELLO is decoded in any
cycle, and a malformed beat is counted in any cycle.

When an instance decodes a HELLO on a link, it empties its control queue for
that link, so none of those beats reach the neighbor. A beat already on the
way, in the transmit register, still goes out in the next cycle, and the quiet
time of the neighbor drops it. The other effects of HELLO on merges across
that link are given in the neighbor link document, section Reset and HELLO.

Registers
=========

Registers are 32 bits wide at 32-bit aligned byte addresses. Reserved bits
read as 0 and ignore writes. Writes honour ``pstrb`` byte by byte, and a range
check applies to the value after the strobes. An access to an address that is
not listed, a write to a read-only register and each case marked below
complete with ``pslverr`` high and change nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C530001
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - 0 ``RUN`` (write 1 starts, reads 1 while running), 1 ``SYNC_EN``,
       15:8 ``SESSION``
   * - 0x008
     - ``START_ROUND``
     - RW
     - 0
     - 15:0 first round number
   * - 0x00C
     - ``DEADLINE``
     - RW, shadowed
     - 48
     - 5:0 ``D``, 1 to 60, else ``pslverr``
   * - 0x010
     - ``LINK_TIMEOUT``
     - RW, shadowed
     - 16
     - 7:0 cycles, at least 8, else ``pslverr``
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - 15:0 round, 21:16 phase, 24 running, 25 map swap pending
   * - 0x018
     - ``INSTR_LO``
     - RW
     - 0
     - low word of the next instruction
   * - 0x01C
     - ``INSTR_HI``
     - RW
     - 0
     - high word, a write pushes the instruction
   * - 0x020
     - ``QUEUE``
     - RO
     - 0
     - 6:0 queued instructions, 12:8 pending conditionals, 18:16 ``REFUSE``
       (reason of the last refused push)
   * - 0x024
     - ``MAP_CTRL``
     - RW
     - 0
     - 0 ``SWAP`` (write 1 requests a swap, reads 1 while pending),
       1 ``CONFLICT`` (reads 1 once the pending swap has met a conflict)
   * - 0x028
     - ``FRAME``
     - RO
     - 0
     - 7:0 X bit of patch 0 to 7, 15:8 Z bit of patch 0 to 7
   * - 0x02C
     - ``XFORM``
     - RO
     - 0x99999999
     - ``4p+3:4p`` transform of patch ``p``
   * - 0x030
     - ``LOG_DATA``
     - RO, a read pops
     - 0
     - 7:0 operation ID, 8 outcome, 9 unreliable, 15 valid, 31:16 round of
       the parity round. Reads 0 when the log is empty.
   * - 0x034
     - ``LOG_STATUS``
     - RW
     - 0x100
     - 5:0 level, 8 empty, 9 overflow (write 1 clears)
   * - 0x038
     - ``IRQ_STATUS``
     - RW
     - 0
     - 6:0 causes, write 1 clears
   * - 0x03C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 6:0 enables
   * - 0x040
     - ``CNT_MASK_LATE``
     - RW
     - 0
     - late or skipped mask frames
   * - 0x044
     - ``CNT_BEAT_LATE``
     - RW
     - 0
     - late readout beats
   * - 0x048
     - ``CNT_BEAT_DUP``
     - RW
     - 0
     - duplicate readout beats
   * - 0x04C
     - ``CNT_BEAT_TAG``
     - RW
     - 0
     - readout beats with a wrong tag or of a lost round
   * - 0x050
     - ``CNT_ROUND_LOST``
     - RW
     - 0
     - lost rounds
   * - 0x054
     - ``CNT_DECODER_ERR``
     - RW
     - 0
     - dropped correction records
   * - 0x058
     - ``CNT_SYNC_ERR``
     - RW
     - 0
     - misplaced ``round_sync`` pulses
   * - 0x05C
     - ``CNT_PUSH_REFUSED``
     - RW
     - 0
     - refused pushes
   * - 0x060
     - ``CNT_MAP_CONFLICT``
     - RW
     - 0
     - swap requests that met a conflict
   * - 0x064
     - ``CNT_LINK_ERR``
     - RW
     - 0
     - link errors, every event that raises the link cause, up to four in a
       cycle (see `Neighbor links`_)
   * - 0x068
     - ``CNT_RECORD_TIMEOUT``
     - RW
     - 0
     - operations committed by the record timeout
   * - 0x06C
     - ``RECORD_TIMEOUT``
     - RW
     - 256
     - 11:0 rounds, 1 to 4,095, else ``pslverr``; 31 ``CLEAR_OWED``, a write
       of 1 clears every owed bit, reads 0
   * - 0x080 + 8p
     - ``PATCH_RANGE[p]``
     - RW, shadowed
     - 0
     - 9:0 base slot, 26:16 slot count; base + count above 1,024 gives
       ``pslverr``
   * - 0x084 + 8p
     - ``PATCH_CFG[p]``
     - RW, shadowed
     - 0x003
     - 3:0 distance, 3 to 15, else ``pslverr``; 8 enable
   * - 0x400 + 4i
     - ``OUTCOME[i]``
     - RO
     - 0
     - 0 in flight, 1 committed, 2 outcome, 3 unreliable, 4 owed a record,
       for ID ``i``
   * - 0x800 + 4k
     - ``MAP[k]``
     - RW
     - 0
     - shadow map entries ``8k`` to ``8k+7``, entry ``8k+i`` in bits
       ``4i+3:4i`` as 1:0 context, 2 valid, 3 zero

Counters are 16 bits, saturate at 65,535, and are cleared by any write. An
event in the cycle of the write is still counted, and one in the two cycles
before it may be.

Interrupts
----------

``IRQ_STATUS`` bits are set by the causes below and cleared by writing 1.
``irq`` is high while any bit set in ``IRQ_STATUS`` is also set in
``IRQ_ENABLE``. A cause that fires in the cycle of its clear stays set, and
one that fires in the two cycles before it may.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Raised by
   * - 0
     - late round
     - a late or skipped mask frame, a late readout beat, a lost round
   * - 1
     - map conflict
     - a swap deferred by a conflict, once per request
   * - 2
     - queue
     - a refused push
   * - 3
     - log overflow
     - a commit while the log holds 32 entries
   * - 4
     - decoder
     - a dropped correction record, a record timeout
   * - 5
     - link
     - a malformed or unexpected link beat, a report timeout, a HELLO that
       cancels or breaks a pairing
   * - 6
     - sync
     - a misplaced ``round_sync`` pulse

Outcome log
-----------

Every commit appends an entry at its commit edge (see `Commit`_), in commit
order. A read of ``LOG_DATA`` returns the oldest entry and removes it at the
edge that ends its access phase. A commit whose edge finds the log full drops
the new entry, sets ``LOG_STATUS.OVERFLOW`` and raises the log-overflow cause.
A read whose access phase ends at the commit edge and that commit are both
served, also when the log is full, and then no entry is dropped. A read in the
cycle after the commit edge comes too late for that: with 32 entries in the
log, that commit is dropped and the read leaves 31 entries.

Boundary map
------------

The map has a shadow bank, written through ``MAP``, and an active bank, used
for the mask and the parities. A write of 1 to ``MAP_CTRL.SWAP`` requests that
the shadow be copied to the active bank. A write of 1 to ``SWAP`` while a swap
is pending changes nothing. While the cadence is stopped the copy
is made within 8 cycles. While it runs, the copy is made at a phase 0 at which
no mask frame is being sent and no open or reserved context is referenced by
a changed entry, in either bank. An entry is changed when its shadow and active values
differ. A request that meets such a conflict stays pending, raises the
map-conflict cause and counts once, and is retried at every later phase 0. A
copy made at phase 0 of round ``r`` is used by the decisions of that phase and
the mask of round ``r+1``. A map write in the 8 cycles before phase 0 may defer
the copy to the next phase 0, and a request made in a phase-0 cycle waits for
the next boundary.
