=================================
Sandbag-QEC verification report
=================================

.. sectnum::

Sandbag-QEC is verified against one transaction-level Python reference model,
written from the interface specification and the decoding engine reference.
The cocotb benches run the RTL on Verilator from random initial state with
every assertion on. The top-level benches compare every commit record with
the model and its release cycle with ``T_close + L``, and the engine bench
compares every corrected edge. SymbiYosys proves the release timing and the
order of window launches at d = 3 with two engines, the root-parity
invariant on the fusion unit, and the read data of the RAM wrapper's
macro-shaped instances. The OpenROAD flow synthesizes the block and lays
it out on ASAP7 at 2,083 ps (480 MHz) at the slow and fast corners.

Every figure in this report names the make target that measured it. It was
taken on release 1.0 RTL unless it names another RTL. The current RTL is
release 1.0 with the step rule of the decoding engine reference, the split
scheduler, the engine's control in a unit of its own, the circuit-level graph
(the weight table and its registers, the round-0 bank latch, the slab streams
and the engines in circuit mode), and the fixes of design review C7, C12 to
C16 and R50 to R57: a pick that passes over the circuit-level windows of a
port held by a slab stream and takes them in the order the holds passed them
over, a cancelled issue that passes nothing over, a not-decoded release that
waits for the issue, the RAM wrapper's write stage, the engine's timing cuts,
the engine units' registered clear and flush, the frame's section slots with
the release gap, the reset pins through the fences, the reset ``pslverr`` flop
and the refusal of a table write in the latch cycle, with the scheduler's
preemption abort and not-decoded choice sent from flops, and the header marker
and the ``FLAGS`` register. The earlier RTL is named after what it lacked,
from the latest back. The RTL before the registered abort sent that abort and
choice through logic and had neither the header marker nor the ``FLAGS``
register. In the RTL before the input flops, the clear of the growth, fusion
and peeling units, the flush of the fusion unit and the distance of the growth
unit came from their ports and reached RAM macro pins through logic. The RTL
before the write stage had a write buffer in place of the write stage and none
of the engine's timing cuts and the scheduler changes after C12's first fix.
The RTL before the review fixes is that of the landing that brought circuit
mode, and the RTL before circuit mode that of the landings between release 1.0
and it, with the weight table and a round 0 in circuit mode rejected.

Runs
====

The shipped builds are ``D_MAX`` 3 with two engines, ``D_MAX`` 5, 7, 11 and
17 with four engines, and the engine counts 3, 5, 7 and 8 at ``D_MAX`` 5 and 6
at ``D_MAX`` 3. Each of them runs a top-level test in ``make ci``. The engine
counts 2 to 8 at ``D_MAX`` 11 and the six-engine ``D_MAX`` 5 build are linted
in CI, and the six-engine ``D_MAX`` 5 build runs in ``make top-sweep``.
``make elab`` reads the ``D_MAX`` 3 two-engine build and the default build.
The tests run on fixed seeds.

The runs on release 1.0 RTL are listed below, together with the runs that
were not made on it.

.. list-table:: Runs on release 1.0 RTL
   :header-rows: 1
   :widths: 30 30 40

   * - Make target
     - Run
     - Outcome
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, on eight cores beside
       other runs
     - pass, 4,303 s (see `CI time`_)
   * - ``make synth``
     - yes
     - no failing path at 2,083 ps. The worst path between two units of the
       full top is not yet reported.
   * - ``make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`` for the checker, release
       timer, ingest, round buffer, handoff, register file and frame
     - yes
     - every layout check passes
   * - engine and scheduler of the ``D_MAX`` 5 two-engine build
     - as the blocks of the hierarchical flow (``make pnr-blocks``), not by
       ``make pnr-engine`` and ``make pnr-scheduler`` with
       ``SBQ_DMAX=5 SBQ_ENGINES=2``
     - both layout checks pass
   * - ``make pnr-engine`` (default engine)
     - started, and stopped in its floorplan
     - no layout on release 1.0 RTL
   * - ``D_MAX`` 5 two-engine top, laid out whole
     - no
     - see `Layout`_
   * - ``make gls``
     - yes, under the name ``make gls-synth``
     - pass
   * - ``make sanity``
     - yes
     - d = 7 lower than d = 5
   * - ``make top-sweep``
     - yes
     - 7 passed, 2 expected failures
   * - ``make top-long``
     - yes, on two workers, when it ran the specification tests only
     - pass, 635 s
   * - ``make soak-engine``
     - yes
     - pass, no failure in 8,000 windows
   * - ``make soak-top``
     - yes
     - fail, on the fault probe's own check of retirement within 20 windows
   * - ``make formal-deep``
     - the ``control`` tasks path_cover and path_hang_cover only
     - pass. The other tasks name the RTL they were run on.
   * - ``make engine-search``
     - no
     -
   * - ``.ci/run`` pinned to two cores
     - no
     -

The runs on the current RTL are listed below. The current RTL differs from the
RTL before the registered abort in the scheduler, which sends its preemption
abort and its not-decoded choice from flops, and in ingest, the register file
and the top, which take the header marker ``s_axis_syn_tuser`` and the
``FLAGS`` register.

.. list-table:: Runs on the current RTL
   :header-rows: 1
   :widths: 30 30 40

   * - Make target
     - Run
     - Outcome
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, pinned to two cores,
       other runs on the other six
     - pass, 3,605 s and 4,676 s (see `CI time`_)
   * - ``test_ingest.py``, ``test_regs.py``, ``test_top.py``,
       ``test_top_regs.py``, ``test_top_resets.py``, ``test_top_spec.py``,
       ``test_top_weights.py``, ``test_top_circuit.py``,
       ``test_top_flags.py``, ``test_model_flags.py`` and the other model
       tests
     - yes, with two workers, before the merge of the header marker and
       the flag tests
     - pass; ``test_top_flags.py`` 14 passed and 13 skipped, because those
       decode flags and ``FlagsDecode`` is cleared
   * - ``test_scheduler.py``, ``test_top_dispatch.py``,
       ``test_top_dense.py``, ``test_top_release.py``,
       ``test_top_stuck.py``, ``test_top_withdraw.py``, ``make lint``,
       ``make elab`` at ``D_MAX`` 3, ``dv/formal/sched_order.sby``, mutants
       M02, M09 and M33
     - yes, with two workers, before the merge of the scheduler change
     - pass (the skips and the expected failure as before), the proof by
       induction at depth 2, the three mutants killed
   * - ``make synth-scheduler`` at ``SBQ_DMAX=5 SBQ_ENGINES=2`` and at the
       default build
     - yes
     - pass, +476.6 ps and +472.0 ps (see `Layout`_)
   * - ``make synth-full``
     - yes, beside layouts
     - pass, +116.5 ps (see `Synthesis`_)
   * - ``make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`` for the scheduler,
       ingest, the register file and the engine's fusion and peeling units,
       ``make pnr-fuse SBQ_DMAX=11 SBQ_ENGINES=4``, ``make pnr-grow
       SBQ_DMAX=3 SBQ_ENGINES=2``
     - yes, two cores each to global routing and four in detailed
       routing, one detailed routing at a time
     - every layout check passes (see `Layout`_)
   * - every other layout of ``make pnr``
     - on the RTL of earlier landings, which for each of those units is the
       same as the current RTL
     - every layout check passes (see `Layout`_)
   * - ``make gls``
     - yes, beside layouts and ``make synth-full``
     - pass, 3 records at exactly ``L`` and equal to the model (see
       `Gate-level run`_)
   * - ``make soak-engine``, ``make soak-engine-circuit``, ``make
       soak-top``, ``make sanity``, ``make sanity-circuit-rtl``, ``make
       engine-search``, ``make top-sweep``, ``make top-long``, ``make
       formal-deep``, the ``make synth`` targets but for those above
     - no
     -

The runs on the RTL before the registered abort are listed below.

.. list-table:: Runs on the RTL before the registered abort
   :header-rows: 1
   :widths: 30 30 40

   * - Make target
     - Run
     - Outcome
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, pinned to two cores,
       with layouts and ``make gls`` on the other six, on the tree without
       ``test_top_withdraw.py``
     - pass, 7,693 s, past the 120-minute limit, with a detailed routing
       and two other layouts sharing the machine
   * - ``test_top_withdraw.py``, as ``make test`` runs it and on the
       coverage builds
     - yes, pinned to two cores, two workers, before the merge of the
       engine units' input flops; on the merged tree with two workers
       beside the CI run and layouts
     - pass, 5 of 5, in 48 s to 59 s, and in 64 s on the coverage builds
       (see `Withdrawals and deadline aborts`_); on the merged tree 5 of 5 in 86 s
   * - ``test_engine.py``, ``test_engine_circuit.py``,
       ``test_engine_smoke.py``, ``test_engine_meet.py``,
       ``test_engine_backstop.py``, ``test_fuse.py``, ``test_peel.py``,
       ``make lint``, ``make elab``, ``make formal`` tasks
       ``fuse_parity:bmc`` and ``fuse_parity:bmc_pair``, the mutant rows
       of the changed files
     - yes, on two cores, before the merge
     - pass: 46 passed and 12 skipped (the long runs outside CI), the
       proofs to their depths, 8 mutants killed and M17 waived as before
   * - ``make synth-engine``, ``make synth-engine-d5``, ``make
       synth-<unit>`` for growth, fusion and peeling at ``D_MAX`` 11 and 5
       and for the control, load and correction units at ``D_MAX`` 11
     - yes
     - pass, no input port reaches a macro pin through logic (see
       `Synthesis`_)
   * - ``make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`` for the engine's
       control, correction and load units, ``make pnr-engine_ctrl
       SBQ_DMAX=11 SBQ_ENGINES=4``
     - yes, the correction and load units before the merge (their RTL did
       not change in it)
     - every layout check passes (see `Layout`_)
   * - ``make pnr-peel SBQ_DMAX=11 SBQ_ENGINES=4``
     - yes, three cores beside the two-core CI run
     - pass, setup +45.0 ps at WC (see `Layout`_)
   * - ``make gls``
     - yes, pinned to one core beside the CI run and layouts
     - pass, 3 records at exactly ``L`` and equal to the model (see
       `Gate-level run`_)
   * - ``make synth-full``, ``make pnr`` but for the runs above, ``make
       soak-engine``, ``make soak-engine-circuit``, ``make soak-top``,
       ``make sanity``, ``make sanity-circuit-rtl``, ``make
       engine-search``, ``make top-sweep``, ``make top-long``, ``make
       formal-deep``
     - no
     -

The runs on the RTL before the input flops are listed below.

.. list-table:: Runs on the RTL before the input flops
   :header-rows: 1
   :widths: 30 30 40

   * - Make target
     - Run
     - Outcome
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, pinned to two cores
     - pass, 4,595 s (see `CI time`_)
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, on eight cores with
       nothing beside it
     - pass, 1,686 s (see `CI time`_)
   * - ``test_scheduler.py``, ``test_top_dispatch.py``,
       ``test_top_circuit.py``, ``make lint``, ``make elab``, every task of
       ``make formal``, the scheduler's mutant rows
     - yes, before the two-core CI run, with ``test_slab_random`` at seeds
       1 to 22
     - pass (see `Dispatch beside slab streams`_)
   * - ``make soak-engine``
     - yes, pinned to two cores
     - pass, no failure in 8,000 windows, 1,846 of them overflowed, 817 s
       (see `Random windows`_)
   * - ``make soak-engine-circuit``
     - yes, pinned to two cores
     - pass, 4,499 windows compared in 315 s, every corrected edge equal to
       the model (see `Circuit-level windows`_)
   * - ``make soak-top``
     - yes
     - fail, 8 passed, 1 expected failure and 2 failures in 49 minutes:
       the fault probe's held growth support bit changed results and was
       never retired, and the stuck-bit probe's held root-table bit 3
       changed nothing. No collision or write-stage assertion of the RAM
       wrapper fired (see `Known issues`_)
   * - ``make synth-full``
     - yes
     - pass, +157.4 ps, 642,250 cells (see `Synthesis`_)
   * - ``make synth-engine``, ``make synth-grow``, ``make synth-fuse``,
       ``make synth-peel``
     - yes
     - pass, the engine at +94.4 ps and its growth, fusion and peeling units
       at +139.9, +233.3 and +222.7 ps (see `Synthesis`_)
   * - ``make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`` for the checker, frame,
       handoff, ingest, register file, release timer, round buffer and
       weight table
     - yes
     - every unit routed with no DRC violation and positive slack at both
       corners (see `Layout`_)
   * - ``make pnr-peel SBQ_DMAX=11 SBQ_ENGINES=4``
     - yes
     - fail, setup -11.6 ps at WC (25,147 cells, 3,789 hold buffers), on a
       path from the input port ``clear_i`` through 14 hold buffers into a
       state-bank read address at a macro
   * - ``make pnr-scheduler SBQ_DMAX=5 SBQ_ENGINES=2``
     - yes
     - fail, setup -199.7 ps at WC (32,921 cells), on the path from the
       window table through the qualify stage and the pick's preemption
       choice to the port ``abort_o``
   * - ``make pnr-engine SBQ_DMAX=5 SBQ_ENGINES=2``
     - yes, stopped by the machine's memory in detailed routing at 21.4 GB
     - no layout
   * - ``make pnr-grow SBQ_DMAX=11 SBQ_ENGINES=4``
     - yes, stopped by the machine's memory in detailed routing at 20.6 GB
     - no layout
   * - ``make gls``
     - yes
     - pass, 3 records at exactly ``L`` and equal to the model (see
       `Gate-level run`_)
   * - ``test_engine.py``, ``test_engine_circuit.py``,
       ``test_engine_smoke.py``, ``test_engine_meet.py``,
       ``test_engine_backstop.py``, ``test_fuse.py``, ``test_peel.py`` and
       ``test_top_circuit.py``, as ``make test`` runs them
     - yes, pinned to two cores, before the two-core CI run
     - pass: the engine, fusion and peeling benches 46 passed and 12
       skipped (the long runs outside CI), ``test_top_circuit.py`` 20
       passed and 3 skipped (its long cases)
   * - ``make formal`` tasks ``fuse_parity:bmc`` and ``fuse_parity:bmc_pair``
     - yes
     - pass, to depths 15 and 13
   * - ``make pnr-fuse SBQ_DMAX=11 SBQ_ENGINES=4``, the rest of ``make
       synth``, ``make sanity``, ``make sanity-circuit-rtl``, ``make
       engine-search``, ``make top-sweep``, ``make top-long``, ``make
       formal-deep``
     - no
     -

The runs on the RTL before the write stage are listed below.

.. list-table:: Runs on the RTL before the write stage
   :header-rows: 1
   :widths: 30 30 40

   * - Make target
     - Run
     - Outcome
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, on eight cores with
       nothing beside it
     - pass, 1,793 s (see `CI time`_)
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, pinned to two cores
     - pass, 4,189 s (see `CI time`_)
   * - ``make sanity-circuit-rtl SANITY_PERIODS=4000 SANITY_WORKERS=3``
     - yes
     - pass, 17 logical failures at d = 5 and 12 at d = 7 over 4,000
       commit periods, every record equal to the model
   * - ``make pnr-<unit>``: the engine's control, correction and load
       units (``SBQ_DMAX=11 SBQ_ENGINES=4``), and the weight table, register
       file, frame, release timer, handoff, ingest, round buffer and checker
       (``SBQ_DMAX=5 SBQ_ENGINES=2``)
     - yes, before the reset of the RAM wrapper's buffer flag
     - every unit routed with no DRC violation and positive slack at both
       corners, but the checker, which failed on hold in clock tree
       synthesis
   * - ``make synth-full``, ``make synth-weight_table SBQ_DMAX=5
       SBQ_ENGINES=2``, ``make gls``
     - yes
     - ``make synth-full`` fails at -254.3 ps, ``make synth-weight_table``
       +340.5 ps (see `Synthesis`_), ``make gls`` passes (see `Gate-level
       run`_)
   * - ``make pnr`` of the ``D_MAX`` 5 engine and scheduler and of the
       growth, fusion and peeling units, the rest of ``make synth``, ``make
       sanity``, ``make engine-search``, ``make top-sweep``, ``make
       top-long``, ``make soak-engine``, ``make soak-top``, ``make
       formal-deep``
     - no
     -

The runs on the RTL before the review fixes are listed below, with runs on
an earlier RTL where a row names it.

