# =============================================================================
# unpack_latency.sby : busy time of the unpack unit, D_MAX 3
# =============================================================================

# Inside: sbq_ingest_unpack as built. Assumed: a round starts, and its
# payload beat arrives, only while the unit is idle, as ingest admits a
# header only then. Every other input is free in every cycle, the packet
# fields included.
#
# prove is unbounded (abc pdr): the unit is busy at most 18 cycles after a
# start, which epoch.sby assumes for the round of a closing beat. cover
# reaches a round that takes the whole 18 cycles, and the bound of 17 fails.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS sbq_pkg.sv sbq_ingest_unpack.sv sbq_unpack_formal.sv --top sbq_unpack_formal
prep -top sbq_unpack_formal
async2sync
prove: flatten
prove: memory_map -formal
prove: techmap
prove: opt -fast
prove: setundef -anyseq
prove: opt_clean

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ingest_unpack.sv
dv/formal/sbq_unpack_formal.sv
