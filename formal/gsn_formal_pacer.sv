// Proof harness for the output buffer and pacer of gsn_top
`include "gsn_defs.vh"

module gsn_formal_pacer #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,

    input                    s_out_valid,
    input [`GSN_WORD_W-1:0]  s_out_word,
    input                    m_axis_out_tready,

    input                    queue_empty,
    input signed [     12:0] queue_reach,
    input [`GSN_TIME_W-1:0]  cycle,
    input                    target_empty,
    input [`GSN_TIME_W-1:0]  target_time,
    input [`GSN_TIME_W-1:0]  target_base,
    input                    target_step_one,
    input [`GSN_TIME_W-1:0]  target_gap,
    input [`GSN_TIME_W-1:0]  target_cap,

    input [7:0] watch_index
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam WORD_W = `GSN_WORD_W;
  localparam COUNT_W = 8;
  localparam BUFFER_WORDS = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [COUNT_W-1:0] HELD_MAX = BUFFER_WORDS;

  wire s_out_ready;
  wire out_row_room;
  wire queue_pop;
  wire target_pop;
  wire [WORD_W-1:0] m_axis_out_tdata;
  wire m_axis_out_tvalid;
  wire m_axis_out_tuser;
  wire m_axis_out_tlast;
  wire map_valid;
  wire [WORD_W-1:0] map_word;
  wire [ROW_W-1:0] map_row;
  wire [COL_W-1:0] map_col;
  wire map_tag;
  wire row_lag_valid;
  wire [`GSN_TIME_W-1:0] row_lag;
  wire frame_done;
  wire frame_done_tag;

  // Reach queue and targets
  // Rows are started in raster order, H to a frame, and paired frames take
  // tags 0, 1, 0, ... from reset. The entry shows one cycle after its pop.
  // The target of a row comes with the same row and tag, and its times and
  // late-row term are left free, so the proof holds for any schedule.
  reg [ROW_W-1:0] next_row_reg;
  reg next_tag_reg;
  reg [ROW_W-1:0] queue_row_reg;
  reg queue_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_row_reg <= {ROW_W{1'b0}};
      next_tag_reg <= 1'b0;
    end else if (queue_pop) begin
      next_row_reg <= (next_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : next_row_reg + 1'b1;
      if (next_row_reg == LAST_ROW) next_tag_reg <= ~next_tag_reg;
    end
    if (queue_pop) begin
      queue_row_reg <= next_row_reg;
      queue_tag_reg <= next_tag_reg;
    end
  end

  gsn_top_pacer #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_pacer (
      .clk              (clk),
      .rst_n            (rst_n),
      .cycle            (cycle),
      .s_out_valid      (s_out_valid),
      .s_out_ready      (s_out_ready),
      .s_out_word       (s_out_word),
      .out_row_room     (out_row_room),
      .queue_empty      (queue_empty),
      .queue_pop        (queue_pop),
      .queue_tag        (queue_tag_reg),
      .queue_row        (queue_row_reg),
      .queue_reach      (queue_reach),
      .target_empty     (target_empty),
      .target_pop       (target_pop),
      .target_data      ({queue_tag_reg, queue_row_reg, target_time, target_base}),
      .target_late      ({target_step_one, target_gap, target_cap}),
      .m_axis_out_tdata (m_axis_out_tdata),
      .m_axis_out_tvalid(m_axis_out_tvalid),
      .m_axis_out_tready(m_axis_out_tready),
      .m_axis_out_tuser (m_axis_out_tuser),
      .m_axis_out_tlast (m_axis_out_tlast),
      .map_valid        (map_valid),
      .map_word         (map_word),
      .map_row          (map_row),
      .map_col          (map_col),
      .map_tag          (map_tag),
      .row_lag_valid    (row_lag_valid),
      .row_lag          (row_lag),
      .frame_done       (frame_done),
      .frame_done_tag   (frame_done_tag)
  );

  // Start in reset, keep the watched index
  reg started_reg = 1'b0;
  reg [7:0] watch_index_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watch_index_reg <= watch_index;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (started_reg) assume (watch_index == watch_index_reg);
  end

  // Word counts and the watched word
  // Words are numbered from reset modulo 256. The watched word is the one
  // whose number is watch_index, and it must leave with its own data.
  wire fill = s_out_valid & s_out_ready;
  wire beat = m_axis_out_tvalid & m_axis_out_tready;

  reg [COUNT_W-1:0] in_count_reg;
  reg [COUNT_W-1:0] out_count_reg;
  reg watch_held_reg;
  reg [WORD_W-1:0] watch_word_reg;
  wire [COUNT_W-1:0] held = in_count_reg - out_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_count_reg <= {COUNT_W{1'b0}};
      out_count_reg <= {COUNT_W{1'b0}};
      watch_held_reg <= 1'b0;
    end else begin
      if (fill) in_count_reg <= in_count_reg + 1'b1;
      if (beat) out_count_reg <= out_count_reg + 1'b1;
      if (beat && out_count_reg == watch_index) watch_held_reg <= 1'b0;
      if (fill && in_count_reg == watch_index) watch_held_reg <= 1'b1;
    end
    if (fill && in_count_reg == watch_index) watch_word_reg <= s_out_word;
  end

  // Raster position of the next word out
  reg [COL_W-1:0] out_col_reg;
  reg [ROW_W-1:0] out_row_reg;
  reg out_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_col_reg <= {COL_W{1'b0}};
      out_row_reg <= {ROW_W{1'b0}};
      out_tag_reg <= 1'b0;
    end else if (beat) begin
      out_col_reg <= (out_col_reg == LAST_COL) ? {COL_W{1'b0}} : out_col_reg + 1'b1;
      if (out_col_reg == LAST_COL) begin
        out_row_reg <= (out_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : out_row_reg + 1'b1;
        if (out_row_reg == LAST_ROW) out_tag_reg <= ~out_tag_reg;
      end
    end
  end

  // Previous cycle
  reg past_rst_n_reg = 1'b0;
  reg past_valid_reg;
  reg past_ready_reg;
  reg [WORD_W-1:0] past_data_reg;
  reg past_user_reg;
  reg past_last_reg;
  reg past_frame_end_reg;
  reg past_row_end_reg;
  reg past_tag_reg;

  always @(posedge clk) begin
    past_rst_n_reg <= rst_n;
    past_valid_reg <= m_axis_out_tvalid;
    past_ready_reg <= m_axis_out_tready;
    past_data_reg <= m_axis_out_tdata;
    past_user_reg <= m_axis_out_tuser;
    past_last_reg <= m_axis_out_tlast;
    past_row_end_reg <= beat && out_col_reg == LAST_COL;
    past_frame_end_reg <= beat && out_col_reg == LAST_COL && out_row_reg == LAST_ROW;
    past_tag_reg <= out_tag_reg;
  end

  wire hold_cycle = started_reg && past_rst_n_reg && rst_n && past_valid_reg && !past_ready_reg;

  // Properties
  always @(*) begin
    if (started_reg && rst_n) begin
      // Order and data
      if (beat) assert (held != {COUNT_W{1'b0}});
      if (beat && out_count_reg == watch_index) assert (watch_held_reg);
      if (beat && out_count_reg == watch_index) assert (m_axis_out_tdata == watch_word_reg);
      assert (held <= HELD_MAX);

      // Frame marks
      if (m_axis_out_tvalid)
        assert (m_axis_out_tuser == (out_col_reg == {COL_W{1'b0}} && out_row_reg == {ROW_W{1'b0}}));
      if (m_axis_out_tvalid) assert (m_axis_out_tlast == (out_col_reg == LAST_COL));

      // Hold rule
      if (hold_cycle) assert (m_axis_out_tvalid);
      if (hold_cycle) assert (m_axis_out_tdata == past_data_reg);
      if (hold_cycle) assert (m_axis_out_tuser == past_user_reg);
      if (hold_cycle) assert (m_axis_out_tlast == past_last_reg);

      // Map side
      assert (map_valid == beat);
      if (beat) assert (map_word == m_axis_out_tdata);
      if (beat) assert (map_col == out_col_reg);
      if (beat) assert (map_row == out_row_reg);
      if (beat) assert (map_tag == out_tag_reg);

      // Buffer
      assert (u_pacer.count_reg <= BUFFER_WORDS);
      if (u_pacer.count_reg == BUFFER_WORDS) assert (!s_out_ready);
      if (u_pacer.write_reg && u_pacer.read_word) assert (u_pacer.wr_addr_reg != u_pacer.rd_addr_reg);
    end

    if (started_reg && past_rst_n_reg && rst_n) begin
      assert (row_lag_valid == past_row_end_reg);
      assert (frame_done == past_frame_end_reg);
      if (frame_done) assert (frame_done_tag == past_tag_reg);
    end
  end


`ifdef GSN_FORMAL_DRAIN
  // Drain time
  // With the output always ready, every target entry taken more than 2W + 8
  // cycles ahead of its target, and every word of a row accepted by its
  // floor, 2(W - 1) + 4 cycles before its target, the last pixel of each row
  // leaves by the later of its target plus one and the previous row's last
  // pixel plus 2W. Times compare modulo 2^32, so entries lie within 2^30
  // cycles of the current cycle.
  localparam [`GSN_TIME_W-1:0] ROW_TIME = 2 * IMG_WIDTH;
  localparam [`GSN_TIME_W-1:0] FIRST_LEAD = 2 * (IMG_WIDTH - 1);
  localparam [`GSN_TIME_W-1:0] FLOOR_LEAD = FIRST_LEAD + 4;


  // Differences for the modulo-2^32 order: a comes before b when a - b is negative
  wire [`GSN_TIME_W-1:0] late_0;
  wire [`GSN_TIME_W-1:0] late_1;
  wire [`GSN_TIME_W-1:0] late_2;
  wire [`GSN_TIME_W-1:0] late_3;
  wire [`GSN_TIME_W-1:0] late_4;
  wire [`GSN_TIME_W-1:0] late_5;
  wire [`GSN_TIME_W-1:0] late_6;
  wire [`GSN_TIME_W-1:0] late_7;
  wire [`GSN_TIME_W-1:0] late_8;

  reg [`GSN_TIME_W-1:0] past_cycle_reg;
  reg drain_take_reg;
  reg sched_held_reg;
  reg [`GSN_TIME_W-1:0] sched_time_reg;
  reg [`GSN_TIME_W-1:0] row_target_reg;
  reg [`GSN_TIME_W-1:0] row_first_reg;
  reg [`GSN_TIME_W-1:0] prev_end_reg;
  reg prev_end_valid_reg;

  // A row end older than 2^30 cycles is forgotten, so that the order of
  // times modulo 2^32 never wraps. No row can wait that long behind it.
  localparam [`GSN_TIME_W-1:0] AGE_LIMIT = 32'h4000_0000;
  wire [`GSN_TIME_W-1:0] prev_age = cycle - prev_end_reg;
  wire row_first_beat = beat && out_col_reg == {COL_W{1'b0}};
  // Words of the row being drained that have not left
  wire [COUNT_W-1:0] row_rest = (out_col_reg == {COL_W{1'b0}}) ? {COUNT_W{1'b0}} :
      IMG_WIDTH - out_col_reg[COUNT_W-1:0];
  wire row_last_beat = beat && out_col_reg == LAST_COL;
  wire [`GSN_TIME_W-1:0] entry_lead = target_time - cycle;
  wire [`GSN_TIME_W-1:0] sched_lead = sched_time_reg - cycle;
  wire [`GSN_TIME_W-1:0] prev_next = prev_end_reg + ROW_TIME;
  wire [`GSN_TIME_W-1:0] stated_bound = (prev_end_valid_reg && late_0[`GSN_TIME_W-1]) ?
      prev_next : row_target_reg + 1'b1;

  always @(posedge clk) begin
    past_cycle_reg <= cycle;
    if (!rst_n) begin
      drain_take_reg <= 1'b0;
      sched_held_reg <= 1'b0;
      prev_end_valid_reg <= 1'b0;
    end else begin
      drain_take_reg <= target_pop;
      if (drain_take_reg) sched_held_reg <= 1'b1;
      else if (row_first_beat) sched_held_reg <= 1'b0;
      if (row_last_beat) prev_end_valid_reg <= 1'b1;
      else if (prev_age == AGE_LIMIT) prev_end_valid_reg <= 1'b0;
    end
    if (drain_take_reg) sched_time_reg <= target_time;
    if (row_first_beat) begin
      row_target_reg <= sched_time_reg;
      row_first_reg <= cycle;
    end
    if (row_last_beat) prev_end_reg <= cycle;
  end

  always @(*) begin
    if (started_reg && past_rst_n_reg && rst_n) assume (cycle == past_cycle_reg + 1'b1);
    assume (m_axis_out_tready);
    if (drain_take_reg) assume (entry_lead[`GSN_TIME_W-1:`GSN_TIME_W-2] == 2'b00 && entry_lead > ROW_TIME + 4'd8);
    if (sched_held_reg) assume (sched_lead[`GSN_TIME_W-1:`GSN_TIME_W-2] == 2'b00 || sched_lead[`GSN_TIME_W-1:`GSN_TIME_W-2] == 2'b11);
    if (sched_held_reg && !late_1[`GSN_TIME_W-1]) assume (held >= row_rest + IMG_WIDTH);
  end

  // Invariants for the induction
  // The next row's first pixel leaves by the later of its first-pixel time
  // and two cycles after the previous row's last pixel, and the pixels of a
  // row leave two cycles apart.
  wire [`GSN_TIME_W-1:0] own_first = sched_time_reg - FIRST_LEAD;
  wire [`GSN_TIME_W-1:0] next_first = (prev_end_valid_reg && late_2[`GSN_TIME_W-1]) ?
      prev_end_reg + 2'd2 : own_first;
  wire [`GSN_TIME_W-1:0] row_own_first = row_target_reg - FIRST_LEAD;
  wire [`GSN_TIME_W-1:0] row_first_limit = (prev_end_valid_reg && late_3[`GSN_TIME_W-1]) ?
      prev_end_reg + 2'd2 : row_own_first;
  wire [`GSN_TIME_W-1:0] row_elapsed = cycle - row_first_reg;
  wire [`GSN_TIME_W-1:0] row_lead = row_target_reg - row_first_reg;
  wire [COUNT_W-1:0] readable = {{(COUNT_W - $clog2(BUFFER_WORDS) - 1) {1'b0}}, u_pacer.stored_reg} +
      {{(COUNT_W - 1) {1'b0}}, u_pacer.loaded_reg};
  wire [COUNT_W-1:0] row_left = IMG_WIDTH - out_col_reg[COUNT_W-1:0];

  assign late_0 = row_target_reg + 1'b1 - (prev_next);
  assign late_1 = cycle - (sched_time_reg - FLOOR_LEAD);
  assign late_2 = own_first - (prev_end_reg + 2'd2);
  assign late_3 = row_own_first - (prev_end_reg + 2'd2);
  assign late_4 = stated_bound - (cycle);
  assign late_5 = cycle - 1'b1 - (u_pacer.sched_start_reg);
  assign late_6 = next_first - (cycle);
  assign late_7 = cycle - (sched_time_reg - FLOOR_LEAD + 2'd2);
  assign late_8 = row_first_limit - (row_first_reg);

  always @(*) begin
    if (started_reg && rst_n) begin
      if (row_last_beat) assert (!late_4[`GSN_TIME_W-1]);
      cover (row_last_beat);

      assert (drain_take_reg == u_pacer.take_reg);
      assert (sched_held_reg == u_pacer.sched_valid_reg);
      if (sched_held_reg) assert (u_pacer.sched_start_reg == sched_time_reg - ROW_TIME);
      if (u_pacer.start_ok_reg) assert (sched_held_reg && !late_5[`GSN_TIME_W-1]);
      if (sched_held_reg && out_col_reg == {COL_W{1'b0}}) assert (!late_6[`GSN_TIME_W-1]);
      if (sched_held_reg && !late_7[`GSN_TIME_W-1]) assert (readable >= row_rest + IMG_WIDTH);
      if (out_col_reg != {COL_W{1'b0}}) begin
        assert (row_elapsed == {out_col_reg, 1'b0} - 1'b1 + u_pacer.tvalid_reg);
        assert (!late_8[`GSN_TIME_W-1]);
        assert (readable >= row_left);
        assert (!u_pacer.tvalid_reg || u_pacer.loaded_reg);
        assert (row_lead[`GSN_TIME_W-1:`GSN_TIME_W-2] == 2'b00 || row_lead[`GSN_TIME_W-1:`GSN_TIME_W-2] == 2'b11);
        if (prev_end_valid_reg) assert (row_first_reg - prev_end_reg >= 2'd2 && row_first_reg - prev_end_reg < AGE_LIMIT);
      end
      if (prev_end_valid_reg) assert (prev_age != {`GSN_TIME_W{1'b0}} && prev_age <= AGE_LIMIT);
    end
  end
`endif
  // Invariants for the induction
  // The raster position that the schedule entry ahead of the output belongs
  // to, and the one the model hands out on the next pop.
  localparam ADDR_W = $clog2(BUFFER_WORDS);
  localparam [ADDR_W-1:0] LAST_ADDR = BUFFER_WORDS - 1;

  localparam SKID_W = 2;

  wire out_row_last = (out_row_reg == LAST_ROW);
  wire ahead_now = (out_col_reg == {COL_W{1'b0}});
  wire [ROW_W-1:0] ahead_row = ahead_now ? out_row_reg : (out_row_last ? {ROW_W{1'b0}} : out_row_reg + 1'b1);
  wire ahead_tag = ahead_now ? out_tag_reg : out_tag_reg ^ out_row_last;
  wire entry_loading = u_pacer.derive_reg || u_pacer.cap_derive_reg || u_pacer.sched_valid_reg;
  wire entry_taken = u_pacer.take_reg || entry_loading;
  wire [ROW_W-1:0] pop_row = !entry_taken ? ahead_row :
      ((ahead_row == LAST_ROW) ? {ROW_W{1'b0}} : ahead_row + 1'b1);
  wire pop_tag = !entry_taken ? ahead_tag : ahead_tag ^ (ahead_row == LAST_ROW);

  // Words ahead of the watched one: first the skid buffer, then the word
  // landing from the buffer, then the buffer, then the pending write.
  wire [COUNT_W-1:0] skid_count = {{(COUNT_W - SKID_W - 1) {1'b0}}, u_pacer.skid_count_reg};
  wire [COUNT_W-1:0] skid_used = {{(COUNT_W - SKID_W - 1) {1'b0}}, u_pacer.skid_used_reg};
  wire [COUNT_W-1:0] watch_offset = watch_index - out_count_reg;
  wire [SKID_W-1:0] watch_skid = u_pacer.skid_rd_reg + watch_offset[SKID_W-1:0];
  wire watch_in_skid = watch_offset < skid_count;
  wire watch_landing = u_pacer.landing_reg && watch_offset == skid_count;
  wire [COUNT_W-1:0] watch_slot = watch_offset - skid_used;
  wire [COUNT_W-1:0] watch_sum = {{(COUNT_W - ADDR_W) {1'b0}}, u_pacer.rd_addr_reg} + watch_slot;
  wire [COUNT_W-1:0] watch_wrap = (watch_sum >= BUFFER_WORDS) ? watch_sum - BUFFER_WORDS : watch_sum;
  wire [ADDR_W-1:0] watch_addr = watch_wrap[ADDR_W-1:0];
  wire [COUNT_W-1:0] write_sum = {{(COUNT_W - ADDR_W) {1'b0}}, u_pacer.rd_addr_reg} +
      {{(COUNT_W - ADDR_W - 1) {1'b0}}, u_pacer.stored_reg};
  wire watch_pending = u_pacer.write_reg &&
      watch_slot == {{(COUNT_W - ADDR_W - 1) {1'b0}}, u_pacer.stored_reg};
  wire [COUNT_W-1:0] write_wrap = (write_sum >= BUFFER_WORDS) ? write_sum - BUFFER_WORDS : write_sum;
  wire watch_in_buffer = !watch_in_skid && !watch_landing;

  always @(*) begin
    if (started_reg && rst_n) begin
      assert (held == {{(COUNT_W - ADDR_W - 1) {1'b0}}, u_pacer.count_reg});
      assert (held == {{(COUNT_W - ADDR_W - 1) {1'b0}}, u_pacer.stored_reg} +
          {{(COUNT_W - 1) {1'b0}}, u_pacer.write_reg} + skid_used);
      assert (skid_used == skid_count + {{(COUNT_W - 1) {1'b0}}, u_pacer.landing_reg});
      assert (skid_used <= (1 << SKID_W));
      assert (u_pacer.skid_wr_reg == u_pacer.skid_rd_reg + u_pacer.skid_count_reg[SKID_W-1:0]);
      assert (u_pacer.rd_addr_reg <= LAST_ADDR);
      assert (u_pacer.wr_addr_reg == write_wrap[ADDR_W-1:0]);
      assert (u_pacer.rd_ahead_reg == ((u_pacer.rd_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} :
          u_pacer.rd_addr_reg + 1'b1));
      assert (u_pacer.wr_ahead_reg == ((u_pacer.wr_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} :
          u_pacer.wr_addr_reg + 1'b1));
      assert (watch_held_reg == (watch_offset < held));
      if (watch_held_reg && watch_in_skid)
        assert (u_pacer.skid_word_reg[watch_skid] == watch_word_reg);
      if (watch_held_reg && watch_landing)
        assert (u_pacer.buffer_word == watch_word_reg);
      if (watch_held_reg && watch_in_buffer && watch_pending)
        assert (u_pacer.write_word_reg == watch_word_reg);
      if (watch_held_reg && watch_in_buffer && !watch_pending)
        assert (u_pacer.u_buffer.g_array.mem[watch_addr] == watch_word_reg);

      if (u_pacer.tvalid_reg) assert (u_pacer.skid_count_reg != 0);
      assert (u_pacer.col_reg == out_col_reg);
      assert (u_pacer.take_reg + u_pacer.derive_reg + u_pacer.cap_derive_reg + u_pacer.sched_valid_reg <= 1);
      if (u_pacer.tvalid_reg && ahead_now) assert (u_pacer.sched_valid_reg);
      if (u_pacer.tvalid_reg) assert (u_pacer.out_row == out_row_reg);
      if (u_pacer.tvalid_reg) assert (u_pacer.out_tag == out_tag_reg);
      if (!ahead_now) assert (u_pacer.cur_row_reg == out_row_reg);
      if (!ahead_now) assert (u_pacer.cur_tag_reg == out_tag_reg);
      if (entry_loading) assert (u_pacer.sched_row_reg == ahead_row);
      if (entry_loading) assert (u_pacer.sched_tag_reg == ahead_tag);
      if (u_pacer.take_reg) assert (queue_row_reg == ahead_row);
      if (u_pacer.take_reg) assert (queue_tag_reg == ahead_tag);
      assert (target_pop == queue_pop);
      assert (next_row_reg == pop_row);
      assert (next_tag_reg == pop_tag);
      assert (out_row_reg <= LAST_ROW);
      assert (out_col_reg <= LAST_COL);
    end
  end

  // Reachability
  always @(*) begin
    if (started_reg && rst_n) begin
`ifdef GSN_FORMAL_FULL
      cover (u_pacer.count_reg == BUFFER_WORDS);
`endif
      cover (hold_cycle && past_last_reg);
      cover (beat && out_col_reg == {COL_W{1'b0}} && out_row_reg == 12'd1);
      cover (beat && watch_held_reg && out_count_reg == watch_index && watch_index == 8'd13);
    end
  end

endmodule