.. list-table:: Runs on the RTL before the review fixes
   :header-rows: 1
   :widths: 30 30 40

   * - Make target
     - Run
     - Outcome
   * - ``make ci`` (``.ci/run``)
     - on a clean clone with an empty home folder, on eight cores with the
       layouts stopped
     - 3,171 s, fail on one formal task since fixed (see `CI time`_)
   * - ``make ci`` (``.ci/run``)
     - on the RTL before circuit mode, on a clean clone with an empty home
       folder, pinned to two cores, before the last fix
     - 5,131 s, fail on one item since fixed (see `CI time`_)
   * - ``make ci`` (``.ci/run``)
     - on the RTL before circuit mode, on a clean clone with an empty home
       folder, on eight cores with nothing beside it
     - 3,466 s, fail on two formal time-outs since given more time (see
       `CI time`_)
   * - ``make sanity``
     - on the RTL before circuit mode, before the fix of R46 and the lint
       waiver of the engine
     - d = 7 lower than d = 5 (see `Decoding sanity`_)
   * - ``make engine-search``
     - on the RTL before circuit mode
     - no window past its step count, no backstop (see `Dense windows`_)
   * - ``make sanity-circuit-rtl``
     - yes
     - fail, 0 logical failures at d = 5 and 2 at d = 7 over 400 commit
       periods, every record equal to the model (see `Decoding sanity`_)
   * - ``make sanity-circuit``
     - yes, the model alone
     - d = 7 lower than d = 5 at 0.4 % per edge over 4,000 commit periods
       (see the decoding engine reference, section *Decoding sanity in
       circuit mode*)
   * - ``make formal``
     - yes, in the two-core CI run
     - every task ends as its file expects
   * - ``make formal-deep``
     - ``control`` bmc and cover only, on the RTL before circuit mode
     - pass
   * - ``make pnr-engine-units`` (default engine unit by unit)
     - yes
     - every unit routed with no DRC violation and positive slack at both
       corners (see `Layout`_)
   * - ``make pnr-frame SBQ_DMAX=5 SBQ_ENGINES=2``
     - yes
     - pass, 2,714 cells, setup +955.5 ps and hold +36.7 ps at worst, as
       on release 1.0 RTL
   * - ``make pnr-engine`` (default engine whole)
     - yes, on release 1.0 RTL with the RAM wrapper of circuit mode
     - global routing with no overflow, detailed routing stopped by memory
       (see `Layout`_)
   * - ``make synth-top SBQ_DMAX=3 SBQ_ENGINES=2``
     - yes, on release 1.0 RTL with the RAM wrapper of circuit mode
     - 119,324 cells, +363.5 ps, worst path between two units +730.8 ps
   * - ``make synth-engine-d5``
     - on the RTL before circuit mode
     - 36,138 cells, 21 macros, +257.9 ps
   * - ``make synth`` (full), ``make pnr`` of the ``D_MAX`` 5 units but
       the frame,
       ``make gls``, ``make top-sweep``, ``make top-long``,
       ``make soak-engine``, ``make soak-top``, the rest of
       ``make formal-deep``
     - no
     -
   * - ``.ci/run`` pinned to two cores
     - started twice, stopped
     - not taken (see `CI time`_)

Release timing and model agreement
==================================

Release timing and model agreement are measured by ``make test`` and
``make coverage`` in every top-level test (``dv/tests/test_top*.py``). The
figures below come from the CI run described under `CI time`_.

Every record and strobe is checked against ``T_close + L`` with zero cycles of
deviation. A record is due in its release cycle, or in the cycle after the
last beat of the record ahead of it when the sink's stalls held that record
past its own release cycle. A record presented in any other cycle fails the test. Every
record of a non-overflow window is checked against the model. Each of those
tests passes on release 1.0 RTL or is an expected failure listed as a known
issue.

Dispatch beside slab streams
----------------------------

The cases of ``test_top_dispatch.py`` run on the default build, and
``test_both_graphs_in_flight`` also at ``D_MAX`` 5. Each case checks every
record against the model at exactly ``T_close + L``. The cases are listed
below.

.. list-table:: Dispatch cases at the top
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Stimulus and check
     - Outcome on the current RTL
   * - ``test_stream_other_basis``
     - design review C7 at d = 11: A_2 Z, whose port is free, is dispatched
       within its allowance while the slab stream of B_0 X holds the X port
     - pass
   * - ``test_both_bases_side_by_side``
     - both A_0 windows of a dense d = 11 experiment close on one beat and
       are dispatched a pick and an issue apart, with their slab streams side
       by side
     - pass
   * - ``test_dense_circuit_pool``
     - a dense circuit-level experiment on four engines with no window
       released not decoded and none waiting behind the other basis's port
     - pass
   * - ``test_both_graphs_in_flight``
     - three experiments back to back, phenomenological, circuit-level and
       phenomenological, with windows of both graphs in the engines at once
     - pass
   * - ``test_phen_behind_slab_hold``
     - a phenomenological d = 3 A_0 X closes while the slab stream of a
       circuit-level d = 11 F X runs, with its room to its latest
       dispatch cycle swept, against the same pair with a phenomenological
       lead
     - pass

In ``test_phen_behind_slab_hold`` the lead experiment is one round and its
closing packet, so both its F windows are ready at the close and take one
engine each, and the target experiment has C = U = 1 and
``L = 2 * BUDGET + Tail``, so that ``BUDGET`` sets the room of its A_0 windows.
The target's close reaches the scheduler 36 cycles after the lead's F X is
dispatched and 39 cycles before the X slab stream ends. The case requires a
decode wherever the margin from the close at the scheduler to the latest
dispatch cycle is at least 26 cycles (the bench's allowance of 8 cycles for
qualifying a window, a pick and ``PickLatency``), and checks the taken cycle
of A_0 X on the engines' ports against the same 26 cycles. On the current
RTL at seed 1025, behind the stream and behind a phenomenological lead
alike, both target A_0 windows are decoded at every margin of the sweep (28,
36, 44, 56 and 132 cycles), and A_0 X is dispatched 17 cycles after its
close, beside the running slab stream. On the scheduler before the slab hold
was limited to circuit-level windows, A_0 X was released not decoded behind
the stream at margins of 28, 36 and 44 cycles, and A_0 Z at every margin.
The bench's port monitor takes a port as free when neither its defect stream
nor its slab stream runs. The case runs in about 9 s.

The scheduler bench (``test_scheduler.py``, ``D_MAX`` 5, four engines) runs
the two dispatch cases below beside its directed slab cases.

.. list-table:: Dispatch cases on the scheduler bench
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Stimulus and check
     - Outcome on the current RTL
   * - ``test_slab_random``
     - 500 random cases per seed, each of two or three experiments of both
       graphs back to back at d = 3 and 5, with random engine times, verdict
       delays, ``BUDGET`` margins and round periods, and every engine
       disabled up to four times and brought back near the latest dispatch
       cycle of a ready window, most often one picked right behind a
       circuit-level window of its basis
     - pass at seed 2, the seed of CI; at seeds 1 to 22 on the RTL before
       the input flops
   * - ``test_slab_dropped_issue``
     - B_0 and F_1 of both bases of a circuit-level d = 5 experiment become
       ready together, every engine is disabled at a sweep of cuts after
       that and comes back 20 cycles before the latest dispatch cycle of
       B_0 X, which must be dispatched first and decoded
     - pass

Every case of ``test_slab_random`` starts from a core reset with seeds of its
own, so ``SBQ_SLAB_SEED`` (2 in CI) and ``SBQ_SLAB_CASE`` run one case alone.
A window whose need fits its ``BUDGET`` must be decoded when its room to its
latest dispatch cycle is at least its allowance. The room counts from the
cycle in which the window can be picked: 14 cycles after its dependencies are
met (8 to qualify it and a pick in flight), or the cycle after the scheduler
saw an idle engine that no other window's pick had taken, or, after a
withdrawn copy, the cycle after that copy's engine was idle again. The
allowance is ``PickLatency``, plus 8 cycles for each window picked ahead of
it and for each window that became ready while it waited. A circuit-level
window's latest dispatch cycle holds ``SlabWait`` and a phenomenological
one's holds no slab wait, so a phenomenological window whose wait overlaps a
hold of its port must also be dispatched within its allowance plus 4 cycles
of scrub. A window ``WaitMargin`` or more from its latest dispatch cycle
that saw fewer than two engines idle and one scrubbing is judged from the
end of a pick started in the cycle after the last such sample, because that
pick ends without a dispatch. A window that ran twice, or that met an abort
of an engine that may still own a stream, is not judged. The stated limit of ``SlabWait`` is kept
out by detection: a circuit-level window is not judged when another
circuit-level window of its basis was passed over no more than 14 cycles
after it and dispatched while it waited. Slab streams of one basis must not
overlap, and every launch, dispatch, final and ring release is checked as in
the other cases of the bench.

A seed holds about 8,100 windows. On the RTL before the input flops it
judges 2,879 to 3,170 of them (3,010 on average over seeds 1 to 22), about
410 within 8 cycles of their allowance and 300 passed over by a hold, and
leaves out about 90 for the stated limit and 250 for aborts and second runs.
A seed takes 27 s to 35 s on a shared machine. The results are given below.

.. list-table:: Results of test_slab_random
   :header-rows: 1
   :widths: 25 25 50

   * - RTL
     - Seeds failing
     - Failures
   * - before the last two scheduler changes of C12
     - every seed run (1 to 8)
     - phenomenological windows held behind slab streams of their port (C12
       (b)): 83 dispatched up to 83 cycles after they could be picked, and
       6 released not decoded with 12 to 23 cycles of room (seed 7 case 20:
       A_1 Z of a phenomenological d = 5 experiment, 12 cycles of room,
       behind the Z stream of a circuit-level F_0). No failure of C12 (c) was
       seen.
   * - before design review C14 and C15, with the bench before C16
     - 2, 3, 4, 9, 11, 14, 15, 16, 17, 20 and 21 of 1 to 22
     - circuit-level windows released not decoded with 12 to 24 cycles of
       room after every engine was disabled while they were ready (seed 2
       case 106: B_0 X of a d = 3 experiment, 16 cycles of room, B_0 Z of the
       same deadline dispatched in its place), one phenomenological window
       dispatched 29 cycles after it could be picked against 24 (seed 3 case
       115), and the scheduler's assertion ``a_pick_latency`` (seed 21 case
       350, which fires on the RTL before the C12 changes too)
   * - before the input flops
     - none of 1 to 22
     - none

The first class is reduced to ``test_slab_dropped_issue``: on the RTL before
the fix of C14, B_0 X is released not decoded, and a window with a later
deadline or of the other basis dispatched first, at cuts 8 to 14. On the RTL
before the C12 changes and on the current RTL it is dispatched first and
decoded at every cut. The case takes about 1 s. The second class is design
review C15, and the third is C16, a bench allowance that left out the pick
in flight of a window waiting for scrubbing engines.

Withdrawals and deadline aborts
-------------------------------

The cases of ``test_top_withdraw.py`` withdraw extra copies of running
windows for windows that find no idle engine, and abort copies at their
deadline, on the ``D_MAX`` 5 build and the default build. A monitor reads
the dispatch, abort, result and slab ports of every engine, and the
following is checked in every case:

- Every copy gives exactly one result pulse, which carries the aborted bit
  exactly when an abort reached the engine before the cycle of the pulse,
  and an aborted result comes within ``AbortCycles`` of its abort.
- Every copy of a circuit-level window receives the whole slab stream, in
  cycles 3 to ``words + 2`` after its dispatch, whether it is withdrawn or
  not, and a phenomenological copy receives no slab beat.
- An engine takes a window only with ``idle_o`` high and after the result
  pulse of its previous copy.
- The duplicated and voted flags of each section follow the copies of its
  window that delivered without the aborted bit, its own not-decoded flag
  is set exactly when none did, and its limit is the one its copies ran
  with.
- A copy withdrawn before its window's deadline had another copy of that
  window running 4 cycles before the abort reached it, because the
  specification leaves open how many cycles before that the scheduler
  chooses the copy.
- A copy still running at its window's deadline is aborted in the deadline
  cycle itself, so that its aborted result comes within the ``AbortCycles``
  that the record assembly bound counts from the deadline.
- The window, duplicated and voted counters equal the sections, and every
  record equals the model at exactly ``T_close + L``.

The meet cases start every trial from a core reset, so that a trial runs
like the one before it until its stimulus differs. The closing beat that
makes the withdrawing window ready is moved, up to three trials, until the
abort reaches its offset. Offsets count from the cycle of the natural result
pulse, taken from a copy of the same window that was not withdrawn. The cases
are listed below.

.. list-table:: Withdrawal and deadline cases at the top
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Stimulus
     - Outcome on the current RTL
   * - ``test_withdraw_meets_result`` (``D_MAX`` 5)
     - a d = 5 experiment whose A_0 windows run on two copies each, then d = 3
       experiments of a round 0 and a closing packet, whose F windows find
       every engine busy. The withdrawal from A_0 Z is swept from -3 to +1,
       and on an F window of three copies the second of two withdrawals at
       -2 to 0 and the first at -1 and 0
     - pass. An abort at -1 wins and one at 0 is ignored, so the sections
       show one, two and three usable copies as the offsets give. At +1
       nothing is withdrawn.
   * - ``test_withdraw_near_deadline`` (``D_MAX`` 5)
     - every copy of the A_0 windows of the d = 5 experiment hangs until
       aborted and answers ``AbortCycles`` later. The F windows of the d = 3
       experiment withdraw a copy of A_0 Z from 6 cycles before to 1 after
       the deadline abort of the other copies
     - pass. Withdrawals land at -6, -2 and -1, and from the deadline on
       nothing is withdrawn. Both A_0 windows are released not decoded,
       and the F windows that take their masks are decoded.
   * - ``test_deadline_abort_copies`` (``D_MAX`` 5)
     - one copy of B_0 X, both copies of B_0 Z and every copy of the F
       windows of a second experiment hang until the deadline abort and
       answer ``AbortCycles`` later
     - pass. B_0 X is decoded from its other copy without the duplicated
       flag, and the others are released not decoded.
   * - ``test_withdraw_slab_stream`` (default build)
     - the A_0 windows of a phenomenological d = 3 experiment withdraw a
       copy of each F window of a circuit-level d = 11 experiment, 12, 60,
       74 and 78 cycles after the dispatch of F Z, whose slab beats come in
       cycles 3 to 74 and whose result comes in cycle 81
     - pass. The withdrawn engines take the target's windows after the
       stream ends.
   * - ``test_withdraw_many_d11`` (default build)
     - sixteen epochs at d = 11 with ``BUDGET`` 1,500 and ``L`` 3,240, each
       closing round held until the B windows made ready since the last
       close are launched, then sent after a random delay of up to 40 cycles
     - pass, 12 withdrawals, the nearest 3 cycles before a result

A copy of the RTL whose top registers the abort on its way to the engines,
with the scheduler and the checker unchanged, fails the three cases of the
``D_MAX`` 5 build. A copy withdrawn in the cycle before its result pulse
then delivers a usable result that the checker leaves out, so the section
lacks the duplicated flag with two usable copies, and every deadline abort
reaches its engine one cycle after the deadline. The two cases of the
default build pass on that copy, because none of their withdrawals meets a
result pulse and none of their copies runs to its deadline.

Limits of the checks
--------------------

A reading of the top-level tests against the interface specification found
the limits below.

- The release time of a record is taken from the beats that the bench saw
  accepted. A hold of ``s_axis_syn_tready`` that no rule allows is therefore
  caught only by the hold monitor of ``test_top_release.py``, which the tests
  of ``test_top_spec.py`` also run. That monitor counts header holds without
  judging them, because the specification gives no bound for the unpacking of
  a round, which holds the next header.
- The work limit of a section is checked against ``BUDGET`` only in the tests
  that set the full-limit check, and against its deadline only in
  ``test_top_spec.py::test_limit_rule``.
- The shared counter check bounds the copy counters by the sections' flags.
  Only the tests of ``test_top_spec.py`` and ``test_top_withdraw.py``
  require them equal.
- The stuck-node tests read ``LAST_ERR`` without checking it. Its contents are
  checked per stage in ``test_top_spec.py::test_last_err_stages`` on faults at
  the engine result ports. The interface specification does not say which
  copy ``LAST_ERR`` names as the first compared copy. In every load seen by
  that test it is the lower engine of the pair, and the test checks the set of
  engines only.

Decoding sanity
===============

Decoding sanity is measured by ``make sanity`` on the ``D_MAX`` 7 build at
scaled rates, with 1 % data and measurement noise and 100 trials of four
commit periods per distance (400 periods). The run took 765 s. The bench seed
is 1100, and the experiment of trial n at distance d has seed
1100 + 1000 d + n. Every record agreed with the model, and 8 sections at d = 5
and none at d = 7 overflowed. The logical failures are given below.

.. list-table:: Logical failures at 1 % noise
   :header-rows: 1

   * - d
     - Periods
     - Logical failures
     - Rate per trial
   * - 5
     - 400
     - 5
     - 0.05
   * - 7
     - 400
     - 1
     - 0.01

The figures rest on 100 trials per distance. A model-only estimate over 1,000
trials gives 65 failures at d = 5 against 23 at d = 7, so another seed could,
with a chance of a few per cent, fail to show d = 7 lower.

