==================
Ferrite-LSC design
==================

Ferrite-LSC is split into eight units that share one clock and one reset.
The scheduler runs the round cadence and decides what every patch does in each
round. The ingest unit collects readout into a three-bank round buffer and
streams detection events. The boundary map and the parity unit turn readout
into seam parities. The commit unit waits for the decoder's corrections and
commits each outcome once. The frame unit keeps the Pauli frame, the
feed-forward unit issues conditional gates, and the register file connects
software. The behaviour seen at the ports is specified in the interface
document. This document describes how the units divide the work and the timing
contracts between them.

.. code-block:: text

             APB                                        round_sync
              |                                             |
         +----v-----+   ctrl    +--------------------------v---+  mask stream
         | lsc_regs |---------->|          lsc_sched           |------------->
         +----------+           | cadence, queue, grant, mask  |
            ^  ^  ^             +--+-------+--------+-------+--+
            |  |  |          plan  |  expect|   alloc|  cond |  mask map
            |  |  |                v       v        |       v
            |  |  |   lanes  +-----------+  events  |   +--------+ issue
            |  |  |  ------->| lsc_ingest|--------> |   |lsc_ffwd|------->
            |  |  |          +-----+-----+          |   +---^----+
            |  |  |           beats|                |       |
            |  |  |          +-----v-----+  map +---v-------+-----+
            |  |  |          | lsc_parity|<---->| lsc_bmap        |
            |  |  |          +-----+-----+      +-----------------+
            |  |  |          results|
            |  |  |          +-----v-----+  corrections
            |  |  +----------| lsc_commit|<------------
            |  |   commits   +-----+-----+
            |  |                   | commits
            |  |             +-----v-----+
            |  +-------------| lsc_frame |
            |     frame      +-----------+
            +-- map window, outcome table

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``lsc_sched``
     - Cadence and bank pointer, instruction payload array with its free
       list, per-patch index queues with head and look-ahead registers, push
       checks, per-patch state machines, the phase-0 grant step, and the mask
       frame builder.
   * - ``lsc_ingest``
     - Four lane front ends, the three-bank round buffer, deadline and
       erasures, the event frame serializer and the lost-round rule.
   * - ``lsc_bmap``
     - Shadow and active map banks, the swap check, word reads for the
       parity lanes, per-context word vectors and mask beat reads.
   * - ``lsc_parity``
     - Four parity contexts with the four-stage masked XOR pipeline,
       completion at the deadline, and erasure reports for every active
       round.
   * - ``lsc_commit``
     - Sixteen commit entries, the correction record match, exactly-once
       commit, and the 256-entry outcome table.
   * - ``lsc_frame``
     - X, Z and transform per patch, with the adjusted-update rule.
   * - ``lsc_ffwd``
     - Sixteen conditionals, push-time capture from the outcome table,
       arming, the age matrix and the issue port.
   * - ``lsc_regs``
     - APB slave, configuration, push pair, map window, outcome log,
       counters and interrupts.

Storage
=======

No array exceeds 4,096 bits, so every store is built from flops. The payload
array and the outcome log sit behind the ``lsc_ram_1r1w`` wrapper so that a
macro can replace them.

.. list-table::
   :header-rows: 1

   * - Store
     - Size
   * - Instruction payloads
     - 64 x 64 bits
   * - Patch index queues
     - 8 x 64 x 6 bits
   * - Round buffer
     - 3 x (1,024 + 64 + 64 + 64 + 16) bits
   * - Boundary map
     - 2 x 1,024 x 3 bits
   * - Outcome table
     - 256 x 4 bits
   * - Commit entries and conditionals
     - 16 entries each
   * - Outcome log
     - 32 x 32 bits

Timing contracts
================

Every signal between units is named in ``lsc_pkg`` and the interfaces. Unless
stated otherwise an output is driven from a register. Edge ``n`` below is the
``n``-th rising edge after the edge that accepts a beat or record at a port.

Cadence
-------

``cadence.running`` is high from phase 0 of the first round. ``boundary`` is
high in every phase-0 cycle, ``deadline`` in the cycle whose phase equals the
active deadline ``D``, and ``drain`` in the cycle of phase ``D+3``. Beats
accepted in a cycle with ``deadline`` high or later are late. ``open_round`` is
``r-1`` in round ``r``, and ``open_valid`` is low in the first round of a run.
``open_bank`` is the bank of round ``r-1`` and ``prev_bank`` that of round
``r-2``. The bank pointer steps 0, 1, 2 at every boundary and is 0 in the first
round, because the 16-bit round number wraps at a value that is not a multiple
of 3.

Plan and expected words
-----------------------

The scheduler decides round ``r+1`` in the phase-0 cycle of round ``r``.
``plan.valid`` is high in phase 1 with ``plan.round = r+1`` and one
``ctx_plan_t`` per context: active, the commit entry whose active round it is
(if any), its operation ID, and whether the round is that operation's parity
round or last active round. A merged round with no operation has
``entry_valid`` low.

