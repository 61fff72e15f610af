# =============================================================================
# fuse_parity.sby : root parity of the fusion unit at D_MAX 3
# =============================================================================

# Inside: the fusion unit as built, with every entry decided at once and no
# flush, because the limit check that holds or flushes entries is the
# engine's. Assumed: four vertices on two layers (bmc) or two vertices
# (bmc_pair), scrubbed before each window, each loaded at most once before
# the first fusion or find of the window, held requests stable until taken,
# and clears at any time outside a scrub.
#
# Bounded, depth 15 with four vertices and depth 13 with two: reset, the
# scrub, loads and the first answers. With four vertices a find of a merged
# pair is answered at step 13 and a find of four merged vertices at step 14,
# while a find of a pair of two defects lies beyond the bound. With two
# vertices the shorter scrub brings that case into the bound. Yices took
# over five minutes for step 13 with four vertices and over 200 s for the
# two-vertex check, so both tasks run on bitwuzla.
#
# cover_deep adds the cases that the bounded tasks do not reach and fails
# while either is unreached: a path compression write, reached at step 14,
# and a find on a merged pair of two defects, reached at step 15 (36 minutes
# on bitwuzla while the machine was loaded). deep is the bmc that takes both
# in, depth 16 with four vertices, and passed in 12 minutes on the loaded
# machine. Both stay outside make formal for their run time.

[tasks]
bmc
bmc_pair
cover
cover_pair
cover_deep
deep

[options]
bmc: mode bmc
bmc: depth 15
bmc_pair: mode bmc
bmc_pair: depth 13
cover: mode cover
cover: depth 16
cover_pair: mode cover
cover_pair: depth 16
cover_deep: mode cover
cover_deep: depth 32
deep: mode bmc
deep: depth 16
bmc: timeout 600
bmc_pair: timeout 600
cover: timeout 200
cover_pair: timeout 200
cover_deep: timeout 7200
deep: timeout 14400

[engines]
bmc: smtbmc bitwuzla
bmc_pair: smtbmc bitwuzla
cover: smtbmc yices
cover_pair: smtbmc yices
cover_deep: smtbmc bitwuzla
deep: smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
cover: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
deep: read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
cover_deep: read_slang -DSYNTHESIS -DSBQ_FUSE_DEEP_COVERS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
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
