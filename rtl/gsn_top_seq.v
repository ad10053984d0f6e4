`include "gsn_defs.vh"

// Row sequencer. Rectified rows start one at a time once their reach is known
// on both eyes, both eyes have begun the source row of the pair reach, and the
// census has a free ring row. The rectifiers answer the reach only for rows
// decided from their own grid rows or fallen back as underruns. Pairs
// start once their look-ahead row has started and the census is idle. Pairs
// whose look-ahead row lies past the frame also wait for the event of source
// row Rc(2p) + 4, which past the frame is virtual, the frame's last row event
// plus whole line periods.
module gsn_top_seq #(
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,
    input pipe_en,

    input [`GSN_TIME_W-1:0] cycle,
    input                   frame_paired,

    input [ `GSN_ROW_W-1:0] rows_done0,
    input [ `GSN_ROW_W-1:0] rows_done1,
    input [`GSN_TIME_W-1:0] last_event0,
    input [`GSN_TIME_W-1:0] last_event1,
    input [`GSN_TIME_W-1:0] period0,
    input [`GSN_TIME_W-1:0] period1,

    output        [`GSN_ROW_W-1:0] reach_row,
    output                         reach_tag,
    input                          reach_valid_left,
    input  signed [  `GSN_ROW_W:0] reach_left,
    input                          row_busy_left,
    input                          source_begun_left,
    input                          reach_valid_right,
    input  signed [  `GSN_ROW_W:0] reach_right,
    input                          row_busy_right,
    input                          source_begun_right,

    output                  row_start,
    output [`GSN_ROW_W-1:0] row_index,
    output                  row_tag,

    input                   row_free,
    input                   census_idle,
    output                  pair_start,
    output [`GSN_ROW_W-1:0] pair_index,
    output                  pair_tag,

    input                          queue_full,
    output                         queue_push,
    output                         queue_tag,
    output        [`GSN_ROW_W-1:0] queue_row,
    output signed [          12:0] queue_reach
);

  localparam ROW_W = `GSN_ROW_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam REACH_W = 13;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W:0] LOOK_AHEAD = 4;
  localparam [ROW_W-1:0] LAST_PAIR = (IMG_HEIGHT + 1) / 2 - 1;
  localparam [ROW_W-1:0] TAIL_FIRST = IMG_HEIGHT - 4;
  localparam signed [REACH_W-1:0] LAST_REACH = IMG_HEIGHT - 1;

  // Enabled cycles to wait after a start before the unit status and our own
  // compare stages can be trusted again
  localparam QUIET_W = 3;
  localparam [QUIET_W-1:0] QUIET = 3'd4;

  // Census status
  // Registered to keep the census out of our start paths. Both flags only
  // drop because of our own starts, which the quiet counts cover.
  reg row_free_reg;
  reg census_idle_reg;
  always @(posedge clk) begin
    row_free_reg <= row_free;
    census_idle_reg <= census_idle;
  end

  // Rectifier rows
  reg [1:0] ready_frames_reg;
  reg rect_active_reg;
  reg rect_tag_reg;
  reg [ROW_W-1:0] rect_row_reg;
  reg [1:0] rect_frame_reg;
  reg [QUIET_W-1:0] rect_quiet_reg;

  reg reach_match_reg;
  reg signed [REACH_W-1:0] reach_max_reg;
  reg need_match_reg;
  reg signed [REACH_W-1:0] need_reach_reg;
  reg source_ok_reg;
  reg signed [REACH_W-1:0] start_reach_reg;

  wire busy = row_busy_left | row_busy_right;
  wire enter_frame = ~rect_active_reg & (ready_frames_reg != 2'd0);
  wire rect_go = rect_active_reg & (rect_quiet_reg == QUIET) & source_ok_reg & row_free_reg &
      pipe_en & ~queue_full;
  wire rect_frame_end = rect_go & (rect_row_reg == LAST_ROW);

  // Reach of the next row and whether both eyes have begun its source row.
  // Both rectifiers answer our query for the next row, and each says two
  // cycles later whether it has taken a pixel of the row at the larger reach.
  assign reach_row = rect_row_reg;
  assign reach_tag = rect_tag_reg;

  always @(posedge clk) begin
    reach_match_reg <= reach_valid_left & reach_valid_right;
    reach_max_reg   <= (reach_left > reach_right) ? reach_left : reach_right;

    need_match_reg  <= reach_match_reg;
    need_reach_reg  <= reach_max_reg;

    source_ok_reg   <= need_match_reg & source_begun_left & source_begun_right;
    start_reach_reg <= need_reach_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_frames_reg <= 2'd0;
      rect_active_reg <= 1'b0;
      rect_tag_reg <= 1'b0;
      rect_row_reg <= {ROW_W{1'b0}};
      rect_frame_reg <= 2'd0;
      rect_quiet_reg <= {QUIET_W{1'b0}};
    end else begin
      ready_frames_reg <= ready_frames_reg + {1'b0, frame_paired} - {1'b0, enter_frame};

      if (enter_frame) rect_active_reg <= 1'b1;
      else if (rect_frame_end) rect_active_reg <= 1'b0;

      if (rect_frame_end) begin
        rect_row_reg   <= {ROW_W{1'b0}};
        rect_tag_reg   <= ~rect_tag_reg;
        rect_frame_reg <= rect_frame_reg + 1'b1;
      end else if (rect_go) begin
        rect_row_reg <= rect_row_reg + 1'b1;
      end

      if (rect_go || enter_frame || busy) rect_quiet_reg <= {QUIET_W{1'b0}};
      else if (pipe_en && rect_quiet_reg != QUIET) rect_quiet_reg <= rect_quiet_reg + 1'b1;
    end
  end

  // Clamped reach of the last four rows by frame tag, for the pairs past the frame
  // The next frame's last rows may start before this frame's last pairs, so each
  // tag keeps its own. A tag's next frame is accepted only after this one has left.
  reg [ROW_W-1:0] tail_reach_reg[0:7];
  wire [1:0] tail_slot = rect_row_reg[1:0] - TAIL_FIRST[1:0];
  wire [ROW_W-1:0] start_row = (start_reach_reg < 0) ? {ROW_W{1'b0}} :
      (start_reach_reg > LAST_REACH) ? LAST_ROW : start_reach_reg[ROW_W-1:0];

  always @(posedge clk) begin
    if (rect_go && rect_row_reg >= TAIL_FIRST) begin
      tail_reach_reg[{rect_tag_reg, tail_slot}] <= start_row;
    end
  end

  // Starts go out in the decision cycle, so a unit sees its start together
  // with the pipe_en that allowed it.
  assign row_start = rect_go;
  assign row_index = rect_row_reg;
  assign row_tag = rect_tag_reg;
  assign queue_push = rect_go;
  assign queue_tag = rect_tag_reg;
  assign queue_row = rect_row_reg;
  assign queue_reach = start_reach_reg;

  // Pairs
  reg pair_tag_reg;
  reg [1:0] pair_frame_reg;
  reg [ROW_W-1:0] pair_reg;
  reg [QUIET_W-1:0] pair_quiet_reg;
  reg [ROW_W:0] ahead_row_reg;
  reg [ROW_W-1:0] pair_need_reg;
  reg pair_virtual_reg;
  reg [ROW_W:0] tail_source_reg;
  reg tail_known_reg;
  reg source_real_reg;
  reg source_in_reg;
  reg rows_ok_reg;

  reg [2:0] virtual_need_reg;
  reg need_known_reg;
  reg [TIME_W-1:0] frame_event_reg;
  reg [TIME_W-1:0] frame_period_reg;
  reg frame_done_reg;
  reg [TIME_W-1:0] virtual_time_reg;
  reg time_known_reg;
  reg virtual_reached_reg;

  wire [ROW_W-1:0] pair_rows_done = pair_tag_reg ? rows_done1 : rows_done0;
  wire [TIME_W-1:0] pair_last_event = pair_tag_reg ? last_event1 : last_event0;
  wire [TIME_W-1:0] pair_period = pair_tag_reg ? period1 : period0;
  wire frame_complete = (pair_rows_done == LAST_ROW + 1'b1);

  wire [ROW_W:0] pair_row = {pair_reg, 1'b0};
  wire [1:0] pair_slot = pair_row[1:0] - TAIL_FIRST[1:0];
  wire source_ok = source_real_reg ? source_in_reg : virtual_reached_reg;
  wire pair_go = (pair_quiet_reg == QUIET) & rows_ok_reg & census_idle_reg & pipe_en &
      (~pair_virtual_reg | source_ok);
  wire pair_frame_end = pair_go & (pair_reg == LAST_PAIR);

  // Look-ahead row 2p + 4 of the pair and, past the frame, the source row
  // Rc(2p) + 4 it waits for and how many line periods that lies past the
  // frame. A map that shrinks the image reaches the last source row late, so
  // its bottom pairs must not wait for virtual rows counted from the output
  // row. With an odd H, row 2p of the last pair is the frame's last row, whose
  // reach is written only as that row starts. Its slot is taken as unknown
  // until then, so the pair never starts on an older frame's reach.
  always @(posedge clk) begin
    ahead_row_reg <= pair_row + LOOK_AHEAD;
    tail_source_reg <= {1'b0, tail_reach_reg[{pair_tag_reg, pair_slot}]} + LOOK_AHEAD;
    tail_known_reg <= (rect_frame_reg != pair_frame_reg) | ({1'b0, rect_row_reg} > pair_row);

    pair_virtual_reg <= (ahead_row_reg > {1'b0, LAST_ROW});
    pair_need_reg <= (ahead_row_reg > {1'b0, LAST_ROW}) ? LAST_ROW : ahead_row_reg[ROW_W-1:0];
    source_real_reg <= (tail_source_reg <= {1'b0, LAST_ROW});
    source_in_reg <= tail_known_reg & ({1'b0, pair_rows_done} > tail_source_reg);
    virtual_need_reg <= tail_source_reg[2:0] - LAST_ROW[2:0];
    need_known_reg <= tail_known_reg;

    rows_ok_reg <= (rect_frame_reg != pair_frame_reg) | (rect_row_reg > pair_need_reg);
  end

  // Virtual event, E(H-1) plus the 1 to 4 line periods of the need
  // Every pair takes its own need from E(H-1), because a pair may need fewer
  // periods than the pair before it. The frame's event, period and row count
  // are registered first, to keep the neighbours' ports out of the adder.
  wire [TIME_W-1:0] period_even = virtual_need_reg[2] ? frame_period_reg << 2 :
      virtual_need_reg[1] ? frame_period_reg << 1 : {TIME_W{1'b0}};
  wire [TIME_W-1:0] period_odd = virtual_need_reg[0] ? frame_period_reg : {TIME_W{1'b0}};

  always @(posedge clk) begin
    frame_event_reg <= pair_last_event;
    frame_period_reg <= pair_period;
    frame_done_reg <= frame_complete;

    virtual_time_reg <= frame_event_reg + period_even + period_odd;
    time_known_reg <= need_known_reg & frame_done_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) virtual_reached_reg <= 1'b0;
    else virtual_reached_reg <= time_known_reg & ~pair_go &
        ~`GSN_WRAP_BEFORE(cycle, virtual_time_reg, TIME_W);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_tag_reg <= 1'b0;
      pair_frame_reg <= 2'd0;
      pair_reg <= {ROW_W{1'b0}};
      pair_quiet_reg <= {QUIET_W{1'b0}};
    end else begin

      if (pair_frame_end) begin
        pair_reg <= {ROW_W{1'b0}};
        pair_tag_reg <= ~pair_tag_reg;
        pair_frame_reg <= pair_frame_reg + 1'b1;
      end else if (pair_go) begin
        pair_reg <= pair_reg + 1'b1;
      end

      if (pair_go) pair_quiet_reg <= {QUIET_W{1'b0}};
      else if (pipe_en && pair_quiet_reg != QUIET) pair_quiet_reg <= pair_quiet_reg + 1'b1;
    end
  end

  assign pair_start = pair_go;
  assign pair_index = pair_reg;
  assign pair_tag   = pair_tag_reg;

endmodule
