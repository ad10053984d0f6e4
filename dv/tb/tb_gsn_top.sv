// gsn_top against one case directory (+case=DIR)

`include "gsn_defs.vh"

module tb_gsn_top;
  import gsn_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  gsn_ctl_if ctl (clk);
  gsn_axis_if left_if (clk);
  gsn_axis_if right_if (clk);
  gsn_axis_if out_if (clk);
  gsn_axi_if axi_if (clk);
  gsn_apb_if apb_if (clk);

  gsn_top dut (
      .clk  (clk),
      .rst_n(ctl.rst_n),

      .s_axis_left_tdata (left_if.tdata[15:0]),
      .s_axis_left_tvalid(left_if.tvalid),
      .s_axis_left_tready(left_if.tready),
      .s_axis_left_tuser (left_if.tuser),
      .s_axis_left_tlast (left_if.tlast),

      .s_axis_right_tdata (right_if.tdata[15:0]),
      .s_axis_right_tvalid(right_if.tvalid),
      .s_axis_right_tready(right_if.tready),
      .s_axis_right_tuser (right_if.tuser),
      .s_axis_right_tlast (right_if.tlast),

      .m_axis_out_tdata (out_if.tdata),
      .m_axis_out_tvalid(out_if.tvalid),
      .m_axis_out_tready(out_if.tready),
      .m_axis_out_tuser (out_if.tuser),
      .m_axis_out_tlast (out_if.tlast),

      .m_axi_awid   (axi_if.awid),
      .m_axi_awaddr (axi_if.awaddr),
      .m_axi_awlen  (axi_if.awlen),
      .m_axi_awsize (axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awlock (axi_if.awlock),
      .m_axi_awcache(axi_if.awcache),
      .m_axi_awprot (axi_if.awprot),
      .m_axi_awqos  (axi_if.awqos),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),

      .m_axi_wdata (axi_if.wdata),
      .m_axi_wstrb (axi_if.wstrb),
      .m_axi_wlast (axi_if.wlast),
      .m_axi_wvalid(axi_if.wvalid),
      .m_axi_wready(axi_if.wready),

      .m_axi_bid   (axi_if.bid),
      .m_axi_bresp (axi_if.bresp),
      .m_axi_bvalid(axi_if.bvalid),
      .m_axi_bready(axi_if.bready),

      .m_axi_arid   (axi_if.arid),
      .m_axi_araddr (axi_if.araddr),
      .m_axi_arlen  (axi_if.arlen),
      .m_axi_arsize (axi_if.arsize),
      .m_axi_arburst(axi_if.arburst),
      .m_axi_arlock (axi_if.arlock),
      .m_axi_arcache(axi_if.arcache),
      .m_axi_arprot (axi_if.arprot),
      .m_axi_arqos  (axi_if.arqos),
      .m_axi_arvalid(axi_if.arvalid),
      .m_axi_arready(axi_if.arready),

      .m_axi_rid   (axi_if.rid),
      .m_axi_rdata (axi_if.rdata),
      .m_axi_rresp (axi_if.rresp),
      .m_axi_rlast (axi_if.rlast),
      .m_axi_rvalid(axi_if.rvalid),
      .m_axi_rready(axi_if.rready),

      .s_apb_psel   (apb_if.psel),
      .s_apb_penable(apb_if.penable),
      .s_apb_paddr  (apb_if.paddr),
      .s_apb_pwrite (apb_if.pwrite),
      .s_apb_pwdata (apb_if.pwdata),
      .s_apb_pstrb  (apb_if.pstrb),
      .s_apb_pprot  (apb_if.pprot),
      .s_apb_prdata (apb_if.prdata),
      .s_apb_pready (apb_if.pready),
      .s_apb_pslverr(apb_if.pslverr),

      .irq_done (ctl.irq_done),
      .irq_error(ctl.irq_error)
  );

  assign left_if.tdata[31:16] = 16'h0;
  assign right_if.tdata[31:16] = 16'h0;

  gsn_env env;

  initial begin
    string dir, name;
    int seed;
    seed = 0;
    if (!$value$plusargs("case=%s", dir)) begin
      $display("TB FAIL no case: give +case=DIR");
      $fatal(1, "no case");
    end
    if (!$value$plusargs("name=%s", name)) name = base_name(dir);
    void'($value$plusargs("seed=%d", seed));
    env = new(dir, name, `GSN_IMG_WIDTH, `GSN_IMG_HEIGHT, `GSN_NUM_DISP, seed, ctl, left_if, right_if, out_if,
              axi_if, apb_if);
  end

  // Row events of the design, each with the offset of its cycle counter,
  // taken before env.sample() moves the testbench's count on
  always @(posedge clk)
    if (env != null) begin
`ifndef GSN_NETLIST
      if (ctl.rst_n)
        for (int tag = 0; tag < 2; tag++)
          if (dut.u_events.event_now[tag])
            gsn_event_check::sample(tag, int'(dut.u_events.both_rows_reg[tag]),
                                    longint'(dut.u_events.event_stamp_reg[tag]),
                                    longint'(dut.u_events.cycle_reg) - env.now);
`endif
      env.sample();
      if (env.finished) begin
        if (gsn_log::errors != 0) $fatal(1, "%0d testbench errors", gsn_log::errors);
        $finish;
      end
    end

  always @(negedge clk) if (env != null) env.drive();

  // Left rectifier to census, compared for grid maps
  // A gate netlist has no such net, so a case with rect_float.txt fails there
  // on the count of compared pixels.
`ifndef GSN_NETLIST
  always @(posedge clk)
    if (env != null && ctl.rst_n)
      gsn_rect_check::sample(dut.u_rect_left.m_rect_valid, int'(dut.u_rect_left.m_rect_luma),
                             int'(dut.u_rect_left.m_rect_row), int'(dut.u_rect_left.m_rect_col));
`endif

  function automatic string base_name(string path);
    int start = 0;
    int stop = path.len();
    while (stop > 1 && path[stop-1] == "/") stop--;
    for (int k = 0; k < stop; k++) if (path[k] == "/") start = k + 1;
    return path.substr(start, stop - 1);
  endfunction
endmodule