``expect_words.valid`` is high in phase 3 of round ``r`` with the expected
word vector of round ``r+1``. The vector is computed from the patch table and
the per-context word vectors, not from the mask stream, so it is on time even
when the mask frame is late. It is taken in phase 2, after a swap made at
phase 0 has reached the word vectors, so the mask and the expected words of a
round come from the same map. ``skipped`` is set when the mask frame of round
``r+1`` will not be sent.

The register file counts a skipped round as lost from ``sched_skip``, which
pulses in phase 1 of the round whose boundary skipped the frame. The ingest
unit leaves skipped rounds out of ``lost_round``, which covers only the rounds
that are lost because their bank cannot be reused.

Mask map and swap
-----------------

The mask builder asks for mask beat ``beat_idx`` with the active contexts of
that round, and ``lsc_bmap`` returns the 64 map bits one cycle later.
``frame_busy`` is high from the start of a mask frame until its last beat is
accepted. ``ctx_busy`` holds every context that is open or reserved, as the
scheduler sees it before the grants of the phase-0 cycle. A swap is made at
the end of a phase-0 cycle, so the grants of that cycle and the mask of round
``r+1`` see the new map. The per-context word vectors (``ctx_words``) are
registered from the active bank, so they show the swap from phase 2 on.

Readout and parity
------------------

``lsc_ingest`` registers each accepted lane beat at edge 1 and, if the word is
written to the bank, presents it on ``beats`` in the cycle after edge 1.
``lsc_parity`` presents the word indices on ``lane_map`` and registers the map
entries at edge 2, reduces and accumulates at edge 3, and checks completion at
edge 4. ``parity_res`` pulses are registered, so a parity closes in the cycle
after edge 4. ``beats.erase_valid`` is high in the cycle of phase ``D+3`` with
the erasure vector of round ``r-1``, so that a parity still open closes with
the erased flag at the end of that cycle.

For every context and round the parity unit reports, by commit entry: the
parity (``par_*``) in the operation's parity round, an erasure (``era_*``) in
any active round that has one, and the end of the active rounds (``end_*``)
once the last active round has closed. ``ctx_done`` pulses when a context is
no longer open.

Commit and feed-forward
-----------------------

``alloc`` carries the free entry count and the first four free entries, both
registered. The scheduler grants against the values of the phase-0 cycle and
pulses ``alloc.valid`` in phase 1 with the entry it chose. The commit unit
records the target patch's transform in that cycle.

A correction record accepted at edge 0 is matched and, if its entry is
complete, committed at edge 1. ``commit_bus`` is valid in the following cycle.
The feed-forward unit decides and selects in that cycle and registers the issue
beat at edge 2. The frame applies the commit's update at edge 2.

The scheduler arms conditionals in the cycle in which they become eligible,
every patch at once. A Pauli conditional is eligible once it heads its queue
and no conditional ahead of it holds the patch. A non-Pauli conditional also
needs a patch with no operation, which is first the case in the phase-0 cycle
of the round after the patch's last operation. A held patch counts as free in
the cycle in which its ``cond.release_patch`` bit is high. ``cond.arm_valid``
(one bit per patch) and ``cond.arm_idx`` are driven combinationally in the
arming cycle. The feed-forward unit records the patch transform and marks the
entry armed at the end of that cycle. An entry that is already decided not
taken is dropped in the same cycle, so its patch is released in the next. A
decided, taken conditional is selected from the armed register in the next
cycle, so its issue beat is valid from phase 2 when it arms in phase 0.

Each patch queue keeps the two instructions behind its head in look-ahead
registers, so that the next one heads the queue in the cycle after the head
leaves. The queue refills these registers from the payload array, one read
per cycle for all patches in turn. Three registers let a run of conditionals
on one patch arm one per cycle, although a read takes two cycles to reach the
head. The head is never bypassed from the read data, because the grant path
from the head registers has no slack to spare.

Push
----

A push reaches the scheduler in the APB access cycle of the ``INSTR_HI``
write. The scheduler, the outcome table lookup and the feed-forward unit answer
in the same cycle, and ``push_ok`` gives ``pslverr``. ``cond.push_accept`` and
``otab.set_valid`` pulse in that cycle for an accepted push. The outcome table
takes a commit at the commit edge, a cycle ahead of ``commit_bus``, so a
conditional pushed while ``commit_bus`` carries one of its IDs finds that
outcome in the table.

Round timing budget
===================

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Decision and grants
     - phase 0
   * - Plan, allocation
     - phase 1
   * - Mask frame (17 beats at full rate)
     - phases 1 to 18, must end by 47
   * - Readout of the previous round
     - phases 0 to ``D-1``
   * - Parity drain
     - 3 cycles after ``D``
   * - Event frame (18 beats at full rate)
     - from ``D+4``, must end before phase 0 two rounds later
