=====================================
Sandbag-QEC interface specification
=====================================

.. sectnum::

Sandbag-QEC decodes the X and Z stabilizer bases of one rotated surface-code
patch in real time. Syndrome rounds arrive on an AXI4-Stream, are cut into
A, B and F windows per basis, decoded by a pool of union-find engines, checked
against each other when spare engines allow, and released as commit records
with a logical-flip strobe exactly ``L`` cycles after the closing beat of the
last round they depend on. The decoding algorithm is defined in the engine
reference, *Sandbag-QEC decoding engine reference*.

Build parameters
================

Every memory is sized by the build configuration ``sbq_cfg_t`` in ``sbq_pkg``.
The table lists the parameters and the values derived from them.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``D_MAX``
     - 11
     - 3, 5, 7, 11, 17
     - largest run-time distance
   * - ``NUM_ENGINES``
     - 4
     - 2 to 8
     - engines in the pool
   * - ``S_MAX``
     - 60
     - derived
     - ``(D_MAX^2 - 1)/2``, plaquettes per basis
   * - ``HALF``
     - 6
     - derived
     - ``(D_MAX + 1)/2``, half-columns per row
   * - ``VPL``
     - 72
     - derived
     - ``ceil((D_MAX + 1)^2 / 2)``, vertex slots per layer
   * - ``LAYERS_MAX``
     - 33
     - derived
     - ``3 * D_MAX``, layers of the largest window
   * - ``RING_SLOTS``
     - 77
     - derived
     - ``7 * D_MAX``, round slots, each holding one round of both bases
   * - ``R_MAX``
     - 18
     - derived
     - beats of the longest commit record at ``D_MAX``
   * - ``REL_GAP``
     - 116
     - derived
     - ``max(R_MAX, 8 * D_MAX + 28)``, least distance of two release cycles
   * - ``REL_ENTRIES``
     - 8
     - fixed
     - entries of the release table
   * - ``WIN_ENTRIES``
     - 16
     - fixed
     - window entries of the scheduler, shared by both bases
   * - ``FLAG_WORDS``
     - 3
     - derived
     - ``ceil((D_MAX^2 + S_MAX) / 64)``, flag words of one layer at ``D_MAX``

The constants of the specification are listed below. Every one is a
``localparam`` of ``sbq_pkg``, except ``PickLatency``, ``SlabWait`` and
``FlagWait``, which are ones of ``sbq_scheduler``.

.. list-table:: Specification constants
   :header-rows: 1

   * - Constant
     - Value
     - Use
   * - ``Tail``
     - 240 cycles
     - check, handoff, frame and record assembly after a B or F deadline
   * - ``SpacingLead``
     - 2 cycles
     - lead of the release spacing query
   * - ``DispatchSlack``
     - 64 cycles
     - least work limit above the load cost for a dispatch
   * - ``ScrubDivisor``
     - 31
     - share of each engine memory rewritten after a window
   * - ``AbortCycles``
     - 16 cycles
     - longest time from an abort request to the aborted result
   * - ``PickLatency``
     - 12 cycles
     - least room to the latest dispatch cycle at which a pick starts on a window
   * - ``SlabWait``
     - ``VPL + 14`` cycles
     - room that a circuit-level window keeps for a port held by a slab stream
   * - ``FlagWait``
     - ``LAYERS_MAX * FLAG_WORDS + 14`` cycles
     - room that a window with flags keeps for a port held by a flag stream
   * - ``ResetFence``
     - 4 cycles
     - fence on each side of an internal reset
   * - ``BudgetMin``
     - 128 cycles
     - least valid ``BUDGET``

Ports
=====

The block has one clock and two active-low resets, listed with every other
port below.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core and register clock, 480 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - core reset, active low, asynchronous
   * - ``presetn_i``
     - in
     - 1
     - register file reset, active low, asynchronous
   * - ``s_axis_syn_tvalid``
     - in
     - 1
     - syndrome stream valid
   * - ``s_axis_syn_tready``
     - out
     - 1
     - syndrome stream ready
   * - ``s_axis_syn_tdata``
     - in
     - 64
     - syndrome stream data
   * - ``s_axis_syn_tlast``
     - in
     - 1
     - last beat of a round packet
   * - ``s_axis_syn_tuser``
     - in
     - 1
     - bit 0 marks a header beat
   * - ``m_axis_cmt_tvalid``
     - out
     - 1
     - commit stream valid
   * - ``m_axis_cmt_tready``
     - in
     - 1
     - commit stream ready
   * - ``m_axis_cmt_tdata``
     - out
     - 64
     - commit stream data
   * - ``m_axis_cmt_tlast``
     - out
     - 1
     - last beat of a commit record
   * - ``m_axis_cmt_tuser``
     - out
     - 1
     - bit 0 marks the first beat of a record
   * - ``flip_strobe_o``
     - out
     - 1
     - one-cycle pulse in the release cycle of each record
   * - ``flip_o``
     - out
     - 2
     - logical flip of the record, bit 0 basis X, bit 1 basis Z, valid with
       the strobe
   * - ``paddr_i``
     - in
     - 12
     - APB address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB control
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB protection, accepted and ignored
   * - ``prdata_o``
     - out
     - 32
     - APB read data, driven from a flop
   * - ``pready_o``
     - out
     - 1
     - APB ready, low while the register file is fenced or in reset, and
       while a read of the weight table waits
   * - ``pslverr_o``
     - out
     - 1
     - APB error, set on an unmapped address, a retirement refused around a
       core reset or a refused table access, driven from flops
   * - ``irq_o``
     - out
     - 1
     - OR of the sticky status bits enabled in ``IRQ_EN``

Both streams follow AXI4-Stream: a beat transfers at a rising edge where
``tvalid`` and ``tready`` are both high, and a source holds its beat until it
transfers. Cycle numbers in this document count rising edges of ``clk_i``. A
beat *accepted in cycle n* transferred at edge ``n``.

Port timing
-----------

Every port except ``clk_i``, ``rst_ni`` and ``presetn_i`` is synchronous to
``clk_i``. The reset pins may change in any cycle, because each of them
reaches only the synchronizer of its reset controller (section *Resets*). The
block is laid out with the port delays below,
measured from the rising edge of ``clk_i`` at the block's clock pin. The
surrounding logic must meet them, and in particular must hold every input for
at least the minimum input delay after the edge. That figure covers the far
side's clock insertion delay at the hold corner (at least 60 ps) plus its
fastest clock-to-output time (20 ps). A far side with a shorter insertion
delay relative to this block's clock pin needs hold buffering on its side.

.. list-table:: Port delays at 480 MHz (period 2,083 ps)
   :header-rows: 1

   * - Delay
     - Value (ps)
     - Meaning
   * - maximum input delay
     - 694
     - an input is valid at most this long after the edge
   * - minimum input delay
     - 80
     - an input holds at least this long after the edge
   * - maximum output delay
     - 694
     - the logic after an output may take this long before the next edge
   * - minimum output delay
     - -80
     - an output holds at least 80 ps after the edge, which covers 60 ps of
       the far side's clock insertion plus its 20 ps hold time

Syndrome stream
===============

Round packets
-------------

Each syndrome round is one packet: a header beat followed by the ancilla
beats. The last round of an experiment is followed by a closing packet that
carries the data-qubit readout instead of ancillas. The header is given
below.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 14:0
     - ``round``
     - round index
   * - 15
     - ``end``
     - set on the closing packet
   * - 63:16
     - ``stamp``
     - 48-bit timestamp of the round

The source sets ``s_axis_syn_tuser[0]`` on every header beat, of round and
closing packets alike, and clears it on every other beat. Ingest uses the
marker to find packet starts, so the tail of a packet cut by a core reset can
never be taken for a header (section *Experiments and errors*). The marker is
required whether or not the experiment carries flags.

The round index starts at 0 with every experiment and counts up by one per
packet, the closing packet included. Index 0 is reserved for the start of an
experiment, so the index after 32,767 is 1. The initialized and readout bases
are not carried by the header. They are register fields, latched at round 0.

Ancilla order
-------------

The ancilla bits of a round are the measured values of every plaquette of
both bases in raster order: row ``i`` from 0 to ``d``, and within a row column
``j`` from 0 to ``d``, skipping positions that hold no plaquette (geometry in
the engine reference, section *Code geometry*). Row 0 and row ``d`` hold
``(d-1)/2`` plaquettes each and every other row holds ``d``. Bit ``k`` of the
payload is bit ``k mod 64`` of ancilla beat ``k / 64``. Unused bits of the
last beat are ignored.

The closing packet carries the ``d^2`` data-qubit readout bits in raster order
of ``(r, c)``, bit ``k = r*d + c`` placed the same way.

.. list-table:: Packet length in beats, header included
   :header-rows: 1

   * - d
     - Round packet
     - Closing packet
   * - 3
     - 2
     - 2
   * - 5
     - 2
     - 2
   * - 7
     - 2
     - 2
   * - 9
     - 3
     - 3
   * - 11
     - 3
     - 3
   * - 13
     - 4
     - 4
   * - 15
     - 5
     - 5
   * - 17
     - 6
     - 6

In general a round packet has ``1 + ceil((d^2 - 1)/64)`` beats and a closing
packet ``1 + ceil(d^2 / 64)``. ``tlast`` on any other beat is a length error.

Flag section
------------

When the ``FLAGS.enable`` field latched at round 0 is set, every packet of the
experiment carries a flag section after its payload. The readout aggregator
sets a flag for every qubit whose state is unknown in that round, from an
erasure herald or a leakage detection. A leaked qubit is flagged in every
round from its detection until it is reset. The decoder treats erasure and
leakage alike and decodes the edges of a flagged qubit with weight 0 (engine
reference, section *Erasure and leakage flags*).

The section of a round packet has two parts, each starting on a new beat and
packed as the payload is:

