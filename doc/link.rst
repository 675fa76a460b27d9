=========================
Ferrite-LSC neighbor link
=========================

A merge can cross the boundary between two neighboring instances. The instance
that holds the operation ID and commits it is the owner. The instance on the
other side is the partner: it runs its half of the seam in the same rounds and
sends its partial parities to the owner. The two instances talk over the east
and west link ports, one 32-bit beat per cycle in each direction, with no
backpressure. This document specifies that protocol, so that you can build the
link endpoint, a neighbor model for the testbench and the link tests from it.

The protocol was model-checked before its RTL was written, and the decisions
that the models forced are part of the rules below. What you see at the link
ports is given in the interface specification, section Neighbor links.

Pairings
========

A cross-instance merge names a link (east or west), a link tag (0 to 3) and
its role. The owner's instruction and the partner's instruction name the same
link tag, and each names its own patch and its own context. The merge and its
split on one tag form a pairing. A tag carries one pairing at a time, from the
partner's READY or the owner's GO until the last round of the split has been
settled on that side. A pairing whose split round closes on the partner, or is
settled on the owner, at the edge that ends phase 61, 62 or 63 still holds its
tag at the phase 0 that follows.

You must keep these rules when you program two linked instances:

* Push the cross-instance merges of a link in the same order on both
  instances. Local instructions may sit in between.
* Program the same ``DEADLINE`` on both instances, and start both with
  ``CTRL.SYNC_EN`` set so that their phases are equal.
* Use each link tag in one direction, so that every merge on a tag is owned
  by the same instance. The models check only that use.

Link beats
==========

Bit 31 of a beat tells a report beat (0) from a control beat (1). A report
beat carries a field for each of the four tags, so the reports of all tags go
out together and never wait for each other.

.. list-table:: Report beat
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - 0
   * - 30:24
     - zero
   * - ``6t+5 : 6t``
     - report of tag ``t``, see below

.. list-table:: Report field of one tag
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - valid
     - The field carries a report.
   * - 1
     - epoch
     - Epoch of the pairing.
   * - 2
     - split
     - The report is for the split round.
   * - 3
     - partial
     - The round is a parity round (the first merge round or the split
       round), so parity is valid.
   * - 4
     - parity
     - Raw parity of the partner's half of the seam in this round.
   * - 5
     - erased
     - A word of the partner's seam was an erasure in this round.

.. list-table:: Control beat
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - 1
   * - 30:28
     - kind: 0 READY, 1 GO, 2 SPLIT-GO, 3 HELLO, 4 to 7 reserved
   * - 27:26
     - link tag (zero for HELLO)
   * - 25
     - epoch (zero for HELLO)
   * - 24:4
     - zero
   * - 3:0
     - READY: distance of the partner's patch. GO: merge length. Otherwise
       zero.

Timing
------

A beat spends three edges on the link. When a partner's parity or round
closes at edge ``n``, its report is loaded into the transmit register at edge
``n+1``, reaches the owner's receive register at edge ``n+2``, and is decoded
and applied at edge ``n+3``. A seam parity across the boundary therefore
closes at most 7 cycles after the last seam bit, against 4 for a local seam.

A report is loaded in the cycle after its round closes, whatever else is
waiting. Control beats wait in a queue of 4 beats per link and go out in
cycles without a report. The first beat of a phase-0 decision is loaded at
the edge that ends phase 0. A phase-0 decision queues at most one control
beat per tag, so the queue cannot overflow. A control beat queued at phase 0
has at most three beats ahead of it and at most four report beats between,
so it is applied at the neighbor by the end of phase 9, well before the next
phase 0.

Normal operation
================

The sequence below is a merge of length ``d`` that starts in round ``r+1``.
Every decision is taken at phase 0, and both instances take theirs in the same
cycle.

