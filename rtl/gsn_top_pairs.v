`include "gsn_defs.vh"

// Pair bounds S(p) of the late-row rule, followed from the port events. We
// keep the clamped reach of rows 0 to 4 and of every even row as the target
// engine takes the look-ahead, and go through the pairs of each frame in
// order, each once the events it reads are in. A pair's terms pass one at a
// time through a ring read and a running max that starts from S(p - 1) + 4W,
// and every S leaves for the pacer with its tag and pair in a small queue.
module gsn_top_pairs #(
    parameter IMG_WIDTH   = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT  = `GSN_IMG_HEIGHT,
    parameter DEPTH       = 520,
    parameter QUEUE_DEPTH = 4
) (
    input clk,
    input rst_n,

    input [`GSN_TIME_W-1:0] cycle,

    input                   offer_take,
    input                   offer_tag,
    input  [`GSN_ROW_W-1:0] offer_row,
    input  [`GSN_ROW_W-1:0] offer_reach,
    output                  offer_room,

    input frame_cancel,
    input cancel_tag,

    input  [ `GSN_ROW_W-1:0] rows_done0,
    input  [ `GSN_ROW_W-1:0] rows_done1,
    input  [`GSN_TIME_W-1:0] period0,
    input  [`GSN_TIME_W-1:0] period1,
    output                   ring_rd_en,
    output                   ring_rd_tag,
    output [ `GSN_ROW_W-1:0] ring_rd_row,
    input  [`GSN_TIME_W-1:0] ring_rd_data,

    input                                 bound_pop,
    output                                bound_empty,
    output [1+`GSN_ROW_W+`GSN_TIME_W-1:0] bound_data
);

  localparam ROW_W = `GSN_ROW_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam ADDR_W = $clog2(DEPTH);
  localparam ENTRY_W = 2 + ROW_W;
  localparam BOUND_W = 1 + ROW_W + TIME_W;

  localparam integer ROWS_HELD = DEPTH;
  localparam [ADDR_W:0] FULL_COUNT = ROWS_HELD[ADDR_W:0];
  localparam [ADDR_W-1:0] LAST_ADDR = ROWS_HELD[ADDR_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] EDGE_ROWS = 4;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W-1:0] LAST_PAIR = (IMG_HEIGHT - 1) / 2;
  // The last pair whose row 2p + 4 lies in the frame. The pairs after it
  // read Rc(2p), the row of pair p - 2, which lies in frames of 7 rows or
  // more.
  localparam [ROW_W-1:0] LAST_HEAD_PAIR = (IMG_HEIGHT - 5) / 2;
  localparam [TIME_W-1:0] ROW_TIME = IMG_WIDTH;
  localparam [TIME_W-1:0] PAIR_TIME = 4 * IMG_WIDTH;

  // Reach buffer
  // The head word is the RAM's read data, which holds until the next read.
  // Only the newest frame can be cancelled, and its rows sit at the tail.
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [ADDR_W:0] count_reg;
  reg head_valid_reg;
  reg newest_tag_reg;
  reg [ADDR_W+1:0] newest_count_reg;

  wire consume;
  wire [ENTRY_W-1:0] head_data;
  wire keep = offer_take & ((offer_row <= EDGE_ROWS) | ~offer_row[0]);
  wire keep_first = keep & (offer_row == {ROW_W{1'b0}});
  wire drop_newest = frame_cancel & (newest_tag_reg == cancel_tag);
  wire fetch = rst_n & ~drop_newest & (count_reg != {(ADDR_W + 1) {1'b0}}) & (~head_valid_reg | consume);
  wire [ADDR_W+1:0] held = {1'b0, count_reg} + {{(ADDR_W + 1) {1'b0}}, head_valid_reg};
  wire newest_freed = consume & (newest_count_reg == held);
  wire head_newest = head_valid_reg & (newest_count_reg > {1'b0, count_reg});

  // The newest frame's rows stored, counted back from the write address
  wire [ADDR_W:0] dropped = newest_count_reg[ADDR_W:0];
  wire [ADDR_W:0] drop_base = ({1'b0, wr_addr_reg} < dropped) ? {1'b0, wr_addr_reg} + FULL_COUNT :
      {1'b0, wr_addr_reg};
  wire [ADDR_W:0] drop_addr = drop_base - dropped;

  assign offer_room = (count_reg != FULL_COUNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_reg      <= {ADDR_W{1'b0}};
      rd_addr_reg      <= {ADDR_W{1'b0}};
      count_reg        <= {(ADDR_W + 1) {1'b0}};
      head_valid_reg   <= 1'b0;
      newest_tag_reg   <= 1'b0;
      newest_count_reg <= {(ADDR_W + 2) {1'b0}};
    end else if (drop_newest) begin
      // With the head in the dropped frame every row held is of that frame.
      // A head of an earlier frame may be taken in this cycle.
      if (head_newest) begin
        wr_addr_reg <= rd_addr_reg;
        count_reg <= {(ADDR_W + 1) {1'b0}};
        head_valid_reg <= 1'b0;
      end else begin
        wr_addr_reg <= drop_addr[ADDR_W-1:0];
        count_reg <= count_reg - dropped;
        if (consume) head_valid_reg <= 1'b0;
      end
      newest_count_reg <= {(ADDR_W + 2) {1'b0}};
    end else begin
      if (keep) wr_addr_reg <= (wr_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_addr_reg + 1'b1;
      if (fetch) rd_addr_reg <= (rd_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_addr_reg + 1'b1;
      count_reg <= count_reg + {{ADDR_W{1'b0}}, keep} - {{ADDR_W{1'b0}}, fetch};
      if (fetch) head_valid_reg <= 1'b1;
      else if (consume) head_valid_reg <= 1'b0;
      if (keep_first) begin
        newest_tag_reg   <= offer_tag;
        newest_count_reg <= {{(ADDR_W + 1) {1'b0}}, 1'b1};
      end else begin
        newest_count_reg <= newest_count_reg + {{(ADDR_W + 1) {1'b0}}, keep} -
            {{(ADDR_W + 1) {1'b0}}, newest_freed};
      end
    end
  end

  gsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_reaches (
      .clk    (clk),
      .wr_en  (keep),
      .wr_addr(wr_addr_reg),
      .wr_data({offer_tag, keep_first, offer_reach}),
      .rd_en  (fetch),
      .rd_addr(rd_addr_reg),
      .rd_data(head_data)
  );

  wire head_tag = head_data[ENTRY_W-1];
  wire [ROW_W-1:0] head_reach = head_data[ROW_W-1:0];

  // Term of the pair
  // A cancelled frame has no events, so no term of it is ever taken.
  // Pair 0 takes rows 0 to 4, each with (4 - k) W added. A pair whose row
  // 2p + 4 lies in the frame takes that row, and a pair past it takes
  // E(H - 1), plus 1 to 4 line periods where Rc(2p) + 4 lies past H - 1.
  reg [ROW_W-1:0] pair_reg;
  reg [2:0] term_reg;
  reg frame_tag_reg;
  reg busy_reg;
  reg [ROW_W-1:0] pair_reach_reg[0:1];

  wire bound_full;
  wire first_pair = (pair_reg == {ROW_W{1'b0}});
  wire from_head = (pair_reg <= LAST_HEAD_PAIR);
  wire last_term = ~first_pair | (term_reg == 3'd4);
  wire term_tag = from_head ? head_tag : frame_tag_reg;
  wire [ROW_W:0] virtual_row = {1'b0, pair_reach_reg[1]} + {1'b0, EDGE_ROWS};
  wire virtual_past = (virtual_row > {1'b0, LAST_ROW});
  wire [ROW_W-1:0] term_row = from_head ? head_reach : LAST_ROW;
  wire [ROW_W-1:0] term_rows_done = term_tag ? rows_done1 : rows_done0;
  wire term_in = (term_rows_done > term_row);
  wire issue = rst_n & ~busy_reg & (~from_head | head_valid_reg) & term_in & (~last_term | ~bound_full);

  assign consume = issue & from_head;

  wire [TIME_W-1:0] frame_period = frame_tag_reg ? period1 : period0;
  wire [2:0] periods = virtual_row[2:0] - LAST_ROW[2:0];
  wire [TIME_W-1:0] period_even = periods[2] ? frame_period << 2 :
      periods[1] ? frame_period << 1 : {TIME_W{1'b0}};
  wire [TIME_W-1:0] period_odd = periods[0] ? frame_period : {TIME_W{1'b0}};

  reg [TIME_W-1:0] addend;
  always @(*) begin
    if (first_pair) begin
      case (term_reg)
        3'd0: addend = PAIR_TIME;
        3'd1: addend = 3 * ROW_TIME;
        3'd2: addend = 2 * ROW_TIME;
        3'd3: addend = ROW_TIME;
        default: addend = {TIME_W{1'b0}};
      endcase
    end else if (!from_head && virtual_past) begin
      addend = period_even + period_odd;
    end else begin
      addend = {TIME_W{1'b0}};
    end
  end

  // Event read, term time and running max
  reg req_valid_reg;
  reg req_tag_reg;
  reg [ROW_W-1:0] req_row_reg;
  reg [TIME_W-1:0] req_addend_reg;
  reg req_last_reg;
  reg read_valid_reg;
  reg [TIME_W-1:0] read_addend_reg;
  reg read_last_reg;
  reg term_valid_reg;
  reg [TIME_W-1:0] term_time_reg;
  reg term_last_reg;
  reg push_reg;
  reg [TIME_W-1:0] bound_reg;
  reg bound_valid_reg;

  wire term_later = ~bound_valid_reg | `GSN_WRAP_BEFORE(bound_reg, term_time_reg, TIME_W);

  // A carried bound more than 2^30 cycles old is dropped while the next
  // frame has not begun, because the wrap-around compare would take it for a
  // later time after 2^31 cycles without frames.
  wire [TIME_W-1:0] bound_age = cycle - bound_reg;
  wire bound_stale = first_pair & (term_reg == 3'd0) & ~busy_reg & (bound_age[TIME_W-1:TIME_W-2] == 2'b01);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg   <= 1'b0;
      read_valid_reg  <= 1'b0;
      term_valid_reg  <= 1'b0;
      push_reg        <= 1'b0;
      bound_valid_reg <= 1'b0;
    end else begin
      req_valid_reg  <= issue;
      read_valid_reg <= req_valid_reg;
      term_valid_reg <= read_valid_reg;
      push_reg       <= term_valid_reg & term_last_reg;
      if (term_valid_reg) bound_valid_reg <= 1'b1;
      else if (bound_stale) bound_valid_reg <= 1'b0;
    end

    if (issue) begin
      req_tag_reg    <= term_tag;
      req_row_reg    <= term_row;
      req_addend_reg <= addend;
      req_last_reg   <= last_term;
    end
    read_addend_reg <= req_addend_reg;
    read_last_reg   <= req_last_reg;
    term_time_reg   <= ring_rd_data + read_addend_reg;
    term_last_reg   <= read_last_reg;

    if (term_valid_reg && term_later) bound_reg <= term_time_reg;
    else if (push_reg) bound_reg <= bound_reg + PAIR_TIME;
  end

  assign ring_rd_en  = req_valid_reg;
  assign ring_rd_tag = req_tag_reg;
  assign ring_rd_row = req_row_reg;

  // Pair order
  // A pair's last term waits until the pair before it has left, so the
  // running max never holds two pairs. Each pair keeps the reach of its row
  // 2p + 4 for pair p + 2.
  always @(posedge clk) begin
    if (!rst_n) begin
      pair_reg <= {ROW_W{1'b0}};
      term_reg <= 3'd0;
      busy_reg <= 1'b0;
    end else begin
      if (issue && last_term) busy_reg <= 1'b1;
      else if (push_reg) busy_reg <= 1'b0;
      if (issue && !last_term) term_reg <= term_reg + 1'b1;
      if (push_reg) begin
        term_reg <= 3'd0;
        pair_reg <= (pair_reg == LAST_PAIR) ? {ROW_W{1'b0}} : pair_reg + 1'b1;
      end
    end
    if (issue && first_pair && term_reg == 3'd0) frame_tag_reg <= head_tag;
    if (issue && last_term) begin
      pair_reach_reg[0] <= term_row;
      pair_reach_reg[1] <= pair_reach_reg[0];
    end
  end

  gsn_top_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(BOUND_W)
  ) u_bounds (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_reg),
      .push_data({frame_tag_reg, pair_reg, bound_reg}),
      .full     (bound_full),
      .pop      (bound_pop),
      .pop_data (bound_data),
      .empty    (bound_empty)
  );

  wire unused_ok = &{1'b0, bound_age[TIME_W-3:0], drop_addr[ADDR_W]};

endmodule
