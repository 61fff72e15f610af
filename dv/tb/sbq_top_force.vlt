// =============================================================================
// sbq_top_force.vlt : engine result made forceable for fault tests
// =============================================================================
`verilator_config

// The simulator accepts a VPI force only on a signal declared forceable.
forceable -module "sbq_engine" -var "result_o"
