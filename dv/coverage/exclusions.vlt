// =============================================================================
// exclusions.vlt : points waived from the line and branch figures
// =============================================================================
// One coverage_off a line. After // comes the quoted text of the range's first
// line, which the report checks so that a moved range fails, then the reason.

`verilator_config

// constant functions, evaluated only at elaboration for localparams
coverage_off -file "rtl/core/tq_csa_tree.v" -lines 20-30     // "function integer csa_rows" carry-save tree depth, a localparam
coverage_off -file "rtl/core/tq_ipred_i4.v" -lines 513-553   // "function integer mode_tap" tap index of each mode and position, a localparam table
coverage_off -file "rtl/core/tq_pre_spp.v" -lines 58-76      // "function [7:0] term_pixels" pixel pairs of each mode's SPP terms, localparams of the difference generate