.. list-table::
   :header-rows: 1

   * - When
     - Owner
     - Partner
   * - Phase 0 of round ``r-2`` or earlier
     -
     - The merge heads its patch queue, its context is free and the tag is
       idle. It reserves the context, holds the patch and sends READY with its
       patch distance.
   * - Round ``r-2`` or earlier
     - Latches the READY if its epoch equals the tag's epoch.
     -
   * - Phase 0 of round ``r-1``
     - The grant step grants the merge (conditions below). It reserves the
       context and a commit entry, sends GO with the merge length (the larger
       distance) and the tag's epoch, and toggles the tag's epoch.
     - Still held, it sends READY again. The owner drops it because the epoch
       no longer matches.
   * - Round ``r-1``
     -
     - Decodes GO and toggles the tag's epoch.
   * - Phase 0 of round ``r``
     - Decides that round ``r+1`` is merge round 1.
     - Decides that round ``r+1`` is merge round 1. Nothing can refuse it,
       because the context is reserved and the patch is held.
   * - End of phase 0 of round ``r``
     - The edge that takes the decision also captures the mask frame of
       round ``r+1``, so the merge has started.
     - Same.
   * - Rounds ``r+1`` to ``r+d``
     - Merge rounds.
     - Merge rounds. One report per round (see `Reports`_).
   * - Phase 0 of round ``r+d-1`` or later
     - If a commit entry is free, reserves it and sends SPLIT-GO. The split
       runs in the round after next.
     - Decodes SPLIT-GO, and decides the split at the next phase 0.
   * - Split round
     - Split.
     - Split, and one more report.
   * - After the split round
     - Settles the split round, then frees the context. The tag is idle.
     - Sends the split report, then frees the context. The tag is idle.

The owner grants a cross-instance merge at phase 0 when all of these hold:

* It heads its patch queue, and the patch's previous operation ends by round
  ``r``.
* A READY with the tag's current epoch is latched, and the tag is idle at the
  owner.
* Its context is free and no older queued instruction names that context.
* A commit entry is free, counted with the other grants of the same step.

A held partner repeats READY at every phase 0 until GO arrives. A repeated
READY is harmless: while the READY of a merge is latched another copy only
updates the latched distance, and once GO has toggled the epoch the copies are dropped.

State of each side
------------------

.. list-table:: Per link and tag
   :header-rows: 1

   * - State
     - Meaning
   * - Epoch
     - One bit per tag. Toggled by the owner when it sends GO and by the
       partner when it decodes GO. Cleared by reset and HELLO.
   * - READY latch
     - Valid and distance per tag, owner side. Set by a READY whose epoch
       equals the tag's epoch, cleared by GO and HELLO.
   * - Last epoch
     - Epoch of the last settled pairing per tag, owner side, so that a late
       report of that pairing can be told apart and dropped.
   * - Control queue
     - 4 beats per link.
   * - Quiet counter
     - 16 cycles after a reset (see `Reset and HELLO`_).

.. list-table:: Per pairing
   :header-rows: 1

   * - Side
     - State
   * - Owner
     - Step (queued, GO sent, decided, started, merged, SPLIT-GO sent, split
       decided, split round, settling), epoch, merge length, broken flag,
       rounds closed, rounds settled, reports received, unreliable flags of
       the merge and of the split, commit entries held.
   * - Partner
     - Step (queued, held, GO decoded, decided, started, merged, SPLIT-GO
       decoded, split decided, split round, reporting), epoch, merge length,
       broken flag, reports sent.

The epoch needs only one bit because a report can lag by at most one pairing.
A new pairing on a tag starts only after the owner has settled every round of
the previous one, and a pairing lasts several rounds.

Reports
=======

The partner reports every active round exactly once and in order: the ``d``
merge rounds and then the split round. A round's report is sent in the cycle
after the round closes on the partner, which is at phase ``D+3`` of the next
round at the latest. The reports of the first merge round and of the split
round carry the partial parity. The merged rounds between the last merge round
and the split are not reported.

The owner counts reports per pairing, and the ``k``-th report belongs to
active round ``k``. It settles a round either with its report or, if no report
has been decoded by phase ``D+3+T`` of the read-out round (``T`` is
``LINK_TIMEOUT``), as erased at that edge, and raises the link cause. A report
decoded in the timeout cycle counts as in time. A report that arrives after
its round was settled is counted and dropped, so the next report still lands
on the right round. Reports whose epoch is not that of the running pairing,
or that arrive after the pairing ended with the last epoch, are dropped.

