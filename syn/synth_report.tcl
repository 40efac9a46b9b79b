# Table of the full-size synthesis from the unit summaries: tclsh synth_report.tcl MODELS DIGESTS
set models [lindex $argv 0]
set digest_file [lindex $argv 1]

# Units in run order with the digest of the RTL they read now
set units {}
set current [dict create]
set channel [open $digest_file]
foreach line [split [read $channel] \n] {
  if {[llength $line] == 0} {
    continue
  }
  if {[llength $line] != 2} {
    puts "unreadable digest line: $line"
    exit 1
  }
  lappend units [lindex $line 0]
  dict set current [lindex $line 0] [lindex $line 1]
}
close $channel
if {[llength $units] == 0} {
  puts "no unit digests in $digest_file"
  exit 1
}

proc read_summary {file} {
  set fields [dict create boxes {} box_digests {} paths {} unmodelled {}]
  set channel [open $file]
  foreach line [split [read $channel] \n] {
    set key [lindex $line 0]
    switch -- $key {
      "" {}
      box {dict lappend fields boxes [lindex $line 1] [lindex $line 2]}
      box_digest {dict lappend fields box_digests [lindex $line 1] [lindex $line 2]}
      path {dict lappend fields paths [lrange $line 1 end]}
      unmodelled {dict lappend fields unmodelled [lindex $line 1]}
      default {dict set fields $key [lrange $line 1 end]}
    }
  }
  close $channel
  return $fields
}

set required {std_cells std_area macros macro_area setup_wns_WC hold_wns_WC setup_wns_BC
  hold_wns_BC setup_failing_endpoints rtl_digest timing_key}
set numeric {std_cells std_area macros macro_area setup_wns_WC hold_wns_BC
  setup_failing_endpoints}

# Every problem is listed, and any one fails the report
set problems {}
set done [dict create]
foreach unit $units {
  set file [file join $models $unit.summary]
  if {![file exists $file]} {
    lappend problems "$unit: not synthesized"
    continue
  }
  set fields [read_summary $file]
  set lacking {}
  foreach key $required {
    if {![dict exists $fields $key]} {
      lappend lacking $key
    }
  }
  if {![dict exists $fields seconds] && ![dict exists $fields imported]} {
    lappend lacking seconds
  }
  if {[llength $lacking] > 0} {
    lappend problems "$unit: summary lacks [join $lacking {, }]"
    continue
  }
  foreach key $numeric {
    if {![regexp {^[-+]?[0-9]+(\.[0-9]+)?$} [dict get $fields $key]]} {
      lappend problems "$unit: $key is not a number ([dict get $fields $key])"
    }
  }
  if {[dict get $fields rtl_digest] ne [dict get $current $unit]} {
    lappend problems "$unit: synthesized from other RTL ([dict get $fields rtl_digest],\
      now [dict get $current $unit])"
  }
  foreach {box count} [dict get $fields boxes] {
    if {[lsearch -exact [dict get $fields unmodelled] $box] >= 0} {
      continue
    }
    if {![dict exists [dict get $fields box_digests] $box]} {
      lappend problems "$unit: timed without a record of the model of $box"
    } elseif {![dict exists $current $box]} {
      lappend problems "$unit: box $box is no unit of this run"
    } elseif {[dict get [dict get $fields box_digests] $box] ne [dict get $current $box]} {
      lappend problems "$unit: timed through a model of $box from other RTL"
    }
  }
  if {[llength [dict get $fields paths]] == 0} {
    lappend problems "$unit: no worst paths in its summary"
  }
  if {[llength [dict get $fields unmodelled]] > 0} {
    lappend problems "$unit: timed without models of [join [dict get $fields unmodelled]]"
  }
  if {[string is integer -strict [dict get $fields setup_failing_endpoints]]
      && [dict get $fields setup_failing_endpoints] > 0} {
    lappend problems "$unit: fails setup at [dict get $fields setup_failing_endpoints] endpoints"
  }
  dict set done $unit $fields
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
puts [format $row unit instances std_cells macros block_cells block_area setup_wc_ps hold_bc_ps \
  failing seconds]
set total_cells 0
set total_macros 0
set total_area 0.0
set total_seconds 0
set counted 1
dict for {unit fields} $done {
  set count [instances $unit]
  set cells [dict get $fields std_cells]
  set macros [dict get $fields macros]
  set area [expr {[dict get $fields std_area] + [dict get $fields macro_area]}]
  if {$count eq "?"} {
    set counted 0
    lappend problems "$unit: no instance count, because no unit boxes it"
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
  if {[dict exists $fields taken_from]} {
    puts "$unit taken from the run in [dict get $fields taken_from]"
  }
}

puts ""
if {$counted && [dict size $done] == [llength $units]} {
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

if {[llength $problems] > 0} {
  puts ""
  puts "report failed:"
  foreach problem $problems {
    puts "  $problem"
  }
  exit 1
}
