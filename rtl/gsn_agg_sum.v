`include "gsn_defs.vh"

// Sum of the enabled path costs per disparity, registered once per slot
module gsn_agg_sum #(
    parameter NUM_DISP = `GSN_NUM_DISP
) (
    input  wire                            clk,
    input  wire                            pipe_en,
    input  wire                            s_load,
    input  wire [                     3:0] s_path_en,
    input  wire [NUM_DISP*`GSN_PATH_W-1:0] s_left,
    input  wire [NUM_DISP*`GSN_PATH_W-1:0] s_upper_left,
    input  wire [NUM_DISP*`GSN_PATH_W-1:0] s_upper,
    input  wire [NUM_DISP*`GSN_PATH_W-1:0] s_upper_right,
    output wire [ NUM_DISP*`GSN_SUM_W-1:0] m_sum
);

  localparam PATH_W = `GSN_PATH_W;
  localparam SUM_W = `GSN_SUM_W;
  localparam PAD_W = SUM_W - PATH_W;

  genvar lane;

  wire [NUM_DISP*SUM_W-1:0] sum_next;

  for (lane = 0; lane < NUM_DISP; lane = lane + 1) begin : g_lane
    wire [SUM_W-1:0] left = s_path_en[`GSN_PATH_LEFT] ?
        {{PAD_W{1'b0}}, s_left[lane*PATH_W+:PATH_W]} : {SUM_W{1'b0}};
    wire [SUM_W-1:0] upper_left = s_path_en[`GSN_PATH_UPLEFT] ?
        {{PAD_W{1'b0}}, s_upper_left[lane*PATH_W+:PATH_W]} : {SUM_W{1'b0}};
    wire [SUM_W-1:0] upper = s_path_en[`GSN_PATH_UP] ?
        {{PAD_W{1'b0}}, s_upper[lane*PATH_W+:PATH_W]} : {SUM_W{1'b0}};
    wire [SUM_W-1:0] upper_right = s_path_en[`GSN_PATH_UPRIGHT] ?
        {{PAD_W{1'b0}}, s_upper_right[lane*PATH_W+:PATH_W]} : {SUM_W{1'b0}};

    assign sum_next[lane*SUM_W+:SUM_W] = left + upper_left + upper + upper_right;
  end

  reg [NUM_DISP*SUM_W-1:0] sum_reg;

  always @(posedge clk) begin
    if (pipe_en && s_load) begin
      sum_reg <= sum_next;
    end
  end

  assign m_sum = sum_reg;

endmodule
