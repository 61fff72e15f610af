// =============================================================================
// sbq_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package also carries constants of the specification that only the
// testbench model and the software header use.
lint_off -rule UNUSEDPARAM -file "*sbq_pkg.sv"

// Assertions sample the internal resets in disable iff and $fell, which the
// linter reports against the reset flop of each reset controller. The design
// itself is checked for a reset used as data by a second pass of make lint,
// which leaves the assertions out and takes no waiver.
lint_off -rule SYNCASYNCNET -file "*sbq_rst_sync.sv" -match "*u_*_rst.reset_q'"

// Field names such as far match words of the generated C++ model only.
lint_off -rule SYMRSVDWORD

// The assertion guard starts from a declared value in simulation only.
lint_off -rule PROCASSINIT -file "*" -match "*sbq_reset_seen*"
