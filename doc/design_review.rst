==========================
Sandbag-QEC design review
==========================

.. sectnum::

The plan of the block was reviewed before design work by reviewers who took
no part in it. Each finding below was shown with a concrete failing case and
led to a change of the specification. Findings R1 to R10 come from the first
review of the plan and R11 to R16 from a second one. The stuck-node tests, the
retirement tests and the layout of the default engine gave R17 to R19. The
fault probe of the top (``make soak-top``) gave R20 and R21, and the induction
of the epoch proof gave R22. R23 to R27 came from a reading of the testbench
and its measurements. R28 came from a review of the changes of this release
by a reviewer who took no part in them, and R29 to R32 from a review of the
hierarchical layout flow by another such reviewer. R33 to R35 came from a
reading of the registers and resets against the interface specification,
and R36 to R39 from independent reviews of the scheduler, the release-entry
credit, the checker and the engine's registered reads. R40 came from a search
for windows that overrun the step charge of a growth pass, and R41 from a
review of the fixes of R33 to R39. R42 to R45 came from the work on the step
rule, the control proof, the known-issue marks and the layout of the default
engine, R46 from a reading of the scheduler after the fix of R41, and R47
from the stuck-node test on the step rule. R48 came from the work on the
weight table, and R49 from the two-core CI run. R50 to R57 came from a
review of the circuit-level landings and from runs at the top: rounds back to
back at the shortest window period, restarts back to back, a read abandoned as
the APB reset falls, and a reading of the resets, the port constraints and the
lint waivers. The last column names the test or run that covers each finding,
or states that none exists yet.

A second review, of the step rule, the unit-by-unit layout and the
circuit-level graph, gave C1 to C5 in their own table, and the derivation of
the circuit-level graph in the decoding engine reference gave C6. A review of
erasure and leakage flags gave E1 to E4, and the derivation of their
specification E5 to E7.

Findings
========

