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

# The virtual clock of the port delays stands for the neighbors' flip-flops on
# the same block clock tree, so at each corner it arrives when the unit's own
# flip-flops' clock does on average. pnr_cts_post.tcl set one figure for both
# corners from the tree before routing; here the routed tree gives one a
# corner. A clock pin's earliest arrival over the corners is the fast
# corner's (BC) and its latest the slow corner's (WC).
set io_latency(WC) [mean_clock_arrival arrival_max_rise]
set io_latency(BC) [mean_clock_arrival arrival_min_rise]

foreach name $::env(CORNERS) {
  if {![info exists io_latency($name)]} {
    error "no port clock latency for corner $name"
  }
  set_clock_latency -source $io_latency($name) [get_clocks io_clock]
  set scene [sta::find_scene $name]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 1]
  puts "PNR_IO_LATENCY $name $io_latency($name)"
  puts "PNR_CORNER $name $setup $hold"
  if {$name eq "WC"} {
    report_checks -path_delay max -scenes WC -fields {fanout} -digits 1
  } elseif {$name eq "BC"} {
    report_checks -path_delay min -scenes BC -fields {fanout} -digits 1
  }
}
