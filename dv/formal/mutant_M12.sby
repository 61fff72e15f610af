# =============================================================================
# mutant_M12.sby : growth evaluation equals its M12 mutant, D_MAX 3
# =============================================================================

# Inside: sbq_grow_eval as built and a copy with mutant row M12 applied
# (visited write-back groups swapped between the two write-back cycles),
# renamed sbq_grow_eval_mutant, in the miter sbq_grow_eval_miter.sv. Both
# copies leave one reset cycle from the same arbitrary register and memory
# state. Assumed, as the engine drives the stage: every evaluated vertex is
# accepted, frontier vertices and loads lie in a window of odd d up to D_MAX
# and one to LAYERS_MAX layers, scrub and load writes never meet a growth
# write-back, a pass starts only from rest, the window changes only with a
# clear while the stage is idle, and no clear falls in a write-back. The mode
# is latched with the window, and the slab weights are a free input of both
# copies. The reset pin is low in the first cycle only.
#
# prove is unbounded (k-induction, depth 6). Ports, every register but the
# visited read data and the captured first-cycle visited words, the support
# memories and their read data are equal in every cycle, and the visited
# memories are equal outside the second write-back cycle. Every vertex held
# in the read, data, evaluation and history registers lies in the window and
# carries the far-end banks and indices of its own coordinates.
# cover reaches visited memories that differ, and an evaluation whose raw
# visited words differ between the copies while its result does not.
#
# Of the depths tried (4, 6 and 8), 6 is the shortest at which the induction
# step holds. At depth 4 it fails on a support-memory address bound. With the twelve lanes of both
# graphs the prove task took 17 minutes on one shared core, hence the timeout.
#
# Run from the repository root:
#   sby -f -d build/mutant_M12 dv/formal/mutant_M12.sby prove

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 2400

[engines]
smtbmc bitwuzla

[script]
# mutant copy from the table row, renamed so that both copies elaborate
! mkdir -p mutant/rtl && cp sbq_grow_eval.sv mutant/rtl/
! python3 -c "import sys, pathlib; sys.path.insert(0, '.'); import run_mutants as r; row = [x for x in r.load(pathlib.Path('mutants.tsv')) if x['id'] == 'M12'][0]; sys.exit(0 if r.apply(row, pathlib.Path('mutant')) else 1)"
! grep -qF "if (group != write_phase_q && hist_q.take[k]) begin" mutant/rtl/sbq_grow_eval.sv
! sed 's/^module sbq_grow_eval #(/module sbq_grow_eval_mutant #(/' mutant/rtl/sbq_grow_eval.sv > sbq_grow_eval_mutant.sv
! grep -q "^module sbq_grow_eval_mutant #(" sbq_grow_eval_mutant.sv
read_slang -DSYNTHESIS sbq_pkg.sv sbq_ram_1r1w.sv sbq_edge_geo.sv sbq_grow_eval.sv sbq_grow_eval_mutant.sv sbq_grow_eval_miter.sv --top sbq_grow_eval_miter
prep -top sbq_grow_eval_miter
async2sync
memory_map
# Read data past the depth of an array is free. The miter asserts that no
# enabled port leaves its array.
setundef -undriven -anyseq
opt_clean

[files]
rtl/sbq_pkg.sv
rtl/sbq_assert.svh
rtl/sbq_ram_1r1w.sv
rtl/sbq_edge_geo.sv
rtl/sbq_grow_eval.sv
dv/formal/sbq_grow_eval_miter.sv
dv/mutants/run_mutants.py
dv/mutants/mutants.tsv
