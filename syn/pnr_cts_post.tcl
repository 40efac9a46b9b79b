# Port timing against the unit's own clock tree, then the repair that CTS skipped
#
# Clock tree synthesis marks every clock propagated, the virtual one included,
# which drops its ideal latency. Its latency is given here as a source latency,
# which survives propagation. A neighbor's flip-flops hang on the same block
# clock tree, so their clock is taken to arrive when ours does on average.
#
# The tree is slower at the slow corner than at the fast one by up to about
# 100 ps. One figure for both would let the hold repair see the inputs up to
# that much late at the fast corner, so the early latency is the mean of the
# earliest arrivals (the fast corner's) and the late latency the mean of the
# latest (the slow corner's). Inputs are then timed as at sign-off at the
# corner that limits each check, and outputs up to that difference
# pessimistically at both corners.

source $::env(UNIT_SYN_DIR)/pnr_clock.tcl

# The tree before routing arrives about 50 ps later than the routed one at
# both corners (defect unit: 144 and 234 ps here, 98 and 181 ps at sign-off),
# so the early latency is taken that much earlier to keep the input hold
# repair from counting on clock delay that routing removes.
set early_margin 50
set io_latency_early [expr {[mean_clock_arrival arrival_min_rise] - $early_margin}]
set io_latency_late [mean_clock_arrival arrival_max_rise]
set_clock_latency -source -early $io_latency_early [get_clocks io_clock]
set_clock_latency -source -late $io_latency_late [get_clocks io_clock]
puts "PNR_IO_LATENCY early $io_latency_early late $io_latency_late"

repair_timing_helper

set result [catch { detailed_placement } message]
if {$result != 0} {
  save_progress 4_1_error
  error "Detailed placement failed after the hold repair: $message"
}
check_placement -verbose
