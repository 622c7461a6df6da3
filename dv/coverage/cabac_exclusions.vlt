// =============================================================================
// cabac_exclusions.vlt : coder points waived from the line and branch figures
// =============================================================================
// One coverage_off a line. After // comes the quoted text of the range's first
// line, which the report checks so that a moved range fails, then the reason.

`verilator_config
