`include "gsn_defs.vh"

// Lag target engine of the output pacer. The clamped reach of every offered
// row waits in a look-ahead buffer. Once the source row of output row y and
// the rows up to min(y + A - 1 + 12, H - 1) are in, we walk that window back
// to y, one row a cycle, with E of rows past Rc(y) predicted from E(Rc(y))
// and the line period. Two bounds run side by side, the latest
// schedule under L and the earliest one over the data-ready floors, and the
// target is the later of the two. Each finished row leaves its target, E(Rc(y))
// and what the pacer needs for the late-row rule in a small queue. The pair
// bounds for the pacer's room bound follow the same look-ahead in
// gsn_top_pairs.
module gsn_top_target #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,

    input [`GSN_TIME_W-1:0] cycle,

    input                          s_ahead_valid,
    output                         s_ahead_ready,
    input         [`GSN_ROW_W-1:0] s_ahead_row,
    input                          s_ahead_tag,
    input  signed [  `GSN_ROW_W:0] s_ahead_reach,

    input frame_cancel,
    input cancel_tag,

    input  [ `GSN_ROW_W-1:0] rows_done0,
    input  [ `GSN_ROW_W-1:0] rows_done1,
    input  [`GSN_TIME_W-1:0] period0,
    input  [`GSN_TIME_W-1:0] period1,
    output                   ring_rd_en,
    output                   ring_rd_tag,
    output [ `GSN_ROW_W-1:0] ring_rd_row,
    input  [`GSN_TIME_W-1:0] ring_rd_data,
    output                   pair_rd_en,
    output                   pair_rd_tag,
    output [ `GSN_ROW_W-1:0] pair_rd_row,
    input  [`GSN_TIME_W-1:0] pair_rd_data,

    input                                   target_pop,
    output                                  target_empty,
    output [1+`GSN_ROW_W+2*`GSN_TIME_W-1:0] target_data,
    output [         1+2*`GSN_TIME_W-1:0] target_late,

    input                                 bound_pop,
    output                                bound_empty,
    output [1+`GSN_ROW_W+`GSN_TIME_W-1:0] bound_data
);

  localparam ROW_W = `GSN_ROW_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam REACH_W = ROW_W + 1;
  localparam AHEAD = (IMG_WIDTH < `GSN_PACE_AHEAD_MAX) ? IMG_WIDTH : `GSN_PACE_AHEAD_MAX;
  localparam CONE = `GSN_LOOK_ROWS;

  // Room for a whole window with its cones and for the offers that come in
  // while it is walked
  localparam DEPTH = 1 << $clog2(2 * (AHEAD + CONE) + 16);
  localparam ADDR_W = $clog2(DEPTH);
  localparam ENTRY_W = 1 + 2 * ROW_W;
  localparam TARGET_W = 1 + ROW_W + 2 * TIME_W;
  localparam LATE_W = 1 + 2 * TIME_W;
  localparam RESULT_W = TARGET_W + LATE_W;
  localparam HALF_W = ROW_W / 2;
  localparam TIME_HALF = TIME_W / 2;

  // Result queue
  // A walk takes its extent plus 15 cycles, and rows that leave W apart take
  // a target every W cycles. Where a walk can take longer than that, a run of
  // such rows spends the queue's lead, so the queue then holds 8 targets
  // instead of 4. At 12 x 8 that carries a run of 16 rows against walks of 22
  // cycles, as many as the two frames that can be in flight there hold.
  localparam EXTENT_MAX = (AHEAD - 1 + CONE < IMG_HEIGHT - 1) ? AHEAD - 1 + CONE : IMG_HEIGHT - 1;
  localparam WALK_CYCLES = EXTENT_MAX + 15;
  localparam RESULT_DEPTH = (WALK_CYCLES > IMG_WIDTH) ? 8 : 4;

  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam signed [REACH_W-1:0] LAST_REACH = IMG_HEIGHT - 1;
  localparam [ROW_W-1:0] LAST_STEP = AHEAD - 1;
  localparam [ROW_W-1:0] LAST_EXTENT = AHEAD - 1 + CONE;
  localparam [ROW_W-1:0] PERIOD_ROWS = `GSN_PERIOD_ROWS(IMG_HEIGHT);
  localparam [ADDR_W:0] FULL_COUNT = DEPTH;
  localparam [TIME_W-1:0] PACE_CONST = `GSN_PACE_CONST(IMG_WIDTH, NUM_DISP);
  localparam [TIME_W-1:0] PACE_FLOOR = `GSN_PACE_FLOOR(IMG_WIDTH, NUM_DISP);
  localparam [TIME_W-1:0] ROW_TIME = IMG_WIDTH;
  localparam [TIME_W-1:0] LAG_STEP = `GSN_LAG_STEP;

  // Look-ahead buffer
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] head_addr_reg;
  reg [ADDR_W:0] count_reg;
  reg newest_tag_reg;
  reg [ADDR_W:0] newest_count_reg;

  wire take = s_ahead_valid & s_ahead_ready;
  wire free_head;
  wire [ROW_W-1:0] clamped_reach = (s_ahead_reach < 0) ? {ROW_W{1'b0}} :
      (s_ahead_reach > LAST_REACH) ? LAST_ROW : s_ahead_reach[ROW_W-1:0];
  wire drop_newest = frame_cancel & (newest_tag_reg == cancel_tag);
  wire [ADDR_W:0] count_after_free = count_reg - {{ADDR_W{1'b0}}, free_head};
  wire newest_freed = free_head & (newest_count_reg == count_reg);

  // Only the newest frame can be cancelled, and its rows sit at the tail of
  // the buffer since its last row 0. Nothing is taken in the cancel cycle,
  // because the rectifiers offer nothing in it.
  wire pairs_room;
  assign s_ahead_ready = rst_n & (count_reg != FULL_COUNT) & pairs_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_reg      <= {ADDR_W{1'b0}};
      head_addr_reg    <= {ADDR_W{1'b0}};
      count_reg        <= {(ADDR_W + 1) {1'b0}};
      newest_tag_reg   <= 1'b0;
      newest_count_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (free_head) head_addr_reg <= head_addr_reg + 1'b1;

      if (drop_newest) begin
        wr_addr_reg <= wr_addr_reg - newest_count_reg[ADDR_W-1:0];
        count_reg <= count_after_free - (newest_count_reg - {{ADDR_W{1'b0}}, newest_freed});
        newest_count_reg <= {(ADDR_W + 1) {1'b0}};
      end else begin
        if (take) wr_addr_reg <= wr_addr_reg + 1'b1;
        count_reg <= count_after_free + {{ADDR_W{1'b0}}, take};
        if (take && s_ahead_row == {ROW_W{1'b0}}) begin
          newest_tag_reg   <= s_ahead_tag;
          newest_count_reg <= {{ADDR_W{1'b0}}, 1'b1};
        end else begin
          newest_count_reg <= newest_count_reg + {{ADDR_W{1'b0}}, take} -
              {{ADDR_W{1'b0}}, newest_freed};
        end
      end
    end
  end

  wire entry_read;
  wire [ADDR_W-1:0] entry_addr;
  wire [ENTRY_W-1:0] entry_data;

  gsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (take),
      .wr_addr(wr_addr_reg),
      .wr_data({s_ahead_tag, s_ahead_row, clamped_reach}),
      .rd_en  (entry_read),
      .rd_addr(entry_addr),
      .rd_data(entry_data)
  );

  wire entry_tag = entry_data[ENTRY_W-1];
  wire [ROW_W-1:0] entry_row = entry_data[ENTRY_W-2-:ROW_W];
  wire [ROW_W-1:0] entry_reach = entry_data[ROW_W-1:0];

  // Walk control
  localparam WALK_IDLE = 4'd0;
  localparam WALK_HEAD = 4'd1;
  localparam WALK_WAIT = 4'd2;
  localparam WALK_LOAD = 4'd3;
  localparam WALK_STEP = 4'd4;
  localparam WALK_DRAIN = 4'd5;
  localparam WALK_PICK = 4'd6;
  localparam WALK_SUM = 4'd7;
  localparam WALK_DONE = 4'd8;

  localparam STAGES = 6;

  reg [3:0] walk_state_reg;
  reg [ROW_W-1:0] step_reg;
  reg [ROW_W-1:0] span_reg;
  reg [ROW_W-1:0] extent_reg;
  reg row_tag_reg;
  reg [ROW_W-1:0] row_index_reg;
  reg [ROW_W-1:0] row_reach_reg;
  reg [ROW_W-1:0] base_row_reg;
  reg [TIME_W-1:0] base_time_reg;
  reg base_read_reg;
  reg [TIME_W-1:0] period_reg;
  reg [TIME_W-1:0] lag_reg;
  reg [STAGES-1:0] stage_valid_reg;

  wire result_full;
  wire [ROW_W-1:0] row_rows_done = row_tag_reg ? rows_done1 : rows_done0;
  wire [ROW_W-1:0] rows_to_end = LAST_ROW - entry_row;
  wire [ROW_W-1:0] rows_held = {{(ROW_W - ADDR_W - 1) {1'b0}}, count_reg};
  wire walk_ready = (rows_held > extent_reg) & (row_rows_done > row_reach_reg) &
      (row_rows_done > PERIOD_ROWS);
  wire issue = (walk_state_reg == WALK_STEP);
  wire last_issue = issue & (step_reg == {ROW_W{1'b0}});
  wire walk_done = (walk_state_reg == WALK_DONE);

  assign entry_read = rst_n & ((walk_state_reg == WALK_IDLE && count_reg != {(ADDR_W + 1) {1'b0}} &&
      !result_full) || issue);
  assign entry_addr = (walk_state_reg == WALK_IDLE) ? head_addr_reg :
      head_addr_reg + step_reg[ADDR_W-1:0];
  assign free_head = walk_done & ~frame_cancel;

  always @(posedge clk) begin
    if (!rst_n || frame_cancel) begin
      walk_state_reg <= WALK_IDLE;
    end else begin
      case (walk_state_reg)
        WALK_IDLE: if (entry_read) walk_state_reg <= WALK_HEAD;
        WALK_HEAD: walk_state_reg <= WALK_WAIT;
        WALK_WAIT: if (walk_ready) walk_state_reg <= WALK_LOAD;
        WALK_LOAD: walk_state_reg <= WALK_STEP;
        WALK_STEP: if (last_issue) walk_state_reg <= WALK_DRAIN;
        WALK_DRAIN: if (stage_valid_reg == {STAGES{1'b0}}) walk_state_reg <= WALK_PICK;
        WALK_PICK: walk_state_reg <= WALK_SUM;
        WALK_SUM: walk_state_reg <= WALK_DONE;
        default: walk_state_reg <= WALK_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) base_read_reg <= 1'b0;
    else base_read_reg <= (walk_state_reg == WALK_LOAD);
  end

  // Row at the head, its window and the events it starts from
  always @(posedge clk) begin
    if (walk_state_reg == WALK_HEAD) begin
      row_tag_reg   <= entry_tag;
      row_index_reg <= entry_row;
      row_reach_reg <= entry_reach;
      span_reg      <= (rows_to_end > LAST_STEP) ? LAST_STEP : rows_to_end;
      extent_reg    <= (rows_to_end > LAST_EXTENT) ? LAST_EXTENT : rows_to_end;
    end
    // Rows past Rc(y) are predicted from E(Rc(y)) even where they have come,
    // so that the target depends on the port events alone and not on when
    // the walk starts. E(Rc(y)) is read from the ring in WALK_LOAD.
    if (walk_state_reg == WALK_WAIT) begin
      base_row_reg <= row_reach_reg;
      period_reg <= row_tag_reg ? period1 : period0;
    end
    if (base_read_reg) base_time_reg <= ring_rd_data;
    if (walk_state_reg == WALK_LOAD) begin
      lag_reg  <= {period_reg[TIME_W-4:0], 3'b000} + {period_reg[TIME_W-3:0], 2'b00} + PACE_CONST;
      step_reg <= extent_reg;
    end
    if (issue) step_reg <= step_reg - 1'b1;
  end

  // The floor's offset from L, F(i) - E(Rc(i)) - L less its cone term, is
  // settled long before the first row reaches the stage that adds it. So is
  // 16P - LAG_STEP, from which the late-row cap is taken.
  reg [TIME_W-1:0] floor_offset_reg;
  reg [TIME_W-1:0] late_limit_reg;
  always @(posedge clk) begin
    floor_offset_reg <= PACE_FLOOR - lag_reg;
    late_limit_reg   <= {period_reg[TIME_W-5:0], 4'b0000} - LAG_STEP;
  end

  // Cone rows
  // The walk starts up to CONE rows below the window, so that the reach of
  // row i + 12 has been read when row i is. Those first rows only fill the
  // cone register. Past the frame's end the cone is the last row, which is
  // then the first row read.
  reg read_valid_reg;
  reg read_first_reg;
  reg [3:0] reads_reg;
  reg [ROW_W-1:0] bottom_reach_reg;
  reg [ROW_W-1:0] cone_reach_reg[0:CONE-1];

  wire [ROW_W-1:0] cone_reach = read_first_reg ? entry_reach :
      (reads_reg >= CONE) ? cone_reach_reg[CONE-1] : bottom_reach_reg;

  integer cone_index;

  always @(posedge clk) begin
    if (!rst_n || frame_cancel) read_valid_reg <= 1'b0;
    else read_valid_reg <= issue;
    read_first_reg <= (step_reg == extent_reg);
    if (read_valid_reg) begin
      cone_reach_reg[0] <= entry_reach;
      for (cone_index = 1; cone_index < CONE; cone_index = cone_index + 1)
        cone_reach_reg[cone_index] <= cone_reach_reg[cone_index-1];
      if (read_first_reg) begin
        bottom_reach_reg <= entry_reach;
        reads_reg <= 4'd1;
      end else if (reads_reg < CONE) begin
        reads_reg <= reads_reg + 1'b1;
      end
    end
  end

  // Step pipeline
  // We carry both bounds as offsets from E(Rc(i)) + L. The upper one is never
  // positive, so each step is one add and a clamp at zero. The lower one
  // starts from the floor and may fall by LAG_STEP a row where the reach
  // advances by one. Stage 1 has the reach of row i and reads the ring, stage
  // 2 the ring word or the two partial products of the prediction and of the
  // floor's cone term, stage 3 E(Rc(i)) and the cone term, stage 4 the gap to
  // row i + 1 and the floor, stage 5 the step term and stage 6 both offsets.
  always @(posedge clk) begin
    if (!rst_n || frame_cancel) stage_valid_reg <= {STAGES{1'b0}};
    else stage_valid_reg <= {stage_valid_reg[STAGES-2:0], issue & (step_reg <= span_reg)};
  end

  reg [ROW_W-1:0] reach1_reg;
  reg arrived1_reg;
  reg [ROW_W-1:0] ahead1_reg;
  reg [ROW_W-1:0] reach2_reg;
  reg arrived2_reg;
  reg [TIME_W-1:0] ring2_reg;
  reg [TIME_W-1:0] low_product_reg;
  reg [TIME_W-HALF_W-1:0] high_product_reg;
  reg [ROW_W-1:0] reach3_reg;
  reg [TIME_W-1:0] event3_reg;
  reg [ROW_W-1:0] reach_next_reg;
  reg [TIME_W-1:0] event_next_reg;
  reg have_next_reg;
  reg [TIME_W-1:0] spaced4_reg;
  reg advance4_reg;
  reg first4_reg;
  reg [TIME_W-1:0] own_reg;
  reg [TIME_W-1:0] term5_reg;
  reg first5_reg;
  reg [TIME_W-1:0] offset_reg;
  reg [TIME_W-1:0] target_reg;
  reg [ROW_W-1:0] cone1_reg;
  reg [TIME_W-1:0] floor_low_reg;
  reg [TIME_W-HALF_W-1:0] floor_high_reg;
  reg [TIME_W-1:0] cone3_reg;
  reg [TIME_W-1:0] floor4_reg;
  reg [TIME_W-1:0] floor5_reg;
  reg [TIME_W-1:0] floor5_up_reg;
  reg advance5_reg;
  reg [TIME_W-1:0] lower_reg;
  reg [TIME_W-1:0] pick_reg;
  reg [TIME_W-1:0] cap_offset_reg;

  wire arrived = (entry_reach <= base_row_reg);
  wire base_read = (walk_state_reg == WALK_LOAD);
  wire [TIME_W-1:0] predicted = base_time_reg + low_product_reg +
      {high_product_reg, {HALF_W{1'b0}}};
  wire capped = advance4_reg & ($signed(spaced4_reg) > $signed(LAG_STEP));
  wire [TIME_W-1:0] offset_sum = offset_reg + term5_reg;
  wire [TIME_W-1:0] lower_down = lower_reg - LAG_STEP;
  wire keep_floor = first5_reg | ~advance5_reg | ($signed(floor5_up_reg) > $signed(lower_reg));

  assign ring_rd_en  = (stage_valid_reg[0] & arrived) | base_read;
  assign ring_rd_tag = row_tag_reg;
  assign ring_rd_row = base_read ? row_reach_reg : entry_reach;

  always @(posedge clk) begin
    if (stage_valid_reg[0]) begin
      reach1_reg   <= entry_reach;
      arrived1_reg <= arrived;
      ahead1_reg   <= entry_reach - base_row_reg;
      cone1_reg    <= (cone_reach > entry_reach) ? cone_reach - entry_reach : {ROW_W{1'b0}};
    end
    if (stage_valid_reg[1]) begin
      reach2_reg <= reach1_reg;
      arrived2_reg <= arrived1_reg;
      ring2_reg <= ring_rd_data;
      low_product_reg <= {{(TIME_W - HALF_W) {1'b0}}, ahead1_reg[HALF_W-1:0]} * period_reg;
      high_product_reg <= {{(TIME_W - 2 * HALF_W) {1'b0}}, ahead1_reg[ROW_W-1:HALF_W]} *
          period_reg[TIME_W-HALF_W-1:0];
      floor_low_reg <= {{(TIME_W - HALF_W) {1'b0}}, cone1_reg[HALF_W-1:0]} * period_reg;
      floor_high_reg <= {{(TIME_W - 2 * HALF_W) {1'b0}}, cone1_reg[ROW_W-1:HALF_W]} *
          period_reg[TIME_W-HALF_W-1:0];
    end
    if (stage_valid_reg[2]) begin
      reach3_reg <= reach2_reg;
      event3_reg <= arrived2_reg ? ring2_reg : predicted;
      cone3_reg  <= floor_low_reg + {floor_high_reg, {HALF_W{1'b0}}};
    end

    // Row i against row i + 1, which the previous step left behind
    if (walk_state_reg == WALK_LOAD) have_next_reg <= 1'b0;
    if (stage_valid_reg[3]) begin
      spaced4_reg    <= event_next_reg - event3_reg - ROW_TIME;
      advance4_reg   <= have_next_reg & (reach_next_reg == reach3_reg + 1'b1);
      first4_reg     <= ~have_next_reg;
      own_reg        <= event3_reg + lag_reg;
      reach_next_reg <= reach3_reg;
      event_next_reg <= event3_reg;
      have_next_reg  <= 1'b1;
      floor4_reg     <= cone3_reg + floor_offset_reg;
    end
    if (stage_valid_reg[4]) begin
      term5_reg     <= capped ? LAG_STEP : spaced4_reg;
      first5_reg    <= first4_reg;
      advance5_reg  <= advance4_reg;
      floor5_reg    <= floor4_reg;
      floor5_up_reg <= floor4_reg + LAG_STEP;
    end
    if (stage_valid_reg[5]) begin
      offset_reg <= (first5_reg || !offset_sum[TIME_W-1]) ? {TIME_W{1'b0}} : offset_sum;
      lower_reg  <= keep_floor ? floor5_reg : lower_down;
    end
    if (walk_state_reg == WALK_PICK) begin
      pick_reg <= ($signed(lower_reg) > $signed(offset_reg)) ? lower_reg : offset_reg;
      cap_offset_reg <= offset_reg + late_limit_reg;
    end
    if (walk_state_reg == WALK_SUM) target_reg <= own_reg + pick_reg;
  end

  // Late-row rule
  // The pacer lets the lag of row y fall by at most LAG_STEP below that of
  // row y - 1 where the reach advances by one, but holds the row no later
  // than U16(y), the upper bound walked from 16P - LAG_STEP in place of L, so
  // that the rows behind it can still leave W apart within 16P. It gets
  // E(Rc(y)) - E(Rc(y-1)) and U16(y). Row 0 of a frame has no such row.
  // Both bounds take the same steps and start at a zero offset, so U16(y) is
  // E(Rc(y)) + 16P - LAG_STEP plus the upper offset of row y.
  reg prev_valid_reg;
  reg prev_tag_reg;
  reg [ROW_W-1:0] prev_row_reg;
  reg [ROW_W-1:0] prev_reach_reg;
  reg [TIME_W-1:0] prev_base_reg;
  reg step_one_reg;
  reg [TIME_W-1:0] gap_reg;
  reg [TIME_HALF:0] gap_low_reg;
  reg [TIME_W-1:0] cap_reg;

  always @(posedge clk) begin
    if (!rst_n || frame_cancel) prev_valid_reg <= 1'b0;
    else if (free_head) prev_valid_reg <= 1'b1;
    if (free_head) begin
      prev_tag_reg   <= row_tag_reg;
      prev_row_reg   <= row_index_reg;
      prev_reach_reg <= row_reach_reg;
      prev_base_reg  <= event_next_reg;
    end
    // The gap takes two cycles, low half first, as both events are settled
    // once the walk has drained
    if (walk_state_reg == WALK_PICK) begin
      gap_low_reg <= {1'b0, event_next_reg[TIME_HALF-1:0]} - {1'b0, prev_base_reg[TIME_HALF-1:0]};
    end
    if (walk_state_reg == WALK_SUM) begin
      step_one_reg <= prev_valid_reg & (prev_tag_reg == row_tag_reg) &
          (row_index_reg == prev_row_reg + 1'b1) & (row_reach_reg == prev_reach_reg + 1'b1);
      gap_reg <= {event_next_reg[TIME_W-1:TIME_HALF] - prev_base_reg[TIME_W-1:TIME_HALF] -
                  {{(TIME_HALF - 1) {1'b0}}, gap_low_reg[TIME_HALF]}, gap_low_reg[TIME_HALF-1:0]};
      cap_reg <= event_next_reg + cap_offset_reg;
    end
  end

  // Pair bounds
  // They keep rows 0 to 4 and the even rows, so in frames taller than our
  // buffer they need half its depth and a few rows for each frame start to
  // hold every row we hold. In shorter frames they keep fewer rows than we
  // do.
  localparam PAIRS_DEPTH = (IMG_HEIGHT >= DEPTH) ? DEPTH / 2 + 8 : DEPTH;

  gsn_top_pairs #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .DEPTH     (PAIRS_DEPTH)
  ) u_pairs (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .offer_take  (take),
      .offer_tag   (s_ahead_tag),
      .offer_row   (s_ahead_row),
      .offer_reach (s_ahead_reach),
      .offer_room  (pairs_room),
      .frame_cancel(frame_cancel),
      .cancel_tag  (cancel_tag),
      .rows_done0  (rows_done0),
      .rows_done1  (rows_done1),
      .period0     (period0),
      .period1     (period1),
      .ring_rd_en  (pair_rd_en),
      .ring_rd_tag (pair_rd_tag),
      .ring_rd_row (pair_rd_row),
      .ring_rd_data(pair_rd_data),
      .bound_pop   (bound_pop),
      .bound_empty (bound_empty),
      .bound_data  (bound_data)
  );

  // Results in row order
  wire result_push = free_head;

  gsn_top_queue #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH(RESULT_W)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (result_push),
      .push_data({step_one_reg, gap_reg, cap_reg, row_tag_reg, row_index_reg, target_reg,
                  event_next_reg}),
      .full     (result_full),
      .pop      (target_pop),
      .pop_data ({target_late, target_data}),
      .empty    (target_empty)
  );

endmodule