A report dropped for its epoch, for a round that has not begun, or for a
``split`` or ``partial`` bit that does not match the round is not counted. The
owner settles the rounds of a pairing in order, at most one a cycle. A round
times out ``T`` cycles after its own read-out closes, with the ``T`` in force
at that close. If ``DEADLINE`` or ``LINK_TIMEOUT`` is lowered while rounds
wait, a round can time out before an older round or in the same cycle. It
then settles in the cycle after the round before it, so such rounds settle
one per cycle from the older round's timeout. Once
a HELLO has broken a pairing, the owner settles each round without a report
as erased at phase ``D+3`` of its own read-out of that round, without waiting
for the timeout.

An erased report, a missing report and a broken pairing each set the
unreliable flag of the operation whose round it is. The owner's merge outcome
is its own raw parity of the first merge round XOR the partial of the first
report XOR the time-like corrections. The split uses its own raw parity and
the split report in the same way. The merge's active rounds end when round
``d`` is settled, and the split's when the split round is settled. The owner's
context stays open until then, and the tag stays busy.

A partner that stops reporting (a reset in merge round 3, or a later
deadline) can therefore never let the owner commit as reliable. Each round
without a report is erased at its timeout.

Link timeout
============

``LINK_TIMEOUT`` is at least 8 cycles. With equal deadlines the partner's last
report of a round leaves at phase ``D+4`` and is decoded at phase ``D+6``,
three cycles after the owner's own parity closes at ``D+3``. A timeout of 3
therefore keeps every timely report, because the report wins the tie, and a
timeout of 2 erases reports that are on their way. The floor of 8 leaves 5
cycles of margin, so a partner whose read-out closes up to 5 cycles after the
owner's is still on time.

Contexts and commit entries
===========================

A partner reserves its context when it sends READY, and an owner reserves its
context and a commit entry when it sends GO and a second entry when it sends
SPLIT-GO. The start that follows GO or SPLIT-GO is unconditional, because both
sides already hold what it needs. No local grant may take a reserved entry or
context.

Reservations alone can deadlock two instances. A owns merge M1 on patch 1 and
partners merge M2 on patch 2, B partners M1 and owns M2, and both use context
0 on both instances. Both push M1, its split, then M2. Each partner reserves
context 0 for its own half and sends READY, so each owner is refused context 0
forever. To avoid this, a cross-instance instruction takes its context (by
reservation or grant) only when no older queued instruction names that
context, and no younger instruction takes a context that an older queued
cross-instance instruction names. With the merges pushed in the same order on
both instances, the oldest unfinished cross-instance merge is first for its
context on both sides, so it always proceeds.

Reset and HELLO
===============

A reset clears all link state of the instance. Beats already on the wire
still arrive, but the beats in the instance's transmit register and control
queue are lost, so the neighbor may miss the newest beats and never an older
one.

In the first cycle after reset the transmit ports stay idle. In the second
cycle the instance sends HELLO on both links. From then on, for 16 cycles, it
drops every beat that it receives except HELLO. This quiet time lets the
beats that the neighbor sent before it decoded the HELLO drain. A HELLO is
decoded even in the quiet time. The pipeline
model needs 3 cycles of quiet time when the neighbor empties its queue on
HELLO, and 16 leaves a wide margin.

When an instance decodes HELLO on a link, in that cycle it does the
following:

* It clears the epochs, READY latches and last epochs of that link.
* It empties its control queue for that link. A beat already in the transmit
  register still goes out, and the quiet time of the neighbor drops it.
* It takes no decision on that link in the cycle. A HELLO decoded at phase 0
  wins over the grant step, so no READY, GO or SPLIT-GO of that cycle goes
  out, and nothing is reserved.
* It cancels every pairing on the link whose merge has not started (queued,
  held, GO sent or decoded), and marks every queued cross-instance
  instruction on that link except the owner's split of a merge that it
  breaks, which becomes that merge's split. A marked instruction retires when it reaches the
  head of its queues. An owner's retired merge and split commit their IDs
  with the unreliable flag and outcome 0, and free any reservation. The
  retires of a link commit in any order, each within 24 cycles after its
  instruction heads its queue, or after the HELLO for a merge whose GO it
  cancels.