The findings are listed below in the order they were raised.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The closing packet arrives 480 cycles after ``A_1`` closes while
       ``A_1`` still runs. F is dispatched at once with no lower mask, so a
       measurement error at round 32 leaves a lone defect at layer 33 of F,
       which is matched to the space boundary and flips the logical.
     - high
     - F becomes ready only after the checked result of ``A_k`` is handed
       off, like a B window.
     - * ``test_top.py::test_closing_after_a``
       * ``test_scheduler.py::test_closing_after_a_close``
       * formal proof ``sched_order`` (bounded, outside ``make formal``)
   * - R2
     - An experiment ends while ``B_1`` waits for ``A_2``, which never comes.
       Its round slots are never freed and a later experiment stalls.
     - high
     - F takes over the pending ``B_k`` with its table entry, handoff slot
       and dependency on ``A_k``. Every created window reaches a final result.
     - * ``test_top.py::test_back_to_back``
       * ``test_scheduler.py::test_late_closing_takeover``
       * no formal proof that every window reaches a final result
   * - R3
     - At d = 3 with rounds back to back, two records are due 2 cycles apart
       and the second leaves late. The same happens between experiments when
       ``L`` drops.
     - high
     - Ingest holds ``tready`` before a beat that fixes a release cycle whose
       interval would overlap a pending one. Overlap is asserted never to
       happen.
     - * ``test_ingest.py::test_admission_holds``
       * ``test_record.py::spacing_query``
       * exact-L check of every record in ``test_top.py``
   * - R4
     - An overflow A window loses a crossing bit, and the model, which has no
       cycle timing, predicts a different mask for the light B window next to
       it.
     - high
     - The work counter counts algorithm steps with fixed costs, so the model
       predicts overflow exactly. A cycle backstop guards the hard limit and
       must never fire.
     - * ``test_engine.py::test_overflow_prediction``
       * ``test_top.py::test_overflow_then_light``
   * - R5
     - A stuck engine is retired but its own result is still used, and its
       crossing masks reach a B window that two healthy engines agree on.
     - high
     - On a two-copy mismatch the copy of the engine with fewer strikes is
       used, never a retired engine's copy. Flags of an A window carry into
       its B or F neighbours.
     - * ``test_checker.py::test_stuck_engine``, ``test_random_stuck_engine``
       * ``test_top.py::test_stuck_engine``
   * - R6
     - A core reset in mid-record joins stale beats to the next record, and a
       packet tail after the reset is parsed as a round-0 header.
     - high
     - ``tuser[0]`` marks the first beat of a record. An experiment starts
       only on a round-0 packet that passes its length check.
     - * ``test_ingest.py::test_reset_tail``
       * ``test_record.py::reset_mid_record``
       * ``test_top.py::test_core_reset``
       * ``test_top_regs.py::test_core_reset_regs``
   * - R7
     - On the ``D_MAX`` = 17 build the initial scrub after a core reset
       outlasts the first window's deadline.
     - high
     - ``s_axis_syn_tready`` stays low after a core reset until every
       enabled engine has scrubbed.
     - * ``test_ingest.py::test_admission_holds``
       * ``test_engine.py::test_reset_mid_window``
       * ``test_top.py::test_reset_first_cycle`` on the ``D_MAX`` = 17 build
       * ``test_top_sweep.py::test_d17_end_to_end`` and ``test_below_dmax17``
         on the same build
   * - R8
     - With four engines the B windows reuse the pairs of their A windows
       every epoch, so a stuck engine never meets a second partner.
     - high
     - A-phase pairing follows a schedule indexed by epoch. With two engines
       mismatches retire nothing. With exactly three engines an engine meets
       its second partner within three epochs, not two. Both A windows of an
       epoch are ready with all three engines idle, so the even share gives
       one pair per epoch, and the B windows reuse it. Two epochs give at most
       two pairs, and two different pairs of three engines share one engine,
       so the other two meet one partner each. Two epochs would need another
       sharing rule, which is not made.
     - * ``test_scheduler.py::test_pairing`` (four engines)
       * ``test_top_sweep.py::test_pairing_epochs`` (four engines pass, three
         engines an expected failure)
       * ``test_top.py::test_stuck_engine`` (engine 2 located and retired at
         d = 11, 0.1 % noise)
       * ``test_top_stuck.py::test_stuck_fuse`` and ``test_stuck_peel``
       * ``test_top_stuck.py::test_stuck_grow`` at three, four and eight
         engines (retired later than 20 windows on its seed, a known issue)
   * - R9
     - With two engines and heavy last windows, F is left about 975 cycles of
       budget.
     - medium
     - Replaced by R13. F runs with ``min(BUDGET, deadline - now)`` and is
       flagged overflow when it reaches it. No hold depends on the engine
       count.
     - ``test_top.py::test_two_engine_heavy_end``
   * - R10
     - A defect in the top layer of a full-size window owns a time edge in
       the virtual layer, outside a memory sized for ``LAYERS_MAX`` layers.
     - high
     - Edge memories hold ``LAYERS_MAX + 1`` layers. The RAM wrappers assert
       the address range.
     - * ``test_engine.py::test_top_layer_full_window``
       * ``test_wrappers.py::test_address_range_assertion``
   * - R11
     - The 15-bit round index wraps to 0 after 32,767 rounds, which reads as
       a new experiment and aborts a healthy one.
     - high
     - Index 0 is reserved for the start of an experiment. The index after
       32,767 is 1.
     - ``test_ingest.py::test_index_wrap``
   * - R12
     - Strikes left by a retired engine stay in the histories of its
       partners, so one later soft error retires two healthy engines at once.
     - high
     - Retiring an engine removes every strike against it.
     - ``test_checker.py::test_strikes_removed_on_retirement``
   * - R13
     - With one of four engines retired, ingest held the closing packet for
       about 5,000 cycles, so the final record left that much later than the
       sequencer expected.
     - high
     - The hold on the engine count is removed. F is dispatched by deadline
       with the usual limit and flagged overflow if it reaches it.
     - * ``test_top.py::test_retire_timing``
       * ``test_top_sweep.py::test_retire_in_flight_strikes``,
         ``test_retire_in_flight_software`` and ``test_retire_sole_copy`` (an
         engine retired with two of its windows in flight)
   * - R14
     - After a fusion pass leaves room for one more growth pass by the old
       per-pass rule, the pass itself overruns the deadline, so every copy is
       aborted and the even clusters are lost.
     - high
     - The reservation is checked before every frontier vertex and holds the
       worst case of that visit, the pending fusions and the peeling.
     - * ``test_model.py::test_overflow_mid_pass_peels_even_and_flagged``
       * ``test_engine.py::test_overflow_prediction`` and ``test_engine_case``
         (a window from the long random run, whose cut growth pass overran its
         cost)
   * - R15
     - A reset pin falling just before the edge that latches the
       configuration at round 0 makes the running core sample register
       outputs that change asynchronously.
     - medium
     - Reset assertion is synchronized as well. A fence holds the signals
       into the surviving domain before the internal reset asserts. Since
       R34 the configuration into the core is held only during the register
       file's internal reset, and no APB transfer completes in its fence.
     - * ``test_wrappers.py::test_wrappers`` (reset controller sequence)
       * ``test_ingest.py::test_admission_holds`` (fence at round 0)
       * ``test_top.py::test_apb_reset``
       * ``test_top_regs.py::test_apb_reset_regs`` (round 0 offered in and just
         after an APB reset)
       * ``make gls`` (the controllers of the gate-level top leave reset from
         an unknown state)
   * - R16
     - A stuck bit in an engine's result masks after the peel signature is
       formed passes the duplicate check, so the faulty engine is never
       retired.
     - high
     - The checker compares the delivered data and crossing masks directly.
     - * ``test_checker.py::test_stuck_engine`` (stuck data-mask bit with an
         equal peel signature)
       * ``test_top_stuck.py::test_stuck_fuse`` (a held fusion bit that changes
         only the fusion checksum)
   * - R17
     - A growth support read bit held at 1 in one engine at d = 11 and 0.1 %
       noise. The checker compared the number of support increments, which
       the fault changed in few windows, and a visited bit held at 0 changed
       the step count in 2 of 14 windows without a flag.
     - high
     - The engine reports a growth signature, a CRC of every charged growth
       step with the vertex, the edges it increments and the edges it hands
       to fusion, and the checker compares it.
     - * ``test_model.py`` (signature of the worked example and of overflow
         windows folded by hand)
       * ``test_engine.py`` and ``test_engine_smoke.py`` (signature bit-exact
         with the model)
       * ``test_checker.py``
       * ``test_top_stuck.py::test_stuck_grow`` (still 22 windows on its seed,
         a known issue, because the held bit changes the growth of 2 of the 12
         windows that the engine shares)
   * - R18
     - A software retirement completes two cycles before to two cycles after
       the result of a window's only copy. The result is taken, then found
       unusable at the verdict, and the window is released not decoded while
       engines are free.
     - medium
     - The checker sends such a window back to the scheduler, which runs it
       again with its deadline. It is released not decoded only when no
       dispatch fits before that deadline.
     - * ``test_top_sweep.py::test_retire_sole_copy_lead`` and
         ``test_retire_sole_copy_dispatch`` (decoded at every offset)
       * ``test_scheduler.py::test_checker_requeue``
       * ``test_checker.py``
   * - R19
     - The default engine's fusion link table is nine macros, and its read
       data went straight into the compare and update logic. After clock
       tree synthesis the path failed by 169.8 ps, and repair buffers on its
       wires could not be legalized between the macros.
     - high
     - The read data of the fusion tables and the peeling state are
       registered before any logic uses them, with one more update
       forwarded, and the loader's merged vertex leaves through a register.
     - * ``test_fuse.py``
       * ``test_peel.py``
       * ``test_engine.py``
       * ``make synth-engine``
       * ``make pnr-engine``
   * - R20
     - Peeling state bit 8 of engine 1 held at 0 from epoch 2 at d = 11 and
       0.1 % noise, seed 2001. Engine 1 mismatched engine 2 in window 1 and
       was outvoted by engines 0 and 3 in window 12. It had differed from
       three engines in two windows, but one partner and one lone strike
       met neither limit, and it was never retired.
     - high
     - An outvote is also kept as a flag, and one partner with an outvote
       retires the engine. An abort names no engine and still counts as a
       lone strike only.
     - * ``test_checker.py::test_partner_and_outvote``
       * fault probe of ``test_top_stuck.py`` (``make soak-top``), where the
         run, with the pairing of R21, now retires in window 26
   * - R21
     - The same run. Engine 1 mismatched engine 2 again in windows 4 and
       11, because both were idle together and taken in rotation order. A
       repeated partner adds no strike. With a time support bit held at 0 on
       seed 1001 the same repeat delayed the retirement to window 22.
     - high
     - An idle engine with a partner strike takes the first copy of the
       next window, and its second copy skips the engines it has mismatched
       while another idle engine remains. A B window picked when only the
       mismatched pair is idle still runs on that pair (window 4 of the same
       run), and no wait for a third engine is made.
     - * ``test_scheduler.py::test_pairing_strike``
       * fault probe of ``test_top_stuck.py`` (``make soak-top``), where the
         time support run now retires in window 19
   * - R22
     - Seven release entries are in use and records wait under sink
       back-pressure. Ingest accepts the header of the closing packet in the
       cycle in which the scheduler reserves the last free entry, because it
       reads a free flag registered a cycle earlier. The closing beat behind
       that header is reserved two cycles later with no entry free and
       overwrites entry 0 while its record is still in use.
     - high
     - Ingest admits a beat that fixes a ``T_close`` only on a registered
       count of the free release entries less those promised to beats not
       yet reserved. The beat takes a credit, and the release timer returns
       it one cycle after an entry leaves use.
     - * ``test_top.py::test_release_table_full``, which failed at offsets 1 to
         8 of its 16 on the RTL before the fix (``a_epoch_entry`` and
         ``a_reserve_free`` fired, and the record of epoch 0 left cut to six
         beats) and passes at all 16 on the fix
       * ``test_ingest.py::test_release_room``
       * formal proof ``epoch`` ``prove_count`` (reservation into a free entry,
         unbounded, with no bound on the entries in use)
   * - R23
     - A record leaves several cycles after the record ahead of it has
       sent its last beat, behind a chain of records during which the sink
       stalled once. The top-level bench accepted it, because it excused any
       lateness after a stall anywhere in the chain.
     - medium
     - Each record is due in its release cycle or in the cycle after the
       last beat of the record ahead, whichever is later, and any other
       first-beat cycle fails. A record whose ``m_axis_cmt_tvalid`` drops
       between its first and last beat fails too.
     - * every top-level test through ``dv/tests/sbq_env.py``
       * the rule moved by one cycle made
         ``test_top.py::test_commit_backpressure`` fail
   * - R24
     - A mistyped test name in ``test_top_stuck.py`` ran nothing and passed,
       because that file did not check that a build ran its whole list.
     - low
     - The file runs its builds through the same runner as the other
       top-level files, which fails when fewer tests ran than were named.
     - * every build of ``test_top_stuck.py``
       * a misspelt name gave "0 of the 1 tests ran"
   * - R25
     - A window on three copies whose only majority copy belongs to an
       engine retired by that verdict is run again although outvoted copies
       exist. Only the checker bench exercised it.
     - medium
     - No change of the rule. A top-level test builds the case with faults
       at two engines' ports and checks the rerun, its flags and timing.
     - ``test_top.py::test_vote_majority_retired``
   * - R26
     - A window that lost a copy to a deadline abort, and one whose only
       other copy belongs to an engine retired after its result, had no
       top-level test.
     - medium
     - No change of the rule. A top-level test holds an engine's result
       past the deadline and checks the kept copy, the retirement by two
       lone strikes and the not-decoded release with its carried flags.
     - ``test_top.py::test_abort_sendback``
   * - R27
     - The engine's rate per tree edge (2.21 to 2.82 cycles) includes the
       leaf search, so whether the peel meets its target of two cycles per
       edge was unknown.
     - low
     - The peel phase is measured on its own. It takes 1.13 to 1.43 cycles
       per peeled edge and the leaf search 1.05 to 1.34 cycles per tree
       edge, so the peel meets its target and the two phases in sequence do
       not. No RTL change.
     - ``test_engine_smoke.py::test_step_costs``, which fails above two
       cycles per peeled edge
   * - R28
     - Four engines, engine 0 faulty with a partner strike and engine 1
       busy. Three windows are ready and engines 0, 2 and 3 are idle, so
       each window takes one copy. The pairing of R21 gave the first copy to
       the struck engine, so the earliest window ran on engine 0 alone and
       its wrong result left without a flag, every time engine 0 was idle.
     - medium
     - The struck engine goes first only in a window of two or more copies.
       A window of one copy goes to an idle engine without a partner strike
       where one exists.
     - * assertion ``a_lone_clean`` of ``sbq_sched_pick`` in every scheduler
         and top-level test
       * ``test_scheduler.py::test_pairing_strike``

       The case was found by reading the RTL, and no test builds it on purpose.
   * - R29
     - The engine block's sign-off check fails on negative setup slack.
       ``make pnr-blocks`` ignored the check's exit status and ``make pnr``
       only printed the block's summary, so ``make pnr`` returned success
       while the summary said FAIL. A summary left from an earlier passing
       run passed too.
     - high
     - ``make pnr-blocks`` removes each block's summary before its check,
       and ``make pnr`` fails unless the first line of every summary (each
       block, the top and the default engine) ends in pass.
     - ``make pnr``. The case was run on a copy of the Makefile with a
       stand-in flow, not by a test in the repository
   * - R30
     - The ``D_MAX`` 3 top's netlist with the ``D_MAX`` 5 blocks in place,
       or a netlist in which the scheduler was flattened, went through
       ``syn/block_netlist.py`` with no error. The layout's link only warns
       on a port of another width or name and leaves those pins open, and an
       open pin has no net, so no routing or timing check would see it.
     - medium
     - Every listed block must be found, and each replaced instance must
       have the ports of the block's synthesized netlist, with the same
       direction and width.
     - ``make pnr-tophier``, which runs the check. The mismatched cases were
       run by hand on the netlists of a hierarchical run
   * - R31
     - ``make gls`` took whatever netlist of the ``D_MAX`` 3 top was on
       disk and synthesized only when none was, so it simulated a netlist
       older than the scheduler's last RTL change.
     - medium
     - ``make gls`` runs the routed netlists of the hierarchical top and its
       blocks and fails where they do not exist. ``make gls-synth`` lets the
       flow synthesize the ``D_MAX`` 3 top again before its run.
     - ``make gls`` and ``make gls-synth``
   * - R32
     - The flow runs a block's own make with the parent's command-line
       variables, so ``SBQ_UNIT=tophier`` overrode the block configuration
       and a clean run of the top's flow would have built the top in place
       of the engine block. ``make pnr-tophier`` does not reach this,
       because ``make pnr-blocks`` builds the blocks first.
     - low
     - The block configurations set their unit with ``override``.
     - none. The case was evaluated with make on the block configuration
   * - R33
     - An ``ENG_RETIRE`` write in the third or fourth cycle after
       ``rst_ni`` rises retired the engine, but the core was still fenced and
       its status event was dropped, so ``STATUS.retired`` stayed 0. A write
       while ``rst_ni`` was low, or in the first two cycles after its rise,
       completed without an error and retired nothing.
     - medium
     - A retirement write that finds the core closed (its pin low, or its
       fence not yet dropped) completes with ``pslverr_o`` and retires
       nothing. A retirement event of a write accepted just before the core
       pin falls is kept for the two cycles of the checker's latency.
     - ``test_top_regs.py::test_retire_core_reset`` at every offset around
       the reset, ``test_regs.py::test_retire_core_closed``
   * - R34
     - ``ENG_RETIRE`` writes in the register file's fence cycles around an
       APB reset, including a write that waited through the reset, completed
       without an error and retired nothing, because requests into the core
       were dropped during the fence while ``pready_o`` followed only the
       internal reset.
     - medium
     - ``pready_o`` is low while the register file is fenced or in reset, so
       a transfer waits through the whole fence, and retirement requests
       always cross into the core.
     - ``test_top_regs.py::test_retire_apb_reset``, with ``pready_o``
       checked against the fence in every cycle of the port monitor
   * - R35
     - After an APB reset the configuration into the core was not reloaded
       during the fence, so a round 0 accepted in the first cycle after the
       fence latched the configuration written before the reset. The case
       was found by reasoning about the fix of R34.
     - medium
     - The configuration into the core is held only during the internal
       reset, so the core has the reset values four cycles after the pin
       rises.
     - ``test_top_regs.py::test_apb_reset_regs``, which writes ``LATENCY``
       and ``WEIGHT`` before the reset. It was not shown failing on the old
       RTL alone, because the old RTL fails its ready check first
   * - R36
     - Scheduler bench seed 30, four engines, d = 3, ``BUDGET`` 180, four Z
       defects per round and none in X. A_0 Z needs more than ``BUDGET`` and
       is released not decoded at once, so A_0 X is the only ready window
       and should take three copies (two with two engines). It took two
       (one with two engines), because the expiry flags lag a window that
       has just become ready by a cycle and the hopeless window still took
       a share of the idle engines.
     - low
     - A window already hopeless or late is no pick candidate.
     - ``test_scheduler.py::test_share_hopeless`` on the four- and two-engine
       builds, which failed on the old RTL
   * - R37
     - A d = 5 B window (``W_SPACE`` 8, ``W_TIME`` 1) whose fourth growth pass
       has 34 visits and 2 fusions took 97 cycles against its charge of 96,
       and a d = 13 F window at ``D_MAX`` 17 took 4,109 cycles in a pass
       charged 4,104. The first lookup of a pass can follow links, and the
       fusion of a full job ring drains for up to 23 cycles after its last
       entry, so a pass needed up to 29 cycles over its visits and fusions
       against ``CostPass`` of 24, and the step count no longer bounded the
       engine's cycles.
     - timing
     - ``CostPass`` is 43, the walk fill of a first lookup of three links
       (20 cycles) plus the drain of a full ring of finds of one link each
       (23 cycles). Deeper finds were not excluded by the RTL. C2 and C3
       replace this charge with counted links and split pass costs.
     - ``test_engine.py::test_engine_case`` with the cases
       ``engine_pass_walk_d5.json`` and ``engine_pass_walk_d17.json``, and
       assertion ``pass_within_cost`` of ``sbq_engine_ctrl`` in every engine and
       top-level test
   * - R38
     - Scheduler bench seed 28, four engines, engine 1 disabled and a
       partner strike between engines 0 and 1. A_0 X runs on engines 0 and
       2 with the struck engine 0 first, A_0 Z on engine 3, and the next
       experiment finds no idle engine and withdraws a copy. Engine 2 was
       withdrawn, so A_0 X ran on the struck engine alone and its result
       would have left unchecked.
     - high
     - Within the window whose copy is withdrawn, a copy on an engine with a
       partner strike goes before a clean one. The victim is checked again
       against the strikes of the cycle of the withdrawal.
     - * ``test_scheduler.py::test_preempt_struck``
       * assertion ``a_drop_struck_first`` of ``sbq_sched_engines``
   * - R39
     - Scheduler bench seed 29, d = 3, ``L`` 1,440, ``BUDGET`` 440, with
       engines disabled until A_0 X had a given room to its latest dispatch
       cycle. With 13 to 19 cycles of room it was released not decoded,
       against the 12 cycles of pick and issue latency that the interface
       specification gave, because a pick started with no idle engine ran
       on for up to 7 cycles and expiry was checked again at its result.
     - low
     - A pick that started with no idle engine starts again in the first
       cycle in which one is idle, no expiry check is made at its result,
       and a candidate of the pick in flight is not released not decoded.
       The latency is the constant ``PickLatency`` of the specification.
     - ``test_scheduler.py::test_dispatch_margin``, at every room from 8 to
       30 cycles
   * - R40
     - Engine bench, a d = 17 B window of 17 layers with 1,206 defects
       (``W_SPACE`` 14, ``W_TIME`` 1). Its seventh growth pass took 4,739
       cycles against its charge of 4,395, because 784 of its 969 fusions
       joined clusters of several vertices and read five links or more on
       the two read ports. Dense windows at ``D_MAX`` 5 and 11 overran by 35
       and 47 cycles. These windows still matched the model, because earlier
       passes and the reservation left spare steps, but nothing bounds that
       margin. A copy that ran out of it would meet the cycle backstop, whose
       result carried no aborted bit, so the checker would have compared and
       released an unpeeled copy.
     - high
     - A backstop result carries the aborted bit, so the copy is lost like
       one aborted at its deadline and its engine takes a lone strike. The
       overrun itself is fixed by the step rule of C2 and C3.
     - * ``test_engine.py::test_engine_case`` with
         ``engine_pass_deep_d5.json``, ``engine_pass_deep_d11.json`` and
         ``engine_pass_deep_d17.json``, which failed on ``pass_within_cost``
         before the step rule of C2 and pass on it
       * ``test_engine_backstop.py``, ``test_checker.py::test_backstop_copies``
         and ``test_top_stuck.py::test_top_backstop_dmax5``, which meet the
         backstop with a link-table bit held at 1. No test reaches it with a
         healthy engine
   * - R41
     - Scheduler bench seed 31, four engines, d = 3, ``L`` 1,440, ``BUDGET``
       440. A_0 X waits with every engine disabled, and the engines come
       back when its room is 12 to 24 cycles, while the A_0 of a second
       experiment closes from 12 cycles before that to 4 cycles after. With
       12 cycles of room and the second close 1 to 7 cycles before the
       engines return, A_0 X was released not decoded, because the restart
       of a pick with no idle engine waits while another window is
       qualified. From 19 cycles of room on it was always dispatched.
     - low
     - A window within ``PickLatency`` plus 8 cycles of its latest dispatch
       cycle is urgent, and a pick or the restart of a pick with no idle
       engine waits for a qualify only while no candidate is urgent.
       ``PickLatency`` stays 12.
     - ``test_scheduler.py::test_restart_during_qualify``, which missed 11
       of its 34 points on the old RTL and passes at all of them
   * - R42
     - Engine bench, a copy whose engine holds a link-table bit. The cycle
       backstop fired in the limit cycle and its result pulse came one cycle
       after it, later than the engine protocol allows. A backstop on a copy
       whose limit was cut by its deadline was never tested.
     - low
     - The backstop fires one cycle before the limit, so its result comes
       within it.
     - * ``test_engine_backstop.py::test_backstop_within_limit``, an
         expected error before the fix
       * ``test_engine_backstop.py::test_backstop_cut_limit``
   * - R43
     - A known issue that was fixed went unnoticed, because every
       known-issue test was marked as a non-strict expected failure and one
       pytest item ran passing and failing cocotb tests of a build together.
     - medium
     - Each known issue runs alone in its own item as a strict expected
       failure, so an item whose test passes fails the run until its entry
       is removed. The build lists and known issues of the top-level files
       are kept in one place of the shared bench code.
     - ``sbq_top_build.py`` (``TopBuilds``), used by every top-level test
       file, and the known-issue items of ``test_scheduler.py`` and
       ``test_engine.py``
   * - R44
     - The ``control`` bmc tasks of ``make formal`` ran at ``BUDGET`` 128,
       where no window is dispatched, so their properties on copies, results
       and masks held only vacuously.
     - medium
     - ``make formal`` runs the two path tasks at ``BUDGET`` 184, which
       reach A and B dispatches, final results, an abort and the releases of
       epochs 0 and 1 at depth 630. The bmc from free inputs (depth 32) and a
       cover task that must reach a dispatch to both engines and a decoded A
       result run in ``make formal-deep``.
     - ``control.sby`` tasks ``path_cover`` and ``path_hang_cover``
       (``make formal``), ``bmc`` and ``cover`` (``make formal-deep``)
   * - R45
     - The default engine failed global routing with 319 overflowing edges
       around the fusion unit's link tables, each folded over nine macros at
       eight words to a macro word. The RAM wrapper chose shapes and folds by
       area alone, and the read data of every lane of every macro crossed to
       one multiplexer.
     - medium
     - The read lanes of each macro tile are merged beside the macro, and
       the engine is placed at a lower utilization with a wider macro halo.
     - ``make pnr-engine`` at the default build, global routing with no
       overflow
   * - R46
     - Scheduler bench seed 35, four engines, d = 3. The checker sends
       A_0 X of one experiment back while every engine is idle, and its pick
       takes three engines. A_0 of a second experiment becomes ready 7 or 8
       cycles later, while the first window's issue runs, with 12 or 13
       cycles of room. It was released not decoded with an engine idle,
       against ``PickLatency`` (12), because the pick unit stayed busy until
       the issue ended.
     - low
     - The pick unit is free at its result, so the next pick runs while the
       issue does. A pick started during an issue does not see that issue's
       engines, a result that finds the issue still busy is picked again,
       and a cancelled issue restarts the pick in flight.
     - ``test_scheduler.py::test_ready_during_pick``, which failed at three
       of its points on the old RTL
   * - R47
     - ``test_top_stuck.py::test_stuck_fuse``, root-table bit 3 of engine 3
       held at 1, d = 11. With the step rule the root word holds each
       root's height beside its size, so the held bit is now a height bit.
       It changes only the step count, which no compared value holds, so
       the engine was never mismatched and not retired in 26 windows, while
       its own charge assertions fired.
     - medium
     - none yet. Folding the charged links into a compared value (the
       growth signature or the fusion checksum) would expose the fault.
     - ``test_top_stuck.py::test_stuck_fuse``, a strict expected failure
   * - R48
     - A weight-table write whose setup phase falls in the cycle in which a
       round 0 latches its bank must be refused. The refusal is decided from
       the round-0 header in that cycle, so a combinational path runs from
       ``s_axis_syn_tdata`` through ingest and the weight table into the
       register file's error flop, across three units whose layouts give
       each port a third of the period.
     - medium
     - Ingest passes the round-0 request to the table through a flop. The
       bank check, the latch and the count's increment happen together in
       the cycle after the header, and a write set up in that cycle is
       refused, so the path starts at flops of ingest and the table. A round
       0 whose bank is not loaded is rejected in that cycle and the rest of
       its packet is dropped. The interface specification's table of
       outcomes gives every offset.
     - ``test_weight_table.py::test_write_meets_latch``, each half set up
       from 4 cycles before to 4 after the header, and
       ``test_top_weights.py::test_round0_meets_writes``, from 3 before to
       3 after, with ``test_round0_length_drop`` for a latch and the length
       drop of its packet in one cycle. At the top the outcomes differ from
       all writes taken only in a build that takes circuit-level
       experiments. No timing run covers the path.
   * - R49
     - ``test_top_stuck.py::test_stuck_fuse`` in the coverage run on two
       cores. The simulator's output is block-buffered into the log, and a
       flush cut an assertion message of the faulted engine after
       ``sbq_top``, where a line of the test's own log followed. The check
       that only the faulted engine's assertions fire read that scope as
       outside the engine, and the strict expected failure failed.
     - low
     - A faulted run line-buffers the simulator's output through coreutils'
       ``libstdbuf``, and fails when that library is missing.
     - ``test_stuck_fuse``, an expected failure again with its log's 42,605
       assertion messages whole
   * - R50
     - ``pslverr_o`` is driven from a flop with no reset. It loads in every
       cycle, but its value before the first load with defined inputs is
       unknown, and control state must be reset under the coding rules.
     - low
     - The error flop, and the flop that marks a table write, are reset by
       the register file's internal reset. The read word stays a data flop.
     - ``test_top_regs.py::test_reset_pins_at_ports``, an access in the
       first open cycle after a core reset alone and after an APB reset
       alone, each with its ``pslverr``
   * - R51
     - A half 0 written to bank ``b`` and set up in the cycle of a
       circuit-level round-0 header completes in the latch cycle. It is
       taken after the check, so the round 0 latches the bank while the
       word's written bit is cleared, and ``WT_STATE`` shows the bank not
       loaded while an experiment uses it.
     - medium
     - A write that completes in the cycle in which a round 0 latches its
       bank is refused then. The latch comes from flops of ingest and the
       table, and the register file adds it to the error of the completing
       cycle and withholds the take, so both halves are refused in that
       cycle.
     - ``test_weight_table.py::test_write_meets_latch`` and
       ``test_top_weights.py::test_round0_meets_writes``, each half on both
       banks at every offset from the header, with the bank loaded while it
       is latched
   * - R52
     - ``D_MAX`` 3 two-engine build, d = 3, C = U = 1, ``BUDGET`` 160, ``L``
       560, rounds 1 to 300 back to back at 3 % faults. Epochs close every
       14 cycles (``R_MAX``), and the A windows of each epoch are released
       not decoded about 7 cycles after the close, while the frame needs
       48 cycles for the four sections of an epoch. The four-deep queue
       between the checker and the frame overflows, and a window's result
       is lost. The default build fails the same way at d = 11 (112 cycles
       per epoch against 18).
     - high
     - The frame keeps one slot per release entry and section, so no final
       result waits, and packs the waiting section of the record due first.
       The release spacing rule keeps release cycles ``REL_GAP`` =
       ``max(R_MAX, 8 * D_MAX + 28)`` apart, the frame's cycles for a
       four-section record at ``D_MAX``. The last section of a record is
       packed at most 158 cycles after its B or F deadline at ``D_MAX`` 17,
       inside ``Tail`` (interface specification, section *Spacing*).
     - * ``test_top_release.py::test_rounds_back_to_back`` at ``D_MAX`` 3
         and 11, every record at exactly ``L`` and equal to the model, which
         failed on the old RTL on both builds
       * ``test_record.py::burst_newest_first``, every release entry full
         and all final results newest record first
       * ``test_record.py::spacing_query`` and the hold monitor of
         ``test_top_release.py`` against ``REL_GAP``
   * - R53
     - A ``WT_DATA`` read set up in cycle ``s`` and abandoned by the master
       as ``presetn_i`` falls in ``s`` or ``s + 1``. The table word arrives
       with no access phase before the fence rises, and the assertion
       ``a_table_read_done`` fails, while the read is dropped and the reset
       proceeds correctly.
     - low
     - The assertion is disabled while the pin is low, like the other
       checks of the register file that depend on the master. No other
       assertion of the register file or the weight table lacks it.
     - ``test_top_regs.py::test_table_read_abandoned`` on the ``D_MAX`` 3
       two-engine and the default build, with the first transfers after
       the fence reading ``WT_ADDR`` 0 and ``WT_DATA`` 0
   * - R54
     - Round-0 packets back to back at d = 3, C = U = 2, each of one round
       and each aborting the experiment before it. The header of a round 0
       is admitted on four free window entries, its abort makes two F
       windows, and its own round event follows 8 cycles later with two
       entries free. The invariant that every event in process finds four
       free entries failed, although that round event creates no window.
     - low
     - The invariant states the room that the event in process needs: four
       entries at an A close, two at an end with no B window pending, none
       otherwise. The order proof uses it as before.
     - ``sched_order.sby`` task ``prove`` with the exact invariant, and
       ``test_scheduler.py::test_restart_room``, 40 restarts with each round
       0 sent 8 cycles after its abort and engines slow enough (300 cycles a
       window) that the F windows fill the table. ``a_room_busy`` fails on
       the old invariant and holds on the exact one
   * - R55
     - ``rst_ni`` falls, from a source not timed to ``clk_i``, inside the
       aperture of an edge in which the checker reports a window. The pin
       gated the counter, status and ``LAST_ERR`` events, the streams,
       ``flip_strobe_o``, the internal ``cmt_tready`` and the refusals of
       ``ENG_RETIRE`` and the table combinationally, and ``presetn_i`` gated
       ``irq_o``, so a counter could keep a mix of two values through the
       core reset and a port could be seen differently on both sides.
     - high
     - The pins reach the ports and the register file only through the
       fences, flops of the reset controllers on ``clk_i``. The streams and
       the strobe close at ``f + 3``, ``irq_o`` is low while the register
       file is fenced, and the reset pins are asynchronous inputs with no
       timed path. The few cycles at power-up before a controller's state
       is defined are a stated limit of the interface specification.
     - ``test_top_regs.py::test_reset_pins_at_ports``, the ports in the
       cycle a pin falls and the next six, and the late event of that cycle
       counted
   * - R56
     - The port constraints took the minimum input delay of 300 ps from the
       far side's clock insertion at the slow corner and applied it in the
       fast-corner hold check, while the outputs assumed a far side whose
       clock is not late, and the output hold of 20 ps was written as
       ``set_output_delay -min 20``, which checks a hold of -20 ps. No one
       far side matched both, so one of the two port hold checks was
       optimistic.
     - medium
     - Both minimum delays come from one model of the far side at the hold
       corner: its clock arrives 60 ps after the edge at the block's clock
       pin (every unit laid out has 63 ps or more), an input changes no
       earlier than that plus a clock-to-output of 20 ps, and an output
       holds until that plus a hold of 20 ps, written as a minimum output
       delay of -80 ps. Hold repair may add buffers up to half the
       instances, because units whose inputs are registered almost directly
       need two or three hold buffers per input bit.
     - the layouts of ``make pnr`` listed in the verification report,
       section *Layout*, each checked at both corners with these delays
   * - R57
     - Verilator's ``SYNCASYNCNET`` was waived for every file, so a new use
       of a reset as data in the design would pass lint. The waiver covered
       the assertions and one use in the top, the configuration held for
       the core loaded with the APB internal reset as its enable.
     - low
     - The top takes that enable from a flop of the APB controller that
       repeats its internal reset. The waiver covers only the sampling of
       the two internal resets by assertions, and ``make lint`` checks every
       build once more without assertions and without a waiver for a reset
       used as data.
     - ``make lint`` on every build