Decoding sanity in circuit mode is measured by ``make sanity-circuit-rtl`` on
the same build, with the run described in the decoding engine reference,
section *Decoding sanity in circuit mode*. Every edge of the basis's
circuit-level graph is faulted independently at 0.4 %, bank 0 holds weight 2
in every field for both bases and is loaded over APB before the first
experiment, and C = U = d at the scaled ``BUDGET``. Trials are four commit
periods each, with the seed rule of the phenomenological run. The target is
a logical failure rate at d = 7 below the rate at d = 5, with every record
equal to the model.

On the RTL before the write stage, ``make sanity-circuit-rtl SANITY_PERIODS=4000
SANITY_WORKERS=3`` ran 1,000 trials per distance (4,000 periods) in three
simulations, in 100 minutes with 131 minutes of processor time beside other
runs. Its tree lacked only the ``a_pick_latency`` assertion of that
landing. Every record agreed with the model, and the model's own records give
the same failure counts. The target is met. On the RTL before the review
fixes, the 400-period run (100 trials per distance, one simulation, 1,426 s)
gave no failure at d = 5 and 2 at d = 7, so its target was missed. At this
rate the model expects about three failures at d = 5 and one at d = 7 in 400
periods, so a 400-period run shows the target with a chance of about 78 %.

.. list-table:: Logical failures in circuit mode at 0.4 % per edge
   :header-rows: 1

   * - RTL
     - d
     - Periods
     - Logical failures
     - Overflow sections
     - Cycles
   * - before the write stage
     - 5
     - 4,000
     - 17
     - 619
     - 9,846,843
   * - before the write stage
     - 7
     - 4,000
     - 12
     - 663
     - 18,252,836
   * - before the review fixes
     - 5
     - 400
     - 0
     - 63
     - 986,281
   * - before the review fixes
     - 7
     - 400
     - 2
     - 52
     - 1,828,280

The failing experiment seeds of the 4,000-period run are 6356, 6369, 6386,
6391, 6507, 6560, 6624, 6750, 6789, 6800, 6813, 6904, 6943, 6948, 6953, 6965
and 7019 at d = 5, and 8154, 8157, 8263, 8393, 8618, 8681, 8747, 8796, 8856,
8928, 8957 and 9036 at d = 7. The model alone with a work limit of 65,535
gives 30 failures at d = 5 and 10 at d = 7 in 1,000 trials at this rate
(decoding engine reference), while the RTL runs at the scaled ``BUDGET``,
where the overflow sections above end their windows early. No seed was
chosen by its result.

Both targets take ``SANITY_WORKERS`` (1 by default), the number of
simulations of the one build that share the trials. Each simulation runs a
contiguous range of trials, every trial keeps its seed and basis, and the
range summaries are merged into the one summary file with the failing
experiment seeds of each distance, so the result does not depend on the
number of simulations. The comparison of the distances is made on the merged
summary. The split was checked by short runs with 1 and with 4 simulations,
whose figures are given below.

.. list-table:: Decoding sanity runs with 1 and 4 simulations
   :header-rows: 1

   * - Run
     - Periods per distance
     - Failing seeds, d = 5
     - Failing seeds, d = 7
     - Overflow sections, d = 5 and 7
   * - ``make sanity``
     - 100
     - 6124 in both runs
     - 8114 in both runs
     - 0 and 3 in both runs
   * - ``make sanity-circuit-rtl``
     - 40
     - none in both runs
     - none in both runs
     - 11 and 8 in both runs

Duplicate checker
=================

Stuck nodes
-----------

The stuck-node tests hold a node inside one engine of the default build at
d = 11 and 0.1 % noise. They were measured by ``make soak-top``, whose
``test_top_stuck.py::test_top_stuck_default`` is also the default build's part
of ``make test``. The outcomes are listed below.

.. list-table:: Stuck-node tests at d = 11, four engines
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - Node held
     - Outcome
   * - ``test_top_stuck.py::test_stuck_fuse``
     - fusion root-table read bit of engine 3 at 1 (changes only the fusion
       checksum)
     - retired 6 windows after the fault
   * - ``test_top_stuck.py::test_stuck_peel``
     - peeling state read bit of engine 2 at 1
     - retired 9 windows after the fault
   * - ``test_top_stuck.py::test_stuck_grow``
     - growth support read bit of engine 1 at 1
     - not retired within 34 windows after the fault (expected failure)

No healthy engine was retired and every record left on time in each run.
``test_top_stuck.py::test_duplicated_share`` found 44 of 44 windows run on two
or more copies, and the three tests above ran 31 of 36, 19 of 28 and 20 of 28
windows on two or more copies.

The growth and peeling rows were taken again after the supports moved into
the owner-word banks and the peel state into four banks, with
``python3 -m pytest -n 2`` on the three items of
``test_top_stuck_default``. The held growth bit (support bit 2 of the DL slot
in owner-word bank 0, ``test_stuck_grow``, and bit 0 of that slot held at 0,
``test_stuck_grow_rare``) changes 1 of the 17 windows that engine 1 shares with
another copy, so no second partner mismatches it and nothing is retired. The
held peel bit (degree bit 0 in bank 0) retires engine 2 nine windows after
the fault. On the earlier banks the growth bit changed 2 of 12 windows and
retired engine 1 after 22. The runs with the growth node held in engine 5 of
eight (retired after 21 windows) and in engine 1 of three (not retired within
34) were made on the earlier banks and not repeated.

``test_top.py::test_stuck_engine`` holds a data-mask bit of engine 2's result
at 1 and passes in the CI run. On an RTL before release 1.0 it retired engine
2 six windows after the fault. That figure was not taken on release 1.0 RTL.
``test_top_stuck.py::test_top_backstop_dmax5`` meets the cycle backstop with a
link-table bit of engine 1 held at 1 and checks that the copy is lost.

Fault probe
-----------

The fault probe (``make soak-top``, ``test_top_stuck.py::test_fault_probe``)
holds one node of engine 1 of four from epoch 2 of a d = 11 experiment at
0.1 % noise and runs 34 windows after the fault. The nodes of the growth,
fusion and peeling units run on seeds 1001, 2001 and 3001, and every
link-table and peel-state bit that stops the engine bench runs on seed 1001.
The table gives the windows to retirement per seed. An nc means that no
compared value changed in the run, and never means that a compared value
changed but the engine was not retired within the 34 windows. Runs marked *
are those in which an assertion of the faulted engine fired and the run
continued with Verilator's error limit raised. Every assertion stays on, and
one outside engine 1 fails the run. This is done because Verilator 5.052
ignores the scope of ``$assertoff``.

.. list-table:: Fault probe, windows to retirement
   :header-rows: 1
   :widths: 40 10 20 15 15

   * - Node of engine 1
     - Held
     - 1001
     - 2001
     - 3001
   * - space support bank 0, bit 2
     - 1
     - 22
     - 6
     - 18
   * - space support bank 0, bit 0
     - 0
     - 22
     - 6
     - 18
   * - space support bank 1, bit 1
     - 1
     - 22
     - 6
     - 18
   * - time support bank 2, bit 0
     - 0
     - 19
     - 6
     - 18
   * - time support bank 3, bit 1
     - 1
     - 23
     - 7
     - 14
   * - visited bank 0, bit 0
     - 0
     - 22*
     - 8*
     - never*
   * - visited bank 2, bit 0
     - 0
     - 22*
     - 13*
     - never*
   * - visited bank 1, bit 0
     - 1
     - nc
     - nc
     - nc
   * - frontier list 0, bit 0
     - 1
     - nc
     - nc
     - nc
   * - frontier list 1, bit 4
     - 0
     - nc
     - nc
     - nc
   * - frontier list 0, bit 17
     - 0
     - 7*
     - 7
     - 7*
   * - fusion root table, bit 3
     - 1
     - 5
     - 6
     - 6
   * - peeling state, bit 4
     - 1
     - 27
     - 6
     - 26
   * - link table, 23 bit and value pairs
     - 0, 1
     - nc on all*
     - not run
     - not run
   * - peeling state, 19 bit and value pairs
     - 0, 1
     - 5 to 22 on 8, nc on 7, never on 4*
     - not run
     - not run

The probe took 89 runs, 8 of them stopped by an assertion of the faulted
engine and run again with the error limit raised. In every run no healthy
engine was retired, no record was lost, every record left at exactly ``L``,
and the pool never hung. The probe fails its own check, because some runs are
retired after more than 20 windows or never.

For every such run the probe writes to ``build/stuck_probe.md`` the windows in
which engine 1's compared value differed, with the partner (E0 to E3) of each.
They are given below.

.. list-table:: Fault probe, windows in which engine 1 differed
   :header-rows: 1
   :widths: 30 10 12 18 30

   * - Node of engine 1
     - Held
     - Seed
     - Windows to retirement
     - Differing windows
   * - space support bank 0 bit 2, bank 0 bit 0, bank 1 bit 1
     - 1, 0, 1
     - 1001
     - 22
     - 10 with E2, 22 with E0
   * - time support bank 3, bit 1
     - 1
     - 1001
     - 23
     - 10 with E2, 23 with E0
   * - visited bank 0 and bank 2, bit 0
     - 0
     - 1001, 3001
     - 22, never
     - 10 with E2 and 22 with E0, or 18 with E2
   * - peeling state, bit 4
     - 1
     - 1001, 3001
     - 27, 26
     - 5 with E0 and 27 with E2, or 14 with E0 and 26 with E2
   * - peeling state, bit 4 and bit 8
     - 0 and 1
     - 1001
     - 22
     - 10 with E2 and 22 with E0, or 5 with E0 and 22 with E3
   * - peeling state, bits 1, 2, 6 and 8
     - 0
     - 1001
     - never
     - one window, 27 or 10 with E2

Every run over 20 windows changes two windows of the faulted engine at most,
and the runs that are never retired change one, so no rule that needs two
windows retires them.

With frontier list bit 17 held at 0, the checker used the faulted engine's
copy on a mismatch, so its overflow flag went into a flagged section. The copy
choice of the interface specification allows this and the probe accepts it,
but the tolerance of ``test_top.py`` would not. Many read-data bits of the
engine's link and peel-state RAMs, held at a fixed value, stop the simulation
on an engine assertion, so retirement for those nodes is tested only in the
fault probe.

Engine-count sweep
------------------

The engine-count sweep was measured by ``make top-sweep`` on the ``D_MAX`` 5
builds at d = 5 and 0.5 % noise, over 20 windows with one engine retired by
software in mid-run. It took 1,218 s on two workers beside layout and CI runs.
Every test of the sweep passed except the pairing test at three engines
(``test_top_sweep.py::test_pairing_epochs``), an expected failure, for 7
passed and 2 expected failures. With exactly three enabled engines every
engine meets two different partners within three epochs, not two as finding
R8 of the design review asks. The copies per window are given below. A window
run on three copies counts in both columns.

.. list-table:: Copies per engine count, 20 windows
   :header-rows: 1

   * - Engines
     - Duplicated windows
     - Voted windows
   * - 5
     - 20
     - 6
   * - 6
     - 20
     - 14
   * - 7
     - 20
     - 19
   * - 8
     - 20
     - 19

The voted-flag test of the eight-engine build, with no retirement, voted all
20 windows. The engine-count builds 5 to 8 run at ``D_MAX`` 5. At ``D_MAX`` 11
only the three- and eight-engine builds run, in the stuck growth node tests of
``make soak-top``, and the other engine counts are linted only.

Engine
======

Random windows
--------------

``make soak-engine`` ran 2,000 random windows at each ``D_MAX`` of 3, 5, 11
and 17 on the RTL before the input flops, in runs of 250 windows on seeds 101 to 108 at
each ``D_MAX``, with stream bubbles, dispatch delays, aborts, core resets and
noise up to overflow. It took 817 s on two workers pinned to two cores. Every
window was checked per corrected edge against the model, with no failure.
The RAM wrapper's assertions, the storage-word collision and write-buffer
checks of every macro-shaped instance included, are compiled into each
engine build (``--assert``, without ``SYNTHESIS``), and none fired. The
figures per ``D_MAX`` are given in the table below. Aborted windows and
windows cut by a core reset are not counted among the windows.

.. list-table:: Random engine windows on the RTL before the input flops
   :header-rows: 1
   :widths: 16 16 16 16 16 20

   * - ``D_MAX``
     - Windows
     - Overflowed
     - Aborted
     - Core resets
     - Failures
   * - 3
     - 2,000
     - 258
     - 38
     - 10
     - 0
   * - 5
     - 2,000
     - 308
     - 37
     - 5
     - 0
   * - 11
     - 2,000
     - 545
     - 60
     - 17
     - 0
   * - 17
     - 2,000
     - 735
     - 52
     - 16
     - 0
   * - all
     - 8,000
     - 1,846
     - 187
     - 48
     - 0

On release 1.0 RTL the same run took 1,066 s, and 1,620 of its 8,000
windows overflowed, with no failure. An independent review of the engine
ran 15,500 windows at ``D_MAX`` 3, 5 and 11 on other seeds with no failure,
on an RTL before release 1.0.

Dense windows
-------------

``make engine-search`` ran on the RTL with the step rule of the decoding
engine reference. The model decoded 10,200 windows, 3,400 at each ``D_MAX``
of 5, 11 and 17, with random window kinds and sizes, random weights and noise
from moderate up to overflow (seed 1). It picked the 200 windows with the
deepest finds and the most fusions per pass and ran them on the engine bench,
where the engine asserts in every cycle that the cycles used never pass the
step count. No window met the cycle backstop, no assertion fired, and every
window matched the model per corrected edge. The figures follow.

.. list-table:: Dense-window search
   :header-rows: 1

   * - ``D_MAX``
     - Deepest find (links)
     - Most fusions in one pass
     - Overflow at ``BUDGET`` (model)
     - Windows on the bench
     - Least margin, steps less cycles
   * - 5
     - 4
     - 211
     - 668
     - 66
     - 1,131
   * - 11
     - 5
     - 2,360
     - 1,970
     - 66
     - 6,329
   * - 17
     - 6
     - 3,945
     - 2,594
     - 68
     - 28,033

The ten windows with the most cycles per step (0.476 at most) are kept as the
CI cases ``engine_search_5_*.json`` and ``engine_search_11_*.json`` of
``test_engine.py::test_engine_case``, beside the three deep cases that
overran the old pass charge and pass on the step rule.
``test_top_dense.py`` runs two dense d = 11 experiments (seeds 37 and 29 at
1.5 %, a find of three links, about 200 fusions in one pass) through four
engines at the real round period. Every record left at exactly ``L`` and
equal to the model, with no backstop and no engine retired.

A growth pass stopped while its vertex is an answered lookup, a case of the
growth signature's stop word, was reached once in a sweep of about 6,000 stop
positions at ``D_MAX`` 3, 5 and 11 (``test_engine.py::test_stop_sweep`` with
``SBQ_SWEEP_WINDOWS`` set, outside CI). It matched the model and is kept as
the case ``engine_stop_answered_d5.json``, which CI runs.

Step rates
----------

The step rates are measured by ``make test`` in
``dv/tests/test_engine_smoke.py::test_step_costs`` on the ``D_MAX`` 17 build,
on the RTL with the step rule. The figures below were printed by
``python3 -m pytest -rA -s "dv/tests/test_engine_smoke.py::test_engine_smoke[17-test_step_costs]"``.
The targets are one frontier vertex, one fusion and one peeled edge per two
cycles or better. The frontier figure counts the visits whose lookups
followed no link, and the figure in parentheses includes the stalls of
lookups that follow links, which ``CostLink`` pays for. The peeling unit
first walks its tree-edge list to find the leaves and then peels.

.. list-table:: Engine step rates in cycles
   :header-rows: 1

   * - d
     - Per frontier vertex
     - Per fusion
     - Per peeled edge
     - Per tree edge (leaf search and peel)
   * - 5
     - 2.00 (2.07)
     - 0.86
     - 1.45
     - 2.84
   * - 7
     - 2.00 (2.02)
     - 0.99
     - 1.27
     - 2.39
   * - 11
     - 2.00 (2.00)
     - 1.18
     - 1.19
     - 2.25
   * - 17
     - 2.00 (2.00)
     - 1.12
     - 1.15
     - 2.02

The peel meets its target at every d. The leaf search and the peel run one
after the other and together do not.

The rates in circuit mode are measured by
``dv/tests/test_engine_smoke.py::test_step_costs_circuit`` on the same build,
which ``make test`` also runs. It drives ten circuit-level windows per d
through the circuit engine bench, each with its own random slab, A, B and F
windows in turn at per-edge rates of 0.1 % to 2 %, every fourth window stopped
by its work limit. The targets are the same, and the test checks the same
charges, with one step per slab word added to the load. The figures below
were printed by ``python3 -m pytest -rA dv/tests/test_engine_smoke.py -k
step_costs``, which also ran the phenomenological case and gave again the
figures of the table above. The circuit case took 85 s. Every target and
charge is met.