* It breaks every pairing on the link whose merge has started, which is from
  the capture of its first mask frame on. That frame is captured at the edge
  that ends phase 0 of round ``r``, so a HELLO decoded in phase 1 or later of
  round ``r`` finds the merge started although its first round has not
  begun. A HELLO decoded at phase 0 of round ``r`` comes before that
  decision and cancels the merge. Both sides leave a broken pairing at their
  next phase-0 decision. The split is decided for the next round without
  SPLIT-GO (the owner needs a free commit entry for it and stays merged until
  one is free), a split whose SPLIT-GO was already exchanged runs as planned,
  and the partner sends no more reports. The owner settles every round
  without a report as erased, so the merge and the split commit as unreliable
  once their final records are in. A partner waiting to report its split
  round drops the report and frees its context at once.
* It raises the link cause if it cancelled or broke anything.

After a reset of one instance, no cross-instance instruction of that link
survives on either side. Push the merges that you want to run again (for
example those that committed as unreliable) on both instances, in the same
order, once the reset instance has left its quiet time. A push on the
surviving instance that completes earlier can be cancelled by the HELLO.

Link errors
===========

Each beat below raises the link cause and counts in ``CNT_LINK_ERR``. An
unexpected field of a report beat is dropped and the beat counts once; its
other fields are used. Any other beat below is dropped. The models show that none of them occurs between two correct
instances, so each points to a fault in the neighbor or the wiring.

.. list-table::
   :header-rows: 1

   * - Beat
     - Unexpected when
   * - READY
     - The instance holds or runs a partner pairing on that tag.
   * - GO
     - No partner on that tag is held, or the epoch differs from the tag's.
   * - SPLIT-GO
     - No started, unbroken partner merge on that tag waits for its split, or
       the epoch differs from the pairing's.
   * - Report
     - No owner pairing on that tag has its epoch and it is not the last
       epoch, or its round has not begun, or its split or partial bit does
       not match the round.
   * - Control kinds 4 to 7, or a nonzero bit in a zero field
     - Always.

A report timeout and a HELLO that cancels or breaks pairings also raise the
link cause. Each of these events adds 1 to ``CNT_LINK_ERR``, up to four in a
cycle:

* A report beat counts once, however many of its fields are unexpected.
* A HELLO counts once, however many pairings it cancels or breaks.
* Each round that times out adds 1, also when several rounds or tags time
  out in the same cycle.

Model checking
==============

Two Murphi models in ``formal/link`` check the protocol. ``make model`` runs
them with ``formal/link/run.sh``, outside CI. It needs the Rumur model
checker (Debian package ``rumur``), writes to ``build/model`` and fails when a
run fails or takes more than 300 seconds.

The message model (``link_msg.m``) has two instances, A and B, on one link. It
runs a fixed program, pushed in the same order on both instances.

.. list-table::
   :header-rows: 1

   * - Pair
     - Owner
     - Tag
     - Context on both instances
     - Patch
   * - 0
     - A
     - 0
     - 0
     - 0
   * - 1
     - B
     - 1
     - 0
     - 1
   * - 2
     - A
     - 0
     - 1
     - 0
   * - 3
     - B
     - 1
     - 2
     - 1

Pairs 0 and 1 are the two merges in opposite directions on the same context.
Pairs 2 and 3 reuse the tags, each on a context of its own direction. Patch
distances are 2 on A and 3 on B, so every merge lasts 3 rounds. Each instance
has 2 commit entries, and a local operation on A may take one and give it back
at any phase 0. The phase-0 decisions of both instances fire together. Every
control beat arrives before the next phase 0, a report beat may arrive up to
one phase 0 late, and the owner's timeout may fire at any time after its round
closes, which covers a partner with a later deadline. The partner may report
a round erased. Either instance may be reset at any point, after which
software pushes the unfinished pairs again on both. Any beat that its
receiver's state does not expect stops the run.

The pipeline model (``link_pipe.m``) runs the link cycle by cycle: the control
queue, the transmit and receive registers, the READY latch, the epochs, the
owner's round counters and timeout, the partner's read-out close and report,
the quiet counter, and the phase-0 decision and phase-1 capture of both
instances. It has one merge of length 2 and its split, with A as owner. Its
only stall is the control queue waiting behind report beats. A's transmit
side also carries up to 2 control beats and 2 report beats of other tags per
round, and B may close a read-out early or up to 6 cycles after ``D+3``.
Either instance may be reset in any cycle, and software then pushes the merge
again.

