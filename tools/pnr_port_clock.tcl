# Port clock of each corner for the layout flow
#
# Every stage sources this after it has loaded the design and its
# constraints, and the sign-off report does too. The flow reads the libraries
# of one corner into one mode. Here each corner of TIMING_CORNERS gets a mode
# of its own, holding the stage's constraints, and a scene of that corner's
# libraries. The virtual clock of the port delays then follows the clock tree
# in each mode apart, so that a port is timed against neighbours at its own
# corner. One mode over both corners would give that clock one latency from
# the fast tree to the slow one (LPN-0102).

proc port_clock_modes {} {
  set corners $::env(TIMING_CORNERS)
  set names [lmap mode [get_modes] {get_property $mode name}]
  if {$names eq $corners} {
    return
  }

  # Keep the stage's constraints for every mode
  set channel [file tempfile sdc_file pnr_port_clock.sdc]
  close $channel
  write_sdc -no_timestamp $sdc_file

  # Read the libraries that the flow left out, in the order of the corners
  foreach corner $corners {
    foreach lib_file $::env(${corner}_LIB_FILES) {
      if {[llength [get_libs -quiet -filter "filename == $lib_file" *]] == 0} {
        read_liberty $lib_file
      }
    }
  }

  # Give each corner its mode and its scene
  foreach corner $corners {
    read_sdc -mode $corner $sdc_file
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }
  file delete $sdc_file

  # Let the port clock of each mode follow that corner's tree. The late
  # latency is the last late arrival, as for a neighbour's register.
  foreach corner $corners {
    set_mode $corner
    align_virtual_clocks -follow -late_arrivals
  }
  set_mode [lindex $corners 0]

  # Name the corners for the flow's power reports, which need one scene each.
  # The flow reads CORNERS before this too, where it would define every corner
  # in one mode, so the setting leaves it empty.
  set ::env(CORNERS) $corners

  # Check that every corner is timed once, and in its own mode
  foreach corner $corners {
    set scenes [lmap scene [get_scenes -modes $corner] {get_property $scene name}]
    if {$scenes ne [list $corner]} {
      error "pnr_port_clock: mode $corner holds the scenes {$scenes}"
    }
  }
  if {[llength [get_scenes]] != [llength $corners]} {
    error "pnr_port_clock: [llength [get_scenes]] scenes for the corners {$corners}"
  }
  puts "pnr_port_clock: corners {$corners} in a mode each"
}

port_clock_modes