#. the data flags, ``d^2`` bits, bit ``k = r*d + c`` for data qubit
   ``(r, c)``, placed as the readout bits of the closing packet;
#. the measurement flags, one per plaquette of both bases in the ancilla
   order, placed as the ancilla bits.

The section of the closing packet holds the ``d^2`` readout flags, placed as
its readout bits. A readout flag marks a data qubit whose readout value is
unknown. Unused bits of the last beat of each part are ignored. The lengths
with flags are given below.

.. list-table:: Packet length in beats with flags, header included
   :header-rows: 1

   * - d
     - Round packet
     - Closing packet
   * - 3
     - 4
     - 3
   * - 5
     - 4
     - 3
   * - 7
     - 4
     - 3
   * - 9
     - 7
     - 5
   * - 11
     - 7
     - 5
   * - 13
     - 10
     - 7
   * - 15
     - 13
     - 9
   * - 17
     - 16
     - 11

In general a round packet with flags has
``1 + 2 * ceil((d^2 - 1)/64) + ceil(d^2/64)`` beats and a closing packet
``1 + 2 * ceil(d^2/64)``. The length check of section *Ancilla order* uses
these lengths for every packet of an experiment with ``FLAGS.enable`` set.

Detection events
----------------

For each basis the detection layer of round ``r`` is the syndrome of round
``r`` XOR the syndrome of round ``r - 1``. At round 0 the initialized basis is
compared against zero, and the other basis only sets its reference, so its
layer 0 holds no defect. The closing packet adds one layer to the readout
basis only: each readout-basis plaquette's value is the parity of its data
qubits, XORed with the last round's syndrome. This layer has the closing
packet's round index. Each layer's defects are written to the round buffer in
ascending plaquette index.

Experiments and errors
----------------------

An experiment starts with a round-0 packet that passes its length check
while the latched configuration is valid. Packets outside an experiment that
are not round 0 are dropped. The outcome of every error is listed below.

.. list-table:: Syndrome stream errors
   :header-rows: 1

   * - Case
     - Detected at
     - Outcome
   * - index not previous + 1 (gap)
     - header
     - abort, and the packet is dropped without ``STATUS.drop``
   * - index equal to the previous (duplicate)
     - header
     - abort, and the packet is dropped without ``STATUS.drop``
   * - ``tlast`` early or missing (length)
     - the beat with the wrong ``tlast``
     - abort; beats up to the next ``tlast`` are dropped
   * - index 0 during an experiment
     - header
     - abort, then the packet starts a new experiment if its length is right
   * - not round 0 and no experiment
     - header
     - packet dropped, ``STATUS.drop``
   * - invalid configuration at round 0
     - header, or the cycle after it for the loaded state of a circuit-level
       bank (section *Weight table*)
     - packet dropped with ``STATUS.reject`` and without ``STATUS.drop``, no
       experiment
   * - closing packet
     - ``tlast``
     - end of experiment
   * - marker clear where a header is expected
     - that beat
     - beat dropped, and a run of such beats counts as one dropped packet
       (``STATUS.drop``)
   * - marker set where a payload beat is expected
     - that beat
     - length error, as for a ``tlast`` early or missing

When a header matches several cases, a restart (index 0) is taken first, then a
duplicate, then a gap. A round-0 header with the end flag set is dropped, after
aborting a running experiment, and counts as a drop and not as a reject,
whatever its configuration. A round-0 packet of the wrong length starts no
experiment and counts as a dropped packet. A round 0 without the end flag whose
configuration is invalid at its header counts as a reject and not as a drop,
whatever its length, and so does a circuit-level round 0 whose bank is not
loaded and whose length error is in its payload. A circuit-level round 0 with
``tlast`` on its header and a configuration that is otherwise valid counts as
a drop and not as a reject, because its bank is not checked. A closing packet
of the wrong length aborts the experiment like any other packet, so no readout
layer is added.

A beat is expected to be a header after a ``tlast`` beat, after a core reset,
and after a beat without the marker that was dropped in a header position.
A beat in a header position whose marker is clear is dropped on its own. It
changes no state of the experiment, aborts nothing and fixes no
``T_close``, and the next beat is again taken in a header position. Such beats
form a run that ends with a beat that has ``tlast`` or with a marked beat,
which is parsed as a header. Each run counts one drop at its first beat. A
beat with the marker inside a packet is a length error of that packet and is
dropped with the rest of it up to the next ``tlast``, as after any length
error. Outside an experiment the packet was already being dropped, so the
marked beat only continues the drop.

An abort ends the experiment at the last good round. Its pending B windows
become F windows with open upper boundaries, released ``L`` after the beat that
revealed the abort with the abort flag. ``STATUS.abort`` is set. A configuration
is valid when ``d`` is odd and ``3 <= d <= D_MAX``, ``1 <= C <= D_MAX``,
``1 <= U <= D_MAX``, both weights are at least 1, ``BUDGET >= 128``,
``L >= 2 * BUDGET + Tail``, with ``GRAPH.circuit`` set the bank that
``WEIGHT_BANK`` names is loaded for both bases (section *Weight table*), and
with ``FLAGS.enable`` set the build decodes flags, which it does when
``FlagsDecode`` of ``sbq_pkg`` is set. A build with ``FlagsDecode`` cleared
therefore rejects every round 0 with ``FLAGS.enable`` set at its header.

Admission
---------

Ingest accepts one beat per cycle. It holds ``s_axis_syn_tready`` low only at
a header beat, or at a beat that fixes a release cycle, in these cases:

* the round buffer has no free slot, or the scheduler has fewer than four
  free window entries plus four for each event of an earlier packet still on
  its way to the scheduler, at a header;
* the beat fixes a ``T_close`` and ingest holds no release entry for it
  (section *Release entries*);
* the release spacing rule (section *Spacing*) fails for the beat;
* a core reset has ended and an enabled engine has not finished its initial
  scrub;
* the register file is in reset or in its reset fence, at a round-0 header;
* the unpacking of the previous round is still in progress;
* the header beat was not offered in the previous cycle, and in this cycle
  either check of section *Spacing* fails, the release entry count is zero,
  or the register file is in reset or in its reset fence.

In the last case the header is judged from a registered copy from its second
cycle on, so it waits exactly one cycle more even when it fixes no
``T_close`` and is not a round-0 header. Release times count from accepted
beats, so the wait moves no release relative to its input.

A beat in a header position whose marker is clear is held only by the rules
that hold every header: a missing round slot or window entries, unpacking in
progress and the one-cycle wait of a header not offered in the previous
cycle.

Ingest never holds the stream on the number of enabled engines.

At one round per 480 cycles with C = U = d, the reset values of ``L`` and
``BUDGET``, every engine in service and ``m_axis_cmt_tready`` high, and
experiments that each have three rounds or more before their closing packet, a
beat is held only when windows get their final results late, after waiting for
engines or running long, because a window keeps its window entry and its round
slots until its final result. The longest hold is given below. It is the
largest that a count of the worst case found over runs of experiments, not a
proved bound (verification report, section *Known issues*). A run that mixes
distances is held no longer than the longest hold among the rows of its
distances.

.. list-table:: Holds at one round per 480 cycles
   :header-rows: 1

   * - d
     - Build
     - Longest hold
     - Removed by
   * - 7, 9, 11
     - any
     - none
     -
   * - 5
     - ``D_MAX`` 7 or more
     - none
     -
   * - 5
     - ``D_MAX`` 5
     - no bound
     - ``L`` of at most 8,160
   * - 3
     - ``D_MAX`` 5 or more
     - about 2,000 cycles, and about 1,300 when every experiment of the run
       has 30 rounds or more
     - ``L`` of at most 8,160
   * - 3
     - ``D_MAX`` 3
     - no bound
     - ``L`` of at most 6,240

Where the table gives no bound, each hold delays the closes whose windows a
later header waits for, so the stream falls further behind its source from
epoch to epoch without limit. The ``L`` of the last column is taken with
``BUDGET = (L - Tail) / 2``, because a smaller ``BUDGET`` moves the deadlines
of the A windows later. A run of experiments of one or two rounds before their
closing packets can fall behind in the same way at any d. Their F windows
alone can fill the window entries, and experiments of one round close more
records within ``L`` than there are release entries (section *Release
entries*), so those are held whatever the windows take. An ``L`` of at most
6,240 with the same ``BUDGET`` removes these holds as well.

Windows and epochs
==================

Window scheme
-------------

The run-time configuration ``d``, ``C``, ``U``, the weights, ``L``, ``BUDGET``,
the two bases, the graph, the weight bank and ``FLAGS.enable`` is latched at round 0 and used by every window and record of
that experiment. With ``P = C + U`` each basis is cut into the windows below.
Rounds are layers, and the closing packet's layer belongs to the readout basis
only.

.. list-table:: Windows of one basis
   :header-rows: 1

   * - Window
     - Layers
     - Commits
     - Created
   * - ``A_0``
     - ``[0, P)``
     - ``[0, C)``
     - at the close of round ``P - 1``
   * - ``A_k``, ``k >= 1``
     - ``[kP - U, kP + C + U)``
     - ``[kP, kP + C)``
     - at the close of round ``kP + C + U - 1``
   * - ``B_k``
     - ``[kP + C, (k+1)P)``
     - all its layers
     - at the close of ``A_k``
   * - F after ``A_k``
     - ``[kP + C, last]``
     - all its layers
     - replaces the pending ``B_k`` at the closing packet or an abort
   * - F alone
     - ``[0, last]``
     - all its layers
     - at the closing packet or an abort before ``A_0`` closes

``last`` is the readout layer for the readout basis, and otherwise the last
round before the closing packet, or the last good round of an aborted
experiment. The closing packet never closes an A window.

Engine descriptors
------------------

Each window is described to the engine by the fields of the engine reference,
section *Window kinds*. Window layer 0 is the first layer of the window and
``n`` its number of layers.

