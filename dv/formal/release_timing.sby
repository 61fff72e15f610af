# =============================================================================
# release_timing.sby : release cycle of every reserved record, D_MAX 3
# =============================================================================

# Inside: the release timer as built, with the invariants of
# sbq_release_props.sv bound into it. Assumed: a reservation takes the entry
# offered as free, lies 2 to 2^31 - 1 cycles ahead, keeps R_MAX = 14 cycles
# from every pending release, and has 2 or 4 sections at d = 3. Spacing
# queries, completion and the sink are free, and the record body is never
# written.
#
# Assumptions and the proofs that discharge them. The epoch.sby facts are
# proved unbounded by its split tasks, under that file's own assumptions of
# one L per run and at most six release entries in use:
#   entry offered as free, not in use   fact_reserve_free, fact_reserve_unused
#                                       (epoch.sby spacing_a)
#   2 to 2^31 - 1 cycles ahead          fact_reserve_ahead (spacing_b)
#   R_MAX from every pending release    fact_reserve_apart (spacing_c)
#   2 or 4 sections at d = 3            fact_reserve_sections and
#                                       fact_reserve_distance (spacing_a)
#   free queries, completion and sink   none needed, any behaviour is allowed
#   record body not written             none needed, its read data is free
#
# prove is unbounded (k-induction, depth 2) with the SBQ_FORMAL_INDUCTION
# invariants. Pending entries are due one to 2^31 - 1 cycles ahead of the
# counter and R_MAX apart from each other, the output buffer and the beat
# generator hold released records only, the order queue holds records that
# have already fired, and a body read leaves room for its beat. Yices stays
# undecided within the timeout where bitwuzla closes the proof. bmc is the
# earlier bounded run, depth 18 from reset, on the assertions without the
# induction invariants. one_due takes every assertion of prove as a fact and
# proves (k-induction, depth 1) that at most one record falls due in a
# cycle, so the timer never meets two entries due together.

[tasks]
prove
bmc
one_due

[options]
prove: mode prove
prove: depth 2
one_due: mode prove
one_due: depth 1
bmc: mode bmc
bmc: depth 18
prove: timeout 900
bmc: timeout 600
one_due: timeout 300

[engines]
prove: smtbmc bitwuzla
one_due: smtbmc bitwuzla
bmc: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DSBQ_FORMAL_INDUCTION sbq_pkg.sv sbq_ram_1r1w.sv sbq_release.sv sbq_release_props.sv sbq_release_formal.sv --top sbq_release_formal
one_due: read_slang -DSYNTHESIS -DSBQ_FORMAL_INDUCTION -DSBQ_RELEASE_ONE_DUE sbq_pkg.sv sbq_ram_1r1w.sv sbq_release.sv sbq_release_props.sv sbq_release_formal.sv --top sbq_release_formal
bmc: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_release.sv sbq_release_props.sv sbq_release_formal.sv --top sbq_release_formal
prep -top sbq_release_formal
# The record body RAM is never written here, so its read data is left free.
cutpoint t:$mem_v2
async2sync
# one_due keeps its own check and assumes the proved assertions
one_due: chformal -lower
one_due: chformal -assert2assume sbq_release_formal/t:$assert sbq_release_formal/*one_due %d
memory_map
opt -fast

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_release.sv
dv/formal/sbq_release_props.sv
dv/formal/sbq_release_formal.sv
