# =============================================================================
# sched_order.sby : no B or F window before its crossing masks, D_MAX 3
# =============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
timeout 240

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
prep -top sbq_sched_formal
async2sync
memory_map
opt -fast

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_sched_edf.sv
rtl/sbq_sched_engines.sv
rtl/sbq_sched_pick.sv
rtl/sbq_sched_windows.sv
rtl/sbq_scheduler.sv
dv/formal/sbq_sched_formal.sv
