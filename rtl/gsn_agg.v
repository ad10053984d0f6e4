`include "gsn_defs.vh"

// Semi-global aggregation on the two-row wavefront. We gather the two cost
// halves of a slot into one pixel, run every path recurrence over all
// disparities in four enabled cycles and add the enabled paths into 10-bit
// sums. Row A and row B slots alternate, so both rows share each pipeline
// stage and a row's recurrence closes just in time for its next pixel.
module gsn_agg #(
    /* verilator lint_off UNUSEDPARAM */
    // The image size will set the path-row SRAM of the upper paths.
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    /* verilator lint_on UNUSEDPARAM */
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // We read P1, P2 and PATH_EN of the banks, and only the left edge flag
    // until the upper paths exist.
    input  wire [            `GSN_CFG_W-1:0] cfg_bank0,
    input  wire [            `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                              s_strobe,
    input  wire                              s_slot_b,
    input  wire                              s_valid,
    input  wire [            `GSN_ROW_W-1:0] s_row,
    input  wire [            `GSN_COL_W-1:0] s_col,
    input  wire [            `GSN_TAG_W-1:0] s_tag,
    input  wire                              s_first,
    input  wire                              s_last,
    input  wire                              s_last_row,
    input  wire [          `GSN_LUMA8_W-1:0] s_luma8,
    input  wire                              s_clamp,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `GSN_EDGE_W-1:0] s_edge,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_DISP/2*`GSN_COST_W-1:0] s_cost_data,
    input  wire [            NUM_DISP/2-1:0] s_cost_invalid,
    output wire                              m_strobe,
    output wire                              m_slot_b,
    output wire                              m_valid,
    output wire [            `GSN_ROW_W-1:0] m_row,
    output wire [            `GSN_COL_W-1:0] m_col,
    output wire [            `GSN_TAG_W-1:0] m_tag,
    output wire                              m_first,
    output wire                              m_last,
    output wire                              m_last_row,
    output wire [          `GSN_LUMA8_W-1:0] m_luma8,
    output wire                              m_clamp,
    output wire [   NUM_DISP*`GSN_SUM_W-1:0] m_sum,
    output wire [              NUM_DISP-1:0] m_invalid
);

  localparam PATH_W = `GSN_PATH_W;
  localparam COST_W = `GSN_COST_W;
  localparam HALF = NUM_DISP / 2;
  localparam SIDE_W = `GSN_ROW_W + `GSN_COL_W + `GSN_TAG_W + 3 + `GSN_LUMA8_W + 1;
  localparam LATENCY = 6;

  // Slot phases
  // phase_reg[k] is the input strobe k enabled cycles ago. Every stage loads
  // in its own phase, so a freeze or a bubble slot needs no special case.
  reg [LATENCY:1] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {LATENCY{1'b0}};
    end else if (pipe_en) begin
      phase_reg <= {phase_reg[LATENCY-1:1], s_strobe};
    end
  end

  wire capture = pipe_en & s_strobe;

  // Bank fields of the slot
  wire [PATH_W-1:0] p1_in = s_tag[0] ? cfg_bank1[`GSN_CFG_P1] : cfg_bank0[`GSN_CFG_P1];
  wire [PATH_W-1:0] p2_in = s_tag[0] ? cfg_bank1[`GSN_CFG_P2] : cfg_bank0[`GSN_CFG_P2];
  wire [3:0] path_en_in = s_tag[0] ? cfg_bank1[`GSN_CFG_PATH_EN] : cfg_bank0[`GSN_CFG_PATH_EN];

  // Slot capture, phase 0
  wire [SIDE_W-1:0] side_in = {s_row, s_col, s_tag, s_first, s_last, s_last_row, s_luma8, s_clamp};

  reg [SIDE_W-1:0] side0_reg;
  reg [PATH_W-1:0] p1_reg;
  reg [PATH_W-1:0] p2_reg;
  reg [3:0] path_en0_reg;
  reg edge_left_reg;
  reg start_reg;
  reg [HALF*COST_W-1:0] cost_low_reg;
  reg [HALF-1:0] invalid_low_reg;

  always @(posedge clk) begin
    if (capture) begin
      side0_reg       <= side_in;
      p1_reg          <= p1_in;
      p2_reg          <= p2_in;
      path_en0_reg    <= path_en_in;
      edge_left_reg   <= s_edge[`GSN_PATH_LEFT];
      start_reg       <= s_first;
      cost_low_reg    <= s_cost_data;
      invalid_low_reg <= s_cost_invalid;
    end
  end

  reg valid0_reg;
  reg slot_b0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid0_reg  <= 1'b0;
      slot_b0_reg <= 1'b0;
    end else if (capture) begin
      valid0_reg  <= s_valid;
      slot_b0_reg <= s_slot_b;
    end
  end

  // Upper half, phase 1
  reg [HALF*COST_W-1:0] cost_high_reg;
  reg [NUM_DISP-1:0] invalid1_reg;

  always @(posedge clk) begin
    if (pipe_en && phase_reg[1]) begin
      cost_high_reg <= s_cost_data;
      invalid1_reg  <= {s_cost_invalid, invalid_low_reg};
    end
  end

  // Edge-adaptive P2
  wire [PATH_W-1:0] p2_half = p2_reg >> 1;
  wire [PATH_W-1:0] p2_edge = (p1_reg > p2_half) ? p1_reg : p2_half;
  wire [PATH_W-1:0] p2e = edge_left_reg ? p2_edge : p2_reg;

  // Left path
  // The row stream's own result is the predecessor, so the loop is the four
  // stages of gsn_agg_path and nothing else.
  wire [NUM_DISP*PATH_W-1:0] left_a;
  wire [NUM_DISP*PATH_W-1:0] left_b;
  wire [NUM_DISP*PATH_W-1:0] left_prev = slot_b0_reg ? left_b : left_a;

  gsn_agg_path #(
      .NUM_DISP(NUM_DISP)
  ) u_left (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .s_load  (phase_reg[1]),
      .s_valid (valid0_reg),
      .s_slot_b(slot_b0_reg),
      .s_start (start_reg),
      .s_prev  (left_prev),
      .s_p1    (p1_reg),
      .s_p2e   (p2e),
      .s_cost  ({cost_high_reg, cost_low_reg}),
      .m_path_a(left_a),
      .m_path_b(left_b)
  );

  // Slot delay, phases 2 to 4
  reg [  SIDE_W-1:0] side2_reg;
  reg [  SIDE_W-1:0] side4_reg;
  reg [         3:0] path_en2_reg;
  reg [         3:0] path_en4_reg;
  reg [NUM_DISP-1:0] invalid3_reg;

  always @(posedge clk) begin
    if (pipe_en && phase_reg[2]) begin
      side2_reg    <= side0_reg;
      path_en2_reg <= path_en0_reg;
    end
    if (pipe_en && phase_reg[3]) begin
      invalid3_reg <= invalid1_reg;
    end
    if (pipe_en && phase_reg[4]) begin
      side4_reg    <= side2_reg;
      path_en4_reg <= path_en2_reg;
    end
  end

  reg valid2_reg;
  reg valid4_reg;
  reg slot_b2_reg;
  reg slot_b4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg  <= 1'b0;
      valid4_reg  <= 1'b0;
      slot_b2_reg <= 1'b0;
      slot_b4_reg <= 1'b0;
    end else if (pipe_en) begin
      if (phase_reg[2]) begin
        valid2_reg  <= valid0_reg;
        slot_b2_reg <= slot_b0_reg;
      end
      if (phase_reg[4]) begin
        valid4_reg  <= valid2_reg;
        slot_b4_reg <= slot_b2_reg;
      end
    end
  end

  // Path sums, phase 5
  wire [NUM_DISP*PATH_W-1:0] left_sum_in = slot_b4_reg ? left_b : left_a;
  wire [NUM_DISP*PATH_W-1:0] no_path = {NUM_DISP * PATH_W{1'b0}};

  gsn_agg_sum #(
      .NUM_DISP(NUM_DISP)
  ) u_sum (
      .clk          (clk),
      .pipe_en      (pipe_en),
      .s_load       (phase_reg[5]),
      .s_path_en    (path_en4_reg),
      .s_left       (left_sum_in),
      .s_upper_left (no_path),
      .s_upper      (no_path),
      .s_upper_right(no_path),
      .m_sum        (m_sum)
  );

  // Output slot
  reg [SIDE_W-1:0] side_out_reg;
  reg [NUM_DISP-1:0] invalid_out_reg;
  reg valid_out_reg;
  reg slot_b_out_reg;

  always @(posedge clk) begin
    if (pipe_en && phase_reg[5]) begin
      side_out_reg    <= side4_reg;
      invalid_out_reg <= invalid3_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_out_reg  <= 1'b0;
      slot_b_out_reg <= 1'b0;
    end else if (pipe_en && phase_reg[5]) begin
      valid_out_reg  <= valid4_reg;
      slot_b_out_reg <= slot_b4_reg;
    end
  end

  assign m_strobe = phase_reg[LATENCY];
  assign m_slot_b = slot_b_out_reg;
  assign m_valid = valid_out_reg;
  assign {m_row, m_col, m_tag, m_first, m_last, m_last_row, m_luma8, m_clamp} = side_out_reg;
  assign m_invalid = invalid_out_reg;

endmodule
