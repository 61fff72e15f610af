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
# sections at d = 3, and REL_GAP = 52 cycles from every release still to fire.
#
# The unbounded proof is split so that no task assumes what it proves:
#   lemma          the distance rules of the harness, their operand swap and
#                  ingest's own rule agree for every pair of 32-bit values
#                  (bmc on free values, depth 3)
#   prove_count    events on their way from ingest to the scheduler, phase,
#                  experiment and configuration state on both sides, the
#                  closing beat not yet reserved with its cycle, and with
#                  them epoch_once and epoch_final (k-induction, depth 6)
#   prove_pipe     the spacing query pipeline: query times against the
#                  cycle counter, the latency ingest used for them, an
#                  answer covers the table and the own releases of the cycle
#                  before, and every closing beat is checked and recorded
#                  at T_close + L (k-induction, depth 2, on prove_count)
#   spacing_a..e   the release time, the reservation rules and the spacing
#                  invariants, one group per task (k-induction, depth 2, on
#                  prove_count, prove_pipe and lemma)
# Each spacing group asserts its facts in the current cycle and assumes the
# facts of every group in all earlier cycles, so the groups together are an
# induction on time. The lemma is assumed on the stored times, because each
# invariant states a distance in one operand order and a new release meets
# the old ones in either order. Depth 2 is one step of induction, as an
# assertion samples the cycle before it. prove_spacing is the same proof in
# one solver call, which stayed undecided. Assumed besides the environment
# above:
#   one legal L and BUDGET for the whole run  not discharged; bmc keeps them
#                                             free per experiment
#   unpack unit busy 20 cycles at most        unpack_latency.sby prove (18)
# No bound on the release entries in use is assumed. prove_count proves the
# release entry credit of ingest against the entries not in use, and with it
# reserve_free and reserve_unused.
#
# Times with two solver runs at a time on a loaded machine: lemma 5 s,
# prove_count 13 s, prove_pipe 46 s, spacing_a..e 23 s to 4.5 minutes each
# (bitwuzla). Beside an eight-worker coverage run on eight cores spacing_c
# and spacing_e passed no induction step within 15 minutes, so the split
# tasks have 40. Yices stayed undecided on prove_pipe's answer invariants. The
# one-call prove_spacing was undecided after 20 and 50 minutes before these
# invariants, was not run again with them, and stays outside make formal.
#
# bmc checks the same properties from reset with L and BUDGET free per
# experiment, to depth 26 (abc bmc3, 20 minutes with the machine loaded),
# which holds the first reservation of an experiment. cover reaches a second
# epoch and a final epoch (step 30). Both stay outside make formal.

[tasks]
lemma
prove_count
prove_pipe
prove_spacing
spacing_a: split
spacing_b: split
spacing_c: split
spacing_d: split
spacing_e: split
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
lemma: mode bmc
lemma: depth 3
prove_count: mode prove
prove_count: depth 6
prove_pipe: mode prove
prove_pipe: depth 2
prove_spacing: mode prove
prove_spacing: depth 6
split: mode prove
split: depth 2
cover: mode cover
cover: depth 40
lemma: timeout 300
prove_count: timeout 600
prove_pipe: timeout 600
prove_spacing: timeout 3600
split: timeout 2400
bmc: timeout 2400
cover: timeout 1200