.. list-table:: What the models check
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - A context is held by at most one operation per instance. The READY
       that a grant consumes, the GO and SPLIT-GO that a partner decodes are
       those of the same merge and push.
   * - Data
     - Every report that the owner uses belongs to the same merge, push and
       round. A merge or split commits as reliable only if the partner
       reported each of its rounds clean. With ``LINK_TIMEOUT`` at 8, no
       round is erased whose partner closes it up to 5 cycles after ``D+3``.
       No beat sent before a HELLO is decoded after the quiet time.
   * - Order
     - Both halves of an unbroken pairing run the same rounds. The split
       comes after the merge. Reports are used in round order, and no round
       is settled before it closes.
   * - Commit
     - Every ID commits exactly once. A promised start finds its context and
       commit entry reserved. A captured mask frame is matched by an
       operation that holds its context.
   * - Deadlock
     - From every reachable state every pair can still finish with no
       further reset (message model), and both queues can drain (pipeline
       model). A partner is never held for 3 rounds (pipeline model).

The run script checks the models at the sizes below and then runs each model
again with one rule of the protocol taken back to the first plan. Each of
those runs must stop on its counterexample, which shows that every check can
fail. The figures below are from ``formal/link/run.sh --full`` on an 8-thread
machine that other jobs were loading at the time.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - States
     - Time
   * - ``msg_three_pairs``
     - pairs 0 to 2, no reset
     - 218,448
     - 25 s
   * - ``msg_reset``
     - pairs 0 and 1, one reset
     - 145,653
     - 8 s
   * - ``pipe``
     - one merge, one reset, 16-cycle rounds
     - 66,573
     - 4 s
   * - ``msg_four_pairs`` (only with ``--full``)
     - pairs 0 to 3, no reset
     - 2,258,049
     - 268 s

Each counterexample run stops within a second. ``make model`` leaves out the
four-pair run, because it comes close to the 300-second limit.

What the models leave out
-------------------------

* The message model checks a reset only with pairs 0 and 1, because three
  pairs with a reset run past the time limit. A second pairing on the same
  tag within one life of the link is checked without a reset. Pair 3, the
  context of B's direction, runs only with ``run.sh --full``.
* At most one erased round and one report that misses its timeout while the
  partner is still up occur in one message-model run. A missing report after
  a reset or a HELLO is not limited.
* Merge lengths are fixed (3 in the message model, 2 in the pipeline model)
  and distances are not varied.
* One link and two of its four tags are modeled, not the chain of four
  instances.
* Parity values are not modeled. Data is checked by the identity of each
  report (pair, push and round).
* The pipeline model cuts the round to 16 cycles, keeping the phases that the
  link uses (decision at 0, capture at 1, close at ``D+3`` with ``D`` = 4,
  timeout at ``D+3+T`` with ``T`` = 8). It has no context or commit-entry
  contention, which the message model covers, and its resets last one cycle.
* The decoder's final records may come at any time after a round is settled.
  Software pushes a whole program on one instance at once.

Counterexamples and tests
=========================

Each counterexample below was found by a model run with one of the first
plan's rules (the run named in the table), or while the models were built,
and changed the protocol as stated. Each becomes a test with two linked
instances, or with one instance and the neighbor model.

