# =============================================================================
# fuse_parity.sby : root parity of the fusion unit at D_MAX 3
# =============================================================================

[tasks]
bmc
bmc_bw
bmc_abc
prove

[options]
bmc: mode bmc
bmc: depth 32
bmc_bw: mode bmc
bmc_bw: depth 32
bmc_abc: mode bmc
bmc_abc: depth 32
prove: mode prove
prove: depth 32
timeout 240

[engines]
bmc: smtbmc yices
bmc_bw: smtbmc bitwuzla
bmc_abc: abc bmc3
prove: abc pdr

[script]
read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
prep -top sbq_fuse_formal
async2sync
bmc: memory_nordff
bmc_bw: memory_nordff
prove: memory_map
bmc_abc: memory_map

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_fuse.sv
dv/formal/sbq_fuse_formal.sv
