# Setup slack of every port bit of one unit netlist, for the border rounds
# Run by laypnr from border.mk. GSN_PORTS_LEFS, _LIBS, _NETLIST, _TOP, _SDC,
# _DONT_USE and _OUT name the inputs and the table written.

foreach name {LEFS LIBS NETLIST TOP SDC DONT_USE OUT} {
  if {![info exists ::env(GSN_PORTS_$name)] || $::env(GSN_PORTS_$name) eq {}} {
    error "unit_ports.tcl: GSN_PORTS_$name is not set"
  }
}

# Design
foreach lef $::env(GSN_PORTS_LEFS) {
  read_lef $lef
}
foreach lib $::env(GSN_PORTS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GSN_PORTS_NETLIST)
link_design $::env(GSN_PORTS_TOP)
read_sdc $::env(GSN_PORTS_SDC)
set_dont_use $::env(GSN_PORTS_DONT_USE)

# Buffering
# Buffers at the ports and on nets of large fan-out, as the layout puts
# them, before placement. Clocks are ideal.
buffer_ports
repair_design -pre_placement
report_worst_slack -max

# Worst slack through each port bit, - where no path is timed
proc slack_of {pin} {
  set worst {}
  foreach edge {rise fall} {
    set arrival [sta::Pin_arrival $pin $edge max]
    set required [sta::Pin_required $pin $edge max]
    if {abs($arrival) >= 1e-3 || abs($required) >= 1e-3} {
      continue
    }
    set slack [expr {($required - $arrival) * 1e12}]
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
  set slack [expr {$name in $clock_ports ? "-" : [slack_of [sta::get_port_pin $port]]}]
  puts $out [join [list $name [get_property $port direction] $slack] \t]
}
close $out
