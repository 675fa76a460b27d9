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
       completion at the deadline, erasure reports for every active round,
       and the owner and partner roles of cross-instance merges.
   * - ``lsc_commit``
     - Sixteen commit entries, the correction record match, exactly-once
       commit, the record timeout, the retire path, and the 256-entry outcome
       table.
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
accepted. ``ctx_busy`` holds every context that is reserved, or open and not
released by a ``ctx_done`` of the same cycle, as the scheduler sees it before
the grants of the phase-0 cycle. A swap is made at the end of a phase-0 cycle,
so the grants of that cycle and the mask of round ``r+1`` see the new map. The
per-context word vectors (``ctx_words``) are registered from the active bank,
so they show the swap from phase 2 on.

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

Cross-instance contexts
~~~~~~~~~~~~~~~~~~~~~~~

A context whose plan carries a role in ``plan.xlink`` runs the same pipeline,
and ``lsc_parity_xlink`` handles its pairing. The pairing (role, link, tag and
epoch) is taken from the first plan that names it and is kept until the
context is released, or until a plan names a different pairing for that
context. The merged rounds between the last merge round and the split are
neither reported nor settled. The owner tells them by their missing commit
entry, and the partner by ``last_round``, which the plan must set in the
partner's last merge round as in the owner's.

A partner context sends one report for each merge round and one for its split
round, on its link and tag. The report is registered at the edge at which the
round closes and is valid on ``link_rep.tx_report`` for one cycle. The link
endpoint loads it into its transmit register at the next edge. A partner context gives nothing to the
commit unit, and its ``ctx_done`` pulses together with its split report.

.. list-table:: Partner report
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - 1
   * - ``epoch``
     - Epoch of the pairing.
   * - ``split``
     - The round is the split round.
   * - ``partial``
     - The round is a parity round (the first merge round or the split round).
   * - ``parity``
     - Raw parity of the partner's half in a parity round, else 0.
   * - ``erased``
     - A word of the context was an erasure in the round.

An owner context counts its active rounds as their read-out windows open, and
counts the reports that it accepts. The ``k``-th report belongs to the
``k``-th active round. A round is settled by the first of these events, and
never before phase ``D+3`` of its own read-out round, as a local round is:

.. list-table:: Owner settlement
   :header-rows: 1

   * - Event
     - Settled as
   * - Its report is decoded
     - The report's parity and erased flag.
   * - No report by phase ``D+3+T`` of its read-out round
     - Erased, with a link error in ``parity_link_errors``.
   * - The pairing was broken by a HELLO on its link
     - Erased, with no link error from this unit.

``T`` is the ``LINK_TIMEOUT`` value in force at phase ``D+3``. A report decoded
in the timeout cycle counts as in time. Rounds of one context settle in order
and at most one a cycle, so a round never settles before an older one. This
matters only if ``DEADLINE`` or ``LINK_TIMEOUT`` is lowered while a pairing
waits on a late partner, in which case the younger rounds whose timeouts have
passed settle one per cycle from the older round's timeout.
The timeout can fall up to four rounds after the read-out round (``T`` up to
255), so the unit keeps up to eight unsettled rounds per context and one timer
per read-out round, apart from the read-out window.

In a parity round the owner gives the commit unit ``par_*`` as soon as its
own half has closed and the report is in, which can be ahead of the
settlement, or else at the settlement. The value is the owner's own raw parity
XOR the partner's parity, with the erased flag of either half. At settlement
the owner gives:

* ``era_*`` when either half was erased or the report is missing,
* ``end_*`` when the operation's last active round is settled,
* ``ctx_done`` when the split round is settled.

The split that a broken merge raises with no split instruction queued has no
operation ID, so its plan carries no commit entry and no parity round. The
unit still counts and settles its round, which gives ``ctx_done``, and gives
the commit unit nothing for it.

When the partner's half closes last, a report that leaves the partner's
completion check at edge 4 is in the link's transmit register at edge 5 and
in the owner's receive register at edge 6, and it is applied at edge 7. A seam
parity across the boundary therefore closes 7 cycles after the last seam bit.
When the owner's half closes last, it closes at edge 4, as a local parity
does. The parity checker measures the latency of local contexts only.

Every received report is checked before it is used:

.. list-table:: Report checks
   :header-rows: 1

   * - Report
     - Action
   * - Epoch of a running owner pairing on its link and tag, round begun,
       ``split`` and ``partial`` as planned
     - Used and counted.
   * - Same, for a round that is already settled
     - Counted and dropped.
   * - Epoch of a broken pairing, or the last settled epoch on that tag with
       no running pairing
     - Dropped.
   * - Any other epoch, a round that has not begun, or a ``split`` or
       ``partial`` bit that does not match
     - Dropped and not counted, with a link error in ``parity_link_errors``.

