`include "gsn_defs.vh"

// Source row events E(s) by frame tag. Each eye counts the rows it has
// delivered per tag, and a row is complete once both counts have passed it.
// Its event is the later of the two port cycles that the framers stamped on
// the row, so the eye that delivers a row first leaves its stamp in a ring
// per tag for the other. The events are kept in a ring per tag as well. The
// newest event, the last event and the line period of a frame, the smallest
// E(k) - E(k - 1) for k = 1 to min(4, H - 1), are kept in registers for the
// predicted and virtual rows. A second copy of the event ring, written with
// the first, gives the pair bounds a read port of their own.
module gsn_top_events #(
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    output [`GSN_TIME_W-1:0] cycle,

    input                   row_done_left,
    input                   row_done_left_tag,
    input [`GSN_TIME_W-1:0] row_done_left_stamp,
    input                   row_done_right,
    input                   row_done_right_tag,
    input [`GSN_TIME_W-1:0] row_done_right_stamp,

    input clear,
    input clear_tag,

    output [ `GSN_ROW_W-1:0] rows_done0,
    output [ `GSN_ROW_W-1:0] rows_done1,
    output [`GSN_TIME_W-1:0] last_event0,
    output [`GSN_TIME_W-1:0] last_event1,
    output [`GSN_TIME_W-1:0] period0,
    output [`GSN_TIME_W-1:0] period1,
    output [`GSN_TIME_W-1:0] newest_event0,
    output [`GSN_TIME_W-1:0] newest_event1,

    input                    ring_rd_en,
    input                    ring_rd_tag,
    input  [ `GSN_ROW_W-1:0] ring_rd_row,
    output [`GSN_TIME_W-1:0] ring_rd_data,

    input                    pair_rd_en,
    input                    pair_rd_tag,
    input  [ `GSN_ROW_W-1:0] pair_rd_row,
    output [`GSN_TIME_W-1:0] pair_rd_data
);

  localparam ROW_W = `GSN_ROW_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam RING_ROWS = (IMG_HEIGHT > 128) ? 128 : (1 << $clog2(IMG_HEIGHT));
  localparam RING_W = $clog2(RING_ROWS);
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W-1:0] PERIOD_ROWS = `GSN_PERIOD_ROWS(IMG_HEIGHT);

  // Cycle counter
  reg [TIME_W-1:0] cycle_reg;
  always @(posedge clk) begin
    if (!rst_n) cycle_reg <= {TIME_W{1'b0}};
    else cycle_reg <= cycle_reg + 1'b1;
  end
  assign cycle = cycle_reg;

  // Row pulses with their stamps
  reg left_reg;
  reg left_tag_reg;
  reg [TIME_W-1:0] left_stamp_reg;
  reg right_reg;
  reg right_tag_reg;
  reg [TIME_W-1:0] right_stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg  <= 1'b0;
      right_reg <= 1'b0;
    end else begin
      left_reg  <= row_done_left;
      right_reg <= row_done_right;
    end
    left_tag_reg <= row_done_left_tag;
    left_stamp_reg <= row_done_left_stamp;
    right_tag_reg <= row_done_right_tag;
    right_stamp_reg <= row_done_right_stamp;
  end

  // Per-eye counts and completion, one set per tag
  reg [ROW_W-1:0] left_rows_reg[0:1];
  reg [ROW_W-1:0] right_rows_reg[0:1];
  reg [ROW_W-1:0] both_rows_reg[0:1];
  reg [TIME_W-1:0] event_stamp_reg[0:1];
  reg [TIME_W-1:0] prev_event_reg[0:1];
  reg [TIME_W-1:0] last_event_reg[0:1];
  reg [TIME_W-1:0] period_reg[0:1];
  reg [TIME_W-1:0] line_gap_reg[0:1];
  reg bypass_reg[0:1];
  reg [TIME_W-1:0] bypass_stamp_reg[0:1];

  wire [1:0] event_now;
  wire [TIME_W-1:0] ring_data[0:1];
  wire [TIME_W-1:0] pair_data[0:1];
  wire [TIME_W-1:0] ring_first_data[0:1];
  wire [TIME_W-1:0] first_data[0:1];

  // Rows of the registered pulses
  // A pulse in left_reg is counted at the next edge, so its row is the count
  // of its tag now, and the row of a new pulse is one more when the
  // registered pulse has the same tag.
  wire [ROW_W-1:0] left_row = left_rows_reg[left_tag_reg];
  wire [ROW_W-1:0] right_row = right_rows_reg[right_tag_reg];
  wire [ROW_W-1:0] left_new_row = left_rows_reg[row_done_left_tag] +
      {{(ROW_W - 1) {1'b0}}, left_reg & (left_tag_reg == row_done_left_tag)};
  wire [ROW_W-1:0] right_new_row = right_rows_reg[row_done_right_tag] +
      {{(ROW_W - 1) {1'b0}}, right_reg & (right_tag_reg == row_done_right_tag)};

  // Order of the eyes
  // A registered pulse is second when the other eye has already counted its
  // row, and together with the other eye when both deliver the same row now.
  // Otherwise it is first and leaves its stamp for the other.
  wire together = left_reg & right_reg & (left_tag_reg == right_tag_reg) & (left_row == right_row);
  wire left_second = left_reg & (right_rows_reg[left_tag_reg] > left_row);
  wire right_second = right_reg & (left_rows_reg[right_tag_reg] > right_row);
  wire left_first = left_reg & ~left_second & ~together;
  wire right_first = right_reg & ~right_second & ~together;

  // Stamps of one row lie close together, so the later one is found by the
  // wrap-around compare, which holds across a wrap of the counter.
  wire together_right = `GSN_WRAP_BEFORE(left_stamp_reg, right_stamp_reg, TIME_W);
  wire [TIME_W-1:0] together_stamp = together_right ? right_stamp_reg : left_stamp_reg;

  genvar tag;
  generate
    for (tag = 0; tag < 2; tag = tag + 1) begin : g_tag
      wire clear_here = clear & (clear_tag == tag);
      wire [ROW_W-1:0] both = (left_rows_reg[tag] < right_rows_reg[tag]) ?
          left_rows_reg[tag] : right_rows_reg[tag];
      wire both_last = (both_rows_reg[tag] == LAST_ROW);
      wire both_second = (both_rows_reg[tag] == {{(ROW_W - 1) {1'b0}}, 1'b1});
      wire both_early = (both_rows_reg[tag] != {ROW_W{1'b0}}) & (both_rows_reg[tag] <= PERIOD_ROWS);

      assign event_now[tag] = ~clear_here & (both != both_rows_reg[tag]);

      always @(posedge clk) begin
        if (!rst_n || clear_here) begin
          left_rows_reg[tag]  <= {ROW_W{1'b0}};
          right_rows_reg[tag] <= {ROW_W{1'b0}};
          both_rows_reg[tag]  <= {ROW_W{1'b0}};
        end else begin
          if (left_reg && left_tag_reg == tag) left_rows_reg[tag] <= left_rows_reg[tag] + 1'b1;
          if (right_reg && right_tag_reg == tag) right_rows_reg[tag] <= right_rows_reg[tag] + 1'b1;
          both_rows_reg[tag] <= both;
        end
      end

      // First stamps
      // The write is the first eye's registered pulse. The read is asked for
      // a new pulse, a cycle ahead, at the lower row when both eyes have one.
      // A read of the row being written takes the written stamp instead.
      wire left_new = row_done_left & (row_done_left_tag == tag);
      wire right_new = row_done_right & (row_done_right_tag == tag);
      wire [ROW_W-1:0] first_rd_row = (left_new & (~right_new | (left_new_row < right_new_row))) ?
          left_new_row : right_new_row;
      wire first_wr_left = left_first & (left_tag_reg == tag);
      wire first_wr = first_wr_left | (right_first & (right_tag_reg == tag));
      wire [ROW_W-1:0] first_wr_row = first_wr_left ? left_row : right_row;
      wire [TIME_W-1:0] first_wr_stamp = first_wr_left ? left_stamp_reg : right_stamp_reg;
      wire first_hit = first_wr & (first_wr_row[RING_W-1:0] == first_rd_row[RING_W-1:0]);
      wire unused_rows = &{1'b0, first_wr_row[ROW_W-1:RING_W], first_rd_row[ROW_W-1:RING_W]};

      always @(posedge clk) begin
        bypass_reg[tag] <= first_hit;
        bypass_stamp_reg[tag] <= first_wr_stamp;
      end

      assign first_data[tag] = bypass_reg[tag] ? bypass_stamp_reg[tag] : ring_first_data[tag];

      gsn_ram_1r1w #(
          .DEPTH(RING_ROWS),
          .WIDTH(TIME_W)
      ) u_first (
          .clk    (clk),
          .wr_en  (rst_n & first_wr),
          .wr_addr(first_wr_row[RING_W-1:0]),
          .wr_data(first_wr_stamp),
          .rd_en  (rst_n & (left_new | right_new) & ~first_hit),
          .rd_addr(first_rd_row[RING_W-1:0]),
          .rd_data(ring_first_data[tag])
      );

      // Event of the row completed now
      // Every candidate's gap is taken to both possible newest events, and the
      // eye and event_now only pick among the finished differences, so neither
      // the row compares nor the clear input sit in front of a 32-bit subtract.
      // An event committed this cycle is the newest one already.
      wire left_done = left_second & (left_tag_reg == tag);
      wire right_done = right_second & (right_tag_reg == tag);
      wire together_done = together & (left_tag_reg == tag);
      wire left_later = ~`GSN_WRAP_BEFORE(left_stamp_reg, first_data[tag], TIME_W);
      wire right_later = ~`GSN_WRAP_BEFORE(right_stamp_reg, first_data[tag], TIME_W);
      wire [TIME_W-1:0] left_gap_event = left_stamp_reg - event_stamp_reg[tag];
      wire [TIME_W-1:0] left_gap_prev = left_stamp_reg - prev_event_reg[tag];
      wire [TIME_W-1:0] right_gap_event = right_stamp_reg - event_stamp_reg[tag];
      wire [TIME_W-1:0] right_gap_prev = right_stamp_reg - prev_event_reg[tag];
      wire [TIME_W-1:0] first_gap_event = first_data[tag] - event_stamp_reg[tag];
      wire [TIME_W-1:0] first_gap_prev = first_data[tag] - prev_event_reg[tag];
      wire [TIME_W-1:0] left_gap = event_now[tag] ? left_gap_event : left_gap_prev;
      wire [TIME_W-1:0] right_gap = event_now[tag] ? right_gap_event : right_gap_prev;
      wire [TIME_W-1:0] first_gap = event_now[tag] ? first_gap_event : first_gap_prev;
      wire [TIME_W-1:0] together_gap = together_right ? right_gap : left_gap;

      always @(posedge clk) begin
        if (together_done) begin
          event_stamp_reg[tag] <= together_stamp;
          line_gap_reg[tag] <= together_gap;
        end else if (left_done) begin
          event_stamp_reg[tag] <= left_later ? left_stamp_reg : first_data[tag];
          line_gap_reg[tag] <= left_later ? left_gap : first_gap;
        end else if (right_done) begin
          event_stamp_reg[tag] <= right_later ? right_stamp_reg : first_data[tag];
          line_gap_reg[tag] <= right_later ? right_gap : first_gap;
        end
      end

      always @(posedge clk) begin
        if (event_now[tag]) begin
          prev_event_reg[tag] <= event_stamp_reg[tag];
          if (both_second || (both_early && line_gap_reg[tag] < period_reg[tag]))
            period_reg[tag] <= line_gap_reg[tag];
          if (both_last) last_event_reg[tag] <= event_stamp_reg[tag];
        end
      end

      gsn_ram_1r1w #(
          .DEPTH(RING_ROWS),
          .WIDTH(TIME_W)
      ) u_ring (
          .clk    (clk),
          .wr_en  (rst_n & event_now[tag]),
          .wr_addr(both_rows_reg[tag][RING_W-1:0]),
          .wr_data(event_stamp_reg[tag]),
          .rd_en  (rst_n & ring_rd_en & (ring_rd_tag == tag)),
          .rd_addr(ring_rd_row[RING_W-1:0]),
          .rd_data(ring_data[tag])
      );

      gsn_ram_1r1w #(
          .DEPTH(RING_ROWS),
          .WIDTH(TIME_W)
      ) u_pair_ring (
          .clk    (clk),
          .wr_en  (rst_n & event_now[tag]),
          .wr_addr(both_rows_reg[tag][RING_W-1:0]),
          .wr_data(event_stamp_reg[tag]),
          .rd_en  (rst_n & pair_rd_en & (pair_rd_tag == tag)),
          .rd_addr(pair_rd_row[RING_W-1:0]),
          .rd_data(pair_data[tag])
      );
    end
  endgenerate

  reg ring_tag_reg;
  always @(posedge clk) begin
    if (ring_rd_en) ring_tag_reg <= ring_rd_tag;
  end
  assign ring_rd_data = ring_tag_reg ? ring_data[1] : ring_data[0];

  reg pair_tag_reg;
  always @(posedge clk) begin
    if (pair_rd_en) pair_tag_reg <= pair_rd_tag;
  end
  assign pair_rd_data = pair_tag_reg ? pair_data[1] : pair_data[0];

  assign rows_done0 = both_rows_reg[0];
  assign rows_done1 = both_rows_reg[1];
  assign last_event0 = last_event_reg[0];
  assign last_event1 = last_event_reg[1];
  assign period0 = period_reg[0];
  assign period1 = period_reg[1];
  assign newest_event0 = prev_event_reg[0];
  assign newest_event1 = prev_event_reg[1];

  wire unused_ok = &{1'b0, ring_rd_row[ROW_W-1:RING_W], pair_rd_row[ROW_W-1:RING_W]};

endmodule