.. list-table::
   :header-rows: 1

   * - Test
     - Found by
     - Stimulus
     - Expected
   * - ``link_late_partner_round``
     - ``hazard_erasure_notices``
     - A owns a merge of length 3 with B. B's ``DEADLINE`` is later than A's
       ``DEADLINE`` plus ``LINK_TIMEOUT``, and a seam word of B is missing in
       merge round 3. Repeat with no missing word, and with B reset in merge
       round 3.
     - B sends one report per merge round and one for the split. In every
       case A commits the merge as unreliable and raises the link cause.
       Before the fix, with erasure notices only, A committed the merge as
       reliable before B's notice of round 3 could arrive.
   * - ``link_stale_ready``
     - ``hazard_no_epoch``
     - A owns M1 and then M3 on tag 0, B partners both. B's repeated READY
       of M1 crosses A's GO.
     - M3 starts only after B has sent a READY of the toggled epoch for M3,
       both instances start it in the same round, and no link error is
       raised. Before the fix, the stale READY paired M3.
   * - ``link_shared_context_order``
     - ``hazard_context_order``
     - A owns M1 on patch 1 and partners M2 on patch 2, B the reverse, all on
       context 0 in both instances. Both push M1, its split, then M2 and its
       split.
     - M1 runs first, then M2. Neither partner is held for more than two
       rounds without GO. Before the fix, both partners reserved context 0
       and both owners waited forever.
   * - ``link_split_entry_reserved``
     - ``hazard_entry_at_start``
     - A owns a merge and sends SPLIT-GO while one commit entry is free. A
       local measure on another patch requests at the next phase 0, when no
       other entry is free.
     - The split starts on both instances in the promised round, and the
       measure waits for an entry. Before the fix, the measure took the entry
       and the promised split had none.
   * - ``link_hello_after_capture``
     - ``hazard_cancel_captured``
     - B partners a merge and resets after its READY. A grants, and B's HELLO
       reaches A after A's phase-1 capture of merge round 1.
     - A runs the captured round, splits at the next decision, commits both
       IDs as unreliable, and grants context 0 to nothing while its mask
       frame uses it. Before the fix, the HELLO cancelled the captured start
       and the mask frame named a free context.
   * - ``link_go_into_reset``
     - ``hazard_no_quiet``
     - A latches B's READY, B resets, and A grants the merge while B is in
       reset.
     - B drops the GO in its quiet time and raises no link error. A's merge
       is cancelled or broken and commits as unreliable. After the merge is
       pushed again, both instances run it. Before the fix, B decoded the
       stale GO with no held partner.
   * - ``link_hello_at_phase0``
     - ``hazard_grant_in_hello_cycle``
     - B resets so that its HELLO is decoded by A in a phase-0 cycle in which
       A holds B's READY for a merge at the head of its queue.
     - A sends no GO and reserves nothing in that cycle, and retires the
       merge with its ID committed as unreliable. Before the fix, A sent GO
       into B's quiet time and started the merge alone.
   * - ``link_report_timeout_tie``
     - ``hazard_report_timeout_tie``
     - B's read-out closes so that its report is decoded in A's timeout cycle
       (B's deadline ``LINK_TIMEOUT - 3`` cycles after A's), over several
       rounds.
     - The round counts as clean, and every later report lands on its own
       round. Before the fix, the timeout erased the round in the cycle in
       which its report arrived, and both settled it, which moved every
       later report onto the wrong round.
   * - ``link_timeout_minimum``
     - ``hazard_timeout_2``
     - Equal deadlines and ``LINK_TIMEOUT`` of 8, then B's deadline up to 5
       cycles later. A write of 7 to ``LINK_TIMEOUT``.
     - No round is erased and no link cause is raised. The write of 7
       completes with ``pslverr``. A timeout of 2 erased timely reports in
       the model.
   * - ``link_hello_flushes_queue``
     - ``hazard_short_quiet_no_flush``, ``hazard_quiet_2``
     - B resets while A's control queue for the link holds several beats
       (GO and READY of other tags behind report beats).
     - None of A's queued beats reaches B after its quiet time, and B raises
       no link error. Without the flush, beats queued before the HELLO
       outlived a quiet time of 6 cycles in the model, and a quiet time of 2
       let a beat through even with it.
   * - ``link_split_report_at_hello``
     - pipeline model, first version
     - A resets after B's split round has ended and before B's split report
       is sent.
     - B drops the report and frees its context and patch at the HELLO. A
       later merge on that context proceeds. The first version of the rule
       left B waiting forever.
   * - ``link_reset_loses_newest``
     - message model, first version
     - B resets in the cycle in which a report enters its transmit register,
       with an earlier report on the wire.
     - A receives the earlier report and not the later one, and settles the
       later round at its timeout. The first model let a reset lose an older
       beat and keep a newer one, which the link cannot do, and the rule
       that only the newest beats are lost comes from it.