.. list-table:: Descriptor per window kind
   :header-rows: 1

   * - Kind
     - lower_open
     - upper_open
     - space
     - time
     - crossings
     - art_lo, art_hi
   * - ``A_0``
     - basis is not the initialized basis
     - 1
     - ``0 .. C-1``
     - ``0 .. C``
     - hi at ``C``
     - 0, 0
   * - ``A_k``
     - 1
     - 1
     - ``U .. U+C-1``
     - ``U .. U+C``
     - lo at ``U``, hi at ``U+C``
     - 0, 0
   * - ``B_k``
     - 0
     - 0
     - ``0 .. n-1``
     - ``1 .. n-1``
     - none
     - ``A_k`` hi, ``A_(k+1)`` lo
   * - F after ``A_k``
     - 0
     - 0 for the readout basis at a closing packet, else 1
     - ``0 .. n-1``
     - ``1 .. n`` when the upper side is open, else ``1 .. n-1``
     - none
     - ``A_k`` hi, 0
   * - F alone
     - basis is not the initialized basis
     - as above
     - ``0 .. n-1``
     - ``0 .. n`` or ``0 .. n-1`` as above
     - none
     - 0, 0

A time edge range starting at 0 only commits the layer-0 time edge when the
lower side is open, because only then does it exist.

Epochs
------

Epoch ``k`` holds ``B_(k-1)`` and ``A_k`` of both bases (epoch 0 holds
``A_0`` only) and closes with round ``kP + C + U - 1``. Its record commits
rounds ``[kP - U, kP + C)``. The last epoch of an experiment holds the two F
windows and closes with the closing packet or the abort. The last epoch has
index ``k + 1`` after ``A_k``, or 0 when no A window closed.

Release timing
==============

Release cycle
-------------

``T_close`` is the cycle in which the beat that closes an epoch was accepted:
the ``tlast`` beat of its last round, the ``tlast`` beat of the closing packet,
or the beat that revealed an abort. The record of the epoch is released in
cycle ``T_close + L``, with the ``L`` of its experiment: the first beat is
presented with ``m_axis_cmt_tvalid`` high from that cycle, and
``flip_strobe_o`` is high for that one cycle whatever ``m_axis_cmt_tready``
is.

Spacing
-------

Before accepting a beat that fixes a ``T_close``, ingest checks that the
interval ``[T + L, T + L + REL_GAP)`` for acceptance cycle ``T`` overlaps no
pending release interval. The query to the release timer is made
``SpacingLead`` cycles ahead. The release timer learns of a release only when
the scheduler allocates its entry, some cycles after ``T_close``, so ingest also
keeps the releases it has fixed until they start (at most ``REL_ENTRIES``) and
checks the interval against them. ``tready`` stays low in every cycle where
either check fails or that list is full. Pending releases lie at fixed future
cycles, so the hold ends. Two release cycles are therefore at least
``REL_GAP`` apart, and two records never compete for the output. Cycle
numbers are compared modulo 2^22 in this check, so a record that the sink has
held back for more than about 3 million cycles can cause a hold of up to
``2 * REL_GAP`` cycles that no pending release needs.

``REL_GAP`` also paces record assembly. The frame keeps every final result in
a slot of its own until it is packed, so no result ever waits on the frame,
and it packs one section at a time, always the waiting section of the record
due first. A B or F section takes ``d + 5`` cycles and an A section
``3d + 9``, so a four-section record takes ``8d + 28``, which is at most
``REL_GAP``. The bound that follows is given below for ``D_MAX`` 17, the
largest build.

.. list-table:: Record assembly bound at ``D_MAX`` = 17
   :header-rows: 1

   * - Item
     - Cycles
   * - abort of a copy still running at the deadline (``AbortCycles``)
     - 16
   * - checker pipeline to the frame's slot
     - 8
   * - the other 15 window entries picked ahead of it by the checker, 2
       cycles each
     - 30
   * - one section already started when it arrives (``3d + 9``)
     - 60
   * - the B or F sections of its own record (``2 * (d + 5)``)
     - 44
   * - total after the deadline, against ``Tail``
     - 158 of 240

Records due earlier add no more than the ``REL_GAP`` between their release
cycles. The A results of a record arrive by their own deadline plus the same
54 cycles, ``BUDGET`` earlier than its B and F results, and ``BudgetMin``
covers both A sections (120 cycles). Every record is therefore complete at
least 82 cycles before its release cycle, at any round rate.

Release entries
---------------

The release timer keeps each record in one of its ``REL_ENTRIES`` entries,
from the reservation by the scheduler until the sink accepts the last beat of
the record. The scheduler reserves an entry some cycles after the beat that
fixed the ``T_close`` of the epoch, so ingest admits such a beat on a count of
its own rather than on the free entries it can see. The count is a register
that holds the free entries less the beats already accepted and not yet
reserved. It changes as listed below.

.. list-table:: Release entry count
   :header-rows: 1

   * - Event
     - Change
     - Cycle
   * - core reset
     - set to ``REL_ENTRIES``
     - during the reset
   * - a beat that fixes a ``T_close`` is accepted
     - minus 1
     - from the cycle after the acceptance
   * - the last beat of a record is accepted on the commit stream
     - plus 1
     - from the second cycle after that beat

When a decrement and an increment fall in one cycle, both apply and the count
is unchanged.

Ingest holds a beat that fixes a ``T_close`` while the count is zero, which
includes a header that reveals an abort. Other headers wait on the count only
for the one cycle of section *Admission*. The count therefore never falls
below zero or rises above ``REL_ENTRIES``, and every reservation finds a free
entry whatever the timing of headers, ``L`` or the sink. While the count is
zero the hold lasts until the sink takes the last beat of a waiting record.

Deadlines and limits
--------------------

The deadline of a B or F window is its release cycle minus ``Tail``. The
deadline of an A window is that minus ``BUDGET``. A window is dispatched with
the work limit ``min(BUDGET, deadline - now)`` only when that limit is at
least its dispatch need, which is
``CostStart + CostSlab * words + CostLoad * entries + CostFlag * flag_words
+ CostErasePass * flags + CostFinish + DispatchSlack``.
Here ``entries`` counts its defect-stream entries and artificial-mask bits,
and ``words`` is the length of its slab stream, ``(d + 1) * HALF`` for a
circuit-level window (engine reference, section *Weight store*) and 0 for a
phenomenological one. ``flags`` is 1 for a window of an experiment with
``FLAGS.enable`` set and 0 otherwise, and ``flag_words`` is the length of its
flag stream (section *Flag streams*), 0 without flags. A window that cannot
be dispatched so before its deadline is released with the not-decoded flag and empty masks. An A window
whose share of engines is idle, and which meets no other window in the
scheduler or at its round-buffer port, is dispatched at most ``27 + d^2``
cycles after ``T_close`` (148 at ``d`` = 11).

Slab streams
------------

Each basis has one slab stream beside the read port of its round buffer.
When the read request of a circuit-level window is taken, in the cycle in
which its copies are dispatched, the stream reads slots ``0`` to
``words - 1`` of the window's bank from the table of its basis and sends
each word with its plaquette index ``(i, jh)``, ``p = i * HALF + jh``, to
every copy. The beats follow one per cycle without a gap, and the copies
take them with no ready signal. A phenomenological window starts no stream.
With the request taken in cycle ``t``, the stream runs as listed below.

.. list-table:: Slab stream of a circuit-level window
   :header-rows: 1

   * - Cycle
     - Event
   * - ``t``
     - read request taken, copies dispatched
   * - ``t + 1`` to ``t + words``
     - table reads of slots ``0`` to ``words - 1``, one per cycle
   * - ``t + 3`` to ``t + words + 2``
     - slab beats to every copy, in ascending ``p``
   * - ``t + words + 3``
     - first cycle in which the port can take the next circuit-level request

The port of a basis takes the read request of a circuit-level window only
when both its defect stream and its slab stream have ended, and that of a
phenomenological window once its defect stream has ended, whatever its slab
stream does. The two streams reach the engines on separate inputs, so a
phenomenological window can load on other engines while the slab stream of
an earlier circuit-level window of its basis runs. The two bases have their own tables
and streams, so the A windows of both bases that become ready in one cycle
load their slabs side by side, and neither waits for the other's stream.
One window is issued per pick, and the next pick starts while the last
window's issue runs, so those two windows are dispatched at most 8 cycles
(a pick and an issue) apart, the second while the first one's slab stream
runs. An
engine whose copy is withdrawn or aborted is offered for a new window only
after every stream it owns has ended.

Flag streams
------------

Each round slot of the round buffer holds, per basis, the flags of its round
in ``FLAG_WORDS`` words of 64 bits beside its defect list. A layer's flags
are packed from bit 0 of its first word as listed below, so a layer takes
``W = ceil((d^2 + S) / 64)`` words at the run-time ``d``. The closing slot of
the readout basis holds the readout flags in place of data flags and no
measurement flag.

.. list-table:: Flag bits of one layer of a basis
   :header-rows: 1

   * - Bit ``k``
     - Flag
   * - ``0`` to ``d^2 - 1``
     - data flag of qubit ``(r, c)`` with ``k = r*d + c``, or its readout flag
       in the closing layer
   * - ``d^2`` to ``d^2 + S - 1``
     - measurement flag of the ``s``-th plaquette of the basis in raster
       order, ``s = k - d^2``
   * - ``d^2 + S`` and above
     - 0

The flag array of each basis is 14,784 bits at ``D_MAX`` = 11 and 53,312
bits at ``D_MAX`` = 17. A window of an experiment with ``FLAGS.enable`` set
receives the flags of its layers ``0`` to ``n - 1`` in ascending order as a
flag stream of ``flag_words = n * W`` beats to every copy, on an input of its
own beside the defect stream and the slab stream. Each beat carries one
word, and the last beat is marked. The beats follow one per cycle without a
gap, and the copies take them with no ready signal. A window without flags
starts no flag stream. With the read request taken in cycle ``t``, the
stream runs as listed below.

