# M27 is equivalent: the cast width of the constant 1 changes, its value does not, because LAYER_W is at least 4 in every build.
# Run from the repository root: eqy -f -d build/mutfix_eqy_M27 dv/mutants/eqy/M27.eqy

[gold]
read_slang -Irtl rtl/sbq_pkg.sv rtl/sbq_nbr.sv --top sbq_nbr
prep -top sbq_nbr

[gate]
! rm -rf build/mutfix_eqy_M27_src && mkdir -p build/mutfix_eqy_M27_src/rtl && cp rtl/sbq_nbr.sv build/mutfix_eqy_M27_src/rtl/
! python3 -c "import sys, pathlib; sys.path.insert(0, 'dv/mutants'); import run_mutants as r; row = [x for x in r.load(pathlib.Path('dv/mutants/mutants.tsv')) if x['id'] == 'M27'][0]; sys.exit(0 if r.apply(row, pathlib.Path('build/mutfix_eqy_M27_src')) else 1)"
! grep -qF "far_layer = layer - (LayerW - 1)'(1);" build/mutfix_eqy_M27_src/rtl/sbq_nbr.sv
read_slang -Irtl rtl/sbq_pkg.sv build/mutfix_eqy_M27_src/rtl/sbq_nbr.sv --top sbq_nbr
prep -top sbq_nbr

[strategy sat]
use sat
depth 1
