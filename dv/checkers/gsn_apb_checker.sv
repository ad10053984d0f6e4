// APB4 rules on the register port of gsn_top, and the interrupt lines
module gsn_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic [11:0] paddr,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq_done,
    input logic        irq_error
);

  // The first edge of a run has no reset edge behind it.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Transfer phases
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("%m: setup phase not followed by an access phase");

  a_enable_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("%m: penable without psel");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable |-> $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb))
  else $error("%m: request changed between setup and access");

  a_read_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else $error("%m: pstrb %h on a read", pstrb);

  // Zero wait states, known response
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
  else $error("%m: pready low in an access phase");

  a_response_known :
  assert property (@(posedge clk) rst_n && psel && penable |-> !$isunknown({pready, pslverr}))
  else $error("%m: unknown pready or pslverr");

  a_read_data_known :
  assert property (@(posedge clk) rst_n && psel && penable && !pwrite |-> !$isunknown(prdata))
  else $error("%m: unknown prdata");

  // Reset
  a_reset_refuses :
  assert property (@(posedge clk) started && !rst_n |-> !pready)
  else $error("%m: pready high in reset");

  a_irq_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({irq_done, irq_error}))
  else $error("%m: unknown interrupt line");

  a_irq_cleared :
  assert property (@(posedge clk) $past(!rst_n) && rst_n |-> !irq_done && !irq_error)
  else $error("%m: interrupt line high after reset");

endmodule

bind gsn_top gsn_apb_checker u_apb_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .psel     (s_apb_psel),
    .penable  (s_apb_penable),
    .paddr    (s_apb_paddr),
    .pwrite   (s_apb_pwrite),
    .pwdata   (s_apb_pwdata),
    .pstrb    (s_apb_pstrb),
    .prdata   (s_apb_prdata),
    .pready   (s_apb_pready),
    .pslverr  (s_apb_pslverr),
    .irq_done (irq_done),
    .irq_error(irq_error)
);
