# Setup slack at WC of every port bit of a finished unit layout
# Run by the flow's "run" target in the unit's flow folder. GSN_PORTS_OUT
# names the table written.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics of the final extraction
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "layout_ports.tcl: $spef is missing"
}
read_spef $spef

set corner WC
report_checks -corner $corner -path_delay max -format end -group_path_count 1 -digits 2

# Worst slack over the paths from an input or to an output, - where none is
# timed. laypnr's per-pin slack is the worst over both corners, so each port
# is searched at WC alone.
proc slack_of {port direction corner} {
  set side [expr {$direction eq "input" ? "-from" : "-to"}]
  set worst {}
  foreach path [find_timing_paths $side $port -path_delay max -corner $corner -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  return [expr {$worst eq {} ? "-" : [format %.1f $worst]}]
}

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

set out [open $::env(GSN_PORTS_OUT) w]
puts $out "port\tdirection\tslack"
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  set direction [get_property $port direction]
  set slack [expr {$name in $clock_ports ? "-" : [slack_of $port $direction $corner]}]
  puts $out [join [list $name $direction $slack] \t]
}
close $out
