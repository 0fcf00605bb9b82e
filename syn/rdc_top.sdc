# Rosella-DCOH timing constraints, 575 MHz, ASAP7 units (ps)

set clock_period 1739
set io_delay_max 520
set io_delay_min 0

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Data pins and the reset: 30 % of the period is spent outside the block on
# each side
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay_max -clock core_clk $data_inputs
set_input_delay -min $io_delay_min -clock core_clk $data_inputs
set_output_delay -max $io_delay_max -clock core_clk [all_outputs]
set_output_delay -min $io_delay_min -clock core_clk [all_outputs]

# Take the reset net from the pin as ideal before placement, where it has no
# buffer tree yet. Timing of a placed netlist must drop this line, and the
# tree is then bounded by the reset_tree budget of the unit constraints.
set_ideal_network [get_ports i_rst_n]
