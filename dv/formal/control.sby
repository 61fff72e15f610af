# =============================================================================
# control.sby : epoch release cycle and window order, D_MAX 3, two engines
# =============================================================================

# Inside: scheduler, the two slab feeds, duplicate checker, handoff and
# release timer as built, with two abstract engines that finish at a free
# cycle after the last word of their slab or one cycle after an abort and
# may never finish on their own, with free results. As in the top, a port
# takes a request once its round-buffer port is free, the scheduler keeps a
# circuit-level request off a running slab stream, and the feed reads the
# weight bank that the window's experiment latched (table words are tied to
# zero). Assumed: round events of d = 3
# rounds at least two cycles apart (two-beat packets sent back to back), C
# and U free from 1 to 3 and either graph and weight bank per experiment,
# BUDGET 232 and L = 704 (2 * BUDGET + Tail, the least legal L for it), an
# event only when ingest
# would admit its header (free window and release entries), closing beats at
# least R_MAX = 14 cycles apart, every engine enabled, no retirement request,
# and a sink that is always ready. The frame and the record body are left
# out.
#
# Properties: each epoch reserved once at T_close + L, B and F launches and
# the B dispatch after their crossing masks, every handed-off mask written
# once into a held B or F slot, every counted copy's result taken once by the
# checker, one final result per launch after its copies, every launched
# window's final result by its deadline plus 16 cycles, no circuit-level
# request on a port whose slab stream runs, no circuit-level issue waiting on
# a port that a slab stream holds (issue_port_unheld, as a_issue_port_unheld
# in the issue stage), and the
# scheduler's table times in 22 bits equal to their full values where they
# are read.
#
# Assumptions and what discharges them:
#   admission, closing beats R_MAX apart  epoch.sby prove_count (count) and
#                                         spacing_a..e (spacing), with one L
#                                         per run and six release entries at
#                                         most, which epoch.sby assumes
#   events of one experiment in order     sbq_ingest as built, in epoch.sby
#   engines, enables, sink, round buffer  free or fixed inputs, nothing to
#                                         discharge
#
# make formal runs path_cover, path_hang_cover and path_circuit_cover, and
# make formal-deep runs bmc and cover. A window is dispatched only when its
# limit covers the fixed need of 144 cycles, so at the smallest legal BUDGET
# (128) every window is released not decoded and the properties on copies,
# results and masks would hold only vacuously. The phenomenological paths
# therefore run at BUDGET 184 and L = 608. A circuit-level window needs its
# slab load (8 cycles at d = 3) and SlabWait (22 cycles) more, so
# path_circuit_cover and the free tasks run at BUDGET 232 and L = 704. bmc
# and cover have not been run since the slab feeds and the circuit-level
# graph were added, so their figures below are from the phenomenological
# harness.
#
# bmc checks the properties from the free inputs to depth 32, which holds the
# first A dispatch (step 21 at the earliest) and its final result (step 30).
# cover must reach, from the free inputs within 32 steps, the reservation of
# epoch 1 and of a final epoch (step 8), an A dispatch and a dispatch to both
# engines (step 21) and the decoded final result of an A window (step 30).
# On a shared machine, cover took 13 minutes with btormc under a load of
# 15 to 25, and bmc 28 minutes with smtbmc bitwuzla under a load of about 8
# (yices took 37 minutes to step 26 and btormc 19 minutes to step 18), too
# long for CI. A B or F dispatch comes at step 65 at
# the earliest and a release at step 611, far past what a run from free
# inputs reaches, so the path tasks, which reach both, stand for them in CI.
#
# The path tasks follow one experiment of C = U = 1, rounds 0 to 3 at the
# first cycle the admission rules allow, a round buffer that is always ready
# and equal empty results, with BUDGET = 184 and L = 608, the least legal L
# for it. In path_cover the engines finish in the cycle after their
# dispatch, and in path_hang_cover they never finish, so every copy is
# aborted at its deadline. Every input that matters is a constant, the units
# are reset from the first cycle and registers without reset start at zero,
# so the run has one trace and no free value in any frame.
#
# On that trace every assertion above is assumed, and path_reached fails in
# the release of epoch 1 (B_0 and A_1) only after an A dispatch, an A final
# result, a B dispatch, a B final result, the release of epoch 0 and, in
# path_hang_cover, an abort. The tasks expect that failure. Because the trace
# is unique, abc bmc3 finds it only when every assertion holds in every step
# up to it, so a failing assertion or a missing event fails the task. sby
# then replays the trace in the Yosys simulator, which checks the assumed
# assertions again. f_after_lower is never enabled, because the path has no
# F window. The path is not run in cover mode, because sby drops the
# assertions there unless cover_assert is set. With the constants of
# L = 624 and BUDGET = 192, smtbmc with yices took about 5 s a step by step
# 78, its replay of a 640-step trace needed more than 4 GB, and btormc in
# cover mode reached the A and B events within 2 minutes but not the
# release of epoch 0 at step 628 within 20 minutes.
#
# A_0 closes with the round 1 beat of cycle 2 and A_1 with the round 3 beat
# of cycle 16, which the 14-cycle spacing from cycle 2 holds back. The first
# pick starts in cycle 12, once both A_0 entries have qualified, and A_0 X is
# dispatched in cycle 20 (step 21), 22 cycles before its latest dispatch
# cycle of 186 - 144. BUDGET 184 was the least that dispatches all four A
# windows in path_cover while a pick still waited for every window in
# qualify, because the pick of A_1 Z then started exactly PickLatency before
# its latest dispatch cycle. It has not been searched again since an urgent
# window stopped waiting. Events by step (cycle + 1):
#
#   event                      path_cover           path_hang_cover
#   A dispatch                 21 (A_0 X)           21 (A_0 X)
#   A final result             30 (A_0 X)           56 (A_1 X not decoded)
#   B dispatch                 65 (B_0 X, 2 copies) 211 (B_0 X)
#   B final result             74 (B_0 X)           393 (B_0 X, copy aborted)
#   abort                      none                 187 (A_0 X and Z)
#   epoch 0 released           611                  611
#   epoch 1 released           625                  625
#   path_reached fails         626                  626
#
# The depth of 630 holds that failure with three steps to spare. Each task
# took about 100 s on an idle machine, of which abc took 7 s and the
# simulator replay 30 s. With the slab feeds in, under a load of about 40 on
# eight cores, they took 126 s and 76 s of wall time (66 s and 65 s of
# process time).
#
# path_circuit_cover follows the same experiment in circuit mode with
# weight bank 1, at BUDGET 232 and L = 704, with engines that finish in the
# cycle after the last word of their slab. path_reached then also needs a
# ready window that the pick passes over because a slab stream holds its
# port (step 26) and a dispatch while the other basis's slab stream runs
# (step 43, A_1 X beside the stream of A_0 Z). Events by step: A dispatch 21
# (A_0 X), A final result 40, B dispatch 77, B final result 96, epoch 0
# released 707, epoch 1 released 721, path_reached fails at step 722. The
# depth of 730 holds it with seven steps to spare. It took 83 s of wall
# time (67 s of process time) under a load of about 40.