.. list-table:: Flag stream of a window with flags
   :header-rows: 1

   * - Cycle
     - Event
   * - ``t``
     - read request taken, copies dispatched
   * - ``t + 1`` to ``t + flag_words``
     - flag array reads, one word per cycle
   * - ``t + 3`` to ``t + flag_words + 2``
     - flag beats to every copy, the last one marked
   * - ``t + flag_words + 3``
     - first cycle in which the port can take the request of the next window
       with flags

The port of a basis takes the read request of a window with flags only when
its defect stream, its slab stream and its flag stream have ended. A window
without flags needs only its defect stream, and the slab stream when it is
circuit-level, so it can load beside a running flag stream. The lengths and
the fixed charge that each window with flags adds to its steps and its
dispatch need (``CostFlag * flag_words + CostErasePass``) are given below for
a window of ``3d`` layers.

.. list-table:: Flag stream of a window of 3d layers
   :header-rows: 1

   * - d
     - Words per layer
     - Beats
     - Fixed charge (cycles)
   * - 3
     - 1
     - 9
     - 33
   * - 5
     - 1
     - 15
     - 39
   * - 7
     - 2
     - 42
     - 66
   * - 9
     - 2
     - 54
     - 78
   * - 11
     - 3
     - 99
     - 123
   * - 13
     - 4
     - 156
     - 180
   * - 15
     - 6
     - 270
     - 294
   * - 17
     - 7
     - 357
     - 381

The fixed charge is 2.5 % of the default ``BUDGET`` at ``d`` = 11 and 7.6 %
at ``d`` = 17, and 7.5 % of the scaled ``BUDGET`` of 440 at ``d`` = 3. Every
erased edge that a window takes is charged on top (engine reference, section
*Step costs with flags*).

Dispatch and copies
-------------------

A window is ready when its descriptor is complete: an A window at its close,
a B window once both A neighbours' checked results are handed off, and an F
window once the result of ``A_k`` is handed off. ``B_(k-1)`` gets its epoch,
record section and deadline at the close of ``A_k``. Ready windows are taken
in deadline order, X before Z and then the lower table entry on equal
deadlines.

The idle engines are shared evenly among the windows picked together, up to
three copies each, and the earliest deadline takes the remainder. While a
window's latest dispatch cycle (see below) is at least
``WaitMargin`` cycles ahead, engines that have delivered their result and
still scrub count toward the share. The window then waits until at least the
smaller of its share and two engines are idle, and withdraws no copy while it
waits. A ready window that finds no idle engine, and either no scrubbing
engine or less than ``WaitMargin`` cycles to its latest dispatch, withdraws the
newest extra copy of another window (never a last copy). That copy belongs
to the most recently dispatched window with two or more copies running.
The withdrawal is sent in the cycle after the pick result, and none is sent
when, in that cycle, an engine has become idle, the chosen copy has
delivered its result, or another withdrawn or aborted copy is still running.
Within the window, a copy on an engine with a partner strike is withdrawn
before a copy on an engine without one, and among equals the copy taken last
at the pick goes first. A window is therefore never left with only struck
copies while one of its clean copies is withdrawn. ``WaitMargin`` is
``PickLatency + 2 * ceil((LAYERS_MAX + 1) * VPL / ScrubDivisor) + AbortCycles + 64``
cycles (250 at ``D_MAX`` = 11). The A windows of epoch ``k`` start their engine
choice at an offset that moves by one enabled engine per epoch (two with eight
engines). With four to eight enabled engines every engine so meets at least two
different partners within any two consecutive epochs, and with three engines
within three epochs, because two pairs among three engines always share one.

The copies of a window are taken from the idle engines in rotation order,
starting at the window's offset, with one exception for partner strikes
(see Duplicate checking):

#. The first copy, which is the primary, goes to the first idle engine that
   has a partner strike when the window takes two or more copies, and to the
   first idle engine without a partner strike when it takes one. When no
   idle engine qualifies, it goes to the first idle engine.
#. The second copy goes to the first other idle engine that is not in the
   partner set of the first, or to the first other idle engine when every
   one is.
#. The third copy goes to the first idle engine left.

An engine with a partner strike therefore meets an engine that it has not
mismatched in its next window of two copies, whenever such an engine is idle
at that pick. A window that finds only the two engines of a mismatched pair
idle still runs on both, which happens when a B window is picked as the A
window of that pair delivers. The rule changes neither the number of copies
of a window nor the offsets, and without partner strikes it gives the plain
rotation order.
The scheduler takes the partner sets from the checker when it starts a pick.

A window's latest dispatch cycle is its deadline minus its dispatch need,
for a circuit-level window minus ``SlabWait`` as well, and for a window with
flags minus ``FlagWait`` as well. A window is
released not decoded when, with its dependencies met, the time to its latest
dispatch cycle is less than ``PickLatency``, or at once when ``BUDGET`` is
below its need. Its section carries a limit of 0. The time is counted from
the cycle after the one in which the scheduler samples the idle and enable
state of the engines. ``PickLatency`` covers the 6 cycles of the pick, the 2
of the issue and 4 for a round-buffer port still busy with the defect stream
of the last dispatch. A window released not decoded leaves toward the
checker only while no issue runs, so such releases never delay a dispatch.

A port is held by a slab stream from the cycle after the pick result of a
circuit-level window of its basis until the scheduler sees the end of that
window's stream, at most ``VPL + 8`` cycles. A pick passes over every
circuit-level window whose port is held, so a window of one basis never
waits behind the other basis's slab stream, and a picked window never waits
for a slab stream. A hold never passes over a phenomenological window,
which needs only the defect stream of its port, and ``PickLatency`` covers
its wait for that stream as it does without a hold.

``SlabWait`` covers one hold and a pick in flight at its end. A
circuit-level window that a hold has passed over while it had
``PickLatency`` or more cycles to its latest dispatch cycle keeps
``SlabWait`` cycles more before it is released not decoded. Windows that
holds have passed over are picked on their port in the order in which they
were passed over, windows passed over in one cycle in deadline order, and
ahead of every circuit-level window of their basis that no hold has passed
over. Such a window therefore waits for the hold that passed it over and
then only for the slab streams of the windows of its basis passed over no
later than it. A window that no other passed-over window of its basis
precedes is dispatched within its ``SlabWait``, so a slab stream never costs
it its dispatch. A window passed over after another window of its basis,
or in the same cycle as one with an earlier deadline, also waits for that
window's stream, because the slab streams of one basis follow each other and
``SlabWait`` covers one of them.

A hold ends without a slab stream when the issue of its window is cancelled,
because an engine of the window was disabled or taken before the dispatch.
The windows that such a hold passed over are then no longer passed over, and
none of them goes ahead of the cancelled window, which returns to the queue
with the place in the pass order that it had before its pick. A passed-over
window that a pick finds with no idle engine leaves the pass order and is
picked by deadline from then on. It keeps its ``SlabWait`` cycles, but it
waits for an engine rather than a slab stream, so the order no longer keeps
later windows of its basis behind it.

A port is also held by a flag stream, from the cycle after the pick result
of a window with flags until the scheduler sees the end of its flag stream,
at most ``LAYERS_MAX * FLAG_WORDS + 8`` cycles. A flag hold passes over every
window with flags of its basis and never over a window without flags. The
rules above for slab holds, their pass order and a cancelled issue apply to
flag holds alike, with ``FlagWait`` in place of ``SlabWait``. A window that is
circuit-level and has flags is passed over by a hold of either kind. When no
experiment carries flags, no flag hold exists and dispatch is unchanged.

A pick that started with no idle engine is started
again in the first cycle in which one is idle. A pick whose window waits
for scrubbing engines ends without a dispatch, and the next pick starts
after it, so that window can be dispatched up to a pick (6 cycles) later
than the cycle in which the engines it waits for are idle. ``WaitMargin``
covers that delay. A pick
otherwise waits for windows whose dependencies have just been met, so that
they share the idle engines, but not once a ready window is within
``PickLatency`` plus 8 cycles of its latest dispatch cycle. The earliest ready window is therefore dispatched
whenever an engine is idle and it is neither held nor behind a window passed
over before it, with ``PickLatency`` or
more cycles to its latest dispatch cycle, whatever other windows become ready
meanwhile. The F windows of an aborted experiment carry the
abort flag. A window that returns to the queue (its last copy withdrawn, or
sent back by the checker) keeps its deadline and is dispatched again by the
same rules, so it is released not decoded only when no dispatch fits before
that deadline.

Duplicate checking
------------------

The checker waits until every copy of a window has delivered its result or has
been withdrawn. A copy is usable when it finished without an abort and its
engine is not retired. A copy stopped by the cycle backstop carries the
aborted bit, so it is lost like a copy aborted at its deadline. Two usable
copies are compared on the growth signature (error bit 0), the fusion checksum
(bit 1) and the peel output, which is the peel signature and the delivered
data and crossing masks (bit 2). Three usable copies are voted stage by stage,
and an engine in the minority of any stage is outvoted. When a stage has three
different values nobody is outvoted.

Each engine keeps the set of partners it has mismatched in windows of two
usable copies, a count of lone strikes (outvoted, or its copy aborted at a
deadline or stopped by the backstop), which saturates at 2, and whether it has
been outvoted. Its strikes are the partners plus the lone count. The copy used
is the one with the fewest strikes before the window, then the primary, then
the lower engine, and never the copy of an engine retired by this window or
earlier. With no usable copy the window is not decoded, unless a copy finished
without an abort and was left out only because its engine was retired by this
window or earlier. That window gets no final result and is not counted. The
checker sends it back to the scheduler, which queues it again like a window
left with no copy, so a retirement costs a window its result only when its
deadline leaves no room to run it again. An ``ENG_RETIRE`` write that
completes in cycle ``a`` applies to every verdict from cycle ``a + 2`` on, and
the verdict on a window comes four or more cycles after the result of its last
copy. The sole copy of a window whose result came in cycle ``a - 3`` or
earlier is therefore used when nothing delays its verdict, and a later one is
run again.

