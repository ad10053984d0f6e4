`include "gsn_defs.vh"

// Output buffer and pacer. Words from gsn_refine fill a two-row buffer in
// raster order. For every row we look up E(r(y) + 12), real or virtual, and
// let its first pixel go no earlier than that event plus 4W + 4D + 1026
// cycles. Pixels then leave at most one every two cycles, so an on-time row
// ends exactly at its deadline and a late one follows the previous row back to
// back.
module gsn_top_pacer #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,

    input [`GSN_TIME_W-1:0] cycle,

    input                    s_out_valid,
    output                   s_out_ready,
    input  [`GSN_WORD_W-1:0] s_out_word,

    input                          queue_empty,
    output                         queue_pop,
    input                          queue_tag,
    input         [`GSN_ROW_W-1:0] queue_row,
    input  signed [          12:0] queue_reach,

    input  [ `GSN_ROW_W-1:0] rows_done0,
    input  [ `GSN_ROW_W-1:0] rows_done1,
    input  [`GSN_TIME_W-1:0] last_event0,
    input  [`GSN_TIME_W-1:0] last_event1,
    input  [`GSN_TIME_W-1:0] period0,
    input  [`GSN_TIME_W-1:0] period1,
    output                   ring_rd_en,
    output                   ring_rd_tag,
    output [ `GSN_ROW_W-1:0] ring_rd_row,
    input  [`GSN_TIME_W-1:0] ring_rd_data,

    output [`GSN_WORD_W-1:0] m_axis_out_tdata,
    output                   m_axis_out_tvalid,
    input                    m_axis_out_tready,
    output                   m_axis_out_tuser,
    output                   m_axis_out_tlast,

    output                   map_valid,
    output [`GSN_WORD_W-1:0] map_word,
    output [ `GSN_ROW_W-1:0] map_row,
    output [ `GSN_COL_W-1:0] map_col,
    output                   map_tag,

    output reg                   row_lag_valid,
    output reg [`GSN_TIME_W-1:0] row_lag,
    output reg                   frame_done,
    output reg                   frame_done_tag
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam WORD_W = `GSN_WORD_W;
  localparam REACH_W = 13;
  localparam PACE_W = REACH_W + 1;
  localparam BUFFER_WORDS = 2 * IMG_WIDTH;
  localparam ADDR_W = $clog2(BUFFER_WORDS);
  localparam COUNT_W = $clog2(BUFFER_WORDS + 1);
  localparam [ADDR_W-1:0] LAST_ADDR = BUFFER_WORDS - 1;
  localparam [COUNT_W-1:0] FULL_COUNT = BUFFER_WORDS;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W:0] ROWS = IMG_HEIGHT;
  localparam signed [REACH_W-1:0] LAST_REACH = IMG_HEIGHT - 1;
  localparam signed [PACE_W-1:0] LOOK_ROWS = `GSN_LOOK_ROWS;
  localparam signed [PACE_W-1:0] LAST_PACE_ROW = IMG_HEIGHT - 1;
  localparam [PACE_W-1:0] LAST_ROW_STEPS = IMG_HEIGHT - 1;

  // First pixel of a row at E(r(y) + 12) + PACE_DELAY - 2 (W - 1). We keep
  // the start minus two, because the compare is registered and tvalid is too.
  localparam [TIME_W-1:0] START_OFFSET = 4 * IMG_WIDTH + 4 * NUM_DISP + `GSN_PACE_MARGIN;

  function cycle_before;
    input [TIME_W-1:0] now;
    input [TIME_W-1:0] mark;
    reg [TIME_W-1:0] difference;
    begin
      difference   = now - mark;
      cycle_before = difference[TIME_W-1];
    end
  endfunction

  // Buffer fill
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg loaded_reg;

  wire fill = s_out_valid & s_out_ready;
  wire read_word = rst_n & ~loaded_reg & (count_reg != {COUNT_W{1'b0}});
  wire [WORD_W-1:0] buffer_word;

  assign s_out_ready = rst_n & (count_reg != FULL_COUNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_reg <= {ADDR_W{1'b0}};
      rd_addr_reg <= {ADDR_W{1'b0}};
      count_reg   <= {COUNT_W{1'b0}};
    end else begin
      if (fill) wr_addr_reg <= (wr_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_addr_reg + 1'b1;
      if (read_word)
        rd_addr_reg <= (rd_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_addr_reg + 1'b1;
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, fill} - {{(COUNT_W - 1) {1'b0}}, read_word};
    end
  end

  // The read data holds the word being offered, so it drives tdata directly.
  gsn_ram_1r1w #(
      .DEPTH(BUFFER_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (fill),
      .wr_addr(wr_addr_reg),
      .wr_data(s_out_word),
      .rd_en  (read_word),
      .rd_addr(rd_addr_reg),
      .rd_data(buffer_word)
  );

  // Row schedule
  localparam SCHED_IDLE = 3'd0;
  localparam SCHED_TAKE = 3'd1;
  localparam SCHED_LAG = 3'd2;
  localparam SCHED_LAG_TAKE = 3'd3;
  localparam SCHED_WAIT = 3'd4;
  localparam SCHED_START_TAKE = 3'd5;
  localparam SCHED_MULTIPLY = 3'd6;

  reg [2:0] sched_state_reg;
  reg entry_tag_reg;
  reg [ROW_W-1:0] entry_row_reg;
  reg [ROW_W-1:0] lag_row_reg;
  reg [PACE_W-1:0] pace_row_reg;
  reg pace_virtual_reg;
  reg [PACE_W-1:0] steps_reg;
  reg [TIME_W-1:0] step_reg;
  reg [TIME_W-1:0] start_acc_reg;

  reg sched_valid_reg;
  reg sched_tag_reg;
  reg [ROW_W-1:0] sched_row_reg;
  reg [TIME_W-1:0] sched_start_reg;
  reg [TIME_W-1:0] sched_lag_base_reg;
  reg start_ok_reg;

  wire [ROW_W-1:0] entry_rows_done = entry_tag_reg ? rows_done1 : rows_done0;
  wire [TIME_W-1:0] entry_last_event = entry_tag_reg ? last_event1 : last_event0;
  wire [TIME_W-1:0] entry_period = entry_tag_reg ? period1 : period0;
  wire entry_real_ready = ({2'b00, entry_rows_done} > pace_row_reg);
  wire entry_frame_done = ({1'b0, entry_rows_done} == ROWS);

  wire signed [PACE_W-1:0] pace_reach = queue_reach + LOOK_ROWS;
  wire sched_load = (sched_state_reg == SCHED_START_TAKE) ||
      (sched_state_reg == SCHED_MULTIPLY && steps_reg == {PACE_W{1'b0}});
  wire [TIME_W-1:0] sched_start_next = (sched_state_reg == SCHED_START_TAKE) ?
      ring_rd_data + START_OFFSET : start_acc_reg;

  assign queue_pop = (sched_state_reg == SCHED_IDLE) & ~sched_valid_reg & ~queue_empty;
  assign ring_rd_en = (sched_state_reg == SCHED_LAG) ||
      (sched_state_reg == SCHED_WAIT && !pace_virtual_reg && entry_real_ready);
  assign ring_rd_tag = entry_tag_reg;
  assign ring_rd_row = (sched_state_reg == SCHED_LAG) ? lag_row_reg : pace_row_reg[ROW_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_state_reg <= SCHED_IDLE;
    end else begin
      case (sched_state_reg)
        SCHED_IDLE: if (queue_pop) sched_state_reg <= SCHED_TAKE;
        SCHED_TAKE: sched_state_reg <= SCHED_LAG;
        SCHED_LAG: sched_state_reg <= SCHED_LAG_TAKE;
        SCHED_LAG_TAKE: sched_state_reg <= SCHED_WAIT;
        SCHED_WAIT: begin
          if (pace_virtual_reg && entry_frame_done) sched_state_reg <= SCHED_MULTIPLY;
          else if (!pace_virtual_reg && entry_real_ready) sched_state_reg <= SCHED_START_TAKE;
        end
        SCHED_START_TAKE: sched_state_reg <= SCHED_IDLE;
        SCHED_MULTIPLY: if (steps_reg == {PACE_W{1'b0}}) sched_state_reg <= SCHED_IDLE;
        default: sched_state_reg <= SCHED_IDLE;
      endcase
    end
  end

  // Entry rows. The lag is measured from E(min(max(r, 0), H - 1)) and the
  // schedule from E(r + 12), where a negative row counts as row 0.
  always @(posedge clk) begin
    if (sched_state_reg == SCHED_TAKE) begin
      entry_tag_reg <= queue_tag;
      entry_row_reg <= queue_row;
      if (queue_reach < 0) lag_row_reg <= {ROW_W{1'b0}};
      else if (queue_reach > LAST_REACH) lag_row_reg <= LAST_ROW;
      else lag_row_reg <= queue_reach[ROW_W-1:0];
      pace_row_reg <= (pace_reach < 0) ? {PACE_W{1'b0}} : $unsigned(pace_reach);
    end
    if (sched_state_reg == SCHED_LAG) begin
      pace_virtual_reg <= ($signed(pace_row_reg) > LAST_PACE_ROW);
      steps_reg <= pace_row_reg - LAST_ROW_STEPS;
    end
    if (sched_state_reg == SCHED_LAG_TAKE) begin
      sched_lag_base_reg <= ring_rd_data;
    end

    // Virtual event E(H-1) + k P by shift and add, one bit of k a cycle
    if (sched_state_reg == SCHED_WAIT) begin
      start_acc_reg <= entry_last_event + START_OFFSET;
      step_reg <= entry_period;
    end else if (sched_state_reg == SCHED_MULTIPLY && steps_reg != {PACE_W{1'b0}}) begin
      if (steps_reg[0]) start_acc_reg <= start_acc_reg + step_reg;
      step_reg  <= {step_reg[TIME_W-2:0], 1'b0};
      steps_reg <= {1'b0, steps_reg[PACE_W-1:1]};
    end

    if (sched_load) begin
      sched_tag_reg   <= entry_tag_reg;
      sched_row_reg   <= entry_row_reg;
      sched_start_reg <= sched_start_next;
    end
  end

  // Drain
  reg tvalid_reg;
  reg tuser_reg;
  reg tlast_reg;
  reg [COL_W-1:0] col_reg;
  reg [ROW_W-1:0] out_row_reg;
  reg out_tag_reg;
  reg cur_tag_reg;
  reg [ROW_W-1:0] cur_row_reg;
  reg [TIME_W-1:0] cur_lag_base_reg;

  wire handshake = tvalid_reg & m_axis_out_tready;
  wire col_first = (col_reg == {COL_W{1'b0}});
  wire col_last = (col_reg == LAST_COL);
  wire first_ok = sched_valid_reg & start_ok_reg;
  wire word_ready = loaded_reg | read_word;
  wire offer = ~tvalid_reg & word_ready & (~col_first | first_ok);
  wire take_sched = handshake & col_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_valid_reg <= 1'b0;
      start_ok_reg <= 1'b0;
      loaded_reg <= 1'b0;
      tvalid_reg <= 1'b0;
      col_reg <= {COL_W{1'b0}};
    end else begin
      if (sched_load) sched_valid_reg <= 1'b1;
      else if (take_sched) sched_valid_reg <= 1'b0;

      start_ok_reg <= sched_valid_reg & ~take_sched & ~cycle_before(cycle, sched_start_reg);

      if (handshake) loaded_reg <= 1'b0;
      else if (read_word) loaded_reg <= 1'b1;

      // One idle cycle after every beat sets the two-cycle pixel period
      if (handshake) tvalid_reg <= 1'b0;
      else if (offer) tvalid_reg <= 1'b1;

      if (handshake) col_reg <= col_last ? {COL_W{1'b0}} : col_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (offer) begin
      tuser_reg   <= col_first & (sched_row_reg == {ROW_W{1'b0}});
      tlast_reg   <= col_last;
      out_row_reg <= col_first ? sched_row_reg : cur_row_reg;
      out_tag_reg <= col_first ? sched_tag_reg : cur_tag_reg;
    end
    if (take_sched) begin
      cur_tag_reg <= sched_tag_reg;
      cur_row_reg <= sched_row_reg;
      cur_lag_base_reg <= sched_lag_base_reg;
    end
  end

  assign m_axis_out_tdata = buffer_word;
  assign m_axis_out_tvalid = tvalid_reg & rst_n;
  assign m_axis_out_tuser = tuser_reg;
  assign m_axis_out_tlast = tlast_reg;

  assign map_valid = handshake;
  assign map_word = buffer_word;
  assign map_row = out_row_reg;
  assign map_col = col_reg;
  assign map_tag = out_tag_reg;

  // Row lag and frame end
  wire row_end = handshake & col_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_lag_valid <= 1'b0;
      frame_done <= 1'b0;
    end else begin
      row_lag_valid <= row_end;
      frame_done <= row_end & (cur_row_reg == LAST_ROW);
    end
    if (row_end) begin
      row_lag <= cycle - cur_lag_base_reg;
      frame_done_tag <= cur_tag_reg;
    end
  end

endmodule
