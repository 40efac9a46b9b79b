# Table of the full-size synthesis from the unit summaries: tclsh synth_report.tcl MODELS UNIT...
set models [lindex $argv 0]
set units [lrange $argv 1 end]

proc read_summary {file} {
  set fields [dict create boxes {} paths {} unmodelled {}]
  set channel [open $file]
  foreach line [split [read $channel] \n] {
    set key [lindex $line 0]
    switch -- $key {
      "" {}
      box {dict lappend fields boxes [lindex $line 1] [lindex $line 2]}
      path {dict lappend fields paths [lrange $line 1 end]}
      unmodelled {dict lappend fields unmodelled [lindex $line 1]}
      default {dict set fields $key [lindex $line 1]}
    }
  }
  close $channel
  return $fields
}

set done {}
set missing {}
foreach unit $units {
  set file [file join $models $unit.summary]
  if {[file exists $file] && ([dict exists [read_summary $file] seconds]
                              || [dict exists [read_summary $file] imported])} {
    dict set done $unit [read_summary $file]
  } else {
    lappend missing $unit
  }
}

# Instances per unit, counted down from the top through the boxes
proc instances {unit} {
  global done
  if {$unit eq "sbr_top"} {
    return 1
  }
  set count 0
  dict for {parent fields} $done {
    foreach {box number} [dict get $fields boxes] {
      if {$box eq $unit} {
        set parent_count [instances $parent]
        if {$parent_count eq "?"} {
          return "?"
        }
        incr count [expr {$number * $parent_count}]
      }
    }
  }
  return [expr {$count > 0 ? $count : "?"}]
}

set row "%-18s %9s %10s %7s %12s %12s %11s %11s %9s %8s"
puts [format $row unit instances std_cells macros block_cells block_area setup_wc_ps hold_bc_ps failing seconds]
set total_cells 0
set total_macros 0
set total_area 0.0
set total_seconds 0
set complete 1
dict for {unit fields} $done {
  set count [instances $unit]
  set cells [dict get $fields std_cells]
  set macros [dict get $fields macros]
  set area [expr {[dict get $fields std_area] + [dict get $fields macro_area]}]
  if {$count eq "?"} {
    set complete 0
    set block_cells ?
    set block_area ?
  } else {
    set block_cells [expr {$cells * $count}]
    set block_area [format %.0f [expr {$area * $count}]]
    incr total_cells $block_cells
    incr total_macros [expr {$macros * $count}]
    set total_area [expr {$total_area + $area * $count}]
  }
  if {[dict exists $fields seconds]} {
    set seconds [dict get $fields seconds]
    incr total_seconds $seconds
  } else {
    set seconds imported
  }
  puts [format $row $unit $count $cells $macros $block_cells $block_area \
    [dict get $fields setup_wns_WC] [dict get $fields hold_wns_BC] \
    [dict get $fields setup_failing_endpoints] $seconds]
}

# Imported netlists were synthesized outside this run, so their time is not in the total
dict for {unit fields} $done {
  if {[dict exists $fields imported] && ![dict exists $fields seconds]} {
    puts "$unit netlist imported from [dict get $fields imported]"
  }
}

puts ""
if {$complete && [llength $missing] == 0} {
  puts [format "block total: %d standard cells, %d macros, %.0f um2, %d s of synthesis and timing" \
    $total_cells $total_macros $total_area $total_seconds]
} else {
  puts "block total not given: some units are missing or have no known instance count"
}

puts ""
puts "worst paths, slow corner (slack ps, depth in cells, startpoint, endpoint):"
dict for {unit fields} $done {
  foreach path [dict get $fields paths] {
    puts "  $unit [join $path]"
  }
}

# Any unit missing, timed only in part or failing setup fails the run
set failed 0
dict for {unit fields} $done {
  if {[llength [dict get $fields unmodelled]] > 0} {
    puts ""
    puts "$unit was timed without models of: [join [dict get $fields unmodelled]]"
    set failed 1
  }
  if {[dict get $fields setup_failing_endpoints] > 0} {
    puts ""
    puts "$unit fails setup at [dict get $fields setup_failing_endpoints] endpoints"
    set failed 1
  }
}

if {[llength $missing] > 0} {
  puts ""
  puts "not synthesized: [join $missing]"
  set failed 1
}
exit $failed
