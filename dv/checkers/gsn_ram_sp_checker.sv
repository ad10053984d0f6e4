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

  // Power-up
  // A unit whose reset comes through a register of gsn_top runs its first
  // edge from its power-up state and is reset from the second, so its RAMs
  // see that state at the first two edges. The RAM has no reset to go by.
  logic [1:0] edges = 2'd0;

  always @(posedge clk) begin
    if (edges != 2'd2) edges <= edges + 2'd1;
  end

  // Address range
  a_addr_range :
  assert property (@(posedge clk) disable iff (edges != 2'd2) en === 1'b1 |-> {1'b0, addr} < DEPTH_LIMIT)
  else $error("gsn_ram_sp %m: address %0d past depth %0d", addr, DEPTH);

  // Known write enable
  a_we_known :
  assert property (@(posedge clk) disable iff (edges != 2'd2) en === 1'b1 |-> !$isunknown(we))
  else $error("gsn_ram_sp %m: unknown write enable");

endmodule
