=====================================
Sandbag-QEC decoding engine reference
=====================================

.. sectnum::

Every engine decodes one window at a time by union-find on the decoding graph
of that window. The algorithm is defined as a sequential reference. The RTL
pipelines it, and its result (every corrected edge, the committed masks, the
step count and the three check values) equals that of the sequential
reference, window by window.

Code geometry
=============

Plaquettes and data qubits
--------------------------

For a run-time distance ``d`` (odd, 3 to ``D_MAX``) the plaquette positions
form a ``(d+1) x (d+1)`` grid at ``(i, j)`` with ``0 <= i, j <= d``, and the data
qubits form a ``d x d`` grid at ``(r, c)``. Plaquette ``(i, j)`` covers the
data qubits ``(r, c)`` with ``r`` in ``{i-1, i}`` and ``c`` in ``{j-1, j}`` that
lie on the grid.

A position has basis X when ``i + j`` is even and basis Z when ``i + j`` is
odd. Which positions hold a plaquette is given below.

.. list-table:: Plaquettes present on the grid
   :header-rows: 1

   * - Basis
     - Rows
     - Columns
     - Count per row
   * - X
     - ``i = 0``
     - even ``j``, ``2 <= j <= d-1``
     - ``(d-1)/2``
   * - X
     - ``1 <= i <= d-1``
     - ``1 <= j <= d-1`` with ``i + j`` even
     - ``(d-1)/2``
   * - X
     - ``i = d``
     - odd ``j``, ``1 <= j <= d-2``
     - ``(d-1)/2``
   * - Z
     - ``1 <= i <= d-1``
     - ``0 <= j <= d`` with ``i + j`` odd
     - ``(d+1)/2``

Each basis has ``S = (d^2 - 1)/2`` plaquettes. A position of a basis's parity
that holds no plaquette is a *boundary position* of that basis. For X these
are the positions with ``j = 0`` or ``j = d``, and for Z the positions with
``i = 0`` or ``i = d``.

Addresses
---------

A position of one basis is named by its row ``i`` and its half-column
``jh = j >> 1``. Both bases use the same ``jh`` range because positions of one
parity in one row differ in ``j`` by 2. Given ``i`` and ``jh``, the column is
``j = 2*jh + (i mod 2)`` for X and ``j = 2*jh + 1 - (i mod 2)`` for Z.

Addresses use the ``D_MAX`` grid for every run-time ``d``, with the constants
``HALF = (D_MAX+1)/2`` and ``VPL = ceil((D_MAX+1)^2 / 2)``:

.. list-table:: Address formulas
   :header-rows: 1

   * - Quantity
     - Formula
   * - plaquette index in a layer
     - ``p = i * HALF + jh``
   * - vertex address
     - ``v = t * VPL + p`` for window layer ``t``
   * - edge address
     - ``4 * v_owner + slot`` with slot DL = 0, DR = 1, TD = 2
   * - data-qubit bit in engine masks
     - ``r * D_MAX + c``
   * - crossing-mask bit
     - ``p`` of the plaquette

Ascending vertex address is the same order as ascending ``(t, i, jh)``.

Decoding graph of a window
==========================

Layers and vertices
-------------------

A window of ``n`` layers has window layers ``t = 0 .. n-1``. Window layer 0
is the lowest round of the window. A *real vertex* is ``(t, i, jh)`` for a
plaquette of the window's basis and ``0 <= t <= n-1``. Boundary positions in
those layers and every position of layer ``n`` (the virtual layer) and of
layer ``-1`` belong to the boundary. In the union-find all boundary positions
act as one boundary node.

Edges and ownership
-------------------

Every edge is owned by one position and stored in one of its three slots,
which are listed below.

.. list-table:: Edge slots
   :header-rows: 1

   * - Slot
     - Owner ``(t, i, j)``
     - Other end
     - Exists when
     - Class
   * - DL
     - any position of the basis
     - ``(t, i+1, j-1)``
     - ``t < n``, ``i <= d-1``, ``j >= 1``
     - space, data qubit ``(i, j-1)``
   * - DR
     - any position of the basis
     - ``(t, i+1, j+1)``
     - ``t < n``, ``i <= d-1``, ``j <= d-1``
     - space, data qubit ``(i, j)``
   * - TD
     - a plaquette
     - ``(t-1, i, j)``
     - ``1 <= t <= n-1``, and also ``t = 0`` when the lower boundary is open
       and ``t = n`` when the upper boundary is open
     - time, measurement of ``(i, j)`` in window round ``t - 1``

Only one end of a space edge can be a boundary position, so every edge has at
least one real end. A time edge owned by layer 0 ends at the boundary below,
and one owned by layer ``n`` joins the top layer to the boundary above. Space
edges weigh ``W_SPACE`` and time edges ``W_TIME`` (1 to 15).

Incident edges and growth order
-------------------------------

A real vertex ``(t, i, j)`` has up to six incident edges. They are visited in
the order of their direction codes, which are listed below. The opposite of
code ``c`` is ``7 - c``.

.. list-table:: Direction codes
   :header-rows: 1

   * - Code
     - Direction
     - Edge
     - Far end
   * - 1
     - UL
     - DR of ``(t, i-1, j-1)``, when ``i >= 1``, ``j >= 1``
     - ``(t, i-1, j-1)``
   * - 2
     - UR
     - DL of ``(t, i-1, j+1)``, when ``i >= 1``, ``j <= d-1``
     - ``(t, i-1, j+1)``
   * - 3
     - TD
     - TD of ``(t, i, j)``, when it exists
     - ``(t-1, i, j)``, the boundary for ``t = 0``
   * - 4
     - TU
     - TD of ``(t+1, i, j)``, when it exists
     - ``(t+1, i, j)``, the boundary for ``t = n-1``
   * - 5
     - DL
     - DL of ``(t, i, j)``, when ``i <= d-1``, ``j >= 1``
     - ``(t, i+1, j-1)``
   * - 6
     - DR
     - DR of ``(t, i, j)``, when ``i <= d-1``, ``j <= d-1``
     - ``(t, i+1, j+1)``

A far end that is a boundary position is the boundary node.

Window kinds
------------

The scheduler describes each window to the engine with the fields below. The
values per window kind are defined in the interface specification, section
*Windows and epochs*.

.. list-table:: Window descriptor fields used by the engine
   :header-rows: 1

   * - Field
     - Meaning
   * - ``layers``
     - ``n``, 1 to ``LAYERS_MAX``
   * - ``lower_open``, ``upper_open``
     - TD edges of layer 0 and of layer ``n`` exist
   * - ``space_lo``, ``space_hi``
     - DL and DR edges owned by layers in this range are committed
   * - ``time_lo``, ``time_hi``
     - TD edges owned by layers in this range are committed
   * - ``cross_lo_en``, ``cross_lo_layer``
     - corrected TD edges owned by this layer form the lower crossing mask
   * - ``cross_hi_en``, ``cross_hi_layer``
     - corrected TD edges owned by this layer form the upper crossing mask
   * - ``art_lo``, ``art_hi``
     - artificial defects of layer 0 and of layer ``n - 1``, one bit per ``p``
   * - ``limit``
     - work limit in steps
   * - ``flags``
     - the window receives a flag stream and runs the first pass

Reference algorithm
===================

State
-----

The algorithm keeps the state below.

.. list-table:: Algorithm state
   :header-rows: 1

   * - Item
     - Per
     - Initial value
   * - ``support``
     - edge
     - 0
   * - ``visited``
     - real vertex
     - 0
   * - ``parent``, ``size``, ``parity``, ``flag``, ``height``
     - real vertex
     - itself, 1, 0, 0, 0
   * - ``defect``
     - real vertex
     - 0
   * - frontier, next frontier
     - window
     - empty
   * - fusion queue, tree-edge list
     - window
     - empty
   * - ``used``, ``grow_sig``, ``fuse_check``
     - window
     - ``CostStart``, 0, 0
   * - ``odd``
     - window
     - number of roots with odd parity and no flag
   * - ``H``
     - window
     - 0, the largest ``height`` of any root

``T`` stands for the number of entries in the tree-edge list.

Finds and links
---------------

``find(v)`` follows ``parent`` to the root. The reference keeps no path
compression. The RTL compresses paths, which changes no root and no result.

A find is charged ``height[r]`` links, where ``r`` is the root it reaches,
whatever the number of links it follows. A root's ``height`` is the height of
its tree without compression, kept by the union rule of the fusion pass. The
RTL compresses a path only in a write cycle that no union uses and drops a
compression when its queue is full, so the links it follows depend on timing.
The height depends only on the order of unions, and it bounds the links of
every find, compressed or not.

Union by size bounds every height by ``LinkMax = floor(log2(LAYERS_MAX *
S_MAX))``, because a tree of height ``h`` holds at least ``2^h`` real vertices.
``LinkMax`` is a build constant (5, 7, 8, 10 and 12 at ``D_MAX`` 3, 5, 7, 11
and 17).

Limit checks
------------

The engine must deliver its result within ``limit`` cycles, so every step
whose cycles vary with the data is taken only after a check that it, the
peeling of every tree edge that could exist after it and the finish still fit
within ``limit``. The checks use the worst case of the step and the charge
uses its actual links. The peel charge of ``T`` tree edges at largest height
``H`` is::

    Peel(T, H) = T * (CostTree + CostLink * H)

The worst cases of a visit and of a fusion-queue entry are the build
constants::

    VisitMax = CostVisit + CostLink * LinkMax
    FuseMax  = CostFuse + 2 * CostLink * LinkMax

A visit, entry or erased edge that fails its check ends growth and fusion
for the window.
``used`` grows by ``CostStop``, the window overflows, and peeling follows
with the clusters as they are. The checks of the two passes are given with the
passes.

Load
----

