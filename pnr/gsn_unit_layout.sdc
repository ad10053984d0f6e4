# Gossan-SGM unit borders for layout, in ps

set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk]

# The neighbouring units are on the same clock tree as this one. Their side of
# each border is timed on a virtual clock of the same period, whose latency
# the router sets to the arrival of our own tree, so that a port is neither
# credited nor charged with the insertion delay of our tree.
create_clock -name clk_border -period $clock_period

# Borders
# The budgets of the unit synthesis: 30% of the period for the neighbour on
# its side of every port, one flop's clock-to-Q at the fast corner in, and one
# hold time out.
set border [expr {0.3 * $clock_period}]
set fastest_launch 35
set longest_hold 10

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $border -clock clk_border $inputs
set_input_delay -min $fastest_launch -clock clk_border $inputs
set_output_delay -max $border -clock clk_border $outputs
set_output_delay -min -$longest_hold -clock clk_border $outputs