.. list-table:: Engine step rates in circuit mode in cycles
   :header-rows: 1

   * - d
     - Per frontier vertex
     - Per fusion
     - Per peeled edge
     - Per tree edge (leaf search and peel)
   * - 5
     - 2.00 (2.01)
     - 1.00
     - 1.18
     - 2.09
   * - 7
     - 2.00 (2.00)
     - 1.07
     - 1.19
     - 2.22
   * - 11
     - 2.00 (2.00)
     - 1.10
     - 1.16
     - 2.19
   * - 17
     - 2.00 (2.00)
     - 1.12
     - 1.22
     - 2.08

Step charges
------------

The same test measured the pass overheads against their costs: a walk over
its visits at most 16 cycles and a pass with no fusion entry at most 19
(``CostGrowPass`` 24), a fusion tail over its entries at most 4 cycles
(``CostFusePass`` 16), and every stopped pass at least 7 cycles under its
charge. ``CostGrowPass``, ``CostFusePass`` and ``CostStop`` are derived in
the decoding engine reference from the stage counts of the pipeline, which
these measurements confirm, and not from a proof. A copy stopped by the
cycle backstop now gives its result within its limit, and a copy whose limit
was cut by its deadline is reported as a backstop
(``test_engine_backstop.py::test_backstop_within_limit`` and
``test_backstop_cut_limit``).

Circuit-level windows
---------------------

``dv/tests/test_engine_circuit.py`` runs circuit-level windows (``graph`` =
1) on the engine bench. Each window is compared with the model per corrected
edge (owner vertex, slot and committed bit), on every result field and on
the overflow, backstop and aborted bits, and its cycles from dispatch to
result must not pass its step count. A result must also come after the last
slab word. The tests are listed below.

.. list-table:: Circuit-level engine tests
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Windows
   * - ``test_circuit_worked_example``
     - the worked example of the circuit-level graph
   * - ``test_circuit_single_edges``
     - every edge of a two-layer window open at both ends faulted alone at
       d = 3 (basis X), and 40 edges at d = 5 (basis Z), 20 on the
       ``D_MAX`` 17 build
   * - ``test_circuit_random_kinds``
     - A windows, A windows at round 0, B windows, F windows after an A
       window and F windows alone, at every run-time d
   * - ``test_circuit_experiment_windows``
     - every window of generated experiments, the crossing masks of the A
       windows feeding the B and F windows
   * - ``test_circuit_overflow``
     - limits below the full step count, at least one with an even cluster
       peeled
   * - ``test_mode_change``
     - phenomenological and circuit-level windows alternating on one engine
   * - ``test_slab_latest``
     - slab beats from the first cycle in which the engine takes a defect beat
   * - ``test_circuit_abort_and_reset``
     - an abort or a core reset during the slab load, then a B window
   * - ``test_circuit_top_layer``
     - defects in the top layer of a full-size A window at ``D_MAX``
   * - ``test_circuit_stop_sweep``
     - windows at d = 3 to 7 run again at the limits that stop growth or
       fusion just before each visit or entry, 10 limits of each in CI and
       every limit under ``SBQ_LONG``
   * - ``test_circuit_dense``
     - windows at 3 % per edge and a generous limit

Defects come from independent faults of every edge of the window's graph
(``dv/model/circuit_noise.py``) at 0.1 % to 1.2 %, or with one edge class at
four times that rate. A slab holds weight 2 in every field, or random weights
of 1 to 3 or of 1 to 15 in every field that an edge of the run-time d reads,
with any value in the other fields. The class weights of the descriptor are
random, because circuit mode must not read them. Slab beats start in the
cycle after the dispatch, in the first cycle in which the engine takes a
defect beat, or at random between the two.

``make test`` runs 40 windows per random test at ``D_MAX`` 3 and 5, 60 at
``D_MAX`` 11 and 4 at ``D_MAX`` 17, and ``make soak-engine-circuit`` runs 200,
200, 300 and 40 on another seed. ``test_engine_circuit_phen`` sends
phenomenological windows through the same bench, and
``test_circuit_stimulus_model`` decodes the stimulus of each ``D_MAX`` in the
model alone with every window invariant.

On the engine with circuit-level growth, every CI item of the file passed on
two workers in 112 s. The circuit-level items took 8, 15, 84 and 78 s at
``D_MAX`` 3, 5, 11 and 17, beside other runs on the machine. The long variant
passed with 3,007 windows (seed 2, before the stop sweep was added). Under
``SBQ_LONG`` seed 3 passed with 1,405, 1,552, 1,699 and 643 windows at
``D_MAX`` 3, 5, 11 and 17, and seeds 4 and 5 with 1,639 and 1,464 at ``D_MAX``
11, stop-sweep runs included. Every window matched the model. On a copy of the
bench that swaps two weight fields in every slab beat (AD with BD, UL with UR,
or TD with HD) while the model keeps the true slab, 24, 16 and 23 of the 40
windows of ``test_circuit_random_kinds`` at ``D_MAX`` 5 disagreed with the
model.

On the RTL before the input flops ``make soak-engine-circuit`` (seed 2, every stop-sweep
limit) passed in 315 s on two workers pinned to two cores, with the RAM
wrapper's assertions compiled in as in `Random windows`_ and none fired.
All 11 tests of the file's circuit-level list passed at each ``D_MAX``, and
every window matched the model per corrected edge, within its step count.
The windows compared are given in the table below, stop-sweep runs included.

.. list-table:: Circuit-level engine soak on the RTL before the input flops
   :header-rows: 1
   :widths: 20 40 40

   * - ``D_MAX``
     - Windows of the random tests
     - Windows compared
   * - 3
     - 200
     - 920
   * - 5
     - 200
     - 1,424
   * - 11
     - 300
     - 1,578
   * - 17
     - 40
     - 577
   * - all
     - 740
     - 4,499

Formal proofs
=============

Proofs
------

Every task of ``make formal`` was last run on the scheduler that passes over
held ports, with the slab feeds in the ``control`` harness, two tasks at a
time beside simulation runs (a load of about 40 on eight cores). Its times in
the table below are processor seconds of that run. A task fails unless it
ends as its file expects, with a pass or with a reached cover marked as an
expected failure. The ``make formal-deep`` rows name the RTL they
were run on. Each proof file in ``dv/formal`` states what it contains, what it
assumes and why its depth was chosen. The proofs are listed below.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 12 26 16 10 12 14 10

   * - Proof
     - Property
     - Scope
     - Engine
     - Bound
     - Result
     - Time
   * - ``release_timing`` prove
     - every reserved record fires once, exactly in its release cycle, with
       the strobe
     - release timer
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 2)
     - pass
     - 78 s
   * - ``release_timing`` one_due
     - at most one record falls due per cycle
     - release timer
     - smtbmc bitwuzla
     - unbounded (depth 1)
     - pass
     - 9 s
   * - ``release_timing`` bmc
     - the same as prove, without the induction invariants
     - release timer
     - smtbmc yices
     - 18 cycles
     - pass
     - 33 s
   * - ``unpack_latency`` prove
     - the unpack unit is busy at most 18 cycles (18 is reached)
     - ingest unpack, ``D_MAX`` 3
     - abc pdr
     - unbounded
     - pass
     - 0 s
   * - ``epoch`` lemma
     - the distance rules of the harness, their operand swap and ingest's own
       rule agree
     - harness functions on free 32-bit values
     - smtbmc bitwuzla
     - 3 cycles (combinational)
     - pass
     - 2 s
   * - ``epoch`` prove_count
     - every closing beat that ingest accepts gives exactly one reservation,
       of the right kind, into an entry offered as free and not in use, with
       the release-entry credit equal to the entries not in use less the beats
       not yet reserved
     - ingest, scheduler and release timer, ``D_MAX`` 3, two engines
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - pass
     - 4 s
   * - ``epoch`` prove_pipe
     - the spacing query pipeline: query times against the cycle counter, the
       ``L`` that ingest used, answers that cover the table and ingest's own
       releases, every closing beat checked and recorded at ``T_close + L``
     - the same
     - smtbmc bitwuzla
     - unbounded (one step)
     - pass
     - 23 s
   * - ``epoch`` spacing_a to spacing_e
     - reservation at ``T_close + L`` into a free, unused entry with 2 or 4
       sections at d = 3, 2 to 2^31 - 1 cycles ahead, ``REL_GAP`` from every
       pending release, entries in use and ingest's own releases pairwise apart
     - the same
     - smtbmc bitwuzla
     - unbounded (one step of an induction on time over the five groups)
     - pass
     - 17, 97, 104, 77 and 169 s
   * - ``sched_order`` prove
     - no B launch before both handoff flags, no F launch before its lower flag
     - scheduler
     - smtbmc yices
     - unbounded (k-induction, depth 2)
     - pass
     - 6 s
   * - ``ram_1r1w`` fold0, fold2, read_always
     - a read returns the word as last written before its cycle, for every
       address written since the reset, and holds it while ``re_i`` is low,
       and no macro word of the storage is read and written in one cycle
     - RAM wrapper, flop branch, macro shapes 32 x 12 (fold 0), 96 x 4
       (fold 2) and 64 x 6 with ``ReadAlways`` (fold 1)
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 6)
     - pass
     - 4, 7 and 7 s (alone on one core)
   * - ``fuse_parity`` bmc
     - a root's parity and flag equal the XOR and OR of its cluster's defects
       and boundaries
     - fusion unit, four vertices
     - smtbmc bitwuzla
     - 15 cycles
     - pass
     - 28 s
   * - ``fuse_parity`` bmc_pair
     - the same
     - fusion unit, two vertices
     - smtbmc bitwuzla
     - 13 cycles
     - pass
     - 13 s
   * - ``fuse_parity`` deep
     - the same, through a path compression (cover at step 14) and a find on a
       merged pair of defects (cover at step 15)
     - fusion unit, four vertices
     - smtbmc bitwuzla
     - 16 cycles
     - pass (``make formal-deep``, on the fusion unit of an RTL before
       release 1.0)
     - 12 min, covers 36 min
   * - ``control`` path_cover, path_hang_cover
     - every assertion of ``control`` on the one trace of a constant
       phenomenological experiment of C = U = 1 with L = 608 and
       BUDGET = 184, with engines that finish in the cycle after dispatch or
       never, until ``path_reached`` fails at the release of epoch 1 after an
       A dispatch (step 21), its final result, a B dispatch (step 65), its
       final result and the release of epoch 0 (step 611)
     - scheduler, both slab feeds, checker, handoff and release timer with
       two abstract engines, d = 3
     - abc bmc3
     - 630 cycles
     - pass, with the expected failure at step 626
     - 66 s and 65 s
   * - ``control`` path_circuit_cover
     - the same assertions, with no circuit-level request on a port whose
       slab stream runs and no circuit-level issue waiting on a held port,
       on the one trace of the same
       experiment in circuit mode (weight bank 1) with L = 704 and
       BUDGET = 232 and engines that finish after their slab, until
       ``path_reached`` fails at the release of epoch 1 after a window passed
       over for a held port (step 26), a dispatch beside the other basis's
       slab stream (step 43), A and B dispatches and final results, and the
       release of epoch 0 (step 707)
     - the same
     - abc bmc3
     - 730 cycles
     - pass, with the expected failure at step 722
     - 67 s
   * - ``control`` bmc
     - each epoch reserved once at ``T_close + L``, B and F launches after
       their masks, each mask written once, each result taken once, one final
       result per launch by its deadline plus 16 cycles, 22-bit table times
       equal to the full ones
     - the same, from free inputs, L = 608, BUDGET = 184, where the first
       dispatch is reachable at step 21
     - smtbmc bitwuzla
     - 32 cycles
     - pass (``make formal-deep``, on the split scheduler, before the slab
       feeds and circuit mode were added, not run since)
     - 1,657 s
   * - ``control`` cover
     - reaches epoch 1 and a final epoch (step 8), an A dispatch and a
       dispatch to both engines (step 21) and a decoded A result (step 30)
     - the same
     - btormc
     - 32 cycles
     - every cover reached (``make formal-deep``, on the split scheduler,
       before the slab feeds and circuit mode were added, not run since)
     - 774 s

Control harness
---------------

A window is dispatched only when its work limit covers the fixed dispatch need
of 144 cycles, so the phenomenological path tasks run at ``BUDGET`` 184, where
every A window can be dispatched. A circuit-level window needs its slab load
and ``SlabWait`` on top, 30 cycles at d = 3, so the circuit-level path and
the free-start tasks run at ``BUDGET`` 232 and ``L`` = 704. The harness
contains both slab feeds as the top connects them: a port takes a request
once its round-buffer port is free, the scheduler keeps a circuit-level
request off a running slab stream, each feed reads
the bank of its window's experiment, and an engine finishes only after the
last word of its slab. From free inputs the first dispatch is reachable at
step 21 and a release only at step 611, out of reach of a bmc. The bmc from
free inputs (32 cycles) and the cover task therefore run in
``make formal-deep``, and ``make formal`` runs the three path tasks.

The path tasks follow one experiment with every input constant. On the path
the other assertions of the harness are assumptions. Because the trace is
unique, the expected failure of ``path_reached`` is found only if every one of
them holds at every step up to it. A copy of the harness with
``epoch_at_latency`` broken made the task fail. Release at exactly ``L`` and
no B window before both neighbours are therefore checked on one trace per
graph to 630 and 730 cycles, in circuit mode with slab streams in flight on
both ports. The paths have no F window, closing packet, abort of the
experiment, mismatch, overflow, retirement or withdrawal, and no experiment
of the other graph in flight.

Assumptions
-----------

The release-timing proofs form a chain, in which each proof assumes facts
that another discharges. Each assumption and what discharges it is given
below.

.. list-table:: Assumptions of the release-timing chain
   :header-rows: 1
   :widths: 45 20 35

   * - Assumption
     - Made by
     - Discharged by
   * - every reservation is in a free, unused entry, 2 to 2^31 - 1 cycles
       ahead, with 2 or 4 sections
     - ``release_timing``
     - ``epoch`` prove_count, spacing_a and spacing_b
   * - reservations are apart by ``R_MAX`` from every pending release
     - ``release_timing``
     - ``epoch`` spacing_c
   * - the facts of every spacing group in earlier cycles
     - each of ``epoch`` spacing_a to spacing_e
     - the five groups together, an induction on time
   * - the count and phase invariants, the spacing pipeline invariants and the
       distance lemma
     - ``epoch`` spacing tasks
     - ``epoch`` prove_count, prove_pipe and lemma
   * - one legal L and BUDGET per experiment
     - ``epoch``
     - not discharged. A bmc with free values per experiment reached 26
       cycles on an RTL before release 1.0.
   * - the unpack unit is busy at most 20 cycles
     - ``epoch``
     - ``unpack_latency`` prove (18)
   * - admission and closing beats ``R_MAX`` apart
     - ``control``
     - ``epoch`` prove_count and spacing_a to spacing_e
   * - handoff flags fall only at a clear
     - ``sched_order``
     - not discharged

Every window is therefore reserved once and released at exactly
``T_close + L``, unbounded, at d = 3 with two engines, under one legal ``L``
and ``BUDGET`` per experiment. That each result is taken once, each final
result and mask given once, and every launched window finished by its deadline
plus 16 cycles is asserted in the ``control`` harness, but no proof reaches a
dispatch.

What is not proved
------------------

The gaps of the proofs are listed below.

- That every launched window reaches a final result is not proved. A window
  is followed from dispatch to release only on the two traces of the path
  tasks.
- The frame is in no proof.
- The single-call ``epoch`` prove_spacing stays undecided. The split tasks
  spacing_a to spacing_e prove the same facts.
- The release timer starts only one record when two entries fall due in the
  same cycle. ``release_timing`` one_due proves this unreachable under the
  release proof's assumptions, which ``epoch`` spacing_a to spacing_c
  discharge under one legal ``L`` and ``BUDGET`` per experiment.
- The scheduler keeps window deadlines and latest dispatch cycles in 22 bits
  and rebuilds full cycle values from the cycle counter, which holds while
  every stored time lies within 2^21 cycles of the counter (``L`` is a 20-bit
  field). Simulation assertions and the ``control`` bmc (16 cycles) compare
  them with full-width copies, and no unbounded proof covers it.

Coverage
========

Coverage was measured by ``make coverage`` in the eight-core CI run
described under `CI time`_. The figures are given below.

.. list-table:: Coverage
   :header-rows: 1

   * - Measure
     - Covered
     - Excluded
   * - RTL lines
     - 4,093 of 4,142 (98.8 %)
     - 64 lines, functions that run only at elaboration
   * - RTL branches
     - 1,303 of 1,316 (99.0 %)
     - 4 branches, functions that run only at elaboration
   * - cover points of ``dv/tb/sbq_*_cover.sv``
     - 64 of 64
     - none

The exclusions and their reasons are in ``dv/coverage/exclusions.tsv``.

The cover points of the circuit-level graph are listed below. Edge classes
are sampled from every corrected edge of an engine (``sbq_engine_corr_cover``,
bound in the engine bench and in every top build), the others from the top
(``sbq_top_cover``). A diagonal is an AD, BD or HD (hook) edge, and the
closing layer is the top layer of a window whose upper boundary is closed.

