# Port timing against the unit's own clock tree, then the repair that CTS skipped
#
# A neighbor's flip-flops hang on the same block clock tree, so their clock is
# taken to arrive when ours does on average. The ports are moved onto the
# clock pin of our flip-flop nearest the mean at both corners, as the delays'
# reference pin. Its arrival is propagated at each corner and stage, so the
# repair sees the neighbor as sign-off does. A latency on the virtual clock
# would be one figure for both corners, wrong at one of them by the
# difference between their trees.

source $::env(UNIT_SYN_DIR)/pnr_clock.tcl

set reference [reference_clock_pin]
puts [format "PNR_IO_REFERENCE %s early %.1f late %.1f mean early %d late %d" \
  [get_full_name $reference] \
  [get_property $reference arrival_min_rise] [get_property $reference arrival_max_rise] \
  [mean_clock_arrival arrival_min_rise] [mean_clock_arrival arrival_max_rise]]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
unset_input_delay -clock io_clock $data_inputs
unset_output_delay -clock io_clock [all_outputs]
delete_clock io_clock
set_port_delays core_clock -reference_pin $reference

repair_timing_helper

set result [catch { detailed_placement } message]
if {$result != 0} {
  save_progress 4_1_error
  error "Detailed placement failed after the hold repair: $message"
}
check_placement -verbose
