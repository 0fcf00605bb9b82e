# Rosella-DCOH unit constraints for layout, 575 MHz, ASAP7 units (ps)

set clock_period 1739

# Block ports keep 520 ps outside the block on each side
set block_delay 520

# Ports between units: the sender's output is valid 400 ps after the edge,
# and 120 ps of wire later the receiver has it
set unit_output_valid 400
set unit_wire 120
set unit_input_arrival [expr {$unit_output_valid + $unit_wire}]

# Hold side of every data port
set input_delay_min 50
set output_delay_min 0

# The layout flow and the synthesis script both set DESIGN_NAME to the unit.
# Without it every port would be taken as one between units, so stop.
if {![info exists ::env(DESIGN_NAME)]} {
  error "rdc_unit.sdc: DESIGN_NAME must name the unit"
}
set unit $::env(DESIGN_NAME)

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Port delays count from a virtual clock of the same period. The layout
# script aligns it with the clock at the unit's registers, because the
# neighbouring units sit on the same balanced tree.
create_clock -name core_clk_ports -period $clock_period

# Block ports of each unit, by name
set block_port_names {
  rdc_port        {i_axi_* o_axi_*}
  rdc_host_req    {o_req_* i_req_* i_rsp_* o_rsp_ready}
  rdc_dmem_master {o_dm_* i_dm_*}
  rdc_snoop       {i_snp_valid i_snp_opcode i_snp_addr i_snp_id o_snp_ready o_snprsp_* i_snprsp_ready}
  rdc_regs        {i_apb_* o_apb_* o_irq}
  rdc_spec        {o_spec_valid o_spec_squash o_spec_id}
}
set block_ports {}
if {[dict exists $block_port_names $unit]} {
  foreach name [dict get $block_port_names $unit] {
    lappend block_ports {*}[get_ports $name]
  }
}

# Default budgets of ports between units
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $unit_input_arrival -clock core_clk_ports $data_inputs
set_input_delay -min $input_delay_min -clock core_clk_ports $data_inputs
set_output_delay -max [expr {$clock_period - $unit_output_valid}] -clock core_clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk_ports [all_outputs]

# Block ports and the reset, which comes from outside the block
set block_inputs [get_ports i_rst_n]
set block_outputs {}
foreach port $block_ports {
  if {[get_property $port direction] eq "input"} {
    lappend block_inputs $port
  } else {
    lappend block_outputs $port
  }
}
set_input_delay -max $block_delay -clock core_clk_ports $block_inputs
if {[llength $block_outputs] > 0} {
  set_output_delay -max $block_delay -clock core_clk_ports $block_outputs
}

# Set a named budget on ports of this unit: an input arrives, or an output
# must be valid, at the given time after the clock edge
proc input_arrival {budget_unit ports arrival} {
  if {$budget_unit eq $::unit} {
    set_input_delay -max $arrival -clock core_clk_ports [get_ports $ports]
  }
}
proc output_valid {budget_unit ports valid} {
  if {$budget_unit eq $::unit} {
    set_output_delay -max [expr {$::clock_period - $valid}] -clock core_clk_ports [get_ports $ports]
  }
}
