# Gossan-SGM unit borders, for synthesis of one unit of gsn_top alone

# The clock of gsn.sdc
create_clock -name clk -period 2083 [get_ports clk]

# Borders
# A unit port meets logic of a neighbouring unit, not a pin of the chip. We
# give the neighbour 30% of the period on its side of every border, which
# leaves 70% for a path from a register to an output or from an input to a
# register, and 40% for a path through the unit. The minimum delays are those
# of gsn.sdc, one flop's clock-to-Q in and one hold time out.
set_input_delay -max 625 -clock clk [all_inputs -no_clocks]
set_output_delay -max 625 -clock clk [all_outputs]
set_input_delay -min 35 -clock clk [all_inputs -no_clocks]
set_output_delay -min -10 -clock clk [all_outputs]
