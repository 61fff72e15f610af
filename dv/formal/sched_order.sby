# =============================================================================
# sched_order.sby : no B or F window before its crossing masks, D_MAX 3
# =============================================================================

# Inside: the scheduler as built, two engines. Assumed: round events of one
# experiment in order (C and U free from 1 to 3, L = 1,440, BUDGET = 440), an
# event only when ingest would admit it, scrubbed engines with free idle and
# result signals, free round buffer and checker answers (a final result only
# for a launched window), and handoff arrival flags that rise at any time and
# fall only at the clear of their entry.
#
# bmc is bounded at depth 23, so it holds the first F launch, which the cover
# task reaches at step 22. No B launch was reached within 26 steps, so the B
# property is not exercised by this depth. bmc takes longer than the time
# make formal allows, and prove_b and prove_f (abc pdr) stay undecided within
# their timeout, so make formal runs none of these tasks.

[tasks]
prove_b
prove_f
bmc
cover

[options]
prove_b: mode prove
prove_f: mode prove
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 40
bmc: timeout 900
prove_b: timeout 240
prove_f: timeout 240
cover: timeout 240

[engines]
prove_b: abc pdr
prove_f: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
prove_b: read_slang -DSYNTHESIS -DSBQ_FORMAL_B_ONLY sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
prove_f: read_slang -DSYNTHESIS -DSBQ_FORMAL_F_ONLY sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
bmc: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
cover: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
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
