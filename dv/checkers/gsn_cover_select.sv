// Cover point of winner selection: a tie that the lowest disparity wins

module gsn_cover_select #(
    parameter INDEX_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pipe_en,
    input logic               m_strobe,
    input logic               m_valid,
    input logic               m_best_ok,
    input logic [INDEX_W-1:0] m_best,
    input logic [        7:0] m_margin
);

  default clocking @(posedge clk);
  endclocking

  c_tie_lowest_disparity : cover property (disable iff (!rst_n)
      pipe_en && m_strobe && m_valid && m_best_ok && m_best == '0 && m_margin == 8'd0);

endmodule