The defect stream of the window carries the real defects in ascending vertex
order. Layer 0 is XORed with ``art_lo`` and layer ``n - 1`` with ``art_hi``
(both masks apply when ``n = 1``). Each resulting defect ``v``, in ascending
address order, gets ``defect = 1``, ``parity = 1``, ``visited = 1`` and is
appended to the frontier. ``used`` grows by ``CostLoad`` for every defect entry
of the defect stream and every set bit of ``art_lo`` and ``art_hi``, whether or
not the entry survives the XOR. The closing beat of the stream costs nothing.
A window with flags also charges ``CostFlag`` for every word of its flag
stream. The load has no check.

First pass
----------

A window with flags runs a first pass after the load and before the first
growth pass, and ``used`` grows by ``CostErasePass`` whether or not a flag is
set. The pass walks the flags of the window in stream order, layers
ascending and bits ascending within a layer, and takes the erased edges of
every set flag in the order of section *Erased edges*. An erased edge is
described as ``(x, dir)``. ``x`` is its owner and ``dir`` the owned direction
when the owner is a real vertex. Otherwise (the owner is a boundary position
or in layer ``n``) ``x`` is the other end and ``dir`` the direction from it.
``y`` is the far end. For the ``k``-th erased edge the check is::

    need = used + EraseMax + Peel(T + 1, H + 1) + CostStop + CostFinish

    EraseMax = CostErase + 2 * CostLink * LinkMax

with ``T`` and ``H`` as they stand before the edge. When ``need > limit``, the
edge and every later one are not taken and the window overflows as given
under *Limit checks*, so no growth pass runs. An edge that is not taken keeps
its weight.

When ``need <= limit``, let ``a = find(x)`` and, when ``y`` is real,
``b = find(y)``. ``used`` grows by
``CostErase + CostLink * (height[a] + height[b])``, where ``height[b]``
counts 0 when ``y`` is the boundary. The edge's weight becomes 0, so it is
complete with support 0. The union rule of the fusion pass then applies to
the edge as to a fusion-queue entry, with its tree edge, flags, heights,
checksum and tree-edge list. An edge that two flags erase is taken twice,
and the second time finds its ends in one cluster or its root flagged.

The first pass marks no vertex visited, appends nothing to a frontier and
queues nothing for fusion, so the frontier of the first growth pass is the
one the load left.

Growth pass
-----------

While ``odd > 0`` and the frontier is not empty, a growth pass runs. It walks
the frontier in list order. For the ``m``-th vertex ``x`` (``m = 0`` first)
the check is::

    need = used + (CostGrowPass if m = 0 else 0) + VisitMax
         + Peel(T, H) + CostStop + CostFinish

When ``need <= limit``, ``used`` grows by ``CostGrowPass`` (when ``m = 0``)
and by ``CostVisit + CostLink * height[find(x)]``, and ``x`` is visited in
three steps.

1. ``x`` is *active* when ``find(x)`` has odd parity and no flag. No union
   happens during a growth pass, so this reads the state at the start of the
   pass.
2. The incident edges ``e`` of ``x`` are taken in direction order. When ``x``
   is active and ``support[e] < weight(e)``, ``support[e]`` grows by 1. When
   this increment brings ``support[e]`` to ``weight(e)``, the pair
   ``(x, direction)`` is appended to the fusion queue, and a far end that is a
   real, unvisited vertex is marked visited and appended to the next frontier.
   When ``x`` is active and ``support[e]`` is already at ``weight(e)`` while
   its far end is a real, unvisited vertex, the far end is marked visited and
   appended to the next frontier, and nothing is queued. Only an erased edge
   can be in that state, because a grown edge marks its far end visited when
   it completes.
3. When, after step 2, any incident edge of ``x`` is still below its weight,
   ``x`` itself is appended to the next frontier, active or not.

When ``need > limit``, the pass stops before ``x`` and the window overflows as
given under *Limit checks*. The fusion queue of the stopped pass is dropped
without a fusion pass. A pass that stops before its first vertex is not
charged ``CostGrowPass``.

When the pass has visited its whole frontier, a fusion pass follows if the
fusion queue is not empty. After the growth pass and its fusion pass, if any,
the next frontier becomes the frontier.

Growth signature
----------------

``grow_sig`` folds every step that the growth pass charges, in the order
charged, so a fault that changes which edges grow or which vertices are
visited changes it even where ``used`` does not change. Each step folds one
32-bit word::

    fold(s, w):  x = s XOR w
                 32 times: x = (x << 1) XOR 0x04C11DB7 when x[31] = 1,
                           else x << 1        (all modulo 2^32)
                 return x

This is the CRC-32 polynomial applied to the word, most significant bit
first, with no reflection and no final inversion. The words are listed below.

.. list-table:: Growth signature words
   :header-rows: 1

   * - Step
     - Word
   * - ``CostGrowPass`` charged
     - ``0x80000000``
   * - visit of ``x`` charged
     - ``0x40000000 | inc << 24 | reach << 16 | addr(x)``
   * - growth stopped before ``x``
     - ``0xC0000000 | addr(x)``

``addr(x)`` is the vertex address ``t * VPL + p``. ``inc`` and ``reach`` are
6-bit masks in which bit ``c - 1`` stands for direction code ``c``. ``inc``
marks the edges that got an increment in step 2, and ``reach`` marks those that
reached their weight and were appended to the fusion queue. The pass word is
folded before the visit word of the same vertex, and the fusion-queue entries
of one visit are the set bits of ``reach`` in direction order, so the
signature also fixes the fusion queue of every pass. A stop in the fusion pass
folds no word.

An edge whose two ends are both visited in one pass sees both increments in
frontier order, so the second visit reads the support written by the first.

Fusion pass
-----------

The fusion pass processes the queue in order. For the ``k``-th entry
``(x, dir)`` (``k = 0`` first) the check is::

    need = used + (CostFusePass if k = 0 else 0) + FuseMax
         + Peel(T + 1, H + 1) + CostStop + CostFinish

with ``T`` and ``H`` as they stand before the entry. When ``need > limit``,
the entry and every entry after it are dropped and the window overflows as
given under *Limit checks*. A pass that stops before its first entry is not
charged ``CostFusePass``.

When ``need <= limit``, let ``y`` be the far end of the entry, ``a = find(x)``
and, when ``y`` is real, ``b = find(y)``, both before the entry's union.
``used`` grows by ``CostFusePass`` (when ``k = 0``) and by
``CostFuse + CostLink * (height[a] + height[b])``, where ``height[b]`` counts
0 when ``y`` is the boundary. Then:

* When ``y`` is the boundary and ``flag[a] = 0``, the edge is a tree edge and
  ``flag[a]`` is set. Otherwise nothing happens.
* When ``y`` is real, nothing happens when ``a = b``. Otherwise the edge is a
  tree edge unless both ``flag[a]`` and ``flag[b]`` are set, and ``a`` and
  ``b`` are united.

Union keeps the root with the larger ``size``. On equal sizes the lower
address becomes the root. The root gets the sum of the sizes, the XOR of the
parities, the OR of the flags and the height
``max(height[winner], height[loser] + 1)``, and ``H`` becomes the larger of
``H`` and that height. Each union updates the checksum::

    fuse_check = rotl32(fuse_check, 1) XOR (winner[15:0] << 16 | loser[15:0])

where ``winner`` and ``loser`` are the vertex addresses ``t * VPL + p`` of the
two roots.

Tree edges are appended to the tree-edge list as ``(x, dir)``. ``odd`` is kept
equal to the number of roots with odd parity and no flag.

Peeling
-------

A cluster is *peelable* when its root has even parity or a flag. Peeling
covers the tree edges of peelable clusters only. ``used`` grows by
``Peel(T, H)`` with the final ``T`` and ``H``, for peelable and other tree
edges alike.

For every real vertex the peel state holds the number of incident tree edges
(``degree``) and the XOR of their direction codes as seen from the vertex
(``dxor``). A real vertex of a peelable cluster with ``degree = 1`` is a
leaf. Removing leaf ``u`` takes its one edge ``e`` in direction ``dxor[u]``
towards far end ``y``:

1. When ``defect[u] = 1``, ``e`` is corrected, ``defect[u]`` is cleared, and a
   real ``y`` gets ``defect[y]`` inverted.
2. ``degree[u]`` becomes 0. A real ``y`` gets ``degree[y]`` reduced by 1 and
   ``dxor[y]`` XORed with ``7 - dxor[u]``. When ``degree[y]`` becomes 1, ``y``
   is a leaf.

Leaves are removed until none is left. The set of corrected edges does not
depend on the order, because an edge is corrected exactly when the part of its
tree away from the boundary holds an odd number of defects. After peeling,
every vertex of a peelable cluster has ``defect = 0``.

Finish
------

``used`` grows by ``CostFinish``, and the result is formed. The checks keep
the final ``used`` at or below ``limit`` whenever ``CostStart``, the load,
``CostErasePass`` of a window with flags, ``CostStop`` and ``CostFinish``
fit within ``limit`` together.

Result
======

The engine result holds the fields below.

.. list-table:: Engine result
   :header-rows: 1

   * - Field
     - Width
     - Definition
   * - ``overflow``
     - 1
     - a visit, a fusion-queue entry or an erased edge failed its limit check
   * - ``steps``
     - 16
     - final ``used``
   * - ``grow_sig``
     - 32
     - growth signature
   * - ``fuse_check``
     - 32
     - checksum of all unions
   * - ``peel_sig``
     - 32
     - number of corrected edges modulo 2^16 in bits 31:16, sum of their
       edge addresses modulo 2^16 in bits 15:0 (a TD edge owned by the
       virtual layer has the address ``4 * (n * VPL + p) + 2``)
   * - ``data_mask``
     - ``D_MAX^2``
     - XOR, over corrected DL and DR edges owned by layers
       ``space_lo .. space_hi``, of the bit of their data qubit
   * - ``cross_lo``
     - ``VPL``
     - bit ``p`` set when the TD edge of ``(cross_lo_layer, p)`` is corrected
       and ``cross_lo_en`` is set
   * - ``cross_hi``
     - ``VPL``
     - the same for ``cross_hi_layer`` and ``cross_hi_en``

