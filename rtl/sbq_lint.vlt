// =============================================================================
// sbq_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package also carries constants of the specification that only the
// testbench model and the software header use.
lint_off -rule UNUSEDPARAM -file "*sbq_pkg.sv"

// Assertions are disabled through the asynchronous reset (disable iff), which
// the linter reports as a synchronous use of the reset net.
lint_off -rule SYNCASYNCNET

// Field names such as far match words of the generated C++ model only.
lint_off -rule SYMRSVDWORD

// The assertion guard starts from a declared value in simulation only.
lint_off -rule PROCASSINIT -file "*" -match "*sbq_reset_seen*"