A merge round that the next plan follows with the split round of the same
context ends the merge, so the unit marks it as the merge's last round. This
covers an owner's merge that a HELLO splits before its planned last round,
whose last merge round was planned without ``last_round``.

A HELLO clears the last epochs of its link. After a HELLO a started partner
pairing sends no more reports. A partner waiting to report its split round
drops that report and pulses ``ctx_done`` in the next cycle. An owner pairing
is broken and settles every round without a report as erased at phase ``D+3``
of its own read-out of that round.

``parity_link_errors`` is a registered count of the link errors of a cycle:
one for each link whose report beat has a field that is dropped with a link
error, however many of its fields are, and one for each owner context whose
round times out, so up to six.

Link error count
----------------

The register file adds the link errors of each cycle from three units into
``CNT_LINK_ERR``: ``link_error`` of the link endpoint (one bit per link, a
malformed beat), ``sched_link_error`` of the scheduler (one bit per link, an
unexpected control beat or a HELLO that cancels, breaks or marks cross-instance
work) and the count ``parity_link_errors`` of the parity unit. It adds at most four in a
cycle, as the interface states, saturating at 65,535 like the other counters,
and raises the link cause when any of them is nonzero. The three inputs
arrive with their units' own delays, so errors that the interface counts in
one cycle can be added over neighbouring cycles, and the limit of four
applies to the cycle in which they reach the register file.

Phase-0 grant
-------------

The grant step is spread over the last cycles of a round so that the phase-0
cycle holds only a short final stage. The request unit registers every head
with its decoded fields, its readiness and its push order relative to the other
heads. In the next cycle it raises the requests, claims contexts oldest first
and counts, for each request, the older requests that will take a commit entry,
and registers the result. The ranking that the phase-0 cycle uses is therefore
taken from the heads of phase 62 and the held patches, releases and patch
enables of phase 63.

The grant unit (``lsc_sched_grant``) holds the final stage, the
cross-instance grants, the pops and the commit entry claims. It contains the
request unit (``lsc_sched_request``), the patch unit (``lsc_sched_patch``),
which keeps each patch's round state, holds patches for conditionals and
derives the mask actions, and the plan unit (``lsc_sched_plan``), which keeps
each context's round state, collects the starts that the pairings promise and
registers the plan. The three are joined by flat ports, and synthesis builds
them as one unit with the rest of the scheduler.

.. list-table:: What still counts at a boundary
   :header-rows: 1

   * - Change
     - Counts at phase 0 of that round when it happens
   * - A head loaded into its register (by a push or a refill)
     - in its register in phase 62
   * - A patch released by its conditional (``cond.release_patch`` high)
     - by phase 63
   * - A patch table update that takes effect at the boundary
     - always, because a mask frame still open in phase 63 holds the update
       back to the next boundary
   * - A context released (``ctx_done``) or a reservation cancelled
     - by phase 0
   * - Free commit entries (``alloc.free_count``)
     - by phase 0, as the registered count
   * - A received READY, GO or SPLIT-GO
     - by phase 61 for a request of the grant step, by phase 63 for a promised
       start
   * - A HELLO
     - in phases 62 and 63 it withdraws the link's cross-instance requests of
       that boundary and raises the split of an owner's merge that it breaks,
       in phase 0 it withdraws all of them

