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

# Port delays count from the arrival of clk at one register of the unit, in
# each corner. The registers of the neighbouring unit sit behind a tree of
# about the same depth, so the two trees cancel at a port. Delays counted
# from the clock source would add the whole tree to every input's hold check.
# Synthesis reads the reference pin as the clock source, so there the inputs
# gain and the outputs lose the depth of its estimated tree.
set ref_pin [lindex [all_registers -clock_pins] 0]

set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $ref_pin $in_ports
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $ref_pin $in_ports
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $ref_pin $out_ports
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $ref_pin $out_ports

set_load 2.0 $out_ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
