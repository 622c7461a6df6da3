# =============================================================================
# final_checks.tcl : corner slacks and routed nets of the final layout
# =============================================================================

set signoff [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set out [open $signoff w]

# -----------------------------------------------------------------------------
# Worst setup and hold slack at each corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $out [format "slack %-4s setup %.2f" $corner $setup]
  puts $out [format "slack %-4s hold  %.2f" $corner $hold]
}

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# Nets with fewer than two pins need no wire and are not counted.
set block [ord::get_db_block]
set needed 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr needed
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out "nets needed $needed"
puts $out "nets routed $routed"
close $out
