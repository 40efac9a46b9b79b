# 533 MHz, ASAP7 units are picoseconds
set clk_period 1876

source $::env(UNIT_SYN_DIR)/pnr_clock.tcl

# Until the unit's clock tree is built, the ports refer to a virtual clock for
# the neighbors' flip-flops, ideal like the core clock. pnr_cts_post.tcl then
# moves them onto one of our own flip-flops' clock pins.
create_clock -name core_clock -period $clk_period [get_ports i_clk]
create_clock -name io_clock -period $clk_period
set_clock_uncertainty $clock_uncertainty [get_clocks {core_clock io_clock}]

set_port_delays io_clock
