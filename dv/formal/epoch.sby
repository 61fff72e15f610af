# =============================================================================
# epoch.sby : epoch reservation and release spacing, D_MAX 3, two engines
# =============================================================================

# Inside: ingest, scheduler and release timer as built. Ingest takes a free
# syndrome stream that holds a beat until it is taken, free configuration,
# register fence, scrub, round-buffer and window-table room, and the release
# timer answers its spacing queries. The scheduler's engine, checker and
# handoff inputs are free, and its window-table room toward ingest is a free
# input, which allows more event sequences than the table does. The record
# body is not written, and completion and the sink are free.
#
# Properties on every beat that ingest accepts and that fixes a T_close:
# exactly one reservation of the kind it closes (epoch_once, epoch_final and
# the count invariant), at T_close + L (epoch_at_latency), and every
# reservation keeps the rules that release_timing.sby assumes: the entry
# offered as free and not in use, 2 to 2^31 - 1 cycles ahead, 2 or 4
# sections at d = 3, and R_MAX = 14 cycles from every release still to fire.
#
# prove_count and prove_spacing are unbounded (k-induction, depth 6) with
# the invariants of the harness. prove_count proves the events on their way
# from ingest to the scheduler, the phase, experiment and configuration
# state on both sides, the closing beat not yet reserved with its cycle, and
# the release entry credits of ingest against the entries not in use, and
# with them epoch_once, epoch_final, reserve_free and reserve_unused. No
# bound on the entries in use is assumed. prove_spacing takes those as
# facts and proves epoch_at_latency, the reservation rules, and that the
# releases in use, those that ingest keeps and the closing beat not yet
# reserved lie R_MAX apart from each other. Depth 6 covers the spacing query
# pipeline. Assumed in both, besides the environment above:
#   one legal L and BUDGET for the whole run  not discharged; bmc keeps them
#                                             free per experiment
#   unpack unit busy 20 cycles at most        unpack_latency.sby prove (18)
#
# prove_count takes about 20 s. prove_spacing was undecided after 20 minutes
# on yices with the machine loaded, so it runs outside make formal.
#
# bmc checks the same properties from reset with L and BUDGET free per
# experiment, to depth 26 (abc bmc3, 20 minutes with the machine loaded),
# which holds the first reservation of an experiment. cover reaches a second
# epoch and a final epoch (step 30). Both stay outside make formal.

[tasks]
prove_count
prove_spacing
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
prove_count: mode prove
prove_count: depth 6
prove_spacing: mode prove
prove_spacing: depth 6
cover: mode cover
cover: depth 40
prove_count: timeout 600
prove_spacing: timeout 3600
bmc: timeout 2400
cover: timeout 1200

[engines]
bmc: abc bmc3
prove_count: smtbmc yices
prove_spacing: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
cover: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
prove_count: read_slang -DSYNTHESIS -DSBQ_EPOCH_TIME sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
prove_spacing: read_slang -DSYNTHESIS -DSBQ_EPOCH_TIME sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_pick.sv sbq_sched_records.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
prep -top sbq_epoch_formal
async2sync
memory_map
# prove_count keeps the event and phase invariants, prove_spacing assumes
# them and proves the release time and spacing
prove_count: chformal -lower
prove_spacing: chformal -lower
prove_count: chformal -remove sbq_epoch_formal/reserve_ahead sbq_epoch_formal/reserve_sections sbq_epoch_formal/reserve_distance sbq_epoch_formal/reserve_apart sbq_epoch_formal/epoch_at_latency sbq_epoch_formal/inv_used_apart sbq_epoch_formal/inv_own_apart sbq_epoch_formal/inv_own_ahead sbq_epoch_formal/inv_close_own sbq_epoch_formal/inv_close_apart sbq_epoch_formal/inv_close_room
prove_spacing: chformal -assert2assume sbq_epoch_formal/t:$assert sbq_epoch_formal/reserve_* sbq_epoch_formal/epoch_at_latency %u sbq_epoch_formal/inv_used_apart %u sbq_epoch_formal/inv_own_apart %u sbq_epoch_formal/inv_own_ahead %u sbq_epoch_formal/inv_close_own %u sbq_epoch_formal/inv_close_apart %u sbq_epoch_formal/inv_close_room %u %d
opt -fast
bmc: flatten
bmc: memory_map -formal
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq
bmc: opt_clean

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_ingest_unpack.sv
rtl/sbq_ingest.sv
rtl/sbq_sched_edf.sv
rtl/sbq_sched_engines.sv
rtl/sbq_sched_pick.sv
rtl/sbq_sched_records.sv
rtl/sbq_sched_windows.sv
rtl/sbq_scheduler.sv
rtl/sbq_release.sv
dv/formal/sbq_epoch_formal.sv
