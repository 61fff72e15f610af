# =============================================================================
# fuse_parity.sby : root parity of the fusion unit at D_MAX 3
# =============================================================================

# Inside: the fusion unit as built. Assumed: four vertices on two layers
# (bmc) or two vertices (bmc_pair), scrubbed before each window, each loaded
# at most once before the first fusion or find of the window, held requests
# stable until taken, and clears at any time outside a scrub.
#
# Bounded, depth 15 with four vertices and depth 13 with two: reset, the
# scrub, loads and the first answers. With four vertices a find of a merged
# pair is answered at step 13 and a find of four merged vertices at step 14,
# while a find of a pair of two defects lies beyond the bound. With two
# vertices the shorter scrub brings that case into the bound. Yices took
# over five minutes for step 13 with four vertices and over 200 s for the
# two-vertex check, so both tasks run on bitwuzla.

[tasks]
bmc
bmc_pair
cover
cover_pair

[options]
bmc: mode bmc
bmc: depth 15
bmc_pair: mode bmc
bmc_pair: depth 13
cover: mode cover
cover: depth 16
cover_pair: mode cover
cover_pair: depth 16
timeout 200

[engines]
bmc: smtbmc bitwuzla
bmc_pair: smtbmc bitwuzla
cover: smtbmc yices
cover_pair: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
cover: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
bmc_pair: read_slang -DSYNTHESIS -DSBQ_FUSE_TWO_VERTICES sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
cover_pair: read_slang -DSYNTHESIS -DSBQ_FUSE_TWO_VERTICES sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
prep -top sbq_fuse_formal
async2sync
memory_nordff

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_typedef.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_fuse.sv
dv/formal/sbq_fuse_formal.sv
