# Rosella-DCOH unit constraints for layout, 575 MHz, ASAP7 units (ps)

set clock_period 1739

# Block ports keep 520 ps outside the block on each side
set block_delay 520

# Ports between units: the sender's output is valid 400 ps after the edge,
# and 120 ps of wire later the receiver has it
set unit_output_valid 400
set unit_wire 120
set unit_input_arrival [expr {$unit_output_valid + $unit_wire}]

# Spare of every named budget, before its last receiver
set budget_spare 100

# Gates of the top level between units: the AND that accepts a snoop, the AND
# of the banks' init_done, the ORs of the ports' MSHR reports and the error
# collection. They take up to 100 ps ahead of the wire, and a receiver of
# their nets has them that much and the spare later than the wire alone
# would bring them.
set top_logic 100
set top_logic_arrival [expr {$unit_input_arrival + $top_logic + $budget_spare}]

# Reset distribution. The block input is valid at 520 ps, and the top-level
# buffer tree from the block pin to the 27 unit instances may take 300 ps of
# the rest, so every unit pin has the reset by 820 ps.
set reset_tree 300
set reset_arrival [expr {$block_delay + $reset_tree}]

# Hold side of every data port. A sender's outputs must hold for
# unit_delay_min after the edge, the minimum that its receivers assume, and
# block ports keep the 0 ps of the block constraints. Layout times each
# corner's ports against a virtual clock that runs from the earliest to the
# last arrival of the unit's own tree at that corner, so an output already
# holds past the clock edge at the last register of a neighbour on a tree
# like this one.
set unit_delay_min 0
set block_delay_min 0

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
set_input_delay -min $unit_delay_min -clock core_clk_ports $data_inputs
set_output_delay -max [expr {$clock_period - $unit_output_valid}] -clock core_clk_ports [all_outputs]
set_output_delay -min [expr {-$unit_delay_min}] -clock core_clk_ports [all_outputs]

# Block ports, the reset included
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
set_input_delay -min $block_delay_min -clock core_clk_ports $block_inputs
if {[llength $block_outputs] > 0} {
  set_output_delay -max $block_delay -clock core_clk_ports $block_outputs
  set_output_delay -min $block_delay_min -clock core_clk_ports $block_outputs
}

# reset_tree: the reset after the top-level tree
set_input_delay -max $reset_arrival -clock core_clk_ports [get_ports i_rst_n]

# Named budgets. Each line gives the time after the clock edge at which an
# input arrives or by which an output must be valid, for the signals that
# cannot keep the default. Every budget leaves at least 100 ps of the period
# unused between its sender and its receiver.
#
# The 4x4 match takes registered offers and registered bank readiness, so its
# valid passes through rdc_dispatch without a register: the port's 400 ps and
# 120 ps of wire, the match, 120 ps of wire and the bank's input choice to the
# tag SRAM address, with 100 ps of the period unused.
proc arrival_at {ports arrival} {
  set_input_delay -max $arrival -clock core_clk_ports [get_ports $ports]
}
proc valid_by {ports valid period} {
  set_output_delay -max [expr {$period - $valid}] -clock core_clk_ports [get_ports $ports]
}

if {$unit eq "rdc_tag_bank"} {
  # bias_lookup: region bias of the C2 line from the ownership unit
  arrival_at i_bias 1260
  # mshr_cam: MSHR CAM result for the C2 line
  arrival_at i_cam 1360
  # wbb_cam: writeback-buffer CAM result, and the snoop op that changes it
  valid_by o_wbb_snp_valid 480 $clock_period
  arrival_at i_wbb_cam 1320
  # wbb_data: writeback-buffer entry data for a snoop response
  arrival_at i_wbb_snp_data 780
  # victim_valid: victim handed to the writeback buffer
  valid_by o_vict_valid 250 $clock_period
  # bank_request: request fields from the 4x4 match
  arrival_at i_req 1300
  # request_valid: valid of the 4x4 match
  arrival_at i_req_valid 1100
  # read_cancel: cancel of an offered read, through the dispatch grants
  arrival_at i_req_cancel 690
  # bank_write_data: write data through the dispatch crossbar
  arrival_at i_wdata 1080
  # snoop_ready: tag slot free for a snoop, from the bank's claim register
  valid_by o_snp_ready 700 $clock_period
  # snoop_new_line: line of the snoop being accepted, from the block inputs,
  # and its valid, the AND of the block input with the snoop engine's ready
  arrival_at {i_snp_new_valid i_snp_new_line} 920
  # mshr_report: ORs of the ports' MSHR claimant reports
  arrival_at {i_mshr_waiting i_mshr_claimant} $top_logic_arrival
  # data_read: way read from the data bank macros
  arrival_at i_data_rdata 820
}

if {$unit eq "rdc_data_bank"} {
  # data_read: way read from the data bank macros
  valid_by o_rdata 600 $clock_period
}

if {$unit eq "rdc_own"} {
  # bias_lookup: region bias of the C2 line and of a snoop line
  valid_by {o_bank_bias o_snp_bias} 1040 $clock_period
  # error_report: device-memory write errors ORed over the banks
  arrival_at i_dm_wr_err $top_logic_arrival
}

