# Gossan-SGM timing constraints, in ps as the ASAP7 libraries are

set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# Every port meets a register of a neighbouring block on the same clock tree:
# the reset synchronizer, the camera receivers, the output consumer, the AXI
# interconnect, the APB bridge and the interrupt controller. A maximum delay is
# the time that the neighbour takes on its side of the pin at the slow corner.
# A minimum delay covers hold at the fast corner: an input can change one
# flop's clock-to-Q (35 ps) after the edge, and an output must still be steady
# for one flop's hold time (10 ps) after it.
set neighbour_flop [expr {0.2 * $clock_period}]
set neighbour_mux [expr {0.4 * $clock_period}]
set fastest_launch 35
set longest_hold 10

set stream_in [get_ports {
  s_axis_left_tdata s_axis_left_tvalid s_axis_left_tuser s_axis_left_tlast
  s_axis_right_tdata s_axis_right_tvalid s_axis_right_tuser s_axis_right_tlast
  m_axis_out_tready
}]
set stream_out [get_ports {
  s_axis_left_tready s_axis_right_tready
  m_axis_out_tdata m_axis_out_tvalid m_axis_out_tuser m_axis_out_tlast
}]
set axi_in [get_ports {
  m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid
  m_axi_arready m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid
}]
set axi_out [get_ports {
  m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize m_axi_awburst m_axi_awlock
  m_axi_awcache m_axi_awprot m_axi_awqos m_axi_awvalid
  m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_wvalid m_axi_bready
  m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst m_axi_arlock
  m_axi_arcache m_axi_arprot m_axi_arqos m_axi_arvalid m_axi_rready
}]
set apb_in [get_ports {
  s_apb_psel s_apb_penable s_apb_paddr s_apb_pwrite s_apb_pwdata s_apb_pstrb
  s_apb_pprot
}]
set apb_out [get_ports {s_apb_prdata s_apb_pready s_apb_pslverr}]
set irq_out [get_ports {irq_done irq_error}]

# Inputs
# A fifth of the period is the neighbour's clock-to-Q at the slow corner
# (about 90 ps) and the buffered wire to our pins. The reset comes from one
# synchronizer flop, and its tree to our registers is ours to build.
set_input_delay -max $neighbour_flop -clock clk [get_ports rst_n]
set_input_delay -max $neighbour_flop -clock clk $stream_in
set_input_delay -max $neighbour_flop -clock clk $axi_in
set_input_delay -max $neighbour_flop -clock clk $apb_in

set_input_delay -min $fastest_launch -clock clk [get_ports rst_n]
set_input_delay -min $fastest_launch -clock clk $stream_in
set_input_delay -min $fastest_launch -clock clk $axi_in
set_input_delay -min $fastest_launch -clock clk $apb_in

# Outputs
# The stream, AXI and interrupt neighbours register what we send straight
# away, so the same fifth of the period covers their wire and setup. The APB
# bridge chooses among the read data of all its slaves before its register,
# so our read data, ready and error must arrive by 60% of the period.
set_output_delay -max $neighbour_flop -clock clk $stream_out
set_output_delay -max $neighbour_flop -clock clk $axi_out
set_output_delay -max $neighbour_flop -clock clk $irq_out
set_output_delay -max $neighbour_mux -clock clk $apb_out

set_output_delay -min -$longest_hold -clock clk $stream_out
set_output_delay -min -$longest_hold -clock clk $axi_out
set_output_delay -min -$longest_hold -clock clk $irq_out
set_output_delay -min -$longest_hold -clock clk $apb_out
