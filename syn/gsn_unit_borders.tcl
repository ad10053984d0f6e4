# Unit border budgets, read by the unit SDCs of synthesis and layout

# Every input and output bit of the unit takes the max delay of its row in the
# table, on the given clock. A port bit without a row stops the SDC. With a
# reference pin the delays count from the clock's arrival at that pin.
proc gsn_border_budgets {table clock unit {reference {}}} {
  set counted {}
  if {$reference ne {}} {
    set counted [list -reference_pin $reference]
  }

  set handle [open $table]
  set text [read $handle]
  close $handle

  array set rows {}
  foreach line [split $text \n] {
    if {$line eq {} || [string index $line 0] eq "#"} {
      continue
    }
    set fields [split $line \t]
    if {[llength $fields] != 5} {
      error "$table: cannot read '$line'"
    }
    lassign $fields module port direction delay
    if {$module eq $unit} {
      set rows($port) [list $direction $delay]
    }
  }

  set missing {}
  foreach {direction command ports} [list \
      input set_input_delay [all_inputs -no_clocks] \
      output set_output_delay [all_outputs]] {
    foreach port $ports {
      set name [get_full_name $port]
      if {![info exists rows($name)] || [lindex $rows($name) 0] ne $direction} {
        lappend missing $name
        continue
      }
      $command -max [lindex $rows($name) 1] -clock $clock {*}$counted $port
    }
  }
  if {[llength $missing] > 0} {
    error "$table has no row for [llength $missing] port bits of $unit, such as\
      [join [lrange $missing 0 4] {, }]"
  }
}

# The borders of a unit layout: the max delays of the table and the minimum
# delays, one flop's clock-to-Q at the fast corner in and one hold time out,
# all counted from the clock's arrival at the reference pin.
proc gsn_unit_borders {table unit reference} {
  gsn_border_budgets $table clk $unit $reference
  set_input_delay -min 35 -clock clk -reference_pin $reference [all_inputs -no_clocks]
  set_output_delay -min -10 -clock clk -reference_pin $reference [all_outputs]
}