A corrected TD edge owned by a layer in ``time_lo .. time_hi`` is a committed
measurement correction. It enters no mask of the result other than the
crossing masks, and it appears on the correction stream with its committed
bit set, as does every corrected space edge in the commit range.

Engine protocol
===============

An engine takes a window while ``idle_o`` is high. The window arrives as a
one-cycle dispatch with the descriptor, followed by the defect stream, which
holds the real defects in ascending vertex order and one closing beat that
carries no defect. Every copy of a window is
dispatched in the same cycle and shares one stream. The engine answers with
exactly one result pulse per dispatch, at most ``limit`` cycles after the
dispatch, and drives one correction-stream entry per corrected edge.

Engine memories are never cleared by a scan. Every entry carries a
``TagW``-bit window tag, and an entry whose tag is not the current window's
reads as its reset value. The tag advances by one per window. After every
result, also an aborted one, the engine rewrites the next
``ceil(D / ScrubDivisor)`` entries of every memory of depth ``D`` with the
current tag, and it is idle again once that slice is done. Every entry is
therefore rewritten within 31 windows and no tag can alias. After a core reset
the engine rewrites every entry before ``ready_o`` rises, which takes at most
``(LAYERS_MAX + 1) * VPL + 64`` cycles.

An abort request stops the window at once. The engine delivers a result with
the aborted bit within ``AbortCycles`` cycles, drops the rest of its defect
stream without blocking the other copies, scrubs its slice and is idle again.
An abort request in the cycle before the result pulse replaces that result
with the aborted one. A request in the cycle of the result pulse or later, or
while the engine is idle or scrubbing, is ignored. When the engine's cycles
since dispatch reach one less than its work limit before it has finished (the
cycle backstop), it stops as on an abort, so that its result pulse still comes
within the limit, and its result carries both the backstop and the aborted
bit.

Step costs
==========

Every cost is at least the worst-case number of cycles the RTL spends on the
step, so an engine always delivers its result within ``limit`` cycles of its
dispatch. The costs are listed below.

.. list-table:: Step costs in cycles
   :header-rows: 1

   * - Constant
     - Value
     - Step
   * - ``CostStart``
     - 32
     - dispatch, descriptor and pipeline fill
   * - ``CostLoad``
     - 2
     - one defect-stream entry or one set artificial-mask bit
   * - ``CostGrowPass``
     - 24
     - start of a growth pass, its walk fill and drain
   * - ``CostFusePass``
     - 16
     - start of a fusion pass, its fill and drain
   * - ``CostStop``
     - 12
     - end of growth and fusion by a failed check
   * - ``CostVisit``
     - 2
     - one frontier vertex with all its support increments
   * - ``CostFuse``
     - 2
     - one fusion-queue entry
   * - ``CostLink``
     - 2
     - one link charged to a find
   * - ``CostTree``
     - 4
     - one tree edge, its leaf-search lookup and its peel
   * - ``CostFinish``
     - 48
     - start of peeling and result delivery
   * - ``CostFlag``
     - 1
     - one word of the flag stream
   * - ``CostErasePass``
     - 24
     - start of the first pass, its walk fill and drain
   * - ``CostErase``
     - 2
     - one erased edge with its conversion and complete write

Finds, fusion-queue entries and the lookups of growth and peeling share one
ring of eight jobs in the fusion unit. Jobs are decided in order, at most one
per cycle, and the two read ports of the link table serve the oldest jobs
first. A read issued in cycle ``c`` lands in cycle ``c + 2``, because the
macro's read data are registered before use, and a landing on a link issues
the next read in the same cycle. A find therefore follows one link per two
cycles, which is ``CostLink``.

A job decided in cycle ``D`` has had its last read land by ``D - 1``, so it
issues no read in cycles ``D - 2`` and ``D - 1``. The job behind it is in the
ring by then, because the fusion queue and the lookup queue run ahead of the
decisions, and it issues its first reads in those cycles at the latest. They
land by ``D + 1``, each further link takes two cycles, and the decision follows
one cycle after the last landing. Consecutive decisions are therefore at most
``2 + 2 * l`` cycles apart, where ``l`` is the links of the deeper end of the
job. This is ``CostFuse`` plus ``CostLink`` for each link of the entry, both
ends summed. A growth visit is accepted at most every two cycles once its
lookup has been answered, which gives ``CostVisit`` plus ``CostLink`` for each
link in the same way. In peeling, the leaf search makes one lookup per tree
edge, of at most ``H`` links, and the peel takes two cycles per edge, so a tree
edge costs ``CostTree`` plus ``CostLink * H``.

The limit check of a fusion entry is decided in the fusion unit's pipeline.
While the margin left covers the entries in flight at their worst case, the
unit decides one entry per cycle. Otherwise it decides an entry only on the
exact margin, which is known two cycles after the decision before it, so those
entries are two cycles apart and still within their charge.

``CostGrowPass`` covers the walk fill and the growth drain. The first list
word is read in the cycle the pass starts, its lookup is answered by pass
cycle 12 when the vertex is its own root, and the evaluation stages accept it
by pass cycle 17, of which the first visit's own charge covers 2. After the
last visit, the write-back of its supports, the end of the walk and the
engine's pass decision take up to 4 cycles when the fusion queue is empty, so
a pass without entries runs at most 19 cycles over its visits.

``CostFusePass`` covers the fill and drain of the fusion pass. Entries enter
the fusion unit while the last visits are evaluated, but none is decided
before the walk has been charged, so the first decision waits for the end of
the walk and its exact margin (2 cycles) and for its first reads where no
earlier decision has hidden them (2 cycles). After the last decision come the
table write, up to four queued compressions, the tree-edge register and the
engine's turnaround, 8 cycles in all. ``CostStop`` covers the end of growth
and fusion by a failed check: the fusion unit drops every job and read still
in flight in the next cycle, and the table writes of decided unions (3
cycles), the compression queue (4 cycles) and the engine's turnaround to
peeling (2 cycles) follow.

RAM wrappers
============

Every engine memory sits behind ``sbq_ram_1r1w`` (one read and one write
port) or ``sbq_ram_1rw`` (one port). A read issued in cycle ``c`` returns its
word in cycle ``c + 1``, and the read data are held until the next read. The
read data of ``sbq_ram_1r1w`` for each case of cycle ``c`` are given below.

.. list-table:: Read data of sbq_ram_1r1w in cycle c + 1
   :header-rows: 1

   * - Cycle ``c``
     - Read data
   * - read of a word that is not written in cycle ``c``
     - the word
   * - read of the word written in cycle ``c``
     - the word before that write
   * - no read
     - the read data of the last read

An array whose macro footprint is below that of flops is macro-shaped. In
the layout flow it is built from fakeregfile macros, with ``2^f`` narrow
words folded into one macro word and written through the bit mask, and in
simulation from a flop array of the same macro words. The storage of a
macro-shaped array never reads and writes one macro word in a cycle, and its
write pins are driven from flops. Every write is held for one cycle in a
write stage. From the stage it is written to the storage, or, when its macro
word is read in that cycle, moved to a write buffer of one macro word, into
which later writes to that word merge lane by lane. The buffer is written
back in a cycle that reads another word and in which the stage has nothing
for the storage. A read of a staged or buffered lane is served from a
registered overlay, the stage ahead of the buffer. The stage, the buffer and
the overlay take ``(W + 1) * 2^f + 2 * W + 3`` flops, the word address and
the full address, for a word width of ``W``.

The macro gives its read data 218 ps after the clock. They pass an AND-OR
with the tile selects, the held word and the overlay, which leaves about
1.8 ns of the cycle to the logic behind the wrapper. Where a client reads
across a group of macros, it registers the read data before use.

Worked example
==============

The example uses distance 3 on the default build (``HALF = 6``), basis X, one
layer, both time boundaries closed, weights 2, limit 5000 and one defect at
the X plaquette ``(1, 1)`` (``jh = 0``, ``p = 6``). Its incident edges are UL
(DR of the boundary position ``(0, 0)``), UR (DL of the plaquette ``(0, 2)``,
``p = 1``), DL (to the boundary position ``(2, 0)``) and DR (to the plaquette
``(2, 2)``, ``p = 13``).

Pass 1 grows the four edges to support 1. None reaches weight 2, so the queue
stays empty and ``(1, 1)`` is appended to the next frontier. Pass 2 grows them
to 2 in the order UL, UR, DL, DR. The queue becomes UL, UR, DL, DR, and the
next frontier holds ``(0, 2)`` and ``(2, 2)``. ``(1, 1)`` is not appended,
because all its edges are at weight.

The fusion pass sets the flag of ``(1, 1)`` through UL, a tree edge. UR unites
``(1, 1)`` with ``(0, 2)``. This is a tree edge, ``(0, 2)`` wins the tie with
the lower address, and its height becomes 1. DL finds the flagged root
``(0, 2)`` of height 1 and is skipped. DR unites the root ``(0, 2)`` (size 2,
height 1) with ``(2, 2)``, which leaves the height at 1. ``odd`` is 0, so
peeling follows with ``T = 3`` and ``H = 1``. ``(0, 2)`` and ``(2, 2)`` are
leaves without a defect. After them ``(1, 1)`` is a leaf whose one edge is UL,
which is corrected, so the data mask holds qubit ``(0, 0)``.

The step count is the start, one load, two growth passes of one visit each at
height 0, one fusion pass whose entries are charged 0, 0, 1 and 1 links, the
peel of three tree edges at ``H = 1`` and the finish::

    32 + 2 + (24 + 2) + (24 + 2) + 16 + (2 + 2 + 4 + 4)
       + 3 * (4 + 2 * 1) + 48 = 180

Circuit-level graph
===================

In circuit mode each basis is decoded on the circuit-level graph of the
syndrome-extraction circuit below, with one weight per edge. Vertices,
positions, vertex addresses, window layers and the reference algorithm are
those of the phenomenological graph, with the edges, direction codes, commit
rule and weights of this section. The phenomenological mode is unchanged.

Syndrome-extraction circuit
---------------------------

