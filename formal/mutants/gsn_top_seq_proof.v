// Row sequencer with one reach answer for both eyes
`include "gsn_defs.vh"

// The wrapper gives the sequencer a single reach answer on both eyes' inputs.
// The rectifiers answer in the same cycle only with RECT_EN clear. With a grid,
// each eye's answer waits for its own grid rows, so the proof does not cover
// grid frames.
module gsn_top_seq_proof #(
    parameter IMG_HEIGHT = 8
) (
    input                          clk,
    input                          rst_n,
    input                          pipe_en,
    input  [    `GSN_TIME_W-1:0]   cycle,
    input                          frame_paired,
    input  [     `GSN_ROW_W-1:0]   rows_done0,
    input  [     `GSN_ROW_W-1:0]   rows_done1,
    input  [    `GSN_TIME_W-1:0]   last_event0,
    input  [    `GSN_TIME_W-1:0]   last_event1,
    input  [    `GSN_TIME_W-1:0]   period0,
    input  [    `GSN_TIME_W-1:0]   period1,
    output [     `GSN_ROW_W-1:0]   reach_row,
    output                         reach_tag,
    input                          reach_valid,
    input  signed [  `GSN_ROW_W:0] reach_left,
    input  signed [  `GSN_ROW_W:0] reach_right,
    input                          row_busy_left,
    input                          row_busy_right,
    output                         row_start,
    output [     `GSN_ROW_W-1:0]   row_index,
    output                         row_tag,
    input                          row_free,
    input                          census_idle,
    output                         pair_start,
    output [     `GSN_ROW_W-1:0]   pair_index,
    output                         pair_tag,
    input                          queue_full,
    output                         queue_push,
    output                         queue_tag,
    output [     `GSN_ROW_W-1:0]   queue_row,
    output signed [          12:0] queue_reach
);

  gsn_top_seq #(
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_en          (pipe_en),
      .cycle            (cycle),
      .frame_paired     (frame_paired),
      .rows_done0       (rows_done0),
      .rows_done1       (rows_done1),
      .last_event0      (last_event0),
      .last_event1      (last_event1),
      .period0          (period0),
      .period1          (period1),
      .reach_row        (reach_row),
      .reach_tag        (reach_tag),
      .reach_valid_left (reach_valid),
      .reach_left       (reach_left),
      .row_busy_left    (row_busy_left),
      .reach_valid_right(reach_valid),
      .reach_right      (reach_right),
      .row_busy_right   (row_busy_right),
      .row_start        (row_start),
      .row_index        (row_index),
      .row_tag          (row_tag),
      .row_free         (row_free),
      .census_idle      (census_idle),
      .pair_start       (pair_start),
      .pair_index       (pair_index),
      .pair_tag         (pair_tag),
      .queue_full       (queue_full),
      .queue_push       (queue_push),
      .queue_tag        (queue_tag),
      .queue_row        (queue_row),
      .queue_reach      (queue_reach)
  );

endmodule
