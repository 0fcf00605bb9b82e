# Rosella-DCOH unit constraints for layout, 575 MHz, ASAP7 units (ps)

set clock_period 1739
set input_delay_max 520
set input_delay_min 50
set output_delay_max 520
set output_delay_min 0

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Port delays count from a virtual clock of the same period. The layout
# script aligns it with the clock at the unit's registers, because the
# neighbouring units sit on the same balanced tree.
create_clock -name core_clk_ports -period $clock_period

# Time every data port, reset included, at both ends of its window
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clk_ports $data_inputs
set_input_delay -min $input_delay_min -clock core_clk_ports $data_inputs
set_output_delay -max $output_delay_max -clock core_clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk_ports [all_outputs]
