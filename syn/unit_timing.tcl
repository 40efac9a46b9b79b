# Worst setup slack of a synthesized unit at the slow corner, hold at the fast corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# No placement yet, so these are gate delays with ABC's own buffering and no wires
foreach name {WC BC} {
  set scene [sta::find_scene $name]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 1]
  puts "corner $name: setup wns $setup ps, hold wns $hold ps"
}

report_checks -path_delay max -scenes WC -group_path_count 5 -fields {fanout} -digits 1
report_design_area
puts "UNIT_SLOW_WNS [sta::format_time [sta::worst_slack_scene [sta::find_scene WC] max] 1] ps"
