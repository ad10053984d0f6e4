// Simulation model of a fakeram7 single-port SRAM
// rd_out is unknown after a write and after a cycle with ce_in low, because
// the macro gives no promise to hold it. Wrappers must keep their own copy.
module gsn_model_sram #(
    parameter DEPTH = 64,
    parameter WIDTH = 21
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output wire [        WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_reg;

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out_reg   <= {WIDTH{1'bx}};
    end else if (ce_in && !we_in) begin
      rd_out_reg <= mem[addr_in];
    end else begin
      rd_out_reg <= {WIDTH{1'bx}};
    end
  end

  assign rd_out = rd_out_reg;

endmodule