.. list-table:: Circuit-level cover points
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_circuit_edge``
     - space, space_boundary, time_edge, ad, bd, hd_hook. Boundary diagonal
       owned by layer 0 and by the virtual layer, diagonal owned by the
       closing layer. Time edge owned by layer 0, the closing layer and the
       virtual layer
     - corrected edge of a circuit-level window
   * - ``cg_phen_edge``
     - space, space_boundary, time_edge. Time edge owned by layer 0, the
       closing layer and the virtual layer
     - corrected edge of a phenomenological window
   * - ``cg_bank``
     - bank 0 and bank 1 crossed with round-0 latch, slab stream start and
       release
     - latch, release and circuit-level read request taken
   * - ``cg_stream_start``
     - X and Z slab stream
     - circuit-level read request taken
   * - ``cg_streams``
     - X stream alone, Z stream alone, both at once
     - every cycle with a slab stream open
   * - ``cg_table_refusal``
     - core in reset, zero weight, half 1 without its half 0, count not zero
       and round-0 latch cycle, the last two on each bank
     - refused ``WT_DATA`` access
   * - ``cg_graph``
     - phenomenological to circuit-level, circuit-level to phenomenological
     - round 0 after an earlier round 0
   * - ``cg_modes``
     - phenomenological windows alone, circuit-level alone, both in flight
     - every cycle with an engine between dispatch and idle

These bins were measured on a subset of the coverage run (``SBQ_COVERAGE=1``
on ``test_top_circuit.py``, ``test_top_weights.py`` and
``test_engine_circuit.py`` without the long tests, the ``D_MAX`` 17 engine
build and the ``D_MAX`` 11 top build, two workers), merged and listed by
``check_coverage.py --bins``. Every bin was hit
except ``cg_modes`` both, which no test reached. In ``test_mode_changes`` no
engine was seen holding a circuit-level window while the phenomenological
experiment that follows dispatched. The round-0 latch cycle refusal on bank 1
is reached by the bank 1 case of ``test_write_round0_offsets``. The engine
bench alone reaches every edge-class bin once its ``D_MAX`` 11 build is
included. The full ``make
coverage`` run has not been repeated with these bins.

Mutants
=======

The table ``dv/mutants/mutants.tsv`` holds 36 rows, of which 34 are live. Rows
M18 and M27 stay in the table but left the run, because their lines went with
the phenomenological neighbour unit (``rtl/sbq_nbr.sv``), which no unit
instantiated once the edge geometry served both graphs. They are listed with
their reason in ``dv/mutants/gone.tsv``, and ``run_mutants.py`` reports them
without running them. Rows M08, M20 and M21 left the table earlier with their
lines, before rows were kept. Of the live rows, 19 are in control logic.

Rows M37 to M40 were drawn for the units of the circuit-level graph and
committed before any of them was run, by the command below. The ``--exact``
flag takes each unit as one file instead of a file-name prefix.

.. code-block:: text

   make mutants-draw MUTANT_DRAW_FLAGS=--exact MUTANT_COUNT=4 MUTANT_SEED=4 \
     MUTANT_UNITS='sbq_edge_geo=dv/tests/test_edge_geo.py::test_edge_geo[5],
     sbq_grow_weight=dv/tests/test_grow_weight.py::test_grow_weight[11],
     sbq_grow_eval=dv/tests/test_engine_circuit.py::test_engine_circuit[5-40],
     sbq_grow=dv/tests/test_engine_circuit.py::test_engine_circuit[5-40],
     sbq_slab_feed=dv/tests/test_slab_feed.py::test_slab_feed[11],
     sbq_engine_ctrl=dv/tests/test_engine_circuit.py::test_engine_circuit[5-40],
     sbq_engine_corr=dv/tests/test_engine_circuit.py::test_engine_circuit[5-40],
     sbq_peel=dv/tests/test_peel.py::test_peel[11],
     sbq_weight_table=dv/tests/test_weight_table.py::test_weight_table_d11,
     sbq_ingest=dv/tests/test_ingest.py::test_ingest_dmax11'

(The unit list is one argument without line breaks.) The four rows were run
by ``python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --only
M37,M38,M39,M40 --jobs 2`` in 162 s on a loaded machine. Their results are
given below.

.. list-table:: Mutant rows of the circuit-level draw
   :header-rows: 1
   :widths: 8 30 10 52

   * - Row
     - Line
     - Kind
     - Result
   * - M37
     - ``rtl/sbq_edge_geo.sv`` 62
     - control
     - killed by ``test_edge_geo.py::test_edge_geo[5]``
   * - M38
     - ``rtl/sbq_grow_weight.sv`` 243
     - control
     - killed by ``test_grow_weight.py::test_grow_weight[11]``
   * - M39
     - ``rtl/sbq_ingest.sv`` 281
     - data
     - survives ``test_ingest.py::test_ingest_dmax11``, proved equivalent by
       ``dv/mutants/equiv/M39.ys``
   * - M40
     - ``rtl/sbq_peel.sv`` 526
     - data
     - killed by ``test_peel.py::test_peel[11]``

Row M39 resets the registered round-0 flag of a held header to one. The flag
is read only beside the held-header flag, which resets to zero and is loaded
in the same cycle, so no cycle after reset differs. The proof pairs every
signal of the two flattened copies except the mutated register and shows each
pair from the pairs of the cycles before (Yosys ``equiv_simple`` and
``equiv_induct`` with two cycles unrolled). Removing the mutated register
from the exclusion list, or also resetting the held-header flag to one, makes
the proof fail, as it must.

The edge geometry bench no longer compares against the neighbour unit. Its
phenomenological mode is checked against the graph of the model's decoder
(``Window`` in ``dv/model/unionfind.py``), and a fault that let the
phenomenological mode take a diagonal slot was killed by it.

The earlier rows were measured by ``make mutants`` in the two-core CI run
described under `CI time`_, before rows M37 to M40 existed. Of those rows, 28
were killed by their tests and two were proved equivalent, M27 by an eqy
proof that left with its row and M12 by the SymbiYosys miter
``dv/formal/mutant_M12.sby``. Two rows (M17 and M30) are waived as
equivalent, with their reasons in ``dv/mutants/waived.tsv``. Row M33 was
drawn in place of M08 by ``make mutants-draw`` with ``MUTANT_UNITS`` set to
the scheduler unit, ``MUTANT_COUNT=1`` and ``MUTANT_SEED=3``. Rows M35 and
M36 were drawn for the weight table with ``MUTANT_COUNT=2`` and
``MUTANT_SEED=3``, one in control logic and one in data logic, and both are
killed by ``test_weight_table.py::test_weight_table_d11``. The whole table
was not run again after the neighbour unit left.

Row M12 (``rtl/sbq_grow_eval.sv``, the write phase of the visited bits) is
proved equivalent by k-induction at depth 6 on the ``D_MAX`` 3 build, under
the engine's drive rules only and with an invariant that repeats the RTL's
visited-index formula. At the growth evaluator's own ports it is not
equivalent, because a clear that cuts a write-back leaves a different visited
word in each version. The engine does this only on an abort. That the scrub
rewrites such a word before its tag returns is checked by an assertion in
simulation and is not proved.

The prove task was measured once at the former depth 8 on one core of a
loaded machine (an OpenROAD run shared the core) with ``taskset -c 7 sby -f
-d build/mutant_M12 dv/formal/mutant_M12.sby prove``. It passed in 1,478 s
of wall time and 1,120 s of process time: 173 s of front end, 454 s of base
case and 851 s of induction, which succeeded with six steps unrolled. The
depth is now 6, the shortest of the depths tried (4, 6 and 8) at which the
induction step holds. At depth 4 it fails on the bound of a support-memory
read address, and depth 5 was not tried. A k-induction proof
that passes at depth 6 covers every reachable state as one at depth 8 does,
so the proof is not weaker. At depth 6, on another shared core
(``taskset -c 6``), the task passed in 1,012 s of wall time and 921 s of
process time: 193 s of front end, 83 s of base case and 737 s of
induction. This is still over
the 10-minute aim for one mutant. The ``D_MAX`` 3 build is already the
smallest, and the yices and boolector solvers were slower than bitwuzla in
the base case and were stopped after four minutes. The cover task was not
run. The solver limit of 2,400 s stays, and ``run_mutants.py`` now waits that
limit plus 600 s for each miter task instead of its 900 s test limit, which
would have reported M12 as a survivor.

Synthesis
=========

Current RTL
-----------

``make synth-full`` was run on the current RTL, with the same settings as
the runs of the next section, beside layouts and the two-core CI run. It
passed in 57 minutes at a peak of 4.0 GB, at +116.5 ps. Its worst path is the one that ``make
synth-engine`` reports for the engine alone below: the fusion unit's landing
register through the link follow into a root-table macro, with 22 levels.
The worst path between two units runs from the growth evaluator's
``data_valid_q`` into the fusion unit's ``side_q``, at +254.8 ps with 32
levels. The worst port path is +347.5 ps (``s_axis_syn_tlast`` to
``s_axis_syn_tready``). The hold figures are taken with ideal clocks before
placement, where the minimum output delay of -80 ps is not met by a flop
driving an output directly (-20.3 ps at ``flip_o``), and are no sign-off
figure. The run lists six input ports of the weight table's APB side that
reach its bank macros through logic (``paddr_i`` at +448.6 ps to the macro,
the worst), which fail no run, because the check fails the engine and its
units only, and the weight table's layout passes hold and setup with them.
The results are given below, with the weight table's run, which was made
before the RAM wrapper's write stage.

.. list-table:: Synthesis of the current RTL at 2,083 ps, slow corner, before placement
   :header-rows: 1
   :widths: 20 24 10 8 38

   * - Target
     - Make target
     - Cells
     - Macros
     - Setup slack (ps)
   * - full top, ``D_MAX`` 11, four engines
     - ``make synth-full``
     - 645,101 (75,953 flops)
     - 486
     - +116.5, fusion landing register to a root-table macro (worst
       internal), +254.8 between two units, +347.5 at the ports
   * - weight table, ``D_MAX`` 5
     - ``make synth-weight_table SBQ_DMAX=5 SBQ_ENGINES=2``
     - 2,114 (358 flops)
     - 2
     - +340.5 (``apb_req_i`` to ``apb_refuse_o``), +1,527.5 register to
       register

The full top had 294,120 cells at release 1.0. The circuit-level engines
account for most of the growth: the six units of one engine hold about
124,000 cells, its growth unit 65,528 with 45 macros. Of the other units,
the checker holds 46,037 cells, the scheduler 32,679, the round buffer
15,337 and the frame 13,312. Before the RAM wrapper's write stage and the
engine's timing changes below, the same target failed at -254.3 ps, on a
path from the growth evaluator through fusion into a peeling state bank that
ended in the wrapper's former write decision.

``make synth-engine`` times the default engine whole, with the paths between
its units. With the RAM wrapper's write stage it failed as the full top
did, at -168.7 ps with 32 levels on 994 endpoints. The fusion unit's
``find_ready_o`` gives a fusion entry priority over a find of the same
cycle, and the peeling unit took that ready, so the growth feed's entry
reached the peeling walk, the state-bank read addresses and the RAM
wrapper's drain decision, which compares the read address with the buffered
word. Growth sends no entry while peeling owns the lookup port, so peeling
now takes the fusion unit's ``fuse_ready_o`` (assertion
``grow_fuse_owned``). The units' own runs then failed on their tag port,
which reached the table addresses through the tag compare of a landed word:
the fusion unit at -459.4 ps and the peeling unit at -77.3 ps. Both units
now compare read words with a registered copy of the tag, which changes only
in the clear cycle of a dispatch, when no read is in flight (assertion
``read_tag_current``). The peeling unit's run was then at +54.8 ps, from
``tree_edge_i`` to a state-bank read address, so the unit registers each tree
edge before the state reads of its degree build. Peeling starts two cycles
after the last tree edge at the earliest, so every edge is still read in the
build phase (assertion ``tree_in_build_phase``), and the walk reads no state
before the last degree is written. None of these changes adds a cycle, so the
step costs and every result are unchanged.

The clear of the growth, fusion and peeling units, the flush of the fusion
unit and the distance of the growth unit then still reached RAM macro pins
from their ports through logic (on the RTL before the input flops: peeling
``clear_i`` at +298.5 ps, fusion ``clear_i`` and ``flush_i`` at +564.4 and
+568.9 ps, growth ``clear_i`` and ``d_i`` at +452.1 and +294.4 ps), and so
did three handshake inputs through the read enables: growth ``fuse_ready_i``
and ``pass_start_i``, peeling ``pfind_ready_i``. Hold repair put on such a
port at the fast corner costs about three times as much at the slow one,
which failed the peeling unit's layout. The control unit now gives the next
value of its clear register and the growth unit that of its flush register,
and each receiving unit keeps its own copy (assertions on the copies). The
growth unit registers its distance with its mode and basis. The handshake
reads no longer wait for the handshake: growth reads its first frontier
record in every cycle between passes and the fusion queue whenever a record
waits, and peeling reads a walk edge's state while its lookup is offered.
Words of reads that are not taken are never used, so no cycle is added. The
engine benches logged the result, idle and abort cycles, the step count and
every correction's cycle of 1,135 windows on the RTL before the input flops
and on the RTL with them, and all matched. ``make synth-<unit>`` reports the
input ports that reach a macro pin through logic, and fails for the engine
and its units when there is one. The results below were taken on the RTL
before the registered abort, whose engine is that of the current RTL, each
with no such port.

.. list-table:: Synthesis of the engine and its units on the current RTL, slow corner, before placement
   :header-rows: 1
   :widths: 20 24 14 8 34

   * - Target
     - Make target
     - Cells
     - Macros
     - Setup slack (ps)
   * - engine, ``D_MAX`` 11
     - ``make synth-engine``
     - 126,414 (13,511 flops)
     - 105
     - +169.6, fusion landing register to a root-table macro (21 levels)
   * - engine, ``D_MAX`` 5, two engines
     - ``make synth-engine-d5``
     - 100,667 (11,664 flops)
     - 19
     - +245.2, fusion landing register to a root-table macro
   * - growth unit
     - ``make synth-grow``
     - 66,944 (7,203 flops)
     - 45
     - +165.9 port to port (``layers_i`` to ``fuse_edge_o``), +318.5
       register to register
   * - fusion unit
     - ``make synth-fuse``
     - 24,996 (2,601 flops)
     - 36
     - +201.0, registered tag to a root-table macro, +404.2 from an input
   * - peeling unit
     - ``make synth-peel``
     - 24,406 (2,481 flops)
     - 24
     - +201.0 input to register (``basis_i`` to the chain candidates),
       +527.9 register to register
   * - control unit
     - ``make synth-engine_ctrl``
     - 4,122 (645 flops)
     - 0
     - +332.7 (``odd_i`` to ``pass_start_o``)

The cell counts and slacks of the units inside the engine given next are of
the RTL before the input flops.

Inside the engine the growth, fusion and peeling units hold 65,969, 25,389
and 24,365 cells. Of the 4,396 engine endpoints below +300 ps, all but 78
are reached by the fusion unit's link follow, where a landed link issues the
next read in the same cycle and its address passes the RAM wrapper's write
decision. The other 78 are weight-store macros of the growth unit, reached
from its mode register at +264.1 ps. The worst path between two units of
the engine runs from the growth evaluator to the fusion unit's job state, at
+361.2 ps with 30 levels. ``make synth-engine`` took 7.5 to 10 minutes
pinned to one or two cores beside other runs, with a peak of 1.3 GB.

Timing
------

Slow-corner timing before placement at 2,083 ps was measured by
``make synth``. The units are at ``D_MAX`` 11 with four engines unless a row
states otherwise, with zero wire load, high-fanout nets buffered in memory
before timing, and a third of the period on each side of every port. Each row
names the make target of its part of ``make synth``. Cells include flops and
macros. The slack is that of the worst path, with its kind where the worst
register-to-register path differs. No path fails at any target. The scheduler
row at ``D_MAX`` 5 with two engines is outside ``make synth``. The results are
given below.

