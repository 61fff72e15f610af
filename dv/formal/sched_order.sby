# =============================================================================
# sched_order.sby : no B or F window before its crossing masks, D_MAX 3
# =============================================================================

# Inside: the scheduler as built, two engines. Assumed: round events of one
# experiment in order (C and U free from 1 to 3, either graph and weight
# bank, L = 1,440, BUDGET = 440), slab streams that start and end at any
# cycle, an
# event only when ingest would admit it, scrubbed engines with free idle and
# result signals, free round buffer and checker answers (a final result or a
# requeue only for a launched window), and handoff arrival flags that rise at any time and
# fall only at the clear of their entry, as the handoff unit's flags do.
#
# The properties are the scheduler's own SBQ_FORMAL assertions: a B launch
# has both flags and an F launch that follows an A window has its lower flag.
# Eight invariants carry them through induction. B and F entries past their
# wait still hold their flags, pending B entries wait in the clear or wait
# state without an epoch, the free entries cover every event in flight, the
# issued and the launched window are in the picked and launched state, the
# one-hot copy of a pick result names the same entry as its index, and the
# window chosen for a not-decoded launch is still ready and not launched.
#
# prove is unbounded (k-induction, depth 2) and took 6 s. cover_free
# starts from any state the invariants allow, with every flag low and nothing
# in qualify, pick or issue, and reaches a B launch and an F launch behind an
# A window at step 17 (about 2 minutes), so both properties are exercised.
# A launch needs 16 cycles from a low flag through qualify, the pick tree and
# issue, and the cover sees it a step later, so the steps before 17 are
# skipped. cover starts from reset and reaches the first F launch at step 22,
# while no B launch from reset was reached within 29 steps. bmc checks the
# same assertions from reset to depth 23 in about 6 minutes. cover_free, cover
# and bmc stay outside make formal for their run time.

[tasks]
prove
cover_free
bmc
cover

[options]
prove: mode prove
prove: depth 2
cover_free: mode cover
cover_free: depth 20
cover_free: skip 17
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 40
bmc: timeout 900
prove: timeout 240
cover_free: timeout 900
cover: timeout 240

[engines]
prove: smtbmc yices
cover_free: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DSBQ_FORMAL sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
cover_free: read_slang -DSYNTHESIS -DSBQ_FORMAL -DSBQ_FORMAL_FREE_START sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
bmc: read_slang -DSYNTHESIS -DSBQ_FORMAL sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
cover: read_slang -DSYNTHESIS -DSBQ_FORMAL sbq_pkg.sv sbq_ram_1r1w.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_sched_formal.sv --top sbq_sched_formal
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
rtl/sbq_sched_issue.sv
rtl/sbq_sched_pick.sv
rtl/sbq_sched_qualify.sv
rtl/sbq_sched_records.sv
rtl/sbq_sched_table.sv
rtl/sbq_sched_windows.sv
rtl/sbq_scheduler.sv
dv/formal/sbq_sched_formal.sv
