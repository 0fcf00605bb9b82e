# Sign-off figures of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time each corner in a mode of its own, as every stage of the flow did, with
# the port clock on that corner's tree
if {![info exists ::env(PORT_CLOCK_TCL)]} {
  error "report_unit.tcl: PORT_CLOCK_TCL must name the port clock setting of the flow"
}
source $::env(PORT_CLOCK_TCL)
set corners $::env(TIMING_CORNERS)
foreach corner $corners {
  set_mode $corner
  set_propagated_clock [all_clocks]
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

# Worst and total negative slack, setup and hold, of each corner in its own
# mode. These figures are judged, so a corner without a timed path stops the
# report.
foreach corner $corners {
  foreach {check kind} {setup max hold min} {
    set wns [worst_slack -scene $corner -$kind]
    set tns [total_negative_slack -scene $corner -$kind]
    if {![string is double -strict $wns] || abs($wns) >= 1e20} {
      error "report_unit.tcl: no $check slack at corner $corner"
    }
    puts $report [format "%s_%s_wns_ps %.1f" $check $corner $wns]
    puts $report [format "%s_%s_tns_ps %.1f" $check $corner $tns]
  }
}

# Latency of the port clock in each mode, as its written constraints give it
set pattern {set_clock_latency -source (-early |-late )?(\S+) \[get_clocks \{core_clk_ports\}\]}
foreach corner $corners {
  set channel [file tempfile sdc_file report_unit.sdc]
  close $channel
  write_sdc -mode $corner $sdc_file
  set channel [open $sdc_file r]
  set text [read $channel]
  close $channel
  file delete $sdc_file
  set latency [dict create]
  foreach {match edge value} [regexp -all -inline -- $pattern $text] {
    foreach side {early late} {
      if {$edge eq "" || [string trim $edge] eq "-$side"} {
        dict set latency $side $value
      }
    }
  }
  if {[dict size $latency] != 2} {
    error "report_unit.tcl: no latency of the port clock in mode $corner"
  }
  puts $report [format "port_clock_%s_ps %.1f-%.1f" $corner \
    [dict get $latency early] [dict get $latency late]]
}

# Paths behind the worst figures
foreach corner $corners {
  set_mode $corner
  report_checks -scenes $corner -path_delay max -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -scenes $corner -path_delay min -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}
close $report
