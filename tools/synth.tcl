# =============================================================================
# synth.tcl : synthesis and timing reports for one top
# =============================================================================

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top     [env_or SYN_TOP tq_top]
set flist   [env_or SYN_FLIST rtl/tq_top.f]
set sdc     [env_or SYN_SDC syn/tq_top.sdc]
set out     [env_or SYN_OUT build/syn/$top]
set threads [env_or SYN_THREADS 4]
set effort  [env_or SYN_EFFORT medium]
set paths   [env_or SYN_PATHS 10]
set stages  [env_or SYN_STAGES ""]
set hier    [env_or SYN_HIER 0]
file mkdir $out

# -----------------------------------------------------------------------------
# Libraries, standard cells first so that they set the units
# -----------------------------------------------------------------------------
foreach lib [env_or SYN_LIBS ""] {
  read_liberty $lib
}

# -----------------------------------------------------------------------------
# Sources from the file list
# -----------------------------------------------------------------------------
set base [file dirname [file dirname [file normalize $flist]]]
set includes {}
set files {}
set fh [open $flist r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend includes [file join $base [string trimright $dir +]]
  } else {
    lappend files [file join $base $line]
  }
}
close $fh

set read_args [list -top $top -language 1364-2005]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach define [env_or SYN_DEFINES ""] {
  lappend read_args -define $define
}
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n

# Modules stay as cell groups for the report by unit, with logic still
# optimised across their borders
if {$hier} {
  set_keep_hierarchy -all -across
}
read_rtl {*}$read_args {*}$files
link_design $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# Inner stages guide the equivalence check and leave the netlist as it is
if {$stages ne ""} {
  synthesize -effort $effort -stages $stages
} else {
  synthesize -effort $effort
}
write_netlist $out/$top.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_worst_slack -max > $out/wns.rpt
report_tns > $out/tns.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count $paths > $out/paths.rpt
report_checks -path_count 5000 -format end > $out/endpoints.rpt
