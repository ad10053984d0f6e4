# Gossan-SGM unit borders for layout, in ps

set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk]

# Borders
# The max delays of the unit synthesis, from the same table. The flow reads a
# copy of this file in its own folder, so config.mk names the table by
# GSN_BORDER_BUDGETS.
#
# The neighbouring units sit on the same clock tree as this one, and the
# budgets count from the clock at the registers. So every port delay counts
# from the clock's arrival at one clock pin of this unit, which the timer
# takes at each corner from our own tree. Until the tree is built any pin
# will do, and after it a hook moves the reference to the pin the clock
# reaches last, as the timing of the whole top lines up the units.
set border_table $::env(GSN_BORDER_BUDGETS)
source [file join [file dirname $border_table] gsn_unit_borders.tcl]

set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] == 0} {
  error "gsn_unit_layout.sdc: the unit has no register clock pin"
}
gsn_unit_borders $border_table [current_design] [lindex $clock_pins 0]