.. list-table:: Synthesis at 2,083 ps, slow corner, before placement
   :header-rows: 1
   :widths: 20 28 10 8 34

   * - Target
     - Make target
     - Cells
     - Macros
     - Setup slack (ps)
   * - engine, ``D_MAX`` 11
     - ``make synth-engine``
     - 48,383
     - 93
     - +516.6 (engine tag to a fusion link-table macro)
   * - engine, ``D_MAX`` 5
     - ``make synth-engine-d5``
     - 33,734
     - 19
     - +412.5 (growth data stage to fusion ``side_q``)
   * - scheduler
     - ``make synth-scheduler``
     - 23,697
     - 6
     - +415.4 input to register, +695.1 register to register
   * - scheduler, ``D_MAX`` 5, two engines
     - ``make synth-scheduler SBQ_DMAX=5 SBQ_ENGINES=2``
     - 21,157
     - 6
     - +445.2 register to output, +830.5 register to register
   * - checker
     - ``make synth-checker``
     - 25,001
     - 32
     - +526.3
   * - round buffer
     - ``make synth-round_buffer``
     - 14,047
     - 10
     - +711.3 input to register
   * - ingest
     - ``make synth-ingest``
     - 10,052
     - 0
     - +383.2 port to port, +1,052.7 register to register
   * - release
     - ``make synth-release``
     - 9,832
     - 2
     - +501.7 input to register, +846.9 register to register
   * - frame
     - ``make synth-frame``
     - 4,764
     - 0
     - +921.6 input to register
   * - handoff
     - ``make synth-handoff``
     - 981
     - 4
     - +1,061.6 macro to output
   * - register file
     - ``make synth-regs``
     - 2,358
     - 0
     - +557.6 port to port (reset pin to ``pslverr_o``)
   * - top, ``D_MAX`` 5, two engines
     - ``make synth-top``
     - 134,597
     - 55
     - +362.6 port to port, +534.9 register to register (growth data stage
       to fusion ``side_q``)
   * - top, ``D_MAX`` 3, two engines
     - ``make synth-top SBQ_DMAX=3 SBQ_ENGINES=2``
     - 119,485
     - 41
     - +363.5 port to port, +646.6 register to register
   * - top, ``D_MAX`` 11, four engines
     - ``make synth-full``
     - 294,120
     - 426
     - +364.5 port to port, +498.8 register to register (engine tag to a
       fusion link-table macro)

The worst path between two units of the full top, which ``make synth`` also
reports, has not been taken on release 1.0 RTL. No layout times such a path,
because the ``D_MAX`` 5 two-engine build is laid out unit by unit.

Cells per module
----------------

The cells per kept module of the two-engine tops, measured by
``make synth-top``, are given below.

.. list-table:: Cells per module of the two-engine tops
   :header-rows: 1

   * - Module
     - ``D_MAX`` 3
     - ``D_MAX`` 5
   * - engine (each)
     - 28,061
     - 33,913
   * - scheduler
     - 20,447
     - 21,182
   * - checker
     - 10,441
     - 10,219
   * - release timer
     - 9,773
     - 9,947
   * - ingest
     - 7,622
     - 7,861
   * - round buffer
     - 6,513
     - 5,816
   * - handoff
     - 1,871
     - 3,595
   * - register file
     - 2,433
     - 2,358
   * - frame
     - 1,852
     - 2,251
   * - top
     - 119,485
     - 134,597

The ``D_MAX`` 3 top is 89 % of the ``D_MAX`` 5 one. The release timer,
ingest, checker, frame, top glue and engines are cut to their build's sizes,
but the engine and the scheduler keep most of their cells in pipelines whose
size follows the rates, not the distance. The scheduler's 21,157 cells at
``D_MAX`` 5 with two engines are mostly per-entry state that the pick and the
expiry compare in parallel (the entry table, the latest dispatch cycles and
two 22-bit equality compares per entry) for its 16 entries, whose number
follows ``L`` and the window scheme, not ``D_MAX``. Its window records are in
a RAM, and the pick tree keeps no key snapshot.

Circuit-mode units
------------------

The units that changed for circuit mode were synthesized on their own during
the work, by ``make synth-<unit> SBQ_DMAX=11`` (growth also at ``D_MAX`` 5),
at the slow corner before placement, as listed below. The growth figures are
of the RTL before the write stage. The peeling, correction and control
figures are of the RTL before the review fixes, taken before its last merge,
which widened the pass entry count of the control unit. Growth and peeling
were below the aim of 300 ps. Section *Current RTL* of this chapter gives
the engine and its units on the current RTL. Of the tops, only ``make
synth-full`` has run on the current RTL. ``make synth-top`` of the
two-engine tops last ran on release 1.0 RTL, the ``D_MAX`` 3 one again with
the RAM wrapper of circuit mode (sections `Timing`_ and `Runs`_).

.. list-table:: Circuit-mode units at 2,083 ps, slow corner, before placement
   :header-rows: 1

   * - Unit
     - Make target
     - Cells
     - Setup slack (ps)
   * - growth, ``D_MAX`` 11
     - ``make synth-grow SBQ_DMAX=11 SBQ_ENGINES=4``
     - 45,700 (45 macros)
     - +139.9 (fusion-queue edge through the edge geometry unit to the
       port), +442.7 register to register
   * - growth, ``D_MAX`` 5
     - ``make synth-grow SBQ_DMAX=5 SBQ_ENGINES=2``
     - 54,763
     - +221.3, +586.7 register to register
   * - peeling, ``D_MAX`` 11
     - ``make synth-peel SBQ_DMAX=11``
     - 20,235 (24 macros)
     - +235 (basis input to the chain candidates), +821 register to
       register
   * - correction, ``D_MAX`` 11
     - ``make synth-engine_corr SBQ_DMAX=11``
     - 3,488
     - +328, +919 register to register
   * - control, ``D_MAX`` 11
     - ``make synth-engine_ctrl SBQ_DMAX=11``
     - 4,185
     - +379


Layout
======

Current RTL
-----------

``make pnr`` lays out every unit of the ``D_MAX`` 5 two-engine build on its
own, the engine unit by unit in that build and in the default build, and
the growth unit at the reduced size of ``D_MAX`` 3, because it is past
40,000 cells at every ``D_MAX`` (40,301 cells at ``D_MAX`` 3 and 66,944 at
11 on the current RTL and 59,403 at 5 on the RTL before the input flops, by
``make synth-grow``). Every layout uses the port
constraints of design review R56: a minimum input delay of 80 ps and a
minimum output delay of -80 ps, from one model of the far side's clock at
the hold corner, beside the maximum delays of a third of the period. Hold
repair may add buffers up to half the instances (``PRE_CTS_TCL`` and
``PRE_GLOBAL_ROUTE_TCL`` of ``syn/config.mk``), because the engine's
control unit, whose inputs are registered almost directly, needs more than
the resizer's default of 20 %.

Every layout of ``make pnr`` has been made on RTL that is the same as the
current RTL for its unit, with the current ``syn/config.mk`` and
``syn/constraint.sdc``. The scheduler, ingest, the register file, the
fusion units of both builds, the peeling unit at ``D_MAX`` 5 and the growth
unit were laid out in the landing of the current RTL, ingest and the
register file after the header marker and the ``FLAGS`` register were added
and the others before. The other units were laid out on the trees of
earlier landings, since which their RTL has not changed but for the
``flags`` field that leads the experiment configuration type, which none of
them reads. Each is routed with no DRC violation and no unrouted net, with
positive setup and hold slack at the WC and BC corners, and its layout
check passes. Of each run the setup slack at WC and the worst hold slack of
the two corners are given below.

.. list-table:: Layouts of the current RTL
   :header-rows: 1

   * - Unit
     - Make target
     - Cells
     - Setup WC (ps)
     - Hold, worse corner (ps)
   * - checker, ``D_MAX`` 5
     - ``make pnr-checker SBQ_DMAX=5 SBQ_ENGINES=2``
     - 19,267
     - +312.4
     - +24.6
   * - frame, ``D_MAX`` 5
     - ``make pnr-frame SBQ_DMAX=5 SBQ_ENGINES=2``
     - 8,483
     - +497.0
     - +32.7
   * - handoff, ``D_MAX`` 5
     - ``make pnr-handoff SBQ_DMAX=5 SBQ_ENGINES=2``
     - 3,683
     - +887.0
     - +29.8
   * - ingest, ``D_MAX`` 5
     - ``make pnr-ingest SBQ_DMAX=5 SBQ_ENGINES=2``
     - 9,049
     - +109.8
     - +26.5
   * - register file, ``D_MAX`` 5
     - ``make pnr-regs SBQ_DMAX=5 SBQ_ENGINES=2``
     - 3,351
     - +279.8
     - +25.7
   * - release timer, ``D_MAX`` 5
     - ``make pnr-release SBQ_DMAX=5 SBQ_ENGINES=2``
     - 13,921
     - +392.7
     - +24.0
   * - round buffer, ``D_MAX`` 5
     - ``make pnr-round_buffer SBQ_DMAX=5 SBQ_ENGINES=2``
     - 7,622
     - +786.5
     - +20.6
   * - scheduler, ``D_MAX`` 5
     - ``make pnr-scheduler SBQ_DMAX=5 SBQ_ENGINES=2``
     - 33,006
     - +205.1
     - +13.1
   * - weight table, ``D_MAX`` 5
     - ``make pnr-weight_table SBQ_DMAX=5 SBQ_ENGINES=2``
     - 2,869
     - +317.2
     - +22.5
   * - fusion, ``D_MAX`` 5
     - ``make pnr-fuse SBQ_DMAX=5 SBQ_ENGINES=2``
     - 18,211
     - +50.7
     - +29.4
   * - peeling, ``D_MAX`` 5
     - ``make pnr-peel SBQ_DMAX=5 SBQ_ENGINES=2``
     - 16,189
     - +183.7
     - +27.9
   * - load, ``D_MAX`` 5
     - ``make pnr-engine_load SBQ_DMAX=5 SBQ_ENGINES=2``
     - 1,004
     - +125.5
     - +19.9
   * - control, ``D_MAX`` 5
     - ``make pnr-engine_ctrl SBQ_DMAX=5 SBQ_ENGINES=2``
     - 4,409
     - +287.7
     - +27.8
   * - correction, ``D_MAX`` 5
     - ``make pnr-engine_corr SBQ_DMAX=5 SBQ_ENGINES=2``
     - 1,726
     - +433.2
     - +26.5
   * - growth, ``D_MAX`` 3
     - ``make pnr-grow SBQ_DMAX=3 SBQ_ENGINES=2``
     - 39,990
     - +54.3
     - +25.8
   * - fusion, ``D_MAX`` 11
     - ``make pnr-fuse SBQ_DMAX=11 SBQ_ENGINES=4``
     - 31,944
     - +0.1
     - +19.6
   * - peeling, ``D_MAX`` 11
     - ``make pnr-peel SBQ_DMAX=11 SBQ_ENGINES=4``
     - 23,807
     - +45.0
     - +31.6
   * - load, ``D_MAX`` 11
     - ``make pnr-engine_load SBQ_DMAX=11 SBQ_ENGINES=4``
     - 2,702
     - +82.7
     - +22.9
   * - control, ``D_MAX`` 11
     - ``make pnr-engine_ctrl SBQ_DMAX=11 SBQ_ENGINES=4``
     - 6,950
     - +250.5
     - +26.6
   * - correction, ``D_MAX`` 11
     - ``make pnr-engine_corr SBQ_DMAX=11 SBQ_ENGINES=4``
     - 3,724
     - +524.6
     - +29.3

The runs on the current RTL had two flow threads each up to global routing,
beside one another, and four threads in detailed routing, one detailed routing at a
time. Detailed routing took 32 minutes at a peak of 19.6 GB for the fusion
unit at ``D_MAX`` 11, 23 minutes at 14.8 GB for the growth unit, 18 minutes
at 10.5 GB for the scheduler, 14 minutes at 8.5 GB for the fusion unit at
``D_MAX`` 5 and 9 minutes at 7.5 GB for the peeling unit at ``D_MAX`` 5.
Their setup slack at BC is +406.9 ps (fusion, ``D_MAX`` 11), +405.8 ps
(growth), +543.7 ps (scheduler), +523.7 ps (fusion, ``D_MAX`` 5) and
+940.6 ps (peeling, ``D_MAX`` 5). Hold repair inserted 397, 2,175, 4,192, 664
and 727 buffers in them. Ingest and the register file were laid out after
the header marker and the ``FLAGS`` register were added, with two threads
each beside the two-core CI run. Their setup slack at BC is +429.8 ps and
+508.2 ps.

The fusion unit of the default engine meets setup at WC by 0.1 ps. Its worst
path before placement is the one that ``make synth-fuse`` gives at +201.0 ps:
the landing register through the link follow into a root-table macro. The
scheduler's worst hold slack, +13.1 ps at BC, and the fusion unit's, +19.6
ps, are positive but below the flow's 20 ps repair margin.

The scheduler's preemption abort and its not-decoded choice leave from
flops. Before placement the scheduler's worst path is +476.6 ps at
``D_MAX`` 5 with 28,590 cells (``make synth-scheduler SBQ_DMAX=5
SBQ_ENGINES=2``, from the input ``art_lo_i``) and +472.0 ps at the default
build with 31,519 cells (``make synth-scheduler``).

Units of the D_MAX 5 two-engine build
-------------------------------------

The block is past 40,000 cells, so the requirements allow it to be laid out
unit by unit. Every unit of the ``D_MAX`` 5 two-engine build is laid out on
its own at 2,083 ps at both corners, from ``syn/config.mk`` and
``syn/constraint.sdc``, and each run ends with ``syn/layout_check.tcl``. The
engine and the scheduler were laid out as the blocks of the hierarchical flow
by ``make pnr-blocks``, on the same configuration and constraints, and the
other units by ``make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2``. The run times are
those of the flow steps, with synthesis, simulation and CI runs beside them on
the eight cores. Every unit is routed with no DRC violation, no unrouted net
and positive setup and hold slack at the WC and BC corners, as the layout
check summaries below give. Each layout target removes the summary of an
earlier run first, so that only its own check can pass. ``make pnr`` now
lays out the scheduler by ``make pnr-scheduler`` at a core utilization of
25 %, and the engine unit by unit, each routed up to M7 (section *Current
RTL* of this chapter).

.. list-table:: Layout of the units, ``D_MAX`` 5, two engines
   :header-rows: 1
   :widths: 14 18 10 12 10 7 21 8

   * - Unit
     - Make target
     - Cells
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - DRC, unrouted
     - Run time
     - Peak of detailed routing
   * - engine (19 macros, routed to M6)
     - ``make pnr-blocks``
     - 36,916 (33,734 at synthesis)
     - +221.7, +1,018.6
     - +63.7, +26.7
     - 0, 0
     - 49 min to global routing, 46 min of detailed routing (from 11,038
       violations after the first pass to 0 after the eighth), 5 min to the
       abstract
     - 16.6 GB
   * - scheduler (6 macros, routed to M6)
     - ``make pnr-blocks``
     - 21,824
     - +72.8, +635.1
     - +64.5, +17.8
     - 0, 0
     - 113 min (73 min of detailed routing)
     - 9.1 GB
   * - checker
     - ``make pnr-checker SBQ_DMAX=5 SBQ_ENGINES=2``
     - 11,020
     - +766.5, +1,127.2
     - +83.8, +33.8
     - 0, 0
     - 20 min, after a first run stopped in detailed routing
     - 5.3 GB
   * - release timer
     - ``make pnr-release SBQ_DMAX=5 SBQ_ENGINES=2``
     - 11,579
     - +397.9, +1,046.4
     - +83.1, +24.6
     - 0, 0
     - 28 min
     - 4.7 GB
   * - ingest
     - ``make pnr-ingest SBQ_DMAX=5 SBQ_ENGINES=2``
     - 8,865
     - +374.4, +548.2
     - +63.6, +26.1
     - 0, 0
     - 40 min
     - 3.8 GB
   * - round buffer
     - ``make pnr-round_buffer SBQ_DMAX=5 SBQ_ENGINES=2``
     - 6,499
     - +798.7, +1,108.6
     - +87.9, +21.9
     - 0, 0
     - 20 min
     - 3.4 GB
   * - handoff
     - ``make pnr-handoff SBQ_DMAX=5 SBQ_ENGINES=2``
     - 3,633
     - +891.0, +1,151.8
     - +82.4, +37.3
     - 0, 0
     - 19 min
     - 2.9 GB
   * - register file
     - ``make pnr-regs SBQ_DMAX=5 SBQ_ENGINES=2``
     - 2,873
     - +482.5, +577.8
     - +86.6, +38.2
     - 0, 0
     - 16 min
     - 2.2 GB
   * - frame
     - ``make pnr-frame SBQ_DMAX=5 SBQ_ENGINES=2``
     - 2,715
     - +954.8, +1,182.3
     - +81.2, +36.7
     - 0, 0
     - 13 min
     - 2.2 GB

The first detailed routing of the checker was stopped by the memory group that
kept it beside the engine block, and it was run again from its global routing.
The detailed routing of the engine and the scheduler cannot run side by side
in 24 GB, so they ran one after the other. The scheduler's hold
slack at the fast corner, +17.8 ps, is below the flow's 20 ps repair margin.
``make pnr-engine`` and ``make pnr-scheduler`` with ``SBQ_DMAX=5
SBQ_ENGINES=2``, which lay these two units out as every other unit is, have
not been run on release 1.0 RTL.

.. _layout-before-circuit:

Three units were laid out again on the RTL before circuit mode (the previous
landing), by ``make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`` with two flow
threads each, two units at a time beside the circuit-mode work on the
machine. The results are listed below. The runs of the release timer and the
scheduler that followed them were stopped for the CI run and not finished.

