# M12 is equivalent: the two write-back cycles swap which group of visited
# bits they write, and a vertex read before both writes have landed finds the
# written bits in the two-entry forwarding history instead.
# Run from the repository root: eqy -f -d build/mutfix_eqy_M12 dv/mutants/eqy/M12.eqy

[gold]
read_slang -Irtl rtl/sbq_pkg.sv rtl/sbq_ram_1r1w.sv rtl/sbq_nbr.sv rtl/sbq_grow_eval.sv dv/mutants/eqy/M12_env.sv --top m12_env -D SYNTHESIS
prep -top m12_env
flatten
memory_map
opt_clean
setundef -undriven -zero -init

[gate]
! rm -rf build/mutfix_eqy_M12_src && mkdir -p build/mutfix_eqy_M12_src/rtl && cp rtl/sbq_grow_eval.sv build/mutfix_eqy_M12_src/rtl/
! python3 -c "import sys, pathlib; sys.path.insert(0, 'dv/mutants'); import run_mutants as r; row = [x for x in r.load(pathlib.Path('dv/mutants/mutants.tsv')) if x['id'] == 'M12'][0]; sys.exit(0 if r.apply(row, pathlib.Path('build/mutfix_eqy_M12_src')) else 1)"
! grep -qF "if (group != write_phase_q && hist_q.take[k]) begin" build/mutfix_eqy_M12_src/rtl/sbq_grow_eval.sv
read_slang -Irtl rtl/sbq_pkg.sv rtl/sbq_ram_1r1w.sv rtl/sbq_nbr.sv build/mutfix_eqy_M12_src/rtl/sbq_grow_eval.sv dv/mutants/eqy/M12_env.sv --top m12_env -D SYNTHESIS
prep -top m12_env
flatten
memory_map
opt_clean
setundef -undriven -zero -init

# Only the ports and the environment are matched, so the whole stage is one
# sequential partition, proved from the zero state of the environment.
[match *]
gold-nomatch u_eval.*
gate-nomatch u_eval.*

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
depth 20
xprop off
timeout 1500
