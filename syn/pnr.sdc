# 533 MHz, ASAP7 units are picoseconds
set clk_period 1876
set in_max [expr {0.25 * $clk_period}]
set in_min 20
set out_max [expr {0.25 * $clk_period}]
set out_min 20

# Port delays refer to a virtual clock for the neighbors' flip-flops. It has
# no latency here, like the ideal core clock, and pnr_cts_post.tcl gives it the
# insertion delay of the unit's own tree once that is built.
create_clock -name core_clock -period $clk_period [get_ports i_clk]
create_clock -name io_clock -period $clk_period
set_clock_uncertainty 20 [get_clocks {core_clock io_clock}]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $in_max -clock io_clock $data_inputs
set_input_delay -min $in_min -clock io_clock $data_inputs
set_output_delay -max $out_max -clock io_clock [all_outputs]
set_output_delay -min $out_min -clock io_clock [all_outputs]
