// Checker for gsn_agg, bound to every instance
// The path-cost bounds are checked on the result registers in the output slot
// of their pixel, because a register holds that pixel's costs until the same
// row stream's next pixel is written two slots later.
`include "gsn_defs.vh"

module gsn_agg_checker #(
    parameter int NUM_DISP = 128,
    parameter int LATENCY  = 6
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pipe_en,
    input logic [           `GSN_PATH_W-1:0] p2_bank0,
    input logic [           `GSN_PATH_W-1:0] p2_bank1,
    input logic [                       3:0] path_en_bank0,
    input logic [                       3:0] path_en_bank1,
    input logic                              s_strobe,
    input logic                              s_slot_b,
    input logic                              s_valid,
    input logic [            `GSN_ROW_W-1:0] s_row,
    input logic [            `GSN_COL_W-1:0] s_col,
    input logic [            `GSN_TAG_W-1:0] s_tag,
    input logic                              s_first,
    input logic                              s_last,
    input logic                              s_last_row,
    input logic [          `GSN_LUMA8_W-1:0] s_luma8,
    input logic                              s_clamp,
    input logic [NUM_DISP/2*`GSN_COST_W-1:0] s_cost_data,
    input logic [            NUM_DISP/2-1:0] s_cost_invalid,
    input logic                              m_strobe,
    input logic                              m_slot_b,
    input logic                              m_valid,
    input logic [            `GSN_ROW_W-1:0] m_row,
    input logic [            `GSN_COL_W-1:0] m_col,
    input logic [            `GSN_TAG_W-1:0] m_tag,
    input logic                              m_first,
    input logic                              m_last,
    input logic                              m_last_row,
    input logic [          `GSN_LUMA8_W-1:0] m_luma8,
    input logic                              m_clamp,
    input logic [   NUM_DISP*`GSN_SUM_W-1:0] m_sum,
    input logic [              NUM_DISP-1:0] m_invalid,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] left_a,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] left_b,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] upper_left_a,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] upper_left_b,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] upper_a,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] upper_b,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] upper_right_a,
    input logic [  NUM_DISP*`GSN_PATH_W-1:0] upper_right_b,
    input logic                              ram_read,
    input logic                              ram_write,
    input logic                              tail_write
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int HALF = NUM_DISP / 2;
  localparam int PATH_W = `GSN_PATH_W;
  localparam int SUM_W = `GSN_SUM_W;
  localparam int COST_W = `GSN_COST_W;
  localparam int SIDE_W = 1 + `GSN_ROW_W + `GSN_COL_W + `GSN_TAG_W + 3 + `GSN_LUMA8_W + 1;
  localparam int DEPTH = 8;

  typedef struct packed {
    logic [SIDE_W-1:0]   side;
    logic [NUM_DISP-1:0] invalid;
    int unsigned         time_in;
  } pixel_t;

  wire [SIDE_W-1:0] side_in = {
    s_slot_b, s_row, s_col, s_tag, s_first, s_last, s_last_row, s_luma8, s_clamp
  };
  wire [SIDE_W-1:0] side_out = {
    m_slot_b, m_row, m_col, m_tag, m_first, m_last, m_last_row, m_luma8, m_clamp
  };

  function automatic logic [PATH_W-1:0] bank_p2(input logic [`GSN_TAG_W-1:0] tag);
    return tag[0] ? p2_bank1 : p2_bank0;
  endfunction

  function automatic logic [3:0] bank_path_en(input logic [`GSN_TAG_W-1:0] tag);
    return tag[0] ? path_en_bank1 : path_en_bank0;
  endfunction

  // Enabled cycle count and strobe history
  int unsigned enabled_count;
  logic        in_started;
  logic        in_strobe_last;
  logic        out_started;
  logic        out_strobe_last;
  logic        slot_seen;
  logic        slot_valid_last;
  logic        slot_b_last;
  logic        high_half;
  logic        high_half_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_count <= 0;
      in_started <= 1'b0;
      in_strobe_last <= 1'b0;
      out_started <= 1'b0;
      out_strobe_last <= 1'b0;
      slot_seen <= 1'b0;
      slot_valid_last <= 1'b0;
      slot_b_last <= 1'b0;
      high_half <= 1'b0;
      high_half_valid <= 1'b0;
    end else if (pipe_en) begin
      enabled_count <= enabled_count + 1;
      in_started <= in_started | s_strobe;
      in_strobe_last <= s_strobe;
      out_started <= out_started | m_strobe;
      out_strobe_last <= m_strobe;
      high_half <= s_strobe;
      if (s_strobe) begin
        slot_seen <= 1'b1;
        slot_valid_last <= s_valid;
        slot_b_last <= s_slot_b;
        high_half_valid <= s_valid;
      end
    end
  end

  // Strobe cadence, one slot every two enabled cycles
  a_in_cadence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && in_started |-> s_strobe != in_strobe_last)
  else $error("gsn_agg %m: input strobe breaks the two-cycle slot cadence");

  a_out_cadence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && out_started |-> m_strobe != out_strobe_last)
  else $error("gsn_agg %m: output strobe breaks the two-cycle slot cadence");

  // Row streams alternate
  a_streams_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && s_strobe && s_valid && slot_seen && slot_valid_last |-> s_slot_b != slot_b_last)
  else $error("gsn_agg %m: two pixels of row stream %0d in consecutive slots", s_slot_b);

  // Invalid candidates carry cost 62
  function automatic logic invalid_costs_ok(input logic [HALF*COST_W-1:0] costs,
                                            input logic [HALF-1:0] invalid);
    for (int lane = 0; lane < HALF; lane++) begin
      if (invalid[lane] && costs[lane*COST_W+:COST_W] != COST_W'(`GSN_COST_MAX)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_invalid_cost_low :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && s_strobe && s_valid |-> invalid_costs_ok(
      s_cost_data, s_cost_invalid
  ))
  else $error("gsn_agg %m: invalid candidate without cost 62 in the lower half");

  a_invalid_cost_high :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && high_half && high_half_valid |-> invalid_costs_ok(
      s_cost_data, s_cost_invalid
  ))
  else $error("gsn_agg %m: invalid candidate without cost 62 in the upper half");

  // Path cost bound, 62 + P2 of the pixel's bank
  function automatic logic path_bound_ok(input logic [NUM_DISP*PATH_W-1:0] path,
                                         input logic [`GSN_TAG_W-1:0] tag);
    int bound = `GSN_COST_MAX + int'(bank_p2(tag));
    for (int lane = 0; lane < NUM_DISP; lane++) begin
      if (int'(path[lane*PATH_W+:PATH_W]) > bound) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic sum_bound_ok(input logic [NUM_DISP*SUM_W-1:0] sum,
                                        input logic [`GSN_TAG_W-1:0] tag);
    logic [3:0] path_en = bank_path_en(tag);
    int paths = int'(path_en[0]) + int'(path_en[1]) + int'(path_en[2]) + int'(path_en[3]);
    int bound = paths * (`GSN_COST_MAX + int'(bank_p2(tag)));
    for (int lane = 0; lane < NUM_DISP; lane++) begin
      if (int'(sum[lane*SUM_W+:SUM_W]) > bound) return 1'b0;
    end
    return 1'b1;
  endfunction

  wire [PATH_W-1:0] out_p2 = bank_p2(m_tag);

  a_left_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid |-> path_bound_ok(
      m_slot_b ? left_b : left_a, m_tag
  ))
  else
    $error(
        "gsn_agg %m: left path cost above 62 + P2 at row %0d column %0d (P2 %0d)",
        m_row,
        m_col,
        out_p2
    );

  a_upper_left_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid |-> path_bound_ok(
      m_slot_b ? upper_left_b : upper_left_a, m_tag
  ))
  else
    $error(
        "gsn_agg %m: upper-left path cost above 62 + P2 at row %0d column %0d (P2 %0d)",
        m_row,
        m_col,
        out_p2
    );

  a_upper_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid |-> path_bound_ok(
      m_slot_b ? upper_b : upper_a, m_tag
  ))
  else
    $error(
        "gsn_agg %m: upper path cost above 62 + P2 at row %0d column %0d (P2 %0d)",
        m_row,
        m_col,
        out_p2
    );

  a_upper_right_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid |-> path_bound_ok(
      m_slot_b ? upper_right_b : upper_right_a, m_tag
  ))
  else
    $error(
        "gsn_agg %m: upper-right path cost above 62 + P2 at row %0d column %0d (P2 %0d)",
        m_row,
        m_col,
        out_p2
    );

  // One access per cycle on the single SRAM port
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && ram_read |-> !ram_write && !tail_write)
  else $error("gsn_agg %m: path-row SRAM read and written in one cycle");

  a_ram_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pipe_en && ram_write |-> !tail_write)
  else $error("gsn_agg %m: path-row SRAM written twice in one cycle");

  a_sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid |-> sum_bound_ok(
      m_sum, m_tag
  ))
  else
    $error(
        "gsn_agg %m: sum above the enabled paths times 62 + P2 at row %0d column %0d", m_row, m_col
    );

  // Output holds for the whole slot
  // Data of a bubble slot can be unknown in a four-state run, so only the
  // valid flag is held there.
  logic [SIDE_W-1:0] side_held;
  logic [NUM_DISP*SUM_W-1:0] sum_held;
  logic [NUM_DISP-1:0] invalid_held;
  logic valid_held;

  always_ff @(posedge clk) begin
    if (pipe_en && m_strobe) begin
      side_held <= side_out;
      sum_held <= m_sum;
      invalid_held <= m_invalid;
      valid_held <= m_valid;
    end
  end

  a_out_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && out_started && !m_strobe |-> m_valid == valid_held)
  else $error("gsn_agg %m: output changed inside its slot");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && out_started && !m_strobe && valid_held |->
      side_out == side_held && m_sum == sum_held && m_invalid == invalid_held)
  else $error("gsn_agg %m: output changed inside its slot");

  // Pixels in flight
  // Every valid input slot leaves as one valid output slot, in order and with
  // its sideband and invalid flags, no later than LATENCY enabled cycles on.
  pixel_t flight       [DEPTH];
  int     flight_head;
  int     flight_count;
  logic   push;
  logic   fill_high;
  logic   pop;

  assign push = pipe_en && s_strobe && s_valid;
  assign fill_high = pipe_en && high_half && high_half_valid;
  assign pop = pipe_en && m_strobe && m_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_head  <= 0;
      flight_count <= 0;
    end else begin
      if (fill_high && flight_count > 0) begin
        flight[(flight_head+flight_count-1)%DEPTH].invalid[NUM_DISP-1:HALF] <= s_cost_invalid;
      end
      if (push && flight_count < DEPTH) begin
        flight[(flight_head+flight_count)%DEPTH] <= '{
            side: side_in,
            invalid: {{HALF{1'b0}}, s_cost_invalid},
            time_in: enabled_count
        };
      end
      if (pop && flight_count > 0) begin
        flight_head <= (flight_head + 1) % DEPTH;
      end
      flight_count <= flight_count + int'(push && flight_count < DEPTH)
          - int'(pop && flight_count > 0);
    end
  end

  a_no_extra_pixel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> flight_count > 0)
  else $error("gsn_agg %m: output pixel at row %0d column %0d without an input", m_row, m_col);

  a_pixel_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop && flight_count > 0 |-> side_out == flight[flight_head].side)
  else $error("gsn_agg %m: output pixel row %0d column %0d is not the next one in", m_row, m_col);

  a_invalid_carried :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop && flight_count > 0 |-> m_invalid == flight[flight_head].invalid)
  else $error("gsn_agg %m: invalid flags of row %0d column %0d changed", m_row, m_col);

  wire [`GSN_ROW_W-1:0] head_row = flight[flight_head].side[SIDE_W-2-:`GSN_ROW_W];
  wire [`GSN_COL_W-1:0] head_col = flight[flight_head].side[SIDE_W-2-`GSN_ROW_W-:`GSN_COL_W];

  a_no_lost_pixel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && flight_count > 0 |-> enabled_count - flight[flight_head].time_in <= LATENCY)
  else $error("gsn_agg %m: pixel at row %0d column %0d did not leave", head_row, head_col);

  a_flight_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push |-> flight_count < DEPTH)
  else $error("gsn_agg %m: more than %0d pixels in flight", DEPTH);

endmodule

bind gsn_agg gsn_agg_checker #(
    .NUM_DISP(NUM_DISP)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_en       (pipe_en),
    .p2_bank0      (cfg_bank0[`GSN_CFG_P2]),
    .p2_bank1      (cfg_bank1[`GSN_CFG_P2]),
    .path_en_bank0 (cfg_bank0[`GSN_CFG_PATH_EN]),
    .path_en_bank1 (cfg_bank1[`GSN_CFG_PATH_EN]),
    .s_strobe      (s_strobe),
    .s_slot_b      (s_slot_b),
    .s_valid       (s_valid),
    .s_row         (s_row),
    .s_col         (s_col),
    .s_tag         (s_tag),
    .s_first       (s_first),
    .s_last        (s_last),
    .s_last_row    (s_last_row),
    .s_luma8       (s_luma8),
    .s_clamp       (s_clamp),
    .s_cost_data   (s_cost_data),
    .s_cost_invalid(s_cost_invalid),
    .m_strobe      (m_strobe),
    .m_slot_b      (m_slot_b),
    .m_valid       (m_valid),
    .m_row         (m_row),
    .m_col         (m_col),
    .m_tag         (m_tag),
    .m_first       (m_first),
    .m_last        (m_last),
    .m_last_row    (m_last_row),
    .m_luma8       (m_luma8),
    .m_clamp       (m_clamp),
    .m_sum         (m_sum),
    .m_invalid     (m_invalid),
    .left_a        (left_a),
    .left_b        (left_b),
    .upper_left_a  (upper_left_a),
    .upper_left_b  (upper_left_b),
    .upper_a       (upper_a),
    .upper_b       (upper_b),
    .upper_right_a (upper_right_a),
    .upper_right_b (upper_right_b),
    .ram_read      (ram_read),
    .ram_write     (ram_write),
    .tail_write    (tail_write)
);
