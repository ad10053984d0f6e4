`include "gsn_defs.vh"

// Write floor of the rows ahead of one eye. The write gate needs a bound below
// every source row that a row not yet started can read. A decided row reads
// nothing below the larger of its span floor and its node floor, and a row not
// decided yet nothing below the span floor of the last decided row, as long as
// the reach does not fall. Node floors can fall from one row to the next all
// the same, so we keep the newest row whose floor fell and, while it is ahead
// of the head, the bound that held before the first fall. Every value below is
// a safe bound for the rows from the head it was taken at, so the stages may
// lag.
module gsn_rect_bound #(
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter RING_W     = 9
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          ring_write,
    input  wire                          reach_index,
    input  wire        [ `GSN_ROW_W-1:0] reach_row,
    input  wire        [           15:0] reach_source,
    input  wire signed [   `GSN_ROW_W:0] write_reach,
    input  wire        [ `GSN_ROW_W-1:0] write_floor,
    input  wire        [       RING_W:0] ring_head,
    input  wire        [       RING_W:0] ring_tail,
    input  wire        [       RING_W:0] ring_used,
    input  wire                          roll,
    input  wire                          head_ok,
    input  wire                          head_frame,
    input  wire signed [   `GSN_ROW_W:0] head_reach,
    input  wire        [ `GSN_ROW_W-1:0] head_node,
    output wire        [           15:0] rest_floor
);

  localparam ROW_W = `GSN_ROW_W;
  localparam REACH_W = ROW_W + 1;
  localparam SOURCE_W = 16;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT[ROW_W-1:0] - 1'b1;
  localparam [SOURCE_W-1:0] FRAME_ROWS = IMG_HEIGHT[SOURCE_W-1:0];
  localparam [1:0] REST_HOLD = 2'd0;
  localparam [1:0] REST_EMPTY = 2'd1;
  localparam [1:0] REST_ENTRY = 2'd2;

  reg [SOURCE_W-1:0] frame_source_reg[0:1];
  reg dec_valid_reg;
  reg dec_last_reg;
  reg [SOURCE_W-1:0] dec_base_reg;
  reg signed [REACH_W-1:0] dec_reach_reg;
  reg [ROW_W-1:0] dec_floor_reg;
  reg [RING_W:0] dec_position_reg;
  reg own_valid_reg;
  reg own_last_reg;
  reg [SOURCE_W-1:0] own_base_reg;
  reg [ROW_W-1:0] own_span_reg;
  reg [ROW_W-1:0] own_floor_reg;
  reg [RING_W:0] own_position_reg;
  reg roll_reg;
  reg [SOURCE_W-1:0] undecided_reg;
  reg [SOURCE_W-1:0] previous_floor_reg;
  reg drop_valid_reg;
  reg [RING_W:0] drop_position_reg;
  reg [SOURCE_W-1:0] guard_reg;
  reg [SOURCE_W-1:0] rest_reg;

  wire [ROW_W-1:0] dec_span;
  wire [ROW_W-1:0] dec_floor;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the floors of the span unit are used here
  wire [ROW_W-1:0] dec_newest;
  wire [ROW_W-1:0] head_newest;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SOURCE_W-1:0] decide_base = reach_source - {{(SOURCE_W - ROW_W) {1'b0}}, reach_row};
  wire [SOURCE_W-1:0] own_global = own_base_reg + {{(SOURCE_W - ROW_W) {1'b0}}, own_floor_reg};
  wire own_drop = own_valid_reg && `GSN_WRAP_BEFORE(own_global, previous_floor_reg, SOURCE_W);
  wire [RING_W:0] drop_distance = drop_position_reg - ring_head;
  wire drop_ahead = drop_valid_reg && (drop_distance != {(RING_W + 1) {1'b0}})
                  && (drop_distance < ring_used);

  // Decided rows
  gsn_rect_span #(
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_dec_span (
      .reach     (dec_reach_reg),
      .node_floor(dec_floor_reg),
      .newest    (dec_newest),
      .span      (dec_span),
      .floor     (dec_floor)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg <= 1'b0;
      own_valid_reg <= 1'b0;
      roll_reg      <= 1'b0;
    end else begin
      dec_valid_reg <= ring_write;
      own_valid_reg <= dec_valid_reg;
      roll_reg      <= roll;
    end
  end

  always @(posedge clk) begin
    if (ring_write && reach_row == {ROW_W{1'b0}}) begin
      frame_source_reg[reach_index] <= reach_source;
    end
    dec_last_reg     <= (reach_row == LAST_ROW);
    dec_base_reg     <= decide_base;
    dec_reach_reg    <= write_reach;
    dec_floor_reg    <= write_floor;
    dec_position_reg <= ring_tail;
    own_last_reg     <= dec_last_reg;
    own_base_reg     <= dec_base_reg;
    own_span_reg     <= dec_span;
    own_floor_reg    <= dec_floor;
    own_position_reg <= dec_position_reg;
  end

  // A cancel that takes back decided rows may also take back a fallen floor,
  // so every row left in the ring counts as after one, under the last bound.
  always @(posedge clk) begin
    if (!rst_n) begin
      undecided_reg      <= {SOURCE_W{1'b0}};
      previous_floor_reg <= {SOURCE_W{1'b0}};
      drop_valid_reg     <= 1'b0;
      drop_position_reg  <= {(RING_W + 1) {1'b0}};
      guard_reg          <= {SOURCE_W{1'b0}};
    end else if (roll_reg) begin
      undecided_reg      <= decide_base;
      previous_floor_reg <= decide_base;
      drop_valid_reg     <= 1'b1;
      drop_position_reg  <= ring_tail - 1'b1;
      guard_reg          <= rest_reg;
    end else begin
      if (own_valid_reg) begin
        undecided_reg <= own_base_reg + (own_last_reg ? FRAME_ROWS
                                                      : {{(SOURCE_W - ROW_W) {1'b0}}, own_span_reg});
        previous_floor_reg <= own_global;
      end
      if (own_drop) begin
        drop_valid_reg    <= 1'b1;
        drop_position_reg <= own_position_reg;
        if (!drop_ahead) begin
          guard_reg <= undecided_reg;
        end
      end else if (!drop_ahead) begin
        drop_valid_reg <= 1'b0;
      end
    end
  end

  // Bound from the head, five stages
  // Past a fallen floor the head row's span floor holds as well, because no
  // later row has a lower one.
  reg [1:0] head_mode_reg;
  reg signed [REACH_W-1:0] head_reach_reg;
  reg [ROW_W-1:0] head_node_reg;
  reg [SOURCE_W-1:0] head_base_reg;
  reg head_drop_reg;
  reg [SOURCE_W-1:0] head_guard_reg;
  reg [SOURCE_W-1:0] head_undecided_reg;
  reg [1:0] own_mode_reg;
  reg [ROW_W-1:0] own_head_reg;
  reg [ROW_W-1:0] own_head_span_reg;
  reg [SOURCE_W-1:0] own_head_base_reg;
  reg own_drop_reg;
  reg [SOURCE_W-1:0] own_guard_reg;
  reg [SOURCE_W-1:0] own_undecided_reg;
  reg [1:0] sum_mode_reg;
  reg [SOURCE_W-1:0] sum_floor_reg;
  reg [SOURCE_W-1:0] sum_span_reg;
  reg sum_drop_reg;
  reg [SOURCE_W-1:0] sum_guard_reg;
  reg [SOURCE_W-1:0] sum_undecided_reg;
  reg [1:0] low_mode_reg;
  reg [SOURCE_W-1:0] low_floor_reg;
  reg [SOURCE_W-1:0] low_fall_reg;
  reg low_drop_reg;

  wire [ROW_W-1:0] head_span;
  wire [ROW_W-1:0] head_floor;
  wire sum_head_low = (sum_mode_reg == REST_ENTRY)
                    && `GSN_WRAP_BEFORE(sum_floor_reg, sum_undecided_reg, SOURCE_W);
  wire sum_span_high = `GSN_WRAP_BEFORE(sum_guard_reg, sum_span_reg, SOURCE_W);

  gsn_rect_span #(
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_head_span (
      .reach     (head_reach_reg),
      .node_floor(head_node_reg),
      .newest    (head_newest),
      .span      (head_span),
      .floor     (head_floor)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      head_mode_reg <= REST_HOLD;
      own_mode_reg  <= REST_HOLD;
      sum_mode_reg  <= REST_HOLD;
      low_mode_reg  <= REST_HOLD;
      rest_reg      <= {SOURCE_W{1'b0}};
    end else begin
      head_mode_reg <= (ring_used == {(RING_W + 1) {1'b0}}) ? REST_EMPTY
                     : (head_ok ? REST_ENTRY : REST_HOLD);
      own_mode_reg  <= head_mode_reg;
      sum_mode_reg  <= own_mode_reg;
      low_mode_reg  <= sum_mode_reg;
      if (low_mode_reg != REST_HOLD) begin
        rest_reg <= (low_drop_reg && `GSN_WRAP_BEFORE(low_fall_reg, low_floor_reg, SOURCE_W))
                  ? low_fall_reg : low_floor_reg;
      end
    end
  end

  always @(posedge clk) begin
    head_reach_reg     <= head_reach;
    head_node_reg      <= head_node;
    head_base_reg      <= frame_source_reg[head_frame];
    head_drop_reg      <= drop_ahead;
    head_guard_reg     <= guard_reg;
    head_undecided_reg <= undecided_reg;
    own_head_reg       <= head_floor;
    own_head_span_reg  <= head_span;
    own_head_base_reg  <= head_base_reg;
    own_drop_reg       <= head_drop_reg;
    own_guard_reg      <= head_guard_reg;
    own_undecided_reg  <= head_undecided_reg;
    sum_floor_reg      <= own_head_base_reg + {{(SOURCE_W - ROW_W) {1'b0}}, own_head_reg};
    sum_span_reg       <= own_head_base_reg + {{(SOURCE_W - ROW_W) {1'b0}}, own_head_span_reg};
    sum_drop_reg       <= own_drop_reg;
    sum_guard_reg      <= own_guard_reg;
    sum_undecided_reg  <= own_undecided_reg;
    low_floor_reg      <= sum_head_low ? sum_floor_reg : sum_undecided_reg;
    low_fall_reg       <= sum_span_high ? sum_span_reg : sum_guard_reg;
    low_drop_reg       <= sum_drop_reg && (sum_mode_reg == REST_ENTRY);
  end

  assign rest_floor = rest_reg;

endmodule
