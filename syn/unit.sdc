# 533 MHz, ASAP7 units are picoseconds
set clk_period 1876
set io_max [expr {0.2 * $clk_period}]
set io_min 0

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
