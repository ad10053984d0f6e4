// Census window of both eyes and the signature compare
`include "gsn_defs.vh"

// The window holds 17 columns of 8 rows per eye. Row A uses the newest nine
// columns of rows 0 to 6 and row B, eight columns behind, the oldest nine of
// rows 1 to 7. One set of comparators serves both rows, select_b picking the
// B window in the second slot of a slot pair.
module gsn_census_window (
    input  wire                               clk,
    input  wire                               pipe_en,
    input  wire                               shift,
    input  wire                               fill,
    input  wire [          8*`GSN_LUMA_W-1:0] column_left,
    input  wire [          8*`GSN_LUMA_W-1:0] column_right,
    input  wire [                        1:0] column_clamp,
    input  wire                               select_b,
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

  reg     [     LUMA_W-1:0] window_left [0:ROWS*COLS-1];
  reg     [     LUMA_W-1:0] window_right[0:ROWS*COLS-1];
  reg     [CLAMP_A_LEN-1:0] clamp_a;
  reg     [CLAMP_B_LEN-1:0] clamp_b;
  integer                   row;
  integer                   col;

  // Column shift
  // The first column of a row is loaded into every position, which is the
  // replication of column 0 that the left border needs.
  always @(posedge clk) begin
    if (pipe_en && shift) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        for (col = 0; col < NEWEST; col = col + 1) begin
          window_left[row*COLS+col] <= fill ? column_left[row*LUMA_W+:LUMA_W]
                                            : window_left[row*COLS+col+1];
          window_right[row*COLS+col] <= fill ? column_right[row*LUMA_W+:LUMA_W]
                                             : window_right[row*COLS+col+1];
        end
        window_left[row*COLS+NEWEST]  <= column_left[row*LUMA_W+:LUMA_W];
        window_right[row*COLS+NEWEST] <= column_right[row*LUMA_W+:LUMA_W];
      end
      clamp_a <= fill ? {CLAMP_A_LEN{column_clamp[0]}} : {column_clamp[0], clamp_a[CLAMP_A_LEN-1:1]};
      clamp_b <= fill ? {CLAMP_B_LEN{column_clamp[1]}} : {column_clamp[1], clamp_b[CLAMP_B_LEN-1:1]};
    end
  end

  // Centre pixels
  wire [LUMA_W-1:0] centre_left = select_b ? window_left[4*COLS+4] : window_left[3*COLS+12];
  wire [LUMA_W-1:0] centre_right = select_b ? window_right[4*COLS+4] : window_right[3*COLS+12];
  wire              centre_clamp = select_b ? clamp_b[0] : clamp_a[0];

  // Signature bits
  wire [ SIG_W-1:0] sig_left_next;
  wire [ SIG_W-1:0] sig_right_next;

  genvar pos;
  generate
    for (pos = 0; pos < SPAN_X * SPAN_Y; pos = pos + 1) begin : g_pos
      if (pos != CENTRE_POS) begin : g_bit
        localparam WROW = pos / SPAN_X;
        localparam WCOL = pos % SPAN_X;
        localparam BIT = (pos < CENTRE_POS) ? pos : pos - 1;
        localparam INDEX_A = WROW * COLS + WCOL + A_COL0;
        localparam INDEX_B = (WROW + 1) * COLS + WCOL;

        wire [LUMA_W-1:0] left = select_b ? window_left[INDEX_B] : window_left[INDEX_A];
        wire [LUMA_W-1:0] right = select_b ? window_right[INDEX_B] : window_right[INDEX_A];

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