Every round resets the ancillas, applies four CNOT layers and measures the
ancillas. An X ancilla is the control of its CNOTs and a Z ancilla the
target. The ancillas of both bases run layer ``k`` at the same time, in the
corner order below. A weight-2 plaquette keeps the layers of its two data
qubits and idles in the other two.

.. list-table:: CNOT order of a plaquette at ``(i, j)``
   :header-rows: 1

   * - Layer
     - X plaquette
     - Z plaquette
   * - 1
     - NW ``(i-1, j-1)``
     - NW ``(i-1, j-1)``
   * - 2
     - NE ``(i-1, j)``
     - SW ``(i, j-1)``
   * - 3
     - SW ``(i, j-1)``
     - NE ``(i-1, j)``
   * - 4
     - SE ``(i, j)``
     - SE ``(i, j)``

A data qubit ``(r, c)`` is the NE corner of ``(r+1, c)`` and the SW corner of
``(r, c+1)``, two positions of one basis, so layers 2 and 3 never put two
CNOTs on one qubit, and in layers 1 and 4 both bases use the same corner. An
X and a Z plaquette that share two data qubits act on both in the same order
(the Z ancilla first when it lies right of or below the X plaquette, the X
ancilla first otherwise), so the interleaved layers measure the stabilizers.

The order avoids hooks. A fault on an ancilla after its second CNOT spreads
to the data qubits of its last two CNOTs. For an X ancilla these are SW and
SE, a pair in one row, and for a Z ancilla NE and SE, a pair in one column.
The X errors of an X ancilla are seen by the Z basis, whose logical chains
join row 0 to row ``d`` and need an error in each of ``d`` rows, and the Z
errors of a Z ancilla are seen by the X basis, whose chains join column 0 to
column ``d``. Every edge below therefore has its data qubits in one row (Z
basis) or one column (X basis), and the circuit distance stays ``d``. A fault
after the first CNOT spreads to three qubits, which equal the first qubit
times the plaquette's stabilizer, and a fault after the third to one qubit,
so both are ordinary data-qubit errors.

Edges of the X basis
--------------------

The X plaquettes form a square lattice in ``a = (i + j) / 2`` and
``b = (i - j) / 2``. A DR step adds 1 to ``a`` and a DL step adds 1 to ``b``.
The single faults of the circuit give the edges below.

* A data-qubit error before the first layer of round ``t`` is seen by both
  plaquettes of the qubit in round ``t``. This is the space edge of the qubit
  in layer ``t``, along ``a`` (DR) or ``b`` (DL).
* A flipped measurement of round ``t - 1`` is the time edge between
  ``(t-1, i, j)`` and ``(t, i, j)``.
* A data-qubit error between two layers of round ``t - 1`` is seen in round
  ``t - 1`` by the plaquette whose CNOT on the qubit comes later and in round
  ``t`` by the other. Of the two X plaquettes of a qubit, the one with the
  larger ``i`` acts first (layer 1 against 4 for a DR qubit, layer 2 against
  3 for a DL qubit), so the edge joins ``(t-1, i, j)`` to
  ``(t, i+1, j+1)`` or ``(t, i+1, j-1)``. It is a diagonal in the ``(a, t)``
  face for a DR qubit (error after layer 1, 2 or 3) and in the ``(b, t)`` face
  for a DL qubit (error after layer 2).
* A fault on the Z ancilla of a weight-4 plaquette ``(i, j)`` after its
  second CNOT puts errors on ``(i-1, j)`` in layer 3 and on ``(i, j)`` in
  layer 4 of round ``t - 1``. The X plaquette ``(i-1, j)`` reads
  ``(i-1, j)`` in layer 4 and sees it in round ``t - 1``. Plaquette
  ``(i, j+1)`` reads both qubits earlier and sees both in round ``t``, which
  cancel. Plaquette ``(i+1, j)`` reads ``(i, j)`` in layer 2 and sees it in
  round ``t``. The hook edge joins ``(t-1, i-1, j)`` to ``(t, i+1, j)``, a
  diagonal along ``a``, ``b`` and ``t`` together, not one in the ``(a, b)``
  face, because the upper plaquette reads its qubit after the error arrives
  and the lower one reads its qubit before.

A vertex owns its edges in six directions, one per pattern of nonzero
coordinates, which are listed below. Space edges are owned by their end with
the smaller ``i``, as in the phenomenological graph, and every edge between
two layers by its end in the upper layer. An edge address is
``8 * v_owner + slot``, where the slot is the code's low three bits.

.. list-table:: Owned directions, X basis
   :header-rows: 1

   * - Code
     - Name
     - Far end of ``(t, i, j)``
     - Step in ``(a, b, t)``
     - Class
     - Data qubits
   * - 9
     - DR
     - ``(t, i+1, j+1)``
     - ``+a``
     - space
     - ``(i, j)``
   * - 10
     - DL
     - ``(t, i+1, j-1)``
     - ``+b``
     - space
     - ``(i, j-1)``
   * - 12
     - TD
     - ``(t-1, i, j)``
     - ``-t``
     - time
     - none
   * - 13
     - AD
     - ``(t-1, i-1, j-1)``
     - ``-a -t``
     - diagonal
     - ``(i-1, j-1)``
   * - 14
     - BD
     - ``(t-1, i-1, j+1)``
     - ``-b -t``
     - diagonal
     - ``(i-1, j)``
   * - 15
     - HD
     - ``(t-1, i-2, j)``
     - ``-a -b -t``
     - hook
     - ``(i-2, j)``, ``(i-1, j)``

DR and DL exist as in the phenomenological graph: in layers ``0 .. n-1``,
for any position of the basis whose far end is a position, as long as one
end is a plaquette. TD, AD, BD and HD exist when both ends are plaquettes and
the owner's layer is ``1 .. n-1``, or 0 with the lower boundary open, or
``n`` with the upper boundary open. The same rule applies to all four, so an
AD, BD or HD edge owned by layer 0 ends at the boundary below, and one owned
by the virtual layer ``n`` joins layer ``n - 1`` to the boundary above.

The Z basis uses ``a = (i + j - 1) / 2`` and ``b = (i - j + 1) / 2`` and the
table above with two rows changed. Its BD edge ends at ``(t-1, i+1, j-1)``,
a step of ``+b -t``, and covers ``(i, j-1)``. Its HD edge ends at
``(t-1, i, j-2)``, a step of ``-a +b -t``, and covers ``(i, j-2)`` and
``(i, j-1)``, the hook of the X ancilla ``(i, j-1)``.

Boundary edges
--------------

An edge is a boundary edge when one end is the boundary. The boundary edges
are the following:

* a space edge whose other end is a boundary position;
* a TD, AD, BD or HD edge owned by layer 0 of a window with an open lower
  boundary, or by the virtual layer ``n`` of one with an open upper boundary.

No diagonal or hook edge lacks a plaquette in space. A data-qubit error
between the layers of a boundary qubit is seen by its one plaquette in one
round, which is the qubit's space boundary edge in that layer, so the two
merge. A hook needs a weight-4 ancilla of the other basis, and both
plaquettes across it then exist. A fault on a weight-2 ancilla after its
second CNOT is either trivial or a single data-qubit error.

At round 0 of the initialized basis the lower boundary is closed, so layer 0
owns its space edges only. The closing layer of the readout basis is an
ordinary top layer, closed above. Its TD, AD, BD and HD edges join it to the
last measured round, because the data readout sees every error of that
round's circuit, and no edge is owned above it.

One layer in the bulk of a window owns the edges counted below. An open time
boundary adds one layer's TD, AD, BD and HD edges.

.. list-table:: Edges owned by one layer, per basis
   :header-rows: 1

   * - Class
     - Count
     - d = 3
     - d = 5
     - d = 11
   * - space, both ends plaquettes
     - ``d^2 - 2d``
     - 3
     - 15
     - 99
   * - space, boundary
     - ``2d``
     - 6
     - 10
     - 22
   * - time
     - ``(d^2 - 1) / 2``
     - 4
     - 12
     - 60
   * - diagonal (AD and BD)
     - ``d^2 - 2d``
     - 3
     - 15
     - 99
   * - hook
     - ``(d - 1)^2 / 2``
     - 2
     - 8
     - 50
   * - all, one slab
     -
     - 18
     - 60
     - 330
   * - added by one open time boundary
     -
     - 9
     - 35
     - 209

Direction codes
---------------

Every incident direction of a vertex has a four-bit code. Its low three bits
are the pattern of nonzero coordinates (bit 0 for ``a``, bit 1 for ``b``,
bit 2 for ``t``), and bit 3 is set for the directions that the vertex owns.
Code ``c`` below 8 is the edge of code ``c XOR 8`` owned by the far end, so
the code of an edge seen from its other end is its own code XOR 8. The
incoming directions are listed below.

.. list-table:: Incoming directions
   :header-rows: 1

   * - Code
     - Name
     - Owned as
     - Far end, X basis
     - Far end, Z basis
   * - 1
     - UL
     - DR of the far end
     - ``(t, i-1, j-1)``
     - ``(t, i-1, j-1)``
   * - 2
     - UR
     - DL of the far end
     - ``(t, i-1, j+1)``
     - ``(t, i-1, j+1)``
   * - 4
     - TU
     - TD of the far end
     - ``(t+1, i, j)``
     - ``(t+1, i, j)``
   * - 5
     - AU
     - AD of the far end
     - ``(t+1, i+1, j+1)``
     - ``(t+1, i+1, j+1)``
   * - 6
     - BU
     - BD of the far end
     - ``(t+1, i+1, j-1)``
     - ``(t+1, i-1, j+1)``
   * - 7
     - HU
     - HD of the far end
     - ``(t+1, i+2, j)``
     - ``(t+1, i, j+2)``

Codes 3 and 11 stand for the ``(a, b)`` pattern, which this circuit does not
use, and 0 and 8 are never used. A vertex has at most twelve incident
edges, and exactly twelve when it and all its neighbors are plaquettes in
layers ``0 .. n-1`` (the bulk).

