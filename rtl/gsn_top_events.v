`include "gsn_defs.vh"

// Source row events E(s) by frame tag. Each eye counts the rows it has
// delivered per tag, and a row is complete once both counts have passed it.
// The cycle of that event is kept in a ring per tag. The newest event, the
// last event and the line period of a frame, the smallest E(k) - E(k - 1) for
// k = 1 to min(4, H - 1), are kept in registers for the predicted and virtual
// rows.
module gsn_top_events #(
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    output [`GSN_TIME_W-1:0] cycle,

    input row_done_left,
    input row_done_left_tag,
    input row_done_right,
    input row_done_right_tag,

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
    output [`GSN_TIME_W-1:0] ring_rd_data
);

  localparam ROW_W = `GSN_ROW_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam RING_ROWS = (IMG_HEIGHT > 128) ? 128 : (1 << $clog2(IMG_HEIGHT));
  localparam RING_W = $clog2(RING_ROWS);
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W-1:0] PERIOD_ROWS = `GSN_PERIOD_ROWS(IMG_HEIGHT);

  // A row is stamped with the cycle its last beat was taken at the ports,
  // which is this many cycles before the framer hands it over when its FIFO
  // is empty, as it is at the sensor rate.
  localparam [TIME_W-1:0] PORT_LATENCY = 4;

  // Cycle counter
  reg [TIME_W-1:0] cycle_reg;
  always @(posedge clk) begin
    if (!rst_n) cycle_reg <= {TIME_W{1'b0}};
    else cycle_reg <= cycle_reg + 1'b1;
  end
  assign cycle = cycle_reg;

  // Row pulses with their cycle
  reg left_reg;
  reg left_tag_reg;
  reg right_reg;
  reg right_tag_reg;
  reg [TIME_W-1:0] stamp_reg;
  reg [TIME_W-1:0] stamp_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg  <= 1'b0;
      right_reg <= 1'b0;
    end else begin
      left_reg  <= row_done_left;
      right_reg <= row_done_right;
    end
    left_tag_reg <= row_done_left_tag;
    right_tag_reg <= row_done_right_tag;
    stamp_reg <= cycle_reg - PORT_LATENCY;
    stamp_late_reg <= stamp_reg;
  end

  // Per-eye counts and completion, one set per tag
  reg [ROW_W-1:0] left_rows_reg[0:1];
  reg [ROW_W-1:0] right_rows_reg[0:1];
  reg [ROW_W-1:0] both_rows_reg[0:1];
  reg [TIME_W-1:0] prev_event_reg[0:1];
  reg [TIME_W-1:0] last_event_reg[0:1];
  reg [TIME_W-1:0] period_reg[0:1];
  reg [TIME_W-1:0] line_gap_reg[0:1];

  wire [1:0] event_now;
  wire [TIME_W-1:0] ring_data[0:1];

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

      // The gap from the newest event to stamp_late_reg is taken a cycle
      // ahead, so the period update is a compare alone. Right after an event
      // the newest event is the previous stamp, one cycle back.
      always @(posedge clk) begin
        line_gap_reg[tag] <= event_now[tag] ? {{(TIME_W - 1) {1'b0}}, 1'b1} :
            stamp_reg - prev_event_reg[tag];
      end

      // The event that makes the minimum move belongs to the later eye, whose
      // pulse was stamped two cycles ago.
      always @(posedge clk) begin
        if (event_now[tag]) begin
          prev_event_reg[tag] <= stamp_late_reg;
          if (both_second || (both_early && line_gap_reg[tag] < period_reg[tag]))
            period_reg[tag] <= line_gap_reg[tag];
          if (both_last) last_event_reg[tag] <= stamp_late_reg;
        end
      end

      gsn_ram_1r1w #(
          .DEPTH(RING_ROWS),
          .WIDTH(TIME_W)
      ) u_ring (
          .clk    (clk),
          .wr_en  (rst_n & event_now[tag]),
          .wr_addr(both_rows_reg[tag][RING_W-1:0]),
          .wr_data(stamp_late_reg),
          .rd_en  (rst_n & ring_rd_en & (ring_rd_tag == tag)),
          .rd_addr(ring_rd_row[RING_W-1:0]),
          .rd_data(ring_data[tag])
      );
    end
  endgenerate

  reg ring_tag_reg;
  always @(posedge clk) begin
    if (ring_rd_en) ring_tag_reg <= ring_rd_tag;
  end
  assign ring_rd_data = ring_tag_reg ? ring_data[1] : ring_data[0];

  assign rows_done0 = both_rows_reg[0];
  assign rows_done1 = both_rows_reg[1];
  assign last_event0 = last_event_reg[0];
  assign last_event1 = last_event_reg[1];
  assign period0 = period_reg[0];
  assign period1 = period_reg[1];
  assign newest_event0 = prev_event_reg[0];
  assign newest_event1 = prev_event_reg[1];

  wire unused_ok = &{1'b0, ring_rd_row[ROW_W-1:RING_W]};

endmodule
