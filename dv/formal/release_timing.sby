# =============================================================================
# release_timing.sby : release cycle of a reserved record at D_MAX 3
# =============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
timeout 240

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_release.sv sbq_release_formal.sv --top sbq_release_formal
prep -top sbq_release_formal
async2sync
memory_map
opt -fast

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_release.sv
dv/formal/sbq_release_formal.sv
