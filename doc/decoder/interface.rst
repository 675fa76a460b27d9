=============================
Ferrite-LSC decoder interface
=============================

The decoder is a streaming sliding-window surface-code decoder for one tile.
It watches the controller's mask frames on their way to the sequencer, takes
the controller's event frames, decodes the tile's detector graph with a
union-find decoder over a sliding window of rounds, and returns one final
correction record for every operation listed in an event frame, in the
controller's correction-record format. It also reports the flips of each
patch's logical frame. This document specifies everything that you can see at
its ports and in its registers, so that you can write a testbench and a
reference model from it alone. The units are described in the decoder design
document.

The block has one clock (``clk``, 64 MHz, the controller's clock) and one
synchronous active-low reset (``rst_n``). A transfer on a stream port takes
place in a cycle in which both ``tvalid`` and ``tready`` are high. The top is
``lsc_dec_top``, and it does not need the controller.

Sizes
=====

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - slots per layer (vertices)
     - 1,024, in 16 words of 64 slots
   * - graph table
     - 2 banks of 1,024 entries
   * - seam numbers
     - 1 to 31, 0 for a slot that is on no seam
   * - operation table
     - 256 entries, one per operation ID
   * - window
     - ``W = C + B`` layers, at most 32
   * - commit layers ``C``
     - 1 to 16
   * - buffer layers ``B``
     - 1 to 16
   * - layer store
     - 64 layers
   * - operations per layer
     - 4, one per controller context
   * - frame observables
     - 16 (X and Z of patches 0 to 7)
   * - defects per window
     - 1,024
   * - vertices in clusters per window
     - 4,096
   * - growth steps per window
     - 64

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``paddr``
     - in
     - 12
     - APB4 address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of the enabled causes in ``IRQ_STATUS``
   * - ``mask_valid``
     - in
     - 1
     - a mask beat is transferred in this cycle (the controller's
       ``mask_tvalid`` and the sequencer's ``mask_tready``)
   * - ``mask_data``
     - in
     - 64
     - the controller's ``mask_tdata``
   * - ``mask_last``
     - in
     - 1
     - the controller's ``mask_tlast``
   * - ``ev_tvalid``, ``ev_tready``
     - in, out
     - 1 each
     - event input handshake
   * - ``ev_tdata``
     - in
     - 64
     - event beat
   * - ``ev_tlast``
     - in
     - 1
     - last beat of an event frame
   * - ``rec_tvalid``, ``rec_tready``
     - out, in
     - 1 each
     - record output handshake
   * - ``rec_tdata``
     - out
     - 32
     - correction record
   * - ``frm_tvalid``, ``frm_tready``
     - out, in
     - 1 each
     - frame output handshake
   * - ``frm_tdata``
     - out
     - 32
     - frame flip beat

The mask monitor has no ready, so the decoder can never stall the mask stream.
You connect it to the controller's mask stream as it is accepted by the
sequencer, and ``ev_*`` and ``rec_*`` to the controller's event and correction
streams. The frame beats go to the host, which keeps the decoder's share of
each patch's Pauli frame. If you do not use them, tie ``frm_tready`` high,
because a full frame queue stalls the decoder and, after the layer store has
filled, the event input.

Reset
=====

While ``rst_n`` is low, and in the cycle in which it returns high,
``ev_tready``, ``rec_tvalid``, ``frm_tvalid`` and ``pready`` are low and
``irq`` is low. From the first rising edge at which ``rst_n`` is sampled high,
an APB access completes as stated under `Registers`_ and the event input
accepts beats as stated under `Flow control`_.

A reset drops every stored layer, the pending mask frames, the carried
defects, the running results and the contents of the output queues, ends the
window, clears the operation table, the counters and the interrupt status, and
returns every register to its reset value. The graph table RAMs keep their
contents, but every entry of both banks reads as not valid until you write it
again, and no bank is active.

After a reset the mask monitor ignores beats up to and including the first
beat with ``mask_last`` high, so that it never takes the tail of a frame as a
whole one. The event input likewise drops the beats that it accepts up to and
including the first with ``ev_tlast`` high, without counting them, and takes
the beat after that as the header of a frame. A frame that is whole when the
reset ends is therefore dropped too.

Frames
======

Mask frames
-----------

A mask frame is a header beat and 16 mask beats, the last with ``mask_last``
high, in the controller's format: bits 15:0 of the header hold the round
number, and mask beat ``k`` carries slots ``64k`` to ``64k + 63``, slot
``64k + i`` in bit ``i``. The action codes of the header are ignored. A frame
with more or fewer than 17 beats is dropped and counted in
``CNT_MASK_DROP``.

The decoder keeps up to 4 mask frames that no event frame has yet used. A
mask frame that arrives while 4 are kept is dropped and counted in
``CNT_MASK_DROP``. When an event frame of round ``r`` is taken, paired or
not, every kept mask frame is released whose round is not one of ``r + 1``
to ``r + 4`` (modulo 65,536), so frames of rounds that are past, and frames
left from before a restart of the controller's round numbers, never stay
kept. If two kept frames have the round of the event frame, the older one
pairs and both are released. An event frame is taken, paired and releases in
the cycle of its last beat, against the frames kept before that cycle, so a
mask frame whose last beat comes in the same cycle is neither paired nor
released by it, and is kept only if fewer than 4 frames were kept before
that cycle.

Event frames
------------

An event frame is a header beat, an erasure beat and 16 event beats, the last
with ``ev_tlast`` high, in the controller's format.

.. list-table:: Event header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - round number ``r``
   * - 16
     - lost
   * - 17
     - erasure present (ignored, the erasure beat is used)
   * - 23:20
     - parity round of context 0 to 3 (bit 20 is context 0); the header lists
       the operation of context ``c`` only when its bit is set
   * - 24 + 8c + 7 : 24 + 8c
     - operation ID of context ``c``
   * - 63:56
     - session number

The erasure beat has bit ``w`` set for every erased 16-slot word ``w`` (slots
``16w`` to ``16w + 15``), as the controller's readout lanes write them. Event
beat ``k`` carries the events of slots ``64k`` to ``64k + 63``.

An event frame whose ``ev_tlast`` does not fall on its 18th beat is malformed.
Its beats up to and including the one with ``ev_tlast`` high (or the 18th, if
``ev_tlast`` is still low) are one frame. After a frame cut at its 18th beat,
the beats up to and including the next with ``ev_tlast`` high are dropped
without being counted. The frame is counted in ``CNT_MALFORMED``,
raises the frame cause, and is stored as a lost layer of the round, session
and operations of its header. It pairs with a kept mask frame like any other
event frame.

An event frame is paired with the kept mask frame of its round. If there is
none, the layer takes the mask of the previous stored layer (all zero if no
layer was stored since reset or the last flush), every word of it counts as
erased, and it is counted in ``CNT_NO_MASK`` and raises the frame cause. It
is not lost: its event bits and the running results are used as for any
other layer.

Records
-------

Each record is one beat in the controller's correction-record format.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - operation ID
   * - 8
     - final, always 1
   * - 9
     - time-like flip
   * - 11:10
     - frame flips, always 0
   * - 12
     - not decoded
   * - 15:13
     - zero
   * - 23:16
     - session number of the event frame that listed the operation
   * - 31:24
     - zero

The decoder sends exactly one record for every operation listed in the header
of a stored layer, when that layer is committed. Records leave in layer order
and, within a layer, in context order.

The not-decoded bit is set in the record of an operation whose correction the
decoder could not compute from the results that the controller reads. This is
an operation

* whose operation table seam is 0,
* listed in a layer that recorded no active bank,
* listed in a layer whose event frame had no mask frame or was malformed,
* committed by a window over capacity, or
* committed by the window after one that was over capacity, or after one
  marked by this rule that committed a time edge up from its last committed
  layer, unless a flush came between the two.

Its time-like flip is then 0. A window over capacity hands on no carried
defects, so the next window can find a lone defect at its bottom, match it up
through its committed layers and hand it on again. The mark therefore passes
on until a marked window commits no such edge.

A layer with the lost bit of its header set, a well-formed frame and a mask
frame gets no mark of its own. The controller reads the results of a lost
round as zero, as the decoder does, so the flip matches the raw parity, and it
already commits every operation of that round as unreliable because every
word of the round is erased.

Frame beats
-----------

Each commit step sends one frame beat: bits 15:0 hold the round number of the
last layer that it commits, and bit ``16 + 2p`` (``16 + 2p + 1``) the flip of
the X (Z) observable of patch ``p``. A step whose window was over capacity
sends its beat with no flip.

Graph table
===========

The graph table describes the tile's detector graph, one entry per slot. It
is structural: it holds every seam of the tile at once, and the operation
table ties each operation ID to its seam, so a merge needs no graph change.
You write it through the APB window (see `Graph window`_) as three words.

.. list-table:: Graph entry
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 0
     - ``VALID``, the slot is a stabilizer of the graph
   * - 0
     - 1
     - ``FRESH``, the slot's first result after it enters the mask is random
   * - 0
     - 2
     - ``BND``, the slot has an edge to the boundary
   * - 0
     - 7:3
     - ``SEAM``, seam number, 0 for none
   * - 0
     - 12:8
     - label of the boundary edge
   * - 1
     - 9:0, 10
     - neighbor 0 slot, neighbor 0 present
   * - 1
     - 15:11
     - label of the edge to neighbor 0
   * - 1
     - 25:16, 26
     - neighbor 1 slot, neighbor 1 present
   * - 1
     - 31:27
     - label of the edge to neighbor 1
   * - 2
     - 9:0, 10, 15:11
     - neighbor 2 as above
   * - 2
     - 25:16, 26, 31:27
     - neighbor 3 as above

A label is 5 bits: bit 4 set means that the edge flips an observable, and
bits 3:0 give it as ``2p`` for the X observable of patch ``p`` and ``2p + 1``
for its Z observable. A label on a spatial edge is taken from the entry of the
lower slot of the two.

The graph must be symmetric: slot ``u`` lists ``v`` exactly when ``v`` lists
``u``. A listing is an edge only when the reverse listing exists, the listed
slot is not ``u`` itself, both slots have ``VALID`` set, and ``u`` does not
list the same slot in an earlier position. Any other listing of an entry with
``VALID`` set is not used, and it is counted in ``CNT_ASYM`` with the graph
cause by the check that precedes a swap, once per listing. The listings of an
entry whose ``VALID`` is clear are neither used nor counted. A check that a new request replaces stops, and the
listings that it has counted by then stay counted, so you should let a check
end before you request the next swap if you compare the count.

Swaps
-----

After reset no bank is active, and a layer stored while no bank is active has
no valid slot. A write to ``GRAPH_SWAP`` names a bank and a round number and
starts a check of that bank, which reads every entry and the entries that it
lists. The check takes 5,120 cycles (80 rounds). After it, the first layer
stored whose round is the named round or later in serial order (the round
difference modulo 65,536 below 32,768) uses the named bank, and so does every
later layer, until the next swap. Until then layers use the bank that was
active. A swap request made while another is pending replaces it, and its
check starts again. When a ``GRAPH_SWAP`` write completes within a few cycles
of the header of a layer that the pending swap would take, the order of the
two is free: that layer uses either the pending swap's bank or the bank that
was active, and the new request is then pending. Every layer records the bank it uses, and a layer is
decoded with the bank that it recorded.

A bank is in use while it is active, while a stored layer names it, or while a
pending swap names it. A write to the entries of a bank in use completes with
``pslverr``, changes nothing, and is counted in ``CNT_GRAPH_REFUSED`` with the
graph cause. To change the graph under traffic, you write the other bank and
request a swap to it at least 81 rounds ahead.

Operation table
===============

Each of the 256 entries holds a seam number (5 bits) and an opens flag. You
write the entry of an operation ID before you push the operation to the
controller. Set opens for a merge (its parity round is the seam's first
round) and clear it for a split or measure. The table is cleared by reset.

The decoding problem
====================

This section defines the output exactly. A layer is one stored round ``r``,
and vertex ``(s, r)`` is slot ``s`` in layer ``r``. The graph entry of ``s``
is taken from the bank that layer ``r`` recorded.

Detectors
---------

The decoder keeps a running result ``R[s]`` for every slot, zero after reset
and after every flush. For a layer that is not lost, ``R`` after the layer is
``R`` before it XOR the layer's event bits. A layer is lost when the lost bit
of its header is set or its frame was malformed. For a lost layer, ``R`` after
it is zero, and its event bits are taken as ``R`` before it, because the
controller sends zero events for a lost round and reads its results as zero.

Round ``r`` is fresh for slot ``s`` when either:

* mask bit ``s`` of the previous stored layer is clear (there is no previous
  layer after reset and after every flush, and then every bit counts as
  clear), or
* the header of round ``r`` lists an operation whose operation table entry,
  as it stands when the layer is stored, has opens set and a seam number that is ``SEAM`` of ``s`` and not zero.

Vertex ``(s, r)`` is a detector when ``VALID`` of ``s`` is set, mask bit
``s`` of round ``r`` is set, and round ``r`` is not fresh for ``s`` or
``FRESH`` of ``s`` is clear. Its value is its event bit, except in a fresh
round with ``FRESH`` clear, where it is ``R[s]`` after the layer (the result
compared with 0). A detector with value 1 is a defect. A vertex that is not a
detector belongs to the boundary.

The split round needs no rule of its own: the seam stays in the mask through
the split round, so the seam slots are detectors that compare the split
round's results with the last merge round's. In the testbench's tiles the
seam slots carry ``FRESH`` set, so the first round of a merge has no seam
detectors and a merge that starts right after a split is fresh by the opens
rule.

Edges
-----

Vertex ``v = (s, r)`` in a window of layers ``t`` to ``top`` has up to seven
edges, numbered in this order:

.. list-table::
   :header-rows: 1

   * - Number
     - Edge
     - Exists when
     - Other end
   * - 0 to 3
     - spatial, to neighbor ``n`` listed ``i``-th by ``s``
     - the listing is an edge (see `Graph table`_)
     - ``(n, r)`` if a detector, else the boundary
   * - 4
     - time, down
     - ``r > t`` and mask bit ``s`` of layer ``r - 1`` is set
     - ``(s, r - 1)`` if a detector, else the boundary
   * - 5
     - time, up
     - always (``v`` is in the mask)
     - the boundary if ``r = top``, else ``(s, r + 1)`` if a detector, else
       the boundary
   * - 6
     - boundary
     - ``BND`` of ``s`` is set
     - the boundary

The time edge between ``(s, r)`` and ``(s, r + 1)`` is the same edge whether it
is reached as edge 5 of the lower vertex or edge 4 of the upper one, and a
spatial edge is the same edge from both ends. Every edge has weight 2, except
that the time edge from ``(s, r)`` up has weight 0 when the 16-slot word of
``s`` is erased in layer ``r`` (erasure beat bit ``s / 16``, or a lost layer). There is no edge
below layer ``t``.

Growth
------

A cluster is a set of vertices. An edge is full when its growth equals its
weight, so a zero-weight edge is full from the start.

1. Every defect starts a cluster of its own. A vertex joined to a cluster
   member by a full edge joins that cluster, and two clusters joined by a full
   edge merge, until no full edge leaves a cluster (closure). A cluster that
   has a full edge to the boundary touches the boundary.
2. A cluster grows when it holds an odd number of defects and does not touch
   the boundary.
3. One growth step: every edge that is not full grows by the number of its
   ends that are members of growing clusters (each end counts, so an edge with
   both ends in growing clusters grows by 2), and stops at its weight. The
   parities used are those at the start of the step. Then closure (as in 1)
   is applied for all edges that became full in the step.
4. Steps repeat until no cluster grows.

The result is a set of full edges and a partition of the members into
clusters, each marked as touching the boundary or not.

Spanning forest and peeling
---------------------------

The index of vertex ``(s, r)`` is ``1024 (r - t) + s``.

For every cluster, a spanning tree over its full edges is built breadth-first:

* A cluster that touches the boundary starts at its member of the smallest
  index that has a full edge to the boundary. The first such edge in edge
  order joins that member to the boundary, which is the root. For a member in
  the top layer, the boundary edge (number 6) comes before the time edge up
  (number 5) in this order, so a lone defect in the top layer of a flush
  window on a slot with ``BND`` set is taken as an error on its boundary edge.
* Another cluster starts at its member of the smallest index, which is the
  root.
* From each vertex taken from the queue, its edges are examined in edge order
  0 to 6. An edge that is full and leads to a member not yet reached puts that
  member on the queue, with the edge as its parent edge. Edges to the
  boundary are never examined this way.

Peeling visits the reached vertices in the reverse of the order in which they
were reached. Each vertex holds a parity, its defect value at first. A vertex
with parity 1 puts its parent edge into the correction, clears its parity and
flips the parity of the parent's other end (nothing, if that is the boundary).
The root of a cluster that does not touch the boundary ends with parity 0.

Sliding window
--------------

A window decodes layers ``t`` to ``top = t + W - 1``. The first window after
reset or a flush starts at the first layer stored after it, and every later
window starts ``C`` layers after the one before it, with the ``C`` that the
window before it used. A window starts when the window before it has been
decoded and layer ``top``, for the ``C`` and ``B`` in ``CTRL`` then, is
stored. A layer counts as stored 21 cycles after the last beat of its event
frame, later while an earlier frame waits to be stored; a write of ``C`` and
``B`` that completes in that time may apply to the window whose top it is or
to the next. Corrections on edges whose lower end is in layers ``t`` to
``t + C - 1`` are committed (the lower end of a time edge is its lower layer,
and a spatial or boundary edge of vertex ``(s, r)`` lies in layer ``r``). A
committed time edge up from ``(s, t + C - 1)`` flips the defect value of
``(s, t + C)`` for the next window when that vertex is a detector (a carried
defect). Nothing else of the window is kept.

``B`` is at least 1, and a ``CTRL`` write with ``B = 0`` is refused. Without a
buffer layer, a measurement error in the top layer on a slot with ``BND`` set
gives the same defect as a data error on that slot's boundary edge, and the
window cannot tell the two apart.

A flush decodes what is stored with an open top: the stored layers from ``t``
on are decoded in windows as usual while at least ``W`` remain, and the rest
in one window whose top is the last stored layer and which commits all of
them. A flush then clears the carried defects, the running results and the
previous mask, and the next stored layer starts the first window again. A
flush with no stored layer sends nothing.

Operations and frame
--------------------

An operation listed in the header of layer ``r`` has outcome equal to the
product of the raw results in round ``r`` of the slots whose ``SEAM`` equals
its operation table seam, read when the layer is committed. You must not
rewrite the entry of an operation ID until its record has been taken on
``rec``. A
committed edge flips it when it changes an odd
number of those results:

* the time edge from ``(s, r)`` up changes the result of ``(s, r)``;
* a spatial edge of layer ``r`` between ``u`` and ``v`` changes the results of
  both ``u`` and ``v`` (also when one end is part of the boundary);
* a boundary edge (number 6) of ``(s, r)`` changes the result of ``(s, r)``.

The record's time-like flip is the XOR of these. An operation whose table
seam is 0 gets a record with flip 0, is counted in ``CNT_NO_SEAM`` and raises
the operation cause.

A committed spatial or boundary edge with a label flips that observable, and
each commit step sends the XOR over its committed edges.

Capacity
--------

A window is over capacity when it holds more than 1,024 defects (carried ones
included), when more than 4,096 vertices join clusters, or when growth has not
ended after 64 steps. It then commits no correction: its operations get
records with flip 0, its frame beat has no flip, the carried defects are
cleared, and it is counted in ``CNT_OVERFLOW`` with the capacity cause.

Flow control
============

``ev_tready`` is high, outside reset, except while the layer store holds 64
layers and the next beat is a header. A stored layer is released when the window that commits it has sent
its last record and its frame beat into the output queues. The record and
frame outputs each have a queue of 16 beats, and the decoder stalls while one
is full. No error stops the decoder, drops a listed operation's record or
holds an input for good.

Gaps and sessions
-----------------

An event frame whose round is not the previous stored round plus 1 (modulo
65,536), or whose session number differs from the previous one, starts a
flush of what is stored before it is stored itself. It is counted in
``CNT_FLUSH`` and raises the flush cause. The first frame after reset starts
window 0 without a flush. Writing ``CTRL.FLUSH`` starts a flush of what is
stored, counts nothing and raises no cause. The flush takes in every frame
whose last beat has been taken, and the frame being received, when the write
completes, and it starts once the windows before it are decoded.

Latency
-------

With no backlog, the record of an operation whose parity round is ``r`` leaves
by the end of round ``r + W + C + 1``, counting the event frame of round
``r`` as arriving in round ``r + 1``. No backlog means that ``rec_tready`` and
``frm_tready`` stay high and every window takes at most ``C x 64 - 64``
cycles as ``MAX_DECODE`` counts them.

Registers
=========

Registers are 32 bits wide at 32-bit aligned byte addresses. Reserved bits
read as 0 and ignore writes. Writes honour ``pstrb`` byte by byte. An access to
an address that is not listed, a write to a read-only register and each case
marked below complete with ``pslverr`` high and change nothing. Every access
completes with no wait state. A write to ``GRAPH_DATA2``, ``GRAPH_SWAP`` or
``OP_DATA`` acts (stores the entry, requests the swap) whatever its strobes,
with the fields merged byte by byte. A ``CTRL`` write that is refused starts
no flush. An operation with seam 0 is counted in ``CNT_NO_SEAM`` also in a
window over capacity.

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
     - 0x4C440001
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000404
     - 4:0 ``C`` (1 to 16), 12:8 ``B`` (1 to 16), ``C + B`` at most 32, else
       ``pslverr``; 16 ``FLUSH``, write 1 to start a flush, reads 0
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - 6:0 stored layers, 8 window running, 9 flush pending, 10 active bank,
       11 a bank is active, 12 swap pending
   * - 0x00C
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - causes, one bit each (see `Interrupts`_)
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per cause
   * - 0x014
     - ``GRAPH_ADDR``
     - RW
     - 0
     - 9:0 slot, 10 bank
   * - 0x018
     - ``GRAPH_DATA0``
     - RW
     - 0
     - word 0 of the entry at ``GRAPH_ADDR``
   * - 0x01C
     - ``GRAPH_DATA1``
     - RW
     - 0
     - word 1
   * - 0x020
     - ``GRAPH_DATA2``
     - RW
     - 0
     - word 2; a write stores words 0 to 2 into the entry and adds 1 to the
       slot of ``GRAPH_ADDR`` (wrapping within the bank), or is refused with
       ``pslverr`` if the bank is in use
   * - 0x024
     - ``GRAPH_SWAP``
     - RW
     - 0
     - 15:0 round, 16 bank; a write requests the swap, 31 reads 1 while it is
       pending
   * - 0x028
     - ``OP_ADDR``
     - RW
     - 0
     - 7:0 operation ID
   * - 0x02C
     - ``OP_DATA``
     - RW
     - 0
     - 4:0 seam, 8 opens; a write stores the entry at ``OP_ADDR`` and adds 1
       to ``OP_ADDR``, a read returns the entry at ``OP_ADDR``
   * - 0x040
     - ``CNT_LAYERS``
     - RO
     - 0
     - layers stored
   * - 0x044
     - ``CNT_WINDOWS``
     - RO
     - 0
     - commit steps
   * - 0x048
     - ``CNT_MASK_DROP``
     - RO
     - 0
     - mask frames dropped
   * - 0x04C
     - ``CNT_NO_MASK``
     - RO
     - 0
     - event frames with no mask frame
   * - 0x050
     - ``CNT_MALFORMED``
     - RO
     - 0
     - malformed event frames
   * - 0x054
     - ``CNT_FLUSH``
     - RO
     - 0
     - flushes started by a gap or a session change
   * - 0x058
     - ``CNT_OVERFLOW``
     - RO
     - 0
     - windows over capacity
   * - 0x05C
     - ``CNT_GRAPH_REFUSED``
     - RO
     - 0
     - graph writes refused
   * - 0x060
     - ``CNT_NO_SEAM``
     - RO
     - 0
     - records of operations with seam 0
   * - 0x064
     - ``CNT_ASYM``
     - RO
     - 0
     - listings that are not edges
   * - 0x068
     - ``MAX_DECODE``
     - RO
     - 0
     - most cycles any window took, from its start to its frame beat entering
       the output queue

The ``GRAPH_DATA`` registers read back the words last written to them, not the
RAM. Counters are 32 bits and saturate.

Graph window
------------

To write an entry you set ``GRAPH_ADDR`` once, then write ``GRAPH_DATA0``,
``GRAPH_DATA1`` and ``GRAPH_DATA2`` for each slot in turn.

Interrupts
----------

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Raised by
   * - 0
     - frame
     - an event frame with no mask frame, a malformed event frame, a dropped
       mask frame
   * - 1
     - flush
     - a gap in round numbers or a session change
   * - 2
     - capacity
     - a window over capacity
   * - 3
     - graph
     - a refused graph write, a listing that is not an edge
   * - 4
     - operation
     - a record of an operation with seam 0

A cause bit is set when its event occurs and stays set until you write 1 to
it. An event in the same cycle as the clearing write leaves the bit set, and
one in the two cycles before it may.
``irq`` is registered and follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later.
