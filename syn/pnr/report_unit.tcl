# Sign-off figures of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Apply the port clock setting of the flow, where one is given
if {[info exists ::env(PORT_CLOCK_TCL)]} {
  source $::env(PORT_CLOCK_TCL)
}

# Take the wire loads from the extraction of the finish step
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORT_FILE) w]
set block [ord::get_db_block]

# Count the logic cells and macros and their area, fill and taps left out
set cells 0
set macros 0
set area 0.0
set dbu [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE* $type] && $type ne "CORE"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight] / $dbu / $dbu}]
}
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "area_um2 %.1f" $area]

# Count the signal nets that connect pins but carry no wire
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report [format "open_nets %d" $open_nets]

# Worst and total negative slack, setup and hold, at both corners, against
# the port clock as the flow aligned it. These figures are judged.
foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set wns [worst_slack -corner $corner -$kind]
    set tns [total_negative_slack -corner $corner -$kind]
    puts $report [format "%s_%s_wns_ps %.1f" $check $corner $wns]
    puts $report [format "%s_%s_tns_ps %.1f" $check $corner $tns]
  }
}

# Paths behind the worst figures
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}

# The aligned port clock spans the trees of both corners. Time each corner
# again with the port clock on that corner's own tree, which a unit and its
# neighbours share on one die, to show how much slack the span takes.
if {![info exists ::env(PORT_CLOCK_CORNER_TCL)]} {
  error "report_unit.tcl: PORT_CLOCK_CORNER_TCL must name the port clock setting of one corner"
}
source $::env(PORT_CLOCK_CORNER_TCL)
foreach corner $::env(CORNERS) {
  lassign [align_port_clock_to_corner core_clk_ports core_clk $corner \
    $::env(REPORTS_DIR)/port_clock_$corner.tmp] early late
  puts $report [format "corner_port_clock_%s_ps %.1f-%.1f" $corner $early $late]
  foreach {check kind} {setup max hold min} {
    puts $report [format "corner_%s_%s_wns_ps %.1f" $check $corner \
      [worst_slack -corner $corner -$kind]]
  }
}
close $report
