// AXI4 rules on the memory port of gsn_top, and the read clients behind it
`include "gsn_defs.vh"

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
    input logic         rready,
    input logic [  2:0] rd_req_valid,
    input logic [  2:0] rd_req_ready,
    input logic [ 95:0] rd_req_addr,
    input logic [  2:0] rd_beat_valid,
    input logic [127:0] rd_beat_data,
    input logic [  1:0] rd_beat_index
);

  localparam int GridL = `GSN_RD_GRID_L;
  localparam int GridR = `GSN_RD_GRID_R;
  localparam int Prev = `GSN_RD_PREV;

  // The first edge of a run has no reset edge behind it.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  wire [60:0] aw_payload = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos};
  wire [60:0] ar_payload = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};

  // Write beats of the open burst, reads in flight
  // R beats are counted per ID, because bursts of different IDs may interleave.
  logic [1:0] w_beat;
  logic [5:0] reads_open;
  logic [5:0] id_open[4];
  logic [1:0] id_beat[4];

  wire r_fire = rvalid && rready;
  wire rid_known = rid >= 4'd1 && rid <= 4'd3;
  wire [1:0] rid_index = rid[1:0];

  always_ff @(posedge clk)
    if (!rst_n) begin
      w_beat <= 2'd0;
      reads_open <= 6'd0;
      for (int id = 0; id < 4; id++) begin
        id_open[id] <= 6'd0;
        id_beat[id] <= 2'd0;
      end
    end else begin
      if (wvalid && wready) w_beat <= w_beat + 2'd1;
      reads_open <= reads_open + 6'(arvalid && arready) - 6'(r_fire && rlast);
      for (int id = 0; id < 4; id++) begin
        id_open[id] <= id_open[id] + 6'(arvalid && arready && arid == 4'(id)) -
            6'(r_fire && rid == 4'(id) && id_beat[id] == 2'd3);
        if (r_fire && rid == 4'(id)) id_beat[id] <= id_beat[id] + 2'd1;
      end
    end

  // Reads from the grant to the last R beat, as the arbiter counts them
  logic [5:0] held[3];
  wire [5:0] grid_held = held[GridL] + held[GridR];
  wire [2:0] last_beat;
  assign last_beat[GridL] = r_fire && rid == `GSN_AXI_ID_GRID_L && id_beat[rid_index] == 2'd3;
  assign last_beat[GridR] = r_fire && rid == `GSN_AXI_ID_GRID_R && id_beat[rid_index] == 2'd3;
  assign last_beat[Prev] = r_fire && rid == `GSN_AXI_ID_PREV && id_beat[rid_index] == 2'd3;

  always_ff @(posedge clk)
    for (int client = 0; client < 3; client++)
      if (!rst_n) held[client] <= 6'd0;
      else held[client] <= held[client] + 6'(rd_req_ready[client]) - 6'(last_beat[client]);

  // Which waiting clients may be issued, by their limits and the grid cap
  wire grids_few = grid_held < 6'(`GSN_AXI_GRID_READS);
  wire [2:0] below;
  assign below[GridL] = held[GridL] < 6'(`GSN_AXI_GRID_EYE_READS) && grids_few;
  assign below[GridR] = held[GridR] < 6'(`GSN_AXI_GRID_EYE_READS) && grids_few;
  assign below[Prev] = held[Prev] < 6'(`GSN_AXI_PREV_READS);
  wire [2:0] may = rd_req_valid & below;

  // Requests granted and bursts handed on, per client
  logic [5:0] client_open[3];
  logic [1:0] client_beat[3];
  int         last_grid;

  always_ff @(posedge clk)
    if (!rst_n) begin
      last_grid <= GridR;
      for (int client = 0; client < 3; client++) begin
        client_open[client] <= 6'd0;
        client_beat[client] <= 2'd0;
      end
    end else begin
      if (rd_req_ready[GridL]) last_grid <= GridL;
      if (rd_req_ready[GridR]) last_grid <= GridR;
      for (int client = 0; client < 3; client++) begin
        client_open[client] <= client_open[client] + 6'(rd_req_valid[client] && rd_req_ready[client]) -
            6'(rd_beat_valid[client] && client_beat[client] == 2'd3);
        if (rd_beat_valid[client]) client_beat[client] <= client_beat[client] + 2'd1;
      end
    end

  wire [1:0] r_beat = id_beat[rid_index];
  wire [2:0] r_client;
  assign r_client[GridL] = rid == `GSN_AXI_ID_GRID_L;
  assign r_client[GridR] = rid == `GSN_AXI_ID_GRID_R;
  assign r_client[Prev] = rid == `GSN_AXI_ID_PREV;

  wire [5:0] granted_open = client_open[0] + client_open[1] + client_open[2];
  wire [31:0] grant_addr = rd_req_ready[GridL] ? rd_req_addr[GridL*32+:32] :
      rd_req_ready[GridR] ? rd_req_addr[GridR*32+:32] : rd_req_addr[Prev*32+:32];
  wire [3:0] grant_id = rd_req_ready[GridL] ? `GSN_AXI_ID_GRID_L :
      rd_req_ready[GridR] ? `GSN_AXI_ID_GRID_R : `GSN_AXI_ID_PREV;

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
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rid_known |-> rlast == (id_beat[rid_index] == 2'd3))
  else $error("%m: rlast %0d on beat %0d of ID %0d", rlast, id_beat[rid_index], rid);

  // The memory answers only bursts it was asked for
  a_r_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rid_known && id_open[rid_index] != 6'd0)
  else $error("%m: R beat of ID %0d with no burst open", rid);

  a_wstrb_words :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |->
      (wstrb[3:0] == 4'h0 || wstrb[3:0] == 4'hF) && (wstrb[7:4] == 4'h0 || wstrb[7:4] == 4'hF) &&
      (wstrb[11:8] == 4'h0 || wstrb[11:8] == 4'hF) && (wstrb[15:12] == 4'h0 || wstrb[15:12] == 4'hF))
  else $error("%m: wstrb %h splits a word", wstrb);

  // At most 16 reads at a time, each client within its own limit, and rready
  // kept high
  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 6'd16)
  else $error("%m: %0d reads outstanding", reads_open);

  a_granted_open :
  assert property (@(posedge clk) disable iff (!rst_n) granted_open <= 6'd16 && held[0] + held[1] + held[2] <= 6'd16)
  else $error("%m: %0d client requests granted and not handed back", granted_open);

  a_client_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      held[GridL] <= 6'(`GSN_AXI_GRID_EYE_READS) && held[GridR] <= 6'(`GSN_AXI_GRID_EYE_READS) &&
      grid_held <= 6'(`GSN_AXI_GRID_READS) && held[Prev] <= 6'(`GSN_AXI_PREV_READS))
  else $error("%m: reads held per client %0d %0d %0d", held[GridL], held[GridR], held[Prev]);

  // The same limits at the ports alone. A read counts from its first cycle on
  // AR, so one still waiting for arready counts too. The figures are the
  // specification's, not the DMA's defines.
  localparam int PortGridEyeReads = 2;
  localparam int PortGridReads = 3;
  localparam int PortPrevReads = 13;
  localparam int PortReads = 16;
  wire [5:0] ar_waiting_left = 6'(arvalid && arid == `GSN_AXI_ID_GRID_L);
  wire [5:0] ar_waiting_right = 6'(arvalid && arid == `GSN_AXI_ID_GRID_R);
  wire [5:0] ar_waiting_prev = 6'(arvalid && arid == `GSN_AXI_ID_PREV);

  a_port_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open + 6'(arvalid) <= 6'(PortReads))
  else $error("%m: %0d reads outstanding with AR counted", reads_open + 6'(arvalid));

  a_port_client_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      id_open[1] + ar_waiting_left <= 6'(PortGridEyeReads) &&
      id_open[2] + ar_waiting_right <= 6'(PortGridEyeReads) &&
      id_open[1] + id_open[2] + ar_waiting_left + ar_waiting_right <= 6'(PortGridReads) &&
      id_open[3] + ar_waiting_prev <= 6'(PortPrevReads))
  else $error("%m: reads outstanding per ARID at the ports %0d %0d %0d", id_open[1] + ar_waiting_left,
              id_open[2] + ar_waiting_right, id_open[3] + ar_waiting_prev);

  a_rready_high :
  assert property (@(posedge clk) rst_n |-> rready)
  else $error("%m: rready low out of reset");

  // Read arbitration: one grant, only to a client below its limit and the
  // grids below their cap, grids first, and the grids in turn
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_req_ready) && (rd_req_ready & ~rd_req_valid) == 3'd0)
  else $error("%m: ready %b for requests %b", rd_req_ready, rd_req_valid);

  a_grant_below :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_req_ready & ~below) == 3'd0)
  else $error("%m: ready %b with reads held %0d %0d %0d", rd_req_ready, held[GridL], held[GridR], held[Prev]);

  a_grid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_ready[Prev] |-> !may[GridL] && !may[GridR])
  else $error("%m: previous map granted over a grid below its cap (held %0d %0d)", held[GridL], held[GridR]);

  a_grid_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      may[GridL] && may[GridR] |-> !rd_req_ready[last_grid])
  else $error("%m: grid %0d granted twice in a row while the other may go", last_grid);

  // The grid cap at the ports alone. A grid read new on AR leaves its own
  // ARID at most 2 outstanding and the two grid ARIDs at most 3.
  logic ar_waited;
  always_ff @(posedge clk) ar_waited <= rst_n && arvalid && !arready;
  wire ar_new_grid = arvalid && !ar_waited && (arid == `GSN_AXI_ID_GRID_L || arid == `GSN_AXI_ID_GRID_R);
  wire [5:0] port_grid_open = id_open[1] + id_open[2] + 6'd1;
  wire [5:0] port_own_open = id_open[arid[1:0]] + 6'd1;

  a_port_grid_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_new_grid |->
      port_own_open <= 6'(PortGridEyeReads) && port_grid_open <= 6'(PortGridReads))
  else $error("%m: grid read %0d on AR with %0d of its ID and %0d grid reads outstanding",
              arid, port_own_open, port_grid_open);

  // The reset is also sampled here, because disable iff sees the new value in
  // the cycle reset ends, while the request vector is sampled from reset.
  a_grant_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && may != 3'd0 && (!arvalid || arready) && grid_held + held[Prev] < 6'd16 |-> rd_req_ready != 3'd0)
  else $error("%m: requests %b wait with AR free and %0d bursts open", rd_req_valid, granted_open);

  a_grant_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_ready != 3'd0 |=> arvalid && araddr == $past(grant_addr) && arid == $past(grant_id))
  else $error("%m: granted request not on AR");

  // Every R beat goes, one cycle later, to the client of its ID, which has a
  // burst open, with the beat's place in that burst
  a_beat_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && rid_known |=> rd_beat_valid == $past(r_client) && rd_beat_data == $past(rdata) &&
      rd_beat_index == $past(r_beat))
  else $error("%m: R beat of ID %0d handed on as %b index %0d", $past(rid), rd_beat_valid, rd_beat_index);

  a_beat_from_r :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat_valid != 3'd0 |-> $past(r_fire && rst_n))
  else $error("%m: beat %b without an R beat", rd_beat_valid);

  for (genvar client = 0; client < 3; client++) begin : g_client
    a_beat_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_beat_valid[client] |-> client_open[client] != 6'd0 && rd_beat_index == client_beat[client])
    else $error("%m: beat %0d to client %0d with %0d bursts open", rd_beat_index, client, client_open[client]);
  end

  // Reset
  a_reset_idle :
  assert property (@(posedge clk) started && !rst_n |->
      !awvalid && !wvalid && !arvalid && !bready && !rready && rd_req_ready == 3'd0 && rd_beat_valid == 3'd0)
  else
    $error("%m: in reset awvalid %b wvalid %b arvalid %b bready %b rready %b ready %b beat %b", awvalid, wvalid,
           arvalid, bready, rready, rd_req_ready, rd_beat_valid);

endmodule

// Read requests as the DMA sees them, masked in the cycle after rst_n in which
// their clients are still in reset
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
    .rready (m_axi_rready),
    .rd_req_valid (dma_rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req_addr  (rd_req_addr),
    .rd_beat_valid(rd_beat_valid),
    .rd_beat_data (rd_beat_data),
    .rd_beat_index(rd_beat_index)
);
