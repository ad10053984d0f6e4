// Cover point of the cost unit: a search offset that leaves a pixel no candidate

module gsn_cover_cost #(
    parameter LANES = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pipe_en,
    input logic             m_strobe,
    input logic             m_valid,
    input logic [LANES-1:0] m_cost_invalid
);

  default clocking @(posedge clk);
  endclocking

  // Lanes of the first half hold the lowest disparities, so one of them off
  // the left edge means every candidate is.
  c_all_candidates_off_edge : cover property (disable iff (!rst_n)
      pipe_en && m_strobe && m_valid && &m_cost_invalid);

endmodule
