`include "gsn_defs.vh"

// Output buffer and pacer. Words from gsn_refine fill a buffer of four rows in
// raster order. Each row gets its deadline from the target of gsn_top_target
// and from the row before it, and pixel k of the row may leave from its line
// time, deadline - 2 (W - 1 - k), on. A row on its line leaves one pixel every
// two cycles and ends on its deadline, and a row behind it leaves one pixel a
// cycle until it is back on it. The room bound N(y) of the pair that makes
// rectified row y + 20, from gsn_top_pairs, gives a second line, and a pixel
// may leave from the earlier of the two.
module gsn_top_pacer #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input [`GSN_TIME_W-1:0] cycle,

    input                    s_out_valid,
    output                   s_out_ready,
    input  [`GSN_WORD_W-1:0] s_out_word,

    input                          queue_empty,
    output                         queue_pop,
    input                          queue_tag,
    input         [`GSN_ROW_W-1:0] queue_row,
    input  signed [          12:0] queue_reach,

    input                                   target_empty,
    output                                  target_pop,
    input  [1+`GSN_ROW_W+2*`GSN_TIME_W-1:0] target_data,
    input  [         1+2*`GSN_TIME_W-1:0] target_late,

    input                                 bound_empty,
    output                                bound_pop,
    input  [1+`GSN_ROW_W+`GSN_TIME_W-1:0] bound_data,

    output [`GSN_WORD_W-1:0] m_axis_out_tdata,
    output                   m_axis_out_tvalid,
    input                    m_axis_out_tready,
    output                   m_axis_out_tuser,
    output                   m_axis_out_tlast,

    output                   map_valid,
    output [`GSN_WORD_W-1:0] map_word,
    output [ `GSN_ROW_W-1:0] map_row,
    output [ `GSN_COL_W-1:0] map_col,
    output                   map_tag,

    output reg                   row_lag_valid,
    output reg [`GSN_TIME_W-1:0] row_lag,
    output reg                   frame_done,
    output reg                   frame_done_tag
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam WORD_W = `GSN_WORD_W;
  localparam BUFFER_WORDS = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;
  localparam ADDR_W = $clog2(BUFFER_WORDS);
  localparam COUNT_W = $clog2(BUFFER_WORDS + 1);
  localparam [ADDR_W-1:0] LAST_ADDR = BUFFER_WORDS - 1;
  localparam [COUNT_W-1:0] FULL_COUNT = BUFFER_WORDS;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;

  // Words between the buffer and the port, enough for one a cycle
  localparam SKID_W = 2;
  localparam SKID_WORDS = 1 << SKID_W;
  localparam [SKID_W:0] SKID_FULL = SKID_WORDS;

  // We keep each line time less one, its lead, because tvalid is registered.
  // The first pixel's lead is deadline - 2 (W - 1) - 1.
  localparam [TIME_W-1:0] LEAD_OFFSET = 2 * IMG_WIDTH - 1;
  localparam [TIME_W-1:0] LAG_STEP = `GSN_LAG_STEP;
  localparam [TIME_W-1:0] PIXEL_TIME = 2;

  // Buffer fill
  // An accepted word is written a cycle later from a register, because the
  // write data reaches every tile of the buffer. count_reg counts it from
  // acceptance to its beat, for the ready, and stored_reg from its write to
  // its read, for the reads.
  // Both addresses also reach every tile, so each is loaded from a counter one
  // word ahead, which alone carries the increment and the wrap compare.
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] wr_ahead_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [ADDR_W-1:0] rd_ahead_reg;
  reg [COUNT_W-1:0] count_reg;
  // Always count_reg - write_reg, kept so the read enable to every tile is one zero test
  reg [COUNT_W-1:0] stored_reg;
  reg write_reg;
  reg [WORD_W-1:0] write_word_reg;

  // Words read or in the skid buffer
  reg [SKID_W:0] skid_used_reg;
  reg [SKID_W:0] skid_count_reg;
  reg [SKID_W-1:0] skid_wr_reg;
  reg [SKID_W-1:0] skid_rd_reg;
  reg [WORD_W-1:0] skid_word_reg[0:SKID_WORDS-1];
  reg landing_reg;

  wire fill = s_out_valid & s_out_ready;
  wire handshake;

  // No write in reset, where write_reg still holds what it had before it
  wire buffer_write = rst_n & write_reg;
  wire read_word = rst_n & (skid_used_reg != SKID_FULL) & (stored_reg != {COUNT_W{1'b0}});
  wire [WORD_W-1:0] buffer_word;

  assign s_out_ready = rst_n & (count_reg != FULL_COUNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_reg  <= {ADDR_W{1'b0}};
      wr_ahead_reg <= {{(ADDR_W - 1) {1'b0}}, 1'b1};
      rd_addr_reg  <= {ADDR_W{1'b0}};
      rd_ahead_reg <= {{(ADDR_W - 1) {1'b0}}, 1'b1};
      count_reg    <= {COUNT_W{1'b0}};
      stored_reg   <= {COUNT_W{1'b0}};
      write_reg    <= 1'b0;
    end else begin
      write_reg <= fill;
      if (write_reg) begin
        wr_addr_reg  <= wr_ahead_reg;
        wr_ahead_reg <= (wr_ahead_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_ahead_reg + 1'b1;
      end
      if (read_word) begin
        rd_addr_reg  <= rd_ahead_reg;
        rd_ahead_reg <= (rd_ahead_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_ahead_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, fill} - {{(COUNT_W - 1) {1'b0}}, handshake};
      stored_reg <= stored_reg + {{(COUNT_W - 1) {1'b0}}, write_reg} -
          {{(COUNT_W - 1) {1'b0}}, read_word};
    end
    if (fill) write_word_reg <= s_out_word;
  end

  // The read data is held until the next read, so it lands a cycle after it
  gsn_ram_1r1w #(
      .DEPTH(BUFFER_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buffer_write),
      .wr_addr(wr_addr_reg),
      .wr_data(write_word_reg),
      .rd_en  (read_word),
      .rd_addr(rd_addr_reg),
      .rd_data(buffer_word)
  );

  // Skid buffer
  // Four words cover the read cycle and the landing cycle, so words can leave
  // one a cycle.
  wire [SKID_W:0] skid_count_next = skid_count_reg + {{SKID_W{1'b0}}, landing_reg} -
      {{SKID_W{1'b0}}, handshake};
  wire word_next = (skid_count_next != {(SKID_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      landing_reg    <= 1'b0;
      skid_used_reg  <= {(SKID_W + 1) {1'b0}};
      skid_count_reg <= {(SKID_W + 1) {1'b0}};
      skid_wr_reg    <= {SKID_W{1'b0}};
      skid_rd_reg    <= {SKID_W{1'b0}};
    end else begin
      landing_reg <= read_word;
      skid_used_reg <= skid_used_reg + {{SKID_W{1'b0}}, read_word} - {{SKID_W{1'b0}}, handshake};
      skid_count_reg <= skid_count_next;
      if (landing_reg) skid_wr_reg <= skid_wr_reg + 1'b1;
      if (handshake) skid_rd_reg <= skid_rd_reg + 1'b1;
    end
    if (landing_reg) skid_word_reg[skid_wr_reg] <= buffer_word;
  end

  // Row schedule
  // The started row from the reach queue and its target come out together,
  // one cycle after the pop. The next two cycles turn them into leads.
  reg take_reg;
  reg derive_reg;
  reg cap_derive_reg;
  reg sched_valid_reg;
  reg sched_tag_reg;
  reg [ROW_W-1:0] sched_row_reg;
  reg [TIME_W-1:0] sched_target_reg;
  reg [TIME_W-1:0] sched_lag_base_reg;
  reg sched_step_one_reg;
  reg [TIME_W-1:0] sched_gap_reg;
  reg [TIME_W-1:0] sched_cap_reg;
  reg [TIME_W-1:0] row_lead_reg;
  reg [TIME_W-1:0] row_lead2_reg;
  reg [TIME_W-1:0] late_gap_reg;
  reg [TIME_W-1:0] late_gap2_reg;
  reg [TIME_W-1:0] late_cap_reg;
  reg [TIME_W-1:0] late_cap2_reg;
  reg [TIME_W-1:0] cap_switch_reg;
  reg [TIME_W-1:0] target_switch_reg;
  reg cap_low_reg;
  reg gap_passed_reg;

  wire [TIME_W-1:0] target_time = target_data[2*TIME_W-1:TIME_W];
  wire [TIME_W-1:0] target_base = target_data[TIME_W-1:0];
  wire target_step_one = target_late[2*TIME_W];
  wire [TIME_W-1:0] target_gap = target_late[2*TIME_W-1:TIME_W];
  wire [TIME_W-1:0] target_cap = target_late[TIME_W-1:0];

  wire row_start;

  assign queue_pop  = rst_n & ~take_reg & ~derive_reg & ~cap_derive_reg & ~sched_valid_reg &
      ~queue_empty & ~target_empty;
  assign target_pop = queue_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg <= 1'b0;
      derive_reg <= 1'b0;
      cap_derive_reg <= 1'b0;
      sched_valid_reg <= 1'b0;
    end else begin
      take_reg <= queue_pop;
      derive_reg <= take_reg;
      cap_derive_reg <= derive_reg;
      if (cap_derive_reg) sched_valid_reg <= 1'b1;
      else if (row_start) sched_valid_reg <= 1'b0;
    end

    if (take_reg) begin
      sched_tag_reg      <= queue_tag;
      sched_row_reg      <= queue_row;
      sched_target_reg   <= target_time;
      sched_lag_base_reg <= target_base;
      sched_step_one_reg <= target_step_one;
      sched_gap_reg      <= target_gap;
      sched_cap_reg      <= target_cap;
    end

    // Late-row leads and their switch points
    // cap_switch and target_switch are the ends of the previous row at which
    // the sum term meets the cap and the target, so the row's end need not
    // be added before it is compared.
    if (derive_reg) begin
      late_gap_reg      <= sched_gap_reg - (LAG_STEP + LEAD_OFFSET);
      late_gap2_reg     <= sched_gap_reg - (LAG_STEP + LEAD_OFFSET - PIXEL_TIME);
      late_cap_reg      <= sched_cap_reg - LEAD_OFFSET;
      late_cap2_reg     <= sched_cap_reg - (LEAD_OFFSET - PIXEL_TIME);
      cap_switch_reg    <= sched_cap_reg - sched_gap_reg + LAG_STEP;
      target_switch_reg <= sched_target_reg - sched_gap_reg + LAG_STEP;
      cap_low_reg       <= `GSN_WRAP_BEFORE(sched_cap_reg, sched_target_reg, TIME_W);
      gap_passed_reg    <= ~`GSN_WRAP_BEFORE(LAG_STEP + LEAD_OFFSET, sched_gap_reg, TIME_W);
    end
  end

  // Room bound
  // Row y wants N of the pair that makes rectified row y + 20, which past
  // the frame's last row is pair (y + 20 - H) / 2 of the next frame. In
  // frames of fewer than 21 rows that row can lie past the next frame too,
  // and such a row wants no pair, so every entry is older than its want.
  // Pairs come in order, so an entry of the other tag or of an earlier pair
  // is older than the wanted one and is dropped. An entry lands a cycle after
  // its pop, and its first two leads, N - LEAD_OFFSET and two more, are
  // formed there.
  // From the event to the compare: the tracker issues the read of E(s - 3)
  // in the first cycle rows_done shows that row, N enters its queue 4 cycles
  // later, and the pop, the landing and the match put it in room_lead_reg 4
  // cycles after that. The first pixel's lead on N is at least
  // E(s - 3) + 3W - 3, so rows_done may follow the stamp by up to 3W - 11
  // cycles. S(p - 2) takes 10 cycles from rows_done through the chain, its
  // queue and the head register, against a lead of S(p - 2) + 2W + 1. The
  // E(0) term of pair 0 leaves only W - 3 cycles, and pair 0 reaches its
  // newest row 5 cycles after it reads E(0), so below about W = 20 a row
  // there can start on its old line although N is earlier.
  // A row that starts before its N is known keeps the line it started on.
  localparam BOUND_W = 1 + ROW_W + TIME_W;
  localparam [ROW_W:0] ROOM_ROWS = 20;
  localparam [ROW_W:0] FRAME_ROWS = IMG_HEIGHT;
  localparam [TIME_W-1:0] ROOM_LEAD = -LEAD_OFFSET;

  reg bound_fetch_reg;
  reg bound_valid_reg;
  reg bound_tag_reg;
  reg [ROW_W-1:0] bound_pair_reg;
  reg [TIME_W-1:0] bound_lead_reg;
  reg [TIME_W-1:0] bound_lead2_reg;
  reg want_valid_reg;
  reg want_tag_reg;
  reg [ROW_W-1:0] want_pair_reg;
  reg room_valid_reg;
  reg [TIME_W-1:0] room_lead_reg;
  reg [TIME_W-1:0] room_lead2_reg;

  wire [ROW_W:0] room_row = {1'b0, queue_row} + ROOM_ROWS;
  wire room_next = (room_row > {1'b0, LAST_ROW});
  wire [ROW_W:0] room_frame_row = room_next ? room_row - FRAME_ROWS : room_row;
  wire room_beyond = (room_frame_row > {1'b0, LAST_ROW});
  wire bound_tag = bound_data[BOUND_W-1];
  wire [ROW_W-1:0] bound_pair = bound_data[BOUND_W-2-:ROW_W];
  wire [TIME_W-1:0] bound_time = bound_data[TIME_W-1:0];
  wire bound_known = bound_valid_reg & want_valid_reg;
  wire bound_older = bound_known & ((bound_tag_reg != want_tag_reg) | (bound_pair_reg < want_pair_reg));
  wire bound_match = bound_known & (bound_tag_reg == want_tag_reg) & (bound_pair_reg == want_pair_reg);

  assign bound_pop = rst_n & ~bound_fetch_reg & ~bound_empty & (~bound_valid_reg | bound_older);

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_fetch_reg <= 1'b0;
      bound_valid_reg <= 1'b0;
      want_valid_reg  <= 1'b0;
      room_valid_reg  <= 1'b0;
    end else begin
      bound_fetch_reg <= bound_pop;
      if (bound_pop) bound_valid_reg <= 1'b0;
      else if (bound_fetch_reg) bound_valid_reg <= 1'b1;
      if (take_reg) want_valid_reg <= 1'b1;
      if (take_reg) room_valid_reg <= 1'b0;
      else if (bound_match) room_valid_reg <= 1'b1;
    end

    if (bound_fetch_reg) begin
      bound_tag_reg   <= bound_tag;
      bound_pair_reg  <= bound_pair;
      bound_lead_reg  <= bound_time + ROOM_LEAD;
      bound_lead2_reg <= bound_time + (ROOM_LEAD + PIXEL_TIME);
    end
    if (take_reg) begin
      want_tag_reg  <= queue_tag ^ room_next;
      want_pair_reg <= room_beyond ? {ROW_W{1'b1}} : room_frame_row[ROW_W:1];
    end
    if (bound_match && !room_valid_reg) begin
      room_lead_reg  <= bound_lead_reg;
      room_lead2_reg <= bound_lead2_reg;
    end
  end

  // Late-row rule
  // Where the reach advances by one from the previous row, the first pixel
  // also waits for min(leave + gap - LAG_STEP, cap) - 2 (W - 1). We resolve
  // that lead in the cycle the previous row's last pixel leaves, from the
  // cycle count and the switch points, or from leave_reg once the entry is
  // derived if that row had already ended, so a first pixel that is due at
  // once can follow the last one in the next cycle.
  reg [COL_W-1:0] col_reg;
  reg late_known_reg;
  reg [TIME_W-1:0] leave_reg;

  wire col_first = (col_reg == {COL_W{1'b0}});
  wire col_last = (col_reg == LAST_COL);
  wire row_end = handshake & col_last;

  wire entry_derived = cap_derive_reg | sched_valid_reg;
  wire late_resolve = entry_derived & sched_step_one_reg & ~late_known_reg & (row_end | col_first);
  wire [TIME_W-1:0] late_end = col_first ? leave_reg : cycle;
  wire [TIME_W-1:0] late_sum = late_end + late_gap_reg;
  wire [TIME_W-1:0] late_sum2 = late_end + late_gap2_reg;
  wire sum_below_cap = `GSN_WRAP_BEFORE(late_end, cap_switch_reg, TIME_W);
  wire sum_below_target = `GSN_WRAP_BEFORE(late_end, target_switch_reg, TIME_W);
  wire late_on_target = sum_below_cap ? sum_below_target : cap_low_reg;

  always @(posedge clk) begin
    if (!rst_n) late_known_reg <= 1'b0;
    else if (take_reg) late_known_reg <= 1'b0;
    else if (late_resolve) late_known_reg <= 1'b1;

    if (row_end) leave_reg <= cycle;

    // Leads of the row's first two pixels, raised by the late-row term
    if (derive_reg) begin
      row_lead_reg  <= sched_target_reg - LEAD_OFFSET;
      row_lead2_reg <= sched_target_reg - (LEAD_OFFSET - PIXEL_TIME);
    end else if (late_resolve && !late_on_target) begin
      row_lead_reg  <= sum_below_cap ? late_sum : late_cap_reg;
      row_lead2_reg <= sum_below_cap ? late_sum2 : late_cap2_reg;
    end
  end

  // Drain
  // A pixel is offered from the cycle after its lead, once its word is in
  // the skid buffer. The next pixel's lead is two cycles on, so a pixel that
  // left on its line holds the next one back a cycle, and one that left
  // behind it does not.
  reg tvalid_reg;
  reg [ROW_W-1:0] cur_row_reg;
  reg cur_tag_reg;
  reg [TIME_W-1:0] cur_lag_base_reg;
  reg [TIME_W-1:0] head_lead_reg;
  reg [TIME_W-1:0] head_lead2_reg;

  wire cap_passed = ~`GSN_WRAP_BEFORE(cycle, late_cap_reg, TIME_W);
  wire late_clear = ~sched_step_one_reg | late_known_reg;
  wire row_ready = sched_valid_reg & late_clear;
  wire [TIME_W-1:0] lead_now = col_first ? row_lead_reg : head_lead_reg;
  wire [TIME_W-1:0] lead_after = col_first ? row_lead2_reg : head_lead2_reg;
  wire due_now = ~`GSN_WRAP_BEFORE(cycle, lead_now, TIME_W);
  wire due_after = ~`GSN_WRAP_BEFORE(cycle, lead_after, TIME_W);
  wire due_row = ~`GSN_WRAP_BEFORE(cycle, row_lead_reg, TIME_W);

  // In the cycle the last pixel leaves, row_lead_reg still holds the target's
  // lead, so we test the lead that late_resolve picks. The sum has passed
  // there exactly where gap - LAG_STEP <= 2 (W - 1) + 1 (gap_passed_reg).
  wire late_passed = late_clear | late_on_target | (sum_below_cap ? gap_passed_reg : cap_passed);

  // The room line runs beside the deadline's line with leads of its own, and
  // a pixel is due on either, so N adds no term to the leads above.
  reg room_head_valid_reg;
  reg [TIME_W-1:0] room_head_lead_reg;
  reg [TIME_W-1:0] room_head_lead2_reg;

  wire room_due_row = room_valid_reg & ~`GSN_WRAP_BEFORE(cycle, room_lead_reg, TIME_W);
  wire room_due_head = room_head_valid_reg & ~`GSN_WRAP_BEFORE(cycle, room_head_lead_reg, TIME_W);
  wire room_valid_after = col_first ? room_valid_reg : room_head_valid_reg;
  wire [TIME_W-1:0] room_lead_after = col_first ? room_lead2_reg : room_head_lead2_reg;
  wire room_due_after = room_valid_after & ~`GSN_WRAP_BEFORE(cycle, room_lead_after, TIME_W);

  wire offer_after = col_last ? (sched_valid_reg & ((late_passed & due_row) | room_due_row)) :
      (due_after | room_due_after);
  wire offer_now = col_first ? ((row_ready & due_now) | (sched_valid_reg & room_due_row)) :
      (due_now | room_due_head);

  assign handshake = tvalid_reg & m_axis_out_tready;
  assign row_start = handshake & col_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
      col_reg <= {COL_W{1'b0}};
    end else begin
      if (handshake) tvalid_reg <= word_next & offer_after;
      else if (!tvalid_reg) tvalid_reg <= word_next & offer_now;

      if (handshake) col_reg <= col_last ? {COL_W{1'b0}} : col_reg + 1'b1;
    end

    if (handshake) begin
      head_lead_reg  <= lead_after;
      head_lead2_reg <= lead_after + PIXEL_TIME;
      room_head_valid_reg <= room_valid_after;
      room_head_lead_reg  <= room_lead_after;
      room_head_lead2_reg <= room_lead_after + PIXEL_TIME;
    end
    if (row_start) begin
      cur_tag_reg <= sched_tag_reg;
      cur_row_reg <= sched_row_reg;
      cur_lag_base_reg <= sched_lag_base_reg;
    end
  end

  wire [ROW_W-1:0] out_row = col_first ? sched_row_reg : cur_row_reg;
  wire out_tag = col_first ? sched_tag_reg : cur_tag_reg;

  assign m_axis_out_tdata = skid_word_reg[skid_rd_reg];
  assign m_axis_out_tvalid = tvalid_reg & rst_n;
  assign m_axis_out_tuser = m_axis_out_tvalid & col_first & (out_row == {ROW_W{1'b0}});
  assign m_axis_out_tlast = col_last;

  assign map_valid = handshake;
  assign map_word = m_axis_out_tdata;
  assign map_row = out_row;
  assign map_col = col_reg;
  assign map_tag = out_tag;

  // Row lag and frame end
  // The lag is cycle - base, split at bit 16 over two cycles. The low half is
  // taken a cycle ahead for the next cycle, which holds because cycle counts
  // every clock and a row's base is loaded at least two cycles before its
  // last beat. Its bits 17:16 are the signed carry, -1 to 1, into the high
  // half.
  localparam HALF_W = TIME_W / 2;

  reg [HALF_W+1:0] lag_low_reg;
  reg [TIME_W-HALF_W-1:0] lag_high_reg;

  wire [TIME_W-HALF_W-1:0] lag_carry = {
    {(TIME_W - HALF_W - 2) {lag_low_reg[HALF_W+1]}}, lag_low_reg[HALF_W+1:HALF_W]
  };

  always @(posedge clk) begin
    lag_low_reg  <= {2'b00, cycle[HALF_W-1:0]} + 1'b1 - {2'b00, cur_lag_base_reg[HALF_W-1:0]};
    lag_high_reg <= cycle[TIME_W-1:HALF_W] - cur_lag_base_reg[TIME_W-1:HALF_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_lag_valid <= 1'b0;
      frame_done <= 1'b0;
    end else begin
      row_lag_valid <= row_end;
      frame_done <= row_end & (cur_row_reg == LAST_ROW);
    end
    if (row_end) begin
      row_lag <= {lag_high_reg + lag_carry, lag_low_reg[HALF_W-1:0]};
      frame_done_tag <= cur_tag_reg;
    end
  end

  // The row and tag of both entries are compared in the checker
  wire unused_ok = &{1'b0, queue_reach, target_data[1+ROW_W+2*TIME_W-1:2*TIME_W], room_frame_row[0]};

endmodule