Review of the step rule and the circuit-level graph
===================================================

The step rule of the decoding engine reference, the layout of the block unit
by unit and the circuit-level graph were reviewed by a reviewer who took no
part in them. C6 was found while the circuit-level graph was derived. C7 to
C11 come from a reading of the finished feature, against its specification,
by a reviewer who took no part in it, C12 from the fix of C7, C13 from a
probe assertion on the RAM wrapper's macro words, run across the CI suite,
and C14 to C16 from a random stress of the dispatch beside slab streams on
the scheduler bench.

.. list-table:: Findings on the step rule and the circuit-level graph
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - Circuit mode at d = 11. ``A_k`` X and Z become ready in one cycle and
       each needs a 72-word weight slab from one table read port, so Z waits
       72 cycles beyond its charged load, and an overflow Z window reaches
       the cycle backstop on two healthy engines.
     - high
     - One weight table per basis, holding both banks, read with that
       basis's round-buffer port at dispatch.
       The scheduler keeps one issue stage, which issues one window per
       pick. The pick of the second A window starts while the first one's
       issue runs, so the two are dispatched at most a pick and an issue
       apart (8 cycles) and their slab streams overlap. A second
       issue stage would dispatch both in one cycle but would need a second
       record read, launch and engine choice in one cycle, for a gain of 7
       cycles inside ``PickLatency``.
     - * ``test_top_circuit.py::test_both_bases_overflow``, d = 5, an A
         window of each basis overflowing at once, every record at exactly
         ``L`` and equal to the model, no backstop
       * ``test_top_dispatch.py::test_both_bases_side_by_side``, d = 11, both
         A windows closed on one beat and overflowing, every copy taken in
         one cycle on the engines' ports, Z within a pick and an issue of
         X and inside X's slab stream, each stream without a gap
       * ``test_scheduler.py::test_slab_both_bases`` and ``test_slab_need``
       * ``test_slab_feed.py``, the slab stream of each basis
   * - C2
     - A fusion pass admitted near the limit runs its fusions to the limit
       and leaves tree edges unpeeled, so the result is late or even
       clusters stay unpeeled. A reservation for the whole fusion queue at
       its worst case refuses ordinary passes.
     - high
     - Every link that a find follows is a counted step, charged at the
       height of the root it reaches. A fusion-queue entry is taken only
       while its worst case, the peel of every tree edge so far and its own
       and the finish fit, and a growth visit likewise. A failed check ends
       growth and fusion, and peeling follows on time. The model applies the
       same rule.
     - * ``test_engine.py::test_engine_case`` with the three deep cases and
         the ten ``engine_search_*`` cases
       * ``make engine-search``, 10,200 windows at ``D_MAX`` 5, 11 and 17,
         200 of them on the engine bench, no cycle past its step count
       * ``test_top_dense.py``, dense d = 11 experiments on four engines
       * ``test_model.py``, the limit checks worked by hand
   * - C3
     - Steps costed only at their issue interval miss the fill and drain of
       each pass, so a window of many passes runs hundreds of cycles past its
       count.
     - medium
     - The start of a growth pass (``CostGrowPass``) and of a fusion pass
       (``CostFusePass``) are steps at their fill and drain cost, derived in
       the decoding engine reference.
     - * the runs of C2, with the engine's assertion that the cycles used
         never pass the step count
       * ``test_engine_smoke.py::test_step_costs``
   * - C4
     - (a) A weight bank written for d = 7 rows only is taken as loaded by a
       d = 11 experiment. (b) An APB write to a bank completes in the cycle
       in which round 0 latches it. (c) Two experiments of different ``L``
       share a bank, and a one-bit in-use flag clears at the first one's
       last release.
     - medium
     - A bank is loaded once every word for every row of ``D_MAX`` has been
       written since it was last cleared. A count of live experiments per
       bank, cleared by a core reset. Latch, loaded check and count in one
       cycle, with a write to that bank in that cycle refused.
     - * weight table bench (``test_weight_table.py``): a partial load then
         a round 0, a write of each half set up from 4 cycles before to 4
         after a round 0, two experiments on one bank released out of order,
         counts cleared by a core reset, loaded state cleared by an APB reset
       * ``test_top_weights.py::test_round0_meets_writes``, both banks
       * ``test_top_circuit.py``: ``test_partial_load``,
         ``test_bank_two_latencies`` and ``test_write_round0_offsets``
   * - C5
     - Laying the ``D_MAX`` 5 two-engine build out unit by unit routes no
       net between units, so a path such as ``s_axis_syn_tready`` at a
       closing beat, which depends on state in the release timer and the
       round buffer, is timed by no layout.
     - medium
     - Not adopted as a whole-top layout, because a flat top does not fit
       24 GB. Each unit's constraints give every port a third of the period,
       and the synthesis of the top reports its worst path between two units.
     - ``make synth`` (``syn/timing.tcl``, worst path between two units of
       the top), and every unit's layout at both corners
   * - C6
     - With the CNOT order of the decoding engine reference, a hook fault of
       a Z ancilla flips the X plaquette at ``(i - 1, j)`` in round
       ``t - 1`` and the one at ``(i + 1, j)`` in round ``t``, so the hook
       edge runs along a, b and t together, not in the (a, b) face as the
       plan had it.
     - low
     - The specification gives the hook edge as the (a, b, t) diagonal. The
       bulk stays degree 12 with one forward direction per pattern of
       nonzero coordinates, so the bank rule of the engine still holds.
     - ``test_model_circuit.py``, which traces every single fault through
       the circuit and compares the edges with the model's
   * - C7
     - A B window of the X basis is dispatched at cycle ``s`` at d = 11, and
       its slab stream holds the X port to ``s + 75``. ``A_k+1`` X and Z
       close at ``s + 10``, X is taken first on the tie, and the one issue
       stage waits for the X port, so ``A_k+1`` Z, whose port is free, is
       dispatched about 66 cycles late (165 at ``D_MAX`` 17).
     - medium
     - Closed. The port of a basis is held from the pick result of a
       circuit-level window to the end of its slab stream, and a pick passes
       over every window whose port is held, so the issue stage never waits
       for a slab stream. The issue stage asserts it, and the scheduler
       asserts that every window is dispatched within ``PickLatency`` of the
       start of its pick. A defect stream is not a hold, because
       ``PickLatency`` covers the wait for it.
     - ``test_scheduler.py::test_other_basis_port``, A_0 X of a circuit-level
       experiment streaming its slab at ``D_MAX`` while A_0 X and Z of a
       second one become ready at 14 offsets, Z dispatched within
       ``PickLatency`` and 8 qualify cycles of its close. It fails on the
       RTL before the fix (Z 37 cycles late at the first offset) and passes
       after it. The issue stage's assertion ``a_issue_port_unheld`` holds in
       every scheduler test, and its formal twin ``issue_port_unheld`` in
       ``control.sby`` task ``path_circuit_cover``, with both slab feeds. At
       the top, ``test_top_dispatch.py``: ``test_stream_other_basis`` (the
       case above at ``D_MAX`` 11) and ``test_dense_circuit_pool``, which
       find no cycle in which a ready window waits behind the other basis's
       port, and ``a_pick_latency`` in every top-level test
   * - C8
     - The top-level circuit tests kept every case as a strict expected
       failure for a rejected round 0 after circuit mode was enabled, so the
       passing cases failed CI and no failure gave its real reason.
     - high
     - The marks were removed, and a check compares the tests' known-issue
       list with the package.
     - ``test_review_circuit.py::test_circuit_known_issues_match_build``
   * - C9
     - The table bench of ``test_top_weights.py`` latched a bank without its
       slab, so the model could not predict the records of the experiment
       (``test_round0_length_drop``, ``test_round0_meets_writes``).
     - high
     - The bench records the slab of the bank it latches.
     - both tests
   * - C10
     - A round 0 whose packet fails its length check in the latch cycle gave
       its bank back twice in the circuit bench's table model, so the model's
       count went to -1 and expected a refusal of a write that the
       specification takes. The round-0 offset table of the circuit tests
       was one cycle off from the interface specification.
     - medium
     - The give-back is made once, and the offset table follows the
       interface specification's table of requests that meet on the table.
     - ``test_top_circuit.py``: ``test_round0_length`` and
       ``test_write_round0_offsets``
   * - C11
     - The README's known issues still said that the engines do not decode
       circuit mode, that the dispatch need lacks the slab load and that the
       path of design review R48 exists.
     - low
     - The list was rewritten for this tree.
     - reading of the README

   * - C12
     - (a) A circuit-level window picked while a slab stream of its own basis
       holds the port waits up to the stream's length plus 3 cycles, past
       the 4 port cycles of ``PickLatency``. Near its latest dispatch cycle
       the issue is then cancelled and the window released not decoded,
       though it would have been dispatched without the stream. (b) The
       first fix passed phenomenological windows over as well, so one behind
       the stream of a circuit-level experiment in flight was released not
       decoded near its latest dispatch cycle. (c) A circuit-level window
       that one stream had passed over was passed over again by the stream
       of a window of its basis that joined the queue during the first
       stream with an earlier deadline, and used more than its ``SlabWait``.
     - medium
     - The pick passes over a held port (C7), for circuit-level windows
       only. A phenomenological window needs only its defect stream, and its
       port takes its request beside a running slab stream. A circuit-level
       window's latest dispatch cycle lies ``SlabWait`` (``VPL + 14``) cycles
       before its deadline less its need, and a window that a hold passed
       over while it had room keeps those cycles. Passed-over windows are
       picked on their port in the order in which they were passed over,
       ahead of the circuit-level windows that no hold passed over, so a
       window that no other passed-over window precedes is dispatched within
       its ``SlabWait``. Windows passed over together still wait for each
       other's streams, which ``SlabWait`` does not cover (a known issue).
     - ``test_scheduler.py``: ``test_slab_hold_circuit``, a sweep of margins
       before the target's latest dispatch cycle with and without a d = 5
       slab stream of an earlier window on the port, where the target must
       be decoded behind the stream wherever it is decoded without it. It
       fails on the RTL before (a)'s fix (margins -4 and -2).
       ``test_slab_hold_phen``, the same for a phenomenological target,
       which must also go out beside the stream, fails before (b)'s fix at
       margins 28 to 36. ``test_slab_hold_twice``, the same with a third
       window that becomes ready during the stream, 4 cycles ahead of the
       target's deadline, fails before (c)'s fix at margins 20 to 40. All
       three pass after the fixes. The assertions ``a_passed_first`` and
       ``a_issue_port_unheld`` hold in every scheduler test, and
       ``a_request_slab_free`` in every top-level test
   * - C13
     - A probe assertion that no macro-shaped ``sbq_ram_1r1w`` reads and
       writes one macro word in a cycle fired across ``make test``, most
       often in the peeling unit's state banks, and also in the fusion
       unit's link and root tables, the growth evaluator's support banks,
       the growth feed's queue, the scheduler's record RAM and the
       checker's copy RAMs. The platform views leave such a read undefined,
       and with folded words a read of one lane while another lane of the
       same macro word is written collides at the macro even where a client
       forwards writes on full addresses, so silicon can differ from
       simulation.
     - high
     - Every macro-shaped instance, in the flop branch and the macro
       branch alike, holds each write for one cycle in a write stage and
       writes it from there to the storage, or, when its macro word is read
       in that cycle, parks it in a one-word write buffer. Later writes to
       that word merge into the buffer lane by lane, the buffer is written
       back in a cycle that reads another word and in which the stage has
       nothing for the storage, and reads of staged or buffered lanes are
       served from a registered overlay. The read data are unchanged. The
       storage's write pins are driven from the stage and buffer flops, so
       no client path and no input port reaches them through the write
       decision. A first version parked the incoming write directly: its
       decision lay on the client's write path, ``make synth-full`` failed at
       -254.3 ps into a peeling state bank, and in the checker's layout the
       copy RAMs' write data came from input ports and failed hold. The
       stage's and buffer's valid flags are reset with the client's own
       reset (the weight table's with the register file's, which clears its
       written bits), and a staged or parked write is dropped as that reset
       falls, because every client treats its RAM as unwritten after its
       reset. A version without that reset left the flag unknown at gate
       level, where a RAM read in every cycle never cleared it, and
       ``make gls`` failed on an unknown ``s_axis_syn_tready``.
     - * the wrapper's ``storage_word_collision`` assertion in every
         macro-shaped instance, in every test of ``make test``
       * ``test_wrappers.py::ram_1r1w_collisions``, same-word and lane
         collisions back to back against a reference memory, on the flop
         build and the four macro builds, whose fakeregfile model returns
         an unknown word for a read of the word written at the same edge
       * ``mutant_M12.sby`` prove, with the support banks' buffers in the
         miter
       * ``ram_1r1w.sby``, read data against a shadow array and no storage
         collision, unbounded in three macro shapes of the flop branch
       * ``make soak-engine`` and ``make soak-engine-circuit`` with the
         assertion on
       * ``make synth-full`` at +157.4 ps and ``make pnr-checker
         SBQ_DMAX=5 SBQ_ENGINES=2`` with positive hold slack at both corners
   * - C14
     - Seed 2, case 106 of ``test_slab_random``: every engine is disabled
       while a circuit-level B_0 X of a d = 3 experiment is in its pick or
       issue. (a) The cancelled issue came back behind the windows of its
       basis that its own hold had passed over, though no slab stream
       followed, and those windows went out first. (b) A passed-over window
       that waited through the disabled engines kept every later window of
       its basis out of the pick, an earlier deadline included. B_0 X was
       released not decoded with 16 cycles of room, and B_0 Z of the same
       deadline was dispatched in its place.
     - medium
     - A cancelled issue clears the pass state of the windows that its hold
       alone passed over, and the cancelled window keeps its own place in
       the pass order while its issue runs. A passed-over window that a pick
       finds with no idle engine leaves the pass order and is picked by
       deadline, keeping its ``SlabWait`` room.
     - ``test_scheduler.py``: ``test_slab_dropped_issue``, a sweep of cuts
       after B_0 and F_1 of both bases become ready, fails at cuts 8 to 14
       before the fix and passes after it. ``test_slab_random`` at seeds 1
       to 22, and ``a_passed_first`` in every scheduler test
   * - C15
     - Seed 21, case 350 of ``test_slab_random``: every engine comes back
       after 264 cycles off, and ``a_pick_latency`` fires on the dispatch of
       a circuit-level X window 13 cycles after its pick started. Five
       windows that had run out of room while the engines were away were
       released not decoded in the cycles in which the issue could fire,
       because that release and a dispatch share the launch toward the
       checker, and each release delayed the dispatch by a cycle. The RTL
       before C12 fails the same way.
     - medium
     - The window released not decoded is chosen a cycle ahead into a
       register, and it is launched only in a cycle in which the issue
       stage is idle and the pick and the qualify stage leave the record
       port free, so it never meets a fire cycle. The dispatch does not wait
       for such a release. The assertion ``a_undecoded_apart`` states that
       invariant, and ``a_choice_held`` (proved as ``f_choice_held``) states
       that the chosen window is still ready and not yet launched when it
       is used.
     - ``test_slab_random`` at seed 21 fails before the fix and passes after
       it, and ``a_pick_latency``, ``a_undecoded_apart`` and
       ``a_choice_held`` hold in every scheduler test
   * - C16
     - Seed 3, case 115 of ``test_slab_random``: a phenomenological F_1 Z
       of a d = 5 experiment, more than ``WaitMargin`` from its latest
       dispatch cycle, was dispatched 29 cycles after it could be picked
       against the bench's 24. Two picks found one engine idle and one
       scrubbing and ended without a dispatch, as the share rule asks of a
       window with that room, and between them a circuit-level F_2 X of
       the other basis with an earlier deadline was picked as its port hold
       ended. The bench allowed 4 cycles of scrub for such a wait, not the
       pick in flight, and the specification gave no bound.
     - low
     - None in the RTL, which follows the share rule. The interface
       specification states that a window waiting for scrubbing engines can
       be dispatched up to a pick after they are idle, and the bench judges
       such a window from the end of a pick started after the last cycle in
       which it saw fewer than two engines idle and one scrubbing.
     - ``test_slab_random`` at seed 3, and seeds 1 to 22

