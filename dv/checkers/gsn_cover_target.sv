// Cover points of the lag target engine: the cases of the lag rule

module gsn_cover_target (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] walk_state_reg,
    input logic [ 5:0] stage_valid_reg,
    input logic [31:0] offset_reg,
    input logic [31:0] spaced4_reg,
    input logic        advance4_reg,
    input logic        first4_reg,
    input logic        capped
);

  localparam logic [2:0] WALK_SUM = 3'd6;

  wire sum = walk_state_reg == WALK_SUM;
  wire step = stage_valid_reg[4] && !first4_reg;

  default clocking @(posedge clk);
  endclocking

  // Target E(Rc(y)) + L, or pulled earlier by the rows after it
  c_lag_on_schedule : cover property (disable iff (!rst_n) sum && offset_reg == 32'd0);
  c_lag_pulled_early : cover property (disable iff (!rst_n) sum && offset_reg[31]);

  // Ramps: ahead of a group of rows that share a reach, and the 64-cycle
  // step limit carrying a ramp on where the reach advances by one
  c_lag_group_ramp : cover property (disable iff (!rst_n)
      step && !advance4_reg && spaced4_reg[31]);
  c_lag_step_limit : cover property (disable iff (!rst_n) step && capped);

endmodule
