// Checker for gsn_top_events, bound to every instance

module gsn_top_events_checker #(
    parameter IMG_HEIGHT = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        left_reg,
    input logic        left_tag_reg,
    input logic [31:0] left_stamp_reg,
    input logic        right_reg,
    input logic        right_tag_reg,
    input logic [31:0] right_stamp_reg,
    input logic [11:0] left_rows0,
    input logic [11:0] left_rows1,
    input logic [11:0] right_rows0,
    input logic [11:0] right_rows1,
    input logic [11:0] both_rows0,
    input logic [11:0] both_rows1,
    input logic [ 1:0] event_now,
    input logic [31:0] event_stamp0,
    input logic [31:0] event_stamp1
);

  localparam int RingRows = (IMG_HEIGHT > 128) ? 128 : (1 << $clog2(IMG_HEIGHT));
  localparam int RowIndexW = (IMG_HEIGHT > 1) ? $clog2(IMG_HEIGHT) : 1;

  logic [11:0] left_rows[2];
  logic [11:0] right_rows[2];
  logic [11:0] both_rows[2];
  logic [31:0] event_stamp[2];

  always_comb begin
    left_rows = '{left_rows0, left_rows1};
    right_rows = '{right_rows0, right_rows1};
    both_rows = '{both_rows0, both_rows1};
    event_stamp = '{event_stamp0, event_stamp1};
  end

  // The unit's reset comes through a register of gsn_top, so its state is
  // checked only once that reset has been seen.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Stamps of every delivered row, per eye and tag
  logic [31:0] left_stamps[2][IMG_HEIGHT];
  logic [31:0] right_stamps[2][IMG_HEIGHT];

  always_ff @(posedge clk) begin
    if (rst_n && reset_seen && left_reg && int'(left_rows[left_tag_reg]) < IMG_HEIGHT)
      left_stamps[left_tag_reg][RowIndexW'(left_rows[left_tag_reg])] <= left_stamp_reg;
    if (rst_n && reset_seen && right_reg && int'(right_rows[right_tag_reg]) < IMG_HEIGHT)
      right_stamps[right_tag_reg][RowIndexW'(right_rows[right_tag_reg])] <= right_stamp_reg;
  end

  function automatic logic [31:0] later(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] apart = a - b;
    return apart[31] ? b : a;
  endfunction

  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    // One eye ahead
    // The first eye's stamps wait in a ring of RingRows rows. A frame of at
    // most RingRows rows fits it whole, and in a taller one neither eye may
    // run that far ahead of the other within a tag.
    wire [11:0] ahead = (left_rows[tag] > right_rows[tag]) ? left_rows[tag] - right_rows[tag] :
        right_rows[tag] - left_rows[tag];

    a_events_lead :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        IMG_HEIGHT <= RingRows || ahead < 12'(RingRows))
    else $error("%m: tag %0d, left eye at row %0d and right eye at row %0d", tag, left_rows[tag], right_rows[tag]);

    // Event time
    // E(s) is the later of the two eyes' stamps on row s.
    wire [31:0] expected = later(left_stamps[tag][RowIndexW'(both_rows[tag])], right_stamps[tag][RowIndexW'(both_rows[tag])]);

    a_events_stamp :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        event_now[tag] && int'(both_rows[tag]) < IMG_HEIGHT |-> event_stamp[tag] == expected)
    else $error("%m: tag %0d row %0d has E = %0d, the later stamp is %0d (left %0d, right %0d)", tag,
                both_rows[tag], event_stamp[tag], expected, left_stamps[tag][RowIndexW'(both_rows[tag])],
                right_stamps[tag][RowIndexW'(both_rows[tag])]);
  end

endmodule

bind gsn_top_events gsn_top_events_checker #(
    .IMG_HEIGHT(IMG_HEIGHT)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .left_reg       (left_reg),
    .left_tag_reg   (left_tag_reg),
    .left_stamp_reg (left_stamp_reg),
    .right_reg      (right_reg),
    .right_tag_reg  (right_tag_reg),
    .right_stamp_reg(right_stamp_reg),
    .left_rows0     (12'(left_rows_reg[0])),
    .left_rows1     (12'(left_rows_reg[1])),
    .right_rows0    (12'(right_rows_reg[0])),
    .right_rows1    (12'(right_rows_reg[1])),
    .both_rows0     (12'(both_rows_reg[0])),
    .both_rows1     (12'(both_rows_reg[1])),
    .event_now      (event_now),
    .event_stamp0   (event_stamp_reg[0]),
    .event_stamp1   (event_stamp_reg[1])
);
