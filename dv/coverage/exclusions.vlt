// =============================================================================
// exclusions.vlt : points waived from the line and branch figures
// =============================================================================
// One coverage_off a line. After // comes the quoted text of the range's first
// line, which the report checks so that a moved range fails, then the reason.

`verilator_config

// constant functions, evaluated only at elaboration to size the adder trees and taps
coverage_off -file "rtl/core/tq_csa_tree.v" -lines 20-30     // "function integer csa_rows" carry-save tree depth, a localparam
coverage_off -file "rtl/core/tq_ipred_i4.v" -lines 271-311   // "function integer mode_tap" tap index of each mode and position, a localparam table

// unreachable arm
coverage_off -file "rtl/core/tq_regs_bank.v" -lines 125-125  // "default:" the register file enables a bank write only for the nine scalar indices, each with its own arm
