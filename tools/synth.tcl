# Synthesis and timing at the ASAP7 slow corner
#
# gatesyn tools/synth.tcl TOP OUT_DIR KEEP FILE_LIST..
# KEEP is "all" to optimise across module borders and then group the cells
# by module, so that area and slack can be read by unit; a Tcl list of
# modules that keep their ports, each place built with the times of the
# whole design; or {} to flatten everything.

lassign $argv top out_dir keep_modules
set file_lists [lrange $argv 3 end]
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set sdc_file [file normalize [file join [file dirname [info script]] .. syn rdc_top.sdc]]
file mkdir $out_dir

# Collect the sources of the file lists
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

set sources {}
foreach list_file $file_lists {
  lappend sources {*}[read_file_list $list_file]
}
puts "synth: $top from [llength $sources] files"

# Read the standard cells first, since the first library sets the time unit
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

# Read the design; the macros come from their Liberty cells. SYNTH_THREADS
# sets the threads, which change the run time but not the netlist.
if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
} else {
  set_thread_count 8
}
read_rtl -top $top -ignore_assertions {*}$sources
if {$keep_modules eq "all"} {
  set_keep_hierarchy -all -across
} elseif {[llength $keep_modules] > 0} {
  set_keep_hierarchy -in_place {*}$keep_modules
}

# Memories over 4,096 bits must sit in macros, so a larger one is an error
set_memory_limit 4096

# Keep every register in the polarity of the text, for the equivalence check
set_design_rules -same_polarity

# Let synthesis buffer signals that fan out to many register and macro pins
set_layout_estimate -figures {pin_trees 4}

read_sdc $sdc_file
synthesize

# Reports
report_results > $out_dir/results.txt
report_worst_slack >> $out_dir/results.txt
report_tns >> $out_dir/results.txt
report_design_area >> $out_dir/results.txt
report_cell_usage > $out_dir/cells_by_module.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_checks -path_count 20 > $out_dir/paths.txt

# Worst path from the reset, which is timed like every other input
report_checks -from [get_ports i_rst_n] > $out_dir/reset_path.txt
set channel [open $out_dir/reset_path.txt r]
set reset_text [read $channel]
close $channel
if {[regexp {Endpoint (\S+), slack (\S+)} $reset_text -> reset_end reset_slack]} {
  puts "synth: worst slack from i_rst_n before repair $reset_slack ps, at $reset_end"
} else {
  set reset_slack none
}

# Count the macros of the netlist by cell
set macro_count [dict create]
foreach cell [get_cells -hierarchical -filter "is_macro == true"] {
  dict incr macro_count [get_property $cell ref_name]
}
set channel [open $out_dir/macros.txt w]
dict for {name count} $macro_count {
  puts $channel "$name $count"
}
close $channel

# Name the unit of a cell or pin by its instance under the top
proc unit_of {name} {
  set slash [string first / $name]
  if {$slash >= 0} {
    set path [string range $name 0 [expr {$slash - 1}]]
  } elseif {![regexp {^((?:g_\w+\[[0-9]+\]\.)?u_\w+)\.} $name -> path]} {
    return (top)
  }
  return [regsub -all {\[[0-9]+\]} $path {[*]}]
}

# Keep the worst endpoint of a unit, at registers or at macros
proc note_slack {kind pin} {
  upvar #0 worst_slack_$kind worst worst_pin_$kind where
  set unit [unit_of [get_full_name $pin]]
  set slack [get_property $pin slack_max]
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
    set where($unit) $pin
  }
}

# Sum cells, registers, macros and area by unit, over all instances of it
array set unit_cells {}
array set unit_registers {}
array set unit_macros {}
array set unit_area {}
array set array_bits {}
array set worst_slack_reg {}
array set worst_pin_reg {}
array set worst_slack_macro {}
array set worst_pin_macro {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_registers($unit) 0
    set unit_macros($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  if {[string match DFF* [get_property $cell ref_name]]} {
    incr unit_registers($unit)
    regsub {\$.*$} $name {} bit
    regsub {(\[[0-9]+\])+$} $bit {} word
    if {[info exists array_bits($word)]} {
      incr array_bits($word)
    } else {
      set array_bits($word) 1
    }
  }
  if {[get_property $cell is_macro]} {
    incr unit_macros($unit)
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      note_slack macro $pin
    }
  }
  set unit_area($unit) [expr {$unit_area($unit) + [get_property $cell area]}]
}
foreach pin [all_registers -data_pins] {
  if {![get_property [get_cells -of_objects $pin] is_macro]} {
    note_slack reg $pin
  }
}

# One line and the worst paths of each unit
proc slack_text {kind unit} {
  upvar #0 worst_slack_$kind worst
  if {![info exists worst($unit)] || $worst($unit) > 1e29} {
    return none
  }
  return [format %.1f $worst($unit)]
}
set channel [open $out_dir/units.txt w]
puts $channel [format "%-26s %9s %9s %6s %11s %11s %11s" unit cells registers macros area_um2 \
  reg_slack macro_slack]
foreach unit [lsort [array names unit_cells]] {
  puts $channel [format "%-26s %9d %9d %6d %11.1f %11s %11s" $unit $unit_cells($unit) \
    $unit_registers($unit) $unit_macros($unit) $unit_area($unit) [slack_text reg $unit] \
    [slack_text macro $unit]]
}
close $channel
proc report_unit_paths {kind file} {
  upvar #0 worst_pin_$kind where
  foreach unit [lsort [array names where]] {
    report_checks -to $where($unit) >> $file
  }
}
file delete $out_dir/unit_paths.txt
report_unit_paths reg $out_dir/unit_paths.txt
report_unit_paths macro $out_dir/unit_paths.txt

# Arrays of the text over 4,096 bits must sit in macros, not in registers
set oversized {}
set channel [open $out_dir/register_arrays.txt w]
foreach word [lsort [array names array_bits]] {
  if {$array_bits($word) >= 1024} {
    puts $channel "$array_bits($word) $word"
  }
  if {$array_bits($word) > 4096} {
    lappend oversized "$word ($array_bits($word) bits)"
  }
}
close $channel

write_netlist $out_dir/$top.v
puts "synth: worst setup slack before repair [worst_slack] ps, netlist in $out_dir/$top.v"
foreach word $oversized {
  puts "synth: register array over 4096 bits outside the RAM wrappers: $word"
}
if {$reset_slack eq "none"} {
  puts "synth: no timed path from i_rst_n"
}
if {[llength $oversized] > 0 || $reset_slack eq "none"} {
  exit 1
}
