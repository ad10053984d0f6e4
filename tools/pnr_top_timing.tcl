# Timing of gsn_top whole from the routed units, run by the flow's run target
# GSN_TOP_* name the inputs and the output folder (see pnr_top.mk).

# Libraries of both corners, as the unit layouts read them
source $::env(SCRIPTS_DIR)/util.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl

set top $::env(DESIGN_NAME)
set units_dir $::env(GSN_TOP_UNITS)
set out $::env(GSN_TOP_OUT)
set standins $::env(GSN_TOP_STANDINS)

# Top netlist
# Synthesis names a black box that is given parameters UNIT__HASH, one name
# for each set of values. Each maps back to the unit's own layout, so both
# rectifiers and both framers are timed on the one layout of their unit.
set handle [open $::env(GSN_TOP_NETLIST)]
set text [read $handle]
close $handle
regsub -all {\m([A-Za-z0-9_]+)__[0-9a-f]{16}\M} $text {\1} text
set handle [open $out/netlist.v w]
puts -nonewline $handle $text
close $handle
read_verilog $out/netlist.v

# Unit instances
# Every instance of the top that is not a library cell is a unit.
set instances {}
foreach {line cell instance} [regexp -all -inline -line {^\s*(\w+)\s+(\w+)\s*\($} $text] {
  if {$cell ne $top && [get_lib_cells -quiet */$cell] eq {}} {
    lappend instances $instance $cell
  }
}
if {$instances eq {}} {
  error "no unit instance in $::env(GSN_TOP_NETLIST)"
}

# Unit netlists and parasitics
# A unit without a routed netlist and its parasitics stops the run. Where
# stand-ins are allowed, a unit that has no routed netlist is timed from its
# synthesized netlist instead, with an ideal clock and no wires.
array set source {}
array set spef {}
set missing {}
foreach unit [lsort -unique [dict values $instances]] {
  set results $units_dir/$unit/flow/results/$::env(PLATFORM)/$unit/base
  set synthesized $units_dir/$unit/synth/netlist.v
  if {[file exists $results/6_final.v] && [file exists $results/6_final.spef]} {
    read_verilog $results/6_final.v
    set spef($unit) $results/6_final.spef
    set source($unit) "layout $results"
  } elseif {[file exists $results/6_final.v]} {
    lappend missing "$unit (no 6_final.spef in $results)"
  } elseif {$standins && [file exists $synthesized]} {
    read_verilog $synthesized
    set source($unit) "synthesis $synthesized"
  } else {
    lappend missing "$unit (no layout in $units_dir/$unit)"
  }
}
if {$missing ne {}} {
  error "units that cannot be timed: [join $missing {, }]"
}

# Link
# Every cell must come from a Liberty file or a unit netlist.
if {![link_design -no_black_boxes $top]} {
  error "$top does not link, a module or cell is missing"
}
read_sdc $::env(GSN_TOP_SDC)
set_propagated_clock [all_clocks]
foreach {instance unit} $instances {
  if {[info exists spef($unit)]} {
    read_spef -path $instance $spef($unit)
  }
}

# Report
# One section each: the units, the drivers that lack parasitics, and the worst
# paths at each corner and check: over all paths, over the paths from a
# register to a register that cross a unit border (pass a net of the top),
# and over those that start or end at a pin of the chip. The first timing
# report settles the timing, so that its notes go to the log and not into the
# sections.
report_worst_slack -max
report_worst_slack -min

set report $out/report.txt
proc section {name} {
  set handle [open $::report a]
  puts $handle "=== $name"
  close $handle
}

close [open $report w]
section units
set handle [open $report a]
foreach {instance unit} $instances {
  puts $handle "$instance $unit $source($unit)"
}
close $handle
section annotation
report_parasitic_annotation >> $report

set top_nets [get_nets *]
set registers [all_registers]
file delete $out/paths.txt
foreach corner {WC BC} {
  foreach check {max min} {
    set options [list -corner $corner -path_delay $check -digits 2]
    section "$corner $check all"
    report_checks {*}$options -group_path_count 10 -endpoint_path_count 1 -format summary >> $report
    section "$corner $check units"
    report_checks {*}$options -group_path_count 10 -endpoint_path_count 1 -format summary \
      -from $registers -through $top_nets -to $registers >> $report
    section "$corner $check ports"
    report_checks {*}$options -group_path_count 10 -endpoint_path_count 1 -format summary \
      -from [all_inputs] >> $report
    report_checks {*}$options -group_path_count 10 -endpoint_path_count 1 -format summary \
      -to [all_outputs] >> $report
    report_checks {*}$options -from $registers -through $top_nets -to $registers \
      -format full_clock_expanded -fields {capacitance slew fanout} >> $out/paths.txt
  }
}
