# =============================================================================
# tq_cabac.sdc : clock and port constraints of the coder, 533 MHz (ps)
# =============================================================================

set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Port budgets: the surrounding pipe registers its side of every port
set in_ports  [delete_from_list [all_inputs] [get_ports clk]]
set out_ports [all_outputs]

set_input_delay  -max [expr {0.40 * $clk_period}] -clock clk $in_ports
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $in_ports
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk $out_ports
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk $out_ports

set_load 2.0 $out_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports

# The reset is asserted asynchronously and released through the synchronizer,
# so its input has no timing relation to clk.
set_false_path -from [get_ports rst_n]
