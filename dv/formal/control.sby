# =============================================================================
# control.sby : epoch release cycle and window order, D_MAX 3, two engines
# =============================================================================

# Inside: scheduler, duplicate checker, handoff and release timer as built,
# with two abstract engines that finish at a free cycle or one cycle after an
# abort and may never finish on their own, with free results. Assumed: round
# events of d = 3 rounds at least two cycles apart (two-beat packets sent back
# to back), C and U free from 1 to 3 per experiment, the smallest legal L
# (496) and BUDGET (128), an event only when ingest would admit its header
# (free window and release entries), closing beats at least R_MAX = 14 cycles
# apart, every engine enabled, no retirement request, and a sink that is
# always ready. The frame and the record body are left out.
#
# Properties: each epoch reserved once at T_close + L, B and F launches and
# the B dispatch after their crossing masks, every handed-off mask written
# once into a held B or F slot, every counted copy's result taken once by the
# checker, one final result per launch after its copies, every launched
# window's final result by its deadline plus 16 cycles, and the scheduler's
# table times in 22 bits equal to their full values where they are read.
#
# Assumptions and what discharges them:
#   admission, closing beats R_MAX apart  epoch.sby prove_count (count),
#                                         prove_spacing (spacing, undecided
#                                         so far, one L per run)
#   events of one experiment in order     sbq_ingest as built, in epoch.sby
#   engines, enables, sink, round buffer  free or fixed inputs, nothing to
#                                         discharge
#
# bmc is bounded, depth 16. With C = U = 3 an epoch is six rounds, so the
# depth holds one whole epoch and its reservation. Dispatch comes later than
# step 16, so the properties on copies, final results and handoff are not
# exercised by this depth.
#
# deep, reach and reach_a follow one experiment of C = U = 1, rounds 0 to 3
# at the first cycle the admission rules allow, engines that finish in the
# cycle after their dispatch with equal empty results, and a round buffer
# that is always ready, which fixes one path through the control. reach
# carries the negation of the release of epoch 1 (B_0 and A_1) after B_0's
# final result as an assertion and expects it to fail, deep checks every
# property to depth 530 on the same path, and reach_a expects the negation
# of an A window's final result to fail, which it does at step 22, so the
# path is not cut short by the assumptions. On abc bmc3 the path slowed to
# 15 s a step past step 40, so deep and reach have not been run to their
# depth. All three stay outside make formal.

[tasks]
bmc
deep
reach
reach_a
cover

[options]
bmc: mode bmc
bmc: depth 16
deep: mode bmc
deep: depth 530
reach: mode bmc
reach: depth 530
reach: expect fail
reach_a: mode bmc
reach_a: depth 30
reach_a: expect fail
cover: mode cover
cover: depth 40
bmc: timeout 600
deep: timeout 14400
reach: timeout 14400
reach_a: timeout 1800
cover: timeout 600

[engines]
bmc: smtbmc yices
deep: abc bmc3
reach: abc bmc3
reach_a: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
cover: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
deep: read_slang -DSYNTHESIS -DSBQ_CONTROL_DEEP sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
reach: read_slang -DSYNTHESIS -DSBQ_CONTROL_DEEP -DSBQ_CONTROL_REACH sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
reach_a: read_slang -DSYNTHESIS -DSBQ_CONTROL_DEEP -DSBQ_CONTROL_REACH_A sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
prep -top sbq_control_formal
async2sync
memory_map
opt -fast
# abc reads a flat AIG without undefined constants
deep: flatten
deep: memory_map -formal
deep: techmap
deep: opt -fast
deep: setundef -anyseq
deep: opt_clean
reach: flatten
reach_a: flatten
reach: memory_map -formal
reach_a: memory_map -formal
reach: techmap
reach_a: techmap
reach: opt -fast
reach_a: opt -fast
reach: setundef -anyseq
reach_a: setundef -anyseq
reach: opt_clean
reach_a: opt_clean

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_fifo.sv
rtl/sbq_sched_edf.sv
rtl/sbq_sched_engines.sv
rtl/sbq_sched_pick.sv
rtl/sbq_sched_records.sv
rtl/sbq_sched_windows.sv
rtl/sbq_scheduler.sv
rtl/sbq_checker_verdict.sv
rtl/sbq_checker.sv
rtl/sbq_handoff.sv
rtl/sbq_release.sv
dv/formal/sbq_engine_abstract.sv
dv/formal/sbq_control_formal.sv
