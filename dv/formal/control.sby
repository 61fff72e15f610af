# =============================================================================
# control.sby : epoch release cycle and window order, D_MAX 3, two engines
# =============================================================================

# Inside: scheduler, duplicate checker, handoff and release timer as built,
# with two abstract engines that finish at a free cycle within their work
# limit (or one cycle after an abort) and return free results. Assumed: round
# events of d = 3 rounds at least two cycles apart (two-beat packets sent back
# to back), C and U free from 1 to 3 per experiment, L = 1,440 and BUDGET =
# 440 (the scaled d = 3 rates), an event only when ingest would admit its
# header (free window and release entries), closing beats at least R_MAX = 14
# cycles apart, every engine enabled, no retirement request, and a sink that
# is always ready. The frame and the record body are left out.
#
# Bounded, depth 16. With C = U = 3 an epoch is six rounds, twelve cycles of
# back-to-back events after the reset cycle, so the depth holds one whole
# epoch and its reservation, and smaller C and U hold several. Dispatch,
# results and handoff come later than step 16, so the properties on them are
# not exercised by this depth.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 40
timeout 280

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fifo.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_checker_verdict.sv sbq_checker.sv sbq_handoff.sv sbq_release.sv sbq_engine_abstract.sv sbq_control_formal.sv --top sbq_control_formal
prep -top sbq_control_formal
async2sync
memory_map
opt -fast

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_fifo.sv
rtl/sbq_sched_edf.sv
rtl/sbq_sched_engines.sv
rtl/sbq_sched_pick.sv
rtl/sbq_sched_windows.sv
rtl/sbq_scheduler.sv
rtl/sbq_checker_verdict.sv
rtl/sbq_checker.sv
rtl/sbq_handoff.sv
rtl/sbq_release.sv
dv/formal/sbq_engine_abstract.sv
dv/formal/sbq_control_formal.sv
