# =============================================================================
# ram_1r1w.sby : RAM wrapper read data and storage collisions
# =============================================================================

# Inside: sbq_ram_1r1w as built, flop branch (no SBQ_ASAP7_MACROS), in three
# macro shapes. The macro branch has the same write stage, buffer and overlay
# in front of fakeregfile storage and is not in the proof.
#   task          Depth  Width  ReadAlways  Fold  macro words
#   fold0         32     12     0           0     32
#   fold2         96     4      0           2     24 of 4 words
#   read_always   64     6      1           1     32 of 2 words
# f_macro_shape fails if the wrapper picks another fold or a flop shape.
#
# Assumed: the reset low in the first cycle only, a read or write address
# within Depth whenever its enable is high, and re_i high in every cycle with
# ReadAlways. Every other input is free in every cycle.
#
# Checked: the read data equal the shadow array's word as written before the
# read's cycle, for a word written since the reset, in every cycle after the
# read until the next one. The storage never reads and writes one macro word
# in a cycle, and a write is never parked over a full buffer that is not
# drained. Yosys defines SYNTHESIS, and without it does not read the
# implications of the wrapper's own assertions, so the harness states those
# two again.
#
# The tasks are unbounded (k-induction, depth 6) with one invariant per
# address, itself an assertion: a written address holds its shadow word in
# the stage, else in the buffer's lane, else in the storage. With yices the
# induction step did not finish in 5 minutes, while bitwuzla closes it in
# seconds. At depth 6 the base case, a bounded run from reset, reaches a
# read of a word that the stage and the buffer both hold, whose data are
# checked at step 4.

[tasks]
fold0
fold2
read_always

[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
fold0: read_slang -G Depth=32 -G Width=12 -G ReadAlways=0 -G Fold=0 sbq_pkg.sv sbq_ram_1r1w.sv sbq_ram_1r1w_formal.sv --top sbq_ram_1r1w_formal
fold2: read_slang -G Depth=96 -G Width=4 -G ReadAlways=0 -G Fold=2 sbq_pkg.sv sbq_ram_1r1w.sv sbq_ram_1r1w_formal.sv --top sbq_ram_1r1w_formal
read_always: read_slang -G Depth=64 -G Width=6 -G ReadAlways=1 -G Fold=1 sbq_pkg.sv sbq_ram_1r1w.sv sbq_ram_1r1w_formal.sv --top sbq_ram_1r1w_formal
prep -top sbq_ram_1r1w_formal
async2sync
memory_map
opt -fast

[files]
rtl/sbq_pkg.sv
rtl/sbq_ram_1r1w.sv
dv/formal/sbq_ram_1r1w_formal.sv
