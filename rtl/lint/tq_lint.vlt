// =============================================================================
// tq_lint.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// The synchronized reset also gates the port readies, because no port may
// accept a transfer while the engine is in reset.
lint_off -rule SYNCASYNCNET -file "*tq_rst_sync.v"
