# =============================================================================
# tq_unit.sdc : clock and port constraints of one unit, 533 MHz (ps)
# =============================================================================

set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A unit port faces another unit of the engine, and some units pass a signal
# straight through to the next. Each side of a port therefore gets 30% of the
# period, so a path through a unit from port to port keeps 40% for its logic.
set in_ports  [delete_from_list [all_inputs] [get_ports clk]]
set out_ports [all_outputs]

set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk $in_ports
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $in_ports
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $out_ports
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk $out_ports

set_load 2.0 $out_ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
