# Hook after the clock tree: the port delays count from the clock pin that
# the tree reaches last at the slow corner, and timing is repaired again
# against them before routing.
proc gsn_last_clock_pin {corner} {
  with_output_to_variable text {
    report_clock_latency -clocks clk -scenes $corner -digits 2
  }
  set edges {}
  set found {}
  foreach line [split $text \n] {
    regexp {^\w+ -> \w+$} $line edges
    if {$edges eq "rise -> rise" &&
        [regexp {^\s{4,}(-?\d+\.\d+) network latency (\S+)$} $line -> late pin]} {
      set found $pin
    }
  }
  if {$found eq {}} {
    error "pnr_cts.tcl: no last clock arrival at $corner in\n$text"
  }
  return $found
}

source [file join [file dirname $::env(GSN_BORDER_BUDGETS)] gsn_unit_borders.tcl]

set reference [get_pins [gsn_last_clock_pin WC]]
if {[llength $reference] != 1} {
  error "pnr_cts.tcl: the last clock pin is not one pin"
}
puts "border reference pin: [get_full_name $reference]"
gsn_unit_borders $::env(GSN_BORDER_BUDGETS) [current_design] $reference

log_cmd estimate_parasitics -placement
repair_timing_helper
set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "pnr_cts.tcl: detailed placement failed after the repair: $message"
}
check_placement -verbose