Peeling relies on three properties of the codes, which hold for every vertex
of every window shape: every code is nonzero, the codes of one vertex's
incident edges are distinct, and an edge seen from its two ends has codes
``c`` and ``c XOR 8``. The degree count makes a leaf's ``dxor`` the code of
exactly one edge, so no code needs to differ from the XOR of several others.

Commit and crossing
-------------------

Edges within a layer (DR and DL, boundary edges included) are committed when
their owner's layer is in ``space_lo .. space_hi``, and edges between two
layers (TD, AD, BD and HD) when it is in ``time_lo .. time_hi``. The
descriptor fields keep their meaning.

A committed edge that crosses a commit boundary becomes an artificial defect
at its end in the adjacent layer. A corrected edge owned by
``cross_lo_layer`` inverts bit ``p`` of its lower end in ``cross_lo``, and one
owned by ``cross_hi_layer`` inverts bit ``p`` of its owner in ``cross_hi``.
The masks stay one bit per plaquette index, and two crossing edges with one
far end cancel.

``data_mask`` is the XOR, over corrected committed edges, of the bits of
their data qubits. TD edges add nothing.

Slab weights
------------

One slab of weights applies to every layer of a window, the closing layer
and the virtual layer included. It holds one weight per edge that one layer
owns, 1 to 15 in half-edge units (0 is reserved), in one word per plaquette
index ``p``. An edge owned by a plaquette has its weight in that plaquette's
word. A space edge owned by a boundary position has it in the word of its
other end, the plaquette. The fields of a word, four bits each from bit 0
up, are listed below.

.. list-table:: Fields of a plaquette's weight word
   :header-rows: 1

   * - Field
     - Bits
     - Edge
   * - 0
     - 3:0
     - DR
   * - 1
     - 7:4
     - DL
   * - 2
     - 11:8
     - unused (the ``(a, b)`` pattern)
   * - 3
     - 15:12
     - TD
   * - 4
     - 19:16
     - AD
   * - 5
     - 23:20
     - BD
   * - 6
     - 27:24
     - HD
   * - 7
     - 31:28
     - UL, when its owner ``(i-1, j-1)`` is a boundary position
   * - 8
     - 35:32
     - UR, when its owner ``(i-1, j+1)`` is a boundary position

A field whose edge does not exist at the run-time ``d`` is ignored. A
plaquette uses at most seven fields (six for the X basis), and a slab uses
exactly as many fields as one layer owns edges, 330 per basis at
``d = 11``.

Growth, fusion and peeling
--------------------------

The reference algorithm applies unchanged with these edges and weights. A
vertex visits its incident edges in ascending code order (UL, UR, TU, AU,
BU, HU, DR, DL, TD, AD, BD, HD), and one visit can bring up to twelve edges
to their weight. Fusion is unchanged. Peeling XORs ``dxor[y]`` with
``dxor[u] XOR 8`` in place of ``7 - dxor[u]``.

The load begins with the slab. ``used`` grows by ``CostSlab`` for each of
the ``(d + 1) * HALF`` weight words of rows 0 to ``d`` (24 at ``d = 3`` and
72 at ``d = 11`` on the default build), and then by ``CostLoad`` per entry as
in the phenomenological mode. The slab load has no check. It counts towards
the least limit at which a window can be dispatched, as the loads do.

A visit folds two words into the growth signature in place of one, because
its masks have twelve bits. Bit ``n`` of ``inc`` and ``reach`` stands for
the ``n``-th code of the growth order, UL in bit 0 and HD in bit 11. The
pass word and the stop word are unchanged. The visit words are listed below
in the order in which they are folded.

.. list-table:: Growth signature words of a visit in circuit mode
   :header-rows: 1

   * - Word
     - Value
   * - first
     - ``0x40000000 | inc << 16 | addr(x)``
   * - second
     - ``0x60000000 | reach << 16 | addr(x)``

Step costs in circuit mode
--------------------------

Circuit mode keeps every step cost and every limit check of the
phenomenological mode, including ``VisitMax``, ``FuseMax`` and ``Peel``. The
constants that differ between the modes are listed below.

.. list-table:: Constants per graph mode
   :header-rows: 1

   * - Constant
     - Phenomenological
     - Circuit-level
     - Meaning
   * - ``CostSlab``
     - 0
     - 1
     - one slab word at dispatch, in cycles
   * - ``VisitFanout``
     - 6
     - 12
     - most edges that one visit brings to their weight, and most vertices
       that it appends to the next frontier

A visit that completes twelve edges puts twelve entries in the fusion queue.
Each entry is checked and charged on its own in the fusion pass, so no limit
check holds a term in ``VisitFanout``. The fan-out sets the sizes instead.
The fusion queue of a pass holds at most ``VisitFanout`` entries per visit of
that pass, and a window puts each edge in the queue at most once. A window of
33 layers with both time boundaries open has 11,099 edges per basis at
``d = 11``, against 6,033 in the phenomenological mode.

The costs are those of the phenomenological mode because the engine keeps
its rates at degree 12, on the schedule given in *Engine implementation of
the circuit-level graph*, *Schedule and step costs*. An engine that wrote
fusion-queue entries or frontier appends one per cycle would spend up to
``VisitFanout`` cycles on a visit, and ``CostVisit`` would have to become
12.

Decoding sanity in circuit mode
-------------------------------

The decoding sanity run of circuit mode faults every edge of the basis's
circuit-level graph independently at a rate of 0.4 %, the same for every
edge class. The slab holds weight 2 in every field, C = U = d, and a trial
is one experiment of four commit periods closed by the data-qubit readout,
as in the phenomenological run. The rate is about half the rate at which
the model's failure rates at d = 5 and d = 7 meet, which lies between 0.8 %
and 0.9 %. The failures of the model alone over 1,000 trials (4,000 commit
periods) per distance, with a work limit of 65,535 and seed 1, are given
below (``make sanity-circuit`` with ``CIRCUIT_RATES`` set and
``CIRCUIT_BUDGET=65535``).

.. list-table:: Model failures in circuit mode over 1,000 trials
   :header-rows: 1

   * - Rate per edge
     - d = 5
     - d = 7
   * - 0.3 %
     - 15
     - 4
   * - 0.4 %
     - 30
     - 10
   * - 0.5 %
     - 44
     - 27
   * - 0.6 %
     - 73
     - 57
   * - 0.7 %
     - 109
     - 89
   * - 0.8 %
     - 141
     - 137
   * - 0.9 %
     - 186
     - 196

At 0.4 % a run of 400 commit periods shows d = 7 lower than d = 5 with a
chance of about 78 %, taking the failures as Poisson counts with these
means, and a run of 4,000 periods with a chance above 99.9 %. Over 400
periods 0.3 % and 0.5 % do worse, about 65 % and 67 %, because the counts
fall faster than their ratio grows at the lower rate and the ratio shrinks
at the higher one. At the scaled ``BUDGET`` of the test rates, 79 trials at
d = 5 and 75 at d = 7 of the 1,000 hold an overflow window at 0.4 %.

Worked example of the circuit-level graph
-----------------------------------------

The example uses distance 3 on the default build (``HALF = 6``,
``VPL = 72``), basis X and a window of two layers whose lower boundary is
closed (round 0) and whose upper boundary is open. The X plaquettes are
``(0, 2)``, ``(1, 1)``, ``(2, 2)`` and ``(3, 1)``, and the boundary positions
are ``(0, 0)``, ``(1, 3)``, ``(2, 0)`` and ``(3, 3)``. The weight-4 Z
plaquettes ``(1, 2)`` and ``(2, 1)`` give the two hooks. The edges owned by
one layer ``t`` are listed below.

.. list-table:: Slab of d = 3, basis X
   :header-rows: 1

   * - Owner
     - Code
     - Far end
     - Class
     - Data qubits
     - Weight field
   * - ``(0, 0)`` boundary
     - DR 9
     - ``(t, 1, 1)``
     - space
     - ``(0, 0)``
     - 7 of ``(1, 1)``
   * - ``(0, 2)``
     - DR 9
     - ``(t, 1, 3)`` boundary
     - space
     - ``(0, 2)``
     - 0 of ``(0, 2)``
   * - ``(0, 2)``
     - DL 10
     - ``(t, 1, 1)``
     - space
     - ``(0, 1)``
     - 1 of ``(0, 2)``
   * - ``(0, 2)``
     - TD 12
     - ``(t-1, 0, 2)``
     - time
     - none
     - 3 of ``(0, 2)``
   * - ``(1, 1)``
     - DR 9
     - ``(t, 2, 2)``
     - space
     - ``(1, 1)``
     - 0 of ``(1, 1)``
   * - ``(1, 1)``
     - DL 10
     - ``(t, 2, 0)`` boundary
     - space
     - ``(1, 0)``
     - 1 of ``(1, 1)``
   * - ``(1, 1)``
     - TD 12
     - ``(t-1, 1, 1)``
     - time
     - none
     - 3 of ``(1, 1)``
   * - ``(1, 1)``
     - BD 14
     - ``(t-1, 0, 2)``
     - diagonal
     - ``(0, 1)``
     - 5 of ``(1, 1)``
   * - ``(1, 3)`` boundary
     - DL 10
     - ``(t, 2, 2)``
     - space
     - ``(1, 2)``
     - 8 of ``(2, 2)``
   * - ``(2, 0)`` boundary
     - DR 9
     - ``(t, 3, 1)``
     - space
     - ``(2, 0)``
     - 7 of ``(3, 1)``
   * - ``(2, 2)``
     - DR 9
     - ``(t, 3, 3)`` boundary
     - space
     - ``(2, 2)``
     - 0 of ``(2, 2)``
   * - ``(2, 2)``
     - DL 10
     - ``(t, 3, 1)``
     - space
     - ``(2, 1)``
     - 1 of ``(2, 2)``
   * - ``(2, 2)``
     - TD 12
     - ``(t-1, 2, 2)``
     - time
     - none
     - 3 of ``(2, 2)``
   * - ``(2, 2)``
     - AD 13
     - ``(t-1, 1, 1)``
     - diagonal
     - ``(1, 1)``
     - 4 of ``(2, 2)``
   * - ``(2, 2)``
     - HD 15
     - ``(t-1, 0, 2)``
     - hook
     - ``(0, 2)``, ``(1, 2)``
     - 6 of ``(2, 2)``
   * - ``(3, 1)``
     - TD 12
     - ``(t-1, 3, 1)``
     - time
     - none
     - 3 of ``(3, 1)``
   * - ``(3, 1)``
     - BD 14
     - ``(t-1, 2, 2)``
     - diagonal
     - ``(2, 1)``
     - 5 of ``(3, 1)``
   * - ``(3, 1)``
     - HD 15
     - ``(t-1, 1, 1)``
     - hook
     - ``(1, 1)``, ``(2, 1)``
     - 6 of ``(3, 1)``