.. list-table:: Layout on the RTL before circuit mode, ``D_MAX`` 5, two engines
   :header-rows: 1

   * - Unit
     - Cells
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - DRC, unrouted
     - Run time
   * - checker
     - 11,326
     - +810.3, +1,135.1
     - +84.0, +37.8
     - 0, 0
     - 2 h 3 min
   * - ingest
     - 8,490
     - +219.1, +479.3
     - +60.8, +24.8
     - 0, 0
     - 1 h 18 min
   * - handoff
     - 3,633
     - +891.0, +1,151.8
     - +82.4, +37.3
     - 0, 0
     - 28 min

The layouts of this section are of release 1.0 RTL and of the RTL before
circuit mode, with the port constraints of their time. Section *Current
RTL* of this chapter gives the layouts of the current RTL.

Each unit's SDC gives every port a third of the period, so a path between two
units fits the clock when each side meets its own budget. The minimum input
delay of the SDC (80 ps) is a requirement on the integrator, stated in the
interface specification.

Top and default engine
----------------------

The ``D_MAX`` 5 two-engine top has not been laid out whole. A flat run does
not fit in 24 GB, and the hierarchical flow was removed after two attempts
that did not fit a session. Its best run, on an RTL before release 1.0,
reached global placement of 49,168 instances.

The default engine at ``D_MAX`` 11 is past 40,000 cells, so it is laid out
unit by unit, as the requirements allow. ``make pnr-engine-units`` lays out
its fusion and peeling units and its load, control and correction units,
each on its own from ``syn/config.mk`` and ``syn/constraint.sdc`` (``make
pnr-<unit> SBQ_DMAX=11 SBQ_ENGINES=4``, and the same units of the ``D_MAX``
5 engine with ``SBQ_DMAX=5 SBQ_ENGINES=2``), and its growth unit, which is
past 40,000 cells at every ``D_MAX``, at the reduced size of ``D_MAX`` 3
(``make pnr-grow SBQ_DMAX=3 SBQ_ENGINES=2``). Each run ends with
``syn/layout_check.tcl``. The runs described next used the earlier list,
with growth at ``D_MAX`` 11. The growth, fusion and peeling units are placed at
a core utilization of 30 % with a macro halo of 5 um by 2 um, as the engine
whole was, and the other three at 40 %. The engine's own module holds these
six instances and the multiplexer of the fusion unit's lookup port, a few
gates that no unit's layout holds. Each unit's SDC gives every port a third
of the period, so a path between two units fits the clock when each side
meets its own budget, and ``make synth-engine`` times the engine whole
before placement (see `Synthesis`_). The runs below were made on the RTL
before circuit mode, four cores each for the growth, fusion and peeling units and two for the others, with other
layouts, other builds and a pinned CI run beside them. The results are
given below.

.. list-table:: Layout of the default engine's units, ``D_MAX`` 11
   :header-rows: 1
   :widths: 16 9 8 13 13 8 17 16

   * - Unit
     - Cells
     - Macros
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - DRC, unrouted
     - Detailed routing
     - Make target
   * - fusion
     - 23,136
     - 36
     - +115.4, +555.8
     - +58.9, +23.4
     - 0, 0
     - 1 h 39 min, peak 15.3 GB
     - ``make pnr-fuse``
   * - growth
     - 16,892
     - 35
     - +112.2, +423.0
     - +76.3, +36.8
     - 0, 0
     - 42 min, peak 14.6 GB
     - ``make pnr-grow``
   * - peeling
     - 11,100
     - 22
     - +343.9, +924.5
     - +63.5, +27.3
     - 0, 0
     - 28 min, peak 9.3 GB
     - ``make pnr-peel``
   * - load
     - 2,572
     - 0
     - +83.2, +416.7
     - +82.6, +37.4
     - 0, 0
     - 8 min, peak 1.8 GB
     - ``make pnr-engine_load``
   * - control
     - 5,476
     - 0
     - +288.7, +513.5
     - +80.9, +36.0
     - 0, 0
     - 19 min, peak 3.7 GB
     - ``make pnr-engine_ctrl``
   * - correction
     - 2,845
     - 0
     - +872.0, +1,157.8
     - +101.6, +47.5
     - 0, 0
     - 5 min, peak 1.7 GB
     - ``make pnr-engine_corr``

The make targets are given with ``SBQ_DMAX=11 SBQ_ENGINES=4``. The fusion
unit's detailed routing left 8,749 violations after its first pass, mostly
end-of-line keep-outs, shorts and end-of-line spacing on M2, and cleared
them in its later passes. The growth unit left 4,610 and the peeling unit
3,020 after their first passes. The fusion and growth units peak at 15.3 and
14.6 GB in detailed routing, so those two were routed one after the other.

The engine was laid out whole once, by ``make pnr-engine`` on release 1.0
RTL with the RAM wrapper of circuit mode, at a core utilization of 30 % and a
macro halo of 5 um by 2 um, on four cores. The figures follow.

.. list-table:: Layout of the default engine whole
   :header-rows: 1

   * - Stage
     - Result
   * - synthesis
     - 48,481 cells with 93 ``fakeregfile_128x64`` macros, 31,981 um2 of
       which 26,123 um2 are macros
   * - placement
     - 64,051 instances, among them about 12,000 buffers and 3,468 tie cells
   * - clock tree synthesis
     - setup +24.88 ps at WC
   * - global routing
     - no overflow after extra passes (135 congested cells at pass 5, 0 at
       the end), 1,251,232 um of wire, peak 2.9 GB, setup +21.85 ps at WC
       and hold +20.66 ps at BC after it
   * - detailed routing
     - 9,556 violations left at 60 % of its first pass after 40 minutes,
       peak 23.9 GB, then the machine ran out of memory and the run was
       stopped

The best run before the RAM wrapper change failed global routing with 319
overflowing edges around the fusion unit's link tables, whose read data then
crossed from all nine macros of a table to one multiplexer.

Gate-level run
==============

On the current RTL, ``make gls`` passed beside layouts, ``make synth-full``
and the two-core CI run, with 737 s of simulation. Every control output was
known 18 cycles after the reset pins rose, and the d = 3 experiment ran to
its end, releasing 3 records, each exactly ``L`` after its close and equal
to the model. The run on release 1.0 RTL is described below.

The gate-level run was measured by ``make gls`` (under its name
``make gls-synth``) on the synthesized ``D_MAX`` 3 two-engine top, which the
target synthesized again before its run. It runs in Icarus from unknown state
with only the pins driven. Every control output (``s_axis_syn_tready``,
``m_axis_cmt_tvalid``, ``flip_strobe_o``, ``pready_o``, ``pslverr_o``,
``irq_o``) was known 18 cycles after the reset pins rose, and a d = 3
experiment released 3 records, each exactly ``L`` after its close and equal to
the model. The run took 936 s, of which 515 s were simulation. No laid-out
netlist of the top has been simulated.

The APB read word of the register file has no reset. It loads in every cycle
from driven inputs and reaches the ports only through an access phase, so
the gate-level run leaves reset with it known.

CI time
=======

On the current RTL, ``.ci/run`` was run twice on a clean clone with an empty
home folder, pinned to two cores (``taskset -c 0,1``). The first run, on the
landing that brought the current RTL, passed in 3,605 s (60 minutes) while
layouts, ``make synth-full``, ``make gls`` and unit builds ran on the other
six cores, and its coverage suite took 2,090 s. The second, on this tree
before its last commits, which change documents only, passed in 4,676 s (78
minutes) while top-level simulations and a Python count ran on the other six
cores, and its coverage suite took 2,926 s. Both are inside the 120 minutes
that CI has on a two-core machine. On two cores every target runs in turn.
Both coverage suites ended with 555 passed, 44 skipped and 3 expected
failures, at 98.6 % of lines (4,563 of 4,629), 98.9 % of branches (1,529 of
1,546) and 117 of 117 cover points. Of the skipped items, 13 are the flag
tests of ``test_top_flags.py`` that decode flags, skipped while
``FlagsDecode`` is cleared. In both runs every formal task ended as its file
expects, and the mutants gave 30 killed, 2 proved equivalent, 2 waived, and
M18 and M27 out of the table. No eight-core run of the current RTL was made.

On the RTL before the input flops, ``.ci/run`` was run on a clean clone with an empty home
folder, pinned to two cores (``taskset -c 0,1``), while a scheduler layout,
``make synth-full``, ``make gls`` and ``make soak-top`` ran on the other six
cores and no other process used those two. It passed in 4,595 s (77
minutes). The install steps, lint, elab, formal and the mutants took about
33 minutes, and the coverage suite 2,591 s, ending with 471 passed, 31 skipped and 3 expected
failures, at 98.6 % of lines (4,517 of 4,581), 98.9 % of branches (1,507 of
1,524) and 114 of 114 cover points. Every formal task ended as its file
expects, and the mutants gave 30 killed, 2 proved equivalent, 2 waived, and
M18 and M27 out of the table. The run was made on the tree before its last
commits, which change documents only.

The same tree was then run on a new clean clone with an empty home folder on
the eight cores of this machine with nothing beside it. It passed in 1,686 s
(28 minutes), its coverage suite in 719 s with the same results, with lint,
elab and every formal task beside the suite and the mutants after it, with
the same outcomes. ccache and the Python packages were already installed by
the two-core run, so its install steps only checked them, and its compiler
cache started empty.

