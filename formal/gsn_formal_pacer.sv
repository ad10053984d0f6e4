// Proof harness for the output buffer and pacer of gsn_top
`include "gsn_defs.vh"

// The drain tasks take the properties of prove, proven there for any output
// ready and any schedule, as facts, and leave out the data and watched word.
`ifdef GSN_FORMAL_DRAIN
`define GSN_PACER_FACT assume
`else
`define GSN_PACER_FACT assert
`endif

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

    input                                 bound_empty,
    input [1+`GSN_ROW_W+`GSN_TIME_W-1:0]  bound_data,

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
  wire queue_pop;
  wire target_pop;
  wire bound_pop;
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
  // late-row term are left free, so the proof holds for any schedule. So are
  // the pair bounds, their tags and pairs, which the pacer reads a cycle after
  // its pop.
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
      .queue_empty      (queue_empty),
      .queue_pop        (queue_pop),
      .queue_tag        (queue_tag_reg),
      .queue_row        (queue_row_reg),
      .queue_reach      (queue_reach),
      .target_empty     (target_empty),
      .target_pop       (target_pop),
      .target_data      ({queue_tag_reg, queue_row_reg, target_time, target_base}),
      .target_late      ({target_step_one, target_gap, target_cap}),
      .bound_empty      (bound_empty),
      .bound_pop        (bound_pop),
      .bound_data       (bound_data),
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
      if (beat) `GSN_PACER_FACT (held != {COUNT_W{1'b0}});
`ifndef GSN_FORMAL_DRAIN
      if (beat && out_count_reg == watch_index) assert (watch_held_reg);
      if (beat && out_count_reg == watch_index) assert (m_axis_out_tdata == watch_word_reg);
`endif
      `GSN_PACER_FACT (held <= HELD_MAX);

      // Frame marks
      if (m_axis_out_tvalid)
        `GSN_PACER_FACT (m_axis_out_tuser == (out_col_reg == {COL_W{1'b0}} && out_row_reg == {ROW_W{1'b0}}));
      if (m_axis_out_tvalid) `GSN_PACER_FACT (m_axis_out_tlast == (out_col_reg == LAST_COL));

      // Hold rule
      if (hold_cycle) `GSN_PACER_FACT (m_axis_out_tvalid);
`ifndef GSN_FORMAL_DRAIN
      if (hold_cycle) assert (m_axis_out_tdata == past_data_reg);
`endif
      if (hold_cycle) `GSN_PACER_FACT (m_axis_out_tuser == past_user_reg);
      if (hold_cycle) `GSN_PACER_FACT (m_axis_out_tlast == past_last_reg);

      // Map side
      `GSN_PACER_FACT (map_valid == beat);
`ifndef GSN_FORMAL_DRAIN
      if (beat) assert (map_word == m_axis_out_tdata);
`endif
      if (beat) `GSN_PACER_FACT (map_col == out_col_reg);
      if (beat) `GSN_PACER_FACT (map_row == out_row_reg);
      if (beat) `GSN_PACER_FACT (map_tag == out_tag_reg);

      // Buffer
      `GSN_PACER_FACT (u_pacer.count_reg <= BUFFER_WORDS);
      if (u_pacer.count_reg == BUFFER_WORDS) `GSN_PACER_FACT (!s_out_ready);
      if (u_pacer.write_reg && u_pacer.read_word) `GSN_PACER_FACT (u_pacer.wr_addr_reg != u_pacer.rd_addr_reg);
    end

    if (started_reg && past_rst_n_reg && rst_n) begin
      `GSN_PACER_FACT (row_lag_valid == past_row_end_reg);
      `GSN_PACER_FACT (frame_done == past_frame_end_reg);
      if (frame_done) `GSN_PACER_FACT (frame_done_tag == past_tag_reg);
    end
  end


`ifdef GSN_FORMAL_DRAIN
  // Drain time
  // The deadline of row y is the later of its target, the previous row's
  // last pixel plus W and, where the reach advances by one at y, the
  // late-row term min(leave(y-1) + gap - 64, U16(y)), with gap =
  // Ev(y) - Ev(y-1). The drain tasks prove that the last pixel of every row
  // leaves no later than its deadline when the output is always ready, every target
  // entry is taken more than 2W + 8 cycles ahead of its target, every word
  // of a row has been accepted by its floor, 2(W - 1) + 4 cycles before its
  // target, and a gap is at least one line of the sensors' fastest line,
  // 2W + 128. Times compare modulo 2^32, so the times of the held entry and
  // the previous row's end lie within 2^28 cycles of the current cycle. No
  // pair bound comes in, so the room bound N never applies here. A room line
  // can start a row before its words are in, and the layers below have no
  // invariant for a row that waits for a word once it has begun.
  localparam TIME_W = `GSN_TIME_W;
  localparam [TIME_W-1:0] ROW_GAP = IMG_WIDTH;
  localparam [TIME_W-1:0] FIRST_LEAD = 2 * (IMG_WIDTH - 1);
  localparam [TIME_W-1:0] FLOOR_LEAD = FIRST_LEAD + 4;
  localparam [TIME_W-1:0] FAST_LINE = 2 * IMG_WIDTH + 128;
  localparam [TIME_W-1:0] LAG_STEP = `GSN_LAG_STEP;
  localparam [TIME_W-1:0] WINDOW = 1 << (TIME_W - 4);
  localparam [TIME_W-1:0] REACH = 1 << (TIME_W - 3);

  // Modulo-2^32 order, a before b