An engine is retired when it has two partners, two lone strikes, or one
partner and an outvote, and at least three enabled engines that are not
retired remain, so with two engines nothing is retired. An outvoted copy
differs from both majority copies, so one partner and one outvote mean
mismatches with two different engines in two windows. An abort names no
engine, so one partner and one abort retire nothing. At most one engine is
retired per window. When two engines qualify in one verdict, the one with
more strikes after the window is retired, then the one whose copy is not the
one used, then the one in the lower copy slot. An engine that qualifies while
fewer than three enabled engines remain keeps its strikes and is retired at
the first later verdict on a window it ran a copy of, once three remain. A retirement
removes the engine from every partner set. Retirement state is kept until a
core reset. The checker withdraws the pending copies of a retired engine, and
the scheduler relaunches a window that is left with no copy or sent back. The
flags of a final result are its own flags ORed with the flags carried from its
A neighbours (overflow, not decoded and mismatch), and its masks are zero when
its own not-decoded flag is set. A not-decoded flag carried from an A
neighbour leaves the window's own masks in place. A window is flagged
duplicated when at least two usable copies were compared, so a window of two
copies that lost one to a deadline abort is flagged neither duplicated nor
mismatch. A window run on three usable copies is flagged both duplicated and
voted.

Requests that meet in the core
------------------------------

An engine forms its result in the cycle before its result pulse. The outcome
of requests that meet on one engine, window or release entry is fixed below.
Cycle ``w`` is the cycle in which the named APB write completes.

.. list-table:: Core requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - an abort (deadline or withdrawal) in the cycle in which the engine
       forms its result
     - the abort wins, the result pulse carries the aborted bit and the
       masks of the copy are not used
   * - an abort in the cycle of the result pulse or later
     - the engine ignores it, and the result is taken like one with no abort
   * - a deadline abort of a copy whose work limit was cut by the deadline
       and has met the cycle backstop
     - the backstop fires one cycle before the limit, so its result comes
       before the deadline abort, which is ignored, and ``STATUS.backstop``
       is set
   * - the cycle backstop in the cycle in which the copy forms its result
     - the backstop wins, the result pulse carries the aborted bit, the
       masks of the copy are not used, and ``STATUS.backstop`` is set
   * - ``ENG_RETIRE`` of an engine, and a dispatch that takes that engine in
       cycle ``w + 1`` to ``w + 3``
     - the copy is withdrawn from cycle ``w + 4``, is never compared, and a
       window left with no copy is queued again with its deadline
   * - ``ENG_RETIRE`` of an engine, and a deadline abort of its copy in the
       cycle in which the retirement reaches the checker
     - the copy ends once with no strike, and a window left with no copy is
       queued again as in the row above
   * - ``ENG_EN`` bit of an engine cleared, and a dispatch that takes that
       engine in cycle ``w + 1`` or ``w + 2``
     - the copy runs to its end and is compared like any other
   * - ``ENG_RETIRE`` of one engine and a checker retirement of another in one
       verdict
     - the software retirement is applied first, the checker retires its
       engine only when three enabled engines remain after it, and one
       ``STATUS.retired`` event is reported
   * - two windows picked for one engine
     - cannot occur, because one window is issued per pick and its dispatch
       either fires with every engine chosen for it still idle, enabled and
       not retired or is dropped, and the window is then picked again
   * - a reservation and the release of one release entry
     - cannot occur, because an entry is offered for reservation from the
       second cycle after the last beat of its record transfers

A beat that fixes a ``T_close`` while a pending release lies in its interval
is held by the rule of section *Spacing*, and a write of the configuration in
the cycles around a round 0 follows section *Registers*.

Scaled test rates
-----------------

Tests at ``d`` = 3, 5 and 7 send rounds back to back at the scaled round
period ``T = 40 * max(d + 1, 6)`` cycles, with ``L = 2 * d * T`` (one epoch of
``2d`` rounds) and ``BUDGET = d * T - 280``. At ``d = 11`` these give the real
round period of 480 cycles, ``L = 10,560`` and ``BUDGET = 5,000``. The floor of
6 keeps the fixed step costs of a window well inside the budget at ``d = 3``.

.. list-table:: Scaled rates
   :header-rows: 1

   * - d
     - Round period
     - L
     - BUDGET
   * - 3
     - 240
     - 1,440
     - 440
   * - 5
     - 240
     - 2,400
     - 920
   * - 7
     - 320
     - 4,480
     - 1,960
   * - 11
     - 480
     - 10,560
     - 5,000

Commit stream
=============

Record layout
-------------

A record is a header beat, a timestamp beat and one section per window, in
the order B (or F) X, B (or F) Z, A X, A Z. ``m_axis_cmt_tuser[0]`` is set on
the header beat only, and ``tlast`` on the last beat. The header beat is
listed below.

.. list-table:: Record header beat
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 14:0
     - ``round``
     - index of the round whose beat fixed ``T_close``, or the last good round
       after an abort
   * - 15
     - ``final``
     - last record of the experiment
   * - 19:16
     - ``sections``
     - number of window sections, 2 or 4
   * - 24:20
     - ``d``
     - distance of the experiment
   * - 25
     - ``abort``
     - set on the last record of an aborted experiment
   * - 31:26
     - reserved
     - 0
   * - 47:32
     - ``epoch``
     - epoch index within the experiment
   * - 63:48
     - reserved
     - 0

The timestamp beat holds the 48-bit timestamp of the round named in the header
in bits 47:0 and the logical flips (bit 48 basis X, bit 49 basis Z). Each
section starts with the beat below.

.. list-table:: Section header beat
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``kind``
     - 0 A, 1 B, 2 F
   * - 2
     - ``basis``
     - 0 X, 1 Z
   * - 17:3
     - ``first``
     - first committed round
   * - 32:18
     - ``last``
     - last committed round
   * - 38:33
     - ``flags``
     - overflow, not decoded, duplicated, voted, mismatch, abort (bit 33
       first)
   * - 54:39
     - ``limit``
     - work limit the window ran with
   * - 63:55
     - reserved
     - 0

The section header is followed by the data-qubit mask, ``d^2`` bits in
raster order ``r*d + c`` over ``ceil(d^2 / 64)`` beats. A sections then carry
the lower and the upper crossing mask, each ``S`` bits over ``ceil(S / 64)``
beats, bit ``s`` for the ``s``-th plaquette of the basis in raster order.

The logical flip of basis X is the parity of the committed data-qubit
corrections of the record's sections of basis X in column ``c = 0``, and of
basis Z in row ``r = 0``.

Back-pressure
-------------

A record is presented in its release cycle. When ``m_axis_cmt_tready`` is low
then, the record waits and later records queue behind it in release order. A
record whose first beat does not transfer in its release cycle is late, and
this includes a record that is presented after its release cycle because it
queued behind a waiting one. For every late record ``STATUS.late`` is set and
the late counter counts it once. The strobe is never delayed. The beats of a record are presented in consecutive
cycles while the sink is ready, and a waiting record starts in the cycle after
the last beat of the record before it transfers.

Registers
=========

The register file is reached over APB4 with a 12-bit byte address. Every
register is 32 bits wide. Every transfer except a ``WT_DATA`` read that is
not refused completes in its first access-phase cycle, so ``pready_o`` is high
in every other access phase while the register file is neither fenced nor in
reset (section *Resets*). A ``WT_DATA`` read waits for the weight table
(section *Weight table*). The address
is decoded in the setup phase, and the read word and the error are registered
at its end, so ``prdata_o`` and ``pslverr_o`` never depend on an input in the
same cycle. An address is mapped only when it is listed in the map below, so
``0x064`` to ``0x06C``, every address above ``0x088`` and every address whose
bits 1:0 are not 0 are unmapped. An access to an unmapped address completes
with ``pslverr_o`` and reads 0. So does a write to ``ENG_RETIRE`` that is
refused around a core reset (section *Resets*), and a refused table access
(section *Weight table*). ``pslverr_o`` is low in
every other cycle, except the cycle after a setup phase that the master
abandons when ``presetn_i`` falls. Writes to read-only registers are ignored without an
error. ``pstrb_i`` selects the bytes written to RW, W1C and WO registers, and
``pprot_i`` is ignored. Bits outside the listed fields read 0 and ignore
writes. A field holds any value written to it, because the configuration is
checked only when ingest latches it at round 0. The map follows.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Content
   * - 0x000
     - ``ID``
     - block identifier
   * - 0x004
     - ``BUILD``
     - build parameters
   * - 0x008
     - ``DIST``
     - run-time distance
   * - 0x00C
     - ``WINDOW``
     - commit and buffer rounds
   * - 0x010
     - ``LATENCY``
     - release latency ``L``
   * - 0x014
     - ``BUDGET``
     - work budget of a window
   * - 0x018
     - ``WEIGHT``
     - edge weights
   * - 0x01C
     - ``BASIS``
     - initialized and readout basis
   * - 0x020
     - ``ENG_EN``
     - engine enables
   * - 0x024
     - ``ENG_RETIRE``
     - engine retirement requests
   * - 0x028
     - ``ENG_RETIRED``
     - retired engines
   * - 0x02C
     - ``ENG_READY``
     - engines that have finished their initial scrub
   * - 0x030
     - ``STATUS``
     - sticky status
   * - 0x034
     - ``IRQ_EN``
     - interrupt enables
   * - 0x038
     - ``LIVE``
     - core state
   * - 0x03C
     - ``CNT_CLEAR``
     - counter clears
   * - 0x040
     - ``CNT_WINDOWS``
     - counter 0: windows with a final result
   * - 0x044
     - ``CNT_DUPLICATED``
     - counter 1: final results of two or more usable copies
   * - 0x048
     - ``CNT_VOTED``
     - counter 2: final results of three usable copies
   * - 0x04C
     - ``CNT_OVERFLOW``
     - counter 3: overflow windows
   * - 0x050
     - ``CNT_NOT_DECODED``
     - counter 4: windows released not decoded
   * - 0x054
     - ``CNT_MISMATCH``
     - counter 5: windows whose usable copies disagreed
   * - 0x058
     - ``CNT_LATE``
     - counter 6: late records
   * - 0x05C
     - ``CNT_ABORT``
     - counter 7: aborted experiments
   * - 0x060
     - ``CNT_DROP``
     - counter 8: dropped packets
   * - 0x070
     - ``LAST_ERR``
     - last error buffer
   * - 0x074
     - ``GRAPH``
     - decoding graph of the next experiment
   * - 0x078
     - ``WEIGHT_BANK``
     - weight bank of the next experiment
   * - 0x07C
     - ``WT_ADDR``
     - weight table address
   * - 0x080
     - ``WT_DATA``
     - weight table data
   * - 0x084
     - ``WT_STATE``
     - loaded banks and live counts
   * - 0x088
     - ``FLAGS``
     - flag sections of the next experiment

