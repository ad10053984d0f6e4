# Gossan-SGM timing constraints, in ps as the ASAP7 libraries are

set clock_period 2083
set port_delay [expr {$clock_period / 5}]

create_clock -name clk -period $clock_period [get_ports clk]

# Ports
# Every port is taken as registered outside, so a fifth of the period is
# left on each side of the boundary.
set_input_delay $port_delay -clock clk [all_inputs -no_clocks]
set_output_delay $port_delay -clock clk [all_outputs]
