`include "gsn_defs.vh"

// Span floor of a row from its reach, and the larger of that and the row's
// node floor. Both are frame rows.
module gsn_rect_span #(
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input  wire signed [  `GSN_ROW_W:0] reach,
    input  wire        [`GSN_ROW_W-1:0] node_floor,
    output wire        [`GSN_ROW_W-1:0] newest,
    output wire        [`GSN_ROW_W-1:0] span,
    output wire        [`GSN_ROW_W-1:0] floor
);

  localparam ROW_W = `GSN_ROW_W;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT[ROW_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] SPAN_BACK = `GSN_SPAN_ROWS - 1;

  // Reach limited to the frame
  wire below = reach[ROW_W];
  wire past = !below && (reach[ROW_W-1:0] > LAST_ROW);

  assign newest = below ? {ROW_W{1'b0}} : (past ? LAST_ROW : reach[ROW_W-1:0]);
  assign span = (newest < SPAN_BACK) ? {ROW_W{1'b0}} : newest - SPAN_BACK;
  assign floor = (span > node_floor) ? span : node_floor;

endmodule
