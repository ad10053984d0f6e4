// Census window of both eyes and the signature compare
`include "gsn_defs.vh"

// The window holds 17 columns of 8 rows per eye. Row A uses the newest nine
// columns of rows 0 to 6 and row B, eight columns behind, the oldest nine of
// rows 1 to 7. One set of comparators serves both rows, select_b picking the
// B window in the second slot of a slot pair. A tap past the row's end takes
// the row's end column instead, by the reach given for the slot, so the
// columns beyond a row may belong to another pair.
module gsn_census_window (
    input  wire                               clk,
    input  wire                               pipe_en,
    input  wire                               shift,
    input  wire [          8*`GSN_LUMA_W-1:0] column_left,
    input  wire [          8*`GSN_LUMA_W-1:0] column_right,
    input  wire [                        1:0] column_clamp,
    input  wire                               select_b,
    input  wire [                        5:0] reach_left,
    input  wire [                        5:0] reach_right,
    output reg  [             `GSN_SIG_W-1:0] sig_left,
    output reg  [             `GSN_SIG_W-1:0] sig_right,
    output reg  [           `GSN_LUMA8_W-1:0] luma8,
    output reg                                clamp,
    output reg  [`GSN_EDGE_W*`GSN_LUMA_W-1:0] steps
);

  localparam LUMA_W = `GSN_LUMA_W;
  localparam SIG_W = `GSN_SIG_W;
  localparam EDGE_W = `GSN_EDGE_W;
  localparam ROWS = 8;
  localparam COLS = 17;
  localparam NEWEST = COLS - 1;
  localparam SPAN_X = 9;
  localparam SPAN_Y = 7;
  localparam CENTRE_POS = 31;
  localparam A_COL0 = 8;
  localparam CLAMP_A_LEN = 5;
  localparam CLAMP_B_LEN = 13;
  localparam REACH = 4;

  reg     [     LUMA_W-1:0] window_left [0:ROWS*COLS-1];
  reg     [     LUMA_W-1:0] window_right[0:ROWS*COLS-1];
  reg     [CLAMP_A_LEN-1:0] clamp_a;
  reg     [CLAMP_B_LEN-1:0] clamp_b;
  integer                   row;
  integer                   col;

  // Column shift
  always @(posedge clk) begin
    if (pipe_en && shift) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        for (col = 0; col < NEWEST; col = col + 1) begin
          window_left[row*COLS+col]  <= window_left[row*COLS+col+1];
          window_right[row*COLS+col] <= window_right[row*COLS+col+1];
        end
        window_left[row*COLS+NEWEST]  <= column_left[row*LUMA_W+:LUMA_W];
        window_right[row*COLS+NEWEST] <= column_right[row*LUMA_W+:LUMA_W];
      end
      clamp_a <= {column_clamp[0], clamp_a[CLAMP_A_LEN-1:1]};
      clamp_b <= {column_clamp[1], clamp_b[CLAMP_B_LEN-1:1]};
    end
  end

  // Centre pixels
  wire [LUMA_W-1:0] centre_left = select_b ? window_left[4*COLS+4] : window_left[3*COLS+12];
  wire [LUMA_W-1:0] centre_right = select_b ? window_right[4*COLS+4] : window_right[3*COLS+12];
  wire              centre_clamp = select_b ? clamp_b[0] : clamp_a[0];

  // Signature bits
  // The reach of each eye is {left, right}, the columns from 0 to 4 that the
  // slot's pixel has in the row on either side.
  wire [       2:0] left_before = reach_left[5:3];
  wire [       2:0] left_after = reach_left[2:0];
  wire [       2:0] right_before = reach_right[5:3];
  wire [       2:0] right_after = reach_right[2:0];
  wire [ SIG_W-1:0] sig_left_next;
  wire [ SIG_W-1:0] sig_right_next;

  genvar pos;
  generate
    for (pos = 0; pos < SPAN_X * SPAN_Y; pos = pos + 1) begin : g_pos
      if (pos != CENTRE_POS) begin : g_bit
        localparam WROW = pos / SPAN_X;
        localparam WCOL = pos % SPAN_X;
        localparam BIT = (pos < CENTRE_POS) ? pos : pos - 1;
        localparam CENTRE_A = WROW * COLS + REACH + A_COL0;
        localparam CENTRE_B = (WROW + 1) * COLS + REACH;
        localparam integer SPAN_INT = (WCOL < REACH) ? REACH - WCOL : WCOL - REACH;
        localparam [2:0] SPAN = SPAN_INT[2:0];
        localparam [31:0] SPAN_FULL = SPAN_INT;

        wire [LUMA_W-1:0] left_a;
        wire [LUMA_W-1:0] left_b;
        wire [LUMA_W-1:0] right_a;
        wire [LUMA_W-1:0] right_b;

        // Taps before the centre are cut by the reach before it, taps after
        // by the reach after it
        if (WCOL < REACH) begin : g_before
          wire [31:0] left_cut = (left_before < SPAN) ? {29'd0, left_before} : SPAN_FULL;
          wire [31:0] right_cut = (right_before < SPAN) ? {29'd0, right_before} : SPAN_FULL;
          assign left_a  = window_left[CENTRE_A-left_cut];
          assign left_b  = window_left[CENTRE_B-left_cut];
          assign right_a = window_right[CENTRE_A-right_cut];
          assign right_b = window_right[CENTRE_B-right_cut];
        end else if (WCOL > REACH) begin : g_after
          wire [31:0] left_cut = (left_after < SPAN) ? {29'd0, left_after} : SPAN_FULL;
          wire [31:0] right_cut = (right_after < SPAN) ? {29'd0, right_after} : SPAN_FULL;
          assign left_a  = window_left[CENTRE_A+left_cut];
          assign left_b  = window_left[CENTRE_B+left_cut];
          assign right_a = window_right[CENTRE_A+right_cut];
          assign right_b = window_right[CENTRE_B+right_cut];
        end else begin : g_column
          assign left_a  = window_left[CENTRE_A];
          assign left_b  = window_left[CENTRE_B];
          assign right_a = window_right[CENTRE_A];
          assign right_b = window_right[CENTRE_B];
        end

        wire [LUMA_W-1:0] left = select_b ? left_b : left_a;
        wire [LUMA_W-1:0] right = select_b ? right_b : right_a;

        assign sig_left_next[BIT]  = left < centre_left;
        assign sig_right_next[BIT] = right < centre_right;
      end
    end
  endgenerate

  // Edge steps, in the order of the path bits
  wire [EDGE_W*LUMA_W-1:0] steps_next;
  wire [EDGE_W*LUMA_W-1:0] neighbours;

  assign neighbours[`GSN_PATH_LEFT*LUMA_W+:LUMA_W] =
      select_b ? window_left[4*COLS+3] : window_left[3*COLS+11];
  assign neighbours[`GSN_PATH_UPLEFT*LUMA_W+:LUMA_W] =
      select_b ? window_left[3*COLS+3] : window_left[2*COLS+11];
  assign neighbours[`GSN_PATH_UP*LUMA_W+:LUMA_W] =
      select_b ? window_left[3*COLS+4] : window_left[2*COLS+12];
  assign neighbours[`GSN_PATH_UPRIGHT*LUMA_W+:LUMA_W] =
      select_b ? window_left[3*COLS+5] : window_left[2*COLS+13];

  genvar path;
  generate
    for (path = 0; path < EDGE_W; path = path + 1) begin : g_step
      wire [LUMA_W-1:0] other = neighbours[path*LUMA_W+:LUMA_W];
      wire [  LUMA_W:0] forward = {1'b0, centre_left} - {1'b0, other};
      wire [LUMA_W-1:0] backward = other - centre_left;

      assign steps_next[path*LUMA_W+:LUMA_W] = forward[LUMA_W] ? backward : forward[LUMA_W-1:0];
    end
  endgenerate

  // Stage register
  always @(posedge clk) begin
    if (pipe_en) begin
      sig_left  <= sig_left_next;
      sig_right <= sig_right_next;
      luma8     <= centre_left[LUMA_W-1-:`GSN_LUMA8_W];
      clamp     <= centre_clamp;
      steps     <= steps_next;
    end
  end

endmodule
