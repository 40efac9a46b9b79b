# 533 MHz, ASAP7 units are picoseconds
set clk_period 1876
set in_max [expr {0.25 * $clk_period}]
set in_min 20
set out_max [expr {0.25 * $clk_period}]
set out_min 20

# A unit's ports face the flip-flops of its neighbors, which hang on the same
# block clock tree. Their delays are taken against a virtual clock that is late
# by a typical insertion delay, because against the ideal clock every input
# flop fails hold by its whole insertion delay once the tree is built (about
# 330 ps in the engine, more than the hold repair can buffer).
set io_latency 300

create_clock -name core_clock -period $clk_period [get_ports i_clk]
create_clock -name io_clock -period $clk_period
set_clock_latency $io_latency [get_clocks io_clock]
set_clock_uncertainty 20 [get_clocks {core_clock io_clock}]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $in_max -clock io_clock $data_inputs
set_input_delay -min $in_min -clock io_clock $data_inputs
set_output_delay -max $out_max -clock io_clock [all_outputs]
set_output_delay -min $out_min -clock io_clock [all_outputs]
