# =============================================================================
# fuse_parity.sby : root parity of the fusion unit at D_MAX 3
# =============================================================================

# Inside: the fusion unit as built. Assumed: four vertices on two layers,
# scrubbed before each window, each loaded at most once before the first
# fusion or find of the window, held requests stable until taken, and clears
# at any time outside a scrub.
#
# Bounded, depth 13: reset, the four-cycle scrub, loads and the first
# answers. A find of a merged pair is answered at step 12, and a find of all
# four vertices merged at step 13 (cover task), so that case lies beyond
# the proof. Step 13 of the check did not finish within five minutes.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 16
timeout 200

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_fuse.sv sbq_fuse_formal.sv --top sbq_fuse_formal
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
