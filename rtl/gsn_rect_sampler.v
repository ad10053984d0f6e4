`include "gsn_defs.vh"

// Bilinear sampler of the source line cache. A sample arrives as a source
// coordinate (U, V) in 1/16384 pixel, is limited to the image and to the
// usable rows of the cache, and reads its 2x2 neighbourhood as one word from
// each of the four banks of one cache copy. Samples take the two copies in
// turn, so a sample can come every enabled cycle and every bank still has a
// free cycle in two for the writer. We interpolate horizontally and then
// vertically with exact products and round once, at the output. A sample that
// needs a pixel of the newest source row that is not written yet waits in the
// second stage, together with the other eye's sampler, and the stages ahead of
// it and the coordinate walk wait with it.
module gsn_rect_sampler #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter COORD_W    = 27
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             pipe_en,
    input  wire                             s_valid,
    input  wire [              COORD_W-1:0] s_u,
    input  wire [              COORD_W-1:0] s_v,
    input  wire                             s_clamp,
    input  wire [             `GSN_ROW_W:0] s_floor,
    input  wire [                      5:0] s_slot_base,
    input  wire [           `GSN_ROW_W-1:0] s_row,
    input  wire [           `GSN_COL_W-1:0] s_col,
    input  wire                             s_tag,
    input  wire                             s_last,
    input  wire [                      5:0] wr_slot,
    input  wire [           `GSN_COL_W-1:0] wr_count,
    input  wire                             peer_stall,
    output wire                             stall,
    output wire                             walk_en,
    output wire [                      7:0] rd_en,
    output wire [4*$clog2(8*IMG_WIDTH)-1:0] rd_addr,
    input  wire [       16*`GSN_LUMA_W-1:0] rd_data,
    output wire                             rd_last,
    output wire                             m_valid,
    output wire [          `GSN_LUMA_W-1:0] m_luma,
    output wire                             m_clamp,
    output wire [           `GSN_ROW_W-1:0] m_row,
    output wire [           `GSN_COL_W-1:0] m_col,
    output wire                             m_tag
);

  localparam FRAC_W = 14;
  localparam POS_W = COORD_W - 1;
  localparam INT_W = POS_W - FRAC_W;
  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam LUMA_W = `GSN_LUMA_W;
  localparam WORD_W = 2 * LUMA_W;
  localparam QUARTER_W = IMG_WIDTH / 4;
  localparam BANK_DEPTH = 32 * QUARTER_W;
  localparam ADDR_W = $clog2(BANK_DEPTH);
  localparam U_INT_W = $clog2(IMG_WIDTH);
  localparam V_INT_W = ($clog2(IMG_HEIGHT) > 6) ? $clog2(IMG_HEIGHT) : 6;
  localparam U_POS_W = U_INT_W + FRAC_W;
  localparam V_POS_W = V_INT_W + FRAC_W;
  localparam WORD_INDEX_W = U_INT_W - 2;
  localparam HALF_W = FRAC_W / 2;
  localparam DIFF_W = LUMA_W + 1;
  localparam PART_W = DIFF_W + HALF_W + 1;
  localparam LINE_W = LUMA_W + FRAC_W + 2;
  localparam SUM_W = LINE_W + FRAC_W + 1;

  localparam [INT_W-1:0] LAST_COL = IMG_WIDTH[INT_W-1:0] - 1'b1;
  localparam [INT_W-1:0] LAST_V = IMG_HEIGHT[INT_W-1:0] - 1'b1;
  localparam [POS_W-1:0] U_LIMIT = {LAST_COL, {FRAC_W{1'b0}}};
  localparam [POS_W-1:0] V_LIMIT = {LAST_V, {FRAC_W{1'b0}}};
  localparam [ROW_W:0] LAST_ROW = IMG_HEIGHT[ROW_W:0] - 1'b1;
  localparam [ADDR_W-1:0] ROW_STEP = QUARTER_W[ADDR_W-1:0];
  localparam [LINE_W-1:0] ROUND_HALF = 1 << (FRAC_W - 1);

  genvar bank;

  // Image limits
  wire u_below = s_u[COORD_W-1];
  wire v_below = s_v[COORD_W-1];
  wire u_above = !u_below && (s_u[POS_W-1:0] > U_LIMIT);
  wire v_above = !v_below && (s_v[POS_W-1:0] > V_LIMIT);

  reg a_valid_reg;
  reg [U_POS_W-1:0] a_u_reg;
  reg [V_POS_W-1:0] a_v_reg;
  reg a_clamp_reg;
  reg [ROW_W:0] a_floor_reg;
  reg [5:0] a_slot_reg;
  reg [ROW_W-1:0] a_row_reg;
  reg [COL_W-1:0] a_col_reg;
  reg a_tag_reg;
  reg a_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else if (walk_en) begin
      a_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (walk_en) begin
      a_u_reg <= u_below ? {U_POS_W{1'b0}} : (u_above ? U_LIMIT[U_POS_W-1:0] : s_u[U_POS_W-1:0]);
      a_v_reg <= v_below ? {V_POS_W{1'b0}} : (v_above ? V_LIMIT[V_POS_W-1:0] : s_v[V_POS_W-1:0]);
      a_clamp_reg <= s_clamp | u_below | u_above | v_below | v_above;
      a_floor_reg <= s_floor;
      a_slot_reg <= s_slot_base;
      a_row_reg <= s_row;
      a_col_reg <= s_col;
      a_tag_reg <= s_tag;
      a_last_reg <= s_last;
    end
  end

  // Cache span limit
  // A floor past the last row flags every sample of the row. We then sample
  // the last row rather than a row that the image does not have.
  wire [V_INT_W-1:0] a_v_row = a_v_reg[V_POS_W-1:FRAC_W];
  wire span_below = {{(ROW_W + 1 - V_INT_W) {1'b0}}, a_v_row} < a_floor_reg;
  wire [5:0] span_slot = (a_floor_reg > LAST_ROW) ? LAST_ROW[5:0] : a_floor_reg[5:0];

  reg b_valid_reg;
  reg [U_INT_W-1:0] b_u0_reg;
  reg [FRAC_W-1:0] b_fu_reg;
  reg [5:0] b_v0_reg;
  reg [FRAC_W-1:0] b_fv_reg;
  reg b_clamp_reg;
  reg [5:0] b_slot_reg;
  reg [ROW_W-1:0] b_row_reg;
  reg [COL_W-1:0] b_col_reg;
  reg b_tag_reg;
  reg b_last_reg;

  // Pixels the sample needs from the newest source row
  // The column to wait for and the cache slots of both rows are found here,
  // so that the wait below is a compare of registers. A word holds columns c
  // and c + 2 and is written once the one with bit 1 set is in, so a sample
  // reading u0 and u0 + 1 waits for the larger of u0 | 2 and (u0 + 1) | 2.
  // That is u0 | 2 when u0 = 1 mod 4, so we step right only otherwise.
  wire a_fu_zero = (a_u_reg[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire a_fv_zero = span_below | (a_v_reg[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire [5:0] a_top_slot = a_slot_reg + (span_below ? span_slot : a_v_row[5:0]);
  wire a_step_right = !a_fu_zero & (a_u_reg[FRAC_W+1:FRAC_W] != 2'b01);
  wire [U_INT_W-1:0] a_word_col = a_u_reg[U_POS_W-1:FRAC_W] + {{(U_INT_W - 1) {1'b0}}, a_step_right};
  wire [U_INT_W-1:0] a_need_col = a_word_col | {{(U_INT_W - 2) {1'b0}}, 2'b10};

  reg [5:0] b_top_slot_reg;
  reg [5:0] b_bottom_slot_reg;
  reg b_two_rows_reg;
  reg [COL_W-1:0] b_need_col_reg;

  always @(posedge clk) begin
    if (walk_en) begin
      b_top_slot_reg    <= a_top_slot;
      b_bottom_slot_reg <= a_top_slot + 6'd1;
      b_two_rows_reg    <= !a_fv_zero;
      b_need_col_reg    <= {{(COL_W - U_INT_W) {1'b0}}, a_need_col};
    end
  end

  // Wait for the writer
  wire b_newest = (b_top_slot_reg == wr_slot) | (b_two_rows_reg & (b_bottom_slot_reg == wr_slot));
  assign stall = b_valid_reg & b_newest & (wr_count <= b_need_col_reg);
  wire hold = stall | peer_stall;
  assign walk_en = pipe_en & !hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (walk_en) begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (walk_en) begin
      b_u0_reg    <= a_u_reg[U_POS_W-1:FRAC_W];
      b_fu_reg    <= a_u_reg[FRAC_W-1:0];
      b_v0_reg    <= span_below ? span_slot : a_v_row[5:0];
      b_fv_reg    <= span_below ? {FRAC_W{1'b0}} : a_v_reg[FRAC_W-1:0];
      b_clamp_reg <= a_clamp_reg | span_below;
      b_slot_reg  <= a_slot_reg;
      b_row_reg   <= a_row_reg;
      b_col_reg   <= a_col_reg;
      b_tag_reg   <= a_tag_reg;
      b_last_reg  <= a_last_reg;
    end
  end

  // Bank selection
  // Bank index is {row parity, column parity}. Row parity is taken from the
  // cache slot, which counts source rows across frames.
  wire [5:0] b_slot0 = b_slot_reg + b_v0_reg;
  wire [4:0] b_pair1 = b_slot0[5:1] + {4'b0000, b_slot0[0]};
  wire [U_INT_W-2:0] b_u1_pair = b_u0_reg[U_INT_W-1:1] + {{(U_INT_W - 2) {1'b0}}, b_u0_reg[0]};
  wire b_fu_zero = (b_fu_reg == {FRAC_W{1'b0}});
  wire b_fv_zero = (b_fv_reg == {FRAC_W{1'b0}});

  reg c_valid_reg;
  reg [4:0] c_half_reg[0:1];
  reg [WORD_INDEX_W-1:0] c_word_reg[0:1];
  reg [1:0] c_high_reg;
  reg [3:0] c_en_reg;
  reg c_row_parity_reg;
  reg c_col_parity_reg;
  reg [FRAC_W-1:0] c_fu_reg;
  reg [FRAC_W-1:0] c_fv_reg;
  reg c_clamp_reg;
  reg [ROW_W-1:0] c_row_reg;
  reg [COL_W-1:0] c_col_reg;
  reg c_tag_reg;
  reg c_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      c_valid_reg <= b_valid_reg & !hold;
    end
  end

  // A term of zero weight reads nothing. This keeps the column past the
  // right edge and the row past the bottom out of the banks.
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_pick
      localparam [0:0] SIDE = bank;
      wire next_row = (b_slot0[0] != SIDE);
      wire next_col = (b_u0_reg[0] != SIDE);

      always @(posedge clk) begin
        if (pipe_en) begin
          c_half_reg[bank] <= next_row ? b_pair1 : b_slot0[5:1];
          c_word_reg[bank] <= next_col ? b_u1_pair[U_INT_W-2:1] : b_u0_reg[U_INT_W-1:2];
          c_high_reg[bank] <= next_col ? b_u1_pair[0] : b_u0_reg[1];
          c_en_reg[2*bank]   <= b_valid_reg & (!next_row | !b_fv_zero)
                              & (b_u0_reg[0] == 1'b0 | !b_fu_zero);
          c_en_reg[2*bank+1] <= b_valid_reg & (!next_row | !b_fv_zero)
                              & (b_u0_reg[0] == 1'b1 | !b_fu_zero);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pipe_en) begin
      c_row_parity_reg <= b_slot0[0];
      c_col_parity_reg <= b_u0_reg[0];
      c_fu_reg         <= b_fu_reg;
      c_fv_reg         <= b_fv_reg;
      c_clamp_reg      <= b_clamp_reg;
      c_row_reg        <= b_row_reg;
      c_col_reg        <= b_col_reg;
      c_tag_reg        <= b_tag_reg;
      c_last_reg       <= b_last_reg;
    end
  end

  // Row base in the bank
  reg d_valid_reg;
  reg [ADDR_W-1:0] d_base_reg[0:1];
  reg [WORD_INDEX_W-1:0] d_word_reg[0:1];
  reg [1:0] d_high_reg;
  reg [3:0] d_en_reg;
  reg d_row_parity_reg;
  reg d_col_parity_reg;
  reg [FRAC_W-1:0] d_fu_reg;
  reg [FRAC_W-1:0] d_fv_reg;
  reg d_clamp_reg;
  reg [ROW_W-1:0] d_row_reg;
  reg [COL_W-1:0] d_col_reg;
  reg d_tag_reg;
  reg d_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      d_base_reg[0]    <= c_half_reg[0] * ROW_STEP;
      d_base_reg[1]    <= c_half_reg[1] * ROW_STEP;
      d_word_reg[0]    <= c_word_reg[0];
      d_word_reg[1]    <= c_word_reg[1];
      d_high_reg       <= c_high_reg;
      d_en_reg         <= c_en_reg;
      d_row_parity_reg <= c_row_parity_reg;
      d_col_parity_reg <= c_col_parity_reg;
      d_fu_reg         <= c_fu_reg;
      d_fv_reg         <= c_fv_reg;
      d_clamp_reg      <= c_clamp_reg;
      d_row_reg        <= c_row_reg;
      d_col_reg        <= c_col_reg;
      d_tag_reg        <= c_tag_reg;
      d_last_reg       <= c_last_reg;
    end
  end

  // Bank addresses and cache copy
  reg e_valid_reg;
  reg e_copy_reg;
  reg [ADDR_W-1:0] e_addr_reg[0:3];
  reg [1:0] e_high_reg;
  reg [3:0] e_en_reg;
  reg e_row_parity_reg;
  reg e_col_parity_reg;
  reg [FRAC_W-1:0] e_fu_reg;
  reg [FRAC_W-1:0] e_fv_reg;
  reg e_clamp_reg;
  reg [ROW_W-1:0] e_row_reg;
  reg [COL_W-1:0] e_col_reg;
  reg e_tag_reg;
  reg e_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
      e_copy_reg  <= 1'b0;
    end else if (pipe_en) begin
      e_valid_reg <= d_valid_reg;
      if (e_valid_reg) begin
        e_copy_reg <= !e_copy_reg;
      end
    end
  end

  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_addr
      always @(posedge clk) begin
        if (pipe_en) begin
          e_addr_reg[bank] <= d_base_reg[bank/2]
                            + {{(ADDR_W - WORD_INDEX_W) {1'b0}}, d_word_reg[bank%2]};
        end
      end

      assign rd_en[bank] = pipe_en & e_valid_reg & e_en_reg[bank] & !e_copy_reg;
      assign rd_en[bank+4] = pipe_en & e_valid_reg & e_en_reg[bank] & e_copy_reg;
      assign rd_addr[bank*ADDR_W+:ADDR_W] = e_addr_reg[bank];
    end
  endgenerate

  always @(posedge clk) begin
    if (pipe_en) begin
      e_high_reg       <= d_high_reg;
      e_en_reg         <= d_en_reg;
      e_row_parity_reg <= d_row_parity_reg;
      e_col_parity_reg <= d_col_parity_reg;
      e_fu_reg         <= d_fu_reg;
      e_fv_reg         <= d_fv_reg;
      e_clamp_reg      <= d_clamp_reg;
      e_row_reg        <= d_row_reg;
      e_col_reg        <= d_col_reg;
      e_tag_reg        <= d_tag_reg;
      e_last_reg       <= d_last_reg;
    end
  end

  assign rd_last = pipe_en & e_valid_reg & e_last_reg;

  // Bank read in flight
  reg f_valid_reg;
  reg f_copy_reg;
  reg [1:0] f_high_reg;
  reg [3:0] f_en_reg;
  reg f_row_parity_reg;
  reg f_col_parity_reg;
  reg [FRAC_W-1:0] f_fu_reg;
  reg [FRAC_W-1:0] f_fv_reg;
  reg f_clamp_reg;
  reg [ROW_W-1:0] f_row_reg;
  reg [COL_W-1:0] f_col_reg;
  reg f_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      f_valid_reg <= e_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      f_copy_reg       <= e_copy_reg;
      f_high_reg       <= e_high_reg;
      f_en_reg         <= e_en_reg;
      f_row_parity_reg <= e_row_parity_reg;
      f_col_parity_reg <= e_col_parity_reg;
      f_fu_reg         <= e_fu_reg;
      f_fv_reg         <= e_fv_reg;
      f_clamp_reg      <= e_clamp_reg;
      f_row_reg        <= e_row_reg;
      f_col_reg        <= e_col_reg;
      f_tag_reg        <= e_tag_reg;
    end
  end

  // Read data capture
  // A copy holds its read data until its next read, which comes two enabled
  // cycles later at the earliest, so frozen cycles lose nothing.
  reg g_valid_reg;
  reg [WORD_W-1:0] g_data_reg[0:3];
  reg [1:0] g_high_reg;
  reg [3:0] g_en_reg;
  reg g_row_parity_reg;
  reg g_col_parity_reg;
  reg [FRAC_W-1:0] g_fu_reg;
  reg [FRAC_W-1:0] g_fv_reg;
  reg g_clamp_reg;
  reg [ROW_W-1:0] g_row_reg;
  reg [COL_W-1:0] g_col_reg;
  reg g_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      g_valid_reg <= f_valid_reg;
    end
  end

  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_capture
      always @(posedge clk) begin
        if (pipe_en) begin
          g_data_reg[bank] <= f_copy_reg ? rd_data[(bank+4)*WORD_W+:WORD_W]
                                         : rd_data[bank*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pipe_en) begin
      g_high_reg       <= f_high_reg;
      g_en_reg         <= f_en_reg;
      g_row_parity_reg <= f_row_parity_reg;
      g_col_parity_reg <= f_col_parity_reg;
      g_fu_reg         <= f_fu_reg;
      g_fv_reg         <= f_fv_reg;
      g_clamp_reg      <= f_clamp_reg;
      g_row_reg        <= f_row_reg;
      g_col_reg        <= f_col_reg;
      g_tag_reg        <= f_tag_reg;
    end
  end

  // Neighbourhood from the banks
  wire [LUMA_W-1:0] g_pixel[0:3];

  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_unpack
      wire [WORD_W-1:0] word = g_data_reg[bank];
      wire [LUMA_W-1:0] pixel = g_high_reg[bank%2] ? word[WORD_W-1:LUMA_W] : word[LUMA_W-1:0];
      assign g_pixel[bank] = g_en_reg[bank] ? pixel : {LUMA_W{1'b0}};
    end
  endgenerate

  wire [1:0] g_top_left = {g_row_parity_reg, g_col_parity_reg};
  wire [LUMA_W-1:0] g_p00 = g_pixel[g_top_left];
  wire [LUMA_W-1:0] g_p10 = g_pixel[g_top_left^2'b01];
  wire [LUMA_W-1:0] g_p01 = g_pixel[g_top_left^2'b10];
  wire [LUMA_W-1:0] g_p11 = g_pixel[g_top_left^2'b11];

  reg h_valid_reg;
  reg [LUMA_W-1:0] h_p00_reg;
  reg [LUMA_W-1:0] h_p01_reg;
  reg signed [DIFF_W-1:0] h_top_diff_reg;
  reg signed [DIFF_W-1:0] h_bottom_diff_reg;
  reg [FRAC_W-1:0] h_fu_reg;
  reg [FRAC_W-1:0] h_fv_reg;
  reg h_clamp_reg;
  reg [ROW_W-1:0] h_row_reg;
  reg [COL_W-1:0] h_col_reg;
  reg h_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      h_valid_reg <= g_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      h_p00_reg         <= g_p00;
      h_p01_reg         <= g_p01;
      h_top_diff_reg    <= $signed({1'b0, g_p10}) - $signed({1'b0, g_p00});
      h_bottom_diff_reg <= $signed({1'b0, g_p11}) - $signed({1'b0, g_p01});
      h_fu_reg          <= g_fu_reg;
      h_fv_reg          <= g_fv_reg;
      h_clamp_reg       <= g_clamp_reg;
      h_row_reg         <= g_row_reg;
      h_col_reg         <= g_col_reg;
      h_tag_reg         <= g_tag_reg;
    end
  end

  // Horizontal products
  // Each fraction is split into two 7-bit halves so that a stage holds one
  // small multiplier. The halves are added back in the next stage.
  wire signed [HALF_W:0] h_fu_low = $signed({1'b0, h_fu_reg[HALF_W-1:0]});
  wire signed [HALF_W:0] h_fu_high = $signed({1'b0, h_fu_reg[FRAC_W-1:HALF_W]});

  reg i_valid_reg;
  reg [LUMA_W-1:0] i_p00_reg;
  reg [LUMA_W-1:0] i_p01_reg;
  reg signed [PART_W-1:0] i_top_low_reg;
  reg signed [PART_W-1:0] i_top_high_reg;
  reg signed [PART_W-1:0] i_bottom_low_reg;
  reg signed [PART_W-1:0] i_bottom_high_reg;
  reg [FRAC_W-1:0] i_fv_reg;
  reg i_clamp_reg;
  reg [ROW_W-1:0] i_row_reg;
  reg [COL_W-1:0] i_col_reg;
  reg i_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      i_valid_reg <= h_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      i_p00_reg         <= h_p00_reg;
      i_p01_reg         <= h_p01_reg;
      i_top_low_reg     <= h_fu_low * h_top_diff_reg;
      i_top_high_reg    <= h_fu_high * h_top_diff_reg;
      i_bottom_low_reg  <= h_fu_low * h_bottom_diff_reg;
      i_bottom_high_reg <= h_fu_high * h_bottom_diff_reg;
      i_fv_reg          <= h_fv_reg;
      i_clamp_reg       <= h_clamp_reg;
      i_row_reg         <= h_row_reg;
      i_col_reg         <= h_col_reg;
      i_tag_reg         <= h_tag_reg;
    end
  end

  // Row lines, p0 * 16384 + fu * (p1 - p0)
  localparam PART_PAD = LINE_W - PART_W;
  localparam HIGH_PAD = LINE_W - PART_W - HALF_W;

  wire signed [LINE_W-1:0] i_top_base = $signed({2'b00, i_p00_reg, {FRAC_W{1'b0}}});
  wire signed [LINE_W-1:0] i_top_low = $signed(
      {{PART_PAD{i_top_low_reg[PART_W-1]}}, i_top_low_reg}
  );
  wire signed [LINE_W-1:0] i_top_high = $signed(
      {{HIGH_PAD{i_top_high_reg[PART_W-1]}}, i_top_high_reg, {HALF_W{1'b0}}}
  );
  wire signed [LINE_W-1:0] i_top_line = i_top_base + i_top_low + i_top_high;

  wire signed [LINE_W-1:0] i_bottom_base = $signed({2'b00, i_p01_reg, {FRAC_W{1'b0}}});
  wire signed [LINE_W-1:0] i_bottom_low = $signed(
      {{PART_PAD{i_bottom_low_reg[PART_W-1]}}, i_bottom_low_reg}
  );
  wire signed [LINE_W-1:0] i_bottom_high = $signed(
      {{HIGH_PAD{i_bottom_high_reg[PART_W-1]}}, i_bottom_high_reg, {HALF_W{1'b0}}}
  );
  wire signed [LINE_W-1:0] i_bottom_line = i_bottom_base + i_bottom_low + i_bottom_high;

  reg j_valid_reg;
  reg signed [LINE_W-1:0] j_top_reg;
  reg signed [LINE_W-1:0] j_bottom_reg;
  reg [FRAC_W-1:0] j_fv_reg;
  reg j_clamp_reg;
  reg [ROW_W-1:0] j_row_reg;
  reg [COL_W-1:0] j_col_reg;
  reg j_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      j_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      j_valid_reg <= i_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      j_top_reg    <= i_top_line;
      j_bottom_reg <= i_bottom_line;
      j_fv_reg     <= i_fv_reg;
      j_clamp_reg  <= i_clamp_reg;
      j_row_reg    <= i_row_reg;
      j_col_reg    <= i_col_reg;
      j_tag_reg    <= i_tag_reg;
    end
  end

  // Line difference
  // The rounding constant 2^27 of the final sum is folded in here as 2^13
  // on the top line, which the next stages scale by 16384.
  reg k_valid_reg;
  reg signed [LINE_W-1:0] k_top_reg;
  reg signed [LINE_W-1:0] k_diff_reg;
  reg [FRAC_W-1:0] k_fv_reg;
  reg k_clamp_reg;
  reg [ROW_W-1:0] k_row_reg;
  reg [COL_W-1:0] k_col_reg;
  reg k_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      k_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      k_valid_reg <= j_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      k_top_reg   <= j_top_reg + $signed(ROUND_HALF);
      k_diff_reg  <= j_bottom_reg - j_top_reg;
      k_fv_reg    <= j_fv_reg;
      k_clamp_reg <= j_clamp_reg;
      k_row_reg   <= j_row_reg;
      k_col_reg   <= j_col_reg;
      k_tag_reg   <= j_tag_reg;
    end
  end

  // Vertical products
  // The difference is split at bit 14 as well as the fraction, so a stage
  // holds four 7 by 14 bit products instead of two 7 by 28 bit ones. The sum
  // stage takes the four terms at their weights, which keeps the result exact.
  localparam DIFF_HIGH_W = LINE_W - FRAC_W;
  localparam PRODUCT_W = HALF_W + FRAC_W + 1;

  wire signed [HALF_W:0] k_fv_low = $signed({1'b0, k_fv_reg[HALF_W-1:0]});
  wire signed [HALF_W:0] k_fv_high = $signed({1'b0, k_fv_reg[FRAC_W-1:HALF_W]});
  wire signed [FRAC_W:0] k_diff_low = $signed({1'b0, k_diff_reg[FRAC_W-1:0]});
  wire signed [DIFF_HIGH_W-1:0] k_diff_high = $signed(k_diff_reg[LINE_W-1:FRAC_W]);

  reg l_valid_reg;
  reg signed [LINE_W-1:0] l_top_reg;
  reg signed [PRODUCT_W-1:0] l_low_low_reg;
  reg signed [PRODUCT_W-1:0] l_low_high_reg;
  reg signed [PRODUCT_W-1:0] l_high_low_reg;
  reg signed [PRODUCT_W-1:0] l_high_high_reg;
  reg l_clamp_reg;
  reg [ROW_W-1:0] l_row_reg;
  reg [COL_W-1:0] l_col_reg;
  reg l_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      l_valid_reg <= k_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      l_top_reg       <= k_top_reg;
      l_low_low_reg   <= k_fv_low * k_diff_low;
      l_low_high_reg  <= k_fv_low * k_diff_high;
      l_high_low_reg  <= k_fv_high * k_diff_low;
      l_high_high_reg <= k_fv_high * k_diff_high;
      l_clamp_reg     <= k_clamp_reg;
      l_row_reg       <= k_row_reg;
      l_col_reg       <= k_col_reg;
      l_tag_reg       <= k_tag_reg;
    end
  end

  // Sum and rounding
  localparam TOP_PAD = SUM_W - LINE_W - FRAC_W;
  localparam TERM_PAD = SUM_W - PRODUCT_W;

  wire signed [SUM_W-1:0] l_top = $signed(
      {{TOP_PAD{l_top_reg[LINE_W-1]}}, l_top_reg, {FRAC_W{1'b0}}}
  );
  wire signed [SUM_W-1:0] l_low_low = $signed(
      {{TERM_PAD{l_low_low_reg[PRODUCT_W-1]}}, l_low_low_reg}
  );
  wire signed [SUM_W-1:0] l_high_low = $signed(
      {{TERM_PAD{l_high_low_reg[PRODUCT_W-1]}}, l_high_low_reg}
  ) <<< HALF_W;
  wire signed [SUM_W-1:0] l_low_high = $signed(
      {{TERM_PAD{l_low_high_reg[PRODUCT_W-1]}}, l_low_high_reg}
  ) <<< FRAC_W;
  wire signed [SUM_W-1:0] l_high_high = $signed(
      {{TERM_PAD{l_high_high_reg[PRODUCT_W-1]}}, l_high_high_reg}
  ) <<< (FRAC_W + HALF_W);

  // The rounded luma is bits 39:28 of the sum, and the sum of a sample is
  // never negative, so the other bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] l_sum = l_top + l_low_low + l_high_low + l_low_high + l_high_high;
  /* verilator lint_on UNUSEDSIGNAL */

  reg m_valid_reg;
  reg [LUMA_W-1:0] m_luma_reg;
  reg m_clamp_reg;
  reg [ROW_W-1:0] m_row_reg;
  reg [COL_W-1:0] m_col_reg;
  reg m_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      m_valid_reg <= l_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      m_luma_reg  <= l_sum[2*FRAC_W+:LUMA_W];
      m_clamp_reg <= l_clamp_reg;
      m_row_reg   <= l_row_reg;
      m_col_reg   <= l_col_reg;
      m_tag_reg   <= l_tag_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_luma  = m_luma_reg;
  assign m_clamp = m_clamp_reg;
  assign m_row   = m_row_reg;
  assign m_col   = m_col_reg;
  assign m_tag   = m_tag_reg;

endmodule
