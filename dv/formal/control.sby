# =============================================================================
# control.sby : window order, handoff and epoch release at D_MAX 3, two engines
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 60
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