The fields of every register are listed below. Access is RO (read only),
RW (read and write), W1C (a 1 written clears the bit) or WO (write only,
reads 0). Bits that are not listed are reserved. ``D_MAX``, ``NUM_ENGINES``
and ``R_MAX`` read as built. ``ENG_RETIRED``, ``ENG_READY``, ``LIVE`` and the
counts of ``WT_STATE`` show levels of the core, and their reset value is the one a core reset
gives.

.. list-table:: Register fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ``ID``
     - 31:0
     - ``id``
     - RO
     - 0x5342_5101
     - block identifier
   * - ``BUILD``
     - 4:0
     - ``d_max``
     - RO
     - build
     - ``D_MAX``
   * - ``BUILD``
     - 11:8
     - ``num_engines``
     - RO
     - build
     - ``NUM_ENGINES``
   * - ``BUILD``
     - 23:16
     - ``r_max``
     - RO
     - build
     - ``R_MAX``
   * - ``DIST``
     - 4:0
     - ``d``
     - RW
     - min(11, ``D_MAX``)
     - distance ``d``
   * - ``WINDOW``
     - 4:0
     - ``c``
     - RW
     - reset ``d``
     - commit rounds ``C``
   * - ``WINDOW``
     - 12:8
     - ``u``
     - RW
     - reset ``d``
     - buffer rounds ``U``
   * - ``LATENCY``
     - 19:0
     - ``l``
     - RW
     - 10,560
     - ``L`` in cycles
   * - ``BUDGET``
     - 15:0
     - ``budget``
     - RW
     - 5,000
     - ``BUDGET`` in cycles
   * - ``WEIGHT``
     - 3:0
     - ``w_space``
     - RW
     - 2
     - ``W_SPACE``
   * - ``WEIGHT``
     - 11:8
     - ``w_time``
     - RW
     - 2
     - ``W_TIME``
   * - ``BASIS``
     - 0
     - ``init``
     - RW
     - 0
     - initialized basis (0 X, 1 Z)
   * - ``BASIS``
     - 1
     - ``readout``
     - RW
     - 0
     - readout basis (0 X, 1 Z)
   * - ``ENG_EN``
     - ``NUM_ENGINES`` - 1:0
     - ``enable``
     - RW
     - all ones
     - bit ``e`` lets engine ``e`` take new dispatches
   * - ``ENG_RETIRE``
     - ``NUM_ENGINES`` - 1:0
     - ``retire``
     - WO
     - 0
     - a 1 in bit ``e`` requests the retirement of engine ``e``
   * - ``ENG_RETIRED``
     - ``NUM_ENGINES`` - 1:0
     - ``retired``
     - RO
     - 0
     - engine ``e`` is retired, kept by the core until a core reset
   * - ``ENG_READY``
     - ``NUM_ENGINES`` - 1:0
     - ``ready``
     - RO
     - 0
     - engine ``e`` has finished its initial scrub
   * - ``STATUS``
     - 8:0
     - ``status``
     - W1C
     - 0
     - sticky event bits of the event table, a 1 written clears its bit
   * - ``IRQ_EN``
     - 8:0
     - ``irq_en``
     - RW
     - 0
     - bit ``n`` passes ``STATUS`` bit ``n`` to ``irq_o``
   * - ``LIVE``
     - 0
     - ``active``
     - RO
     - 0
     - an experiment is active
   * - ``LIVE``
     - 1
     - ``core_ready``
     - RO
     - 0
     - every enabled engine has finished its initial scrub
   * - ``LIVE``
     - 2
     - ``held``
     - RO
     - 0
     - a syndrome beat was held
   * - ``CNT_CLEAR``
     - 8:0
     - ``clear``
     - WO
     - 0
     - a 1 in bit ``n`` clears counter ``n``
   * - ``CNT_WINDOWS``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 0, adds one per event and wraps
   * - ``CNT_DUPLICATED``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 1, adds one per event and wraps
   * - ``CNT_VOTED``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 2, adds one per event and wraps
   * - ``CNT_OVERFLOW``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 3, adds one per event and wraps
   * - ``CNT_NOT_DECODED``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 4, adds one per event and wraps
   * - ``CNT_MISMATCH``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 5, adds one per event and wraps
   * - ``CNT_LATE``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 6, adds one per event and wraps
   * - ``CNT_ABORT``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 7, adds one per event and wraps
   * - ``CNT_DROP``
     - 31:0
     - ``count``
     - RO
     - 0
     - counter 8, adds one per event and wraps
   * - ``LAST_ERR``
     - 2:0
     - ``buf``
     - RO
     - 0
     - error buffer of the last mismatch, bit 0 growth signature, bit 1
       fusion checksum, bit 2 peel output
   * - ``LAST_ERR``
     - 3
     - ``valid``
     - RO
     - 0
     - set by every load
   * - ``LAST_ERR``
     - 7:4
     - ``copy0``
     - RO
     - 0
     - engine of the first compared copy
   * - ``LAST_ERR``
     - 11:8
     - ``copy1``
     - RO
     - 0
     - engine of the second compared copy
   * - ``LAST_ERR``
     - 15:12
     - ``copy2``
     - RO
     - 0
     - engine of the third copy, 0 when two copies were compared
   * - ``LAST_ERR``
     - 16
     - ``three``
     - RO
     - 0
     - three copies were compared
   * - ``GRAPH``
     - 0
     - ``circuit``
     - RW
     - 0
     - 0 phenomenological graph, 1 circuit-level graph
   * - ``WEIGHT_BANK``
     - 0
     - ``bank``
     - RW
     - 0
     - weight bank of a circuit-level experiment
   * - ``WT_ADDR``
     - 0
     - ``half``
     - RW
     - 0
     - half of the table word
   * - ``WT_ADDR``
     - 8:1
     - ``slot``
     - RW
     - 0
     - vertex slot ``p`` of the plaquette, 0 to ``VPL - 1``
   * - ``WT_ADDR``
     - 9
     - ``bank``
     - RW
     - 0
     - bank
   * - ``WT_ADDR``
     - 10
     - ``basis``
     - RW
     - 0
     - basis (0 X, 1 Z)
   * - ``WT_DATA``
     - 31:0
     - ``data``
     - RW
     - 0
     - the half of the table word that ``WT_ADDR`` selects, 0 while the
       word is not written
   * - ``WT_STATE``
     - 3:0
     - ``loaded``
     - RO
     - 0
     - bit ``2 * basis + bank`` is set while that bank is loaded
   * - ``WT_STATE``
     - 11:8
     - ``count0``
     - RO
     - 0
     - live experiments on bank 0
   * - ``WT_STATE``
     - 15:12
     - ``count1``
     - RO
     - 0
     - live experiments on bank 1
   * - ``FLAGS``
     - 0
     - ``enable``
     - RW
     - 0
     - every packet of the next experiment carries a flag section

The core reports the events below. Each sets its ``STATUS`` bit and adds
one to its counter. A window's own flags are those of its verdict, before
the flags carried from its A neighbours are ORed in, so a section can show
a flag that no counter counted for it.

.. list-table:: Status and counter events
   :header-rows: 1

   * - Event
     - STATUS bit
     - Counter
   * - an experiment is aborted (gap, duplicate, length or restart)
     - 0 ``abort``
     - ``CNT_ABORT``
   * - a packet that is not round 0 is dropped at its header outside an
       experiment, or a round 0 has the end flag, or a round 0 that is not
       rejected has the wrong length, or a run of beats without the header
       marker starts in a header position
     - 1 ``drop``
     - ``CNT_DROP``
   * - a round 0 without the end flag finds the latched configuration
       invalid
     - 2 ``reject``
     - none
   * - the copy used for a window's final result overflowed
     - 3 ``overflow``
     - ``CNT_OVERFLOW``
   * - a window's final result is not decoded
     - 4 ``not_decoded``
     - ``CNT_NOT_DECODED``
   * - the usable copies of a window disagree in a stage, which also loads
       ``LAST_ERR``
     - 5 ``mismatch``
     - ``CNT_MISMATCH``
   * - an engine is retired, by ``ENG_RETIRE`` or by the checker
     - 6 ``retired``
     - none
   * - a record is late (section *Back-pressure*)
     - 7 ``late``
     - ``CNT_LATE``
   * - an engine copy runs its whole work limit in cycles without finishing
       (the cycle backstop), and its copy is lost
     - 8 ``backstop``
     - none
   * - a window gets its final result, a not-decoded one included
     - none
     - ``CNT_WINDOWS``
   * - a window's final result was compared over two or more usable copies
     - none
     - ``CNT_DUPLICATED``
   * - a window's final result was voted over three usable copies
     - none
     - ``CNT_VOTED``

