// Simulation model of a fakeregfile two-port register file
// rdata_out is unknown after a cycle with ren_in low and after a read of the
// address being written, because the macro promises neither.
module gsn_model_regfile #(
    parameter DEPTH = 32,
    parameter WIDTH = 46
) (
    input  wire                     wclk,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in,
    input  wire                     rclk,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output wire [        WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_out_reg;

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read
  // The collision test assumes wclk and rclk are the same clock.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out_reg <= mem[raddr_in];
    end else begin
      rdata_out_reg <= {WIDTH{1'bx}};
    end
  end

  assign rdata_out = rdata_out_reg;

endmodule
