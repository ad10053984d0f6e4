`include "gsn_defs.vh"

// Gossan-SGM top level. The framers turn both input streams into exactly W x H
// frames for the rectifiers, and the sequencer starts rectified rows and
// census pairs as the source rows arrive. The chain from the rectifiers' read
// side to gsn_refine runs under pipe_en, and the pacer sends each output row
// on its deadline from a buffer of a few rows behind gsn_refine. Every gate
// and register between the units sits in gsn_top_glue, so that this level
// holds only instances and the nets between them.
module gsn_top #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,

    input  [`GSN_IN_W-1:0] s_axis_left_tdata,
    input                  s_axis_left_tvalid,
    output                 s_axis_left_tready,
    input                  s_axis_left_tuser,
    input                  s_axis_left_tlast,

    input  [`GSN_IN_W-1:0] s_axis_right_tdata,
    input                  s_axis_right_tvalid,
    output                 s_axis_right_tready,
    input                  s_axis_right_tuser,
    input                  s_axis_right_tlast,

    output [`GSN_WORD_W-1:0] m_axis_out_tdata,
    output                   m_axis_out_tvalid,
    input                    m_axis_out_tready,
    output                   m_axis_out_tuser,
    output                   m_axis_out_tlast,

    output [  `GSN_AXI_ID_W-1:0] m_axi_awid,
    output [`GSN_AXI_ADDR_W-1:0] m_axi_awaddr,
    output [                7:0] m_axi_awlen,
    output [                2:0] m_axi_awsize,
    output [                1:0] m_axi_awburst,
    output                       m_axi_awlock,
    output [                3:0] m_axi_awcache,
    output [                2:0] m_axi_awprot,
    output [                3:0] m_axi_awqos,
    output                       m_axi_awvalid,
    input                        m_axi_awready,

    output [`GSN_AXI_DATA_W-1:0] m_axi_wdata,
    output [`GSN_AXI_STRB_W-1:0] m_axi_wstrb,
    output                       m_axi_wlast,
    output                       m_axi_wvalid,
    input                        m_axi_wready,

    input  [`GSN_AXI_ID_W-1:0] m_axi_bid,
    input  [              1:0] m_axi_bresp,
    input                      m_axi_bvalid,
    output                     m_axi_bready,

    output [  `GSN_AXI_ID_W-1:0] m_axi_arid,
    output [`GSN_AXI_ADDR_W-1:0] m_axi_araddr,
    output [                7:0] m_axi_arlen,
    output [                2:0] m_axi_arsize,
    output [                1:0] m_axi_arburst,
    output                       m_axi_arlock,
    output [                3:0] m_axi_arcache,
    output [                2:0] m_axi_arprot,
    output [                3:0] m_axi_arqos,
    output                       m_axi_arvalid,
    input                        m_axi_arready,

    input  [  `GSN_AXI_ID_W-1:0] m_axi_rid,
    input  [`GSN_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                1:0] m_axi_rresp,
    input                        m_axi_rlast,
    input                        m_axi_rvalid,
    output                       m_axi_rready,

    input                        s_apb_psel,
    input                        s_apb_penable,
    input  [`GSN_APB_ADDR_W-1:0] s_apb_paddr,
    input                        s_apb_pwrite,
    input  [               31:0] s_apb_pwdata,
    input  [                3:0] s_apb_pstrb,
    input  [                2:0] s_apb_pprot,
    output [               31:0] s_apb_prdata,
    output                       s_apb_pready,
    output                       s_apb_pslverr,

    output irq_done,
    output irq_error
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam LUMA_W = `GSN_LUMA_W;
  localparam LUMA8_W = `GSN_LUMA8_W;
  localparam SIG_W = `GSN_SIG_W;
  localparam EDGE_W = `GSN_EDGE_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam WORD_W = `GSN_WORD_W;
  localparam CFG_W = `GSN_CFG_W;
  localparam INDEX_W = $clog2(NUM_DISP);
  localparam REACH_W = ROW_W + 1;
  localparam QUEUE_W = 1 + ROW_W + REACH_W;
  localparam QUEUE_DEPTH = 64;
  localparam TARGET_W = 1 + ROW_W + 2 * TIME_W;
  localparam LATE_W = 1 + 2 * TIME_W;
  localparam BOUND_W = 1 + ROW_W + TIME_W;

  // Unit resets and pipeline enables, from the glue
  wire events_rst_n;
  wire seq_rst_n;
  wire queue_rst_n;
  wire target_rst_n;
  wire rect_left_rst_n;
  wire rect_right_rst_n;
  wire census_rst_n;
  wire cost_rst_n;
  wire agg_rst_n;
  wire select_rst_n;
  wire lrc_rst_n;
  wire refine_rst_n;
  wire rect_left_pipe_en;
  wire rect_right_pipe_en;
  wire census_pipe_en;
  wire cost_pipe_en;
  wire agg_pipe_en;
  wire select_pipe_en;
  wire lrc_pipe_en;
  wire refine_pipe_en;
  wire seq_pipe_en;
  wire refine_hold;

  // Registers
  wire go;
  wire [CFG_W-1:0] cfg_bank0;
  wire [CFG_W-1:0] cfg_bank1;
  wire frame_accept;
  wire accept_tag;
  wire frame_done;
  wire [1:0] frames_in_flight;
  wire [`GSN_ERR_W-1:0] err_event;
  wire cnt_grid_underrun;
  wire cnt_prev_underrun;
  wire cnt_run_overflow;
  wire cnt_map_drop;
  wire row_lag_valid;
  wire [TIME_W-1:0] row_lag;

  gsn_regs #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .go               (go),
      .cfg_bank0        (cfg_bank0),
      .cfg_bank1        (cfg_bank1),
      .frame_accept     (frame_accept),
      .accept_tag       (accept_tag),
      .frame_done       (frame_done),
      .frames_in_flight (frames_in_flight),
      .err_event        (err_event),
      .cnt_grid_underrun(cnt_grid_underrun),
      .cnt_prev_underrun(cnt_prev_underrun),
      .cnt_run_overflow (cnt_run_overflow),
      .cnt_map_drop     (cnt_map_drop),
      .row_lag_valid    (row_lag_valid),
      .row_lag          (row_lag),
      .irq_done         (irq_done),
      .irq_error        (irq_error)
  );

  // Acceptance and framing
  wire sof_left;
  wire sof_right;
  wire left_accept;
  wire left_tag;
  wire right_accept;
  wire right_tag;
  wire cancel_left;
  wire cancel_right;
  wire pending_left;
  wire pending_right;
  wire frame_paired;
  /* verilator lint_off UNUSEDSIGNAL */
  wire paired_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire frame_cancel;
  wire cancel_tag;
  wire out_frame_done;
  wire out_frame_done_tag;
  wire dma_frame_done;
  wire dma_frame_done_tag;
  wire err_sof_unpaired;
  wire err_frame_skipped;

  gsn_top_accept u_accept (
      .clk              (clk),
      .rst_n            (rst_n),
      .go               (go),
      .cfg_bank0        (cfg_bank0),
      .cfg_bank1        (cfg_bank1),
      .sof_left         (sof_left),
      .sof_right        (sof_right),
      .left_accept      (left_accept),
      .left_tag         (left_tag),
      .right_accept     (right_accept),
      .right_tag        (right_tag),
      .cancel_left      (cancel_left),
      .cancel_right     (cancel_right),
      .pending_left     (pending_left),
      .pending_right    (pending_right),
      .frame_accept     (frame_accept),
      .accept_tag       (accept_tag),
      .frame_paired     (frame_paired),
      .paired_tag       (paired_tag),
      .frame_cancel     (frame_cancel),
      .cancel_tag       (cancel_tag),
      .out_done         (out_frame_done),
      .out_done_tag     (out_frame_done_tag),
      .dma_done         (dma_frame_done),
      .dma_done_tag     (dma_frame_done_tag),
      .frame_done       (frame_done),
      .frames_in_flight (frames_in_flight),
      .err_sof_unpaired (err_sof_unpaired),
      .err_frame_skipped(err_frame_skipped)
  );

  // The framers stamp each beat with the events unit's cycle as it is taken.
  wire [TIME_W-1:0] cycle;

  wire src_left_valid;
  wire src_left_ready;
  wire [LUMA_W-1:0] src_left_luma;
  wire [ROW_W-1:0] src_left_row;
  wire [COL_W-1:0] src_left_col;
  wire src_left_tag;
  wire row_done_left;
  wire row_done_left_tag;
  wire [TIME_W-1:0] row_done_left_stamp;
  wire err_left_short_line;
  wire err_left_long_line;
  wire err_left_short_frame;
  wire err_left_long_frame;

  gsn_top_framer #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_framer_left (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .s_axis_tdata   (s_axis_left_tdata),
      .s_axis_tvalid  (s_axis_left_tvalid),
      .s_axis_tready  (s_axis_left_tready),
      .s_axis_tuser   (s_axis_left_tuser),
      .s_axis_tlast   (s_axis_left_tlast),
      .sof_seen       (sof_left),
      .sof_accept     (left_accept),
      .sof_tag        (left_tag),
      .cancel         (cancel_left),
      .sof_pending    (pending_left),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .m_src_valid    (src_left_valid),
      .m_src_ready    (src_left_ready),
      .m_src_luma     (src_left_luma),
      .m_src_row      (src_left_row),
      .m_src_col      (src_left_col),
      .m_src_tag      (src_left_tag),
      .row_done       (row_done_left),
      .row_done_tag   (row_done_left_tag),
      .row_done_stamp (row_done_left_stamp),
      .err_short_line (err_left_short_line),
      .err_long_line  (err_left_long_line),
      .err_short_frame(err_left_short_frame),
      .err_long_frame (err_left_long_frame)
  );

  wire src_right_valid;
  wire src_right_ready;
  wire [LUMA_W-1:0] src_right_luma;
  wire [ROW_W-1:0] src_right_row;
  wire [COL_W-1:0] src_right_col;
  wire src_right_tag;
  wire row_done_right;
  wire row_done_right_tag;
  wire [TIME_W-1:0] row_done_right_stamp;
  wire err_right_short_line;
  wire err_right_long_line;
  wire err_right_short_frame;
  wire err_right_long_frame;

  gsn_top_framer #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_framer_right (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .s_axis_tdata   (s_axis_right_tdata),
      .s_axis_tvalid  (s_axis_right_tvalid),
      .s_axis_tready  (s_axis_right_tready),
      .s_axis_tuser   (s_axis_right_tuser),
      .s_axis_tlast   (s_axis_right_tlast),
      .sof_seen       (sof_right),
      .sof_accept     (right_accept),
      .sof_tag        (right_tag),
      .cancel         (cancel_right),
      .sof_pending    (pending_right),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .m_src_valid    (src_right_valid),
      .m_src_ready    (src_right_ready),
      .m_src_luma     (src_right_luma),
      .m_src_row      (src_right_row),
      .m_src_col      (src_right_col),
      .m_src_tag      (src_right_tag),
      .row_done       (row_done_right),
      .row_done_tag   (row_done_right_tag),
      .row_done_stamp (row_done_right_stamp),
      .err_short_line (err_right_short_line),
      .err_long_line  (err_right_long_line),
      .err_short_frame(err_right_short_frame),
      .err_long_frame (err_right_long_frame)
  );

  // Source row events
  // The counts of a tag restart when a frame is accepted with it, and again
  // when that frame is cancelled, so the next frame never sees stale rows.
  wire [ROW_W-1:0] rows_done0;
  wire [ROW_W-1:0] rows_done1;
  wire [TIME_W-1:0] last_event0;
  wire [TIME_W-1:0] last_event1;
  wire [TIME_W-1:0] period0;
  wire [TIME_W-1:0] period1;
  wire [TIME_W-1:0] newest_event0;
  wire [TIME_W-1:0] newest_event1;
  wire ring_rd_en;
  wire ring_rd_tag;
  wire [ROW_W-1:0] ring_rd_row;
  wire [TIME_W-1:0] ring_rd_data;
  wire pair_rd_en;
  wire pair_rd_tag;
  wire [ROW_W-1:0] pair_rd_row;
  wire [TIME_W-1:0] pair_rd_data;
  wire events_clear;
  wire events_clear_tag;

  gsn_top_events #(
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_events (
      .clk                 (clk),
      .rst_n               (events_rst_n),
      .cycle               (cycle),
      .row_done_left       (row_done_left),
      .row_done_left_tag   (row_done_left_tag),
      .row_done_left_stamp (row_done_left_stamp),
      .row_done_right      (row_done_right),
      .row_done_right_tag  (row_done_right_tag),
      .row_done_right_stamp(row_done_right_stamp),
      .clear               (events_clear),
      .clear_tag           (events_clear_tag),
      .rows_done0          (rows_done0),
      .rows_done1          (rows_done1),
      .last_event0         (last_event0),
      .last_event1         (last_event1),
      .period0             (period0),
      .period1             (period1),
      .newest_event0       (newest_event0),
      .newest_event1       (newest_event1),
      .ring_rd_en          (ring_rd_en),
      .ring_rd_tag         (ring_rd_tag),
      .ring_rd_row         (ring_rd_row),
      .ring_rd_data        (ring_rd_data),
      .pair_rd_en          (pair_rd_en),
      .pair_rd_tag         (pair_rd_tag),
      .pair_rd_row         (pair_rd_row),
      .pair_rd_data        (pair_rd_data)
  );

  // Row sequencer
  wire row_start;
  wire [ROW_W-1:0] row_index;
  wire row_tag;
  wire [ROW_W-1:0] reach_row;
  wire reach_tag;
  wire reach_valid_left;
  wire signed [REACH_W-1:0] reach_left;
  wire row_busy_left;
  wire reach_valid_right;
  wire signed [REACH_W-1:0] reach_right;
  wire row_busy_right;
  wire source_begun_left;
  wire source_begun_right;
  wire walk_stall_left;
  wire walk_stall_right;
  wire walk_wait_left;
  wire walk_wait_right;
  wire census_row_free;
  wire census_idle;
  wire pair_start;
  wire [ROW_W-1:0] pair_index;
  wire pair_tag;
  wire queue_full;
  wire queue_push;
  wire queue_push_tag;
  wire [ROW_W-1:0] queue_push_row;
  wire signed [REACH_W-1:0] queue_push_reach;

  gsn_top_seq #(
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_seq (
      .clk              (clk),
      .rst_n            (seq_rst_n),
      .pipe_en          (seq_pipe_en),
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
      .reach_valid_left (reach_valid_left),
      .reach_left       (reach_left),
      .row_busy_left    (row_busy_left),
      .source_begun_left(source_begun_left),
      .reach_valid_right(reach_valid_right),
      .reach_right      (reach_right),
      .row_busy_right   (row_busy_right),
      .source_begun_right(source_begun_right),
      .row_start        (row_start),
      .row_index        (row_index),
      .row_tag          (row_tag),
      .row_free         (census_row_free),
      .census_idle      (census_idle),
      .pair_start       (pair_start),
      .pair_index       (pair_index),
      .pair_tag         (pair_tag),
      .queue_full       (queue_full),
      .queue_push       (queue_push),
      .queue_tag        (queue_push_tag),
      .queue_row        (queue_push_row),
      .queue_reach      (queue_push_reach)
  );

  // Reach of every started row, for the pacer
  wire queue_pop;
  wire queue_empty;
  wire [QUEUE_W-1:0] queue_data;

  gsn_top_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (queue_push),
      .push_data({queue_push_tag, queue_push_row, queue_push_reach}),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_data),
      .empty    (queue_empty)
  );

  // Read clients of the DMA
  wire [`GSN_RD_CLIENTS-1:0] rd_req_valid;
  wire [`GSN_RD_CLIENTS-1:0] dma_rd_req_valid;
  wire [`GSN_RD_CLIENTS-1:0] rd_req_ready;
  wire [`GSN_RD_CLIENTS*`GSN_AXI_ADDR_W-1:0] rd_req_addr;
  wire [`GSN_RD_CLIENTS-1:0] rd_beat_valid;
  wire [`GSN_AXI_DATA_W-1:0] rd_beat_data;
  wire [`GSN_RD_BEAT_W-1:0] rd_beat_index;

  // Reach look-ahead of both eyes
  wire ahead_valid_left;
  wire ahead_ready_left;
  wire [ROW_W-1:0] ahead_row_left;
  wire ahead_tag_left;
  wire signed [REACH_W-1:0] ahead_reach_left;
  wire ahead_valid_right;
  wire ahead_ready_right;
  // The right eye offers the same rows as the left one.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_W-1:0] ahead_row_right;
  wire ahead_tag_right;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [REACH_W-1:0] ahead_reach_right;
  wire pace_ahead_valid;
  wire pace_ahead_ready;
  wire signed [REACH_W-1:0] pace_ahead_reach;

  // Rectifiers
  wire rect_valid;
  wire [LUMA_W-1:0] rect_luma_left;
  wire rect_clamp_left;
  wire [ROW_W-1:0] rect_row;
  wire [COL_W-1:0] rect_col;
  wire rect_tag;
  wire grid_underrun_left;

  gsn_rect #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_rect_left (
      .clk          (clk),
      .rst_n        (rect_left_rst_n),
      .pipe_en      (rect_left_pipe_en),
      .rect_en_bank0   (cfg_bank0[`GSN_CFG_RECT_EN]),
      .rect_en_bank1   (cfg_bank1[`GSN_CFG_RECT_EN]),
      .grid_base_bank0 (cfg_bank0[`GSN_CFG_GRID_BASE_L]),
      .grid_base_bank1 (cfg_bank1[`GSN_CFG_GRID_BASE_L]),
      .s_src_valid  (src_left_valid),
      .s_src_ready  (src_left_ready),
      .s_src_luma   (src_left_luma),
      .s_src_row    (src_left_row),
      .s_src_col    (src_left_col),
      .s_src_tag    (src_left_tag),
      .row_start    (row_start),
      .row_index    (row_index),
      .row_tag      (row_tag),
      .reach_row    (reach_row),
      .reach_tag    (reach_tag),
      .reach_valid  (reach_valid_left),
      .reach        (reach_left),
      .peer_reach_valid(reach_valid_right),
      .peer_reach      (reach_right),
      .row_busy     (row_busy_left),
      .source_begun (source_begun_left),
      .walk_stall   (walk_stall_left),
      .peer_walk_stall(walk_stall_right),
      .walk_wait    (walk_wait_left),
      .peer_walk_wait(walk_wait_right),
      .m_rect_valid (rect_valid),
      .m_rect_luma  (rect_luma_left),
      .m_rect_clamp (rect_clamp_left),
      .m_rect_row   (rect_row),
      .m_rect_col   (rect_col),
      .m_rect_tag   (rect_tag),
      .grid_underrun(grid_underrun_left),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (frame_cancel),
      .cancel_tag     (cancel_tag),
      .grid_req_valid (rd_req_valid[`GSN_RD_GRID_L]),
      .grid_req_ready (rd_req_ready[`GSN_RD_GRID_L]),
      .grid_req_addr  (rd_req_addr[`GSN_RD_GRID_L*`GSN_AXI_ADDR_W+:`GSN_AXI_ADDR_W]),
      .grid_beat_valid(rd_beat_valid[`GSN_RD_GRID_L]),
      .grid_beat_data (rd_beat_data),
      .grid_beat_index(rd_beat_index),
      .ahead_valid    (ahead_valid_left),
      .ahead_ready    (ahead_ready_left),
      .ahead_row      (ahead_row_left),
      .ahead_tag      (ahead_tag_left),
      .ahead_reach    (ahead_reach_left)
  );

  // The right rectifier runs in lockstep with the left one, so only its luma
  // is used. The checker compares the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rect_right_valid;
  wire rect_right_clamp;
  wire [ROW_W-1:0] rect_right_row;
  wire [COL_W-1:0] rect_right_col;
  wire rect_right_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LUMA_W-1:0] rect_luma_right;
  wire grid_underrun_right;

  gsn_rect #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_rect_right (
      .clk          (clk),
      .rst_n        (rect_right_rst_n),
      .pipe_en      (rect_right_pipe_en),
      .rect_en_bank0   (cfg_bank0[`GSN_CFG_RECT_EN]),
      .rect_en_bank1   (cfg_bank1[`GSN_CFG_RECT_EN]),
      .grid_base_bank0 (cfg_bank0[`GSN_CFG_GRID_BASE_R]),
      .grid_base_bank1 (cfg_bank1[`GSN_CFG_GRID_BASE_R]),
      .s_src_valid  (src_right_valid),
      .s_src_ready  (src_right_ready),
      .s_src_luma   (src_right_luma),
      .s_src_row    (src_right_row),
      .s_src_col    (src_right_col),
      .s_src_tag    (src_right_tag),
      .row_start    (row_start),
      .row_index    (row_index),
      .row_tag      (row_tag),
      .reach_row    (reach_row),
      .reach_tag    (reach_tag),
      .reach_valid  (reach_valid_right),
      .reach        (reach_right),
      .peer_reach_valid(reach_valid_left),
      .peer_reach      (reach_left),
      .row_busy     (row_busy_right),
      .source_begun (source_begun_right),
      .walk_stall   (walk_stall_right),
      .peer_walk_stall(walk_stall_left),
      .walk_wait    (walk_wait_right),
      .peer_walk_wait(walk_wait_left),
      .m_rect_valid (rect_right_valid),
      .m_rect_luma  (rect_luma_right),
      .m_rect_clamp (rect_right_clamp),
      .m_rect_row   (rect_right_row),
      .m_rect_col   (rect_right_col),
      .m_rect_tag   (rect_right_tag),
      .grid_underrun(grid_underrun_right),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (frame_cancel),
      .cancel_tag     (cancel_tag),
      .grid_req_valid (rd_req_valid[`GSN_RD_GRID_R]),
      .grid_req_ready (rd_req_ready[`GSN_RD_GRID_R]),
      .grid_req_addr  (rd_req_addr[`GSN_RD_GRID_R*`GSN_AXI_ADDR_W+:`GSN_AXI_ADDR_W]),
      .grid_beat_valid(rd_beat_valid[`GSN_RD_GRID_R]),
      .grid_beat_data (rd_beat_data),
      .grid_beat_index(rd_beat_index),
      .ahead_valid    (ahead_valid_right),
      .ahead_ready    (ahead_ready_right),
      .ahead_row      (ahead_row_right),
      .ahead_tag      (ahead_tag_right),
      .ahead_reach    (ahead_reach_right)
  );

  // Census
  wire census_strobe;
  wire census_slot_b;
  wire census_valid;
  wire [ROW_W-1:0] census_row;
  wire [COL_W-1:0] census_col;
  wire census_tag;
  wire census_first;
  wire census_last;
  wire census_last_row;
  wire [LUMA8_W-1:0] census_luma8;
  wire census_clamp;
  wire [SIG_W-1:0] census_left_sig;
  wire [SIG_W-1:0] census_right_sig;
  wire census_right_valid;
  wire [EDGE_W-1:0] census_edge;

  gsn_census #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_census (
      .clk           (clk),
      .rst_n         (census_rst_n),
      .pipe_en       (census_pipe_en),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .s_rect_valid  (rect_valid),
      .s_rect_luma_l (rect_luma_left),
      .s_rect_luma_r (rect_luma_right),
      .s_rect_clamp_l(rect_clamp_left),
      .s_rect_row    (rect_row),
      .s_rect_col    (rect_col),
      .s_rect_tag    (rect_tag),
      .row_free      (census_row_free),
      .idle          (census_idle),
      .pair_start    (pair_start),
      .pair_index    (pair_index),
      .pair_tag      (pair_tag),
      .m_strobe      (census_strobe),
      .m_slot_b      (census_slot_b),
      .m_valid       (census_valid),
      .m_row         (census_row),
      .m_col         (census_col),
      .m_tag         (census_tag),
      .m_first       (census_first),
      .m_last        (census_last),
      .m_last_row    (census_last_row),
      .m_luma8       (census_luma8),
      .m_clamp       (census_clamp),
      .m_left_sig    (census_left_sig),
      .m_right_sig   (census_right_sig),
      .m_right_valid (census_right_valid),
      .m_edge        (census_edge)
  );

  // Costs
  wire cost_strobe;
  wire cost_slot_b;
  wire cost_valid;
  wire [ROW_W-1:0] cost_row;
  wire [COL_W-1:0] cost_col;
  wire cost_tag;
  wire cost_first;
  wire cost_last;
  wire cost_last_row;
  wire [LUMA8_W-1:0] cost_luma8;
  wire cost_clamp;
  wire [EDGE_W-1:0] cost_edge;
  wire [NUM_DISP/2*`GSN_COST_W-1:0] cost_data;
  wire [NUM_DISP/2-1:0] cost_invalid;
  wire prev_underrun;

  gsn_cost #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_cost (
      .clk           (clk),
      .rst_n         (cost_rst_n),
      .pipe_en       (cost_pipe_en),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .s_strobe      (census_strobe),
      .s_slot_b      (census_slot_b),
      .s_valid       (census_valid),
      .s_row         (census_row),
      .s_col         (census_col),
      .s_tag         (census_tag),
      .s_first       (census_first),
      .s_last        (census_last),
      .s_last_row    (census_last_row),
      .s_luma8       (census_luma8),
      .s_clamp       (census_clamp),
      .s_left_sig    (census_left_sig),
      .s_right_sig   (census_right_sig),
      .s_right_valid (census_right_valid),
      .s_edge        (census_edge),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (frame_cancel),
      .cancel_tag     (cancel_tag),
      .prev_req_valid (rd_req_valid[`GSN_RD_PREV]),
      .prev_req_ready (rd_req_ready[`GSN_RD_PREV]),
      .prev_req_addr  (rd_req_addr[`GSN_RD_PREV*`GSN_AXI_ADDR_W+:`GSN_AXI_ADDR_W]),
      .prev_beat_valid(rd_beat_valid[`GSN_RD_PREV]),
      .prev_beat_data (rd_beat_data),
      .prev_beat_index(rd_beat_index),
      .prev_underrun  (prev_underrun),
      .m_strobe      (cost_strobe),
      .m_slot_b      (cost_slot_b),
      .m_valid       (cost_valid),
      .m_row         (cost_row),
      .m_col         (cost_col),
      .m_tag         (cost_tag),
      .m_first       (cost_first),
      .m_last        (cost_last),
      .m_last_row    (cost_last_row),
      .m_luma8       (cost_luma8),
      .m_clamp       (cost_clamp),
      .m_edge        (cost_edge),
      .m_cost_data   (cost_data),
      .m_cost_invalid(cost_invalid)
  );

  // Aggregation
  wire agg_strobe;
  wire agg_slot_b;
  wire agg_valid;
  wire [ROW_W-1:0] agg_row;
  wire [COL_W-1:0] agg_col;
  wire agg_tag;
  wire agg_first;
  wire agg_last;
  wire agg_last_row;
  wire [LUMA8_W-1:0] agg_luma8;
  wire agg_clamp;
  wire [NUM_DISP*`GSN_SUM_W-1:0] agg_sum;
  wire [NUM_DISP-1:0] agg_invalid;

  gsn_agg #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_agg (
      .clk           (clk),
      .rst_n         (agg_rst_n),
      .pipe_en       (agg_pipe_en),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .s_strobe      (cost_strobe),
      .s_slot_b      (cost_slot_b),
      .s_valid       (cost_valid),
      .s_row         (cost_row),
      .s_col         (cost_col),
      .s_tag         (cost_tag),
      .s_first       (cost_first),
      .s_last        (cost_last),
      .s_last_row    (cost_last_row),
      .s_luma8       (cost_luma8),
      .s_clamp       (cost_clamp),
      .s_edge        (cost_edge),
      .s_cost_data   (cost_data),
      .s_cost_invalid(cost_invalid),
      .m_strobe      (agg_strobe),
      .m_slot_b      (agg_slot_b),
      .m_valid       (agg_valid),
      .m_row         (agg_row),
      .m_col         (agg_col),
      .m_tag         (agg_tag),
      .m_first       (agg_first),
      .m_last        (agg_last),
      .m_last_row    (agg_last_row),
      .m_luma8       (agg_luma8),
      .m_clamp       (agg_clamp),
      .m_sum         (agg_sum),
      .m_invalid     (agg_invalid)
  );

  // Selection
  wire select_strobe;
  wire select_slot_b;
  wire select_valid;
  wire [ROW_W-1:0] select_row;
  wire [COL_W-1:0] select_col;
  wire select_tag;
  wire select_first;
  wire select_last;
  wire select_last_row;
  wire [LUMA8_W-1:0] select_luma8;
  wire select_clamp;
  wire [INDEX_W-1:0] select_best;
  wire select_best_ok;
  wire select_unique;
  wire [`GSN_FRAC_W-1:0] select_frac;
  wire [7:0] select_margin;
  wire [INDEX_W-1:0] select_rv_index;
  wire [NUM_DISP*INDEX_W-1:0] select_rv_tail;

  gsn_select #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_select (
      .clk       (clk),
      .rst_n     (select_rst_n),
      .pipe_en   (select_pipe_en),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .s_strobe  (agg_strobe),
      .s_slot_b  (agg_slot_b),
      .s_valid   (agg_valid),
      .s_row     (agg_row),
      .s_col     (agg_col),
      .s_tag     (agg_tag),
      .s_first   (agg_first),
      .s_last    (agg_last),
      .s_last_row(agg_last_row),
      .s_luma8   (agg_luma8),
      .s_clamp   (agg_clamp),
      .s_sum     (agg_sum),
      .s_invalid (agg_invalid),
      .m_strobe  (select_strobe),
      .m_slot_b  (select_slot_b),
      .m_valid   (select_valid),
      .m_row     (select_row),
      .m_col     (select_col),
      .m_tag     (select_tag),
      .m_first   (select_first),
      .m_last    (select_last),
      .m_last_row(select_last_row),
      .m_luma8   (select_luma8),
      .m_clamp   (select_clamp),
      .m_best    (select_best),
      .m_best_ok (select_best_ok),
      .m_unique  (select_unique),
      .m_frac    (select_frac),
      .m_margin  (select_margin),
      .m_rv_index(select_rv_index),
      .m_rv_tail (select_rv_tail)
  );

  // Left-right check
  wire lrc_strobe;
  wire lrc_slot_b;
  wire lrc_valid;
  wire [ROW_W-1:0] lrc_row;
  wire [COL_W-1:0] lrc_col;
  wire lrc_tag;
  wire lrc_first;
  wire lrc_last;
  wire lrc_last_row;
  wire [LUMA8_W-1:0] lrc_luma8;
  wire lrc_clamp;
  wire [`GSN_DISP_W-1:0] lrc_disp;
  wire [`GSN_CONF_W-1:0] lrc_conf;
  wire lrc_ok;
  wire [INDEX_W-1:0] lrc_index;

  gsn_lrc #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_lrc (
      .clk       (clk),
      .rst_n     (lrc_rst_n),
      .pipe_en   (lrc_pipe_en),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .s_strobe  (select_strobe),
      .s_slot_b  (select_slot_b),
      .s_valid   (select_valid),
      .s_row     (select_row),
      .s_col     (select_col),
      .s_tag     (select_tag),
      .s_first   (select_first),
      .s_last    (select_last),
      .s_last_row(select_last_row),
      .s_luma8   (select_luma8),
      .s_clamp   (select_clamp),
      .s_best    (select_best),
      .s_best_ok (select_best_ok),
      .s_unique  (select_unique),
      .s_frac    (select_frac),
      .s_margin  (select_margin),
      .s_rv_index(select_rv_index),
      .s_rv_tail (select_rv_tail),
      .m_strobe  (lrc_strobe),
      .m_slot_b  (lrc_slot_b),
      .m_valid   (lrc_valid),
      .m_row     (lrc_row),
      .m_col     (lrc_col),
      .m_tag     (lrc_tag),
      .m_first   (lrc_first),
      .m_last    (lrc_last),
      .m_last_row(lrc_last_row),
      .m_luma8   (lrc_luma8),
      .m_clamp   (lrc_clamp),
      .m_disp    (lrc_disp),
      .m_conf    (lrc_conf),
      .m_ok      (lrc_ok),
      .m_index   (lrc_index)
  );

  // Refinement
  wire run_overflow;
  wire out_valid;
  wire out_ready;
  wire [WORD_W-1:0] out_word;
  // The buffer fills in raster order, so the position of a word is counted in
  // the pacer and the checker compares it with these.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_W-1:0] out_row;
  wire [COL_W-1:0] out_col;
  wire out_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  gsn_refine #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_refine (
      .clk         (clk),
      .rst_n       (refine_rst_n),
      .pipe_en     (refine_pipe_en),
      .cfg_bank0   (cfg_bank0),
      .cfg_bank1   (cfg_bank1),
      .s_strobe    (lrc_strobe),
      .s_slot_b    (lrc_slot_b),
      .s_valid     (lrc_valid),
      .s_row       (lrc_row),
      .s_col       (lrc_col),
      .s_tag       (lrc_tag),
      .s_first     (lrc_first),
      .s_last      (lrc_last),
      .s_last_row  (lrc_last_row),
      .s_luma8     (lrc_luma8),
      .s_clamp     (lrc_clamp),
      .s_disp      (lrc_disp),
      .s_conf      (lrc_conf),
      .s_ok        (lrc_ok),
      .s_index     (lrc_index),
      .hold        (refine_hold),
      .run_overflow(run_overflow),
      .m_out_valid (out_valid),
      .m_out_ready (out_ready),
      .m_out_word  (out_word),
      .m_out_row   (out_row),
      .m_out_col   (out_col),
      .m_out_tag   (out_tag)
  );

  // Lag targets and pair bounds
  wire target_pop;
  wire target_empty;
  wire [TARGET_W-1:0] target_data;
  wire [LATE_W-1:0] target_late;
  wire bound_pop;
  wire bound_empty;
  wire [BOUND_W-1:0] bound_data;

  gsn_top_target #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_target (
      .clk          (clk),
      .rst_n        (target_rst_n),
      .cycle        (cycle),
      .s_ahead_valid(pace_ahead_valid),
      .s_ahead_ready(pace_ahead_ready),
      .s_ahead_row  (ahead_row_left),
      .s_ahead_tag  (ahead_tag_left),
      .s_ahead_reach(pace_ahead_reach),
      .frame_cancel (frame_cancel),
      .cancel_tag   (cancel_tag),
      .rows_done0   (rows_done0),
      .rows_done1   (rows_done1),
      .period0      (period0),
      .period1      (period1),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_tag  (ring_rd_tag),
      .ring_rd_row  (ring_rd_row),
      .ring_rd_data (ring_rd_data),
      .pair_rd_en   (pair_rd_en),
      .pair_rd_tag  (pair_rd_tag),
      .pair_rd_row  (pair_rd_row),
      .pair_rd_data (pair_rd_data),
      .target_pop   (target_pop),
      .target_empty (target_empty),
      .target_data  (target_data),
      .target_late  (target_late),
      .bound_pop    (bound_pop),
      .bound_empty  (bound_empty),
      .bound_data   (bound_data)
  );

  // Output pacer
  // The refinement words, the reach queue, the target entries and the pair
  // bounds reach it through the glue's masks.
  wire pace_out_valid;
  wire pace_queue_empty;
  wire pace_target_empty;
  wire pace_bound_empty;
  wire map_valid;
  wire [WORD_W-1:0] map_word;
  wire [ROW_W-1:0] map_row;
  wire [COL_W-1:0] map_col;
  wire map_tag;

  gsn_top_pacer #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_pacer (
      .clk              (clk),
      .rst_n            (rst_n),
      .cycle            (cycle),
      .s_out_valid      (pace_out_valid),
      .s_out_ready      (out_ready),
      .s_out_word       (out_word),
      .queue_empty      (pace_queue_empty),
      .queue_pop        (queue_pop),
      .queue_tag        (queue_data[QUEUE_W-1]),
      .queue_row        (queue_data[QUEUE_W-2-:ROW_W]),
      .queue_reach      ($signed(queue_data[REACH_W-1:0])),
      .target_empty     (pace_target_empty),
      .target_pop       (target_pop),
      .target_data      (target_data),
      .target_late      (target_late),
      .bound_empty      (pace_bound_empty),
      .bound_pop        (bound_pop),
      .bound_data       (bound_data),
      .m_axis_out_tdata (m_axis_out_tdata),
      .m_axis_out_tvalid(m_axis_out_tvalid),
      .m_axis_out_tready(m_axis_out_tready),
      .m_axis_out_tuser (m_axis_out_tuser),
      .m_axis_out_tlast (m_axis_out_tlast),
      .map_valid        (map_valid),
      .map_word         (map_word),
      .map_row          (map_row),
      .map_col          (map_col),
      .map_tag          (map_tag),
      .row_lag_valid    (row_lag_valid),
      .row_lag          (row_lag),
      .frame_done       (out_frame_done),
      .frame_done_tag   (out_frame_done_tag)
  );

  // AXI4 master
  wire dma_drop;
  wire dma_write_error;
  wire dma_read_error;

  gsn_dma #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .map_valid         (map_valid),
      .map_word          (map_word),
      .map_row           (map_row),
      .map_col           (map_col),
      .map_tag           (map_tag),
      .rd_req_valid      (dma_rd_req_valid),
      .rd_req_ready      (rd_req_ready),
      .rd_req_addr       (rd_req_addr),
      .rd_beat_valid     (rd_beat_valid),
      .rd_beat_data      (rd_beat_data),
      .rd_beat_index     (rd_beat_index),
      .dma_drop          (dma_drop),
      .dma_write_error   (dma_write_error),
      .dma_read_error    (dma_read_error),
      .dma_frame_done    (dma_frame_done),
      .dma_frame_done_tag(dma_frame_done_tag),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready)
  );

  // Glue between the units
  gsn_top_glue u_glue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .events_rst_n         (events_rst_n),
      .seq_rst_n            (seq_rst_n),
      .queue_rst_n          (queue_rst_n),
      .target_rst_n         (target_rst_n),
      .rect_left_rst_n      (rect_left_rst_n),
      .rect_right_rst_n     (rect_right_rst_n),
      .census_rst_n         (census_rst_n),
      .cost_rst_n           (cost_rst_n),
      .agg_rst_n            (agg_rst_n),
      .select_rst_n         (select_rst_n),
      .lrc_rst_n            (lrc_rst_n),
      .refine_rst_n         (refine_rst_n),
      .refine_hold          (refine_hold),
      .rect_left_pipe_en    (rect_left_pipe_en),
      .rect_right_pipe_en   (rect_right_pipe_en),
      .census_pipe_en       (census_pipe_en),
      .cost_pipe_en         (cost_pipe_en),
      .agg_pipe_en          (agg_pipe_en),
      .select_pipe_en       (select_pipe_en),
      .lrc_pipe_en          (lrc_pipe_en),
      .refine_pipe_en       (refine_pipe_en),
      .seq_pipe_en          (seq_pipe_en),
      .frame_accept         (frame_accept),
      .accept_tag           (accept_tag),
      .frame_cancel         (frame_cancel),
      .cancel_tag           (cancel_tag),
      .events_clear         (events_clear),
      .events_clear_tag     (events_clear_tag),
      .rd_req_valid         (rd_req_valid),
      .dma_rd_req_valid     (dma_rd_req_valid),
      .ahead_valid_left     (ahead_valid_left),
      .ahead_reach_left     (ahead_reach_left),
      .ahead_ready_left     (ahead_ready_left),
      .ahead_valid_right    (ahead_valid_right),
      .ahead_reach_right    (ahead_reach_right),
      .ahead_ready_right    (ahead_ready_right),
      .pace_ahead_valid     (pace_ahead_valid),
      .pace_ahead_ready     (pace_ahead_ready),
      .pace_ahead_reach     (pace_ahead_reach),
      .out_valid            (out_valid),
      .queue_empty          (queue_empty),
      .target_empty         (target_empty),
      .bound_empty          (bound_empty),
      .pace_out_valid       (pace_out_valid),
      .pace_queue_empty     (pace_queue_empty),
      .pace_target_empty    (pace_target_empty),
      .pace_bound_empty     (pace_bound_empty),
      .err_left_short_line  (err_left_short_line),
      .err_left_long_line   (err_left_long_line),
      .err_left_short_frame (err_left_short_frame),
      .err_left_long_frame  (err_left_long_frame),
      .err_right_short_line (err_right_short_line),
      .err_right_long_line  (err_right_long_line),
      .err_right_short_frame(err_right_short_frame),
      .err_right_long_frame (err_right_long_frame),
      .err_sof_unpaired     (err_sof_unpaired),
      .err_frame_skipped    (err_frame_skipped),
      .dma_read_error       (dma_read_error),
      .dma_write_error      (dma_write_error),
      .dma_drop             (dma_drop),
      .grid_underrun_left   (grid_underrun_left),
      .grid_underrun_right  (grid_underrun_right),
      .prev_underrun        (prev_underrun),
      .run_overflow         (run_overflow),
      .err_event            (err_event),
      .cnt_grid_underrun    (cnt_grid_underrun),
      .cnt_prev_underrun    (cnt_prev_underrun),
      .cnt_run_overflow     (cnt_run_overflow),
      .cnt_map_drop         (cnt_map_drop)
  );
endmodule
