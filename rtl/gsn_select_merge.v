// Min-tree node of gsn_select, merging two neighbouring candidate ranges
// A node keeps its best key with the lowest index on ties, the best key that
// is not next to the winner, the best keys without its first or its last
// candidate, its two edge keys, and the keys just below and above the winner.
// Keys below and above the winner that lie outside the range read all ones
// until a parent fills them in.
module gsn_select_merge #(
    parameter INDEX_W = 1,
    parameter KEY_W   = 11
) (
    input  wire [  KEY_W-1:0] left_best,
    input  wire [INDEX_W-1:0] left_index,
    input  wire [  KEY_W-1:0] left_second,
    input  wire [  KEY_W-1:0] left_no_first,
    input  wire [  KEY_W-1:0] left_no_last,
    input  wire [  KEY_W-1:0] left_first,
    input  wire [  KEY_W-1:0] left_last,
    input  wire [  KEY_W-1:0] left_lower,
    input  wire [  KEY_W-1:0] left_upper,
    input  wire [  KEY_W-1:0] right_best,
    input  wire [INDEX_W-1:0] right_index,
    input  wire [  KEY_W-1:0] right_second,
    input  wire [  KEY_W-1:0] right_no_first,
    input  wire [  KEY_W-1:0] right_no_last,
    input  wire [  KEY_W-1:0] right_first,
    input  wire [  KEY_W-1:0] right_last,
    input  wire [  KEY_W-1:0] right_lower,
    input  wire [  KEY_W-1:0] right_upper,
    output wire [  KEY_W-1:0] merged_best,
    output wire [  INDEX_W:0] merged_index,
    output wire [  KEY_W-1:0] merged_second,
    output wire [  KEY_W-1:0] merged_no_first,
    output wire [  KEY_W-1:0] merged_no_last,
    output wire [  KEY_W-1:0] merged_first,
    output wire [  KEY_W-1:0] merged_last,
    output wire [  KEY_W-1:0] merged_lower,
    output wire [  KEY_W-1:0] merged_upper
);

  // Winner
  wire             take_right = right_best < left_best;
  wire             left_at_end = &left_index;
  wire             right_at_start = ~|right_index;

  // Second best away from the winner
  // A winner at the seam has its neighbour in the other half, so that half
  // offers its best without the neighbouring edge candidate.
  wire [KEY_W-1:0] right_offer = left_at_end ? right_no_first : right_best;
  wire [KEY_W-1:0] left_offer = right_at_start ? left_no_last : left_best;
  wire [KEY_W-1:0] second_if_left = (right_offer < left_second) ? right_offer : left_second;
  wire [KEY_W-1:0] second_if_right = (left_offer < right_second) ? left_offer : right_second;

  assign merged_best = take_right ? right_best : left_best;
  assign merged_index = take_right ? {1'b1, right_index} : {1'b0, left_index};
  assign merged_second = take_right ? second_if_right : second_if_left;

  // Edge minima
  assign merged_no_first = (right_best < left_no_first) ? right_best : left_no_first;
  assign merged_no_last = (right_no_last < left_best) ? right_no_last : left_best;
  assign merged_first = left_first;
  assign merged_last = right_last;

  // Neighbour keys
  assign merged_lower = take_right ? (right_at_start ? left_last : right_lower) : left_lower;
  assign merged_upper = take_right ? right_upper : (left_at_end ? right_first : left_upper);

endmodule
