// Proof harness for the lag targets of gsn_top_target
`include "gsn_defs.vh"

// We drive the target engine with row offers and source row events of two
// frame tags and check every entry it hands the pacer. Entries come in
// raster order with their tags. For a watched output row y the entry's base
// is Ev(y) = E(Rc(y)), the event of its clamped reach. Every entry carries
// U16(y), the upper schedule walked from Ev + 16P - 64, no later than
// Ev(y) + 16P - 64, so U(y) = U16(y) - 16P + 64 + L is no later than
// Ev(y) + L. Its target is the later of U(y) and the floor schedule Lo(y),
// with L = 12P + PACE_CONST and P the line period the events unit reports.
// The late-row flag of the watched row is set exactly where y > 0 and the
// reach advances by one at y, and the gap of every entry is its base less
// the base of the entry before it. The value of Lo(y)
// itself is not checked, because the products of the prediction and of the
// floor's cone term are cut to free values. The pair bounds of
// gsn_top_pairs are a black box here, whose outputs are free, so the engine
// is checked with offers held back at any time and the bounds are checked in
// simulation only.
module gsn_formal_lag #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,

    input                          ahead_valid,
    input  signed [  `GSN_ROW_W:0] ahead_reach,
    input         [           1:0] row_event,
    input         [`GSN_TIME_W-1:0] event_time,
    input         [`GSN_TIME_W-1:0] period0,
    input         [`GSN_TIME_W-1:0] period1,
    input         [`GSN_TIME_W-1:0] ring_other,
    input                          target_pop,

    input                  watch_tag,
    input [`GSN_ROW_W-1:0] watch_row,
    input [`GSN_ROW_W-1:0] watch_source
);

  localparam ROW_W = `GSN_ROW_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam RESULT_W = 1 + ROW_W + 2 * TIME_W;
  localparam LATE_W = 1 + 2 * TIME_W;
  // A walk is longer than a row at one pixel a cycle at this size, so the
  // result queue holds 8 targets
  localparam RESULT_DEPTH = 8;
  localparam RESULT_ADDR_W = 3;
  localparam [TIME_W-1:0] LAG_STEP = `GSN_LAG_STEP;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W:0] ROWS = IMG_HEIGHT;
  localparam [ROW_W-1:0] PERIOD_ROWS = `GSN_PERIOD_ROWS(IMG_HEIGHT);
  localparam [TIME_W-1:0] PACE_CONST = `GSN_PACE_CONST(IMG_WIDTH, NUM_DISP);
  localparam signed [ROW_W:0] LAST_REACH = IMG_HEIGHT - 1;

  // Start in reset, hold the watched row
  reg started_reg = 1'b0;
  reg past_rst_n_reg = 1'b0;
  reg watch_tag_reg;
  reg [ROW_W-1:0] watch_row_reg;
  reg [ROW_W-1:0] watch_source_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    past_rst_n_reg <= rst_n;
    watch_tag_reg <= watch_tag;
    watch_row_reg <= watch_row;
    watch_source_reg <= watch_source;
  end

  wire running = started_reg && rst_n;

  // Row offers
  // Rows are offered in raster order, H to a frame, and frames take tags
  // 0, 1, 0, ... A frame's row 0 is offered only while no more than H rows
  // are offered and not yet taken by the pacer, so every row of the frame
  // before it with the same tag has left the engine, as with at most two
  // frames in flight. Its source rows are cleared in that cycle,
  // which stands for the frame acceptance that comes before it.
  wire ahead_ready;
  wire target_empty;
  wire [RESULT_W-1:0] target_data;
  wire [LATE_W-1:0] target_late;
  reg taken_reg;
  reg [ROW_W-1:0] offer_row_reg;
  reg offer_tag_reg;
  reg [5:0] in_flight_reg;

  wire offer = ahead_valid && ahead_ready;
  wire offer_first = offer && (offer_row_reg == {ROW_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_row_reg <= {ROW_W{1'b0}};
      offer_tag_reg <= 1'b0;
      in_flight_reg <= 6'd0;
    end else begin
      if (offer) begin
        offer_row_reg <= (offer_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : offer_row_reg + 1'b1;
        if (offer_row_reg == LAST_ROW) offer_tag_reg <= ~offer_tag_reg;
      end
      in_flight_reg <= in_flight_reg + {5'd0, offer} - {5'd0, taken_reg};
    end
  end

  // Source row events
  // Each tag counts its source rows up to H. The event of the watched
  // source row is kept with its time.
  reg [ROW_W-1:0] done_reg[0:1];
  reg [TIME_W-1:0] watch_event_reg;
  reg watch_event_seen_reg;

  wire [1:0] clear = {offer_first && offer_tag_reg, offer_first && !offer_tag_reg};

  genvar tag;
  generate
    for (tag = 0; tag < 2; tag = tag + 1) begin : g_tag
      always @(posedge clk) begin
        if (!rst_n || clear[tag]) done_reg[tag] <= {ROW_W{1'b0}};
        else if (row_event[tag]) done_reg[tag] <= done_reg[tag] + 1'b1;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear[watch_tag_reg]) watch_event_seen_reg <= 1'b0;
    else if (row_event[watch_tag_reg] && done_reg[watch_tag_reg] == watch_source_reg)
      watch_event_seen_reg <= 1'b1;
    if (row_event[watch_tag_reg] && !clear[watch_tag_reg] && done_reg[watch_tag_reg] == watch_source_reg)
      watch_event_reg <= event_time;
  end

  // Ring of event times
  // A read of the watched source row returns its event, and any other read
  // returns a free time. The data stays until the next read.
  wire ring_rd_en;
  wire ring_rd_tag;
  wire [ROW_W-1:0] ring_rd_row;
  reg [TIME_W-1:0] ring_data_reg;

  always @(posedge clk) begin
    if (ring_rd_en)
      ring_data_reg <= (ring_rd_tag == watch_tag_reg && ring_rd_row == watch_source_reg &&
          watch_event_seen_reg) ? watch_event_reg : ring_other;
  end

  // Watched output row
  // Its clamped reach is kept when it is offered.
  reg watch_offered_reg;
  reg [ROW_W-1:0] watch_reach_reg;
  wire [ROW_W-1:0] clamped_reach = (ahead_reach < 0) ? {ROW_W{1'b0}} :
      (ahead_reach > LAST_REACH) ? LAST_ROW : ahead_reach[ROW_W-1:0];
  wire offer_watched = offer && offer_tag_reg == watch_tag_reg && offer_row_reg == watch_row_reg;

  always @(posedge clk) begin
    if (!rst_n || (offer_first && offer_tag_reg == watch_tag_reg && !offer_watched))
      watch_offered_reg <= 1'b0;
    else if (offer_watched) watch_offered_reg <= 1'b1;
    if (offer_watched) watch_reach_reg <= clamped_reach;
  end

  // The row before it in its frame, for the late-row flag
  reg before_offered_reg;
  reg [ROW_W-1:0] before_reach_reg;
  wire offer_before = offer && offer_tag_reg == watch_tag_reg && watch_row_reg != {ROW_W{1'b0}} &&
      offer_row_reg == watch_row_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || (offer_first && offer_tag_reg == watch_tag_reg && !offer_before))
      before_offered_reg <= 1'b0;
    else if (offer_before) before_offered_reg <= 1'b1;
    if (offer_before) before_reach_reg <= clamped_reach;
  end

  gsn_top_target #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_target (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        ({TIME_W{1'b0}}),
      .s_ahead_valid(ahead_valid),
      .s_ahead_ready(ahead_ready),
      .s_ahead_row  (offer_row_reg),
      .s_ahead_tag  (offer_tag_reg),
      .s_ahead_reach(ahead_reach),
      .frame_cancel (1'b0),
      .cancel_tag   (1'b0),
      .rows_done0   (done_reg[0]),
      .rows_done1   (done_reg[1]),
      .period0      (period0),
      .period1      (period1),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_tag  (ring_rd_tag),
      .ring_rd_row  (ring_rd_row),
      .ring_rd_data (ring_data_reg),
      .pair_rd_en   (),
      .pair_rd_tag  (),
      .pair_rd_row  (),
      .pair_rd_data (ring_other),
      .target_pop   (target_pop),
      .target_empty (target_empty),
      .target_data  (target_data),
      .target_late  (target_late),
      .bound_pop    (1'b0),
      .bound_empty  (),
      .bound_data   ()
  );

  // Environment
  // A tag has no more than H source rows, and its line period is settled
  // once more than PERIOD_ROWS of them are in, as the events unit gives it.
  // A frame starts only with its tag free of rows, and the pacer pops only
  // a waiting entry.
  reg [TIME_W-1:0] past_period_reg[0:1];
  always @(posedge clk) begin
    past_period_reg[0] <= period0;
    past_period_reg[1] <= period1;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (done_reg[0] == ROWS[ROW_W-1:0] || clear[0]) assume (!row_event[0]);
    if (done_reg[1] == ROWS[ROW_W-1:0] || clear[1]) assume (!row_event[1]);
    if (ahead_valid && offer_row_reg == {ROW_W{1'b0}}) assume (in_flight_reg <= IMG_HEIGHT);
    if (started_reg && past_rst_n_reg && done_reg[0] > PERIOD_ROWS) assume (period0 == past_period_reg[0]);
    if (started_reg && past_rst_n_reg && done_reg[1] > PERIOD_ROWS) assume (period1 == past_period_reg[1]);
    if (target_empty) assume (!target_pop);
    if (started_reg) assume (watch_tag == watch_tag_reg);
    if (started_reg) assume (watch_row == watch_row_reg);
    if (started_reg) assume (watch_source == watch_source_reg);
    assume (watch_row <= LAST_ROW);
    assume (watch_source <= LAST_ROW);
  end

  // Entries out
  // The pacer sees an entry one cycle after its pop.
  reg [ROW_W-1:0] pop_row_reg;
  reg pop_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= 1'b0;
      pop_row_reg <= {ROW_W{1'b0}};
      pop_tag_reg <= 1'b0;
    end else begin
      taken_reg <= target_pop;
      if (target_pop) begin
        pop_row_reg <= (pop_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : pop_row_reg + 1'b1;
        if (pop_row_reg == LAST_ROW) pop_tag_reg <= ~pop_tag_reg;
      end
    end
  end

  wire entry_tag = target_data[RESULT_W-1];
  wire [ROW_W-1:0] entry_row = target_data[RESULT_W-2-:ROW_W];
  wire [TIME_W-1:0] entry_target = target_data[2*TIME_W-1:TIME_W];
  wire [TIME_W-1:0] entry_base = target_data[TIME_W-1:0];
  wire entry_step_one = target_late[2*TIME_W];
  wire [TIME_W-1:0] entry_gap = target_late[2*TIME_W-1:TIME_W];
  wire [TIME_W-1:0] entry_cap = target_late[TIME_W-1:0];
  wire [TIME_W-1:0] entry_period = entry_tag ? period1 : period0;
  wire [TIME_W-1:0] entry_lag = {entry_period[TIME_W-4:0], 3'b000} + {entry_period[TIME_W-3:0], 2'b00} +
      PACE_CONST;
  wire [TIME_W-1:0] entry_late_limit = {entry_period[TIME_W-5:0], 4'b0000} - LAG_STEP;
  wire entry_is_watch = watch_offered_reg && entry_tag == watch_tag_reg && entry_row == watch_row_reg;
  wire entry_watched = entry_is_watch && watch_reach_reg == watch_source_reg;
  wire watch_step_one = watch_row_reg != {ROW_W{1'b0}} && before_offered_reg &&
      watch_reach_reg == before_reach_reg + 1'b1;

  reg [ROW_W-1:0] taken_row_reg;
  reg taken_tag_reg;
  reg [TIME_W-1:0] taken_base_reg;
  reg taken_any_reg;

  always @(posedge clk) begin
    if (target_pop) begin
      taken_row_reg <= pop_row_reg;
      taken_tag_reg <= pop_tag_reg;
    end
    if (!rst_n) taken_any_reg <= 1'b0;
    else if (taken_reg) taken_any_reg <= 1'b1;
    if (taken_reg) taken_base_reg <= entry_base;
  end

  // The walk's upper and lower offsets and its lag of every result, kept
  // beside the result queue. U(y) is the base plus the lag plus the upper
  // offset, which is zero or negative, and Lo(y) the base plus the lag plus
  // the lower offset.
  reg [TIME_W-1:0] offset_ghost_reg[0:RESULT_DEPTH-1];
  reg [TIME_W-1:0] lower_ghost_reg[0:RESULT_DEPTH-1];
  reg [TIME_W-1:0] lag_ghost_reg[0:RESULT_DEPTH-1];
  reg [TIME_W-1:0] taken_offset_reg;
  reg [TIME_W-1:0] taken_lower_reg;
  reg [TIME_W-1:0] taken_lag_reg;

  always @(posedge clk) begin
    if (u_target.u_results.do_push) begin
      offset_ghost_reg[u_target.u_results.wr_addr_reg] <= u_target.offset_reg;
      lower_ghost_reg[u_target.u_results.wr_addr_reg] <= u_target.lower_reg;
      lag_ghost_reg[u_target.u_results.wr_addr_reg] <= u_target.lag_reg;
    end
    if (u_target.u_results.do_pop) begin
      taken_offset_reg <= offset_ghost_reg[u_target.u_results.rd_addr_reg];
      taken_lower_reg <= lower_ghost_reg[u_target.u_results.rd_addr_reg];
      taken_lag_reg <= lag_ghost_reg[u_target.u_results.rd_addr_reg];
    end
  end

  function [TIME_W-1:0] later;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    begin
      later = ($signed(first) > $signed(second)) ? first : second;
    end
  endfunction

  // Properties
  always @(*) begin
    if (running && taken_reg) begin
      // Order
      assert (entry_row == taken_row_reg);
      assert (entry_tag == taken_tag_reg);

      // Upper schedule and target
      assert (taken_lag_reg == entry_lag);
      assert (taken_offset_reg == {TIME_W{1'b0}} || taken_offset_reg[TIME_W-1]);
      assert (entry_cap == entry_base + entry_late_limit + taken_offset_reg);
      assert (entry_target == entry_base + entry_lag + later(taken_lower_reg, taken_offset_reg));

      // Base and late-row fields of the watched row
      if (entry_watched) assert (entry_base == watch_event_reg);
      if (entry_is_watch) assert (entry_step_one == watch_step_one);
      if (taken_any_reg) assert (entry_gap == entry_base - taken_base_reg);
    end
  end

  // Reachability
  always @(*) begin
    if (running) begin
      cover (taken_reg && entry_watched && taken_offset_reg != {TIME_W{1'b0}});
      cover (taken_reg && entry_watched && entry_row == 12'd0);
    end
  end

  // Invariants for the induction
  // Rows are numbered {tag, row} modulo 2H, which holds because H = 8 is a
  // power of two at the proof size and no more than 2H rows are in flight.
  // From the oldest, the rows in flight are the entry taken last, the
  // entries of the result queue, the row at the head of the look-ahead
  // buffer (which the walk works on) and the rows behind it.
  localparam ROW_BITS = $clog2(IMG_HEIGHT);
  localparam INDEX_W = ROW_BITS + 1;
  localparam AHEAD = (IMG_WIDTH < `GSN_PACE_AHEAD_MAX) ? IMG_WIDTH : `GSN_PACE_AHEAD_MAX;
  localparam AHEAD_DEPTH = 1 << $clog2(2 * (AHEAD + `GSN_LOOK_ROWS) + 16);
  localparam AHEAD_ADDR_W = $clog2(AHEAD_DEPTH);
  localparam ENTRY_W = 1 + 2 * ROW_W;

  localparam WALK_IDLE = 4'd0;
  localparam WALK_HEAD = 4'd1;
  localparam WALK_WAIT = 4'd2;
  localparam WALK_LOAD = 4'd3;
  localparam WALK_STEP = 4'd4;
  localparam WALK_DRAIN = 4'd5;
  localparam WALK_PICK = 4'd6;
  localparam WALK_SUM = 4'd7;
  localparam WALK_DONE = 4'd8;

  function [INDEX_W-1:0] index_of;
    input tag_bit;
    input [ROW_W-1:0] row;
    begin
      index_of = {tag_bit, row[ROW_BITS-1:0]};
    end
  endfunction

  wire [3:0] walk_state = u_target.walk_state_reg;
  wire walking = (walk_state != WALK_IDLE);
  wire walk_ending = (walk_state == WALK_PICK) || (walk_state == WALK_SUM) || (walk_state == WALK_DONE);
  wire walk_loaded = (walk_state == WALK_STEP) || (walk_state == WALK_DRAIN) || walk_ending;
  wire [AHEAD_ADDR_W:0] ahead_count = u_target.count_reg;
  wire [RESULT_ADDR_W:0] result_count = u_target.u_results.count_reg;
  wire [INDEX_W-1:0] offer_index = index_of(offer_tag_reg, offer_row_reg);
  wire [INDEX_W-1:0] pop_index = index_of(pop_tag_reg, pop_row_reg);
  wire [INDEX_W-1:0] head_index = pop_index + result_count;
  wire [INDEX_W-1:0] watch_index = index_of(watch_tag_reg, watch_row_reg);
  wire head_watched = watch_offered_reg && head_index == watch_index && watch_reach_reg == watch_source_reg;
  wire [ENTRY_W-1:0] head_entry = u_target.u_buffer.g_array.mem[u_target.head_addr_reg];
  wire [TIME_W-1:0] walk_period = u_target.row_tag_reg ? period1 : period0;
  wire [TIME_W-1:0] walk_late_limit = {u_target.period_reg[TIME_W-5:0], 4'b0000} - LAG_STEP;
  wire head_is_watch = watch_offered_reg && head_index == watch_index;
  wire [INDEX_W-1:0] before_index = watch_index - 1'b1;
  wire before_watched = before_offered_reg && watch_row_reg != {ROW_W{1'b0}} &&
      index_of(u_target.prev_tag_reg, u_target.prev_row_reg) == before_index;
  wire [TIME_W-1:0] g_result_base[0:RESULT_DEPTH-1];
  wire [TIME_W-1:0] popped_base = taken_reg ? entry_base : taken_base_reg;
  wire [TIME_W-1:0] newest_base = (result_count == {(RESULT_ADDR_W + 1) {1'b0}}) ? popped_base :
      g_result_base[result_count[RESULT_ADDR_W-1:0] - 1'b1];
  wire [TIME_W-1:0] walk_lag = {u_target.period_reg[TIME_W-4:0], 3'b000} +
      {u_target.period_reg[TIME_W-3:0], 2'b00} + PACE_CONST;

  // Steps are issued back to back, so the valid stages are one run, and
  // after the last issue the head row is the lowest of them
  wire [5:0] stage_valid = u_target.stage_valid_reg;
  wire [5:0] stage_lowest = stage_valid & (~stage_valid + 1'b1);

  // The head row's place in the step pipeline, and whether it has passed
  // stage 4 and stage 6 in this walk
  reg [5:0] head_stage_reg;
  reg head_past4_reg;
  reg head_past6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_stage_reg <= 6'd0;
      head_past4_reg <= 1'b0;
      head_past6_reg <= 1'b0;
    end else begin
      head_stage_reg <= {head_stage_reg[4:0], u_target.last_issue};
      if (walk_state == WALK_LOAD) head_past4_reg <= 1'b0;
      else if (head_stage_reg[3]) head_past4_reg <= 1'b1;
      if (walk_state == WALK_LOAD) head_past6_reg <= 1'b0;
      else if (head_stage_reg[5]) head_past6_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (running) begin
      // Counts and order
      assert (offer_row_reg <= LAST_ROW);
      assert (pop_row_reg <= LAST_ROW);
      assert (ahead_count <= AHEAD_DEPTH);
      assert (result_count <= RESULT_DEPTH);
      assert (in_flight_reg == ahead_count + result_count + taken_reg);
      if (offer_row_reg == {ROW_W{1'b0}}) assert (in_flight_reg <= 2 * IMG_HEIGHT);
      else assert (in_flight_reg <= IMG_HEIGHT + offer_row_reg);
      assert (offer_index == head_index + ahead_count[INDEX_W-1:0]);
      assert (u_target.wr_addr_reg - u_target.head_addr_reg == ahead_count[AHEAD_ADDR_W-1:0]);
      assert (u_target.u_results.wr_addr_reg - u_target.u_results.rd_addr_reg ==
          result_count[RESULT_ADDR_W-1:0]);
      if (taken_reg) assert (index_of(taken_tag_reg, taken_row_reg) == pop_index - 1'b1);
      if (taken_reg) assert (index_of(target_data[RESULT_W-1], target_data[RESULT_W-2-:ROW_W]) == pop_index - 1'b1);
      if (taken_reg) assert (target_data[RESULT_W-2-:ROW_W] <= LAST_ROW);
      if (taken_reg) assert (done_reg[target_data[RESULT_W-1]] > PERIOD_ROWS);

      // Walk
      if (walking) assert (ahead_count != {(AHEAD_ADDR_W + 1) {1'b0}});
      if (walking) assert (result_count < RESULT_DEPTH);
      if (walking && walk_state != WALK_HEAD) begin
        assert (index_of(u_target.row_tag_reg, u_target.row_index_reg) == head_index);
        assert (u_target.row_index_reg <= LAST_ROW);
        assert (u_target.row_reach_reg == head_entry[ROW_W-1:0]);
      end
      if (walk_state == WALK_HEAD) assert (u_target.entry_data == head_entry);
      if (walk_state == WALK_LOAD || walk_loaded) begin
        assert (u_target.base_row_reg == u_target.row_reach_reg);
        assert (u_target.row_rows_done > u_target.base_row_reg);
        assert (u_target.row_rows_done > PERIOD_ROWS);
        assert (u_target.period_reg == walk_period);
      end
      if (walk_loaded) assert (u_target.lag_reg == walk_lag);
      if (!walk_loaded) assert (head_stage_reg == 6'd0);
      if (walk_state != WALK_STEP && walk_state != WALK_DRAIN) assert (stage_valid == 6'd0);
      if (walk_state == WALK_STEP) assert (head_stage_reg == 6'd0);
      if (walk_state == WALK_STEP) assert (!head_past4_reg && !head_past6_reg);
      if (walk_state == WALK_STEP) assert ((stage_valid & (stage_valid + 1'b1)) == 6'd0);
      if (walk_state == WALK_STEP && u_target.step_reg > u_target.span_reg) assert (stage_valid == 6'd0);
      if (walk_state == WALK_DRAIN) assert (((stage_valid + stage_lowest) & stage_valid) == 6'd0);
      if (walk_state == WALK_DRAIN) assert (head_stage_reg == stage_lowest);
      if (walk_state == WALK_DRAIN) assert (head_past4_reg == (head_stage_reg[5:4] != 2'd0 || stage_valid == 6'd0));
      if (walk_state == WALK_DRAIN) assert (head_past6_reg == (stage_valid == 6'd0));
      assert (walk_state <= WALK_DONE);
      if (walk_ending) assert (head_past6_reg && head_stage_reg == 6'd0);
      if (head_past6_reg) assert (head_past4_reg);
      if (head_past4_reg) assert (u_target.own_reg == u_target.event_next_reg + u_target.lag_reg);
      if (head_past6_reg) assert (u_target.offset_reg == {TIME_W{1'b0}} || u_target.offset_reg[TIME_W-1]);
      if (walk_loaded) assert (u_target.late_limit_reg == walk_late_limit);
      if (walk_state == WALK_SUM) begin
        assert (u_target.gap_low_reg == {1'b0, u_target.event_next_reg[TIME_W/2-1:0]} -
            {1'b0, u_target.prev_base_reg[TIME_W/2-1:0]});
      end
      if (walk_state == WALK_SUM || walk_state == WALK_DONE) begin
        assert (u_target.pick_reg == later(u_target.lower_reg, u_target.offset_reg));
        assert (u_target.cap_offset_reg == u_target.offset_reg + u_target.late_limit_reg);
      end
      if (walk_state == WALK_DONE) begin
        assert (u_target.target_reg == u_target.own_reg + u_target.pick_reg);
        assert (u_target.cap_reg == u_target.event_next_reg + u_target.cap_offset_reg);
        if (u_target.prev_valid_reg) assert (u_target.gap_reg == u_target.event_next_reg - u_target.prev_base_reg);
        if (head_is_watch) assert (u_target.step_one_reg == watch_step_one);
      end

      // The row walked before the head
      if (u_target.prev_valid_reg) begin
        assert (index_of(u_target.prev_tag_reg, u_target.prev_row_reg) == head_index - 1'b1);
        assert (u_target.prev_row_reg <= LAST_ROW);
        assert (u_target.prev_base_reg == newest_base);
        if (before_watched) assert (u_target.prev_reach_reg == before_reach_reg);
      end else begin
        assert (head_index == {INDEX_W{1'b0}} && result_count == {(RESULT_ADDR_W + 1) {1'b0}} && !taken_reg &&
            !taken_any_reg);
      end
      if (offer_tag_reg == watch_tag_reg && offer_row_reg != {ROW_W{1'b0}})
        assert (watch_offered_reg == (offer_row_reg > watch_row_reg));
      if (watch_row_reg != {ROW_W{1'b0}} && offer_tag_reg == watch_tag_reg && offer_row_reg != {ROW_W{1'b0}})
        assert (before_offered_reg == (offer_row_reg >= watch_row_reg));
      else if (watch_row_reg != {ROW_W{1'b0}})
        assert (before_offered_reg == watch_offered_reg);
      if (head_is_watch && walking && walk_state != WALK_HEAD) assert (u_target.row_reach_reg == watch_reach_reg);
      if (taken_reg || taken_any_reg) assert (u_target.prev_valid_reg);

      // The watched source row
      assert (watch_event_seen_reg == (done_reg[watch_tag_reg] > watch_source_reg));
      assert (done_reg[0] <= ROWS[ROW_W-1:0]);
      assert (done_reg[1] <= ROWS[ROW_W-1:0]);

      // The head row through the step pipeline
      if (walk_loaded && head_watched) begin
        assert (u_target.row_reach_reg == watch_source_reg);
        if (head_stage_reg[0]) assert (u_target.entry_data[ROW_W-1:0] == watch_source_reg);
        if (head_stage_reg[1]) assert (u_target.reach1_reg == watch_source_reg && u_target.arrived1_reg);
        if (head_stage_reg[1]) assert (ring_data_reg == watch_event_reg);
        if (head_stage_reg[2]) assert (u_target.ring2_reg == watch_event_reg && u_target.arrived2_reg);
        if (head_stage_reg[3]) assert (u_target.event3_reg == watch_event_reg);
        if (head_past4_reg) assert (u_target.event_next_reg == watch_event_reg);
      end
    end
  end

  // Every look-ahead entry holds the row of its place, and the watched
  // row's entry its clamped reach. No more than 2H are in flight.
  genvar place;
  generate
    for (place = 0; place < 2 * IMG_HEIGHT; place = place + 1) begin : g_ahead
      wire [AHEAD_ADDR_W-1:0] address = u_target.head_addr_reg + place;
      wire [ENTRY_W-1:0] entry = u_target.u_buffer.g_array.mem[address];
      wire [INDEX_W-1:0] index = head_index + place;

      always @(*) begin
        if (running && place < ahead_count) begin
          assert (index_of(entry[ENTRY_W-1], entry[ENTRY_W-2-:ROW_W]) == index);
          assert (entry[ENTRY_W-2-:ROW_W] <= LAST_ROW);
          assert (entry[ROW_W-1:0] <= LAST_ROW);
          if (watch_offered_reg && index == watch_index) assert (entry[ROW_W-1:0] == watch_reach_reg);
          if (before_offered_reg && watch_row_reg != {ROW_W{1'b0}} && index == before_index)
            assert (entry[ROW_W-1:0] == before_reach_reg);
        end
      end
    end

    // Every result holds the row of its place, and the watched row's
    // result its base and a target within the bound
    for (place = 0; place < RESULT_DEPTH; place = place + 1) begin : g_result
      wire [RESULT_ADDR_W-1:0] address = u_target.u_results.rd_addr_reg + place;
      wire [RESULT_W-1:0] result = u_target.u_results.u_ram.g_array.mem[address];
      wire [INDEX_W-1:0] index = pop_index + place;
      wire [TIME_W-1:0] period = result[RESULT_W-1] ? period1 : period0;
      wire [TIME_W-1:0] lag = {period[TIME_W-4:0], 3'b000} + {period[TIME_W-3:0], 2'b00} + PACE_CONST;
      wire [RESULT_W+LATE_W-1:0] full_result = u_target.u_results.u_ram.g_array.mem[address];
      wire [TIME_W-1:0] offset = offset_ghost_reg[address];
      wire [TIME_W-1:0] lower = lower_ghost_reg[address];
      wire [TIME_W-1:0] walked_lag = lag_ghost_reg[address];
      wire [TIME_W-1:0] late_limit = {period[TIME_W-5:0], 4'b0000} - LAG_STEP;
      wire [TIME_W-1:0] base = result[TIME_W-1:0];
      wire [TIME_W-1:0] before_base = (place == 0) ? popped_base : g_result_base[place-1];
      assign g_result_base[place] = base;

      always @(*) begin
        if (running && place < result_count) begin
          assert (index_of(result[RESULT_W-1], result[RESULT_W-2-:ROW_W]) == index);
          assert (result[RESULT_W-2-:ROW_W] <= LAST_ROW);
          assert (done_reg[result[RESULT_W-1]] > PERIOD_ROWS);
          assert (walked_lag == lag);
          assert (offset == {TIME_W{1'b0}} || offset[TIME_W-1]);
          assert (full_result[TIME_W-1+RESULT_W:RESULT_W] == base + late_limit + offset);
          assert (result[2*TIME_W-1:TIME_W] == base + lag + later(lower, offset));
          if (place != 0 || taken_reg || taken_any_reg)
            assert (full_result[2*TIME_W-1+RESULT_W:TIME_W+RESULT_W] == base - before_base);
          if (watch_offered_reg && index == watch_index) assert (full_result[RESULT_W+LATE_W-1] == watch_step_one);
          if (watch_offered_reg && index == watch_index && watch_reach_reg == watch_source_reg) begin
            assert (result[TIME_W-1:0] == watch_event_reg);
            assert (watch_event_seen_reg);
          end
        end
      end
    end
  endgenerate

endmodule