In the window, layer 0 owns the nine space edges, layer 1 all eighteen, and
the virtual layer 2 the nine TD, AD, BD and HD edges, which join layer 1 to
the boundary above, 36 edges in all. The incident edges of the plaquette
``(2, 2)`` in layer 1 (``p = 13``, ``v = 85``) are listed below in growth
order.

.. list-table:: Incident edges of (1, 2, 2)
   :header-rows: 1

   * - Code
     - Edge
     - Far end
     - Data qubits
     - Edge address
   * - UL 1
     - DR of ``(1, 1, 1)``
     - ``(1, 1, 1)``
     - ``(1, 1)``
     - 625
   * - UR 2
     - DL of ``(1, 1, 3)``
     - boundary
     - ``(1, 2)``
     - 634
   * - TU 4
     - TD of ``(2, 2, 2)``
     - boundary
     - none
     - 1260
   * - BU 6
     - BD of ``(2, 3, 1)``
     - boundary
     - ``(2, 1)``
     - 1302
   * - DR 9
     - DR of ``(1, 2, 2)``
     - boundary
     - ``(2, 2)``
     - 681
   * - DL 10
     - DL of ``(1, 2, 2)``
     - ``(1, 3, 1)``
     - ``(2, 1)``
     - 682
   * - TD 12
     - TD of ``(1, 2, 2)``
     - ``(0, 2, 2)``
     - none
     - 684
   * - AD 13
     - AD of ``(1, 2, 2)``
     - ``(0, 1, 1)``
     - ``(1, 1)``
     - 685
   * - HD 15
     - HD of ``(1, 2, 2)``
     - ``(0, 0, 2)``
     - ``(0, 2)``, ``(1, 2)``
     - 687

The top-row plaquette ``(0, 2)`` in layer 1 (``v = 73``) has six incident
edges, listed below.

.. list-table:: Incident edges of (1, 0, 2)
   :header-rows: 1

   * - Code
     - Edge
     - Far end
     - Data qubits
     - Edge address
   * - TU 4
     - TD of ``(2, 0, 2)``
     - boundary
     - none
     - 1164
   * - BU 6
     - BD of ``(2, 1, 1)``
     - boundary
     - ``(0, 1)``
     - 1206
   * - HU 7
     - HD of ``(2, 2, 2)``
     - boundary
     - ``(0, 2)``, ``(1, 2)``
     - 1263
   * - DR 9
     - DR of ``(1, 0, 2)``
     - boundary
     - ``(0, 2)``
     - 585
   * - DL 10
     - DL of ``(1, 0, 2)``
     - ``(1, 1, 1)``
     - ``(0, 1)``
     - 586
   * - TD 12
     - TD of ``(1, 0, 2)``
     - ``(0, 0, 2)``
     - none
     - 588

A BD error of layer 1 at ``(1, 1)`` gives detection events at ``(0, 0, 2)``
and ``(1, 1, 1)`` and flips data qubit ``(0, 1)``. With every weight 2 and
limit 5000, both events are visited in the first growth pass and the second
visit brings the BD edge of ``(1, 1, 1)`` to its weight. Its one fusion
joins the two events, ``(0, 0, 2)`` wins with the lower address and its
height becomes 1. Peeling corrects the BD edge (edge address 630), and the
data mask holds qubit ``(0, 1)``. The step count is the start, 24 slab words,
two loads, one growth pass of two visits at height 0, one fusion pass with
one entry at no link, the peel of one tree edge at ``H = 1`` and the
finish::

    32 + 24 + 2 * 2 + (24 + 2 + 2) + (16 + 2) + (4 + 2 * 1) + 48 = 160


Engine implementation of the circuit-level graph
------------------------------------------------

One engine structure decodes both graphs. The phenomenological edges are the
DR, DL and TD edges of the circuit-level graph, stored in the same slots and
visited through the same banks, so a phenomenological window takes the same
memory traffic as a circuit-level window with the other edges absent. The
descriptor carries one more field, ``graph``, latched with the experiment
configuration, which selects the weights, the growth order and the edge
numbering of the result. The algorithm and every result of a
phenomenological window are unchanged.

Parity banks
~~~~~~~~~~~~

Every edge memory of growth is split into banks by the parities of ``a`` and
``b``. The parities of a position ``(i, jh)`` are listed below. The bank of
the position is ``2 * (i mod 2) + ((i >> 1) + jh) mod 2``, which takes one
value on each parity class in both bases. The bank number is the same for
both bases, so a pointer that walks positions reaches every word of a bank
once per lap, whatever the bases of the windows in between.

.. list-table:: Parities of a position
   :header-rows: 1

   * - Basis
     - ``a mod 2``
     - ``b mod 2``
   * - X
     - ``(jh + ceil(i / 2)) mod 2``
     - ``(jh + floor(i / 2)) mod 2``
   * - Z
     - ``(jh + floor(i / 2)) mod 2``
     - ``(jh + ceil(i / 2)) mod 2``

A step along ``a``, along ``b`` or along both therefore leads from the bank
of a position to each of the other three. They are called its ``a``, ``b``
and ``ab`` banks below, and the bank does not depend on ``t``.

Within a bank a position has the row index ``i >> 1`` and the column index
``jh >> 1``, because the bank fixes ``i mod 2`` and ``jh mod 2`` for a given
row. With ``QH = ceil(HALF / 2)`` a bank holds ``HALF * QH`` positions per
layer, and the word of vertex ``(t, i, jh)`` in its bank is
``t * HALF * QH + (i >> 1) * QH + (jh >> 1)``.

Weight store
~~~~~~~~~~~~

Each engine keeps the slab of its window in a weight store of four banks,
one plaquette word of 36 bits per position, in the bank of the plaquette's
position. A bank holds ``HALF * QH`` words. The store is
2,592 bits at ``D_MAX`` 11 (four banks of 18 words) and 6,480 bits at
``D_MAX`` 17 (four banks of 45 words), small enough for flops behind the RAM
wrapper. In both RAM wrappers (``sbq_ram_1r1w`` and ``sbq_ram_1rw``) a read
returns the addressed word, as last written, in the cycle after its request.

The slab arrives on its own port beside the defect stream. Each beat carries
the plaquette index ``(i, jh)`` and its word, for every ``jh`` of the rows
``0 .. d`` in ascending ``p``, which is ``(d + 1) * HALF`` words (72 at
``d = 11`` on the default build). Every copy of a window takes the same
beats in the same cycles. The port has no ready signal, because the store's
write port serves nothing else during the load. The first word comes no
later than the first beat of the defect stream could, and the words follow
one per cycle without a gap. The load ends when the closing beat of the
defect stream has been taken and the last slab word has been written. The
slab is charged ``CostSlab`` per word with the load. The two streams run side
by side, so the charge of both bounds the longer one.

A phenomenological window has no slab and takes ``W_SPACE`` and ``W_TIME``
for its edges, as in release 1.0.

Edge state
~~~~~~~~~~

The supports are kept in four 1R1W banks of owner words, one word per
position of every layer ``0 .. LAYERS_MAX``, banked by the vertex's
``(a, b)`` parities. A word holds the window tag and the supports of the six
edges its position owns, in slot order. Its fields are listed below.

.. list-table:: Owner word
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``sup_a``
     - 3:0
     - support of DR (slot 1)
   * - ``sup_b``
     - 7:4
     - support of DL (slot 2)
   * - ``sup_t``
     - 11:8
     - support of TD (slot 4)
   * - ``sup_at``
     - 15:12
     - support of AD (slot 5)
   * - ``sup_bt``
     - 19:16
     - support of BD (slot 6)
   * - ``sup_abt``
     - 23:20
     - support of HD (slot 7)
   * - ``tag``
     - 28:24
     - window tag, a stale tag reads as all supports 0

A phenomenological window uses ``sup_a``, ``sup_b`` and ``sup_t`` only. The
visited bits are kept apart, in eight banks by the bank of the position and
``t mod 2``, one bit and a tag per vertex, with the word of vertex
``(t, i, jh)`` at ``(t >> 1) * HALF * QH + (i >> 1) * QH + (jh >> 1)``.

Visit schedule
~~~~~~~~~~~~~~

The incident edges of vertex ``v`` lie in the word of ``v`` and in the words
of ``v`` minus each forward direction, which are seven words. Their positions
fall in four parity classes, two in a class at most, and the weights come
from six plaquette words with the same property. A visit therefore reads
every bank twice at most, in two read cycles, as listed below for the X
basis. In the Z basis the BU owner is ``v - b + t`` with its weight in
``p - b`` and the HU owner is ``v + a - b + t`` with its weight in
``p + a - b``, in the same banks.

.. list-table:: Reads of one visit, X basis
   :header-rows: 1

   * - Bank
     - Cycle 0 word
     - Cycle 1 word
     - Cycle 0 weights
     - Cycle 1 weights
   * - own
     - ``v`` (DR, DL, TD, AD, BD, HD)
     - ``v + t`` (TU)
     - ``p`` (fields 0 to 8)
     - none
   * - ``a``
     - ``v - a`` (UL)
     - ``v + a + t`` (AU)
     - ``p - a`` (field 0)
     - ``p + a`` (field 4)
   * - ``b``
     - ``v - b`` (UR)
     - ``v + b + t`` (BU)
     - ``p - b`` (field 1)
     - ``p + b`` (field 5)
   * - ``ab``
     - ``v + a + b + t`` (HU)
     - none
     - ``p + a + b`` (field 6)
     - none

