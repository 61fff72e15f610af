// =============================================================================
// sbq_top_force.vlt : nodes made forceable for fault tests
// =============================================================================
`verilator_config

// The simulator accepts a VPI force only on a signal declared forceable.
forceable -module "sbq_engine" -var "result_o"

// result handshake and idle flag, held to keep a copy in flight
forceable -module "sbq_engine" -var "result_valid_o"
forceable -module "sbq_engine" -var "idle_o"

// RAM read data, held one bit at a time through rdata_o__VforceEn and
// rdata_o__VforceVal
forceable -module "sbq_ram_1r1w" -var "rdata_o"
