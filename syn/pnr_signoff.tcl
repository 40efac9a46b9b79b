# Sign-off figures of one routed unit, read by pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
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

foreach name $::env(CORNERS) {
  set scene [sta::find_scene $name]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 1]
  puts "PNR_CORNER $name $setup $hold"
}

report_checks -path_delay max -scenes WC -fields {fanout} -digits 1
report_checks -path_delay min -scenes BC -fields {fanout} -digits 1
