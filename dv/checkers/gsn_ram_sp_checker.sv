// Checker for gsn_ram_sp, bound to every instance
module gsn_ram_sp_checker #(
    parameter DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam logic [ADDR_W:0] DEPTH_LIMIT = (ADDR_W + 1)'(DEPTH);

  // Address range
  a_addr_range :
  assert property (@(posedge clk) en === 1'b1 |-> {1'b0, addr} < DEPTH_LIMIT)
  else $error("gsn_ram_sp %m: address %0d past depth %0d", addr, DEPTH);

  // Known write enable
  a_we_known :
  assert property (@(posedge clk) en === 1'b1 |-> !$isunknown(we))
  else $error("gsn_ram_sp %m: unknown write enable");

endmodule