[tasks]
bmc: free
cover: free
path_cover: path fast phen
path_hang_cover: path hang phen
path_circuit_cover: path circuit

[options]
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32
path: mode bmc
phen: depth 630
circuit: depth 730
path: expect fail
path: vcd_sim on
bmc: timeout 3600
cover: timeout 3600
path: timeout 1200

[engines]
bmc: smtbmc bitwuzla
cover: btor btormc
path: abc bmc3

[script]
free: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_slab_feed.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
fast: read_slang -DSYNTHESIS -DSBQ_CONTROL_DEEP -DSBQ_CONTROL_PHEN sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_slab_feed.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
circuit: read_slang -DSYNTHESIS -DSBQ_CONTROL_DEEP sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_slab_feed.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
hang: read_slang -DSYNTHESIS -DSBQ_CONTROL_DEEP -DSBQ_CONTROL_HANG -DSBQ_CONTROL_PHEN sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_slab_feed.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
prep -top sbq_control_formal
async2sync
memory_map
opt -fast
# the path tasks start registers that have no reset at zero and tie
# undefined bits to zero, so the fixed path has one trace
path: flatten
path: memory_map -formal
path: techmap
path: opt -fast
path: setundef -zero -init
path: opt_clean
# on the path every check but path_reached is assumed, see above
path: chformal -assert2assume sbq_control_formal/* sbq_control_formal/path_reached %d

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_fifo.sv
rtl/sbq_sched_edf.sv
rtl/sbq_sched_engines.sv
rtl/sbq_sched_issue.sv
rtl/sbq_sched_pick.sv
rtl/sbq_sched_qualify.sv
rtl/sbq_sched_records.sv
rtl/sbq_sched_table.sv
rtl/sbq_sched_windows.sv
rtl/sbq_scheduler.sv
rtl/sbq_slab_feed.sv
rtl/sbq_checker_verdict.sv
rtl/sbq_checker.sv
rtl/sbq_handoff.sv
rtl/sbq_release.sv
dv/formal/sbq_engine_abstract.sv
dv/formal/sbq_control_formal.sv
