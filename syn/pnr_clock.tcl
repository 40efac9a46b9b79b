# Port timing of the layout, shared by the constraints, the CTS hook and sign-off

set ::clock_uncertainty 20

# Port delays against the given clock, with any further options of the
# delay commands (the reference pin after CTS)
#
# On setup a port leaves a quarter of the period to the neighbor's logic, and
# synthesis times the paths across units whole at the top. On hold the
# uncertainty is counted once across the boundary between two units. An
# output has no minimum delay, so it must hold until the uncertainty after
# the edge, and the input on the other side may therefore take its data as
# changing no earlier than that. The neighbor's flip-flop covers the output's
# share with its clock-to-Q (47 ps at the fast corner for a DFFHQx4 of the
# register unit).
proc set_port_delays {clock args} {
  set budget [expr {0.25 * [get_property [get_clocks $clock] period]}]
  set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
  set_input_delay -max $budget -clock $clock {*}$args $data_inputs
  set_input_delay -min $::clock_uncertainty -clock $clock {*}$args $data_inputs
  set_output_delay -max $budget -clock $clock {*}$args [all_outputs]
  set_output_delay -min 0 -clock $clock {*}$args [all_outputs]
}

# Mean clock arrival at the unit's registers
proc mean_clock_arrival {property} {
  set sum 0.0
  set count 0
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin $property]
    if {[string is double -strict $arrival]} {
      set sum [expr {$sum + $arrival}]
      incr count
    }
  }
  if {$count == 0} {
    error "no clock arrival at any register"
  }
  return [expr {round($sum / $count)}]
}

# Flip-flop clock pin nearest the mean arrival at both corners. A pin's
# earliest arrival over the corners is the fast corner's and its latest the
# slow corner's.
proc reference_clock_pin {} {
  set mean_early [mean_clock_arrival arrival_min_rise]
  set mean_late [mean_clock_arrival arrival_max_rise]
  set block [ord::get_db_block]
  set best ""
  set best_distance 0.0
  foreach pin [all_registers -clock_pins] {
    set inst [$block findInst [get_full_name [get_cells -of_objects $pin]]]
    if {$inst eq "NULL" || [[$inst getMaster] isBlock]} {
      continue
    }
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if {![string is double -strict $early] || ![string is double -strict $late]} {
      continue
    }
    set distance [expr {abs($early - $mean_early) + abs($late - $mean_late)}]
    if {$best eq "" || $distance < $best_distance} {
      set best $pin
      set best_distance $distance
    }
  }
  if {$best eq ""} {
    error "no flip-flop clock pin with an arrival"
  }
  return $best
}

# The reference pin of the port delays in a written SDC
proc sdc_reference_pin {sdc_file} {
  set handle [open $sdc_file]
  set text [read $handle]
  close $handle
  set pins {}
  foreach {match name} [regexp -all -inline -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $text] {
    lappend pins $name
  }
  set pins [lsort -unique $pins]
  if {[llength $pins] != 1} {
    error "expected one port reference pin in [file tail $sdc_file], found [llength $pins]"
  }
  return [get_pins [lindex $pins 0]]
}
