// Cover points of the register file: shadow writes while a frame is in flight and GO cleared

module gsn_cover_regs (
    input logic clk,
    input logic rst_n,

    input logic        wr,
    input logic [11:0] index,
    input logic [ 1:0] frames_in_flight,
    input logic        ctrl_write,
    input logic        go_write_value,
    input logic        go
);

  // Shadow registers sit from ENABLE to ARM_THRESHOLD
  localparam logic [11:0] SHADOW_FIRST = 12'h014;
  localparam logic [11:0] SHADOW_LAST = 12'h050;

  wire shadow_write = wr && index >= SHADOW_FIRST && index <= SHADOW_LAST;

  default clocking @(posedge clk);
  endclocking

  c_shadow_write_mid_frame : cover property (disable iff (!rst_n)
      shadow_write && frames_in_flight != 2'd0);
  c_go_cleared : cover property (disable iff (!rst_n) ctrl_write && !go_write_value && go);
  c_go_cleared_mid_frame : cover property (disable iff (!rst_n)
      ctrl_write && !go_write_value && go && frames_in_flight != 2'd0);

endmodule