[engines]
bmc: abc bmc3
lemma: smtbmc bitwuzla
prove_count: smtbmc yices
prove_pipe: smtbmc bitwuzla
prove_spacing: smtbmc yices
split: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
cover: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
prove_count: read_slang -DSYNTHESIS -DSBQ_EPOCH_TIME sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
split: read_slang -DSYNTHESIS -DSBQ_EPOCH_TIME -DSBQ_EPOCH_LEMMA sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
lemma: read_slang -DSYNTHESIS -DSBQ_EPOCH_TIME sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
prove_pipe: read_slang -DSYNTHESIS -DSBQ_EPOCH_TIME sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
prove_spacing: read_slang -DSYNTHESIS -DSBQ_EPOCH_TIME -DSBQ_EPOCH_LEMMA sbq_pkg.sv sbq_ram_1r1w.sv sbq_ingest_unpack.sv sbq_ingest.sv sbq_sched_edf.sv sbq_sched_engines.sv sbq_sched_issue.sv sbq_sched_pick.sv sbq_sched_qualify.sv sbq_sched_records.sv sbq_sched_table.sv sbq_sched_windows.sv sbq_scheduler.sv sbq_release.sv sbq_epoch_formal.sv --top sbq_epoch_formal
prep -top sbq_epoch_formal
async2sync
memory_map
# lemma proves the distance lemmas on free values. prove_count proves the
# event and phase invariants, prove_pipe assumes them and proves the spacing
# query pipeline, and prove_spacing and the split tasks assume both and prove
# the release time and spacing, prove_spacing in one call and the split tasks
# one group of facts each
lemma: chformal -lower
prove_count: chformal -lower
split: chformal -lower
prove_spacing: chformal -lower
prove_pipe: chformal -lower
lemma: chformal -remove sbq_epoch_formal/t:$assume
lemma: chformal -remove sbq_epoch_formal/t:$assert sbq_epoch_formal/lemma_swap %d
prove_count: chformal -remove sbq_epoch_formal/lemma_swap sbq_epoch_formal/fact_* sbq_epoch_formal/facts_past
prove_pipe: chformal -remove sbq_epoch_formal/lemma_swap sbq_epoch_formal/fact_* sbq_epoch_formal/facts_past
prove_spacing: chformal -remove sbq_epoch_formal/lemma_swap sbq_epoch_formal/fact_* sbq_epoch_formal/facts_past
split: chformal -remove sbq_epoch_formal/lemma_swap sbq_epoch_formal/reserve_* sbq_epoch_formal/epoch_at_latency sbq_epoch_formal/inv_used_apart sbq_epoch_formal/inv_own_apart sbq_epoch_formal/inv_own_ahead sbq_epoch_formal/inv_close_own sbq_epoch_formal/inv_close_apart sbq_epoch_formal/inv_close_room
split: chformal -assert2assume sbq_epoch_formal/t:$assert sbq_epoch_formal/fact_* %d
spacing_a: chformal -remove sbq_epoch_formal/fact_* sbq_epoch_formal/fact_at_latency sbq_epoch_formal/fact_reserve_free %u sbq_epoch_formal/fact_reserve_unused %u sbq_epoch_formal/fact_reserve_sections %u sbq_epoch_formal/fact_reserve_distance %u sbq_epoch_formal/fact_close_room %u sbq_epoch_formal/fact_close_own %u %d
spacing_b: chformal -remove sbq_epoch_formal/fact_* sbq_epoch_formal/fact_reserve_ahead sbq_epoch_formal/fact_own_ahead %u %d
spacing_c: chformal -remove sbq_epoch_formal/fact_* sbq_epoch_formal/fact_close_apart sbq_epoch_formal/fact_reserve_apart %u %d
spacing_d: chformal -remove sbq_epoch_formal/fact_* sbq_epoch_formal/fact_used_apart %d
spacing_e: chformal -remove sbq_epoch_formal/fact_* sbq_epoch_formal/fact_own_pairs %d
prove_count: chformal -remove sbq_epoch_formal/reserve_ahead sbq_epoch_formal/reserve_sections sbq_epoch_formal/reserve_distance sbq_epoch_formal/reserve_apart sbq_epoch_formal/epoch_at_latency sbq_epoch_formal/inv_used_apart sbq_epoch_formal/inv_own_apart sbq_epoch_formal/inv_own_ahead sbq_epoch_formal/inv_close_own sbq_epoch_formal/inv_close_apart sbq_epoch_formal/inv_close_room sbq_epoch_formal/spc_*
prove_pipe: chformal -remove sbq_epoch_formal/reserve_* sbq_epoch_formal/epoch_at_latency sbq_epoch_formal/inv_used_apart sbq_epoch_formal/inv_own_apart sbq_epoch_formal/inv_own_ahead sbq_epoch_formal/inv_close_own sbq_epoch_formal/inv_close_apart sbq_epoch_formal/inv_close_room
prove_pipe: chformal -assert2assume sbq_epoch_formal/t:$assert sbq_epoch_formal/spc_* %d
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
rtl/sbq_sched_issue.sv
rtl/sbq_sched_pick.sv
rtl/sbq_sched_qualify.sv
rtl/sbq_sched_records.sv
rtl/sbq_sched_table.sv
rtl/sbq_sched_windows.sv
rtl/sbq_scheduler.sv
rtl/sbq_release.sv
dv/formal/sbq_epoch_formal.sv
