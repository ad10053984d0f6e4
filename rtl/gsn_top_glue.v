`include "gsn_defs.vh"

// The logic between the units of gsn_top: the per-unit reset registers, the
// copies of pipe_en, the masks that hide the late units for the cycle after
// rst_n, the look-ahead join of both eyes and the error events and counts of
// the register file. It sits in a unit of its own so that it is synthesized
// and laid out like every other part of the top.
module gsn_top_glue (
    input clk,
    input rst_n,

    output events_rst_n,
    output seq_rst_n,
    output queue_rst_n,
    output target_rst_n,
    output rect_left_rst_n,
    output rect_right_rst_n,
    output census_rst_n,
    output cost_rst_n,
    output agg_rst_n,
    output select_rst_n,
    output lrc_rst_n,
    output refine_rst_n,

    input  refine_hold,
    output rect_left_pipe_en,
    output rect_right_pipe_en,
    output census_pipe_en,
    output cost_pipe_en,
    output agg_pipe_en,
    output select_pipe_en,
    output lrc_pipe_en,
    output refine_pipe_en,
    output seq_pipe_en,

    input  frame_accept,
    input  accept_tag,
    input  frame_cancel,
    input  cancel_tag,
    output events_clear,
    output events_clear_tag,

    input  [`GSN_RD_CLIENTS-1:0] rd_req_valid,
    output [`GSN_RD_CLIENTS-1:0] dma_rd_req_valid,

    input                       ahead_valid_left,
    input  signed [`GSN_ROW_W:0] ahead_reach_left,
    output                      ahead_ready_left,
    input                       ahead_valid_right,
    input  signed [`GSN_ROW_W:0] ahead_reach_right,
    output                      ahead_ready_right,
    output                      pace_ahead_valid,
    input                       pace_ahead_ready,
    output signed [`GSN_ROW_W:0] pace_ahead_reach,

    input  out_valid,
    input  queue_empty,
    input  target_empty,
    input  bound_empty,
    output pace_out_valid,
    output pace_queue_empty,
    output pace_target_empty,
    output pace_bound_empty,

    input err_left_short_line,
    input err_left_long_line,
    input err_left_short_frame,
    input err_left_long_frame,
    input err_right_short_line,
    input err_right_long_line,
    input err_right_short_frame,
    input err_right_long_frame,
    input err_sof_unpaired,
    input err_frame_skipped,
    input dma_read_error,
    input dma_write_error,
    input dma_drop,
    input grid_underrun_left,
    input grid_underrun_right,
    input prev_underrun,
    input run_overflow,

    output [`GSN_ERR_W-1:0] err_event,
    output                  cnt_grid_underrun,
    output                  cnt_prev_underrun,
    output                  cnt_run_overflow,
    output                  cnt_map_drop
);

  // Reset distribution
  // The register file, the acceptance unit and the framers take rst_n as it
  // comes, because the APB and stream ports must work in the first cycle
  // after reset, and so does the DMA, whose rready must be high then. The
  // pacer takes it as it comes too, so that the output port and the frame
  // ends keep their timing. Every other unit takes it through a register of
  // its own, so it enters and leaves reset one cycle later and its reset tree
  // starts at a clock edge. The registers are kept, because synthesis would
  // join equal registers into one.
  localparam RESET_EVENTS = 0;
  localparam RESET_SEQ = 1;
  localparam RESET_QUEUE = 2;
  localparam RESET_TARGET = 3;
  localparam RESET_RECT_L = 4;
  localparam RESET_RECT_R = 5;
  localparam RESET_CENSUS = 6;
  localparam RESET_COST = 7;
  localparam RESET_AGG = 8;
  localparam RESET_SELECT = 9;
  localparam RESET_LRC = 10;
  localparam RESET_REFINE = 11;
  localparam RESET_COPIES = 12;

  (* keep *) reg [RESET_COPIES-1:0] unit_rst_n_reg;

  always @(posedge clk) begin
    unit_rst_n_reg <= {RESET_COPIES{rst_n}};
  end

  assign events_rst_n = unit_rst_n_reg[RESET_EVENTS];
  assign seq_rst_n = unit_rst_n_reg[RESET_SEQ];
  assign queue_rst_n = unit_rst_n_reg[RESET_QUEUE];
  assign target_rst_n = unit_rst_n_reg[RESET_TARGET];
  assign rect_left_rst_n = unit_rst_n_reg[RESET_RECT_L];
  assign rect_right_rst_n = unit_rst_n_reg[RESET_RECT_R];
  assign census_rst_n = unit_rst_n_reg[RESET_CENSUS];
  assign cost_rst_n = unit_rst_n_reg[RESET_COST];
  assign agg_rst_n = unit_rst_n_reg[RESET_AGG];
  assign select_rst_n = unit_rst_n_reg[RESET_SELECT];
  assign lrc_rst_n = unit_rst_n_reg[RESET_LRC];
  assign refine_rst_n = unit_rst_n_reg[RESET_REFINE];

  // Pipeline freeze
  // One copy of pipe_en per frozen unit, all loaded alike, to split the
  // fanout. The copies are kept, as the reset registers are.
  localparam PIPE_RECT_L = 0;
  localparam PIPE_RECT_R = 1;
  localparam PIPE_CENSUS = 2;
  localparam PIPE_COST = 3;
  localparam PIPE_AGG = 4;
  localparam PIPE_SELECT = 5;
  localparam PIPE_LRC = 6;
  localparam PIPE_REFINE = 7;
  localparam PIPE_SEQ = 8;
  localparam PIPE_COPIES = 9;

  (* keep *) reg [PIPE_COPIES-1:0] pipe_en_reg;

  always @(posedge clk) begin
    if (!rst_n) pipe_en_reg <= {PIPE_COPIES{1'b0}};
    else pipe_en_reg <= {PIPE_COPIES{~refine_hold}};
  end

  assign rect_left_pipe_en = pipe_en_reg[PIPE_RECT_L];
  assign rect_right_pipe_en = pipe_en_reg[PIPE_RECT_R];
  assign census_pipe_en = pipe_en_reg[PIPE_CENSUS];
  assign cost_pipe_en = pipe_en_reg[PIPE_COST];
  assign agg_pipe_en = pipe_en_reg[PIPE_AGG];
  assign select_pipe_en = pipe_en_reg[PIPE_SELECT];
  assign lrc_pipe_en = pipe_en_reg[PIPE_LRC];
  assign refine_pipe_en = pipe_en_reg[PIPE_REFINE];
  assign seq_pipe_en = pipe_en_reg[PIPE_SEQ];

  // Row-event clear
  assign events_clear = frame_accept | frame_cancel;
  assign events_clear_tag = frame_cancel ? cancel_tag : accept_tag;

  // Late-unit masks
  // A reset of one cycle leaves the late units, in the first cycle after it,
  // with the state of the cycle before, so what they hand to the units on
  // rst_n is held off until their own reset has ended: read requests to the
  // DMA, words and rows to the pacer, and error events.
  wire [`GSN_RD_CLIENTS-1:0] rd_req_live;

  assign rd_req_live[`GSN_RD_GRID_L] = unit_rst_n_reg[RESET_RECT_L];
  assign rd_req_live[`GSN_RD_GRID_R] = unit_rst_n_reg[RESET_RECT_R];
  assign rd_req_live[`GSN_RD_PREV] = unit_rst_n_reg[RESET_COST];
  assign dma_rd_req_valid = rd_req_valid & rd_req_live;

  assign pace_out_valid = out_valid & unit_rst_n_reg[RESET_REFINE];
  assign pace_queue_empty = queue_empty | ~unit_rst_n_reg[RESET_QUEUE];
  assign pace_target_empty = target_empty | ~unit_rst_n_reg[RESET_TARGET];
  assign pace_bound_empty = bound_empty | ~unit_rst_n_reg[RESET_TARGET];

  // Reach look-ahead for the pacer
  // Both eyes offer every row of a frame in order, and the pacer takes the
  // larger reach once both have it.
  assign pace_ahead_valid = ahead_valid_left & ahead_valid_right;
  assign pace_ahead_reach = (ahead_reach_left > ahead_reach_right) ? ahead_reach_left : ahead_reach_right;
  assign ahead_ready_left = pace_ahead_ready & pace_ahead_valid;
  assign ahead_ready_right = pace_ahead_ready & pace_ahead_valid;

  // Error events and counts
  // Both rectifiers can count a grid underrun in one cycle, and the register
  // file takes one count a cycle, so a second one waits in a small counter.
  reg  [1:0] grid_pending_reg;
  wire       left_underrun = grid_underrun_left & unit_rst_n_reg[RESET_RECT_L];
  wire       right_underrun = grid_underrun_right & unit_rst_n_reg[RESET_RECT_R];
  wire       prev_underrun_live = prev_underrun & unit_rst_n_reg[RESET_COST];
  wire       run_overflow_live = run_overflow & unit_rst_n_reg[RESET_REFINE];
  wire [2:0] grid_total = {1'b0, grid_pending_reg} + {2'b00, left_underrun} + {2'b00, right_underrun};

  assign cnt_grid_underrun = (grid_total != 3'd0);
  assign cnt_prev_underrun = prev_underrun_live;
  assign cnt_run_overflow = run_overflow_live;
  assign cnt_map_drop = dma_drop;

  always @(posedge clk) begin
    if (!rst_n) grid_pending_reg <= 2'd0;
    else if (grid_total > 3'd4) grid_pending_reg <= 2'd3;
    else if (grid_total != 3'd0) grid_pending_reg <= grid_total[1:0] - 2'd1;
  end

  reg [`GSN_ERR_W-1:0] err_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_event_reg <= {`GSN_ERR_W{1'b0}};
    end else begin
      err_event_reg <= {`GSN_ERR_W{1'b0}};
      err_event_reg[`GSN_ERR_L_SHORT_LINE] <= err_left_short_line;
      err_event_reg[`GSN_ERR_L_LONG_LINE] <= err_left_long_line;
      err_event_reg[`GSN_ERR_L_SHORT_FRAME] <= err_left_short_frame;
      err_event_reg[`GSN_ERR_L_LONG_FRAME] <= err_left_long_frame;
      err_event_reg[`GSN_ERR_R_SHORT_LINE] <= err_right_short_line;
      err_event_reg[`GSN_ERR_R_LONG_LINE] <= err_right_long_line;
      err_event_reg[`GSN_ERR_R_SHORT_FRAME] <= err_right_short_frame;
      err_event_reg[`GSN_ERR_R_LONG_FRAME] <= err_right_long_frame;
      err_event_reg[`GSN_ERR_SOF_UNPAIRED] <= err_sof_unpaired;
      err_event_reg[`GSN_ERR_FRAME_SKIPPED] <= err_frame_skipped;
      err_event_reg[`GSN_ERR_AXI_READ] <= dma_read_error;
      err_event_reg[`GSN_ERR_AXI_WRITE] <= dma_write_error;
      err_event_reg[`GSN_ERR_MAP_DROP] <= dma_drop;
      err_event_reg[`GSN_ERR_GRID_UNDERRUN] <= left_underrun | right_underrun;
      err_event_reg[`GSN_ERR_PREV_UNDERRUN] <= prev_underrun_live;
      err_event_reg[`GSN_ERR_RUN_OVERFLOW] <= run_overflow_live;
    end
  end

  assign err_event = err_event_reg;

endmodule
