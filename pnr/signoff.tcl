# =============================================================================
# signoff.tcl : per-corner slack and routing figures of the final layout
# =============================================================================

# Runs after the final report, with the extracted parasitics in place. Each
# line of 6_signoff.rpt is a name and a value.

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set out [open $signoff_file w]

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------
foreach corner {WC BC} {
  puts $out [format "setup_ws_%s %.3f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "setup_tns_%s %.3f" $corner [total_negative_slack -max -corner $corner]]
  puts $out [format "hold_ws_%s %.3f" $corner [worst_slack -min -corner $corner]]
  puts $out [format "hold_tns_%s %.3f" $corner [total_negative_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins must carry a wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
set unrouted_names {}
foreach net [$block getNets] {
  set kind [$net getSigType]
  if {$kind eq "POWER" || $kind eq "GROUND"} {
    continue
  }
  set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    if {[llength $unrouted_names] < 20} {
      lappend unrouted_names [$net getName]
    }
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted_nets"
foreach name $unrouted_names {
  puts $out "unrouted_net $name"
}

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $out "cells $cells"
puts $out [format "cell_area %.3f" $area]
close $out

# Worst paths of each check, for the record
report_checks -path_delay max -corner WC -fields {fanout} -digits 1 \
  > [file join $::env(REPORTS_DIR) 6_signoff_setup_WC.rpt]
report_checks -path_delay min -corner BC -fields {fanout} -digits 1 \
  > [file join $::env(REPORTS_DIR) 6_signoff_hold_BC.rpt]
