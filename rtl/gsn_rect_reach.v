// Reach and floor of one row from the v halves of its two grid rows, read a
// word at a time, and how far right of its own column the row reads. The lead
// is taken from the larger u of each node over both grid rows, which bounds
// every interpolated u between them.
module gsn_rect_reach #(
    parameter NODES      = 61,
    parameter IMG_WIDTH  = 1920,
    parameter IMG_HEIGHT = 1200,
    parameter REACH_W    = 13,
    parameter WORD_W     = 4,
    parameter LEAD_W     = 12
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      rd_valid,
    input  wire                      rd_bottom,
    input  wire        [ WORD_W-1:0] rd_word,
    input  wire                      abort,
    input  wire        [        5:0] weight,
    input  wire        [      127:0] rd_data,
    output wire signed [REACH_W-1:0] result,
    output wire        [REACH_W-2:0] floor,
    output wire        [ LEAD_W-1:0] lead,
    output wire                      done
);

  localparam WORDS_ROW = (NODES + 3) / 4;
  localparam [WORD_W-1:0] LAST_WORD = WORDS_ROW[WORD_W-1:0] - 1'b1;
  localparam FLOOR_W = REACH_W - 1;
  localparam [FLOOR_W-1:0] LAST_ROW = IMG_HEIGHT[FLOOR_W-1:0] - 1'b1;
  localparam LANE_LEAD_W = 18;
  localparam [LEAD_W-1:0] LAST_COL = IMG_WIDTH[LEAD_W-1:0] - 1'b1;
  localparam [3:1] LAST_USED = (NODES % 4 == 1) ? 3'b000 : (NODES % 4 == 2) ? 3'b001
                             : (NODES % 4 == 3) ? 3'b011 : 3'b111;

  // Stage flags
  reg n1_valid_reg;
  reg n1_bottom_reg;
  reg n1_last_reg;
  reg n1_first_reg;
  reg n3_valid_reg;
  reg n3_last_reg;
  reg n3_first_reg;
  reg n4_valid_reg;
  reg n4_last_reg;
  reg n4_first_reg;
  reg n5_valid_reg;
  reg n5_last_reg;
  reg n5_first_reg;
  reg [3:1] n5_used_reg;
  reg signed [REACH_W-1:0] n6_max_reg;
  reg n6_valid_reg;
  reg n6_last_reg;
  reg n6_first_reg;
  reg signed [REACH_W-1:0] row_max_reg;
  reg [FLOOR_W-1:0] n6_min_reg;
  reg [FLOOR_W-1:0] row_min_reg;
  reg [WORD_W-1:0] n1_word_reg;
  reg [LEAD_W-1:0] n6_lead_reg;
  reg [LEAD_W-1:0] row_lead_reg;

  wire signed [6:0] weight_top = $signed({1'b0, 6'd32 - weight});
  wire signed [6:0] weight_bottom = $signed({1'b0, weight});
  wire signed [REACH_W-1:0] lane_ceil[0:3];
  wire [FLOOR_W-1:0] lane_floor[0:3];
  wire [LEAD_W-1:0] lane_lead[0:3];

  // Four lanes, one node each
  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      wire signed [15:0] node_v = rd_data[32*lane+16+:16];
      reg signed [15:0] top_reg;
      reg signed [21:0] top_term_reg;
      reg signed [21:0] bottom_term_reg;
      reg signed [21:0] sum_reg;
      reg signed [REACH_W-1:0] ceil_reg;
      reg [FLOOR_W-1:0] floor_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      // The ceiling of a sum in 1/512 pixel drops the nine fraction bits.
      wire signed [21:0] rounded = sum_reg + 22'sd511;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [REACH_W-1:0] whole = sum_reg[21:9];

      // Floor limited to the frame, as the sampler limits V
      wire floor_below = whole[REACH_W-1];
      wire floor_past = !floor_below && (whole[FLOOR_W-1:0] > LAST_ROW);

      always @(posedge clk) begin
        if (n1_valid_reg && !n1_bottom_reg) begin
          top_reg <= node_v;
        end
        top_term_reg <= top_reg * weight_top;
        bottom_term_reg <= node_v * weight_bottom;
        sum_reg <= top_term_reg + bottom_term_reg;
        ceil_reg <= rounded[21:9];
        floor_reg <= floor_below ? {FLOOR_W{1'b0}} : (floor_past ? LAST_ROW : whole[FLOOR_W-1:0]);
      end

      assign lane_ceil[lane] = ceil_reg;
      assign lane_floor[lane] = floor_reg;

      // Columns right of the node's own that its samples may read, in whole
      // pixels and one more for the right neighbour, limited to the row
      localparam [1:0] LANE = lane;
      wire signed [15:0] node_u = rd_data[32*lane+:16];
      reg signed [15:0] top_u_reg;
      reg [LEAD_W-1:0] lead1_reg;
      reg [LEAD_W-1:0] lead2_reg;
      reg [LEAD_W-1:0] lead3_reg;
      wire signed [15:0] high_u = (node_u > top_u_reg) ? node_u : top_u_reg;
      wire [LANE_LEAD_W-1:0] node_x16 = {{(LANE_LEAD_W - WORD_W - 11) {1'b0}}, n1_word_reg, LANE,
                                         9'd0};
      /* verilator lint_off UNUSEDSIGNAL */
      // The whole pixels drop the four fraction bits.
      wire signed [LANE_LEAD_W-1:0] ahead16 = $signed({{(LANE_LEAD_W - 16) {high_u[15]}}, high_u})
                                            - $signed(node_x16) + 18'sd31;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [LANE_LEAD_W-5:0] ahead = ahead16[LANE_LEAD_W-1:4];

      always @(posedge clk) begin
        if (n1_valid_reg && !n1_bottom_reg) begin
          top_u_reg <= node_u;
        end
        if (ahead[LANE_LEAD_W-5]) begin
          lead1_reg <= {LEAD_W{1'b0}};
        end else if (ahead > $signed({{(LANE_LEAD_W - 4 - LEAD_W) {1'b0}}, LAST_COL})) begin
          lead1_reg <= LAST_COL;
        end else begin
          lead1_reg <= ahead[LEAD_W-1:0];
        end
        lead2_reg <= lead1_reg;
        lead3_reg <= lead2_reg;
      end

      assign lane_lead[lane] = lead3_reg;
    end
  endgenerate

  wire [LEAD_W-1:0] lead1 = n5_used_reg[1] ? lane_lead[1] : lane_lead[0];
  wire [LEAD_W-1:0] lead2 = n5_used_reg[2] ? lane_lead[2] : lane_lead[0];
  wire [LEAD_W-1:0] lead3 = n5_used_reg[3] ? lane_lead[3] : lane_lead[0];
  wire [LEAD_W-1:0] lead_low = (lead1 > lane_lead[0]) ? lead1 : lane_lead[0];
  wire [LEAD_W-1:0] lead_high = (lead3 > lead2) ? lead3 : lead2;
  wire [LEAD_W-1:0] word_lead = (lead_high > lead_low) ? lead_high : lead_low;

  // Lanes past the last node of a row stand in for lane 0, so they never win
  wire signed [REACH_W-1:0] ceil1 = n5_used_reg[1] ? lane_ceil[1] : lane_ceil[0];
  wire signed [REACH_W-1:0] ceil2 = n5_used_reg[2] ? lane_ceil[2] : lane_ceil[0];
  wire signed [REACH_W-1:0] ceil3 = n5_used_reg[3] ? lane_ceil[3] : lane_ceil[0];
  wire signed [REACH_W-1:0] pair_low = (ceil1 > lane_ceil[0]) ? ceil1 : lane_ceil[0];
  wire signed [REACH_W-1:0] pair_high = (ceil3 > ceil2) ? ceil3 : ceil2;
  wire signed [REACH_W-1:0] word_max = (pair_high > pair_low) ? pair_high : pair_low;

  wire [FLOOR_W-1:0] floor1 = n5_used_reg[1] ? lane_floor[1] : lane_floor[0];
  wire [FLOOR_W-1:0] floor2 = n5_used_reg[2] ? lane_floor[2] : lane_floor[0];
  wire [FLOOR_W-1:0] floor3 = n5_used_reg[3] ? lane_floor[3] : lane_floor[0];
  wire [FLOOR_W-1:0] floor_low = (floor1 < lane_floor[0]) ? floor1 : lane_floor[0];
  wire [FLOOR_W-1:0] floor_high = (floor3 < floor2) ? floor3 : floor2;
  wire [FLOOR_W-1:0] word_min = (floor_high < floor_low) ? floor_high : floor_low;

  assign result = (n6_first_reg || n6_max_reg > row_max_reg) ? n6_max_reg : row_max_reg;
  assign floor = (n6_first_reg || n6_min_reg < row_min_reg) ? n6_min_reg : row_min_reg;
  assign lead = (n6_first_reg || n6_lead_reg > row_lead_reg) ? n6_lead_reg : row_lead_reg;
  assign done   = n6_valid_reg & n6_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n1_valid_reg <= 1'b0;
      n3_valid_reg <= 1'b0;
      n4_valid_reg <= 1'b0;
      n5_valid_reg <= 1'b0;
      n6_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= rd_valid & !abort;
      n3_valid_reg <= n1_valid_reg & n1_bottom_reg & !abort;
      n4_valid_reg <= n3_valid_reg & !abort;
      n5_valid_reg <= n4_valid_reg & !abort;
      n6_valid_reg <= n5_valid_reg & !abort;
    end
  end

  always @(posedge clk) begin
    n1_bottom_reg <= rd_bottom;
    n1_word_reg <= rd_word;
    n1_last_reg <= (rd_word == LAST_WORD);
    n1_first_reg <= (rd_word == {WORD_W{1'b0}});
    n3_last_reg <= n1_last_reg;
    n3_first_reg <= n1_first_reg;
    n4_last_reg <= n3_last_reg;
    n4_first_reg <= n3_first_reg;
    n5_last_reg <= n4_last_reg;
    n5_first_reg <= n4_first_reg;
    n5_used_reg <= n4_last_reg ? LAST_USED : 3'b111;
    n6_max_reg <= word_max;
    n6_min_reg <= word_min;
    n6_lead_reg <= word_lead;
    n6_last_reg <= n5_last_reg;
    n6_first_reg <= n5_first_reg;
    if (n6_valid_reg) begin
      row_max_reg <= result;
      row_min_reg <= floor;
      row_lead_reg <= lead;
    end
  end

endmodule
