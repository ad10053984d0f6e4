// Cover points of the output pacer: output backpressure in each of its states, the late-row term and the room bound

module gsn_cover_pacer #(
    parameter int IMG_WIDTH = 1920
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cycle,
    input logic        s_out_ready,
    input logic        m_axis_out_tready,
    input logic        tvalid_reg,
    input logic        handshake,
    input logic        sched_valid_reg,
    input logic        row_ready,
    input logic        due_row,
    input logic        col_first,
    input logic        col_last,
    input logic [31:0] lead_now,
    input logic        late_resolve,
    input logic [31:0] late_end,
    input logic [31:0] late_sum,
    input logic [31:0] late_cap_reg,
    input logic [31:0] row_lead_reg,
    input logic        room_due_row
);

  // Offer and line of the pixel at the port
  // A pixel is on its line when it is offered in the cycle after its lead.
  // One offered later is behind it, and the pixels after it leave one a cycle
  // until the row is back on its line.
  logic tvalid_prev_reg;
  logic handshake_prev_reg;
  logic behind_reg;

  wire offer_start = tvalid_reg && (!tvalid_prev_reg || handshake_prev_reg);
  wire [31:0] lateness = cycle - lead_now - 32'd1;
  wire offered_behind = !lateness[31] && lateness != 32'd0;
  wire behind = offer_start ? offered_behind : behind_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tvalid_prev_reg <= 1'b0;
      handshake_prev_reg <= 1'b0;
      behind_reg <= 1'b0;
    end else begin
      tvalid_prev_reg <= tvalid_reg;
      handshake_prev_reg <= handshake;
      if (offer_start) behind_reg <= offered_behind;
    end
  end

  wire held = tvalid_reg && !m_axis_out_tready;
  wire mid_row = !col_first && !col_last;

  // Late-row term of the row at the head against its target and against
  // leave + W, as leads, in the cycle it is resolved. The lead of deadline D
  // is D - 2W + 1.
  localparam logic [31:0] SPACING_LEAD = 32'(IMG_WIDTH - 1);
  wire [31:0] late_term = cap_under_sum[31] ? late_cap_reg : late_sum;
  wire [31:0] term_over_target = late_term - row_lead_reg;
  wire [31:0] term_over_spacing = late_term - (late_end - SPACING_LEAD);
  wire [31:0] cap_under_sum = late_cap_reg - late_sum;

  default clocking @(posedge clk);
  endclocking

  // Rows on their line and rows catching up
  c_row_on_time : cover property (disable iff (!rst_n) offer_start && col_first && !offered_behind);
  c_row_late : cover property (disable iff (!rst_n) handshake && handshake_prev_reg && !col_first);

  // Backpressure in each state
  c_ready_low_waiting : cover property (disable iff (!rst_n)
      !m_axis_out_tready && !tvalid_reg && col_first && sched_valid_reg && !(row_ready && due_row));
  c_held_first_pixel : cover property (disable iff (!rst_n) held && col_first);
  c_held_on_time_row : cover property (disable iff (!rst_n) held && mid_row && !behind);
  c_held_late_row : cover property (disable iff (!rst_n) held && mid_row && behind);
  c_held_last_pixel : cover property (disable iff (!rst_n) held && col_last);
  c_held_buffer_full : cover property (disable iff (!rst_n) held && !s_out_ready);

  // Late-row term K later than the target, from the previous row's leave
  // and held at Ev + 16P
  c_late_row_term : cover property (disable iff (!rst_n)
      late_resolve && !term_over_target[31] && term_over_target != 32'd0 &&
      !term_over_spacing[31] && term_over_spacing != 32'd0);
  c_late_row_cap : cover property (disable iff (!rst_n) late_resolve && cap_under_sum[31]);

  // A row's first pixel offered on the room line ahead of its deadline's line
  c_room_line : cover property (disable iff (!rst_n)
      !tvalid_reg && col_first && sched_valid_reg && room_due_row && !(row_ready && due_row));

endmodule
