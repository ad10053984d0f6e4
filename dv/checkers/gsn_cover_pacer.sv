// Cover points of the output pacer: output backpressure in each of its states

module gsn_cover_pacer (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cycle,
    input logic        s_out_ready,
    input logic        m_axis_out_tready,
    input logic        tvalid_reg,
    input logic        sched_valid_reg,
    input logic        start_ok_reg,
    input logic [31:0] sched_start_reg,
    input logic        col_first,
    input logic        col_last,
    input logic        offer
);

  // A row is late when its first pixel is offered two cycles or more after
  // its start cycle, which then follows the row before it back to back.
  logic late_row_reg;
  wire [31:0] start_delay = cycle - sched_start_reg;
  wire late_start = offer && col_first && !start_delay[31] && start_delay > 32'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) late_row_reg <= 1'b0;
    else if (offer && col_first) late_row_reg <= late_start;
  end

  wire held = tvalid_reg && !m_axis_out_tready;

  default clocking @(posedge clk);
  endclocking

  // States
  c_row_on_time : cover property (disable iff (!rst_n) offer && col_first && !late_start);
  c_row_late : cover property (disable iff (!rst_n) late_start);

  // Backpressure in each
  c_ready_low_waiting : cover property (disable iff (!rst_n)
      !m_axis_out_tready && !tvalid_reg && col_first && sched_valid_reg && !start_ok_reg);
  c_held_first_pixel : cover property (disable iff (!rst_n) held && col_first);
  c_held_on_time_row : cover property (disable iff (!rst_n)
      held && !col_first && !col_last && !late_row_reg);
  c_held_late_row : cover property (disable iff (!rst_n)
      held && !col_first && !col_last && late_row_reg);
  c_held_last_pixel : cover property (disable iff (!rst_n) held && col_last);
  c_held_buffer_full : cover property (disable iff (!rst_n) held && !s_out_ready);

endmodule
