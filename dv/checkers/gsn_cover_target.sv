// Cover points of the lag target engine: the cases of the lag rule

module gsn_cover_target (
    input logic        clk,
    input logic        rst_n,
    input logic        frame_cancel,
    input logic [ 3:0] walk_state_reg,
    input logic [ 5:0] stage_valid_reg,
    input logic        capped,
    input logic        first5_reg,
    input logic        keep_floor,
    input logic [31:0] offset_sum,
    input logic [31:0] offset_reg,
    input logic [31:0] lower_reg
);

  localparam logic [3:0] WALK_SUM = 4'd7;

  // How the last step of the walk, the one of row y itself, set each bound
  logic capped5_reg;
  logic ramp_reg;
  logic limit_reg;

  always_ff @(posedge clk) begin
    if (stage_valid_reg[4]) capped5_reg <= capped;
    if (stage_valid_reg[5]) begin
      ramp_reg  <= !keep_floor;
      limit_reg <= !first5_reg && capped5_reg && offset_sum[31];
    end
  end

  // Both bounds are offsets from Ev(y) + L, U never above zero
  wire sum = walk_state_reg == WALK_SUM && !frame_cancel;
  wire floor_above = $signed(lower_reg) > $signed(offset_reg);
  wire floor_over_lag = $signed(lower_reg) > 0;
  wire upper_early = offset_reg[31];

  default clocking @(posedge clk);
  endclocking

  // Target Ev + L
  c_lag_on_schedule : cover property (disable iff (!rst_n) sum && !upper_early && !floor_over_lag);

  // Lo above U, from the row's own floor or ramped up ahead of a later one
  c_lag_floor_wins : cover property (disable iff (!rst_n) sum && floor_above && !ramp_reg);
  c_lag_floor_ramp : cover property (disable iff (!rst_n) sum && floor_above && ramp_reg);

  // U pulled earlier ahead of a group, by the spacing of W or by the 64-cycle term
  c_lag_group_ramp : cover property (disable iff (!rst_n) sum && upper_early && !floor_above);
  c_lag_step_limit : cover property (disable iff (!rst_n) sum && upper_early && !floor_above && limit_reg);

endmodule
