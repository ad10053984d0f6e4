# Gossan-SGM unit borders, for synthesis of one unit of gsn_top alone

# The clock of gsn.sdc
create_clock -name clk -period 2083 [get_ports clk]

# The budgets count from the clock at the registers, as in the flat run, and
# the neighbouring units sit on the same clock tree as this one. So the ports
# are timed on a virtual clock of the same period, as in the layout. Port
# delays on clk itself would charge every output with the depth of our tree
# and credit every input with it.
create_clock -name clk_border -period 2083

# Borders
# A unit port meets a neighbouring unit or a pin of the chip. Every port bit
# takes the max delay of its row in border_budgets.tsv, which splits each
# border of the flat run between its two sides and the top's wires, so that
# the two units of a border add up to the period. The minimum delays are those
# of gsn.sdc, one flop's clock-to-Q in and one hold time out.
# GSN_UNIT_BUDGETS names another table, for the rounds of make border-budgets.
set border_dir [file dirname [info script]]
set border_table [file join $border_dir border_budgets.tsv]
if {[info exists ::env(GSN_UNIT_BUDGETS)] && $::env(GSN_UNIT_BUDGETS) ne {}} {
  set border_table $::env(GSN_UNIT_BUDGETS)
}
source [file join $border_dir gsn_unit_borders.tcl]
gsn_border_budgets $border_table clk_border [get_name [current_design]]

set_input_delay -min 35 -clock clk_border [all_inputs -no_clocks]
set_output_delay -min -10 -clock clk_border [all_outputs]
