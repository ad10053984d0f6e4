// Census ring properties of formal/gsn_formal_census.sv, bound to every census
module gsn_formal_census_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        pipe_en,
    input logic        s_rect_valid,
    input logic [11:0] s_rect_luma_l,
    input logic [11:0] s_rect_luma_r,
    input logic        s_rect_clamp_l,
    input logic [11:0] s_rect_col,
    input logic        pair_start,
    input logic [11:0] pair_index,
    input logic        take,
    input logic        read_prev,
    input logic        read_left,
    input logic        read_right,
    input logic [$clog2(IMG_WIDTH)-1:0] read_addr,
    input logic [31:0] read_slots,
    input logic        left_read_reg,
    input logic        right_read_reg,
    input logic [95:0] column_left,
    input logic [95:0] column_right,
    input logic [ 1:0] column_clamp
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int Banks = 16;
  localparam int ColW = $clog2(IMG_WIDTH);
  localparam int WinRows = 8;
  localparam int LastPair = (IMG_HEIGHT + 1) / 2 - 1;
  localparam logic [5:0] FrameRows = 6'(IMG_HEIGHT);

  // Newest pixel given for every ring location, by its row number
  logic [5:0] seq;
  logic [5:0] location_seq[Banks][IMG_WIDTH];
  logic [24:0] location_data[Banks][IMG_WIDTH];
  logic location_valid[Banks][IMG_WIDTH];

  wire push = pipe_en && s_rect_valid;
  wire [5:0] pixel_seq = (s_rect_col == 12'd0) ? seq + 1'b1 : seq;
  wire [ColW-1:0] pixel_col = s_rect_col[ColW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq <= '1;
      for (int bank = 0; bank < Banks; bank++)
        for (int col = 0; col < IMG_WIDTH; col++) location_valid[bank][col] <= 1'b0;
    end else if (push) begin
      seq <= pixel_seq;
      location_valid[pixel_seq[3:0]][pixel_col] <= 1'b1;
      location_seq[pixel_seq[3:0]][pixel_col] <= pixel_seq;
      location_data[pixel_seq[3:0]][pixel_col] <= {s_rect_clamp_l, s_rect_luma_r, s_rect_luma_l};
    end
  end

  // Rows of the running pair
  // Window row w of pair p is row 2p + w - 3 of its frame, clamped, and every
  // frame has H rows from reset on.
  logic [5:0] next_base;
  logic [11:0] issued_pair;
  logic [5:0] issued_base;
  logic [11:0] run_pair;
  logic [5:0] run_base;
  logic [11:0] prev_pair;
  logic [5:0] prev_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_base <= '0;
    end else if (pair_start && pair_index == 12'(LastPair)) begin
      next_base <= next_base + FrameRows;
    end
    if (pair_start) begin
      issued_pair <= pair_index;
      issued_base <= next_base;
    end
    if (take) begin
      run_pair  <= issued_pair;
      run_base  <= issued_base;
      prev_pair <= run_pair;
      prev_base <= run_base;
    end
  end

  // A right read may still serve the previous pair
  logic [5:0] intended[WinRows];

  int frame_row;

  always_comb begin
    frame_row = 0;
    for (int row = 0; row < WinRows; row++) begin
      frame_row = 2 * (read_prev ? int'(prev_pair) : int'(run_pair)) + row - 3;
      if (frame_row < 0) frame_row = 0;
      if (frame_row > IMG_HEIGHT - 1) frame_row = IMG_HEIGHT - 1;
      intended[row] = (read_prev ? prev_base : run_base) + 6'(frame_row);
    end
  end

  // Expected columns of each read, checked when they are captured
  wire reading = pipe_en && (read_left || read_right);
  logic [95:0] expected_left;
  logic [95:0] expected_right;
  logic [ 1:0] expected_clamp;

  always_ff @(posedge clk) begin
    if (reading) begin
      for (int row = 0; row < WinRows; row++) begin
        if (read_left) expected_left[row*12+:12] <= location_data[read_slots[row*4+:4]][read_addr][11:0];
        if (read_right) expected_right[row*12+:12] <= location_data[read_slots[row*4+:4]][read_addr][23:12];
      end
      if (read_left) begin
        expected_clamp[0] <= location_data[read_slots[12+:4]][read_addr][24];
        expected_clamp[1] <= location_data[read_slots[16+:4]][read_addr][24];
      end
    end
  end

  for (genvar row = 0; row < WinRows; row++) begin : g_row
    wire [3:0] slot = read_slots[row*4+:4];

    a_slot :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reading |-> slot == intended[row][3:0])
    else $error("%m: window row %0d reads bank %0d, its row %0d is in bank %0d", row, slot, intended[row],
                intended[row][3:0]);

    a_written :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        reading |-> location_valid[slot][read_addr] && location_seq[slot][read_addr] == intended[row])
    else $error("%m: window row %0d reads row %0d column %0d, the ring holds row %0d there", row,
                intended[row], read_addr, location_seq[slot][read_addr]);
  end

  a_left_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && left_read_reg |=> column_left == $past(expected_left) && column_clamp == $past(expected_clamp))
  else $error("%m: left column read differs from the rows given");

  a_right_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pipe_en && right_read_reg |=> column_right == $past(
      expected_right
  ))
  else $error("%m: right column read differs from the rows given");


  // Run report, read by make formal-sva
  int unsigned report_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_cycles <= 0;
    end else begin
      report_cycles <= report_cycles + 1;
    end
  end

  final $display("SVA twin gsn_formal_census_checker %m: %0d cycles", report_cycles);
endmodule

bind gsn_census gsn_formal_census_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_formal_census_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .pipe_en          (pipe_en),
    .s_rect_valid     (s_rect_valid),
    .s_rect_luma_l    (s_rect_luma_l),
    .s_rect_luma_r    (s_rect_luma_r),
    .s_rect_clamp_l   (s_rect_clamp_l),
    .s_rect_col       (s_rect_col),
    .pair_start       (pair_start),
    .pair_index       (pair_index),
    .take             (take),
    .read_prev        (u_ring.read_right && right_prev_reg),
    .read_left        (u_ring.read_left),
    .read_right       (u_ring.read_right),
    .read_addr        (u_ring.read_addr),
    .read_slots       (u_ring.read_slots),
    .left_read_reg    (u_ring.left_read_reg),
    .right_read_reg   (u_ring.right_read_reg),
    .column_left      (column_left),
    .column_right     (column_right),
    .column_clamp     (column_clamp)
);
