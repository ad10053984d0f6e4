`include "gsn_defs.vh"

// One path recurrence, all disparities of a pixel at once. A pixel enters
// with its predecessor's costs on s_prev and leaves four enabled cycles later
// in the result register of its row stream, which is exactly when the next
// pixel of that stream needs it. Stages 1 to 3 hold the neighbour minimum and
// the min tree, and stage 4 normalizes.
module gsn_agg_path #(
    parameter NUM_DISP = `GSN_NUM_DISP
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            pipe_en,
    input  wire                            s_load,
    input  wire                            s_valid,
    input  wire                            s_slot_b,
    input  wire                            s_start,
    input  wire [NUM_DISP*`GSN_PATH_W-1:0] s_prev,
    input  wire [         `GSN_PATH_W-1:0] s_p1,
    input  wire [         `GSN_PATH_W-1:0] s_p2e,
    input  wire [NUM_DISP*`GSN_COST_W-1:0] s_cost,
    output wire [NUM_DISP*`GSN_PATH_W-1:0] m_path_a,
    output wire [NUM_DISP*`GSN_PATH_W-1:0] m_path_b
);

  localparam PATH_W = `GSN_PATH_W;
  localparam COST_W = `GSN_COST_W;
  localparam EXCESS_W = PATH_W + 1;
  localparam QUARTER = NUM_DISP / 4;
  localparam STAGE2_MINS = (QUARTER >= 4) ? QUARTER / 4 : 1;

  // Minimum of two and of four costs
  function [PATH_W-1:0] min_pair;
    input [2*PATH_W-1:0] pair;
    begin
      if (pair[2*PATH_W-1:PATH_W] < pair[PATH_W-1:0]) begin
        min_pair = pair[2*PATH_W-1:PATH_W];
      end else begin
        min_pair = pair[PATH_W-1:0];
      end
    end
  endfunction

  // The six compares run in parallel and a one-hot select picks the first
  // smallest, which is one compare level deep instead of two.
  function [PATH_W-1:0] min_quad;
    input [4*PATH_W-1:0] quad;
    reg [PATH_W-1:0] first, second, third, fourth;
    reg first_second, first_third, first_fourth;
    reg second_third, second_fourth, third_fourth;
    reg pick_first, pick_second, pick_third, pick_fourth;
    begin
      first = quad[PATH_W-1:0];
      second = quad[2*PATH_W-1:PATH_W];
      third = quad[3*PATH_W-1:2*PATH_W];
      fourth = quad[4*PATH_W-1:3*PATH_W];
      first_second = first <= second;
      first_third = first <= third;
      first_fourth = first <= fourth;
      second_third = second <= third;
      second_fourth = second <= fourth;
      third_fourth = third <= fourth;
      pick_first = first_second & first_third & first_fourth;
      pick_second = ~first_second & second_third & second_fourth;
      pick_third = ~first_third & ~second_third & third_fourth;
      pick_fourth = ~first_fourth & ~second_fourth & ~third_fourth;
      min_quad = ({PATH_W{pick_first}} & first) | ({PATH_W{pick_second}} & second)
               | ({PATH_W{pick_third}} & third) | ({PATH_W{pick_fourth}} & fourth);
    end
  endfunction

  // Same disparity against both neighbours plus P1. The result is never above
  // the same-disparity cost, so it fits the path width.
  function [PATH_W-1:0] min_near;
    input [PATH_W-1:0] same;
    input [PATH_W:0] lower;
    input [PATH_W:0] upper;
    begin
      if ({1'b0, same} <= lower && {1'b0, same} <= upper) begin
        min_near = same;
      end else if (lower <= upper) begin
        min_near = lower[PATH_W-1:0];
      end else begin
        min_near = upper[PATH_W-1:0];
      end
    end
  endfunction

  genvar lane;
  genvar group;

  // Stage enables
  reg  [3:1] load_reg;
  reg  [3:1] valid_reg;
  reg  [3:1] slot_b_reg;

  wire [3:1] load_next = {load_reg[2:1], s_load};

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg   <= 3'b000;
      valid_reg  <= 3'b000;
      slot_b_reg <= 3'b000;
    end else if (pipe_en) begin
      load_reg <= load_next;
      if (s_load) begin
        valid_reg[1]  <= s_valid;
        slot_b_reg[1] <= s_slot_b;
      end
      if (load_reg[1]) begin
        valid_reg[2]  <= valid_reg[1];
        slot_b_reg[2] <= slot_b_reg[1];
      end
      if (load_reg[2]) begin
        valid_reg[3]  <= valid_reg[2];
        slot_b_reg[3] <= slot_b_reg[2];
      end
    end
  end

  // Stage 1, neighbour minimum and first tree level
  // A path start sees a predecessor of all zeros, which leaves L = C.
  wire [NUM_DISP*PATH_W-1:0] prev = s_start ? {NUM_DISP * PATH_W{1'b0}} : s_prev;
  wire [NUM_DISP*PATH_W-1:0] near_next;
  wire [ QUARTER*PATH_W-1:0] tree1_next;

  for (lane = 0; lane < NUM_DISP; lane = lane + 1) begin : g_near
    wire [PATH_W:0] lower;
    wire [PATH_W:0] upper;

    if (lane == 0) begin : g_no_lower
      assign lower = {(PATH_W + 1) {1'b1}};
    end else begin : g_lower
      assign lower = {1'b0, prev[(lane-1)*PATH_W+:PATH_W]} + {1'b0, s_p1};
    end

    if (lane == NUM_DISP - 1) begin : g_no_upper
      assign upper = {(PATH_W + 1) {1'b1}};
    end else begin : g_upper
      assign upper = {1'b0, prev[(lane+1)*PATH_W+:PATH_W]} + {1'b0, s_p1};
    end

    assign near_next[lane*PATH_W+:PATH_W] = min_near(prev[lane*PATH_W+:PATH_W], lower, upper);
  end

  for (group = 0; group < QUARTER; group = group + 1) begin : g_tree1
    assign tree1_next[group*PATH_W+:PATH_W] = min_quad(prev[group*4*PATH_W+:4*PATH_W]);
  end

  reg [NUM_DISP*PATH_W-1:0] near_reg;
  reg [ QUARTER*PATH_W-1:0] tree1_reg;
  reg [         PATH_W-1:0] p2e1_reg;

  always @(posedge clk) begin
    if (pipe_en && s_load) begin
      near_reg  <= near_next;
      tree1_reg <= tree1_next;
      p2e1_reg  <= s_p2e;
    end
  end

  // Stage 2, cost terms and second tree level
  // near_cost wraps at 8 bits on purpose. Stage 4 subtracts at least Lmin
  // from it and the true result is below 256, so the low bits are enough.
  wire [   NUM_DISP*PATH_W-1:0] near_cost_next;
  wire [ NUM_DISP*EXCESS_W-1:0] excess_next;
  wire [STAGE2_MINS*PATH_W-1:0] tree2_next;

  for (lane = 0; lane < NUM_DISP; lane = lane + 1) begin : g_cost
    wire [PATH_W-1:0] cost = {{(PATH_W - COST_W) {1'b0}}, s_cost[lane*COST_W+:COST_W]};
    wire [PATH_W-1:0] near = near_reg[lane*PATH_W+:PATH_W];

    assign near_cost_next[lane*PATH_W+:PATH_W]  = near + cost;
    assign excess_next[lane*EXCESS_W+:EXCESS_W] = {1'b0, near} - {1'b0, p2e1_reg};
  end

  if (QUARTER >= 4) begin : g_tree2_quad
    for (group = 0; group < STAGE2_MINS; group = group + 1) begin : g_group
      assign tree2_next[group*PATH_W+:PATH_W] = min_quad(tree1_reg[group*4*PATH_W+:4*PATH_W]);
    end
  end else begin : g_tree2_pair
    assign tree2_next = min_pair(tree1_reg);
  end

  reg [   NUM_DISP*PATH_W-1:0] near_cost2_reg;
  reg [ NUM_DISP*EXCESS_W-1:0] excess2_reg;
  reg [STAGE2_MINS*PATH_W-1:0] tree2_reg;

  always @(posedge clk) begin
    if (pipe_en && load_reg[1]) begin
      near_cost2_reg <= near_cost_next;
      excess2_reg    <= excess_next;
      tree2_reg      <= tree2_next;
    end
  end

  // Stage 3, last tree levels
  wire [PATH_W-1:0] lmin_next;

  if (STAGE2_MINS == 8) begin : g_tree3_eight
    wire [2*PATH_W-1:0] pair = {
      min_quad(tree2_reg[8*PATH_W-1:4*PATH_W]), min_quad(tree2_reg[4*PATH_W-1:0])
    };
    assign lmin_next = min_pair(pair);
  end else if (STAGE2_MINS == 4) begin : g_tree3_four
    assign lmin_next = min_quad(tree2_reg);
  end else if (STAGE2_MINS == 2) begin : g_tree3_two
    assign lmin_next = min_pair(tree2_reg);
  end else begin : g_tree3_one
    assign lmin_next = tree2_reg;
  end

  reg [  NUM_DISP*PATH_W-1:0] near_cost3_reg;
  reg [NUM_DISP*EXCESS_W-1:0] excess3_reg;
  reg [           PATH_W-1:0] lmin_reg;

  always @(posedge clk) begin
    if (pipe_en && load_reg[2]) begin
      near_cost3_reg <= near_cost2_reg;
      excess3_reg    <= excess2_reg;
      lmin_reg       <= lmin_next;
    end
  end

  // Stage 4, normalize
  // With excess = near - P2e we have min(near, Lmin + P2e) - Lmin =
  // near - max(excess, Lmin), which needs one compare and one subtract and
  // keeps C + P2e out of the stage registers.
  wire [NUM_DISP*PATH_W-1:0] path_next;

  for (lane = 0; lane < NUM_DISP; lane = lane + 1) begin : g_norm
    wire [EXCESS_W-1:0] excess = excess3_reg[lane*EXCESS_W+:EXCESS_W];
    wire take_lmin = excess[EXCESS_W-1] | (excess[PATH_W-1:0] < lmin_reg);
    wire [PATH_W-1:0] floor = take_lmin ? lmin_reg : excess[PATH_W-1:0];

    assign path_next[lane*PATH_W+:PATH_W] = near_cost3_reg[lane*PATH_W+:PATH_W] - floor;
  end

  // Result per row stream
  reg [NUM_DISP*PATH_W-1:0] path_a_reg;
  reg [NUM_DISP*PATH_W-1:0] path_b_reg;

  always @(posedge clk) begin
    if (pipe_en && load_reg[3] && valid_reg[3]) begin
      if (slot_b_reg[3]) begin
        path_b_reg <= path_next;
      end else begin
        path_a_reg <= path_next;
      end
    end
  end

  assign m_path_a = path_a_reg;
  assign m_path_b = path_b_reg;

endmodule
