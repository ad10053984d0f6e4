`include "gsn_defs.vh"

// Room bounds N(p) = max(S(p - 2) + 4W, A(p) - W) for the pacer, followed
// from the port events. A walk goes through the pairs in order across frames
// with the clamped reach of rows 0 to 4 and of every even row, and forms A(p)
// as soon as E(s - 3) and E(0) are in. It hands each pair's terms of S on to
// a chain, which forms S(p) as a running max once their events are in, and N
// leaves with its tag and pair as soon as A(p) and S(p - 2) are both known.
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
    input  signed [`GSN_ROW_W:0] offer_reach,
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
  localparam TERM_W = 3 + ROW_W + TIME_W;
  localparam TERM_DEPTH = 8;
  localparam START_DEPTH = 4;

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
  // E(s - 3) + 6W - 4 - W and E(0) + 4W - 4 - W
  localparam [TIME_W-1:0] EARLY_LEAD = 5 * IMG_WIDTH - 4;
  localparam [TIME_W-1:0] FLOOR_LEAD = 3 * IMG_WIDTH - 4;

  // Reach buffer
  // The head word is the RAM's read data, which holds until the next read.
  // Only the newest frame can be cancelled, and its rows sit at the tail.
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [ADDR_W:0] count_reg;
  reg head_valid_reg;
  reg newest_tag_reg;
  reg [ADDR_W+1:0] newest_count_reg;

  // A kept offer is written a cycle after its take and clamped there, because
  // the reach arrives late in the cycle. The rectifiers offer nothing in a cancel
  // cycle, so a row still on its way there is of the cancelled frame and is
  // dropped with it.
  reg keep_reg;
  reg keep_first_reg;
  reg keep_tag_reg;
  reg signed [ROW_W:0] keep_reach_reg;

  always @(posedge clk) begin
    if (!rst_n) keep_reg <= 1'b0;
    else keep_reg <= offer_take & ((offer_row <= EDGE_ROWS) | ~offer_row[0]);
    keep_first_reg <= (offer_row == {ROW_W{1'b0}});
    keep_tag_reg   <= offer_tag;
    keep_reach_reg <= offer_reach;
  end

  wire consume;
  wire [ENTRY_W-1:0] head_data;
  wire drop_newest = frame_cancel & (newest_tag_reg == cancel_tag);
  wire keep = keep_reg & ~drop_newest & ~(frame_cancel & (keep_tag_reg == cancel_tag));
  wire keep_first = keep & keep_first_reg;
  wire [ROW_W-1:0] keep_clamped = (keep_reach_reg < 0) ? {ROW_W{1'b0}} :
      (keep_reach_reg > $signed({1'b0, LAST_ROW})) ? LAST_ROW : keep_reach_reg[ROW_W-1:0];
  wire fetch = rst_n & ~drop_newest & (count_reg != {(ADDR_W + 1) {1'b0}}) & (~head_valid_reg | consume);
  wire [ADDR_W+1:0] held = {1'b0, count_reg} + {{(ADDR_W + 1) {1'b0}}, head_valid_reg};
  wire newest_freed = consume & (newest_count_reg == held);
  wire head_newest = head_valid_reg & (newest_count_reg > {1'b0, count_reg});

  // The newest frame's rows stored, counted back from the write address
  wire [ADDR_W:0] dropped = newest_count_reg[ADDR_W:0];
  wire [ADDR_W:0] drop_base = ({1'b0, wr_addr_reg} < dropped) ? {1'b0, wr_addr_reg} + FULL_COUNT :
      {1'b0, wr_addr_reg};
  wire [ADDR_W:0] drop_addr = drop_base - dropped;

  localparam [ADDR_W:0] LAST_COUNT = FULL_COUNT - 1'b1;

  assign offer_room = (count_reg != FULL_COUNT) & ~(keep_reg & (count_reg == LAST_COUNT));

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
        newest_tag_reg   <= keep_tag_reg;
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
      .wr_data({keep_tag_reg, keep_first_reg, keep_clamped}),
      .rd_en  (fetch),
      .rd_addr(rd_addr_reg),
      .rd_data(head_data)
  );

  wire head_tag = head_data[ENTRY_W-1];
  wire [ROW_W-1:0] head_reach = head_data[ROW_W-1:0];

  // Pair walk
  // Pair 0 first reads E(0), which nothing of a cancelled frame passes, as
  // such a frame has no events. It then takes rows 0 to 3, each with
  // (4 - k) W added, and row 4. A pair whose row 2p + 4 lies in the frame
  // takes that row's reach s, and a pair past it the virtual row
  // max(Rc(2p) + 4, H - 1), whose E is E(H - 1) plus a line period for each
  // row past H - 1. The newest row of each pair reads E(s - 3) for A(p), so
  // A never waits for E(s).
  reg [ROW_W-1:0] pair_reg;
  reg [2:0] step_reg;
  reg frame_tag_reg;
  reg [ROW_W-1:0] pair_reach_reg[0:1];
  reg room_busy_reg;

  wire term_full;
  wire first_pair = (pair_reg == {ROW_W{1'b0}});
  wire zero_step = first_pair & (step_reg == 3'd0);
  wire newest_step = ~first_pair | (step_reg == 3'd5);
  wire from_head = ~zero_step & (first_pair | (pair_reg <= LAST_HEAD_PAIR));
  wire walk_tag = zero_step ? head_tag : frame_tag_reg;
  wire [ROW_W-1:0] walk_rows_done = walk_tag ? rows_done1 : rows_done0;

  wire [ROW_W:0] virtual_row = {1'b0, pair_reach_reg[1]} + {1'b0, EDGE_ROWS};
  wire virtual_past = (virtual_row > {1'b0, LAST_ROW});
  wire [ROW_W:0] newest_row = from_head ? {1'b0, head_reach} : virtual_past ? virtual_row :
      {1'b0, LAST_ROW};
  wire newest_low = (newest_row < 3);
  wire [ROW_W:0] early_row = newest_row - 3;
  // Where s < 3 the read goes to row 0, which is in, and its data is unused
  wire early_past = ~newest_low & (early_row > {1'b0, LAST_ROW});
  wire [ROW_W-1:0] early_read = newest_low ? {ROW_W{1'b0}} : early_past ? LAST_ROW : early_row[ROW_W-1:0];
  wire early_in = newest_low | (walk_rows_done > early_read);
  wire first_in = (walk_rows_done != {ROW_W{1'b0}});

  wire walk_reads = zero_step | newest_step;
  wire walk_ready = zero_step ? (head_valid_reg & first_in) : newest_step ? early_in : 1'b1;
  wire walk_issue = rst_n & (~from_head | head_valid_reg) & walk_ready & (~walk_reads | ~room_busy_reg) &
      (zero_step | ~term_full);

  assign consume = walk_issue & from_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_reg <= {ROW_W{1'b0}};
      step_reg <= 3'd0;
    end else if (walk_issue) begin
      if (newest_step) begin
        step_reg <= 3'd0;
        pair_reg <= (pair_reg == LAST_PAIR) ? {ROW_W{1'b0}} : pair_reg + 1'b1;
      end else begin
        step_reg <= step_reg + 1'b1;
      end
    end
    if (walk_issue && zero_step) frame_tag_reg <= head_tag;
    if (walk_issue && newest_step) begin
      pair_reach_reg[0] <= from_head ? head_reach : LAST_ROW;
      pair_reach_reg[1] <= pair_reach_reg[0];
    end
  end

  // Terms of S, to the chain
  wire [TIME_W-1:0] frame_period = frame_tag_reg ? period1 : period0;
  wire [2:0] periods = virtual_row[2:0] - LAST_ROW[2:0];
  wire [TIME_W-1:0] period_even = periods[2] ? frame_period << 2 :
      periods[1] ? frame_period << 1 : {TIME_W{1'b0}};
  wire [TIME_W-1:0] period_odd = periods[0] ? frame_period : {TIME_W{1'b0}};

  reg [TIME_W-1:0] addend;
  always @(*) begin
    if (first_pair) begin
      case (step_reg)
        3'd1: addend = PAIR_TIME;
        3'd2: addend = 3 * ROW_TIME;
        3'd3: addend = 2 * ROW_TIME;
        3'd4: addend = ROW_TIME;
        default: addend = {TIME_W{1'b0}};
      endcase
    end else if (!from_head && virtual_past) begin
      addend = period_even + period_odd;
    end else begin
      addend = {TIME_W{1'b0}};
    end
  end

  wire term_push = walk_issue & ~zero_step;
  wire [ROW_W-1:0] term_row = from_head ? head_reach : LAST_ROW;
  wire term_first = first_pair & (step_reg == 3'd1);

  wire term_pop;
  wire term_empty;
  wire [TERM_W-1:0] term_data;

  gsn_top_queue #(
      .DEPTH(TERM_DEPTH),
      .WIDTH(TERM_W)
  ) u_terms (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (term_push),
      .push_data({walk_tag, term_first, newest_step, term_row, addend}),
      .full     (term_full),
      .pop      (term_pop),
      .pop_data (term_data),
      .empty    (term_empty)
  );

  // A(p) - W
  // One read at a time, E(0) at pair 0 or E(s - 3), which lands two cycles
  // after the issue. floor_reg holds E(0) + 4W (p + 1) - 4 - W of the pair
  // the walk is at. The term E(s - 3) is left out where s < 3.
  reg walk_req_reg;
  reg walk_req_zero_reg;
  reg walk_req_tag_reg;
  reg [ROW_W-1:0] walk_req_row_reg;
  reg walk_req_past_reg;
  reg walk_req_low_reg;
  reg walk_read_reg;
  reg walk_read_zero_reg;
  reg walk_read_past_reg;
  reg walk_read_low_reg;
  reg early_valid_reg;
  reg early_low_reg;
  reg [TIME_W-1:0] early_time_reg;
  reg [TIME_W-1:0] floor_reg;
  reg room_valid_reg;
  reg room_tag_reg;
  reg [ROW_W-1:0] room_pair_reg;
  reg [TIME_W-1:0] room_time_reg;

  wire room_take;
  wire [TIME_W-1:0] read_period = walk_read_past_reg ? frame_period : {TIME_W{1'b0}};
  wire floor_later = early_low_reg | `GSN_WRAP_BEFORE(early_time_reg, floor_reg, TIME_W);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_req_reg    <= 1'b0;
      walk_read_reg   <= 1'b0;
      early_valid_reg <= 1'b0;
      room_valid_reg  <= 1'b0;
      room_busy_reg   <= 1'b0;
    end else begin
      walk_req_reg    <= walk_issue & walk_reads;
      walk_read_reg   <= walk_req_reg;
      early_valid_reg <= walk_read_reg & ~walk_read_zero_reg;
      if (early_valid_reg) room_valid_reg <= 1'b1;
      else if (room_take) room_valid_reg <= 1'b0;
      if (walk_issue && walk_reads) room_busy_reg <= 1'b1;
      else if ((walk_read_reg && walk_read_zero_reg) || room_take) room_busy_reg <= 1'b0;
    end

    if (walk_issue && walk_reads) begin
      walk_req_zero_reg <= zero_step;
      walk_req_tag_reg  <= walk_tag;
      walk_req_row_reg  <= zero_step ? {ROW_W{1'b0}} : early_read;
      walk_req_past_reg <= ~zero_step & early_past;
      walk_req_low_reg  <= ~zero_step & newest_low;
    end
    if (walk_issue && newest_step) begin
      room_tag_reg  <= walk_tag;
      room_pair_reg <= pair_reg;
    end
    walk_read_zero_reg <= walk_req_zero_reg;
    walk_read_past_reg <= walk_req_past_reg;
    walk_read_low_reg  <= walk_req_low_reg;
    early_low_reg      <= walk_read_low_reg;
    early_time_reg     <= ring_rd_data + EARLY_LEAD + read_period;

    if (walk_read_reg && walk_read_zero_reg) floor_reg <= ring_rd_data + FLOOR_LEAD;
    else if (early_valid_reg) floor_reg <= floor_reg + PAIR_TIME;
    if (early_valid_reg) room_time_reg <= floor_later ? floor_reg : early_time_reg;
  end

  // Chain of S
  // The head term is the queue's read data. A pair's last term waits until
  // the pair before it has left, so the running max never holds two pairs.
  reg term_head_valid_reg;
  reg chain_busy_reg;

  wire term_tag = term_data[TERM_W-1];
  wire term_head_first = term_data[TERM_W-2];
  wire term_last = term_data[TERM_W-3];
  wire [ROW_W-1:0] term_head_row = term_data[ROW_W+TIME_W-1:TIME_W];
  wire [TIME_W-1:0] term_addend = term_data[TIME_W-1:0];
  wire [ROW_W-1:0] term_rows_done = term_tag ? rows_done1 : rows_done0;
  wire term_in = (term_rows_done > term_head_row);
  wire start_full;
  wire chain_issue = rst_n & term_head_valid_reg & ~chain_busy_reg & term_in & (~term_last | ~start_full) &
      ~(walk_issue & walk_reads);

  assign term_pop = rst_n & ~term_empty & (~term_head_valid_reg | chain_issue);

  always @(posedge clk) begin
    if (!rst_n) term_head_valid_reg <= 1'b0;
    else if (term_pop) term_head_valid_reg <= 1'b1;
    else if (chain_issue) term_head_valid_reg <= 1'b0;
  end

  // Event read, term time and running max
  reg chain_req_reg;
  reg chain_req_tag_reg;
  reg [ROW_W-1:0] chain_req_row_reg;
  reg [TIME_W-1:0] req_addend_reg;
  reg req_last_reg;
  reg chain_read_reg;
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
  wire bound_stale = term_head_valid_reg & term_head_first & ~chain_busy_reg &
      (bound_age[TIME_W-1:TIME_W-2] == 2'b01);

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_req_reg   <= 1'b0;
      chain_read_reg  <= 1'b0;
      term_valid_reg  <= 1'b0;
      push_reg        <= 1'b0;
      bound_valid_reg <= 1'b0;
      chain_busy_reg  <= 1'b0;
    end else begin
      chain_req_reg  <= chain_issue;
      chain_read_reg <= chain_req_reg;
      term_valid_reg <= chain_read_reg;
      push_reg       <= term_valid_reg & term_last_reg;
      if (term_valid_reg) bound_valid_reg <= 1'b1;
      else if (bound_stale) bound_valid_reg <= 1'b0;
      if (chain_issue && term_last) chain_busy_reg <= 1'b1;
      else if (push_reg) chain_busy_reg <= 1'b0;
    end

    if (chain_issue) begin
      chain_req_tag_reg <= term_tag;
      chain_req_row_reg <= term_head_row;
      req_addend_reg    <= term_addend;
      req_last_reg      <= term_last;
    end
    read_addend_reg <= req_addend_reg;
    read_last_reg   <= req_last_reg;
    term_time_reg   <= ring_rd_data + read_addend_reg;
    term_last_reg   <= read_last_reg;

    if (term_valid_reg && term_later) bound_reg <= term_time_reg;
    else if (push_reg) bound_reg <= bound_reg + PAIR_TIME;
  end

  // The walk and the chain share the ring's read port, the walk first
  assign ring_rd_en  = walk_req_reg | chain_req_reg;
  assign ring_rd_tag = walk_req_reg ? walk_req_tag_reg : chain_req_tag_reg;
  assign ring_rd_row = walk_req_reg ? walk_req_row_reg : chain_req_row_reg;

  // S(p) + 4W, waiting for A(p + 2)
  reg start_head_valid_reg;
  reg [1:0] skip_reg;

  wire start_pop;
  wire start_empty;
  wire [TIME_W-1:0] start_data;
  wire skip = (skip_reg != 2'd0);

  gsn_top_queue #(
      .DEPTH(START_DEPTH),
      .WIDTH(TIME_W)
  ) u_starts (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_reg),
      .push_data(bound_reg + PAIR_TIME),
      .full     (start_full),
      .pop      (start_pop),
      .pop_data (start_data),
      .empty    (start_empty)
  );

  // Room bound
  // Pairs 0 and 1 after reset have no S(p - 2), which is minus infinity.
  wire bound_full;
  wire start_later = `GSN_WRAP_BEFORE(room_time_reg, start_data, TIME_W);
  wire [TIME_W-1:0] room_time = (~skip & start_later) ? start_data : room_time_reg;

  assign room_take = rst_n & room_valid_reg & (skip | start_head_valid_reg) & ~bound_full;
  assign start_pop = rst_n & ~start_empty & (~start_head_valid_reg | (room_take & ~skip));

  always @(posedge clk) begin
    if (!rst_n) begin
      start_head_valid_reg <= 1'b0;
      skip_reg <= 2'd2;
    end else begin
      if (start_pop) start_head_valid_reg <= 1'b1;
      else if (room_take && !skip) start_head_valid_reg <= 1'b0;
      if (room_take && skip) skip_reg <= skip_reg - 1'b1;
    end
  end

  gsn_top_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(BOUND_W)
  ) u_bounds (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (room_take),
      .push_data({room_tag_reg, room_pair_reg, room_time}),
      .full     (bound_full),
      .pop      (bound_pop),
      .pop_data (bound_data),
      .empty    (bound_empty)
  );

  wire unused_ok = &{1'b0, bound_age[TIME_W-3:0], drop_addr[ADDR_W], early_row[ROW_W]};

endmodule