The weight of UL comes from field 7 of ``p`` and that of UR from field 8 when
the owner is a boundary position. The twelve far ends are ``v`` plus and
minus each of the six direction patterns, so they fall two in each of six
visited banks, and their visited bits are read one per bank in each cycle.

A visit is read in two cycles, its words pass the read data register in the
data stage, and it is evaluated in the next cycle. Its changed words are
written back whole in the two cycles after the evaluation, cycle 0 words
first, so each bank is written twice at most. A word read by a vertex can
miss the write-back of either of the two vertices evaluated before it, so
the evaluation takes such a word, and the visited bits of their taken far
ends, from a history of those two vertices, the newer first. Both history
entries are in place when a vertex reaches the data stage, so its word
matches are decided there by address, a cycle ahead of the evaluation, which
then only selects. Far ends are matched by their per-axis offsets, as in
release 1.0. The rate stays at one frontier vertex per two cycles.

Growth order and codes
~~~~~~~~~~~~~~~~~~~~~~

The evaluation has twelve lanes, one per incident direction in growth order.
In circuit mode lane ``k`` is the ``k``-th code of the ascending order (UL,
UR, TU, AU, BU, HU, DR, DL, TD, AD, BD, HD). In phenomenological mode lanes
0 to 5 are UL, UR, TD, TU, DL and DR and the rest are absent, so the fusion
queue and the next frontier keep the order of release 1.0. Inside the engine
every direction travels as its four-bit code of the circuit-level graph. The
phenomenological codes map onto it as listed below, and the opposite of every
code is its XOR with 8 in both modes.

.. list-table:: Phenomenological codes inside the engine
   :header-rows: 1

   * - Direction
     - Code of section *Incident edges and growth order*
     - Code inside the engine
   * - UL
     - 1
     - 1
   * - UR
     - 2
     - 2
   * - TD
     - 3
     - 12
   * - TU
     - 4
     - 4
   * - DL
     - 5
     - 10
   * - DR
     - 6
     - 9

Peeling
~~~~~~~

The peel state of a vertex holds the tag, a four-bit degree (at most twelve
tree edges), a four-bit ``dxor`` and the defect bit, 14 bits. No split of the
vertices into two classes by parities puts the ends of every edge apart,
because a step along ``a``, one along ``t`` and one along both would all
have to change the class. The state is therefore kept in four banks by
``t mod 2`` and ``i mod 2``, which every edge changes, so the two ends of an
edge are read and written in one cycle as before. The word of
``(t, i, jh)`` is ``(t >> 1) * HALF * HALF + (i >> 1) * HALF + jh``. The
remaining edge of a new leaf is chosen from the twelve neighbours of the far
end, formed while its state is read, by the code left in ``dxor``.

Corrections
~~~~~~~~~~~

A corrected edge leaves the peeling unit as its end ``x`` and code. Its owner
and slot follow from the code, and a committed edge toggles the bits of its
data-qubit support in ``data_mask``: one bit for a space or diagonal edge,
two for a hook edge and none for a time edge, so the mask takes two toggles
per cycle. The crossing masks are XORed, not set, because two crossing edges
can share a far end. On the correction stream the slot is three bits wide and
numbered by the window's mode: DL 0, DR 1 and TD 2 for a phenomenological
window, and the code's low three bits for a circuit-level one.

Check values
~~~~~~~~~~~~

A circuit-level visit folds the two growth-signature words of the reference
algorithm of the mode, with bit ``k`` of ``inc`` and ``reach`` taken from
lane ``k``. The engine forms both words in the record of the visit and folds
them in one cycle, so the signature keeps pace with one visit per two
cycles. ``fuse_check`` is unchanged. ``peel_sig`` sums the edge address
``8 * v_owner + slot`` of every corrected edge in circuit mode and
``4 * v_owner + slot`` in phenomenological mode.

Schedule and step costs
~~~~~~~~~~~~~~~~~~~~~~~

The step costs of circuit mode are those of the phenomenological mode, with
``CostSlab`` added, on the condition that the engine keeps its rates at
degree 12. The schedule above meets that condition as listed below.

.. list-table:: Engine schedule against the step costs
   :header-rows: 1

   * - Cost
     - How the schedule meets it
   * - ``CostVisit`` (2)
     - every bank of owner words, weights and visited bits is read twice and
       written twice at most in the two cycles of a visit, and the word
       forwarding is decided in the data stage, so it costs no cycle
   * - ``CostGrowPass`` (24)
     - the twelve edges are formed side by side in the geometry stage, the
       reads take the same two cycles as a phenomenological visit and the
       write-back the same two, so fill and drain do not grow. The second read
       of a bank adds one cycle to the fill and the second write one to the
       drain, and a pass without entries still runs at most 21 cycles over its
       visits
   * - ``CostFuse``, ``CostFusePass``, ``CostLink``, ``CostStop``
     - the fusion unit is unchanged, because an entry, a find and a union
       touch one edge and two roots whatever the degree, and a visit writes
       one fusion-queue record with a twelve-bit mask, which the queue expands
       at one entry per cycle, the fusion unit's decision rate
   * - ``CostTree`` (4)
     - the twelve candidates of a chain are formed while the far end's state
       is read, a peel updates the four-bit degree and code XOR of one far
       end, and a hook edge toggles its two data-mask bits in one cycle
   * - ``CostSlab`` (1)
     - one slab word reaches the engine and is written to the weight store
       per cycle. The model charges the slab before the defect stream as if
       the two were sent one after the other, which bounds a load that
       overlaps them
   * - ``CostStart``, ``CostLoad``, ``CostFinish``
     - dispatch, a defect entry and the result do not depend on the degree

A visit also writes one next-frontier record with a twelve-bit mask, and
its charge does not depend on its number of completed edges. A pass can
queue twelve entries per visit, so the entry count of a pass is four bits
wider than the vertex count.

Memory per engine
~~~~~~~~~~~~~~~~~

The RAM bits of one engine at ``D_MAX`` 11 are compared below with those of
release 1.0. The frontier and fusion-queue records carry twelve take and
completion bits, and the tree-edge list and leaf queue carry four-bit codes.

.. list-table:: RAM bits per engine at D_MAX 11
   :header-rows: 1

   * - Memory
     - Release 1.0
     - Both graphs
   * - supports
     - 66,096
     - 70,992
   * - visited bits
     - 14,688
     - 14,688
   * - weight store
     - 0
     - 2,592
   * - frontier lists
     - 79,200
     - 102,960
   * - fusion queue
     - 37,620
     - 49,500
   * - link and root tables
     - 195,840
     - 195,840
   * - tree-edge list and leaf queue
     - 118,800
     - 122,760
   * - peel state
     - 29,376
     - 34,272
   * - total
     - 541,620
     - 593,604

Erasure and leakage flags
=========================

An experiment with ``FLAGS.enable`` set carries a data flag per data qubit
and a measurement flag per plaquette in every round, and a readout flag per
data qubit in its closing packet (interface specification, section *Flag
section*). A set flag erases the edges of the faults that the flagged qubit
can have had in that round. An erased edge has weight 0, whatever
``W_SPACE``, ``W_TIME`` or the slab gives it, and is joined by the first pass
before growth (section *First pass*). A window without flags decodes exactly
as without this section, in both graphs.

Each window receives the flags of its own layers ``0`` to ``n - 1`` in the
layout of the interface specification, section *Flag streams*. Window layer
``t`` holds the flags of the round of that layer, and the closing layer of
the readout basis holds the readout flags in its data-flag bits.

Erased edges
------------

A data flag of qubit ``q = (r, c)`` in layer ``t`` erases, in the window's
basis, the edges of a fault on ``q`` before CNOT layer 1 of round ``t`` and of
a fault after CNOT layer 2. The first is the space edge of ``q`` in layer
``t``. The second, the *mid-round edge*, exists in circuit mode only. It lies
between the CNOTs of the two positions of the space edge. Position ``F`` acts
on ``q`` in layer 1 or 2 and sees the fault in round ``t + 1``, and position
``G`` acts in layer 3 or 4 and sees it in round ``t``. The edges are listed
below for both bases.

.. list-table:: Edges erased by a data flag of (r, c) in layer t
   :header-rows: 1

   * - Basis
     - ``r + c``
     - Space edge in layer ``t``
     - ``F``
     - ``G``
     - Mid-round edge
   * - X
     - even
     - DR of ``(t, r, c)``
     - ``(r+1, c+1)``
     - ``(r, c)``
     - AD of ``(t+1, r+1, c+1)``
   * - X
     - odd
     - DL of ``(t, r, c+1)``
     - ``(r+1, c)``
     - ``(r, c+1)``
     - BD of ``(t+1, r+1, c)``
   * - Z
     - odd
     - DR of ``(t, r, c)``
     - ``(r+1, c+1)``
     - ``(r, c)``
     - AD of ``(t+1, r+1, c+1)``
   * - Z
     - even
     - DL of ``(t, r, c+1)``
     - ``(r, c+1)``
     - ``(r+1, c)``
     - BD of ``(t+1, r, c+1)``

The mid-round edge is the diagonal of the table when ``F`` and ``G`` are
both plaquettes. When ``G`` is a boundary position, no plaquette sees the
fault in round ``t``, so the mid-round edge is the space edge of ``q`` in
layer ``t + 1``. When ``F`` is a boundary position, the fault is seen in
round ``t`` only, which is the space edge of layer ``t``, and the flag erases
nothing more. Hook edges are never erased by a data flag, because their fault
is on an ancilla. The edges of a flag are taken in the order space edge,
mid-round edge.