A change that comes later takes part in the next boundary. In the final stage
a request is granted when its context was free at ranking or is free now, and
its count of older entry takers, plus the older takers of contexts freed since
the ranking, is below the free entry count. A cross-instance merge (READY or
GO) is ranked and granted on the same terms as a local one. A cross-instance request
that needs an entry (GO, SPLIT-GO or a broken owner's split) is counted in the
same way as a local one, so an older local request whose context is still open
in the phase-0 cycle takes no entry from it. A request withdrawn by a HELLO in
phase 62 or 63 is left out of every count. For a HELLO in the phase-0 cycle
itself the request unit registers the counts of older entry takers of every
request once for every set of links that the HELLO can withdraw (none, east,
west, both), and the final stage takes the set of the HELLO strobes of that
cycle through a 4-to-1 select, so a withdrawn request holds no entry against a
younger request of either kind.

The split of an owner's merge that a HELLO broke requests at every boundary
from the first one after the HELLO, in any merge or merged round. A HELLO in
phase 62 or 63 counts as a break already in the ranking, and the split's kind
is registered in phase 63 with that HELLO, so the split is granted at the
boundary that follows like the partner's split.

When no split instruction for that merge is queued, the patch queue is empty,
because the push refuses every other instruction on the patch until the split
comes. The request unit then raises the merge's own split from its pairing,
ranked ahead of every queued request, and the own splits of several pairings
in link and tag order. It needs a commit entry like any split but has no ID
to commit, so it claims no entry of the commit unit. The scheduler keeps its
place instead until its context is done. The request unit registers for every
request a second count of older entry takers, which also holds the own splits
of the decision and the places still kept, and the final stage compares that
count with the free entries, counting a place whose context is done in the
phase-0 cycle as free. The first count still selects the entry that the
request takes. For each own split it registers the kept places and the own
splits ahead of it in one count, so that compare also starts at a register.

The grant works out ahead of the phase-0 cycle, for every possible number of
older late takers, whether a request still finds a free entry and which entry
it takes, so the contexts freed in the phase-0 cycle only select among these.
A cross-instance grant takes its fields from its candidate, at most one per
pairing, and only its strobes wait for the grant. The link endpoint holds the
control beats of a decision in one register per tag and sends them lowest tag
first in cycles without a report. This keeps the order of a queue because
every beat of a decision has left before the next decision, which the link
checker asserts.

Commit and feed-forward
-----------------------

``alloc`` carries the free entry count and the first four free entries, both
registered. The scheduler grants against the values of the phase-0 cycle and
pulses ``alloc.valid`` in phase 1 with the entry it chose. The commit unit
records the target patch's transform in that cycle. An entry taken in phase 1
still shows as free in phase 2, one cycle longer than its own state, because
the list is counted from the entries' flops alone and is read only in the
phase-0 cycle.

A correction record accepted at edge 0 is matched and, if its entry is
complete, committed at edge 1. ``commit_bus`` is valid in the following cycle.
The feed-forward unit decides and selects in that cycle and registers the issue
beat at edge 2. The frame applies the commit's update at edge 2. The outcome
table and the outcome log take the commit at edge 1, the commit edge, as the
interface requires. For the log the commit unit drives
``commit_bus.log_valid`` and ``commit_bus.log_data`` combinationally in the
cycle that edge 1 ends, from the same select that writes the outcome table, and
the log FIFO appends them at that edge. A pop in that cycle is applied at the
same edge, so a full log keeps the entry exactly when it is read in the cycle
that the commit edge ends.

The scheduler retires a cross-instance operation that was cancelled before
it ran through ``alloc.retire_*``. A retire is taken in a cycle in which
``retire_valid`` and ``retire_ready`` are both high, and it is committed at
that edge like a regular commit: outcome 0, unreliable set, the round of its
request as the round tag, through the outcome table and ``commit_bus``, so
that the outcome log takes it too. The round of the request is the round
number of the cycle before the first cycle of ``retire_valid``, the cycle in
which the scheduler loads the retire, and the commit unit holds it in a
register while the retire waits. A retire makes no frame update. If
``retire_entry_valid`` is set, the commit entry ``retire_entry`` is freed at
the same edge without waiting for its records, and a later record for that ID
is dropped with the decoder error. The entry shows in ``alloc.free_count`` and
``alloc.free_idx`` one cycle later than an entry freed by a regular commit.
The scheduler must hold ``retire_valid`` and the retire fields until the
retire is taken.

``retire_ready`` is low in the first cycle after reset and in the cycle after
a final record is accepted, because that record may commit and the record
match is kept off the path into the scheduler's queues. It is also low in a
cycle in which a complete entry waits to commit, unless the retire waited in
the cycle before: then the complete entries wait a cycle and the retire goes
first. So a retire never collides with a regular commit. When a retire waits
in a cycle in which a final record is accepted, the unit drops ``cor_tready``
in the next cycle, so that the record stage is empty in the cycle after that.
A retire therefore waits at most two cycles: it is taken in the first, second
or third cycle of ``retire_valid``, and ``cor_tready`` falls at most once for
it and never in two cycles in a row. ``retire_ready`` still comes from
registers alone, and ``cor_tready`` from registers and ``rst_n``.
``retire_ready`` can be high in the first cycle of reset, and a retire taken
then is cleared with both units.

Each entry counts, in a 12-bit saturating counter, the phase-0 boundaries
since its ``end_*`` report. An end report in a phase-0 cycle closed its round
in the cycle before, so that boundary counts as the first. At a boundary at
which the count is at least ``ctrl.record_timeout`` (the ``RECORD_TIMEOUT``
register), an entry that has no final record, counting a final record in the
record stage in that cycle, times out. Because the count is compared as at
least, a lowered timeout times out every entry that has passed it at the next
boundary. The register changes at the edge that ends its write, so a write
completed in a phase-0 cycle is first used at the next boundary. The unit then
sets the entry's final, timed-out, owed and unreliable flags, so from the next
cycle the entry waits among the complete entries. A record that reaches the
record stage after the timeout finds the final flag set and is dropped with
the decoder error.

The held select takes a complete entry whose final record came before any
timed-out entry, and a record that completes its entry commits ahead of both,
so a timeout never moves those commits. A retire treats a waiting timed-out
entry like any other complete entry: the entry commits at edge 1, and the
retire goes first at edge 2 (or at edge 3 after a final record), as the
interface's retire rule allows. This bounds the timeouts of one boundary.
From phase 1 on, every cycle commits something while a timed-out entry waits.
Each of the 16 entries commits at most once in the round, because a freed
entry is granted again only at the next phase 0. Each retire needs a cycle in
which it waited while an entry committed, except one retire that waited in the
phase-0 cycle. So at most 16 entry commits and 17 retires fall in phases 1 to
33, and the last timeout commits by the edge that ends phase 33, well within
the phase 48 of the interface. If timeouts went after retires instead, a chain
of retires after a HELLO could take every cycle of a round. The unit pulses
``events.record_timeout`` in the cycle after the commit edge of each
timed-out entry, and the register file counts it in ``CNT_RECORD_TIMEOUT`` and
raises the decoder cause in that cycle, so a clear of either in that cycle
keeps the event.

The outcome table keeps an owed bit per ID next to in flight. A timed-out
entry owes its record from the timeout. A final record of its ID in the
running session that reaches the record stage clears the entry's owed flag,
as does ``ctrl.clear_owed``, which pulses in the cycle of a write of 1 to
``RECORD_TIMEOUT.CLEAR_OWED`` that completes without an error. The commit
copies the flag into the table. After the commit the same record or pulse
clears the table's bit, and at the commit edge itself it wins over the bit
that the commit writes. A record with another session number clears nothing,
because it was owed to an earlier run. The push check reads in flight and
owed from the same table lookup and refuses either as ID busy, so its timing
is unchanged, and the commit edge that clears in flight sets owed at once,
which leaves no cycle in which the ID looks free.

A record taken with the not-decoded bit sets its entry's unreliable flag, and
when that record completes the entry the commit takes the flag from the record
stage directly.

The scheduler arms conditionals in the cycle in which they become eligible,
every patch at once. A Pauli conditional is eligible once it heads its queue
and no conditional ahead of it holds the patch. A non-Pauli conditional also
needs a patch with no operation, which is first the case in the phase-0 cycle
of the round after the patch's last operation. A held patch counts as free in
the cycle in which its ``cond.release_patch`` bit is high. ``cond.arm_valid``
(one bit per patch) and ``cond.arm_idx`` are driven combinationally in the
arming cycle. The feed-forward unit records the patch transform and marks the
entry armed at the end of that cycle. An entry that is already decided not
taken is dropped in the same cycle, so its patch is released in the next.

A commit that decides an armed conditional not taken releases its patch in the
cycle in which ``commit_bus`` carries the commit, one cycle after the commit
edge, as the interface requires. For that release the unit keeps, for every
armed non-Pauli entry that one commit can decide, the awaited ID and the
outcomes that leave it not taken in registers, so the release only compares
``commit_bus`` with them and the condition logic stays off the arming path.
An issued conditional releases its patch in the cycle after the transfer. A
decided, taken conditional is selected from the armed register in the next
cycle, so its issue beat is valid from phase 2 when it arms in phase 0.

Each patch queue keeps the two instructions behind its head in look-ahead
registers, so that the next one heads the queue in the cycle after the head
leaves. The queue refills these registers from the payload array, one read
per cycle for all patches in turn. Three registers let a run of conditionals
on one patch arm one per cycle, although a read takes two cycles to reach the
head. The head is never bypassed from the read data, because the grant path
from the head registers has no slack to spare. The payload index at the head
of every index queue is held in a register and looked up a cycle ahead, so the
read address takes only the turn-by-turn pick of a patch and an 8-to-1 select.
While a queue has no entry waiting for a read, that register holds the lowest
free entry, which is where the next push is written, so the push strobe does
not reach it.

Push
----

A push reaches the scheduler in the APB access cycle of the ``INSTR_HI``
write. The register file merges the written bytes into the instruction and
marks the push in the setup phase, so the push leaves registers rather than
the bus inputs. The scheduler, the outcome table lookup and the feed-forward
unit answer in the access cycle, and ``push_ok`` gives ``pslverr``. ``cond.push_accept`` and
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