On the RTL before the write stage, ``.ci/run`` was run on a clean clone with an empty home
folder on the eight cores of this machine with nothing beside it. It passed
in 1,793 s (30 minutes). The coverage suite took 727 s and ended with 470
passed, 31 skipped and 4 expected failures, at 98.6 % of lines (4,446 of
4,510), 98.9 % of branches (1,479 of 1,496) and 114 of 114 cover points.
Lint, elab and every formal task passed beside it, and the mutants followed
(30 killed, 2 proved equivalent, 2 waived, M18 and M27 out of the table).
The same run pinned to two cores (``taskset -c 0,1``) on a clean clone with
an empty home folder, while layouts and the circuit-mode sanity run used
the other six cores, passed in 4,189 s (70 minutes): lint, elab, formal and
the mutants in about 27 minutes and the coverage suite in 2,568 s with the
same results. A lint run of about 3 minutes, not pinned, ran beside it
during its mutants. Both runs were made on the tree before its last RTL
change (the reset of the RAM wrapper's buffer flag), the check of the
synthesis tops in ``make lint`` and the documents.

On the final tree, after those commits, ``.ci/run`` on eight cores with
nothing beside it passed lint, elab, formal and the coverage suite (820 s,
470 passed, 31 skipped, 4 expected failures, 98.6 % of lines, 4,450 of
4,514, 98.9 % of branches, 1,481 of 1,498, 114 of 114 cover points) and
failed in its mutants after 2,177 s: rows M19 and M23 could not be placed,
because the reset port moved their lines and their text is not unique in
its file. The table now points at their new lines, and ``make mutants`` on
the final tree then passed in 14.6 minutes (30 killed, 2 proved equivalent,
2 waived, M18 and M27 out of the table).

The cuts of the next section and the compiler cache took the eight-core time
from 53 minutes to 30. On the RTL before the review fixes the eight-core run,
with the layouts stopped, took 3,171 s (53 minutes, 259 minutes of processor
time), its coverage suite 1,614 s, and it failed on one formal task, ``epoch``
``prove_pipe``, whose harness then stated where the round-0 bank check of
ingest can be pending (``inv_bank_pending``).

The runs below were made on the RTL before circuit mode.

``.ci/run`` was timed on a clean clone with an empty home folder, pinned to
two cores (``taskset -c 0,1``), on the tree before its last fix (the
line-buffered log of a faulted run) and its documents. Every other process
of the machine was kept off those two cores, while layouts ran on the other
six. The run took 5,131 s (86 minutes): lint and elab 2 minutes, formal 11,
the 32 mutants 18 and the coverage suite 54 (3,249 s, 383 passed, 24
skipped, 2 expected failures). It failed on one item, the stuck-node test of
the fusion unit, whose log had an assertion message cut by a flush of the
simulator's output buffer, so that the check of which engine an assertion
came from read a scope outside the faulted engine. The last fix line-buffers
that output.

The same tree with that fix, on a clean clone with an empty home folder on
the eight cores of this machine with nothing beside it, took 3,466 s (58
minutes). Its coverage suite took 1,927 s and ended with 383 passed, 24
skipped and 3 expected failures, at 98.8 % of lines, 99.0 % of branches and
64 of 64 cover points. Lint, elab and formal ran beside it, where the formal
tasks ``epoch`` ``spacing_c`` and ``spacing_e`` passed no induction step
within their 15-minute limit and failed the run, and the mutants followed
(28 killed, 2 proved equivalent). Alone on two cores the same tasks took
about 3.5 minutes each. Their limit is now 40 minutes, and on the final tree
both passed in 385 s and 369 s beside the mutants of that run
(``make formal FORMAL_TASKS="epoch:spacing_c epoch:spacing_e"``). The
eight-core run was not repeated after that change.

The eight-core aim of 30 minutes and the two-core limit of 120 minutes set the
cuts that the next sections list. An earlier eight-core run of the coverage
suite alone, before those cuts and with lint, elab, formal and the mutants
beside it, took 1,501 s. On release 1.0 RTL the eight-core run took 4,303 s
beside other runs.

Processor time
--------------

The processor time of each part of ``make ci`` was measured on the RTL
before the review fixes, so that the two-core time can be judged from it. The coverage suite ran
with four pytest workers (``SBQ_COVERAGE=1 python3 -m pytest -n 4 --dist
loadgroup --no-loadscope-reorder dv/tests``), with a plugin outside the tree
that took the processor time of every item and every Verilator build. The
machine was shared with other runs at a load of 11 to 45 on its eight cores,
so wall times are inflated and processor times can be too. The figures are
given below.

.. list-table:: Processor time of make ci before the cuts
   :header-rows: 1

   * - Part
     - Processor time (min)
   * - coverage suite, Verilator builds of the ten top-level configurations
     - 50.7
   * - coverage suite, Verilator builds of the unit benches
     - 22.8
   * - coverage suite, simulation
     - 32.5
   * - ``make lint``
     - 3.2
   * - ``make elab``
     - 3.3
   * - ``make formal`` (the task times of `Formal proofs`_)
     - about 24
   * - ``make mutants`` (the two-core run of this section, 18 minutes)
     - about 36

The builds are compiled C++ for the most part. A top-level build took 196 s
(``D_MAX`` 5, three engines) to 457 s (``D_MAX`` 5, eight engines), because
Verilator writes the scheduling code of every engine instance apart, and a
unit bench 20 s to 64 s, of which about 18 s are the simulator's run-time
library. No simulation item took more than 75 s, and the longest (the abort
sweep of the specification tests at ``D_MAX`` 3) was already cut for CI.
Shorter random runs or thinner sweeps would therefore save little, and no
top-level case was moved out of CI. The cuts are the following:

- The model's C++ is compiled at ``-O1`` instead of Verilator's ``-Os``
  (``OPT_FAST`` and ``OPT_GLOBAL`` of the model's make, passed by the runner
  in ``dv/tests/sbq_runner.py``), in every bench, coverage and mutant build.
  On a copy of the ``D_MAX`` 3 two-engine coverage build, compiled both ways
  side by side, make took 195 s of processor time at ``-Os``, 128 s at
  ``-O1`` and 90 s at ``-O0``. The abort sweep took 67 s on the first two
  and 213 s at ``-O0``, so ``-O0`` was not taken.
- The formal tasks start in order of processor time, the two ``control``
  path tasks first.
- The mutant rows with an equivalence proof start first, because the
  SymbiYosys miter of M12 is the longest job of the table (about 15 minutes
  of one core) and would otherwise run alone at the end.

- Every C++ compile of a simulation build goes through ccache (``OBJCACHE``
  of the model's make, set by the Makefile where ccache is found, and
  installed by ``.ci/run``), with the cache in the build folder. The
  simulator's run-time library is then compiled once per run instead of once
  per build, and a mutant copy compiles only the files that its changed line
  touches.

Every Verilator configuration is built once per run and shared by every file
that uses it (the top-level configurations by every top-level file, the
engine bench by the engine files).

In the coverage suite run again after the ``-O1`` change (before the compiler
cache), at a higher load of 14 to 30, the top-level builds took 143 s to
309 s (40.9 minutes in all, against 50.7) and the unit-bench builds 23.6
minutes (against 22.8), so the gain on the small builds is lost in the load.
The suite took 97.4 minutes of processor time (against 106.6). ``make
mutants`` with four jobs took 26.6 minutes and 32.9 minutes of processor
time, the M12 miter ending last. The runs of `CI time`_ on the current RTL
include every cut of this section.

Cases outside CI
----------------

``make ci`` runs ``make lint``, ``make elab``, ``make formal``,
``make mutants`` and ``make coverage``. On fewer than ``CI_SIDE_CORES`` (six)
cores they run in turn, each on every core. The formal tasks start in order
of processor time (the ``control`` tasks path_cover and path_hang_cover,
``release_timing`` prove and the ``epoch`` spacing tasks first), so that the
two jobs finish close together. The engine smoke tests run on the engine
bench's ``D_MAX`` 17 model, which is therefore compiled once.

A few random runs and sweeps of the top-level tests run fewer cases in CI
than in ``make top-long``. Every case that CI runs is the same case as in the
longer run, with the same stimulus and the same checks. The reduced tests are
listed below.

.. list-table:: Top-level tests reduced in CI
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - In CI
     - In ``make top-long``
   * - ``test_random_mix`` (specification tests, ``D_MAX`` 3 and 5)
     - the first 20 experiments
     - all 40 experiments
   * - ``test_abort_every_state`` (specification tests, ``D_MAX`` 3)
     - offsets 1, 30, 60, 150, 200, 260 and 420
     - also offsets 12, 100 and 330
   * - ``test_release_table_full`` (``test_top.py``, ``D_MAX`` 3)
     - offsets 1, 4, 7, 8, 9, 10, 13 and 16
     - all sixteen offsets
   * - ``test_latency_extremes`` (release tests, ``D_MAX`` 3)
     - ``test_budget_extremes``: the largest ``BUDGET``, then the smallest
       ``L`` that ``BUDGET`` 200 allows
     - also the largest ``L`` of the ``LATENCY`` field ahead of both
   * - ``test_rate_dmax`` (rate tests, ``D_MAX`` 11)
     - round 0 and 60 rounds back to back at d = 11
     - round 0 and 300 rounds, as ``test_rate_d3`` runs at d = 3 in CI

The abort offsets left out meet no window state that CI misses. Offset 12
is revealed in the same cycle as offset 1, and with the seven offsets kept
every abort kind still meets A_1 waiting, A_1 running, B_0 running and both
finished, as the test's log of the states met shows. In the release-table
sweep, headers offered at offsets 1 to 8 are all taken in one cycle, and
from offset 9 on a header is taken one cycle after its offer, so CI keeps
both sides of that edge. The largest ``L`` drains for over a million
cycles, about ten minutes of a coverage build. In CI the experiment with the
largest ``BUDGET`` (``L`` = 131,630) is released after the one that follows
it, so the out-of-order release of two experiments' records is still run.
In the random mix the first twenty experiments
hold four of the seven abort kinds and three core resets at ``D_MAX`` 3,
and four kinds and one core reset at ``D_MAX`` 5. The abort sweep runs all
seven kinds in CI.

``make top-long`` runs every top-level test file except the engine-count
sweep with ``SBQ_LONG`` and ``SBQ_TOP_LONG`` set. It runs every case of the
CI builds, the long tests of each file (``test_config_extremes`` and
``test_round_index_wrap`` of the specification tests, and the abort sweep at
``D_MAX`` 5) and the cases in the table above. The builds that only
``make top-sweep`` and ``make soak-top`` run are left out.

Known issues
============

Every missed target, failing test and feature not yet built is listed below
with its reason.

* Erasure and leakage flags are not decoded. The ``FLAGS`` register, its
  latch at round 0 and the header marker ``s_axis_syn_tuser`` are built,
  but no unit stores or decodes flags, so ``FlagsDecode`` of ``sbq_pkg`` is
  cleared and a round 0 with ``FLAGS.enable`` set is rejected as an invalid
  configuration. The register bench (``test_regs.py``), the ingest bench
  (``test_ingest.py``, header marker and the reject included) and the
  top-level files ``test_top.py``, ``test_top_regs.py``,
  ``test_top_resets.py``, ``test_top_spec.py``, ``test_top_weights.py`` and
  ``test_top_circuit.py`` pass with the marker driven on every header. Of
  the tests that design review E1 to E6 plan, the model's are written
  (``dv/tests/test_model_flags.py``, which passed when run with the other
  model tests). The decoding sanity run with flags has not been made on the
  RTL. The model's own comparison at d = 5
  (``test_sanity_flags_below_zeroed``) passes.

* A circuit-level window that a slab hold passes over together with another
  window of its basis with an earlier deadline waits for that window's slab
  stream as well, so it can use more than its ``SlabWait`` and be released
  not decoded near its latest dispatch cycle. The slab streams of one basis
  follow each other, and ``SlabWait`` covers one of them (design review
  C12). ``test_slab_random`` meets such windows and leaves them out of its
  check, so no test measures their wait.
* A pick whose earliest window waits for scrubbing engines ends without a
  dispatch, as the share rule asks, and the other windows of that pick wait
  for the next pick. A window with a later deadline but a need larger by
  about ``WaitMargin`` can have its latest dispatch cycle within
  ``PickLatency`` while the earliest one waits, and can then be released not
  decoded with an engine idle. This was found by reading the pick. No test
  builds the case, and ``test_slab_random`` at seeds 1 to 22 did not meet it.
* The path tasks of the control proof each run one experiment of one graph,
  so no experiment of the other graph is in flight beside it. The free-start
  ``control`` tasks, which allow both graphs, have not been run since the
  slab feeds were added.
* The scheduler has one issue stage, so the A windows of both bases that
  close on one beat are dispatched up to a pick and an issue apart, never in
  one cycle. ``test_top_dispatch.py::test_both_bases_side_by_side`` checks that
  bound and the overlap of the two slab streams on the engines' ports at
  ``D_MAX`` 11.
* The circuit-level tests read out the basis that they initialized.
* The unloaded-bank reject of a circuit-level round 0 is judged the cycle
  after the header, and a length drop in that cycle gives the bank back
  through a path from the syndrome stream into the table's count in one cycle.
* The ingest bench ties the loaded state to 0, so the bank latch, the late
  reject and the give-back are tested at the top only.
* A weight word needs every field but field 2 nonzero, even fields that no
  edge uses at the run-time ``d``, because the table is loaded before ``d`` is
  known.
* That a ``WT_DATA`` read ends a pair of halves, and that a second half is
  refused as the first write after an APB reset, are seen at the top only
  together with a ``WT_ADDR`` write, which ends a pair too.
* The architecture names a visit's weight words as those of p, p - a, p - b
  and the plaquette across the hook, but they are those of p, p ± a, p ± b and
  p + a + b, still at most two per bank.
* The circuit-level noise model has single faults and measurement flips only,
  because correlated two-qubit faults and Y errors that join the bases are not
  specified.
* The architecture placed the hook edge in the (a, b) face, but it runs along
  a, b and t (design review C6), so the plan's wording is wrong while its bank
  rule still holds.
* No model search of dense circuit-level windows is run on the engine bench
  (``make engine-search`` is phenomenological), so the cycles-against-count
  check of circuit mode rests on the random, dense and stop-sweep windows of
  the circuit engine bench.
* The ``D_MAX`` 5 two-engine top is laid out unit by unit only, because a flat
  top does not fit 24 GB.
* The default engine is laid out unit by unit only, because whole its detailed
  routing needs more than the 23.9 GB this machine has, so the paths between
  its units and the engine's lookup multiplexer are timed before placement
  only (``make synth-engine``).
* The peeling unit's descriptor inputs (``basis_i`` and the window shape)
  reach its chain candidate flops through 21 levels at +201.0 ps before
  placement. No macro pin is behind them, but hold repair on those ports
  would cost setup in the same way as on ``clear_i`` before the input
  flops. This was found by reading the synthesis report.
* The engine and its growth, fusion and peeling units are below the aim of
  +300 ps before placement (+169.6, +165.9, +201.0 and +201.0 ps), and so
  is the full top (+116.5 ps). The worst
  paths of the engine and the full top are the link follow, where a landed
  link issues the next read in the same cycle and its address passes the
  RAM wrapper's read-address compare at a root-table macro, and the fusion
  unit's runs from its registered tag through the compare of a landed word
  to a root-table macro. The growth
  unit's worst path leaves through the edge geometry unit to its fusion-edge
  port without a register.
* The scheduler is 21,157 cells at ``D_MAX`` 5, two engines (release 1.0 RTL),
  against an aim of 15,000, because its 16 entries are compared in parallel.
* The ``D_MAX`` 3 top is 89 % of the ``D_MAX`` 5 one (release 1.0 RTL),
  because the engine and scheduler pipelines follow the rates, not the
  distance.
* The peel takes 2.02 to 2.84 cycles per tree edge, because the leaf search
  and the peel run in sequence.
* The step rule charges every tree edge's peel at the window's largest root
  height and reserves the worst case of the next entry, so dense windows
  overflow well before the engine needs (the densest searched windows used 20
  to 48 % of their count).
* Near the limit the fusion unit decides entries one per two cycles on the
  exact margin, so fusion is slower there than in the rest of a pass.
* ``CostGrowPass``, ``CostFusePass`` and ``CostStop`` are derived from the
  pipeline's stage counts and checked by measurement, not proved.
* The scheduler's dispatch need does not hold ``CostStop``, which its dispatch
  slack of 64 cycles covers.
* A pick result that finds its issue stalled by a round-buffer port for longer
  than the specified 4 cycles is picked again, and no test reaches that case.
* When a window is urgent, windows still in qualify miss its pick and share
  only the engines left, and no test covers that share.
* A held root-table bit of the fusion unit that lands on a root's height
  changes only the step count, which no compared value holds, so its engine is
  never retired (``test_stuck_fuse``, strict expected failure, design review
  R47).
* The stuck growth node of ``test_top_stuck.py`` is not retired within 20
  windows at three, four and eight engines (strict expected failures), because
  the held support bit changes few compared windows: on the owner-word banks
  it changed 1 of the 17 windows that engine 1 shared at four engines, and
  nothing was retired in the 34 windows after the fault (release 1.0: 22
  windows at four engines).
* ``make soak-top`` fails its fault probe's check of retirement within 20
  windows, for the same reason: on the RTL before the input flops the held growth support
  bit ``u_grow.u_eval.g_sup_bank[0].u_ram`` bit 6 at 1 (seed 1001) changed
  results and its engine was never retired.
* ``make soak-top`` also fails its stuck-bit probe on the RTL before the input flops,
  because the held root-table read bit ``u_fuse.g_port[0].u_root.rdata_o``
  bit 3 at 1 changed no compared value, for the reason of
  ``test_stuck_fuse`` above.
* A B window picked when only a mismatched pair is idle runs on it again
  (design review R21), because it does not wait for a third engine.
* At three engines an engine meets two partners within three epochs, not two
  (``test_pairing_epochs``, strict expected failure), for the reason in the
  design review.
* No proof shows that every launched window reaches a final result, because
  the ``control`` bmc from free inputs reaches a dispatch at step 21 but no
  release within its 32 cycles, and the path tasks follow one constant
  experiment.
* One legal ``L`` and ``BUDGET`` per experiment and handoff flags falling only
  at a clear are assumed and not discharged, and the frame is in no proof.
* The 22-bit scheduler times are checked by assertions and a bounded proof
  only, because no unbounded proof covers them.
* Release spacing is compared modulo 2^22, so a record held back for three
  million cycles can hold a closing beat up to ``2 * REL_GAP`` cycles longer.
* The largest ``L``, the configuration extremes and the wrap of the round
  index run only in ``make top-long``, because each takes over a million
  cycles, so no CI test at the top reaches the largest ``L`` or the wrap.
* Tests that force the engine's result or idle outputs act on the wire out of
  the engine's control unit, so its assertions on those outputs see the values
  it drives, not the forced ones.
* The fault probe cannot silence the faulted engine's assertions alone,
  because Verilator 5.052 ignores the scope of ``$assertoff``.
* Retirement for held link and peel-state RAM bits is tested only in the fault
  probe, because those bits stop other tests on an engine assertion.
* The checker can use a faulted copy on a mismatch, because the interface
  specification's copy choice allows it.
* An engine can be dispatched up to three cycles after its retirement is
  written, as the interface specification states.
* Header holds of ``s_axis_syn_tready`` are counted but not judged, because
  the specification bounds no round unpacking.
* Which copy ``LAST_ERR`` names first is not specified, so the bench checks
  the set of engines only.
* Mutant M12 is equivalent only under the engine's drive rules, because a cut
  write-back differs at the evaluator's ports.
* At ``D_MAX`` 11 only the three- and eight-engine builds run a top-level test
  of the engine count, because of run time.
* The phenomenological sanity result rests on 100 trials per distance, so
  another seed has a few per cent chance of not showing d = 7 lower.
* The fusion unit of the default engine meets setup at WC in its layout by
  0.1 ps (``make pnr-fuse SBQ_DMAX=11 SBQ_ENGINES=4``), on the path from its
  landing register through the link follow into a root-table macro, so a
  change of that unit or of the flow can make it fail.
* The hold slack at BC of the ``D_MAX`` 5 scheduler's layout (+13.1 ps) and
  of the default fusion unit's (+19.6 ps) is positive but below the flow's
  20 ps repair margin.
* A window released not decoded leaves a cycle after the registered choice
  of the qualify stage, a cycle later than the choice itself. No bound of the
  interface specification counts that cycle, and the tests of the record
  port and of release at ``T_close + L`` pass with it. This was found by
  reading the scheduler.
* Not run on the current RTL: ``make sanity``, ``make sanity-circuit-rtl``,
  ``make engine-search``, ``make top-sweep``, ``make top-long``, ``make
  formal-deep``, ``make soak-engine``, ``make soak-engine-circuit``, ``make
  soak-top``, and the ``make synth`` targets but for the runs named in
  `Runs`_. The RAM wrapper's collision assertion holds in every CI test of
  the current RTL, and held in both engine soaks and in ``make soak-top`` on
  the RTL before the input flops.
* The release gap ``REL_GAP`` is taken at ``D_MAX``, so an experiment at a
  small ``d`` on a large build is held longer at its epoch-closing beats than
  its own records need. This shows only at round rates far above one round
  per microsecond.
* The frame's bound on record assembly (every record complete at least 82
  cycles before its release at ``D_MAX`` 17) is derived by reasoning from the
  checker's and frame's pipelines, not proved, and the frame is in no proof.
* The frame's section RAM, due registers and pick matrix, the wrapper's write
  path, and the table refusal path from ingest through the weight table to
  ``pslverr_o`` have been timed only where `Synthesis`_ and `Layout`_ name a
  run on the current RTL.
* The holds at one round per 480 cycles of the interface specification
  (section *Admission*) are derived, not measured. They come from two counts,
  written apart from each other, of window entries, round slots and release
  entries under the admission rules, with every window keeping its entry and
  slots until about 60 cycles after its deadline (the 54 of the record
  assembly bound and the release of the entry), over runs of experiments of
  one to 60 rounds at one d and at mixed d: every uniform run, random runs
  varied toward the longest hold, every run of six experiments of 3 to 14, 18
  or 24 rounds at d = 3 between two of 60 rounds, and every run of four
  experiments of 3, 4, 5, 6, 8, 10, 12, 14 or 20 rounds at d = 3, 5 or 7
  between two of 60 rounds at d = 3 on the default and the ``D_MAX`` 7 builds.
  The counts are scripts that are not in the repository. They are not a proof,
  and their longest holds are the largest they found. At d = 3 on builds with
  ``D_MAX`` 5 or more both found about 2,000 cycles (2,021 and 2,019), in a
  run such as 60, 3, 12, 3, 3 and 60 rounds, where a held closing header
  delays the deadlines of its windows and so a later header. Longer chains of
  such delays were searched only as far as the runs above.
* The counts take the release of a window entry as at most about 6 cycles
  after its final result. The entry waits for the window-record port and for
  pending phantom ranges, which no bound of the specification covers. With
  up to 300 cycles more, the rows without a hold and the ``L`` of 8,160 are
  unchanged and the holds at d = 3 grow by as much. The ``D_MAX`` 3 build at
  an ``L`` of 6,240 stays free of holds with 150 cycles more and is held
  again with 300.
* No test of the repository builds windows that end at their deadlines at
  one round per 480 cycles or measures a hold there. A run outside the
  repository, on the top-level bench with every engine copy held until its
  deadline abort, agreed with the holds table at d = 3 on the default build
  (a bounded hold after each close) and on the ``D_MAX`` 3 build (a delay
  growing every epoch), at d = 5 on the default build (no hold) and on the
  ``D_MAX`` 5 build in 20-round experiments (a delay growing every
  experiment), and at d = 7 in one-round experiments with normal decoding (a
  delay growing every experiment). In those runs the checker retired two of
  the four engines after deadline aborts, as the duplicate checking rules
  give it.
* The longest delay from ``T_close`` to the dispatch of an A window whose
  engines are idle (``27 + d^2`` cycles, interface specification, section
  *Deadlines and limits*) is derived from the pipeline and was seen at d = 3
  and 5 only. No test checks it.
* ``a_pick_latency`` leaves out the cycles in which an issue waits for its
  own port to finish a defect stream, which the issue's margin bounds
  instead.
