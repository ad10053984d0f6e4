// AXI4-Stream rules on the three streams of gsn_top
module gsn_axis_checker #(
    parameter DATA_W = 16,
    parameter SINK   = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [DATA_W-1:0] tdata,
    input logic              tvalid,
    input logic              tready,
    input logic              tuser,
    input logic              tlast
);

  // The first edge of a run has no reset edge behind it.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Hold rules
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("%m: tvalid dropped before tready");

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> $stable(tdata) && $stable(tuser) && $stable(tlast))
  else $error("%m: payload changed while tvalid was held");

  // Known values
  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid))
  else $error("%m: tvalid unknown out of reset");

  a_ready_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tready))
  else $error("%m: tready unknown out of reset");

  a_payload_known :
  assert property (@(posedge clk) rst_n && tvalid |-> !$isunknown({tdata, tuser, tlast}))
  else $error("%m: payload unknown in a valid beat");

  // Reset
  if (SINK) begin : g_sink
    a_reset_refuses :
    assert property (@(posedge clk) started && !rst_n |-> !tready)
    else $error("%m: tready high in reset");
  end else begin : g_source
    a_reset_idle :
    assert property (@(posedge clk) started && !rst_n |-> !tvalid)
    else $error("%m: tvalid high in reset");
  end

endmodule

bind gsn_top gsn_axis_checker #(
    .DATA_W(16),
    .SINK  (1)
) u_axis_left_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (s_axis_left_tdata),
    .tvalid(s_axis_left_tvalid),
    .tready(s_axis_left_tready),
    .tuser (s_axis_left_tuser),
    .tlast (s_axis_left_tlast)
);

bind gsn_top gsn_axis_checker #(
    .DATA_W(16),
    .SINK  (1)
) u_axis_right_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (s_axis_right_tdata),
    .tvalid(s_axis_right_tvalid),
    .tready(s_axis_right_tready),
    .tuser (s_axis_right_tuser),
    .tlast (s_axis_right_tlast)
);

bind gsn_top gsn_axis_checker #(
    .DATA_W(32),
    .SINK  (0)
) u_axis_out_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (m_axis_out_tdata),
    .tvalid(m_axis_out_tvalid),
    .tready(m_axis_out_tready),
    .tuser (m_axis_out_tuser),
    .tlast (m_axis_out_tlast)
);
