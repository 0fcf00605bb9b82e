# Port clock of one corner for the sign-off report
#
# An aligned virtual clock has one latency, which spans the trees of every
# corner (LPN-0102), so a port would be timed against a neighbour whose tree
# runs at another corner than its own data path. Stop following the tree and
# give the virtual clock the earliest and latest arrival of the unit's clock
# at its registers in the corner being timed, so that neighbours on one die
# share the corner.
proc align_port_clock_to_corner {virtual_clock clock corner scratch} {
  align_virtual_clocks -stop
  report_clock_latency -clock $clock -corner $corner > $scratch
  set channel [open $scratch r]
  set text [read $channel]
  close $channel
  file delete $scratch

  # Take the earliest and latest arrival over both edges
  set early {}
  set late {}
  foreach {match soonest last} [regexp -all -inline -- {-+\n\s*([0-9.]+)\s+([0-9.]+) latency} $text] {
    if {$early eq {} || $soonest < $early} {
      set early $soonest
    }
    if {$late eq {} || $last > $late} {
      set late $last
    }
  }
  if {$early eq {}} {
    error "pnr_port_clock_corner: no latency of $clock at corner $corner"
  }
  set_clock_latency -source -early $early [get_clocks $virtual_clock]
  set_clock_latency -source -late $late [get_clocks $virtual_clock]
  return [list $early $late]
}
