// Cover points of refinement's vote slots: all eight taken, and a tail job waiting for one

module gsn_cover_refine (
    input logic       clk,
    input logic       rst_n,
    input logic       tail_active,
    input logic       tail_begin,
    input logic       slot_free,
    input logic [3:0] jobs_waiting
);

  // The unit's reset comes through a register of gsn_top, so nothing is
  // counted until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  default clocking @(posedge clk);
  endclocking

  c_eight_jobs_waiting : cover property (disable iff (!rst_n || !reset_seen) jobs_waiting == 4'd8);
  c_tail_waits_for_slot : cover property (disable iff (!rst_n || !reset_seen)
      tail_active && tail_begin && !slot_free);

endmodule
