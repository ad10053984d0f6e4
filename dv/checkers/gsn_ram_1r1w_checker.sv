// Checker for gsn_ram_1r1w, bound to every instance
// An enable that is unknown (before reset) is let through, because the RAM
// has no reset of its own. An enabled access to an unknown address fails.
module gsn_ram_1r1w_checker #(
    parameter DEPTH = 64
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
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

  // Read and write of one address
  a_no_collision :
  assert property (@(posedge clk) disable iff (edges != 2'd2) (wr_en === 1'b1 && rd_en === 1'b1) |-> wr_addr != rd_addr)
  else $error("gsn_ram_1r1w %m: read and write of address %0d in one cycle", rd_addr);

  // Address range
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (edges != 2'd2) wr_en === 1'b1 |-> {1'b0, wr_addr} < DEPTH_LIMIT)
  else $error("gsn_ram_1r1w %m: write address %0d past depth %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (edges != 2'd2) rd_en === 1'b1 |-> {1'b0, rd_addr} < DEPTH_LIMIT)
  else $error("gsn_ram_1r1w %m: read address %0d past depth %0d", rd_addr, DEPTH);

endmodule