A write takes effect at the end of its access phase. A read returns the
register as it was in the cycle before the access-phase cycle that completes
it. Outside the fence that cycle is the setup phase, so the earliest transfer after
a write, which starts its setup phase in the next cycle, reads the written
value. An event reported by the core sets its ``STATUS`` bit, adds one to its
counter or loads ``LAST_ERR`` at the end of the cycle in which it is reported,
so an event reported in the setup or access phase of a read is not in the word
read, and the next read returns it. The core reports at most one event per
counter and one load of ``LAST_ERR`` in a cycle. Reads have no side effect,
whatever ``pwdata_i`` holds, except a ``WT_DATA`` read, which advances
``WT_ADDR`` and ends a pair of halves as the weight table section states.

``ENG_RETIRED``, ``ENG_READY``, ``LIVE`` and the two counts of ``WT_STATE``
pass one flop on their way from the core to the register file, so a read that completes in cycle ``a`` returns
them as the core drove them in cycle ``a - 2``. The core registers ``LIVE``
bit 2 once more, so it reads 1 exactly when ``s_axis_syn_tvalid`` was high and
``s_axis_syn_tready`` low in cycle ``a - 3``. A retirement written by a
transfer that completes in cycle ``w`` shows in ``ENG_RETIRED`` from the read
that completes in cycle ``w + 5``. Around a core reset these levels are held as
described in section *Resets*.

``irq_o`` is driven from a flop and is high exactly when a ``STATUS`` bit and
its ``IRQ_EN`` bit are both set. A write of 1 to ``ENG_RETIRE`` bit ``e`` that
is not refused sends the core one retirement request for engine ``e``. Bits of ``ENG_EN``,
``ENG_RETIRE``, ``ENG_RETIRED`` and ``ENG_READY`` at and above ``NUM_ENGINES``
read 0 and ignore writes. A load of ``LAST_ERR`` overwrites bits 16:0 and sets
bit 3, which then stays set until the next load or APB reset. ``ENG_EN`` may be
written to all zeros, and every window is then released not decoded.

Counters are 32 bits and wrap. Configuration registers (``DIST`` to
``BASIS``, ``GRAPH``, ``WEIGHT_BANK`` and ``FLAGS``) are latched by ingest at each round 0 and never change a running
experiment. They pass one flop on their way to the core, so the round 0
accepted in cycle ``t`` latches the values written by transfers that completed
in cycle ``t - 2`` or earlier. An ``ENG_EN`` write that completes in cycle
``w`` acts on every dispatch from cycle ``w + 3`` on, and an ``ENG_RETIRE``
write on every dispatch from cycle ``w + 4`` on (section *Requests that meet
in the core*). A retirement aborts a running copy of that engine. A retirement is
refused for the last enabled engine that is not retired. A disabled engine can
be retired, and it stays out of service when it is enabled again, until a core
reset.

Concurrent requests
-------------------

The outcome of requests that meet on one register or engine is fixed below.
Transfers *at once* are back to back, the second starting its setup phase in
the cycle after the first completes.

.. list-table:: Requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - W1C write of a ``STATUS`` bit and a hardware set of the same bit
     - the bit stays set
   * - ``CNT_CLEAR`` of a counter and an event it counts
     - the counter becomes 1
   * - a counter at 0xFFFF_FFFF and an event it counts
     - the counter becomes 0, and no status bit is set
   * - ``IRQ_EN`` write, or W1C write of ``STATUS``, and a hardware set of a
       ``STATUS`` bit in the same cycle
     - from the next cycle ``irq_o`` follows ``STATUS`` and ``IRQ_EN`` as that
       cycle leaves them, with the set applied after the clear
   * - a load of ``LAST_ERR`` and any write in the same cycle
     - the load takes effect, because no write changes ``LAST_ERR``
   * - a core event and an APB reset whose pin rises in cycle ``r``
     - an event reported up to cycle ``r + 2`` is cleared by the reset, and
       one reported from cycle ``r + 3`` on is kept
   * - configuration write completing in the cycle of, or the cycle before, the round 0 that latches it
     - the value before the write is latched
   * - software retirement and checker retirement of one engine
     - one retirement, counted once
   * - ``ENG_EN`` cleared while the engine runs a copy
     - the copy completes, the engine gets no new dispatch
   * - ``ENG_RETIRE`` while the engine runs a copy
     - the copy is aborted and counts as lost
   * - read, and an event reported in its setup or access phase
     - the read returns the value before the event
   * - W1C write of ``STATUS``, or ``CNT_CLEAR`` of a counter, then at once a
       read of that register
     - the read returns the value after the clear, with the events of the
       write's access phase applied
   * - one ``ENG_RETIRE`` write for every enabled engine that is not retired
     - the lowest-numbered of them is kept, the others are retired
   * - ``ENG_EN`` write that leaves one engine enabled, then at once
       ``ENG_RETIRE`` of that engine
     - the retirement is refused
   * - ``ENG_RETIRE`` of an engine, then at once ``ENG_EN`` that leaves only
       that engine enabled
     - the retirement is taken, no engine is left in service and every
       window is released not decoded
   * - ``ENG_RETIRE`` write, with the core closed in the cycle before the one
       that completes it
     - completes with ``pslverr_o``, no engine is retired
   * - ``ENG_RETIRE`` write completing with the core open in the cycle before,
       then the core fence rising
     - the engine is retired and ``STATUS.retired`` set, then the core reset
       returns the engine to service
   * - any other write, or a read, during a core reset or in the first cycle
       after it, except a ``WT_DATA`` access (section *Weight table*)
     - completes at once and takes effect, the registers keep their values
   * - any transfer whose access phase falls while the register file is
       fenced or in reset
     - waits and completes in the first cycle after the fence, against the
       reset values

Weight table
------------

The weight table holds the slab weights of the circuit-level graph (engine
reference, section *Slab weights*). It has two banks per basis. A bank holds
``VPL`` words of 36 bits, one per vertex slot ``p = i * HALF + (j >> 1)`` of
a layer, for every row ``i`` from 0 to ``D_MAX``. A word holds the nine
four-bit fields of the engine reference, field 0 in bits 3:0. A slot that
holds no plaquette of the basis at a run-time ``d`` is stored like any other
and ignored by the engine. Software writes and reads the table through
``WT_ADDR`` and ``WT_DATA``, and the core reads the slab of a window at its
dispatch, through one read port per basis.

``GRAPH.circuit`` selects the graph of the next experiment and
``WEIGHT_BANK.bank`` its bank. Both are latched at round 0 with the rest of
the configuration. A circuit-level round 0 latches its bank and adds one to
the bank's live count, and the final record of its experiment gives the bank
back (section *Live counts*). A round 0 with ``GRAPH.circuit`` set whose bank
is not loaded is rejected as an invalid configuration (``STATUS.reject``).
A rejected round 0 latches no bank and changes no count.

Word layout and address
~~~~~~~~~~~~~~~~~~~~~~~

A 36-bit word is carried by two ``WT_DATA`` transfers, as listed below.

.. list-table:: Halves of a table word
   :header-rows: 1

   * - ``WT_ADDR.half``
     - ``WT_DATA`` bits
     - Word bits
     - Fields
   * - 0
     - 31:0
     - 31:0
     - 0 to 7
   * - 1
     - 3:0
     - 35:32
     - 8

Bits 31:4 of half 1 read 0 and are ignored on a write. Every ``WT_DATA``
access that is not refused advances ``WT_ADDR`` by one half when it
completes: half 0 goes to half 1 of the same slot, and half 1 to half 0 of
the next slot. After slot ``VPL - 1`` the slot returns to 0 and the bank
advances, and after bank 1 the basis advances, with the basis wrapping to X.
A write of 0 to ``WT_ADDR`` followed by ``8 * VPL`` data writes (576 at
``D_MAX`` = 11) therefore loads the four banks in the order X bank 0, X bank
1, Z bank 0, Z bank 1. A refused access leaves ``WT_ADDR`` unchanged, and a
``WT_ADDR`` write takes any value.

Writes and reads
~~~~~~~~~~~~~~~~

A word is written as a pair. A write of half 0 is held by the table, and the
write of half 1 that follows stores the whole word in the bank. A write of
half 1 is taken only when the last completed ``WT_DATA`` transfer or
``WT_ADDR`` write before it was a write of half 0 that was taken, which with the
auto-increment names the same slot. Every field except field 2 must hold a
weight of 1 to 15 in every word, whether or not a run-time ``d`` uses it,
because the table is loaded before ``d`` is known. Field 2 is stored as
written and ignored.

A read of ``WT_DATA`` returns the selected half of the word stored in the
bank, or 0 while the word is not written (below). A half 0 held for its pair
is never read back. The table reads the word in the first cycle ``k``, from
the setup phase of the read on, in which the dispatch port of that basis
reads nothing, and the read completes in cycle ``k + 2``. Without a dispatch
read that is one wait state. A dispatch port reads at most ``VPL`` words in
consecutive cycles, so a read has at most ``VPL + 1`` wait states (73 at
``D_MAX`` = 11 and 163 at ``D_MAX`` = 17).

Loaded state
~~~~~~~~~~~~

Each word of each bank has a written bit, and a bank is loaded while every
written bit of it is set. The write of half 1 that stores a word sets its bit
and a taken write of half 0 clears it, so a bank with a word half written is
not loaded. An APB reset clears every written bit of both banks and both
bases. A circuit-level round 0 is valid only when its bank is loaded for
both bases, so nothing reads a word that software has not written. The bank
of a round-0 header accepted in cycle ``t`` is checked in cycle ``t + 1``,
against the written bits as the writes completed up to cycle ``t`` left
them. Ingest passes the header's request to the table through a flop, so no
path runs from ``s_axis_syn_tdata`` to ``pslverr_o`` in one cycle. A round 0
whose bank is not loaded is rejected in cycle ``t + 1`` (``STATUS.reject``),
one cycle later than the other checks of the configuration, and the rest of
its packet is dropped.

