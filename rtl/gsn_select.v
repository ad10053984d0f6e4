// Winner selection, uniqueness test, subpixel fit and right-view minima.
// A slot's sums run through a min tree of D/2 leaves in two halves, the low
// half in the first cycle of the slot and the high half in the second, and
// the root merges the two. Tree nodes carry enough edge keys that the root
// gives the winner, the second best away from it and both neighbour costs in
// one pass. The right view is a diagonal of running minima per row stream that
// closes one right column per pixel and hands over all open columns at the
// end of the row.
`include "gsn_defs.vh"

module gsn_select #(
    /* verilator lint_off UNUSEDPARAM */
    // The image size does not matter to selection, the parameters are kept so
    // that every unit takes the same set.
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    /* verilator lint_on UNUSEDPARAM */
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the selection fields of the banks are used here.
    input  wire [               `GSN_CFG_W-1:0] cfg_bank0,
    input  wire [               `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                 s_strobe,
    input  wire                                 s_slot_b,
    input  wire                                 s_valid,
    input  wire [               `GSN_ROW_W-1:0] s_row,
    input  wire [               `GSN_COL_W-1:0] s_col,
    input  wire                                 s_tag,
    input  wire                                 s_first,
    input  wire                                 s_last,
    input  wire                                 s_last_row,
    input  wire [             `GSN_LUMA8_W-1:0] s_luma8,
    input  wire                                 s_clamp,
    input  wire [      NUM_DISP*`GSN_SUM_W-1:0] s_sum,
    input  wire [                 NUM_DISP-1:0] s_invalid,
    output wire                                 m_strobe,
    output wire                                 m_slot_b,
    output wire                                 m_valid,
    output wire [               `GSN_ROW_W-1:0] m_row,
    output wire [               `GSN_COL_W-1:0] m_col,
    output wire                                 m_tag,
    output wire                                 m_first,
    output wire                                 m_last,
    output wire                                 m_last_row,
    output wire [             `GSN_LUMA8_W-1:0] m_luma8,
    output wire                                 m_clamp,
    output reg  [         $clog2(NUM_DISP)-1:0] m_best,
    output reg                                  m_best_ok,
    output reg                                  m_unique,
    output reg  [              `GSN_FRAC_W-1:0] m_frac,
    output reg  [                          7:0] m_margin,
    output wire [         $clog2(NUM_DISP)-1:0] m_rv_index,
    output wire [NUM_DISP*$clog2(NUM_DISP)-1:0] m_rv_tail
);

  localparam INDEX_W = $clog2(NUM_DISP);
  localparam SUM_W = `GSN_SUM_W;
  localparam KEY_W = SUM_W + 1;
  localparam [KEY_W-1:0] KEY_NONE = {KEY_W{1'b1}};
  localparam [SUM_W-1:0] SUM_MAX = `GSN_SUM_MAX;
  localparam HALF = NUM_DISP / 2;
  localparam LEVELS = $clog2(HALF);
  localparam LATENCY = LEVELS + 10;
  localparam SIDE_SLOTS = (LATENCY + 1) / 2;
  localparam SIDE_W = 1 + `GSN_ROW_W + `GSN_COL_W + 5 + `GSN_LUMA8_W;
  localparam NUMER_W = SUM_W + 5;
  localparam QUOT_W = 4;
  localparam PART_W = SUM_W + 2;
  localparam PRODUCT_W = SUM_W + 8;
  localparam CARRY_W = 1 + INDEX_W + 1 + 1 + 1 + 8;

  // Stage timing
  // strobe_delay_reg[i] is high in the (i+1)th enabled cycle after a slot
  // starts, which is when stage i of that slot computes.
  localparam ROOT_STAGE = LEVELS + 1;
  localparam SCORE_STAGE = LEVELS + 2;
  localparam FIT_STAGE = LEVELS + 3;
  localparam DIV_STAGE = LEVELS + 4;
  localparam OUT_STAGE = LEVELS + 8;

  genvar level;
  genvar node;
  genvar leaf;
  genvar cand;
  genvar step;

  // Strobe and sideband
  reg [LATENCY-1:0] strobe_delay_reg;
  reg [SIDE_W-1:0] side_reg[0:SIDE_SLOTS-1];
  reg [INDEX_W-1:0] side_single_reg[1:SIDE_SLOTS-1];
  reg [SIDE_SLOTS-1:0] side_valid_reg;
  wire [SIDE_W-1:0] side_in = {
    s_slot_b, s_row, s_col, s_tag, s_first, s_last, s_last_row, s_luma8, s_clamp
  };
  wire first_slot_b = side_reg[0][SIDE_W-1];
  wire first_tag = side_reg[0][SIDE_W-2-`GSN_ROW_W-`GSN_COL_W];
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_delay_reg <= {LATENCY{1'b0}};
      side_valid_reg   <= {SIDE_SLOTS{1'b0}};
    end else if (pipe_en) begin
      strobe_delay_reg <= {strobe_delay_reg[LATENCY-2:0], s_strobe};
      if (s_strobe) begin
        side_valid_reg <= {side_valid_reg[SIDE_SLOTS-2:0], s_valid};
      end
    end
  end

  assign m_strobe = strobe_delay_reg[LATENCY-1];
  assign m_valid = side_valid_reg[SIDE_SLOTS-1];
  assign {m_slot_b, m_row, m_col, m_tag, m_first, m_last, m_last_row, m_luma8, m_clamp} =
      side_reg[SIDE_SLOTS-1];
  assign m_rv_index = side_single_reg[SIDE_SLOTS-1];

  // Input capture
  reg [NUM_DISP*SUM_W-1:0] in_sum_reg;
  reg [      NUM_DISP-1:0] in_invalid_reg;

  always @(posedge clk) begin
    if (pipe_en && s_strobe) begin
      in_sum_reg     <= s_sum;
      in_invalid_reg <= s_invalid;
    end
  end

  // Right-view running minima
  // Entry k of a stream holds the minimum so far for the right column that
  // pixel x meets with candidate k. A new candidate wins only when it is
  // strictly lower, because the entry already holds the lower candidates.
  // The last entry is never compared again, so only its index is kept.
  localparam RUN_SUM_W = (NUM_DISP - 1) * SUM_W;
  localparam RUN_INDEX_W = (NUM_DISP - 1) * INDEX_W;

  reg  [       RUN_SUM_W-1:0] run_sum_reg                                                   [0:1];
  reg  [NUM_DISP*INDEX_W-1:0] run_index_reg                                                 [0:1];
  wire [       RUN_SUM_W-1:0] run_sum_next;
  wire [NUM_DISP*INDEX_W-1:0] run_index_next;
  wire [       RUN_SUM_W-1:0] run_sum_prev = run_sum_reg[first_slot_b];
  wire [     RUN_INDEX_W-1:0] run_index_prev = run_index_reg[first_slot_b][RUN_INDEX_W-1:0];
  wire                        run_update = strobe_delay_reg[0] && side_valid_reg[0];

  assign run_sum_next[SUM_W-1:0] = in_sum_reg[SUM_W-1:0];
  assign run_index_next[INDEX_W-1:0] = {INDEX_W{1'b0}};

  generate
    for (cand = 1; cand < NUM_DISP; cand = cand + 1) begin : g_run
      localparam [INDEX_W-1:0] CAND_INDEX = cand;
      wire [SUM_W-1:0] sum = in_sum_reg[cand*SUM_W+:SUM_W];
      wire take = sum < run_sum_prev[(cand-1)*SUM_W+:SUM_W];

      if (cand < NUM_DISP - 1) begin : g_sum
        assign run_sum_next[cand*SUM_W+:SUM_W] = take ? sum : run_sum_prev[(cand-1)*SUM_W+:SUM_W];
      end
      assign run_index_next[cand*INDEX_W+:INDEX_W] =
          take ? CAND_INDEX : run_index_prev[(cand-1)*INDEX_W+:INDEX_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (pipe_en && run_update) begin
      run_sum_reg[first_slot_b]   <= run_sum_next;
      run_index_reg[first_slot_b] <= run_index_next;
    end
  end

  // Tail of each stream
  // The stream's next row may start in the slot after its last pixel, so
  // the minima at the end of a row are kept apart until its tail leaves.
  reg  [NUM_DISP*INDEX_W-1:0] tail_index_reg                           [0:1];
  wire                        first_last = side_reg[0][`GSN_LUMA8_W+2];

  always @(posedge clk) begin
    if (pipe_en && run_update && first_last) begin
      tail_index_reg[first_slot_b] <= run_index_next;
    end
  end

  assign m_rv_tail = tail_index_reg[m_slot_b];

  // Sideband with the closed right column
  always @(posedge clk) begin
    if (pipe_en && s_strobe) begin
      side_reg[0] <= side_in;
      for (slot = 1; slot < SIDE_SLOTS; slot = slot + 1) begin
        side_reg[slot] <= side_reg[slot-1];
      end
      side_single_reg[1] <= run_index_reg[first_slot_b][(NUM_DISP-1)*INDEX_W+:INDEX_W];
      for (slot = 2; slot < SIDE_SLOTS; slot = slot + 1) begin
        side_single_reg[slot] <= side_single_reg[slot-1];
      end
    end
  end

  // Leaf keys, low half then high half
  wire [HALF*KEY_W-1:0] leaf_key;

  generate
    for (leaf = 0; leaf < HALF; leaf = leaf + 1) begin : g_leaf
      wire [SUM_W-1:0] sum = strobe_delay_reg[0] ?
          in_sum_reg[leaf*SUM_W+:SUM_W] : in_sum_reg[(leaf+HALF)*SUM_W+:SUM_W];
      wire invalid = strobe_delay_reg[0] ? in_invalid_reg[leaf] : in_invalid_reg[leaf+HALF];
      assign leaf_key[leaf*KEY_W+:KEY_W] = invalid ? KEY_NONE : {1'b0, sum};
    end
  endgenerate

  // Min tree
  // A node holds eight keys above its index: best, second, no_first, no_last,
  // first, last, lower and upper, in that order from the index up.
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = HALF >> level;
      localparam NODE_W = 8 * KEY_W + level;
      localparam CHILD_W = NODE_W - 1;

      reg  [NODES*NODE_W-1:0] node_reg;
      reg                     tag_reg;
      wire [NODES*NODE_W-1:0] node_next;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_pair
          wire [KEY_W-1:0] left_key = leaf_key[(2*node)*KEY_W+:KEY_W];
          wire [KEY_W-1:0] right_key = leaf_key[(2*node+1)*KEY_W+:KEY_W];
          wire take_right = right_key < left_key;

          assign node_next[node*NODE_W+:NODE_W] = {
            take_right ? KEY_NONE : right_key,
            take_right ? left_key : KEY_NONE,
            right_key,
            left_key,
            left_key,
            right_key,
            KEY_NONE,
            take_right ? right_key : left_key,
            take_right
          };
        end else begin : g_merge
          wire [CHILD_W-1:0] left = g_level[level-1].node_reg[(2*node)*CHILD_W+:CHILD_W];
          wire [CHILD_W-1:0] right = g_level[level-1].node_reg[(2*node+1)*CHILD_W+:CHILD_W];

          gsn_select_merge #(
              .INDEX_W(level - 1),
              .KEY_W  (KEY_W)
          ) u_merge (
              .left_best      (left[level-1+0*KEY_W+:KEY_W]),
              .left_index     (left[level-2:0]),
              .left_second    (left[level-1+1*KEY_W+:KEY_W]),
              .left_no_first  (left[level-1+2*KEY_W+:KEY_W]),
              .left_no_last   (left[level-1+3*KEY_W+:KEY_W]),
              .left_first     (left[level-1+4*KEY_W+:KEY_W]),
              .left_last      (left[level-1+5*KEY_W+:KEY_W]),
              .left_lower     (left[level-1+6*KEY_W+:KEY_W]),
              .left_upper     (left[level-1+7*KEY_W+:KEY_W]),
              .right_best     (right[level-1+0*KEY_W+:KEY_W]),
              .right_index    (right[level-2:0]),
              .right_second   (right[level-1+1*KEY_W+:KEY_W]),
              .right_no_first (right[level-1+2*KEY_W+:KEY_W]),
              .right_no_last  (right[level-1+3*KEY_W+:KEY_W]),
              .right_first    (right[level-1+4*KEY_W+:KEY_W]),
              .right_last     (right[level-1+5*KEY_W+:KEY_W]),
              .right_lower    (right[level-1+6*KEY_W+:KEY_W]),
              .right_upper    (right[level-1+7*KEY_W+:KEY_W]),
              .merged_best    (node_next[node*NODE_W+level+0*KEY_W+:KEY_W]),
              .merged_index   (node_next[node*NODE_W+:level]),
              .merged_second  (node_next[node*NODE_W+level+1*KEY_W+:KEY_W]),
              .merged_no_first(node_next[node*NODE_W+level+2*KEY_W+:KEY_W]),
              .merged_no_last (node_next[node*NODE_W+level+3*KEY_W+:KEY_W]),
              .merged_first   (node_next[node*NODE_W+level+4*KEY_W+:KEY_W]),
              .merged_last    (node_next[node*NODE_W+level+5*KEY_W+:KEY_W]),
              .merged_lower   (node_next[node*NODE_W+level+6*KEY_W+:KEY_W]),
              .merged_upper   (node_next[node*NODE_W+level+7*KEY_W+:KEY_W])
          );
        end
      end

      if (level == 1) begin : g_tag_first
        always @(posedge clk) begin
          if (pipe_en) begin
            tag_reg <= first_tag;
          end
        end
      end else begin : g_tag_next
        always @(posedge clk) begin
          if (pipe_en) begin
            tag_reg <= g_level[level-1].tag_reg;
          end
        end
      end

      always @(posedge clk) begin
        if (pipe_en) begin
          node_reg <= node_next;
        end
      end
    end
  endgenerate

  // Root of both halves
  localparam TOP_W = 8 * KEY_W + LEVELS;

  reg  [  TOP_W-1:0] hold_reg;
  wire [  TOP_W-1:0] top = g_level[LEVELS].node_reg;
  wire [  KEY_W-1:0] root_best;
  wire [INDEX_W-1:0] root_index;
  wire [  KEY_W-1:0] root_second;
  wire [  KEY_W-1:0] root_lower;
  wire [  KEY_W-1:0] root_upper;
  /* verilator lint_off UNUSEDSIGNAL */
  // Edge keys of the whole candidate range are not needed past the root.
  wire [  KEY_W-1:0] root_no_first;
  wire [  KEY_W-1:0] root_no_last;
  wire [  KEY_W-1:0] root_first;
  wire [  KEY_W-1:0] root_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (pipe_en && strobe_delay_reg[LEVELS]) begin
      hold_reg <= top;
    end
  end

  gsn_select_merge #(
      .INDEX_W(LEVELS),
      .KEY_W  (KEY_W)
  ) u_root (
      .left_best      (hold_reg[LEVELS+0*KEY_W+:KEY_W]),
      .left_index     (hold_reg[LEVELS-1:0]),
      .left_second    (hold_reg[LEVELS+1*KEY_W+:KEY_W]),
      .left_no_first  (hold_reg[LEVELS+2*KEY_W+:KEY_W]),
      .left_no_last   (hold_reg[LEVELS+3*KEY_W+:KEY_W]),
      .left_first     (hold_reg[LEVELS+4*KEY_W+:KEY_W]),
      .left_last      (hold_reg[LEVELS+5*KEY_W+:KEY_W]),
      .left_lower     (hold_reg[LEVELS+6*KEY_W+:KEY_W]),
      .left_upper     (hold_reg[LEVELS+7*KEY_W+:KEY_W]),
      .right_best     (top[LEVELS+0*KEY_W+:KEY_W]),
      .right_index    (top[LEVELS-1:0]),
      .right_second   (top[LEVELS+1*KEY_W+:KEY_W]),
      .right_no_first (top[LEVELS+2*KEY_W+:KEY_W]),
      .right_no_last  (top[LEVELS+3*KEY_W+:KEY_W]),
      .right_first    (top[LEVELS+4*KEY_W+:KEY_W]),
      .right_last     (top[LEVELS+5*KEY_W+:KEY_W]),
      .right_lower    (top[LEVELS+6*KEY_W+:KEY_W]),
      .right_upper    (top[LEVELS+7*KEY_W+:KEY_W]),
      .merged_best    (root_best),
      .merged_index   (root_index),
      .merged_second  (root_second),
      .merged_no_first(root_no_first),
      .merged_no_last (root_no_last),
      .merged_first   (root_first),
      .merged_last    (root_last),
      .merged_lower   (root_lower),
      .merged_upper   (root_upper)
  );

  reg [  KEY_W-1:0] root_best_reg;
  reg [INDEX_W-1:0] root_index_reg;
  reg [  KEY_W-1:0] root_second_reg;
  reg [  KEY_W-1:0] root_lower_reg;
  reg [  KEY_W-1:0] root_upper_reg;
  reg               root_tag_reg;

  always @(posedge clk) begin
    if (pipe_en && strobe_delay_reg[ROOT_STAGE]) begin
      root_best_reg   <= root_best;
      root_index_reg  <= root_index;
      root_second_reg <= root_second;
      root_lower_reg  <= root_lower;
      root_upper_reg  <= root_upper;
      root_tag_reg    <= g_level[LEVELS].tag_reg;
    end
  end

  // Costs around the winner
  wire [  SUM_W-1:0] cost_lower = root_lower_reg[SUM_W-1:0];
  wire [  SUM_W-1:0] cost_best = root_best_reg[SUM_W-1:0];
  wire [  SUM_W-1:0] cost_upper = root_upper_reg[SUM_W-1:0];
  wire [  SUM_W-1:0] second_sum = root_second_reg[SUM_W] ? SUM_MAX : root_second_reg[SUM_W-1:0];
  wire [    SUM_W:0] lower_over = {1'b0, cost_lower} - {1'b0, cost_upper};
  wire [  SUM_W-1:0] upper_over = cost_upper - cost_lower;

  reg                score_ok_reg;
  reg  [INDEX_W-1:0] score_index_reg;
  reg  [  SUM_W-1:0] score_second_reg;
  reg  [  SUM_W-1:0] score_gap_reg;
  reg                score_fit_reg;
  reg                score_negative_reg;
  reg  [  SUM_W-1:0] score_spread_reg;
  reg  [  SUM_W-1:0] score_lower_rise_reg;
  reg  [  SUM_W-1:0] score_upper_rise_reg;
  reg                score_tag_reg;

  always @(posedge clk) begin
    if (pipe_en && strobe_delay_reg[SCORE_STAGE]) begin
      score_ok_reg <= !root_best_reg[SUM_W];
      score_index_reg <= root_index_reg;
      score_second_reg <= second_sum;
      score_gap_reg <= second_sum - cost_best;
      score_fit_reg <= !root_best_reg[SUM_W] && !root_lower_reg[SUM_W] && !root_upper_reg[SUM_W];
      score_negative_reg <= lower_over[SUM_W];
      score_spread_reg <= lower_over[SUM_W] ? upper_over : lower_over[SUM_W-1:0];
      score_lower_rise_reg <= cost_lower - cost_best;
      score_upper_rise_reg <= cost_upper - cost_best;
      score_tag_reg <= root_tag_reg;
    end
  end

  // Fit numerator, margin and uniqueness partial products
  wire subpix_en = score_tag_reg ? cfg_bank1[`GSN_CFG_SUBPIX_EN] : cfg_bank0[`GSN_CFG_SUBPIX_EN];
  wire [7:0] uniqueness = score_tag_reg ? cfg_bank1[`GSN_CFG_UNIQUENESS] :
      cfg_bank0[`GSN_CFG_UNIQUENESS];
  wire [SUM_W-1:0] rise = score_negative_reg ? score_upper_rise_reg : score_lower_rise_reg;

  reg [NUMER_W-1:0] fit_numer_reg;
  reg [SUM_W-1:0] fit_denom_reg;
  reg [PART_W-1:0] fit_part_reg[0:3];
  reg [SUM_W-1:0] fit_gap_reg;
  reg [CARRY_W-1:0] fit_carry_reg;
  integer part;

  always @(posedge clk) begin
    if (pipe_en && strobe_delay_reg[FIT_STAGE]) begin
      fit_numer_reg <= {1'b0, score_spread_reg, 4'b0000} + {{(NUMER_W - SUM_W) {1'b0}}, rise};
      fit_denom_reg <= rise;
      for (part = 0; part < 4; part = part + 1) begin
        fit_part_reg[part] <=
            (uniqueness[2*part] ? {2'b00, score_second_reg} : {PART_W{1'b0}}) +
            (uniqueness[2*part+1] ? {1'b0, score_second_reg, 1'b0} : {PART_W{1'b0}});
      end
      fit_gap_reg <= score_gap_reg;
      fit_carry_reg <= {
        score_ok_reg,
        score_index_reg,
        score_tag_reg,
        score_negative_reg,
        score_fit_reg & subpix_en,
        (|score_gap_reg[SUM_W-1:8]) ? 8'hFF : score_gap_reg[7:0]
      };
    end
  end

  // Restoring division, one quotient bit per stage
  reg [NUMER_W-1:0] div_rem_reg  [0:QUOT_W-1];
  reg [ QUOT_W-1:0] div_quot_reg [0:QUOT_W-1];
  reg [  SUM_W-1:0] div_denom_reg[0:QUOT_W-1];
  reg [CARRY_W-1:0] div_carry_reg[0:QUOT_W-1];

  generate
    for (step = 0; step < QUOT_W; step = step + 1) begin : g_div
      localparam BIT = QUOT_W - 1 - step;

      wire [NUMER_W-1:0] rem_in;
      wire [  SUM_W-1:0] denom_in;
      wire [ QUOT_W-1:0] quot_in;
      wire [CARRY_W-1:0] carry_in;

      if (step == 0) begin : g_from_fit
        assign rem_in   = fit_numer_reg;
        assign denom_in = fit_denom_reg;
        assign quot_in  = {QUOT_W{1'b0}};
        assign carry_in = fit_carry_reg;
      end else begin : g_from_div
        assign rem_in   = div_rem_reg[step-1];
        assign denom_in = div_denom_reg[step-1];
        assign quot_in  = div_quot_reg[step-1];
        assign carry_in = div_carry_reg[step-1];
      end

      wire [    NUMER_W:0] trial = {1'b0, rem_in} -
          ({{(NUMER_W - SUM_W) {1'b0}}, denom_in, 1'b0} << BIT);

      always @(posedge clk) begin
        if (pipe_en && strobe_delay_reg[DIV_STAGE+step]) begin
          div_rem_reg[step]   <= trial[NUMER_W] ? rem_in : trial[NUMER_W-1:0];
          div_quot_reg[step]  <= quot_in | ({{(QUOT_W - 1) {1'b0}}, !trial[NUMER_W]} << BIT);
          div_denom_reg[step] <= denom_in;
          div_carry_reg[step] <= carry_in;
        end
      end
    end
  endgenerate

  // Uniqueness product, alongside the division
  reg [PART_W+1:0] uniq_low_reg;
  reg [PART_W+1:0] uniq_high_reg;
  reg [PRODUCT_W-1:0] uniq_product_reg;
  reg [SUM_W-1:0] uniq_gap_reg[0:1];
  reg uniq_pass_reg[0:1];

  always @(posedge clk) begin
    if (pipe_en && strobe_delay_reg[DIV_STAGE]) begin
      uniq_low_reg    <= {2'b00, fit_part_reg[0]} + {fit_part_reg[1], 2'b00};
      uniq_high_reg   <= {2'b00, fit_part_reg[2]} + {fit_part_reg[3], 2'b00};
      uniq_gap_reg[0] <= fit_gap_reg;
    end
    if (pipe_en && strobe_delay_reg[DIV_STAGE+1]) begin
      uniq_product_reg <= {4'b0000, uniq_low_reg} + {uniq_high_reg, 4'b0000};
      uniq_gap_reg[1]  <= uniq_gap_reg[0];
    end
    if (pipe_en && strobe_delay_reg[DIV_STAGE+2]) begin
      uniq_pass_reg[0] <= uniq_product_reg <= {uniq_gap_reg[1], 8'h00};
    end
    if (pipe_en && strobe_delay_reg[DIV_STAGE+3]) begin
      uniq_pass_reg[1] <= uniq_pass_reg[0];
    end
  end

  // Results
  wire out_ok;
  wire [INDEX_W-1:0] out_index;
  wire out_tag;
  wire out_negative;
  wire out_fit;
  wire [7:0] out_margin;
  wire [QUOT_W-1:0] out_quot = div_quot_reg[QUOT_W-1];
  wire [`GSN_FRAC_W-1:0] out_frac = {1'b0, out_quot};
  wire uniq_en = out_tag ? cfg_bank1[`GSN_CFG_UNIQ_EN] : cfg_bank0[`GSN_CFG_UNIQ_EN];

  assign {out_ok, out_index, out_tag, out_negative, out_fit, out_margin} = div_carry_reg[QUOT_W-1];

  always @(posedge clk) begin
    if (pipe_en && strobe_delay_reg[OUT_STAGE]) begin
      m_best    <= out_index;
      m_best_ok <= out_ok;
      m_unique  <= !uniq_en || uniq_pass_reg[1];
      m_frac    <= !out_fit ? {`GSN_FRAC_W{1'b0}} : out_negative ? -out_frac : out_frac;
      m_margin  <= out_margin;
    end
  end

endmodule
