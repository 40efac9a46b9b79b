# Sign-off figures of one routed unit, read by pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(UNIT_SYN_DIR)/pnr_clock.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "PNR_PARASITICS spef"
} else {
  estimate_parasitics -global_routing
  puts "PNR_PARASITICS global_route"
}
set_propagated_clock [all_clocks]

# Cells and nets
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && [$master getType] ne "CORE_WELLTAP" && ![$master isEndCap]} {
    incr cells
  }
}
puts "PNR_CELLS $cells"

# A signal net with two or more pins must carry a routed wire
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts "PNR_NETS $nets $routed"

# The ports refer to the clock pin that the CTS hook chose, so each corner
# times them against that pin's arrival on the routed tree. Its arrival and
# the mean over the unit's registers are given for the record. A clock pin's
# earliest arrival over the corners is the fast corner's (BC) and its latest
# the slow corner's (WC).
# Arrivals are read only after a full timing update, which builds the graph
report_worst_slack -max -digits 1
set reference [sdc_reference_pin $::env(RESULTS_DIR)/6_final.sdc]
puts "PNR_IO_REFERENCE [get_full_name $reference]"
set io_property(WC) arrival_max_rise
set io_property(BC) arrival_min_rise

foreach name $::env(CORNERS) {
  if {![info exists io_property($name)]} {
    error "no port clock arrival for corner $name"
  }
  set latency [get_property $reference $io_property($name)]
  set mean [mean_clock_arrival $io_property($name)]
  set scene [sta::find_scene $name]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 1]
  puts [format "PNR_IO_LATENCY %s %.1f" $name $latency]
  puts "PNR_IO_MEAN $name $mean"
  puts "PNR_CORNER $name $setup $hold"
  if {$name eq "WC"} {
    report_checks -path_delay max -scenes WC -fields {fanout} -digits 1
  } elseif {$name eq "BC"} {
    report_checks -path_delay min -scenes BC -fields {fanout} -digits 1
  }
}
