# Synthesis of one unit for layout, with the timing of its ports
#
# gatesyn tools/synth_unit.tcl UNIT OUT_DIR THREADS FILE_LIST
# DESIGN_NAME must name the unit, for the unit constraints.

lassign $argv unit out_dir threads file_list
set root [file normalize [file join [file dirname [info script]] ..]]
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set sdc_file $root/syn/pnr/rdc_unit.sdc
file mkdir $out_dir

# Collect the sources of the file list
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] \n] {
    set line [string trim [regsub {(//|#).*$} $line {}]]
    if {$line ne {}} {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# Read the slow-corner cells first, since the first library sets the time unit
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz]
}
lappend cell_libs $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_libs {}
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64} {
  lappend macro_libs $lib_dir/$macro.lib
}
read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the unit; the macros come from their Liberty cells
set_thread_count $threads
read_rtl -top $unit -ignore_assertions {*}[read_file_list $file_list]
set_reset_inputs i_rst_n

# Keep every register in the polarity of the text, for the equivalence check
set_design_rules -same_polarity

read_sdc $sdc_file

# Leave the named port signals untimed, so that paths known to miss do not
# let synthesis relax the rest of the unit while the rest is measured
if {[info exists env(UNIT_UNTIMED_PORTS)]} {
  foreach name $env(UNIT_UNTIMED_PORTS) {
    set ports [get_ports $name]
    if {[get_property [lindex $ports 0] direction] eq "input"} {
      set_false_path -from $ports
    } else {
      set_false_path -to $ports
    }
    puts "synth_unit: $name left untimed"
  }
}
synthesize -stages $out_dir/eq/in/stages
write_netlist $out_dir/$unit.v
report_cell_usage > $out_dir/synth_stat.txt
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# Name the signal of a port bit
proc signal_of {name} {
  return [regsub {\[[0-9]+\]$} $name {}]
}

# Worst path of some ports to or from one clock, as a list of start, end,
# port delay, arrival, required time and slack; empty where none is timed
proc worst_path {direction ports clock scratch} {
  if {$direction eq "input"} {
    report_checks -from $ports -to [get_clocks $clock] > $scratch
  } else {
    report_checks -from [get_clocks $clock] -to $ports > $scratch
  }
  set channel [open $scratch r]
  set text [read $channel]
  close $channel
  if {![regexp {Endpoint (\S+), slack (\S+)} $text -> end slack]} {
    return {}
  }
  regexp {Startpoint (\S+),} $text -> start
  regexp {(\S+)\s+arrival at} $text -> arrival
  regexp {(\S+)\s+required} $text -> required
  set delay 0.0
  regexp {(\S+)\s+\S+\s+input delay} $text -> delay
  return [list $start $end $delay $arrival $required $slack]
}

# Gather the bits of each signal
array set signal_bits {}
array set direction {}
array set through_inputs {}
array set through_outputs {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set signal [signal_of [get_full_name $port]]
  lappend signal_bits($signal) $port
  set direction($signal) [get_property $port direction]
}

# Time each signal apart by where its paths start and end: registers and
# macros run on core_clk, other units and the block's ports on core_clk_ports.
# An output's share is its arrival from the registers, an input's share the
# time from the pin to the latest register, and a path through the unit from
# port to port is shown by its time inside the unit.
set scratch $out_dir/port_path.tmp
set channel [open $out_dir/ports.txt w]
puts $channel [format "%-22s %-6s %5s %9s %9s %9s %9s  %s" signal dir bits delay share \
  through slack worst_path]
file delete $out_dir/port_paths.txt
foreach signal [lsort [array names signal_bits]] {
  set ports $signal_bits($signal)
  set register_path [worst_path $direction($signal) $ports core_clk $scratch]
  set port_path [worst_path $direction($signal) $ports core_clk_ports $scratch]
  set delay -
  set share -
  set through -
  set slack 1e30
  set where -
  if {[llength $register_path] > 0} {
    lassign $register_path start end port_delay arrival required path_slack
    set delay [format %.0f $port_delay]
    if {$direction($signal) eq "input"} {
      set share [format %.0f [expr {1739.0 - $port_delay - $path_slack}]]
    } else {
      set share [format %.0f $arrival]
      set delay [format %.0f [expr {1739.0 - $required}]]
    }
    set slack $path_slack
    set where "$start -> $end"
  }
  if {[llength $port_path] > 0} {
    lassign $port_path start end port_delay arrival required path_slack
    set through [format %.0f [expr {$arrival - $port_delay}]]
    if {$direction($signal) eq "input"} {
      set through_inputs($signal) 1
    } else {
      set through_outputs($signal) 1
    }
    if {$path_slack < $slack} {
      set slack $path_slack
      set where "$start -> $end"
    }
  }
  set slack_text [expr {$slack > 1e29 ? "none" : [format %.1f $slack]}]
  puts $channel [format "%-22s %-6s %5d %9s %9s %9s %9s  %s" $signal $direction($signal) \
    [llength $ports] $delay $share $through $slack_text $where]
  if {$slack < 0} {
    foreach clock {core_clk core_clk_ports} {
      set paths [open $out_dir/port_paths.txt a]
      puts $paths "=== $signal $direction($signal) $clock"
      close $paths
      if {$direction($signal) eq "input"} {
        report_checks -from $ports -to [get_clocks $clock] >> $out_dir/port_paths.txt
      } else {
        report_checks -from [get_clocks $clock] -to $ports >> $out_dir/port_paths.txt
      }
    }
  }
}
close $channel

# Time through the unit from each input signal to each output signal, where
# both have paths from port to port
set channel [open $out_dir/through.txt w]
puts $channel [format "%-22s %-22s %9s %9s" input output through slack]
foreach input [lsort [array names through_inputs]] {
  foreach output [lsort [array names through_outputs]] {
    report_checks -from $signal_bits($input) -to $signal_bits($output) > $scratch
    set text [read [set file [open $scratch r]]]
    close $file
    if {![regexp {(\S+)\s+\S+\s+input delay} $text -> input_delay]} {
      continue
    }
    regexp {(\S+)\s+arrival at} $text -> arrival
    regexp {Endpoint \S+, slack (\S+)} $text -> slack
    puts $channel [format "%-22s %-22s %9.0f %9.1f" $input $output [expr {$arrival - $input_delay}] $slack]
  }
}
close $channel
file delete $scratch
puts "synth_unit: $unit worst setup slack [worst_slack] ps, ports in $out_dir/ports.txt"
