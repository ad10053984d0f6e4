// Cover points of gsn_top: frame events, error bits and the error sources

module gsn_cover_top #(
    parameter IMG_HEIGHT = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] err_event,
    input logic        frame_cancel,
    input logic        grid_underrun_left,
    input logic        grid_underrun_right,
    input logic        prev_underrun,
    input logic        run_overflow,
    input logic        dma_drop,

    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp,

    input logic        out_valid,
    input logic        out_ready,
    input logic [11:0] out_row,
    input logic        pair_start,
    input logic [11:0] pair_index
);

  localparam logic [11:0] LAST_ROW = 12'(IMG_HEIGHT - 1);
  localparam bit ODD_HEIGHT = (IMG_HEIGHT % 2) == 1;

  default clocking @(posedge clk);
  endclocking

  // Frame events
  c_frame_cancel : cover property (disable iff (!rst_n) frame_cancel);

  // Error bits
  c_err_l_short_line : cover property (disable iff (!rst_n) err_event[0]);
  c_err_l_long_line : cover property (disable iff (!rst_n) err_event[1]);
  c_err_l_short_frame : cover property (disable iff (!rst_n) err_event[2]);
  c_err_l_long_frame : cover property (disable iff (!rst_n) err_event[3]);
  c_err_r_short_line : cover property (disable iff (!rst_n) err_event[4]);
  c_err_r_long_line : cover property (disable iff (!rst_n) err_event[5]);
  c_err_r_short_frame : cover property (disable iff (!rst_n) err_event[6]);
  c_err_r_long_frame : cover property (disable iff (!rst_n) err_event[7]);
  c_err_sof_unpaired : cover property (disable iff (!rst_n) err_event[8]);
  c_err_frame_skipped : cover property (disable iff (!rst_n) err_event[9]);
  c_err_axi_read : cover property (disable iff (!rst_n) err_event[10]);
  c_err_axi_write : cover property (disable iff (!rst_n) err_event[11]);
  c_err_map_drop : cover property (disable iff (!rst_n) err_event[12]);
  c_err_grid_underrun : cover property (disable iff (!rst_n) err_event[13]);
  c_err_prev_underrun : cover property (disable iff (!rst_n) err_event[14]);
  c_err_run_overflow : cover property (disable iff (!rst_n) err_event[15]);

  // Error sources
  c_grid_underrun_left : cover property (disable iff (!rst_n) grid_underrun_left);
  c_grid_underrun_right : cover property (disable iff (!rst_n) grid_underrun_right);
  c_rresp_error : cover property (disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  c_bresp_error : cover property (disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);
  c_prev_underrun : cover property (disable iff (!rst_n) prev_underrun);
  c_run_overflow : cover property (disable iff (!rst_n) run_overflow);
  c_map_drop : cover property (disable iff (!rst_n) dma_drop);

  // Output backpressure that reaches refine, and so holds the pipeline,
  // while the single-row pair at the bottom of a frame of odd height runs
  localparam logic [11:0] LAST_PAIR = 12'((IMG_HEIGHT - 1) / 2);
  logic last_pair_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) last_pair_reg <= 1'b0;
    else if (pair_start) last_pair_reg <= pair_index == LAST_PAIR;
  end

  c_odd_last_row_held : cover property (disable iff (!rst_n)
      ODD_HEIGHT && last_pair_reg && out_valid && !out_ready);

endmodule
