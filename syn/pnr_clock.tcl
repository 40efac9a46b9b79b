# Clock arrival at the unit's own registers, for the port clock's latency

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