if {$unit eq "rdc_snoop"} {
  # bias_lookup: region bias of a snoop line
  arrival_at i_bias 1260
  # mshr_snoop_check: MSHR check of a new snoop
  arrival_at i_chk 1180
  # snoop_ready: tag slot free for a snoop, from the bank's claim register
  arrival_at i_op_ready 920
  # snoop_new_line: the ready leaves the AND with the block input its share,
  # 120 ps of wire and 100 ps before the receivers' 920 ps
  valid_by o_snp_ready [expr {920 - $budget_spare - $unit_wire - $top_logic}] $clock_period
  # init_done: AND of the banks' flags
  arrival_at i_init_done $top_logic_arrival
}

if {$unit eq "rdc_mshr_slice"} {
  # mshr_cam: MSHR CAM result for the C2 line
  valid_by o_cam 1140 $clock_period
  # mshr_snoop_check: MSHR check of a new snoop
  valid_by o_snp_chk 960 $clock_period
  # read_error_line: line of a device-memory read error, to the error register
  valid_by o_dm_rd_err_line 760 $clock_period
  # delivery_ready: delivery taken by the result crossbar
  arrival_at i_dlv_ready 1100
}

if {$unit eq "rdc_wbb"} {
  # wbb_cam: writeback-buffer CAM result, and the snoop op that changes it
  arrival_at i_snp_valid 600
  valid_by o_cam 1100 $clock_period
  # wbb_data: entry data and fields chosen from the four entries
  valid_by {o_snp_data o_dm_wr o_dm_wr_data} 560 $clock_period
  valid_by {o_ev o_ev_data} 520 $clock_period
  # victim_valid: victim handed to the writeback buffer
  arrival_at i_vict_valid 470
  # snoop_ready: tag slot free for a snoop, from the bank's claim register
  arrival_at i_snp_op_ready 920
}

if {$unit eq "rdc_dmem_master"} {
  # wbb_data: entry data and fields chosen from the four entries
  arrival_at {i_wr i_wr_data} 780
}

if {$unit eq "rdc_host_req"} {
  # wbb_data: entry data and fields chosen from the four entries
  arrival_at {i_wbb_ev i_wbb_ev_data} 740
  # snoop_new_line: line of the snoop being accepted, from the block inputs
  arrival_at {i_snp_new_valid i_snp_new_line} 920
}

if {$unit eq "rdc_dispatch"} {
  # result_crossbar: bank and fill results through the crossbar to the ports
  valid_by {o_port_res_valid o_port_res o_port_res_data} 1160 $clock_period
  # spec_alloc: speculation ID taken for a delivery
  valid_by {o_spec_alloc_valid o_spec_alloc_mshr o_spec_alloc_epoch} 900 $clock_period
  # delivery_ready: delivery taken by the result crossbar
  valid_by o_dlv_ready 880 $clock_period
  # port_grant: 4x4 match result back to the ports
  valid_by o_port_grant 880 $clock_period
  # port_request: request fields offered by the ports
  arrival_at i_port_req 820
  # bank_request: request fields from the 4x4 match
  valid_by o_bank_req 1080 $clock_period
  # request_valid: valid of the 4x4 match
  valid_by o_bank_req_valid 880 $clock_period
  # read_cancel: cancel of an offered read, through the dispatch grants
  arrival_at i_port_cancel 320
  valid_by o_bank_cancel 470 $clock_period
  # bank_write_data: write data through the dispatch crossbar
  valid_by o_bank_wdata 860 $clock_period
}

if {$unit eq "rdc_port"} {
  # result_crossbar: bank and fill results through the crossbar to the ports
  arrival_at {i_res_valid i_res i_res_data} 1380
  # port_grant: 4x4 match result back to the ports
  arrival_at i_req_grant 1100
  # port_request: request fields offered by the ports
  valid_by o_req 600 $clock_period
  # read_cancel: cancel of an offered read, from the cancel register
  valid_by o_req_cancel 200 $clock_period
  # read_beat: R beat transfer, to the speculation tracker
  valid_by o_rbeat_valid 1000 $clock_period
  # partition_id: the port's partition register into the request fields
  arrival_at i_part 340
  # init_done: AND of the banks' flags
  arrival_at i_init_done $top_logic_arrival
}

if {$unit eq "rdc_spec"} {
  # read_beat: R beat transfer, to the speculation tracker
  arrival_at i_rbeat_valid 1220
  # spec_alloc: speculation ID taken for a delivery
  arrival_at {i_alloc_valid i_alloc_mshr i_alloc_epoch} 1120
}

if {$unit eq "rdc_regs"} {
  # read_error_line: line of a device-memory read error, valid at 760 ps,
  # through the select of the error collection to the error register
  arrival_at i_dm_rd_err_line [expr {760 + $top_logic + $unit_wire + $budget_spare}]
  # error_report: error flags and the write error line through the error
  # collection, and init_done through the AND of the banks' flags
  arrival_at {i_proto_err i_dm_rd_err i_dm_wr_err i_dm_wr_err_line i_init_done} $top_logic_arrival
  # partition_id: the port's partition register into the request fields
  valid_by o_cfg 220 $clock_period
}