`define GSN_FORMAL_EARLIER(a, b) `GSN_WRAP_BEFORE(a, b, TIME_W)

  function near;
    input [TIME_W-1:0] time_value;
    input [TIME_W-1:0] now;
    begin
      near = (time_value - now < WINDOW) || (now - time_value < WINDOW);
    end
  endfunction

  reg [TIME_W-1:0] past_cycle_reg;
  reg drain_take_reg;
  reg sched_held_reg;
  reg taken_any_reg;
  reg sched_first_reg;
  reg [TIME_W-1:0] sched_time_reg;
  reg sched_step_reg;
  reg [TIME_W-1:0] sched_gap_reg;
  reg [TIME_W-1:0] sched_cap_reg;
  reg [TIME_W-1:0] prev_end_reg;
  reg prev_end_valid_reg;
  reg [TIME_W-1:0] row_bound_reg;

  wire row_first_beat = beat && out_col_reg == {COL_W{1'b0}};
  wire row_last_beat = beat && out_col_reg == LAST_COL;
  wire [COUNT_W-1:0] row_rest = (out_col_reg == {COL_W{1'b0}}) ? {COUNT_W{1'b0}} :
      IMG_WIDTH - out_col_reg[COUNT_W-1:0];
  wire [TIME_W-1:0] take_lead = target_time - cycle;

  // Deadline of the row the held entry belongs to, from the last row end
  wire [TIME_W-1:0] spaced_time = prev_end_reg + ROW_GAP;
  wire [TIME_W-1:0] late_sum = prev_end_reg + sched_gap_reg - LAG_STEP;
  wire [TIME_W-1:0] late_time = `GSN_FORMAL_EARLIER(late_sum, sched_cap_reg) ? late_sum : sched_cap_reg;
  wire [TIME_W-1:0] after_prev = (sched_step_reg ? (`GSN_FORMAL_EARLIER(spaced_time, late_time) ? late_time : spaced_time) : spaced_time);
  wire [TIME_W-1:0] deadline = prev_end_valid_reg ? (`GSN_FORMAL_EARLIER(sched_time_reg, after_prev) ? after_prev : sched_time_reg) : sched_time_reg;

  always @(posedge clk) begin
    past_cycle_reg <= cycle;
    if (!rst_n) begin
      drain_take_reg <= 1'b0;
      sched_held_reg <= 1'b0;
      taken_any_reg <= 1'b0;
      prev_end_valid_reg <= 1'b0;
    end else begin
      drain_take_reg <= target_pop;
      if (drain_take_reg) taken_any_reg <= 1'b1;
      if (drain_take_reg) sched_held_reg <= 1'b1;
      else if (row_first_beat) sched_held_reg <= 1'b0;
      if (row_last_beat) prev_end_valid_reg <= 1'b1;
    end
    if (drain_take_reg) begin
      sched_first_reg <= !taken_any_reg;
      sched_time_reg <= target_time;
      sched_step_reg <= target_step_one;
      sched_gap_reg <= target_gap;
      sched_cap_reg <= target_cap;
    end
    if (row_first_beat) row_bound_reg <= deadline;
    if (row_last_beat) prev_end_reg <= cycle;
  end

  always @(*) begin
    if (started_reg && past_rst_n_reg && rst_n) assume (cycle == past_cycle_reg + 1'b1);
    assume (m_axis_out_tready);
    assume (bound_empty);
    if (drain_take_reg) begin
      assume (take_lead > 2 * IMG_WIDTH + 8 && take_lead < WINDOW);
      assume (near(target_cap, cycle));
      if (target_step_one) assume (taken_any_reg && target_gap >= FAST_LINE && target_gap < WINDOW);
    end
    if (sched_held_reg) assume (near(sched_time_reg, cycle) && near(sched_cap_reg, cycle));
    if (prev_end_valid_reg) assume (near(prev_end_reg, cycle));
    if (sched_held_reg && !`GSN_FORMAL_EARLIER(cycle, sched_time_reg - FLOOR_LEAD)) assume (held >= row_rest + IMG_WIDTH);
  end

`ifndef GSN_FORMAL_ENTRY
`ifndef GSN_FORMAL_WORDS
`ifndef GSN_FORMAL_LEAD
`ifndef GSN_FORMAL_WAIT
  always @(*) begin
    if (started_reg && rst_n) begin
      if (row_last_beat) assert (!`GSN_FORMAL_EARLIER(row_bound_reg, cycle));
      cover (row_last_beat && prev_end_valid_reg);
    end
  end
`endif
`endif
`endif
`endif

  // Invariants for the induction
  // They close in one step in five layers, each proven by a task of its own
  // that takes the layers below it as facts: the held entry and the late-row
  // steps (drain_entry), the words and the skid buffer (drain_words), the
  // leads against the deadline (drain_lead), the waiting row (drain_wait),
  // and the row in progress with the drain property itself (drain).
  // A task proves its own layer and assumes only the layers below it. The
  // layers above it are left out, since assuming them would let the layers
  // rest on each other in a circle.
`define GSN_SKIP_FACT if (1'b0) assume
`ifdef GSN_FORMAL_ENTRY
`define GSN_ENTRY_FACT assert
`define GSN_WORDS_FACT `GSN_SKIP_FACT
`define GSN_LEAD_FACT `GSN_SKIP_FACT
`define GSN_WAIT_FACT `GSN_SKIP_FACT
`elsif GSN_FORMAL_WORDS
`define GSN_ENTRY_FACT assume
`define GSN_WORDS_FACT assert
`define GSN_LEAD_FACT `GSN_SKIP_FACT
`define GSN_WAIT_FACT `GSN_SKIP_FACT
`elsif GSN_FORMAL_LEAD
`define GSN_ENTRY_FACT assume
`define GSN_WORDS_FACT assume
`define GSN_LEAD_FACT assert
`define GSN_WAIT_FACT `GSN_SKIP_FACT
`elsif GSN_FORMAL_WAIT
`define GSN_ENTRY_FACT assume
`define GSN_WORDS_FACT assume
`define GSN_LEAD_FACT assume
`define GSN_WAIT_FACT assert
`else
`define GSN_ENTRY_FACT assume
`define GSN_WORDS_FACT assume
`define GSN_LEAD_FACT assume
`define GSN_WAIT_FACT assume
`endif
  localparam [TIME_W-1:0] LEAD_OFFSET = 2 * IMG_WIDTH - 1;
  localparam [TIME_W-1:0] LATE_SLACK = IMG_WIDTH + 7;
  localparam [TIME_W-1:0] DERIVE_AHEAD = 2 * IMG_WIDTH + 5;
  localparam [TIME_W-1:0] LAST_BEAT = IMG_WIDTH - 1;
  wire entry_loaded = u_pacer.derive_reg || u_pacer.cap_derive_reg || u_pacer.sched_valid_reg;
  wire entry_derived = u_pacer.cap_derive_reg || u_pacer.sched_valid_reg;
  wire late_known = u_pacer.late_known_reg;
  wire [TIME_W-1:0] own_lead = sched_time_reg - LEAD_OFFSET;
  wire [TIME_W-1:0] late_lead = `GSN_FORMAL_EARLIER(late_time - LEAD_OFFSET, own_lead) ? own_lead :
      late_time - LEAD_OFFSET;
  wire waiting = sched_held_reg && out_col_reg == {COL_W{1'b0}} && !u_pacer.tvalid_reg;
  wire [TIME_W-1:0] floor_time = sched_time_reg - FLOOR_LEAD;
  wire [TIME_W-1:0] time_ahead = sched_time_reg - cycle;

  // From one cycle after the floor every word of the held row is stored or
  // in the skid buffer. The skid buffer holds the words that the row in
  // progress still needs, plus one for every cycle past the floor, up to two
  // in all.
  wire [COUNT_W-1:0] stored_words = held - {{(COUNT_W - 1) {1'b0}}, u_pacer.write_reg};
  wire [TIME_W-1:0] since_floor = cycle - floor_time;
  wire ready_floor = sched_held_reg && since_floor >= 1 && since_floor < REACH;
  wire [COUNT_W-1:0] ready_words = !ready_floor ? {COUNT_W{1'b0}} : (since_floor >= 3) ? 8'd2 :
      since_floor[COUNT_W-1:0] - 1'b1;
  wire [COUNT_W-1:0] skid_want = row_rest + ready_words;
  wire [COUNT_W-1:0] skid_need = (skid_want > 2) ? 8'd2 : skid_want;
  wire [TIME_W-1:0] late_reach = cycle + LATE_SLACK;
  wire [TIME_W-1:0] line_left = {{(TIME_W - COL_W - 1) {1'b0}}, LAST_COL - out_col_reg, 1'b0};
  wire [TIME_W-1:0] beats_left = {{(TIME_W - COL_W) {1'b0}}, LAST_COL - out_col_reg};

  always @(*) begin
    if (started_reg && rst_n) begin
      `GSN_ENTRY_FACT (drain_take_reg == u_pacer.take_reg);
      `GSN_ENTRY_FACT (sched_held_reg == (u_pacer.derive_reg || u_pacer.cap_derive_reg || u_pacer.sched_valid_reg));
      if (!taken_any_reg) `GSN_ENTRY_FACT (!prev_end_valid_reg && out_col_reg == {COL_W{1'b0}} && !u_pacer.tvalid_reg);
      if (sched_held_reg) `GSN_ENTRY_FACT (taken_any_reg);
      if (sched_held_reg && !drain_take_reg && sched_first_reg) `GSN_ENTRY_FACT (!prev_end_valid_reg && out_col_reg == {COL_W{1'b0}});
      if (sched_held_reg && !drain_take_reg && !sched_first_reg) `GSN_ENTRY_FACT (prev_end_valid_reg || out_col_reg != {COL_W{1'b0}});
      if (sched_held_reg && !drain_take_reg && sched_first_reg) `GSN_ENTRY_FACT (!sched_step_reg);
      if (taken_any_reg && !sched_held_reg) `GSN_ENTRY_FACT (prev_end_valid_reg || out_col_reg != {COL_W{1'b0}});
      if (sched_held_reg && sched_step_reg) `GSN_ENTRY_FACT (sched_gap_reg >= FAST_LINE && sched_gap_reg < WINDOW);
      if (prev_end_valid_reg) `GSN_ENTRY_FACT (cycle - prev_end_reg < REACH && cycle != prev_end_reg);
      // The held entry
      if (entry_loaded) begin
        `GSN_ENTRY_FACT (u_pacer.sched_target_reg == sched_time_reg);
        `GSN_ENTRY_FACT (u_pacer.sched_step_one_reg == sched_step_reg);
        `GSN_ENTRY_FACT (u_pacer.sched_gap_reg == sched_gap_reg);
        `GSN_ENTRY_FACT (u_pacer.sched_cap_reg == sched_cap_reg);
      end
      if (entry_derived) begin
        `GSN_ENTRY_FACT (u_pacer.late_gap_reg == sched_gap_reg - LAG_STEP - LEAD_OFFSET);
        `GSN_ENTRY_FACT (u_pacer.late_gap2_reg == u_pacer.late_gap_reg + 2'd2);
        `GSN_ENTRY_FACT (u_pacer.late_cap_reg == sched_cap_reg - LEAD_OFFSET);
        `GSN_ENTRY_FACT (u_pacer.late_cap2_reg == u_pacer.late_cap_reg + 2'd2);
        `GSN_ENTRY_FACT (u_pacer.cap_switch_reg == u_pacer.late_cap_reg - u_pacer.late_gap_reg);
        `GSN_ENTRY_FACT (u_pacer.target_switch_reg == own_lead - u_pacer.late_gap_reg);
        `GSN_ENTRY_FACT (u_pacer.cap_low_reg == `GSN_FORMAL_EARLIER(sched_cap_reg, sched_time_reg));
        `GSN_ENTRY_FACT (u_pacer.gap_passed_reg == !`GSN_FORMAL_EARLIER({TIME_W{1'b0}}, u_pacer.late_gap_reg));
        `GSN_ENTRY_FACT (u_pacer.row_lead2_reg == u_pacer.row_lead_reg + 2'd2);
        if (!late_known) `GSN_ENTRY_FACT (u_pacer.row_lead_reg == own_lead);
        if (late_known) `GSN_ENTRY_FACT (sched_step_reg && prev_end_valid_reg && out_col_reg == {COL_W{1'b0}});
        if (late_known) `GSN_ENTRY_FACT (u_pacer.row_lead_reg == late_lead);
      end
      if (u_pacer.derive_reg || u_pacer.cap_derive_reg) `GSN_ENTRY_FACT (!late_known);
      if (u_pacer.sched_valid_reg && sched_step_reg && out_col_reg == {COL_W{1'b0}}) `GSN_ENTRY_FACT (late_known);
      if (prev_end_valid_reg) `GSN_ENTRY_FACT (u_pacer.leave_reg == prev_end_reg);
      if (u_pacer.tvalid_reg && out_col_reg == {COL_W{1'b0}})
        `GSN_ENTRY_FACT (u_pacer.sched_valid_reg && !`GSN_FORMAL_EARLIER(cycle - 1'b1, own_lead));
      // No pair bound
      `GSN_ENTRY_FACT (!u_pacer.bound_fetch_reg && !u_pacer.bound_valid_reg && !u_pacer.room_valid_reg);
      if (out_col_reg != {COL_W{1'b0}}) `GSN_ENTRY_FACT (!u_pacer.room_head_valid_reg);
    end
  end

`ifndef GSN_FORMAL_ENTRY
  always @(*) begin
    if (started_reg && rst_n) begin
      // Words of the row in progress and of the held row
      if (out_col_reg != {COL_W{1'b0}}) `GSN_WORDS_FACT (stored_words >= row_rest);
      if (ready_floor) `GSN_WORDS_FACT (stored_words >= row_rest + IMG_WIDTH);
      `GSN_WORDS_FACT ({5'd0, u_pacer.skid_used_reg} >= skid_need);

      // The held entry's leads
      if (u_pacer.derive_reg) `GSN_WORDS_FACT (time_ahead > DERIVE_AHEAD + 1'b1 && time_ahead < WINDOW);
      if (u_pacer.cap_derive_reg) `GSN_WORDS_FACT (time_ahead > DERIVE_AHEAD && time_ahead < WINDOW);
      if (u_pacer.tvalid_reg && out_col_reg == {COL_W{1'b0}})
        `GSN_WORDS_FACT (u_pacer.late_clear);
    end
  end

`ifndef GSN_FORMAL_WORDS
  always @(*) begin
    if (started_reg && rst_n) begin
      // Leads of the held row against its deadline
      if (u_pacer.sched_valid_reg && out_col_reg == {COL_W{1'b0}} && u_pacer.late_clear)
        `GSN_LEAD_FACT (!`GSN_FORMAL_EARLIER(deadline - LEAD_OFFSET, u_pacer.row_lead_reg));
      if (out_col_reg != {COL_W{1'b0}}) `GSN_LEAD_FACT (u_pacer.head_lead2_reg == u_pacer.head_lead_reg + 2'd2);
    end
  end

`ifndef GSN_FORMAL_LEAD
  always @(*) begin
    if (started_reg && rst_n) begin
      // The held row while it waits
      if (u_pacer.tvalid_reg && out_col_reg == {COL_W{1'b0}})
        `GSN_WAIT_FACT (!`GSN_FORMAL_EARLIER(deadline, cycle + LAST_BEAT));
      if (waiting && u_pacer.sched_valid_reg)
        `GSN_WAIT_FACT (!`GSN_FORMAL_EARLIER(u_pacer.row_lead_reg + 1'b1, cycle) ||
            !`GSN_FORMAL_EARLIER(deadline, late_reach));
    end
  end

`ifndef GSN_FORMAL_WAIT
  always @(*) begin
    if (started_reg && rst_n) begin
      // The row in progress against its bound
      if (out_col_reg != {COL_W{1'b0}}) begin
        assert (row_bound_reg - cycle < REACH);
        assert (row_bound_reg - u_pacer.head_lead_reg < REACH);
        assert (!`GSN_FORMAL_EARLIER(row_bound_reg - line_left - 1'b1, u_pacer.head_lead_reg));
        if (u_pacer.tvalid_reg) assert (!`GSN_FORMAL_EARLIER(row_bound_reg, cycle + beats_left));
        else assert (!`GSN_FORMAL_EARLIER(u_pacer.head_lead_reg, cycle) || !`GSN_FORMAL_EARLIER(row_bound_reg, cycle + beats_left + 1'b1));
      end
    end
  end
`endif
`endif
`endif
`endif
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
      `GSN_PACER_FACT (held == {{(COUNT_W - ADDR_W - 1) {1'b0}}, u_pacer.count_reg});
      `GSN_PACER_FACT (held == {{(COUNT_W - ADDR_W - 1) {1'b0}}, u_pacer.stored_reg} +
          {{(COUNT_W - 1) {1'b0}}, u_pacer.write_reg} + skid_used);
      `GSN_PACER_FACT (skid_used == skid_count + {{(COUNT_W - 1) {1'b0}}, u_pacer.landing_reg});
      `GSN_PACER_FACT (skid_used <= (1 << SKID_W));
      `GSN_PACER_FACT (u_pacer.skid_wr_reg == u_pacer.skid_rd_reg + u_pacer.skid_count_reg[SKID_W-1:0]);
      `GSN_PACER_FACT (u_pacer.rd_addr_reg <= LAST_ADDR);
      `GSN_PACER_FACT (u_pacer.wr_addr_reg == write_wrap[ADDR_W-1:0]);
      `GSN_PACER_FACT (u_pacer.rd_ahead_reg == ((u_pacer.rd_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} :
          u_pacer.rd_addr_reg + 1'b1));
      `GSN_PACER_FACT (u_pacer.wr_ahead_reg == ((u_pacer.wr_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} :
          u_pacer.wr_addr_reg + 1'b1));
`ifndef GSN_FORMAL_DRAIN
      assert (watch_held_reg == (watch_offset < held));
      if (watch_held_reg && watch_in_skid)
        assert (u_pacer.skid_word_reg[watch_skid] == watch_word_reg);
      if (watch_held_reg && watch_landing)
        assert (u_pacer.buffer_word == watch_word_reg);
      if (watch_held_reg && watch_in_buffer && watch_pending)
        assert (u_pacer.write_word_reg == watch_word_reg);
      if (watch_held_reg && watch_in_buffer && !watch_pending)
        assert (u_pacer.u_buffer.g_array.mem[watch_addr] == watch_word_reg);
`endif

      if (u_pacer.tvalid_reg) `GSN_PACER_FACT (u_pacer.skid_count_reg != 0);
      `GSN_PACER_FACT (u_pacer.col_reg == out_col_reg);
      `GSN_PACER_FACT (u_pacer.take_reg + u_pacer.derive_reg + u_pacer.cap_derive_reg + u_pacer.sched_valid_reg <= 1);
      if (u_pacer.tvalid_reg && ahead_now) `GSN_PACER_FACT (u_pacer.sched_valid_reg);
      if (u_pacer.tvalid_reg) `GSN_PACER_FACT (u_pacer.out_row == out_row_reg);
      if (u_pacer.tvalid_reg) `GSN_PACER_FACT (u_pacer.out_tag == out_tag_reg);
      if (!ahead_now) `GSN_PACER_FACT (u_pacer.cur_row_reg == out_row_reg);
      if (!ahead_now) `GSN_PACER_FACT (u_pacer.cur_tag_reg == out_tag_reg);
      if (entry_loading) `GSN_PACER_FACT (u_pacer.sched_row_reg == ahead_row);
      if (entry_loading) `GSN_PACER_FACT (u_pacer.sched_tag_reg == ahead_tag);
      if (u_pacer.take_reg) `GSN_PACER_FACT (queue_row_reg == ahead_row);
      if (u_pacer.take_reg) `GSN_PACER_FACT (queue_tag_reg == ahead_tag);
      `GSN_PACER_FACT (target_pop == queue_pop);
      `GSN_PACER_FACT (next_row_reg == pop_row);
      `GSN_PACER_FACT (next_tag_reg == pop_tag);
      `GSN_PACER_FACT (out_row_reg <= LAST_ROW);
      `GSN_PACER_FACT (out_col_reg <= LAST_COL);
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
