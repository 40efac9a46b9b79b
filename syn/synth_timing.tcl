# Timing, cell count and timing model of one synthesized unit, run by sta
set design $::env(DESIGN_NAME)
set models $::env(SYNTH_MODELS)
set boxes [expr {[info exists ::env(SYNTH_BOXES)] ? $::env(SYNTH_BOXES) : {}}]
set corners $::env(CORNERS)

# Libraries, with the models of boxed units per corner
# A box without a model stays a black box, so no path through it is timed.
set unmodelled {}
foreach box $boxes {
  if {![file exists [file join $models ${box}_[lindex $corners 0].lib]]} {
    lappend unmodelled $box
  }
}

define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  foreach box $boxes {
    if {[lsearch -exact $unmodelled $box] < 0} {
      read_liberty -corner $corner [file join $models ${box}_${corner}.lib]
    }
  }
}

# The netlist gives every box instance the box's local parameters, which the
# OpenSTA reader rejects. The RTL overrides no parameter of a box (each box is
# synthesized once, with its defaults), so they are dropped from a copy.
set netlist [file join $::env(RESULTS_DIR) 1_2_yosys.v]
if {[llength $boxes] > 0} {
  set source [open $netlist]
  set netlist [file join $::env(RESULTS_DIR) 1_2_yosys_timing.v]
  set copy [open $netlist w]
  set cell ""
  while {[gets $source line] >= 0} {
    if {$cell ne ""} {
      if {[regexp {^\s*\) (.+) \($} $line -> instance]} {
        puts $copy "  $cell $instance ("
        set cell ""
      }
    } elseif {[regexp {^\s*(\S+) #\($} $line -> name] && [lsearch -exact $boxes $name] >= 0} {
      set cell $name
    } else {
      puts $copy $line
    }
  }
  close $source
  close $copy
}

read_verilog $netlist
link_design $design
read_sdc $::env(SDC_FILE)

# Cell count
set std_cells 0
set std_area 0.0
set macros 0
set macro_area 0.0
array set box_count {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set cell [get_property $inst ref_name]
  if {[lsearch -exact $boxes $cell] >= 0} {
    incr box_count($cell)
  } elseif {[string match fake* $cell]} {
    incr macros
    set macro_area [expr {$macro_area + [get_property [get_property $inst liberty_cell] area]}]
  } else {
    incr std_cells
    set std_area [expr {$std_area + [get_property [get_property $inst liberty_cell] area]}]
  }
}

# Slack per corner
set summary [open [file join $models ${design}.summary] w]
puts $summary "design $design"
puts $summary "std_cells $std_cells"
puts $summary [format "std_area %.1f" $std_area]
puts $summary "macros $macros"
puts $summary [format "macro_area %.1f" $macro_area]
foreach box [lsort [array names box_count]] {
  puts $summary "box $box $box_count($box)"
}
foreach box $unmodelled {
  puts $summary "unmodelled $box"
  puts "no timing model for $box, its paths are not timed"
}
foreach corner $corners {
  set scene [sta::find_scene $corner]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 1]
  puts "corner $corner: setup wns $setup ps, hold wns $hold ps"
  puts $summary "setup_wns_$corner $setup"
  puts $summary "hold_wns_$corner $hold"
}
set slow [lindex $corners 0]
puts $summary [format "setup_tns_$slow %.1f" [total_negative_slack -scene $slow -max]]
puts $summary "setup_failing_endpoints [sta::endpoint_violation_count max]"

# Worst paths at the slow corner with their depth in cells, one line each
proc pin_owner {pin} {
  set name [get_full_name $pin]
  return [string range $name 0 [expr {[string last / $name] - 1}]]
}

# Paths that share a startpoint with a worse one are left out, because a
# wide register or RAM row would otherwise fill the list with one path.
set kept {}
foreach path [find_timing_paths -path_delay max -scenes $slow -group_path_count 200 \
                -endpoint_path_count 1] {
  set start [get_property $path startpoint]
  if {[llength $kept] == 5 || [lsearch -exact $kept [get_full_name $start]] >= 0} {
    continue
  }
  lappend kept [get_full_name $start]
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && [pin_owner $pin] ne [pin_owner $start]} {
      incr depth
    }
  }
  set slack [format %.1f [get_property $path slack]]
  puts $summary "path $slack $depth [get_full_name $start] [get_full_name [get_property $path endpoint]]"
}
close $summary

report_checks -path_delay max -scenes $slow -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1
report_checks -path_delay min -scenes [lindex $corners end] -group_path_count 1 -digits 1

# Timing models for the next level up, which the top does not have
foreach corner [expr {$design eq $::env(SYNTH_TOP) ? {} : $corners}] {
  write_timing_model -scene $corner -library_name ${design}_${corner} -cell_name $design \
    [file join $models ${design}_${corner}.lib]
}
puts "SYNTH_DONE $design"