Review of erasure and leakage flags
===================================

The plan of erasure and leakage flags was reviewed, before any unit was
designed, by a reviewer who had only the requirements and the plan, which
gave E1 to E4. E5 to E7 were found while the specification was derived from
the plan. Defaults as in the first table. The model tests named below are
written and pass. The other tests are planned and not yet written, because
no unit decodes flags.

.. list-table:: Findings on erasure and leakage flags
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - E1
     - ``D_MAX`` 17 at d = 17, a burst flags every qubit of a whole A window,
       22,083 erased edges per basis. The dispatch need counted only the 357
       flag beats, the loader took at least 11,042 cycles before the first
       fusion entry was checked, and at ``D_MAX`` 11 eleven fully flagged
       rounds overflowed the fusion queue of 1,980 entries. A 64-flag beat
       arrives in one cycle but takes up to 32 cycles to convert. The cycle
       backstop or a deadline abort fired on healthy engines, and two such
       epochs retired them.
     - high
     - Each engine writes the flag words into a flag store at stream rate.
       The first pass walks the store, turns flags into erased edges and
       unites them directly, without the fusion queue. Each edge is charged
       ``CostErase`` plus its links and is taken only under the limit check
       with ``EraseMax``. An edge not taken is never written complete, and
       the window overflows.
     - model: ``test_fully_flagged_window``, every flag of an A window at
       ``D_MAX`` 11 and 17 in both graphs, overflow in the first pass within
       the limit. ``test_top_flags.py``: ``test_every_flag`` at ``D_MAX`` 11
       and 17, written and skipped while ``FlagsDecode`` is cleared. Planned,
       not yet written: an engine bench case of the same windows
   * - E2
     - d = 3, C = U = 3. A data error on qubit ``(0, 0)`` in round 5 and a
       measurement flag on ``(1, 1)`` in round 5. ``B_0`` (layers 3 to 5,
       closed above) turned the flag into an edge from layer 5 to the layer
       above, which its graph does not hold, flagged the cluster as boundary
       and corrected an edge that it does not commit. No window committed
       ``(0, 0)``, and the model, written from the same text, agreed.
     - high
     - A window erases an edge only where its own graph holds it and drops
       a flag whose edge lies outside it. ``A_1`` erases the same time edge,
       which it commits.
     - model: ``test_review_e2_measurement_flag_top_of_closed_window`` and
       ``test_review_e2_circuit``, each window's corrections checked to
       reproduce its defects. ``test_top_flags.py``: ``test_review_e2``,
       written and skipped while ``FlagsDecode`` is cleared
   * - E3
     - d = 11 with flags (7-beat packets), and software has written
       ``FLAGS.enable`` = 0 for the next experiment. A core reset cuts a
       packet at beat 4. Beats 4 to 6, mostly zero flag words, pass the
       3-beat length check as a round 0, start an experiment, abort at the
       next real header and release a spurious record and strobe. A change of
       d does the same without flags, at lower odds.
     - medium
     - Every header beat carries ``s_axis_syn_tuser[0]``, with or without
       flags. A beat without it where a header is expected is dropped, a run
       of such beats counting as one dropped packet, and a marked beat
       inside a packet is a length error.
     - ``test_ingest.py``: ``test_header_marker`` (runs of unmarked beats in
       and out of experiments, marked payload beats) and
       ``test_flags_reject``. ``test_top_flags.py``: ``test_marker`` and
       ``test_reset_cut_distance`` (a core reset at every beat of a packet,
       d changed in the shadow registers), and ``test_reset_cut_flags`` (the
       same for flagged packets with ``FLAGS.enable`` changed), written and
       skipped while ``FlagsDecode`` is cleared
   * - E4
     - d = 5 at the scaled ``BUDGET`` of 920. One interior qubit flagged in
       all 15 rounds of an A window makes 15 even two-vertex clusters, whose
       30 ends, put on the frontier, are visited every pass at 4 cycles
       each. A window whose lone defect needs four passes spends about 620 of
       its 920 cycles on a region that cannot change its result, so flags
       would decode worse than zeroed flags.
     - medium
     - The first pass puts no vertex on the frontier. The visit of an active
       vertex treats a complete edge to an unvisited far end as an edge that
       has just reached its weight, without a fusion entry, so a growing
       cluster spreads through a flagged region one edge per pass and a
       region it does not reach costs nothing.
     - model: ``test_review_e4_long_flag_beside_a_lone_defect`` and
       ``test_sanity_flags_below_zeroed`` (d = 5, both graphs). Planned, not
       yet written: an engine step-count case of a long-flagged qubit beside
       a lone defect, and the decoding sanity run with flags on the RTL
       against the same syndromes with the flag sections zeroed
   * - E5
     - d = 17 on the ``D_MAX`` 17 build. The flag stream of ``A_k`` X
       follows its defect stream on the X port for 357 beats. A window of
       the X basis picked meanwhile (a window queued again after a
       retirement, or the first window of the next experiment) waits for the
       stream at its port, up to 357 cycles past the 4 port cycles of
       ``PickLatency``, and is released not decoded near its latest dispatch
       cycle, as design review C7 and C12 found for slab streams.
     - medium
     - The flag stream runs on its own input beside the defect stream, from
       a flag array with its own read port. A window without flags loads
       beside a running flag stream. A flag stream holds its port for
       windows with flags only, which a pick passes over by the rules of the
       slab hold, and such a window keeps ``FlagWait`` cycles for one hold.
     - planned, not yet written: scheduler bench cases of a window with and
       without flags behind a flag stream at every margin to its latest
       dispatch cycle, as ``test_slab_hold_circuit`` and
       ``test_slab_hold_phen`` do for slab streams
   * - E6
     - Circuit mode, qubit ``(0, 0)`` of the X basis flagged in round ``t``.
       Its one X plaquette ``(1, 1)`` acts on it in CNOT layer 1, so a fault
       after layer 2 of round ``t`` is seen in round ``t + 1``, on the space
       edge of the qubit in layer ``t + 1``, which a rule that erases only
       the space edge of layer ``t`` and a diagonal leaves at full weight.
     - low
     - The mid-round edge of a boundary qubit whose plaquette acts first is
       its space edge in layer ``t + 1``, and the flag erases it.
     - model: ``test_circuit_erased_edges_hold_the_faults``, which traces a
       fault before CNOT layer 1 and one after CNOT layer 2 on every qubit of
       d = 3 and 5 through the circuit and finds each on an edge erased by
       the qubit's flag
   * - E7
     - Circuit mode, d = 3, C = U = 3. Qubit ``(0, 0)`` of the X basis is
       flagged in round 2 and gets an error after CNOT layer 2, which
       plaquette ``(1, 1)`` sees in round 3, on the qubit's space edge of
       layer 3. ``B_0`` (layers 3 to 5) commits that edge, but the flag of
       round 2 lies below ``B_0`` and is not in its flag stream, so ``B_0``
       decodes the edge at its full weight. ``A_0`` erases the edge but does
       not commit it. F windows meet the same case at their lower side.
     - low
     - None. The edge keeps its weight in ``B_k``, which only weakens the
       decoding of that rare fault. Carrying the round below every window
       closed below would add a layer of words to its stream and a second
       kind of layer to the first pass.
     - model: ``test_review_e7_mid_round_edge_below_b_window``, which finds
       the edge at its full weight 2 in ``B_0`` and erased in ``A_0``
