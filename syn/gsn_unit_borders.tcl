# Unit border budgets, read by the unit SDCs of synthesis and layout

# Every input and output bit of the unit takes the max delay of its row in the
# table, on the given clock. A port bit without a row stops the SDC.
proc gsn_border_budgets {table clock unit} {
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
      $command -max [lindex $rows($name) 1] -clock $clock $port
    }
  }
  if {[llength $missing] > 0} {
    error "$table has no row for [llength $missing] port bits of $unit, such as\
      [join [lrange $missing 0 4] {, }]"
  }
}
