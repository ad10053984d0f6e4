# Gossan-SGM unit borders for layout, in ps

set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk]

# The neighbouring units are on the same clock tree as this one. Their side of
# each border is timed on a virtual clock of the same period, whose latency
# the router sets to the arrival of our own tree, so that a port is neither
# credited nor charged with the insertion delay of our tree.
create_clock -name clk_border -period $clock_period

# Borders
# The max delays of the unit synthesis, from the same table. The flow reads a
# copy of this file in its own folder, so config.mk names the table by
# GSN_BORDER_BUDGETS. The minimum delays are one flop's clock-to-Q at the
# fast corner in, and one hold time out.
set border_table $::env(GSN_BORDER_BUDGETS)
source [file join [file dirname $border_table] gsn_unit_borders.tcl]
gsn_border_budgets $border_table clk_border [current_design]

set fastest_launch 35
set longest_hold 10

set_input_delay -min $fastest_launch -clock clk_border [all_inputs -no_clocks]
set_output_delay -min -$longest_hold -clock clk_border [all_outputs]