Live counts
~~~~~~~~~~~

Each bank has a count of the live experiments that latched it, shared by both
bases. The bank check, the latch and the count's increment happen together,
in the cycle after the round-0 header: a header accepted in cycle ``t`` whose
bank is loaded latches the bank and adds one to its count at the end of
cycle ``t + 1``. The count loses one at the end of the release cycle of that
experiment's final record, or at the end of the cycle in which the round-0
packet is dropped for its length, because no experiment then starts. A latch
and a release of one bank in one cycle leave the count unchanged, and so do
a latch and the length drop of its own packet in cycle ``t + 1``. A round-0
header with ``tlast`` latches no bank and changes no count. A core
reset clears both counts. At most ``REL_ENTRIES`` ended experiments wait for their
final record while one runs, so a count never passes 9.

Refusals
~~~~~~~~

A table access is refused in the cases below. It then completes with
``pslverr_o``, reads 0, changes no word, written bit or count, and leaves
``WT_ADDR`` as it was. Like any completed ``WT_DATA`` transfer it ends a pair,
so a half 0 held before it is dropped. Each case is judged in the setup phase of the transfer, or in the
last cycle in which the APB fence held it, like the refusal of
``ENG_RETIRE``. The one exception is a write that completes in the cycle in
which a round 0 latches its bank, which is refused in that cycle.

.. list-table:: Refused table accesses
   :header-rows: 1

   * - Access
     - Refused when
   * - ``WT_DATA`` read or write
     - the core is closed
   * - ``WT_DATA`` read or write
     - ``WT_ADDR.slot`` is ``VPL`` or more
   * - ``WT_DATA`` read or write
     - its access phase was held by the APB fence or reset
   * - ``WT_DATA`` write
     - the count of its bank is not zero, or a round 0 latches its bank in
       the cycle of its setup phase or in the cycle in which it completes
       (the cycle after the round-0 header)
   * - ``WT_DATA`` write
     - a bit of ``pstrb_i`` is low
   * - ``WT_DATA`` write of half 0
     - one of the fields 0, 1 and 3 to 7 is zero
   * - ``WT_DATA`` write of half 1
     - field 8 (bits 3:0) is zero, or the last ``WT_DATA`` transfer or
       ``WT_ADDR`` write was not a taken write of half 0

Requests that meet on the table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The outcome of requests that meet on the table or on a bank is fixed below.
Cycle ``t`` is the cycle in which a round-0 header of a circuit-level
configuration naming bank ``b`` is accepted, so its bank is checked, latched
and counted in cycle ``t + 1``. A write is named by its setup phase, and it
completes in the cycle after it. The half 0 of a pair is written before its
half 1, so a bank with a half 1 still to come is not loaded.

.. list-table:: Table requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - write of half 1 to bank ``b`` set up in cycle ``t - 1`` or earlier
     - taken, and its word is part of the slab that the round 0 checks and
       latches
   * - write of half 0 to bank ``b`` set up in cycle ``t - 1`` or earlier,
       with no half 1 of its pair set up by then
     - taken. The word's bit is clear at the check, so the round 0 is
       rejected
   * - write of half 1 to bank ``b`` set up in cycle ``t``
     - taken, and the round 0 is rejected, because the write of half 0
       before it left the bank not loaded at the check
   * - write of half 0 to bank ``b`` set up in cycle ``t``
     - refused in cycle ``t + 1``, in which it completes and the round 0
       latches the bank, so the bank stays loaded and the latched slab never
       changes
   * - write to bank ``b`` set up in cycle ``t + 1``, with the bank loaded
       at the check
     - refused, because the round 0 latches the bank in that cycle
   * - write to bank ``b`` set up in cycle ``t + 2`` or later, before the
       experiment's release
     - refused, because the count is not zero
   * - write to bank ``b`` set up in cycle ``t + 1`` or later, with the bank
       not loaded at the check
     - judged as if no round 0 had come, because a rejected round 0 latches
       no bank
   * - latch and release of one bank in one cycle
     - the count is unchanged
   * - latch, and the length drop of the round-0 packet in its first
       payload beat, both in cycle ``t + 1``
     - the count is unchanged, and a write to bank ``b`` set up in cycle
       ``t + 1`` is refused
   * - read and a dispatch read of the same basis in one cycle
     - the dispatch read goes first and the read waits, within the bound of
       section *Writes and reads*
   * - dispatch read and a write of the same word
     - cannot occur, because a dispatch reads only a bank whose count is not
       zero, and every write to it is refused
   * - read or write whose setup phase finds the core closed
     - refused
   * - read or write whose setup phase finds the core open, followed by the
       core reset pin falling
     - completes normally. The write is stored, and the read returns the
       stored word, because neither the table words nor the written bits are
       reset by the core
   * - first table access whose setup phase finds the core open again after
       a core reset
     - taken, with both counts at 0
   * - table access whose access phase falls in the APB fence or reset
     - refused, completing in the first cycle after the fence
   * - first table access after an APB reset
     - ``WT_ADDR`` is 0, no half 0 is held and no bank is loaded, so a read
       returns 0 and a write of half 1 is refused. The table words, the
       counts and the bank of a running experiment are kept

Resets
======

Each reset pin is taken through a reset controller. Its assertion and its
release are both synchronized to ``clk_i``. When the controller sees its pin
low it first raises a fence for ``ResetFence`` cycles and then asserts the
internal reset of its domain from a flop. After the pin rises, the internal
reset is released from a flop and the fence ``ResetFence`` cycles later. The
pin must stay low for at least 8 cycles with the clock running. With the pin
first low in cycle ``f`` and first high again in cycle ``r``, the controller
acts in the cycles below.

.. list-table:: Reset controller timing
   :header-rows: 1

   * - Cycle
     - Event
   * - ``f + 3``
     - fence raised. A core fence closes the streams and ``flip_strobe_o``,
       an APB fence holds APB transfers and ``irq_o`` low
   * - ``f + 3 + ResetFence``
     - internal reset asserted
   * - ``r + 3``
     - internal reset released
   * - ``r + 3 + ResetFence``
     - fence dropped, first cycle out of reset

A pin reaches the ports and the register file only through the flops of its
controller, so a pin edge never changes a port or a kept register in the
cycle in which it comes. The core is *closed* while its fence is up, from
cycle ``f + 3`` to cycle ``r + 2 + ResetFence``, and *open* in every other
cycle. While the core is closed, ``s_axis_syn_tready``, ``m_axis_cmt_tvalid``
and ``flip_strobe_o`` are low. In cycles ``f`` to ``f + 2`` the core runs as
if the pin were high, so both streams transfer, a record due then is
presented with its strobe, and its events are counted. ``irq_o`` is low while
the register file is fenced or in reset, from cycle ``f + 3`` of its pin.

At power-up the state of a controller is defined only once its pin has been
low for 3 cycles with the clock running, and its internal reset once the pin
has been low for ``3 + ResetFence`` cycles. Until then ``s_axis_syn_tready``,
``m_axis_cmt_tvalid``, ``flip_strobe_o``, ``irq_o``, ``pready_o`` and
``pslverr_o`` are not defined, and the far side must ignore them. While the
core is closed, its levels (``ENG_RETIRED``, ``ENG_READY``, ``LIVE`` and the
counts of ``WT_STATE``) are held in the register file at their last value and
its events are dropped, with one exception given below.
Configuration and engine enables pass into the core in every cycle except
those in which the register file is in its internal reset, where the core
holds their last value. Retirement requests always pass.

A core reset alone clears every window, record and engine, cuts a record in
progress, holds ``s_axis_syn_tready`` and ``m_axis_cmt_tvalid`` low, and keeps
every register. After it, ``s_axis_syn_tready`` stays low until every
enabled engine has scrubbed its memories (at most
``(LAYERS_MAX + 1) * VPL + 64`` cycles), and the first beat accepted is taken
in a header position. The rest of a packet cut by the reset carries no
marker, so it is dropped as one run and counted as one drop (section
*Experiments and errors*), and it can never start an experiment, whatever
``FLAGS.enable`` and ``d`` the shadow registers hold. The next record
starts with ``tuser[0]``. A sink discards a record whose start beat is
followed by another start beat before ``tlast``. Every retirement is cleared
and every engine returns to service.

A write to ``ENG_RETIRE`` is refused when the core is closed in the cycle
before the one that completes the write, which is its setup phase, or the
last cycle in which the APB fence held it. The write then completes with
``pslverr_o`` and no engine is retired, because the core reset would return
the engine and its event could not be reported. Software writes it again once
the core is open. A write that is not refused reaches a running core, so it
retires the engine (unless the rule for the last enabled engine refuses it)
and sets ``STATUS.retired``. That event is kept even when the core fence
rises before the core reports it, in which case the core reset then returns the
engine to service. Every other access completes at once during a core reset
and takes effect.

An APB reset alone returns every register to its reset value. The APB port is
left to the register file, so a transfer is never cut in the middle.
Transfers complete normally up to cycle ``f + 2``, and none completes while
the register file is fenced or in reset, from cycle ``f + 3`` to
``r + 2 + ResetFence`` (``pready_o`` low). A transfer whose access phase falls
in that interval waits and completes in cycle ``r + 3 + ResetFence`` against
the reset values, because its read word and error are taken again in every
cycle of the wait. A write that completed before the fence takes effect and
is then reset, with one exception: a retirement lives in the core and is
kept, while the ``STATUS.retired`` bit that it set is cleared. The core
levels are taken again during the fence after the internal reset, so no
transfer reads their reset value. The running experiment keeps its latched
configuration. The core holds the configuration and enables of before the
reset up to cycle ``r + 3`` and has the reset values from cycle ``r + 4``. A
round 0 is not admitted while the register file is fenced or in reset.
