// =============================================================================
// sbq_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package also carries constants of the specification that only the
// testbench model and the software header use.
lint_off -rule UNUSEDPARAM -file "*/sbq_pkg.sv"
