// Input framer that leaves reset in the first cycle
`include "gsn_defs.vh"

// Every input is free. The framer is held in reset in the first cycle only, so
// that gold and gate start from their reset values.
module gsn_top_framer_proof #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input [`GSN_TIME_W-1:0] cycle,

    input  [`GSN_IN_W-1:0] s_axis_tdata,
    input                  s_axis_tvalid,
    output                 s_axis_tready,
    input                  s_axis_tuser,
    input                  s_axis_tlast,

    output sof_seen,
    input  sof_accept,
    input  sof_tag,
    input  cancel,
    input  sof_pending,

    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,

    output                   m_src_valid,
    input                    m_src_ready,
    output [`GSN_LUMA_W-1:0] m_src_luma,
    output [ `GSN_ROW_W-1:0] m_src_row,
    output [ `GSN_COL_W-1:0] m_src_col,
    output                   m_src_tag,
    output                   row_done,
    output                   row_done_tag,
    output [`GSN_TIME_W-1:0] row_done_stamp,

    output err_short_line,
    output err_long_line,
    output err_short_frame,
    output err_long_frame
);

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire framer_rst_n = rst_n & started_reg;

  gsn_top_framer #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_framer (
      .clk            (clk),
      .rst_n          (framer_rst_n),
      .cycle          (cycle),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .sof_seen       (sof_seen),
      .sof_accept     (sof_accept),
      .sof_tag        (sof_tag),
      .cancel         (cancel),
      .sof_pending    (sof_pending),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .m_src_valid    (m_src_valid),
      .m_src_ready    (m_src_ready),
      .m_src_luma     (m_src_luma),
      .m_src_row      (m_src_row),
      .m_src_col      (m_src_col),
      .m_src_tag      (m_src_tag),
      .row_done       (row_done),
      .row_done_tag   (row_done_tag),
      .row_done_stamp (row_done_stamp),
      .err_short_line (err_short_line),
      .err_long_line  (err_long_line),
      .err_short_frame(err_short_frame),
      .err_long_frame (err_long_frame)
  );

endmodule
