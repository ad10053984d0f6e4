// Hamming costs of every candidate, half the candidates per cycle of a slot
`include "gsn_defs.vh"

// Each row stream keeps the right signatures of its last D pixels, newest
// first, and shifts them in its own strobe cycles. The D/2 lanes compare the
// left signature with entries 0 to D/2-1 in the cycle after the strobe and with
// D/2 to D-1 in the cycle after that, and three more stages finish the
// popcount, so the costs leave four enabled cycles after the input strobe.
// Entries from before the row start or from right columns left of 0 are
// invalid and leave as cost 62. With TEMPORAL_EN, the previous-map word that
// gsn_cost_prefetch holds for the pixel picks one candidate, and the last
// stage lowers that lane by the bonus.
module gsn_cost #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // The cost unit reads the temporal fields and the search offset
    input  wire [            `GSN_CFG_W-1:0] cfg_bank0,
    input  wire [            `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                              s_strobe,
    input  wire                              s_slot_b,
    input  wire                              s_valid,
    input  wire [            `GSN_ROW_W-1:0] s_row,
    input  wire [            `GSN_COL_W-1:0] s_col,
    input  wire                              s_tag,
    input  wire                              s_first,
    input  wire                              s_last,
    input  wire                              s_last_row,
    input  wire [          `GSN_LUMA8_W-1:0] s_luma8,
    input  wire                              s_clamp,
    input  wire [            `GSN_SIG_W-1:0] s_left_sig,
    input  wire [            `GSN_SIG_W-1:0] s_right_sig,
    input  wire                              s_right_valid,
    input  wire [           `GSN_EDGE_W-1:0] s_edge,
    input  wire                              frame_accept,
    input  wire                              accept_tag,
    input  wire                              frame_cancel,
    input  wire                              cancel_tag,
    input  wire                              prev_req_ready,
    input  wire                              prev_beat_valid,
    input  wire [       `GSN_AXI_DATA_W-1:0] prev_beat_data,
    input  wire [         `GSN_RD_BEAT_W-1:0] prev_beat_index,
    output wire                              prev_req_valid,
    output wire [       `GSN_AXI_ADDR_W-1:0] prev_req_addr,
    output reg                               prev_underrun,
    output reg                               m_strobe,
    output reg                               m_slot_b,
    output reg                               m_valid,
    output reg  [            `GSN_ROW_W-1:0] m_row,
    output reg  [            `GSN_COL_W-1:0] m_col,
    output reg                               m_tag,
    output reg                               m_first,
    output reg                               m_last,
    output reg                               m_last_row,
    output reg  [          `GSN_LUMA8_W-1:0] m_luma8,
    output reg                               m_clamp,
    output reg  [           `GSN_EDGE_W-1:0] m_edge,
    output reg  [NUM_DISP/2*`GSN_COST_W-1:0] m_cost_data,
    output reg  [            NUM_DISP/2-1:0] m_cost_invalid
);

  localparam SIG_W = `GSN_SIG_W;
  localparam COST_W = `GSN_COST_W;
  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam LUMA8_W = `GSN_LUMA8_W;
  localparam EDGE_W = `GSN_EDGE_W;
  localparam LANES = NUM_DISP / 2;
  localparam GROUPS = 8;
  localparam GROUP_W = 8;
  localparam COUNT_W = 4;
  localparam PART_W = 6;
  localparam [COST_W-1:0] COST_MAX = `GSN_COST_MAX;

  localparam OFFSET_W = `GSN_OFFSET_W;
  localparam LANE_W = $clog2(LANES);
  localparam K_W = 14;
  localparam [K_W-1:0] K_LIMIT = NUM_DISP[K_W-1:0];
  localparam [K_W+3:0] HALF_STEP = 8;

  // Previous-map client
  wire take = pipe_en && s_strobe && s_valid;
  wire take_hit;
  wire take_miss;
  wire [`GSN_AXI_DATA_W-1:0] take_beat;

  gsn_cost_prefetch #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_prefetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (frame_cancel),
      .cancel_tag     (cancel_tag),
      .prev_req_valid (prev_req_valid),
      .prev_req_ready (prev_req_ready),
      .prev_req_addr  (prev_req_addr),
      .prev_beat_valid(prev_beat_valid),
      .prev_beat_data (prev_beat_data),
      .prev_beat_index(prev_beat_index),
      .take           (take),
      .take_slot_b    (s_slot_b),
      .take_tag       (s_tag),
      .take_col       (s_col[3:0]),
      .take_last      (s_last),
      .take_hit       (take_hit),
      .take_miss      (take_miss),
      .take_beat      (take_beat)
  );

  // Right windows
  reg [SIG_W-1:0] window_a[0:NUM_DISP-1];
  reg [SIG_W-1:0] window_b[0:NUM_DISP-1];
  reg [NUM_DISP-1:0] window_a_valid;
  reg [NUM_DISP-1:0] window_b_valid;
  integer entry;

  wire shift_a = pipe_en && s_strobe && s_valid && !s_slot_b;
  wire shift_b = pipe_en && s_strobe && s_valid && s_slot_b;
  wire [NUM_DISP-2:0] kept_a = s_first ? {(NUM_DISP - 1) {1'b0}} : window_a_valid[NUM_DISP-2:0];
  wire [NUM_DISP-2:0] kept_b = s_first ? {(NUM_DISP - 1) {1'b0}} : window_b_valid[NUM_DISP-2:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      window_a_valid <= {NUM_DISP{1'b0}};
      window_b_valid <= {NUM_DISP{1'b0}};
    end else begin
      if (shift_a) begin
        window_a_valid <= {kept_a, s_right_valid};
      end
      if (shift_b) begin
        window_b_valid <= {kept_b, s_right_valid};
      end
    end
  end

  always @(posedge clk) begin
    if (shift_a) begin
      window_a[0] <= s_right_sig;
      for (entry = 1; entry < NUM_DISP; entry = entry + 1) begin
        window_a[entry] <= window_a[entry-1];
      end
    end
    if (shift_b) begin
      window_b[0] <= s_right_sig;
      for (entry = 1; entry < NUM_DISP; entry = entry + 1) begin
        window_b[entry] <= window_b[entry-1];
      end
    end
  end

  // Input stage
  reg               in_strobe_reg;
  reg               in_slot_b_reg;
  reg               in_valid_reg;
  reg               in_first_reg;
  reg               in_last_reg;
  reg               in_last_row_reg;
  reg [  ROW_W-1:0] in_row_reg;
  reg [  COL_W-1:0] in_col_reg;
  reg               in_tag_reg;
  reg [LUMA8_W-1:0] in_luma8_reg;
  reg               in_clamp_reg;
  reg [ EDGE_W-1:0] in_edge_reg;
  reg [  SIG_W-1:0] in_left_reg;
  reg               in_prev_hit_reg;
  reg               in_underrun_reg;
  reg [        1:0] in_word_reg;

  // The strobe stages leave reset with the bubbles that the census strobe
  // pattern after reset implies, so the output cadence has no gap.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_strobe_reg   <= 1'b1;
      in_slot_b_reg   <= 1'b1;
      in_valid_reg    <= 1'b0;
      in_first_reg    <= 1'b0;
      in_last_reg     <= 1'b0;
      in_last_row_reg <= 1'b0;
      in_prev_hit_reg <= 1'b0;
      in_underrun_reg <= 1'b0;
    end else if (pipe_en) begin
      if (s_strobe) begin
        in_prev_hit_reg <= take_hit;
        in_underrun_reg <= take_miss;
      end
      in_strobe_reg   <= s_strobe;
      in_slot_b_reg   <= s_slot_b;
      in_valid_reg    <= s_valid;
      in_first_reg    <= s_first;
      in_last_reg     <= s_last;
      in_last_row_reg <= s_last_row;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      in_row_reg   <= s_row;
      in_col_reg   <= s_col;
      in_tag_reg   <= s_tag;
      in_luma8_reg <= s_luma8;
      in_clamp_reg <= s_clamp;
      in_edge_reg  <= s_edge;
      in_left_reg  <= s_left_sig;
      if (s_strobe) in_word_reg <= s_col[1:0];
    end
  end

  // Sideband stages
  reg               a_strobe_reg;
  reg               a_slot_b_reg;
  reg               a_valid_reg;
  reg               a_first_reg;
  reg               a_last_reg;
  reg               a_last_row_reg;
  reg [  ROW_W-1:0] a_row_reg;
  reg [  COL_W-1:0] a_col_reg;
  reg               a_tag_reg;
  reg [LUMA8_W-1:0] a_luma8_reg;
  reg               a_clamp_reg;
  reg [ EDGE_W-1:0] a_edge_reg;
  reg               b_strobe_reg;
  reg               b_slot_b_reg;
  reg               b_valid_reg;
  reg               b_first_reg;
  reg               b_last_reg;
  reg               b_last_row_reg;
  reg [  ROW_W-1:0] b_row_reg;
  reg [  COL_W-1:0] b_col_reg;
  reg               b_tag_reg;
  reg [LUMA8_W-1:0] b_luma8_reg;
  reg               b_clamp_reg;
  reg [ EDGE_W-1:0] b_edge_reg;

  // Temporal bonus
  // The candidate is ((disp + 8) >> 4) - offset, found as disp + 8 - 16 * offset
  // shifted right by 4, which is exact because 16 * offset has no low bits.
  wire [`GSN_CFG_W-1:0] s_bank = s_tag ? cfg_bank1 : cfg_bank0;
  wire [OFFSET_W-1:0] s_offset = s_bank[`GSN_CFG_OFFSET];
  reg [K_W+3:0] in_scale_reg;
  reg [OFFSET_W:0] in_reach_reg;

  always @(posedge clk) begin
    if (pipe_en && s_strobe) begin
      in_scale_reg <= HALF_STEP - {{(K_W - OFFSET_W) {1'b0}}, s_offset, 4'b0000};
      in_reach_reg <= {1'b0, s_col} - {1'b0, s_offset};
    end
  end

  wire [`GSN_CFG_W-1:0] in_bank = in_tag_reg ? cfg_bank1 : cfg_bank0;
  wire [`GSN_DISP_W-1:0] prev_disp = take_beat[in_word_reg*`GSN_WORD_W+:`GSN_DISP_W];
  wire [LUMA8_W-1:0] prev_luma8 = take_beat[in_word_reg*`GSN_WORD_W+`GSN_WORD_W-LUMA8_W+:LUMA8_W];
  wire [LUMA8_W:0] luma_step = {1'b0, prev_luma8} - {1'b0, in_luma8_reg};
  wire [LUMA8_W-1:0] luma_change = luma_step[LUMA8_W] ? -luma_step[LUMA8_W-1:0]
      : luma_step[LUMA8_W-1:0];
  wire luma_near = luma_change <= in_bank[`GSN_CFG_TEMPORAL_LUMA_THR];
  /* verilator lint_off UNUSEDSIGNAL */
  // The shift drops the four low bits
  wire [K_W+3:0] k_scaled = {{(K_W + 4 - `GSN_DISP_W) {1'b0}}, prev_disp} + in_scale_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                a_bonus_reg;
  reg [     K_W-1:0] a_k_reg;
  reg [  OFFSET_W:0] a_reach_reg;
  reg [COST_W-1:0] a_amount_reg;
  reg                a_underrun_reg;
  reg [COST_W-1:0] b_amount_reg;
  reg                b_underrun_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_bonus_reg    <= 1'b0;
      a_underrun_reg <= 1'b0;
      b_underrun_reg <= 1'b0;
      prev_underrun  <= 1'b0;
    end else begin
      if (pipe_en) begin
        a_bonus_reg    <= in_prev_hit_reg && prev_disp != `GSN_DISP_INVALID && luma_near;
        a_underrun_reg <= in_underrun_reg;
        b_underrun_reg <= a_underrun_reg;
      end
      prev_underrun <= pipe_en && b_strobe_reg && b_valid_reg && b_underrun_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      a_k_reg      <= k_scaled[K_W+3:4];
      a_reach_reg  <= in_reach_reg;
      a_amount_reg <= in_bank[`GSN_CFG_TEMPORAL_BONUS];
      b_amount_reg <= a_amount_reg;
    end
  end

  // The candidate must lie in 0 to D-1 and must not reach left of column 0.
  wire a_k_valid = !a_k_reg[K_W-1] && a_k_reg < K_LIMIT && !a_reach_reg[OFFSET_W]
      && a_k_reg <= {{(K_W - OFFSET_W - 1) {1'b0}}, a_reach_reg};
  wire a_hit = a_bonus_reg && a_k_valid && (a_k_reg[LANE_W] == !a_strobe_reg);

  // Lanes
  // The cycle after the strobe takes the low half of the window and the next
  // one the high half, which by then holds the same slot's entries because
  // the other row stream shifts only its own window.
  wire high_half = !in_strobe_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE_INDEX = lane;
      wire [SIG_W-1:0] right_a = high_half ? window_a[LANES+lane] : window_a[lane];
      wire [SIG_W-1:0] right_b = high_half ? window_b[LANES+lane] : window_b[lane];
      wire valid_a = high_half ? window_a_valid[LANES+lane] : window_a_valid[lane];
      wire valid_b = high_half ? window_b_valid[LANES+lane] : window_b_valid[lane];
      wire [SIG_W-1:0] right = in_slot_b_reg ? right_b : right_a;
      wire [GROUPS*GROUP_W-1:0] differ = {{(GROUPS * GROUP_W - SIG_W) {1'b0}}, in_left_reg ^ right};

      reg [GROUPS*COUNT_W-1:0] group_reg;
      reg valid1_reg;
      reg [2*PART_W-1:0] part_reg;
      reg valid2_reg;
      reg bonus_reg;
      reg [GROUPS*COUNT_W-1:0] group_count;
      integer group;
      integer bit_index;

      // Group counts
      always @* begin
        group_count = {GROUPS * COUNT_W{1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
          for (bit_index = 0; bit_index < GROUP_W; bit_index = bit_index + 1) begin
            group_count[group*COUNT_W+:COUNT_W] = group_count[group*COUNT_W+:COUNT_W]
                + {{(COUNT_W - 1) {1'b0}}, differ[group*GROUP_W+bit_index]};
          end
        end
      end

      always @(posedge clk) begin
        if (pipe_en) begin
          group_reg  <= group_count;
          valid1_reg <= in_slot_b_reg ? valid_b : valid_a;
        end
      end

      // Half sums
      wire [PART_W-1:0] low_part =
          {2'b00, group_reg[0*COUNT_W+:COUNT_W]} + {2'b00, group_reg[1*COUNT_W+:COUNT_W]}
          + {2'b00, group_reg[2*COUNT_W+:COUNT_W]} + {2'b00, group_reg[3*COUNT_W+:COUNT_W]};
      wire [PART_W-1:0] high_part =
          {2'b00, group_reg[4*COUNT_W+:COUNT_W]} + {2'b00, group_reg[5*COUNT_W+:COUNT_W]}
          + {2'b00, group_reg[6*COUNT_W+:COUNT_W]} + {2'b00, group_reg[7*COUNT_W+:COUNT_W]};

      always @(posedge clk) begin
        if (pipe_en) begin
          part_reg   <= {high_part, low_part};
          valid2_reg <= valid1_reg;
          bonus_reg  <= a_hit && a_k_reg[LANE_W-1:0] == LANE_INDEX;
        end
      end

      // Cost
      wire [COST_W-1:0] total = part_reg[0+:PART_W] + part_reg[PART_W+:PART_W];
      wire [COST_W:0] lowered = {1'b0, total} - {1'b0, b_amount_reg};
      wire [COST_W-1:0] cost = !bonus_reg ? total : lowered[COST_W] ? {COST_W{1'b0}}
          : lowered[COST_W-1:0];

      always @(posedge clk) begin
        if (pipe_en) begin
          m_cost_data[lane*COST_W+:COST_W] <= valid2_reg ? cost : COST_MAX;
          m_cost_invalid[lane]             <= !valid2_reg;
        end
      end
    end
  endgenerate

  // Sideband

  always @(posedge clk) begin
    if (!rst_n) begin
      a_strobe_reg   <= 1'b0;
      a_slot_b_reg   <= 1'b0;
      a_valid_reg    <= 1'b0;
      a_first_reg    <= 1'b0;
      a_last_reg     <= 1'b0;
      a_last_row_reg <= 1'b0;
      b_strobe_reg   <= 1'b1;
      b_slot_b_reg   <= 1'b0;
      b_valid_reg    <= 1'b0;
      b_first_reg    <= 1'b0;
      b_last_reg     <= 1'b0;
      b_last_row_reg <= 1'b0;
      m_strobe       <= 1'b0;
      m_slot_b       <= 1'b1;
      m_valid        <= 1'b0;
      m_first        <= 1'b0;
      m_last         <= 1'b0;
      m_last_row     <= 1'b0;
    end else if (pipe_en) begin
      a_strobe_reg   <= in_strobe_reg;
      a_slot_b_reg   <= in_slot_b_reg;
      a_valid_reg    <= in_valid_reg;
      a_first_reg    <= in_first_reg;
      a_last_reg     <= in_last_reg;
      a_last_row_reg <= in_last_row_reg;
      b_strobe_reg   <= a_strobe_reg;
      b_slot_b_reg   <= a_slot_b_reg;
      b_valid_reg    <= a_valid_reg;
      b_first_reg    <= a_first_reg;
      b_last_reg     <= a_last_reg;
      b_last_row_reg <= a_last_row_reg;
      m_strobe       <= b_strobe_reg;
      m_slot_b       <= b_slot_b_reg;
      m_valid        <= b_valid_reg;
      m_first        <= b_first_reg;
      m_last         <= b_last_reg;
      m_last_row     <= b_last_row_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      a_row_reg   <= in_row_reg;
      a_col_reg   <= in_col_reg;
      a_tag_reg   <= in_tag_reg;
      a_luma8_reg <= in_luma8_reg;
      a_clamp_reg <= in_clamp_reg;
      a_edge_reg  <= in_edge_reg;
      b_row_reg   <= a_row_reg;
      b_col_reg   <= a_col_reg;
      b_tag_reg   <= a_tag_reg;
      b_luma8_reg <= a_luma8_reg;
      b_clamp_reg <= a_clamp_reg;
      b_edge_reg  <= a_edge_reg;
      m_row       <= b_row_reg;
      m_col       <= b_col_reg;
      m_tag       <= b_tag_reg;
      m_luma8     <= b_luma8_reg;
      m_clamp     <= b_clamp_reg;
      m_edge      <= b_edge_reg;
    end
  end

endmodule