A measurement flag of plaquette ``p`` in layer ``t`` erases the TD edge owned
by ``(t + 1, p)`` in ``p``'s basis, in both graphs. A readout flag of ``q``
erases the space edge of ``q`` in the closing layer, and nothing is owned
above that layer.

A window erases an edge only where its own graph holds it, and drops the
flag's edge otherwise. Space edges of layers ``0`` to ``n - 1`` always exist.
An edge owned by layer ``t + 1`` exists when ``t + 1 <= n - 1``, or when
``t + 1 = n`` and the upper boundary is open, except the space edge of layer
``n``, which never exists. A window closed above (B, F of the readout basis)
therefore drops the measurement flags and mid-round edges of its top layer,
and an A window with an open upper boundary erases them as edges to the
boundary above. The TD, AD and BD edges owned by layer 0 toward an open
lower boundary are never erased, because their flags belong to the round
below the window, which its stream does not carry. The window that commits an
erased edge, and the crossing rule at commit boundaries, are those of any
edge. The flag of a committed edge lies in the span of the window that
commits it, with one exception in circuit mode. The mid-round edge of a
boundary qubit flagged in the round below a B or F window is the space edge
of that window's layer 0, which the window commits, but its flag is not in
the window's stream, so the edge keeps its weight there.

Growth through a flagged region
-------------------------------

The first pass leaves a flagged region as clusters with their parity and
boundary flags, and puts none of their vertices on the frontier. A growing
cluster that reaches such a region unites with it through the fusion pass
and then spreads through its complete edges one edge per growth pass, by the
visit rule of section *Growth pass*, without a fusion entry, because the
first pass has already united both ends. A region that no growing cluster
reaches costs nothing in later passes. It still costs its first-pass edges,
and its tree edges stay in the peel charge ``Peel(T, H)`` of every later
check, as every tree edge does. Passes, peeling, the commit rule and the
result are otherwise unchanged.

Step costs with flags
---------------------

The three costs of flags are derived below from the engine's schedule.

.. list-table:: Step costs of flags
   :header-rows: 1

   * - Constant
     - Cycles
     - Derivation
   * - ``CostFlag``
     - 1
     - the stream writes one word per cycle into the flag store, and the walk
       reads a word without a set flag in one cycle, keeping pace behind the
       stream
   * - ``CostErasePass``
     - 24
     - 12 cycles to the first decision when both ends are their own roots
       (store read 2, bit pick 1, qubit or plaquette position 1, edge
       geometry 1, reads of the owner word and both finds 3, decision 1,
       3 spare), 8 cycles of drain after the last decision (table write,
       four queued compressions, tree-edge register, last complete write and
       turnaround) and 4 for the walk to reach the last word of the stream
   * - ``CostErase``
     - 2
     - the union passes the fusion unit's ring of jobs, whose decisions are
       at most ``2 + 2 * l`` cycles apart as for ``CostFuse``. The walk
       converts at most one edge per cycle ahead of the ring, and the
       complete write takes one read and one write of the owner's bank per
       two cycles

Each erased edge is charged ``CostErase`` plus ``CostLink`` for every link of
its two finds, and ``EraseMax`` equals ``FuseMax``. A window with flags and no
flag set has the result of the same window without flags and a step count
larger by ``CostFlag * flag_words + CostErasePass``, 123 cycles for an A
window at ``d`` = 11 and 381 at ``d`` = 17. A window with every flag set
overflows in its first pass, because each of its edges costs at least 2
cycles and an A window at ``d`` = 11 has 5,973 of them in the
phenomenological graph.

Check values with flags
-----------------------

The first pass and the visit rule for complete edges fold the words below
into ``grow_sig``. ``addr(x)`` is the vertex address, and ``code`` is the
direction code of ``dir`` in the window's mode (1 to 6 phenomenological,
the four-bit code in circuit mode). ``spread`` marks the complete edges
through which a visit appended a far end, six bits with bit ``c - 1`` for
code ``c`` in the phenomenological mode and twelve bits in growth order in
circuit mode, as ``reach`` does.

.. list-table:: Growth signature words of flags
   :header-rows: 1

   * - Step
     - Word
   * - erased edge taken in the first pass
     - ``0xE0000000 | code << 16 | addr(x)``
   * - visit with ``spread`` not zero, after its visit words
     - ``0xA0000000 | spread << 16 | addr(x)``

``CostErasePass`` and an erased edge that fails its check fold no word, as
a stop in the fusion pass folds none. A window without a set flag therefore
keeps its growth signature. Every union of the first pass updates
``fuse_check`` as a fusion union does, in pass order and before the unions
of growth. ``peel_sig`` is unchanged, and an erased tree edge is peeled like
any other.

Engine implementation of flags
------------------------------

The flag stream arrives on its own input beside the defect stream, one word
per cycle with no ready signal, and the engine writes it into a flag store of
``LAYERS_MAX * FLAG_WORDS`` words of 64 bits behind ``sbq_ram_1r1w`` (6,336
bits at ``D_MAX`` = 11 and 22,848 at ``D_MAX`` = 17). A word can hold 64
flags, which take more than one cycle to turn into edges, so the store
decouples the stream from the first pass. The walk starts after the closing
beat of the defect stream, reads the store in order no faster than the
stream writes it, and picks set flags lowest bit first. The position of
bit ``k`` of a layer is found by comparing ``k`` with the multiples of ``d``
(data flags) or of the plaquettes per row of the basis (measurement flags),
taken from a constant table per run-time ``d``, so no divider is needed.

The edge geometry gives the owner, the code and the far end of each erased
edge and whether the window holds it. The complete write sets the support
field of the edge in the owner word to all ones, which is at or above every
weight of 1 to 15, so the visit reads it as complete. The write is a
read-modify-write of the owner word, because the word's tag must be
refreshed with every field, and the two edges before it are forwarded, as
two flags in a row can erase the DL and DR edges of one owner. The union goes
to the fusion unit as a job of the ring, beside an empty fusion queue, and
takes the limit check of a fusion entry with ``EraseMax``.

The growth evaluation marks a lane as ``spread`` when its vertex is active,
the edge is complete and the far end is real and not visited, and it then
appends the far end to the next frontier in lane order with the reached
edges, marks it visited and writes no fusion-queue entry. A visit appends at
most ``VisitFanout`` far ends, as before.

Decoding sanity with flags
--------------------------

The noise generator of the model adds flags beside the Pauli noise of each
graph, on a fixed seed:

* a data erasure flags a data qubit in a round with probability
  ``p_erase`` and applies a uniformly random Pauli of I, X, Y and Z to it,
  in the phenomenological graph with the round's data errors and in circuit
  mode before CNOT layer 1 or after CNOT layer 2 with equal chance, so the
  error lies on an erased edge;
* a measurement erasure flags a plaquette in a round with probability
  ``p_merase`` and replaces its outcome with a random bit;
* a data qubit that is not leaked leaks in a round with probability
  ``p_leak``, and stays leaked in each later round with probability 3/4.
  In every round of the run it is flagged and gets a random Pauli as an
  erased qubit does;
* every data qubit erased with probability ``p_erase`` at the readout, and
  every qubit still leaked, gets a readout flag and a random readout bit.

The decoding sanity run with flags uses the phenomenological graph, the
Pauli noise of the run without flags (1 % data and 1 % measurement errors),
``p_erase = p_merase = 0.5 %`` and ``p_leak = 0.05 %``, with C = U = d,
trials of four commit periods closed by the data-qubit readout and 400
commit periods per distance at the scaled rates. Its targets are a logical
failure rate lower at ``d`` = 7 than at ``d`` = 5, and lower with flags than
for the same syndromes with the flag sections zeroed. The flag rates are
kept this low because at twice them overflow windows at the scaled
``BUDGET`` dominate the failures and d = 7 no longer fails less often than
d = 5 with good odds over 400 periods. The run has not been made on the RTL.

Worked example with flags
-------------------------

The example uses distance 3 on the default build (``HALF = 6``), basis X,
one layer with both time boundaries closed, weights 2 and limit 5000. Data
qubits ``(1, 1)`` and ``(2, 1)`` are erased and both got an X error, so the
defects are at ``(1, 1)`` (``p = 6``) and ``(3, 1)`` (``p = 18``), and the
flag word of the layer is ``0x90`` (bits 4 and 7). The first pass takes two
edges:

#. DR of ``(1, 1)``, for qubit ``(1, 1)``, joins ``p = 6`` and ``p = 13``,
   both roots of height 0. ``6`` wins the tie with the lower address, and
   its height becomes 1.
#. DL of ``(2, 2)``, for qubit ``(2, 1)``, joins ``p = 13``, whose find
   reaches ``6`` over one link, and ``p = 18``. ``6`` wins with size 2, and
   the cluster's parity becomes even.

``odd`` is 0, so no growth pass runs. Peeling corrects both tree edges, and
the data mask holds qubits ``(1, 1)`` and ``(2, 1)``, the errors that were
made. The step count is the start, two loads, one flag word, the first pass,
the two edges, the peel of two tree edges at ``H = 1`` and the finish::

    32 + 2 * 2 + 1 + 24 + 2 + (2 + 2 * 1) + 2 * (4 + 2 * 1) + 48 = 127

The check values are ``grow_sig = 0x2727F1E9`` (the words ``0xE0060006``
and ``0xE005000D``), ``fuse_check = 0x000A0008`` and
``peel_sig = 0x0002004D`` (edge addresses 25 and 52).

A growing cluster meets the visit rule of complete edges when a defect
lies at one end of an erased edge alone. With only the defect at ``(1, 1)``
and qubit ``(1, 1)`` flagged, the first pass unites ``p = 6`` and
``p = 13`` into an odd cluster. The visit of ``(1, 1)`` in the first growth
pass increments UL, UR and DL, and its DR edge is complete with ``(2, 2)``
unvisited, so ``(2, 2)`` is marked visited and appended to the next frontier
ahead of ``(1, 1)``, and the visit folds ``0x53000006`` and then
``0xA0200006``.
