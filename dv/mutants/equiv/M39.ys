# =============================================================================
# M39.ys : ingest equals its M39 mutant after reset
# =============================================================================

# M39 resets the registered round-0 flag of a held header (hdr_zero_q) to one
# instead of zero. The flag is read only together with the held-header flag
# (hdr_held_q), which resets to zero and is loaded in the same cycle as the
# round-0 flag, so the two copies agree from the first edge after reset.
#
# Both copies of the ingest bench wrapper are flattened and every signal of
# the same name is paired, except the mutated register. equiv_simple proves
# each pair from the pairs of the cycle before, with two cycles unrolled so
# that the mutated register is followed back to its input, and equiv_status
# fails on any pair left unproven. The proof holds from any state in which
# the paired registers are equal, which a reset gives.
#
# run_mutants.py writes the mutant copy to build/mutant_equiv/M39 before the
# script runs. Run from the repository root:
#   python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --only M39

# gold
read_slang -DSYNTHESIS -Irtl rtl/sbq_pkg.sv rtl/sbq_ingest_unpack.sv rtl/sbq_ingest.sv dv/tb/sbq_ingest_tb.sv --top sbq_ingest_tb
prep -top sbq_ingest_tb
memory_map
flatten
rename sbq_ingest_tb gold
design -stash gold

# mutant
read_slang -DSYNTHESIS -Irtl rtl/sbq_pkg.sv rtl/sbq_ingest_unpack.sv build/mutant_equiv/M39/rtl/sbq_ingest.sv dv/tb/sbq_ingest_tb.sv --top sbq_ingest_tb
prep -top sbq_ingest_tb
memory_map
flatten
rename sbq_ingest_tb gate
design -stash gate

# paired signals
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make -blacklist dv/mutants/equiv/M39_unpaired.txt gold gate equiv
hierarchy -top equiv
opt_clean

# proof
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
