// AXI4 rules on the memory port of gsn_top
module gsn_axi_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] awid,
    input logic [ 31:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic         awlock,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic [  3:0] awqos,
    input logic         awvalid,
    input logic         awready,
    input logic [127:0] wdata,
    input logic [ 15:0] wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,
    input logic [  3:0] bid,
    input logic [  1:0] bresp,
    input logic         bvalid,
    input logic         bready,
    input logic [  3:0] arid,
    input logic [ 31:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic         arlock,
    input logic [  3:0] arcache,
    input logic [  2:0] arprot,
    input logic [  3:0] arqos,
    input logic         arvalid,
    input logic         arready,
    input logic [  3:0] rid,
    input logic [127:0] rdata,
    input logic [  1:0] rresp,
    input logic         rlast,
    input logic         rvalid,
    input logic         rready
);

  // The first edge of a run has no reset edge behind it.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  wire [60:0] aw_payload = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos};
  wire [60:0] ar_payload = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};

  // Write beats of the open burst, reads in flight
  logic [1:0] w_beat;
  logic [5:0] reads_open;
  logic [1:0] r_beat;

  always_ff @(posedge clk)
    if (!rst_n) begin
      w_beat <= 2'd0;
      reads_open <= 6'd0;
      r_beat <= 2'd0;
    end else begin
      if (wvalid && wready) w_beat <= w_beat + 2'd1;
      if (rvalid && rready) r_beat <= r_beat + 2'd1;
      reads_open <= reads_open + 6'(arvalid && arready) - 6'(rvalid && rready && rlast);
    end

  // Valid held until ready, payload stable
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(aw_payload))
  else $error("%m: AW changed or dropped before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb) && $stable(wlast))
  else $error("%m: W changed or dropped before wready");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $error("%m: B changed or dropped before bready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(ar_payload))
  else $error("%m: AR changed or dropped before arready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else $error("%m: R changed or dropped before rready");

  // Known handshakes and payloads
  a_handshakes_known :
  assert property (@(posedge clk) rst_n |->
      !$isunknown({awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}))
  else $error("%m: unknown valid or ready out of reset");

  a_aw_known :
  assert property (@(posedge clk) rst_n && awvalid |-> !$isunknown(aw_payload))
  else $error("%m: unknown AW payload");

  a_w_known :
  assert property (@(posedge clk) rst_n && wvalid |-> !$isunknown({wdata, wstrb, wlast}))
  else $error("%m: unknown W payload");

  a_ar_known :
  assert property (@(posedge clk) rst_n && arvalid |-> !$isunknown(ar_payload))
  else $error("%m: unknown AR payload");

  // Fixed burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awid == 4'd0 && awlen == 8'd3 && awsize == 3'd4 && awburst == 2'd1 && !awlock &&
      awcache == 4'b0011 && awprot == 3'd0 && awqos == 4'd0 && awaddr[5:0] == 6'd0)
  else $error("%m: write burst addr %h id %0d len %0d size %0d burst %0d", awaddr, awid, awlen, awsize, awburst);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arid >= 4'd1 && arid <= 4'd3 && arlen == 8'd3 && arsize == 3'd4 && arburst == 2'd1 && !arlock &&
      arcache == 4'b0011 && arprot == 3'd0 && arqos == 4'd0 && araddr[5:0] == 6'd0)
  else $error("%m: read burst addr %h id %0d len %0d size %0d burst %0d", araddr, arid, arlen, arsize, arburst);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == (w_beat == 2'd3))
  else $error("%m: wlast %0d on beat %0d", wlast, w_beat);

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rlast == (r_beat == 2'd3))
  else $error("%m: rlast %0d on beat %0d", rlast, r_beat);

  a_wstrb_words :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |->
      (wstrb[3:0] == 4'h0 || wstrb[3:0] == 4'hF) && (wstrb[7:4] == 4'h0 || wstrb[7:4] == 4'hF) &&
      (wstrb[11:8] == 4'h0 || wstrb[11:8] == 4'hF) && (wstrb[15:12] == 4'h0 || wstrb[15:12] == 4'hF))
  else $error("%m: wstrb %h splits a word", wstrb);

  // At most 16 reads at a time, and rready kept high
  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 6'd16)
  else $error("%m: %0d reads outstanding", reads_open);

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rready)
  else $error("%m: rready low");

  // Reset
  a_reset_idle :
  assert property (@(posedge clk) started && !rst_n |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
  else
    $error("%m: in reset awvalid %b wvalid %b arvalid %b bready %b rready %b", awvalid, wvalid, arvalid, bready,
           rready);

endmodule

bind gsn_top gsn_axi_checker u_axi_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock (m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awqos  (m_axi_awqos),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock (m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .arqos  (m_axi_arqos),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);
