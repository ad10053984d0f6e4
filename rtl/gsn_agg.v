`include "gsn_defs.vh"

// Semi-global aggregation on the two-row wavefront. We gather the two cost
// halves of a slot into one pixel, run the four path recurrences over all
// disparities in four enabled cycles and add the enabled paths into 10-bit
// sums. Row A finds its upper predecessors in the path-row SRAM, which row B
// of the previous pair filled, and row B finds them in the skew buffer of
// row A's last results, since B runs GSN_SKEW pixels behind A.
module gsn_agg #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    /* verilator lint_off UNUSEDPARAM */
    // Frames of any height run through the same state.
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    /* verilator lint_on UNUSEDPARAM */
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // We read only P1, P2 and PATH_EN of the banks.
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
    input  wire [           `GSN_EDGE_W-1:0] s_edge,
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
  localparam SKEW = `GSN_SKEW;
  localparam ROW_PATHS_W = NUM_DISP * PATH_W;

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
  wire top_row = (s_row == {`GSN_ROW_W{1'b0}});

  reg [SIDE_W-1:0] side0_reg;
  reg [PATH_W-1:0] p1_reg;
  reg [PATH_W-1:0] p2_reg;
  reg [3:0] path_en0_reg;
  reg [`GSN_EDGE_W-1:0] edge_reg;
  reg [3:0] start_reg;
  reg [HALF*COST_W-1:0] cost_low_reg;
  reg [HALF-1:0] invalid_low_reg;

  always @(posedge clk) begin
    if (capture) begin
      side0_reg       <= side_in;
      p1_reg          <= p1_in;
      p2_reg          <= p2_in;
      path_en0_reg    <= path_en_in;
      edge_reg        <= s_edge;
      start_reg       <= {s_last | top_row, top_row, s_first | top_row, s_first};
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

  wire [NUM_DISP*COST_W-1:0] cost = {cost_high_reg, cost_low_reg};

  // Edge-adaptive P2 per path
  wire [PATH_W-1:0] p2_half = p2_reg >> 1;
  wire [PATH_W-1:0] p2_edge = (p1_reg > p2_half) ? p1_reg : p2_half;
  wire [PATH_W-1:0] p2e_left = edge_reg[`GSN_PATH_LEFT] ? p2_edge : p2_reg;
  wire [PATH_W-1:0] p2e_upper_left = edge_reg[`GSN_PATH_UPLEFT] ? p2_edge : p2_reg;
  wire [PATH_W-1:0] p2e_upper = edge_reg[`GSN_PATH_UP] ? p2_edge : p2_reg;
  wire [PATH_W-1:0] p2e_upper_right = edge_reg[`GSN_PATH_UPRIGHT] ? p2_edge : p2_reg;

  // Path results per row stream
  wire [ROW_PATHS_W-1:0] left_a;
  wire [ROW_PATHS_W-1:0] left_b;
  wire [ROW_PATHS_W-1:0] upper_left_a;
  wire [ROW_PATHS_W-1:0] upper_left_b;
  wire [ROW_PATHS_W-1:0] upper_a;
  wire [ROW_PATHS_W-1:0] upper_b;
  wire [ROW_PATHS_W-1:0] upper_right_a;
  wire [ROW_PATHS_W-1:0] upper_right_b;

  // Skew buffer
  // Row B at column c takes row A's results at c-1, c and c+1 from the last
  // taps. We shift in B's strobe cycle of every slot pair that holds a pixel
  // of either row, so the taps stay in step while only B runs at a row end.
  wire skew_shift = capture & s_slot_b & (s_valid | valid0_reg);

  reg [(SKEW+1)*ROW_PATHS_W-1:0] skew_upper_left_reg;
  reg [SKEW*ROW_PATHS_W-1:0] skew_upper_reg;
  reg [(SKEW-1)*ROW_PATHS_W-1:0] skew_upper_right_reg;

  always @(posedge clk) begin
    if (skew_shift) begin
      skew_upper_left_reg  <= {skew_upper_left_reg[SKEW*ROW_PATHS_W-1:0], upper_left_a};
      skew_upper_reg       <= {skew_upper_reg[(SKEW-1)*ROW_PATHS_W-1:0], upper_a};
      skew_upper_right_reg <= {skew_upper_right_reg[(SKEW-2)*ROW_PATHS_W-1:0], upper_right_a};
    end
  end

  wire [ROW_PATHS_W-1:0] skew_upper_left = skew_upper_left_reg[(SKEW+1)*ROW_PATHS_W-1-:ROW_PATHS_W];
  wire [ROW_PATHS_W-1:0] skew_upper = skew_upper_reg[SKEW*ROW_PATHS_W-1-:ROW_PATHS_W];
  wire [ROW_PATHS_W-1:0] skew_upper_right =
      skew_upper_right_reg[(SKEW-1)*ROW_PATHS_W-1-:ROW_PATHS_W];

  // Path-row SRAM
  // Address x holds row B's upper-left result at x-1, upper at x and
  // upper-right at x+1. B writes word c-1 once its pixel c is done, in the
  // last cycle of a slot pair, where A never reads.
  localparam RAM_W = 3 * ROW_PATHS_W;
  localparam RAM_ADDR_W = $clog2(IMG_WIDTH);

  wire [RAM_W-1:0] ram_rdata;

  // Row A fetches one pixel ahead
  // Pixel x reads word x+1 and the last pixel reads word 0 for the next A
  // row, so the upper paths start from ram_word_reg and the macro read has a
  // cycle of its own. Word 0 is ready by then only because W is at least 12,
  // which leaves B's pixel 1 done when A reaches column W-1. The last pixel
  // skips the read when no A row of this frame follows, which it knows from
  // its own last_row flag or from that of the B row running beside it.
  reg b_last_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_last_row_reg <= 1'b0;
    end else if (capture && s_slot_b && s_valid) begin
      b_last_row_reg <= s_last_row;
    end
  end

  wire fetch_wanted = s_last ? ~(s_last_row | b_last_row_reg) : ~top_row;
  wire ram_read = capture & ~s_slot_b & s_valid & fetch_wanted;
  wire [RAM_ADDR_W-1:0] ram_read_addr = s_last ? {RAM_ADDR_W{1'b0}} : s_col[RAM_ADDR_W-1:0] + 1'b1;

  reg fetch_reg;
  reg [RAM_W-1:0] ram_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg <= 1'b0;
    end else if (capture) begin
      fetch_reg <= ram_read;
    end
  end

  always @(posedge clk) begin
    if (pipe_en && phase_reg[1] && fetch_reg) begin
      ram_word_reg <= ram_rdata;
    end
  end

  // Predecessors
  wire [ROW_PATHS_W-1:0] left_prev = slot_b0_reg ? left_b : left_a;
  wire [ROW_PATHS_W-1:0] upper_left_prev =
      slot_b0_reg ? skew_upper_left : ram_word_reg[ROW_PATHS_W-1:0];
  wire [ROW_PATHS_W-1:0] upper_prev =
      slot_b0_reg ? skew_upper : ram_word_reg[2*ROW_PATHS_W-1:ROW_PATHS_W];
  wire [ROW_PATHS_W-1:0] upper_right_prev =
      slot_b0_reg ? skew_upper_right : ram_word_reg[3*ROW_PATHS_W-1:2*ROW_PATHS_W];

  // Path recurrences
  gsn_agg_path #(
      .NUM_DISP(NUM_DISP)
  ) u_left (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .s_load  (phase_reg[1]),
      .s_valid (valid0_reg),
      .s_slot_b(slot_b0_reg),
      .s_start (start_reg[`GSN_PATH_LEFT]),
      .s_prev  (left_prev),
      .s_p1    (p1_reg),
      .s_p2e   (p2e_left),
      .s_cost  (cost),
      .m_path_a(left_a),
      .m_path_b(left_b)
  );

  gsn_agg_path #(
      .NUM_DISP(NUM_DISP)
  ) u_upper_left (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .s_load  (phase_reg[1]),
      .s_valid (valid0_reg),
      .s_slot_b(slot_b0_reg),
      .s_start (start_reg[`GSN_PATH_UPLEFT]),
      .s_prev  (upper_left_prev),
      .s_p1    (p1_reg),
      .s_p2e   (p2e_upper_left),
      .s_cost  (cost),
      .m_path_a(upper_left_a),
      .m_path_b(upper_left_b)
  );

  gsn_agg_path #(
      .NUM_DISP(NUM_DISP)
  ) u_upper (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .s_load  (phase_reg[1]),
      .s_valid (valid0_reg),
      .s_slot_b(slot_b0_reg),
      .s_start (start_reg[`GSN_PATH_UP]),
      .s_prev  (upper_prev),
      .s_p1    (p1_reg),
      .s_p2e   (p2e_upper),
      .s_cost  (cost),
      .m_path_a(upper_a),
      .m_path_b(upper_b)
  );

  gsn_agg_path #(
      .NUM_DISP(NUM_DISP)
  ) u_upper_right (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .s_load  (phase_reg[1]),
      .s_valid (valid0_reg),
      .s_slot_b(slot_b0_reg),
      .s_start (start_reg[`GSN_PATH_UPRIGHT]),
      .s_prev  (upper_right_prev),
      .s_p1    (p1_reg),
      .s_p2e   (p2e_upper_right),
      .s_cost  (cost),
      .m_path_a(upper_right_a),
      .m_path_b(upper_right_b)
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

  // Row B words, phase 5
  localparam SIDE_LAST = `GSN_LUMA8_W + 2;
  localparam SIDE_FIRST = SIDE_LAST + 1;
  localparam SIDE_COL = SIDE_FIRST + 1 + `GSN_TAG_W;

  wire [RAM_ADDR_W-1:0] b_column = side4_reg[SIDE_COL+:RAM_ADDR_W];
  wire b_first = side4_reg[SIDE_FIRST];
  wire b_last = side4_reg[SIDE_LAST];

  wire b_done = pipe_en & phase_reg[5] & valid4_reg & slot_b4_reg;
  wire ram_write = b_done & ~b_first;
  wire [RAM_ADDR_W-1:0] ram_write_addr = b_column - 1'b1;

  reg [ROW_PATHS_W-1:0] upper_left_prev_reg;
  reg [ROW_PATHS_W-1:0] upper_left_older_reg;
  reg [ROW_PATHS_W-1:0] upper_prev_reg;

  always @(posedge clk) begin
    if (b_done) begin
      upper_left_older_reg <= upper_left_prev_reg;
      upper_left_prev_reg  <= upper_left_b;
      upper_prev_reg       <= upper_b;
    end
  end

  // Last word of a B row
  // We write it from the same registers once they have moved on by one
  // pixel. Its upper-right part is left over from column W-1, which row A
  // never uses because that column starts the path.
  reg tail_pending_reg;
  reg [RAM_ADDR_W-1:0] tail_addr_reg;

  wire tail_write = pipe_en & tail_pending_reg & ~ram_read & ~ram_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_pending_reg <= 1'b0;
    end else if (pipe_en) begin
      if (b_done && b_last) begin
        tail_pending_reg <= 1'b1;
      end else if (tail_write) begin
        tail_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (b_done && b_last) begin
      tail_addr_reg <= b_column;
    end
  end

  wire ram_en = ram_read | ram_write | tail_write;
  wire [RAM_ADDR_W-1:0] ram_addr = ram_read ? ram_read_addr :
      ram_write ? ram_write_addr : tail_addr_reg;

  gsn_ram_sp #(
      .DEPTH(IMG_WIDTH),
      .WIDTH(RAM_W)
  ) u_path_row (
      .clk  (clk),
      .en   (ram_en),
      .we   (~ram_read),
      .addr (ram_addr),
      .wdata({upper_right_b, upper_prev_reg, upper_left_older_reg}),
      .rdata(ram_rdata)
  );

  // Path sums, phase 5
  wire [ROW_PATHS_W-1:0] left_sum_in = slot_b4_reg ? left_b : left_a;
  wire [ROW_PATHS_W-1:0] upper_left_sum_in = slot_b4_reg ? upper_left_b : upper_left_a;
  wire [ROW_PATHS_W-1:0] upper_sum_in = slot_b4_reg ? upper_b : upper_a;
  wire [ROW_PATHS_W-1:0] upper_right_sum_in = slot_b4_reg ? upper_right_b : upper_right_a;

  gsn_agg_sum #(
      .NUM_DISP(NUM_DISP)
  ) u_sum (
      .clk          (clk),
      .pipe_en      (pipe_en),
      .s_load       (phase_reg[5]),
      .s_path_en    (path_en4_reg),
      .s_left       (left_sum_in),
      .s_upper_left (upper_left_sum_in),
      .s_upper      (upper_sum_in),
      .s_upper_right(upper_right_sum_in),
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
