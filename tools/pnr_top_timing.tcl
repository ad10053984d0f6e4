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
foreach {instance unit} $instances {
  if {[info exists spef($unit)]} {
    read_spef -path $instance $spef($unit)
  }
}

# Balanced top tree
# The top's own tree is not built. A balanced one would bring the clock to
# each unit's pin early enough that every unit's registers see it together.
# Each unit gets a clock of its own on its clk pin, propagated through its
# own tree, and the chip's clock of gsn.sdc becomes virtual, so that the port
# delays of gsn.sdc stay as they are, on the neighbours' clock.
set clocks [all_clocks]
if {[llength $clocks] != 1} {
  error "$::env(GSN_TOP_SDC) defines [llength $clocks] clocks, where $top is timed with one"
}
set chip_clock [get_name $clocks]
set period [get_property $clocks period]
create_clock -name $chip_clock -period $period
foreach {instance unit} $instances {
  set pin [get_pins -quiet $instance/clk]
  if {$pin eq {}} {
    error "$instance has no clk pin"
  }
  create_clock -name $instance -period $period $pin
}
set unit_clocks [get_clocks [dict keys $instances]]
set_propagated_clock $unit_clocks
set unclocked [expr {[llength [all_registers]] - [llength [all_registers -clock $unit_clocks]]}]
if {$unclocked} {
  error "$unclocked registers have no unit's clock and would not be timed"
}

# Insertion delay
# The first and last rising arrival of each unit's clock at its register and
# macro clock pins, at each corner, before any source latency is set. The
# first timing report settles the timing, so that its notes go to the log.
report_worst_slack -max
report_worst_slack -min
foreach corner {WC BC} {
  with_output_to_variable text {
    report_clock_latency -clocks $unit_clocks -scenes $corner -digits 2
  }
  set clock {}
  set edges {}
  foreach line [split $text \n] {
    if {[regexp {^Clock (\S+)$} $line -> clock]} {
      set edges {}
    }
    regexp {^\w+ -> \w+$} $line edges
    if {$edges eq "rise -> rise" &&
        [regexp {^\s*(-?\d+\.\d+)\s+(-?\d+\.\d+) latency$} $line -> early late]} {
      set earliest($corner,$clock) $early
      set latest($corner,$clock) $late
    }
  }
  foreach instance [dict keys $instances] {
    if {![info exists latest($corner,$instance)]} {
      error "no insertion delay of $instance at $corner"
    }
  }
}

# Report
# One section each: the units, the drivers that lack parasitics, the source
# latency given to each unit's clock at each corner, and the worst paths at
# each corner and check: over all paths, over the paths from a register to a
# register that cross a unit border (pass a net of the top), and over those
# that start or end at a pin of the chip. Then the worst path across a border
# into each unit at each corner and check, with the ports that it passes.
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

# Borders that a path crosses
# Where two points of a path lie in different units, or in a unit and the top,
# the unit ports on the top net between them (driver side first), or the point
# itself on the top's side.
foreach net [get_nets *] {
  dict set top_nets [get_full_name $net] $net
}
proc owner {name} {
  set first [lindex [split $name /] 0]
  return [expr {[dict exists $::instances $first] ? $first : {}}]
}
proc crossings {path} {
  set result {}
  set previous {}
  foreach point [get_property $path points] {
    set name [get_full_name [get_property $point pin]]
    if {$previous ne {} && [owner $name] ne [owner $previous]} {
      with_output_to_variable text {report_net $previous}
      if {![regexp -line {^Net (\S+)$} $text -> net]} {
        error "no net at $previous"
      }
      set ports [lmap pin [get_pins -of_objects [dict get $::top_nets $net]] {
        if {![get_property $pin is_hierarchical]} continue
        get_full_name $pin
      }]
      set sides [lmap end [list $previous $name] {
        set unit [owner $end]
        expr {$unit eq {} ? $end : [join [lsearch -all -inline -glob $ports $unit/*] ,]}
      }]
      lappend result [join $sides >]
    }
    set previous $name
  }
  return $result
}

set registers [all_registers]
set borders {}
file delete $out/paths.txt
foreach corner {WC BC} {
  # Common arrival
  # Every unit's registers see the clock last at the arrival of the deepest
  # unit, and so do the chip's neighbours. A source latency holds at every
  # corner, so the latencies are set anew before each corner is reported.
  set lasts [lmap instance [dict keys $instances] {set latest($corner,$instance)}]
  set common [tcl::mathfunc::max {*}$lasts]
  set_clock_latency -source $common [get_clocks $chip_clock]
  set handle [open $report a]
  puts $handle "=== $corner latency"
  foreach instance [dict keys $instances] {
    set added [format %.2f [expr {$common - $latest($corner,$instance)}]]
    set_clock_latency -source $added [get_clocks $instance]
    puts $handle "$instance $earliest($corner,$instance) $latest($corner,$instance) $added"
  }
  close $handle

  foreach check {max min} {
    set options [list -corner $corner -path_delay $check -digits 2]
    set across [list -from $registers -through [dict values $top_nets] -to $registers]
    section "$corner $check all"
    report_checks {*}$options -group_path_count 10 -endpoint_path_count 1 -format summary >> $report
    section "$corner $check units"
    report_checks {*}$options {*}$across -group_path_count 10 -endpoint_path_count 1 \
      -format summary >> $report
    section "$corner $check ports"
    report_checks {*}$options -group_path_count 10 -endpoint_path_count 1 -format summary \
      -from [all_inputs] >> $report
    report_checks {*}$options -group_path_count 10 -endpoint_path_count 1 -format summary \
      -to [all_outputs] >> $report
    report_checks {*}$options {*}$across -format full_clock_expanded \
      -fields {capacitance slew fanout} >> $out/paths.txt
    foreach path [find_timing_paths -corner $corner -path_delay $check {*}$across -sort_by_slack] {
      set ends [lmap end {startpoint endpoint} {get_full_name [get_property $path $end]}]
      lappend borders [join [list $corner $check [format %.2f [get_property $path slack]] {*}$ends \
        {*}[crossings $path]]]
    }
  }
}
section borders
set handle [open $report a]
puts $handle [join $borders \n]
close $handle
