`include "gsn_defs.vh"

// Output buffer and pacer. Words from gsn_refine fill a buffer of a few rows
// in raster order. Each row takes its lag target B(y) from gsn_top_target and
// lets its first pixel go no earlier than B(y) - 2 (W - 1). Pixels then leave
// at most one every two cycles, so an on-time row ends exactly at its target
// and a late one follows the previous row back to back.
module gsn_top_pacer #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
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

    input                                   target_empty,
    output                                  target_pop,
    input  [1+`GSN_ROW_W+2*`GSN_TIME_W-1:0] target_data,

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
  localparam BUFFER_WORDS = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;
  localparam ADDR_W = $clog2(BUFFER_WORDS);
  localparam COUNT_W = $clog2(BUFFER_WORDS + 1);
  localparam [ADDR_W-1:0] LAST_ADDR = BUFFER_WORDS - 1;
  localparam [COUNT_W-1:0] FULL_COUNT = BUFFER_WORDS;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;

  // We keep the first pixel's cycle minus two, B(y) - 2W, because the compare
  // is registered and tvalid is too.
  localparam [TIME_W-1:0] START_OFFSET = 2 * IMG_WIDTH;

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
  // An accepted word is written a cycle later from a register, because the
  // write data reaches every tile of the buffer. count_reg counts it from
  // acceptance, for the ready, and stored_reg from its write, for the reads.
  // Both addresses also reach every tile, so each is loaded from a counter one
  // word ahead, which alone carries the increment and the wrap compare.
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] wr_ahead_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [ADDR_W-1:0] rd_ahead_reg;
  reg [COUNT_W-1:0] count_reg;
  // Always count_reg - write_reg, kept so the read enable to every tile is one zero test
  reg [COUNT_W-1:0] stored_reg;
  reg write_reg;
  reg [WORD_W-1:0] write_word_reg;
  reg loaded_reg;

  wire fill = s_out_valid & s_out_ready;

  // No write in reset, where write_reg still holds what it had before it
  wire buffer_write = rst_n & write_reg;
  wire read_word = rst_n & ~loaded_reg & (stored_reg != {COUNT_W{1'b0}});
  wire [WORD_W-1:0] buffer_word;

  assign s_out_ready = rst_n & (count_reg != FULL_COUNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_reg  <= {ADDR_W{1'b0}};
      wr_ahead_reg <= {{(ADDR_W - 1) {1'b0}}, 1'b1};
      rd_addr_reg  <= {ADDR_W{1'b0}};
      rd_ahead_reg <= {{(ADDR_W - 1) {1'b0}}, 1'b1};
      count_reg    <= {COUNT_W{1'b0}};
      stored_reg   <= {COUNT_W{1'b0}};
      write_reg    <= 1'b0;
    end else begin
      write_reg <= fill;
      if (write_reg) begin
        wr_addr_reg  <= wr_ahead_reg;
        wr_ahead_reg <= (wr_ahead_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_ahead_reg + 1'b1;
      end
      if (read_word) begin
        rd_addr_reg  <= rd_ahead_reg;
        rd_ahead_reg <= (rd_ahead_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_ahead_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, fill} - {{(COUNT_W - 1) {1'b0}}, read_word};
      stored_reg <= stored_reg + {{(COUNT_W - 1) {1'b0}}, write_reg} -
          {{(COUNT_W - 1) {1'b0}}, read_word};
    end
    if (fill) write_word_reg <= s_out_word;
  end

  // The read data holds the word being offered, so it drives tdata directly.
  gsn_ram_1r1w #(
      .DEPTH(BUFFER_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buffer_write),
      .wr_addr(wr_addr_reg),
      .wr_data(write_word_reg),
      .rd_en  (read_word),
      .rd_addr(rd_addr_reg),
      .rd_data(buffer_word)
  );

  // Row schedule
  // The started row from the reach queue and its target come out together,
  // one cycle after the pop.
  reg take_reg;
  reg sched_valid_reg;
  reg sched_tag_reg;
  reg [ROW_W-1:0] sched_row_reg;
  reg [TIME_W-1:0] sched_start_reg;
  reg [TIME_W-1:0] sched_lag_base_reg;
  reg start_ok_reg;

  wire [TIME_W-1:0] target_time = target_data[2*TIME_W-1:TIME_W];
  wire [TIME_W-1:0] target_base = target_data[TIME_W-1:0];

  assign queue_pop  = rst_n & ~take_reg & ~sched_valid_reg & ~queue_empty & ~target_empty;
  assign target_pop = queue_pop;

  always @(posedge clk) begin
    if (!rst_n) take_reg <= 1'b0;
    else take_reg <= queue_pop;

    if (take_reg) begin
      sched_tag_reg      <= queue_tag;
      sched_row_reg      <= queue_row;
      sched_start_reg    <= target_time - START_OFFSET;
      sched_lag_base_reg <= target_base;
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
      if (take_reg) sched_valid_reg <= 1'b1;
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
  // The lag is cycle - base, split at bit 16 over two cycles. The low half is
  // taken a cycle ahead for the next cycle, which holds because cycle counts
  // every clock and a row's base is loaded at least two cycles before its
  // last beat. Its bits 17:16 are the signed carry, -1 to 1, into the high
  // half.
  localparam HALF_W = TIME_W / 2;

  wire row_end = handshake & col_last;

  reg [HALF_W+1:0] lag_low_reg;
  reg [TIME_W-HALF_W-1:0] lag_high_reg;

  wire [TIME_W-HALF_W-1:0] lag_carry = {
    {(TIME_W - HALF_W - 2) {lag_low_reg[HALF_W+1]}}, lag_low_reg[HALF_W+1:HALF_W]
  };

  always @(posedge clk) begin
    lag_low_reg  <= {2'b00, cycle[HALF_W-1:0]} + 1'b1 - {2'b00, cur_lag_base_reg[HALF_W-1:0]};
    lag_high_reg <= cycle[TIME_W-1:HALF_W] - cur_lag_base_reg[TIME_W-1:HALF_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_lag_valid <= 1'b0;
      frame_done <= 1'b0;
    end else begin
      row_lag_valid <= row_end;
      frame_done <= row_end & (cur_row_reg == LAST_ROW);
    end
    if (row_end) begin
      row_lag <= {lag_high_reg + lag_carry, lag_low_reg[HALF_W-1:0]};
      frame_done_tag <= cur_tag_reg;
    end
  end

  // The row and tag of both entries are compared in the checker
  wire unused_ok = &{1'b0, queue_reach, target_data[1+ROW_W+2*TIME_W-1:2*TIME_W]};

endmodule
