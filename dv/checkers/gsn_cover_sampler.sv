// Cover point of the rectifier's sampler: a sample beyond the cache span

module gsn_cover_sampler (
    input logic clk,
    input logic rst_n,
    input logic pipe_en,
    input logic a_valid_reg,
    input logic span_below
);

  default clocking @(posedge clk);
  endclocking

  c_beyond_span : cover property (disable iff (!rst_n) pipe_en && a_valid_reg && span_below);

endmodule
