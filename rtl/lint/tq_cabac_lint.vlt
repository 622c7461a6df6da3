// =============================================================================
// tq_cabac_lint.vlt : CABAC coder lint waivers, each with its reason
// =============================================================================
`verilator_config

// The last synchronizer flop is the coder's asynchronous reset and sits in a
// clocked shift chain, which the lint reports as mixed use.
lint_off -rule SYNCASYNCNET -file "*tq_rst_sync.v"

// DEPTH picks the macro shape. The behavioural model spans the whole address
// space and does not read it.
lint_off -rule UNUSEDPARAM -file "*tq_ram_sp.v" -match "*DEPTH*"
