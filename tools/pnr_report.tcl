# Worst slack at each corner of a finished layout, for pnr_check.py
# Run by the flow's "run" target in the unit's flow folder. GSN_TIMING_REPORT
# names the file written.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics of the final extraction
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_report.tcl: $spef is missing"
}
read_spef $spef

# The worst endpoint of each path group, at each corner and check
set report $::env(GSN_TIMING_REPORT)
close [open $report w]
foreach corner {WC BC} {
  foreach check {max min} {
    set out [open $report a]
    puts $out "=== corner $corner $check"
    close $out
    report_checks -corner $corner -path_delay $check -format end \
      -group_path_count 1 -digits 2 >> $report
  }
}

# Signal nets with two or more pins and no wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
set out [open $report a]
puts $out "=== nets"
puts $out "routed $routed"
puts $out "unrouted $unrouted"
close $out
