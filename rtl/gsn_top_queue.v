// First-in first-out queue on a RAM, read data one cycle after pop. DEPTH is a
// power of two.
module gsn_top_queue #(
    parameter DEPTH = 64,
    parameter WIDTH = 26
) (
    input clk,
    input rst_n,

    input              push,
    input  [WIDTH-1:0] push_data,
    output             full,

    input              pop,
    output [WIDTH-1:0] pop_data,
    output             empty
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W:0] DEPTH_COUNT = DEPTH;

  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [ADDR_W:0] count_reg;

  // No RAM access in reset, whose first edge still sees the state from
  // before it. The same holds for every RAM of gsn_top.
  wire do_push = rst_n & push & ~full;
  wire do_pop = rst_n & pop & ~empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_reg <= {ADDR_W{1'b0}};
      rd_addr_reg <= {ADDR_W{1'b0}};
      count_reg   <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (do_push) wr_addr_reg <= wr_addr_reg + 1'b1;
      if (do_pop) rd_addr_reg <= rd_addr_reg + 1'b1;
      count_reg <= count_reg + {{ADDR_W{1'b0}}, do_push} - {{ADDR_W{1'b0}}, do_pop};
    end
  end

  assign full  = (count_reg == DEPTH_COUNT);
  assign empty = (count_reg == {(ADDR_W + 1) {1'b0}});

  gsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (do_push),
      .wr_addr(wr_addr_reg),
      .wr_data(push_data),
      .rd_en  (do_pop),
      .rd_addr(rd_addr_reg),
      .rd_data(pop_data)
  );

endmodule
