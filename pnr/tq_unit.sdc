# =============================================================================
# tq_unit.sdc : clock and port budgets of one unit, 533 MHz (ps)
# =============================================================================

set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# The unit's name comes from the layout flow, or from synthesis run alone
if {[info exists ::env(DESIGN_NAME)]} {
  set unit $::env(DESIGN_NAME)
} else {
  set unit $::env(SYN_TOP)
}

# Port delays count from the arrival of clk at one register of the unit, in
# each corner. The registers of the neighbouring unit sit behind a tree of
# about the same depth, so the two trees cancel at a port. Delays counted
# from the clock source would add the whole tree to every input's hold check.
# Synthesis reads the reference pin as the clock source, so there the inputs
# gain and the outputs lose the depth of its estimated tree.
set ref_pin [lindex [all_registers -clock_pins] 0]

proc port_budget {dir share patterns} {
  global clk_period ref_pin
  set ports [get_ports $patterns]
  if {$dir eq "in"} {
    set_input_delay -max [expr {$share * $clk_period}] -clock clk -reference_pin $ref_pin $ports
  } else {
    set_output_delay -max [expr {$share * $clk_period}] -clock clk -reference_pin $ref_pin $ports
  }
}

# -----------------------------------------------------------------------------
# Default shares: the driving unit 35%, the receiving unit 65%
# -----------------------------------------------------------------------------
set in_ports  [delete_from_list [all_inputs] [get_ports clk]]
set out_ports [all_outputs]

set_input_delay  -max [expr {0.35 * $clk_period}] -clock clk -reference_pin $ref_pin $in_ports
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $ref_pin $in_ports
set_output_delay -max [expr {0.65 * $clk_period}] -clock clk -reference_pin $ref_pin $out_ports
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $ref_pin $out_ports

# -----------------------------------------------------------------------------
# Paths through a unit (microarchitecture, Table 17)
# -----------------------------------------------------------------------------
# Each entry gives the maximum delay of the listed ports as a share of the
# period: an input share is the time the driving side has used, an output
# share the time left to the units behind the port.
set budgets {
  tq_out {
    out {0.80 {out_rd_* out_px_* out_mk_hold}}
    in  {0.65 {pool_rd_* pool_px_*}}
    in  {0.20 {regs_abort_valid}}
    out {0.35 {out_h_ready}}
  }
  tq_pool {
    in  {0.20 {out_rd_* out_px_* cost_wb_lbuf cost_wb_cbuf}}
    out {0.35 {pool_rd_* pool_px_* pool_wb_*}}
    out {0.80 {pool_la_* pool_lb_* pool_cb_*}}
    in  {0.65 {cost_la_take}}
    in  {0.70 {inter_lb_take inter_cb_take}}
  }
  tq_cost {
    out {0.80 {cost_wb_lbuf cost_wb_cbuf cost_s2_release cost_s2_drop cost_src_blk cost_spp_blk}}
    in  {0.65 {pre_src_l pre_spp_*}}
    in  {0.20 {pool_la_valid pool_la_id}}
    in  {0.15 {pre_s2_abort}}
    out {0.35 {cost_la_take}}
    out {0.70 {cost_mb_abort}}
    in  {0.45 {pre_s2_valid}}
    in  {0.65 {out_h_ready}}
    out {0.30 {cost_mb_start_next}}
  }
  tq_inter {
    in  {0.20 {pool_lb_valid pool_lb_id pool_cb_valid pool_cb_id}}
    in  {0.30 {cost_mb_abort}}
    out {0.30 {inter_lb_take inter_cb_take}}
    out {0.80 {inter_src_blk}}
    in  {0.65 {pre_src_x}}
  }
  tq_nbr {
    in  {0.65 {pool_wb_* pre_s2_slot_ws}}
    out {0.80 {nbr_fetch_done nbr_wb_busy}}
    in  {0.70 {cost_mb_start_next}}
    in  {0.20 {pre_s1_*}}
    out {0.35 {nbr_s1_avail}}
  }
  tq_regs {
    out {0.80 {regs_ws_done regs_dq_ready regs_abort_valid regs_abort_stream regs_abort_tag}}
    in  {0.65 {pre_s2_slot pre_dq_qid pre_dq_drop pre_desc_valid pre_desc_slice}}
    in  {0.55 {pre_abort_valid}}
    out {0.25 {regs_abort_ack}}
  }
  tq_pre {
    out {0.85 {pre_s2_abort}}
    out {0.80 {pre_s1_*}}
    in  {0.20 {inter_src_blk cost_src_blk cost_spp_blk cost_s2_release cost_s2_drop nbr_fetch_done regs_ws_done
               regs_dq_ready regs_abort_valid regs_abort_stream regs_abort_tag out_mk_hold
               s_src_tdata s_src_tvalid s_src_tlast}}
    out {0.35 {pre_src_x pre_src_l pre_spp_* pre_s2_slot_ws pre_dq_qid pre_dq_drop pre_desc_valid pre_desc_slice
               s_src_tready}}
    out {0.55 {pre_s2_valid}}
    in  {0.65 {nbr_s1_avail}}
    out {0.45 {pre_abort_valid}}
    in  {0.75 {regs_abort_ack}}
  }
}

if {[dict exists $budgets $unit]} {
  foreach {dir entry} [dict get $budgets $unit] {
    port_budget $dir [lindex $entry 0] [lindex $entry 1]
  }
}

# -----------------------------------------------------------------------------
# Engine ports
# -----------------------------------------------------------------------------
# A unit input wired straight to an engine input gets the engine's budgets
# (40% maximum, 5% minimum), to avoid timing it looser than the surrounding
# pipe's contract. The engine outputs that a unit drives straight (irq,
# prdata, pready, pslverr, m_rec_*, m_pix_*) keep the default 65%, which is
# tighter than the engine's 40% output delay. Every unit's rst_n comes from
# the reset synchronizer's flop, not from the engine's port, so it keeps the
# default shares.
set engine_inputs {
  tq_regs {psel penable pwrite paddr pwdata pstrb pprot}
  tq_out  {m_rec_tready m_pix_tready instance_id}
  tq_cost {instance_id}
}

if {[dict exists $engine_inputs $unit]} {
  set ports [get_ports [dict get $engine_inputs $unit]]
  set_input_delay -max [expr {0.40 * $clk_period}] -clock clk -reference_pin $ref_pin $ports
  set_input_delay -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $ref_pin $ports
}

set_load 2.0 $out_ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
