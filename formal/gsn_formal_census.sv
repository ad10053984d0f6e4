// Proof harness for the census ring and the reads that the census makes of it
`include "gsn_defs.vh"

module gsn_formal_census #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,
    input pipe_en,

    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,

    input                    pixel_valid,
    input [`GSN_LUMA_W-1:0]  pixel_luma_l,
    input [`GSN_LUMA_W-1:0]  pixel_luma_r,
    input                    pixel_clamp_l,
    input                    row_request,
    input                    pair_request,

    input [3:0] watch_bank,
    input [$clog2(IMG_WIDTH)-1:0] watch_col
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam LUMA_W = `GSN_LUMA_W;
  localparam SEQ_W = 6;
  localparam ADDR_W = $clog2(IMG_WIDTH);
  localparam WIN_ROWS = 8;
  localparam DATA_W = 2 * LUMA_W + 1;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W-1:0] LAST_PAIR = (IMG_HEIGHT + 1) / 2 - 1;
  localparam [SEQ_W-1:0] FRAME_ROWS = IMG_HEIGHT;

  // Rectifier rows
  // A row starts once the previous one has fully arrived and the ring had a
  // free row in the cycle before, as the sequencer starts them. Its pixels
  // come in column order, at most one every enabled cycle.
  wire row_free;
  wire census_idle;
  reg row_free_reg;
  reg row_active_reg;
  reg pushed_reg;
  reg [COL_W-1:0] col_reg;
  reg [ROW_W-1:0] rect_row_reg;
  reg [1:0] rect_frame_reg;
  reg [5:0] started_seq_reg;
  reg [1:0] pushed_few_reg;
  reg [4:0] rows_seen_reg;

  wire row_go = row_request && !row_active_reg && row_free_reg && pipe_en;
  wire s_rect_valid = pixel_valid && row_active_reg;
  wire push = pipe_en && s_rect_valid;

  always @(posedge clk) begin
    row_free_reg <= row_free;
    if (!rst_n) begin
      row_active_reg <= 1'b0;
      pushed_reg <= 1'b0;
      col_reg <= {COL_W{1'b0}};
      rect_row_reg <= {ROW_W{1'b0}};
      rect_frame_reg <= 2'd0;
      started_seq_reg <= 6'd0;
      pushed_few_reg <= 2'd0;
      rows_seen_reg <= 5'd0;
    end else begin
      if (push && col_reg == {COL_W{1'b0}} && rows_seen_reg != 5'd17) rows_seen_reg <= rows_seen_reg + 1'b1;
      if (row_go) started_seq_reg <= started_seq_reg + 1'b1;
      if (push && pushed_few_reg != 2'd3) pushed_few_reg <= pushed_few_reg + 1'b1;
      if (pipe_en) pushed_reg <= push;
      if (row_go) row_active_reg <= 1'b1;
      else if (push && col_reg == LAST_COL) row_active_reg <= 1'b0;
      if (push) col_reg <= (col_reg == LAST_COL) ? {COL_W{1'b0}} : col_reg + 1'b1;
      if (row_go) begin
        rect_row_reg <= (rect_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : rect_row_reg + 1'b1;
        if (rect_row_reg == LAST_ROW) rect_frame_reg <= rect_frame_reg + 1'b1;
      end
    end
  end

  // Pairs
  // Pair p starts when the census is idle and row min(2p + 4, H - 1) of its
  // frame has started.
  reg [ROW_W-1:0] pair_reg;
  reg [1:0] pair_frame_reg;
  reg [SEQ_W-1:0] pair_base_reg;

  wire [ROW_W:0] pair_ahead = {pair_reg, 1'b0} + 3'd4;
  wire [ROW_W-1:0] pair_need = (pair_ahead > {1'b0, LAST_ROW}) ? LAST_ROW : pair_ahead[ROW_W-1:0];
  wire rows_ok = (rect_frame_reg != pair_frame_reg) || (rect_row_reg > pair_need);
  wire pair_go = pair_request && census_idle && pipe_en && rows_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_reg <= {ROW_W{1'b0}};
      pair_frame_reg <= 2'd0;
      pair_base_reg <= {SEQ_W{1'b0}};
    end else if (pair_go) begin
      pair_reg <= (pair_reg == LAST_PAIR) ? {ROW_W{1'b0}} : pair_reg + 1'b1;
      if (pair_reg == LAST_PAIR) begin
        pair_frame_reg <= pair_frame_reg + 1'b1;
        pair_base_reg <= pair_base_reg + FRAME_ROWS;
      end
    end
  end

  wire m_strobe, m_slot_b, m_valid, m_tag, m_first, m_last, m_last_row, m_clamp, m_right_valid;
  wire [ROW_W-1:0] m_row;
  wire [COL_W-1:0] m_col;
  wire [`GSN_LUMA8_W-1:0] m_luma8;
  wire [`GSN_SIG_W-1:0] m_left_sig;
  wire [`GSN_SIG_W-1:0] m_right_sig;
  wire [`GSN_EDGE_W-1:0] m_edge;

  gsn_census #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_census (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (pipe_en),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .s_rect_valid  (s_rect_valid),
      .s_rect_luma_l (pixel_luma_l),
      .s_rect_luma_r (pixel_luma_r),
      .s_rect_clamp_l(pixel_clamp_l),
      .s_rect_row    (rect_row_reg),
      .s_rect_col    (col_reg),
      .s_rect_tag    (rect_frame_reg[0]),
      .row_free      (row_free),
      .idle          (census_idle),
      .pair_start    (pair_go),
      .pair_index    (pair_reg),
      .pair_tag      (pair_frame_reg[0]),
      .m_strobe      (m_strobe),
      .m_slot_b      (m_slot_b),
      .m_valid       (m_valid),
      .m_row         (m_row),
      .m_col         (m_col),
      .m_tag         (m_tag),
      .m_first       (m_first),
      .m_last        (m_last),
      .m_last_row    (m_last_row),
      .m_luma8       (m_luma8),
      .m_clamp       (m_clamp),
      .m_left_sig    (m_left_sig),
      .m_right_sig   (m_right_sig),
      .m_right_valid (m_right_valid),
      .m_edge        (m_edge)
  );

  // Rows of the running pairs
  // Rows are numbered from reset modulo 64, H to a frame. Window row w of
  // pair p is row 2p + w - 3 of its frame, clamped to the frame. The current
  // pair reads on the left, and a right read serves the previous pair while
  // that one still needs columns of its rows.
  reg [ROW_W-1:0] issued_pair_reg;
  reg [SEQ_W-1:0] issued_base_reg;
  reg [ROW_W-1:0] setup_pair_reg;
  reg [SEQ_W-1:0] setup_base_reg;
  reg [ROW_W-1:0] run_pair_reg;
  reg [SEQ_W-1:0] run_base_reg;
  reg [ROW_W-1:0] prev_pair_reg;
  reg [SEQ_W-1:0] prev_base_reg;
  reg taken_reg;
  reg taken_twice_reg;
  reg issued_any_reg;

  always @(posedge clk) begin
    if (pair_go) begin
      issued_pair_reg <= pair_reg;
      issued_base_reg <= pair_base_reg;
    end
    if (pipe_en && u_census.setup_state_reg == 2'd0 && u_census.start_pending_reg) begin
      setup_pair_reg <= issued_pair_reg;
      setup_base_reg <= issued_base_reg;
    end
    if (!rst_n) begin
      taken_reg <= 1'b0;
      taken_twice_reg <= 1'b0;
      issued_any_reg <= 1'b0;
    end else begin
      if (u_census.take) taken_reg <= 1'b1;
      if (u_census.take && taken_reg) taken_twice_reg <= 1'b1;
      if (pair_go) issued_any_reg <= 1'b1;
    end
    if (u_census.take) begin
      run_pair_reg <= setup_pair_reg;
      run_base_reg <= setup_base_reg;
      prev_pair_reg <= run_pair_reg;
      prev_base_reg <= run_base_reg;
    end
  end

  function [SEQ_W-1:0] window_seq;
    input [ROW_W-1:0] pair;
    input [SEQ_W-1:0] base;
    input integer win;
    reg [ROW_W+1:0] raw;
    reg [ROW_W+1:0] back;
    begin
      raw = {1'b0, pair, 1'b0} + win;
      back = raw - 2'd3;
      window_seq = base + ((raw < 3) ? 6'd0 : ((back > LAST_ROW) ? LAST_ROW[SEQ_W-1:0] : back[SEQ_W-1:0]));
    end
  endfunction

  wire read_prev = u_census.u_ring.read_right && u_census.right_prev_reg;
  wire [SEQ_W-1:0] intended_seq[0:WIN_ROWS-1];
  wire [SEQ_W-1:0] setup_seq[0:WIN_ROWS-1];
  wire [SEQ_W-1:0] run_seq[0:WIN_ROWS-1];
  wire [SEQ_W-1:0] prev_seq[0:WIN_ROWS-1];

  genvar win;
  generate
    for (win = 0; win < WIN_ROWS; win = win + 1) begin : g_intended
      wire [ROW_W+1:0] raw = {1'b0, setup_pair_reg, 1'b0} + win;
      wire [ROW_W+1:0] back = raw - 2'd3;
      wire [ROW_W+1:0] row = (raw < 3) ? 0 : ((back > LAST_ROW) ? LAST_ROW : back);
      assign setup_seq[win] = window_seq(setup_pair_reg, setup_base_reg, win);
      assign run_seq[win] = window_seq(run_pair_reg, run_base_reg, win);
      assign prev_seq[win] = window_seq(prev_pair_reg, prev_base_reg, win);
      assign intended_seq[win] = read_prev ? prev_seq[win] : run_seq[win];
    end
  endgenerate

  // Watched ring location
  // The newest pixel that the rectifier gave for bank watch_bank at column
  // watch_col, by its row number.
  reg [SEQ_W-1:0] seq_reg;
  reg watch_valid_reg;
  reg [SEQ_W-1:0] watch_seq_reg;
  reg [DATA_W-1:0] watch_data_reg;

  wire [SEQ_W-1:0] pixel_seq = (col_reg == {COL_W{1'b0}}) ? seq_reg + 1'b1 : seq_reg;
  wire watch_push = push && col_reg[ADDR_W-1:0] == watch_col && pixel_seq[3:0] == watch_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg <= {SEQ_W{1'b1}};
      watch_valid_reg <= 1'b0;
    end else if (push) begin
      seq_reg <= pixel_seq;
      if (watch_push) watch_valid_reg <= 1'b1;
    end
    if (watch_push) begin
      watch_seq_reg <= pixel_seq;
      watch_data_reg <= {pixel_luma_r, pixel_clamp_l, pixel_luma_l};
    end
  end

  // Reads of the ring and what they capture
  wire read_left = u_census.u_ring.read_left;
  wire read_right = u_census.u_ring.read_right;
  wire [ADDR_W-1:0] read_addr = u_census.u_ring.read_addr;
  wire [WIN_ROWS*4-1:0] read_slots = u_census.u_ring.read_slots;
  wire reading = pipe_en && (read_left || read_right);

  reg [WIN_ROWS-1:0] watch_hit;
  integer row;
  always @(*) begin
    for (row = 0; row < WIN_ROWS; row = row + 1)
      watch_hit[row] = reading && read_addr == watch_col && read_slots[row*4+:4] == watch_bank;
  end

  reg expect_left_reg;
  reg expect_right_reg;
  reg [DATA_W-1:0] expect_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_left_reg <= 1'b0;
      expect_right_reg <= 1'b0;
    end else if (pipe_en) begin
      expect_left_reg <= read_left && (watch_hit != {WIN_ROWS{1'b0}});
      expect_right_reg <= read_right && (watch_hit != {WIN_ROWS{1'b0}});
    end
    if (reading && watch_hit != {WIN_ROWS{1'b0}}) expect_data_reg <= watch_data_reg;
  end

  // Environment
  reg started_reg = 1'b0;
  reg [3:0] watch_bank_reg;
  reg [ADDR_W-1:0] watch_col_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watch_bank_reg <= watch_bank;
    watch_col_reg <= watch_col;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (started_reg) assume (watch_bank == watch_bank_reg && watch_col == watch_col_reg);
    assume (watch_col <= LAST_COL[ADDR_W-1:0]);
  end

  // Properties
  wire capture = pipe_en && ((expect_left_reg && u_census.u_ring.left_read_reg) ||
      (expect_right_reg && u_census.u_ring.right_read_reg));

  always @(*) begin
    if (started_reg && rst_n) begin
      for (row = 0; row < WIN_ROWS; row = row + 1) begin
        if (reading) assert (read_slots[row*4+:4] == intended_seq[row][3:0]);
        if (watch_hit[row]) assert (watch_valid_reg && watch_seq_reg == intended_seq[row]);
      end
      if (capture) assert (u_census.u_ring.bank_data[watch_bank] == expect_data_reg);
    end
  end

  // Reachability
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (capture);
    end
  end

  // Invariants for the induction
  // L0 to L2 are the last three pixels given, newest first.

  function [SEQ_W+COL_W-1:0] previous_pixel;
    input [SEQ_W+COL_W-1:0] pixel;
    begin
      if (pixel[COL_W-1:0] == {COL_W{1'b0}}) previous_pixel = {pixel[SEQ_W+COL_W-1:COL_W] - 1'b1, LAST_COL};
      else previous_pixel = pixel - 1'b1;
    end
  endfunction

  wire [SEQ_W+COL_W-1:0] next_pixel = {(col_reg == {COL_W{1'b0}}) ? seq_reg + 1'b1 : seq_reg, col_reg};
  wire [SEQ_W+COL_W-1:0] last0 = previous_pixel(next_pixel);
  wire [SEQ_W+COL_W-1:0] last1 = previous_pixel(last0);
  wire [SEQ_W+COL_W-1:0] last2 = previous_pixel(last1);
  wire [SEQ_W+COL_W-1:0] reset_written = {{SEQ_W{1'b1}}, {COL_W{1'b0}}};
  wire [SEQ_W+COL_W-1:0] head = {u_census.u_ring.head_seq_reg, {(COL_W - ADDR_W) {1'b0}}, u_census.u_ring.head_col_reg};
  wire [SEQ_W+COL_W-1:0] written = {u_census.u_ring.written_seq, {(COL_W - ADDR_W) {1'b0}}, u_census.u_ring.written_col};
  wire pending = u_census.u_ring.pending_reg;
  wire [SEQ_W+COL_W-1:0] watch_pixel = {watch_seq_reg, {(COL_W - ADDR_W) {1'b0}}, watch_col};
  wire last_done = (col_reg == {COL_W{1'b0}}) || (watch_col < col_reg[ADDR_W-1:0]);
  wire [SEQ_W-1:0] watch_age = seq_reg - watch_seq_reg;
  wire watch_in_head = watch_valid_reg && pending && head == watch_pixel;
  wire [SEQ_W-1:0] newest_started = started_seq_reg - 1'b1;
  wire [1:0] frames_ahead = rect_frame_reg - pair_frame_reg;

  generate
    for (win = 0; win < WIN_ROWS; win = win + 1) begin : g_window
      always @(*) begin
        if (started_reg && rst_n && u_census.setup_state_reg > 2'd1)
          assert (u_census.g_row[win].raw_reg == g_intended[win].back);
        if (started_reg && rst_n && u_census.setup_state_reg > 2'd2)
          assert (u_census.g_row[win].row_reg == g_intended[win].row);
      end
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < 16; bank = bank + 1) begin : g_bank
      always @(*) begin
        if (started_reg && rst_n && watch_bank == bank && watch_valid_reg && !watch_in_head)
          assert (u_census.u_ring.g_bank[bank].u_ram.g_array.mem[watch_col] == watch_data_reg);
        if (started_reg && rst_n && watch_bank == bank && (expect_left_reg || expect_right_reg))
          assert (u_census.u_ring.g_bank[bank].u_ram.g_array.rd_data_reg == expect_data_reg);
        if (started_reg && rst_n && u_census.u_ring.g_bank[bank].u_ram.wr_en && u_census.u_ring.g_bank[bank].u_ram.rd_en)
          assert (u_census.u_ring.g_bank[bank].u_ram.wr_addr != u_census.u_ring.g_bank[bank].u_ram.rd_addr);
      end
    end
  endgenerate

  always @(*) begin
    if (started_reg && rst_n) begin
      // Rectifier side
      assert (u_census.u_ring.received_seq == seq_reg);
      assert (col_reg <= LAST_COL);
      if (!row_active_reg) assert (col_reg == {COL_W{1'b0}});
      assert (started_seq_reg == seq_reg + 1'b1 + (row_active_reg && col_reg == {COL_W{1'b0}}));
      assert (rect_row_reg <= LAST_ROW);
      assert (pushed_few_reg != 2'd0 || (seq_reg == {SEQ_W{1'b1}} && col_reg == {COL_W{1'b0}}));

      // Pending write and written position
      assert (pending == pushed_reg);
      if (pending) assert (pushed_few_reg != 2'd0 && head == last0);
      if (!pending) assert (written == ((pushed_few_reg >= 2'd1) ? last0 : reset_written));
      if (pending) assert (written == ((pushed_few_reg >= 2'd2) ? last1 : reset_written));
      if (watch_in_head) assert (u_census.u_ring.head_data_reg == watch_data_reg);

      // Watched location
      if (watch_valid_reg) assert (watch_seq_reg[3:0] == watch_bank);
      if (watch_valid_reg)
        assert ((watch_age < 6'd16 && (watch_age != 6'd0 || last_done)) || (watch_age == 6'd16 && !last_done));
      assert (rows_seen_reg <= 5'd17);
      if (rows_seen_reg <= 5'd16) assert (seq_reg == rows_seen_reg - 1'b1);
      if (rows_seen_reg == 5'd0) assert (pushed_few_reg == 2'd0);
      if (rows_seen_reg >= 5'd2 || (rows_seen_reg == 5'd1 && (col_reg == {COL_W{1'b0}} || col_reg >= 3)))
        assert (pushed_few_reg == 2'd3);
      if (pushed_few_reg != 2'd0 && pushed_few_reg != 2'd3)
        assert (rows_seen_reg == 5'd1 && col_reg == {{(COL_W - 2) {1'b0}}, pushed_few_reg});
      if (!watch_valid_reg)
        assert (rows_seen_reg == 5'd0 || (rows_seen_reg <= 5'd16 && (seq_reg < {2'b00, watch_bank} ||
            (seq_reg == {2'b00, watch_bank} && !last_done))));

      if (expect_left_reg) assert (u_census.u_ring.left_read_reg);
      if (expect_right_reg) assert (u_census.u_ring.right_read_reg);
      if (expect_left_reg || expect_right_reg) assert (u_census.phase_reg == 2'd1 || u_census.phase_reg == 2'd2);
      if (expect_left_reg) assert (u_census.phase_reg == 2'd1);
      if (expect_right_reg) assert (u_census.phase_reg == 2'd2);

    end
  end

  // Two pairs in flight
  // The census runs the current pair and, for its last steps, the previous
  // one, while the next pair waits in set-up. All of them belong to one frame
  // except a set-up pair of the next frame, which is taken only once both
  // have ended. frame_base_reg is then already the new frame's base.
  function [ROW_W+SEQ_W-1:0] next_pair;
    input [ROW_W-1:0] pair;
    input [SEQ_W-1:0] base;
    begin
      if (pair == LAST_PAIR) next_pair = {{ROW_W{1'b0}}, base + FRAME_ROWS};
      else next_pair = {pair + 1'b1, base};
    end
  endfunction

  wire cur_active = u_census.cur_active_reg;
  wire prev_active = u_census.prev_active_reg;
  wire [ROW_W+SEQ_W-1:0] after_run = next_pair(run_pair_reg, run_base_reg);
  wire [ROW_W+SEQ_W-1:0] after_issued = next_pair(issued_pair_reg, issued_base_reg);
  wire [ROW_W+SEQ_W-1:0] first_pair = {(ROW_W + SEQ_W) {1'b0}};
  wire [SEQ_W-1:0] idle_base = (run_pair_reg == LAST_PAIR) ? run_base_reg + FRAME_ROWS : run_base_reg;
  wire setup_busy = u_census.setup_state_reg != 2'd0;
  localparam [COL_W-1:0] STEP_LAST = IMG_WIDTH + `GSN_SKEW + 4 - 1;
  wire [ROW_W+SEQ_W-1:0] next_run = taken_reg ? after_run : first_pair;
  wire [SEQ_W-1:0] after_run_low = window_seq(after_run[ROW_W+SEQ_W-1:SEQ_W], after_run[SEQ_W-1:0], 0);
  wire [SEQ_W-1:0] next_low = window_seq(next_run[ROW_W+SEQ_W-1:SEQ_W], next_run[SEQ_W-1:0], 0);
  wire [SEQ_W-1:0] oldest_low = prev_active ? prev_seq[0] : (cur_active ? run_seq[0] : next_low);
  // The last right read of a pair may come in the cycle after its last step
  wire run_kept = cur_active || (taken_reg && u_census.right_read_reg && u_census.phase_reg == 2'd1 &&
      !u_census.right_prev_reg);

  function row_complete;
    input [SEQ_W-1:0] seq;
    reg [SEQ_W-1:0] lag;
    begin
      lag = u_census.u_ring.written_seq - seq;
      row_complete = (lag != {SEQ_W{1'b0}} && !lag[SEQ_W-1]) ||
          (lag == {SEQ_W{1'b0}} && u_census.u_ring.written_col == LAST_COL[ADDR_W-1:0]);
    end
  endfunction

  generate
    for (win = 0; win < WIN_ROWS; win = win + 1) begin : g_flight
      always @(*) begin
        if (started_reg && rst_n) begin
          if (taken_reg) assert (u_census.cur_slot_reg[win*4+:4] == run_seq[win][3:0]);
          if (taken_twice_reg) assert (u_census.prev_slot_reg[win*4+:4] == prev_seq[win][3:0]);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started_reg && rst_n) begin
      if (prev_active) assert (cur_active);
      if (cur_active) assert (taken_reg);
      if (prev_active) assert (taken_twice_reg);
      if (taken_twice_reg) assert (taken_reg);
      if (taken_reg && !taken_twice_reg) assert ({run_pair_reg, run_base_reg} == first_pair);
      if (prev_active) assert ({run_pair_reg, run_base_reg} == next_pair(prev_pair_reg, prev_base_reg));
      if (prev_active) assert (run_base_reg == prev_base_reg);
      if (cur_active) assert (u_census.frame_base_reg == run_base_reg);
      if (!cur_active && taken_reg) assert (u_census.frame_base_reg == idle_base);
      if (!taken_reg) assert (u_census.frame_base_reg == {SEQ_W{1'b0}});
      if (cur_active) assert (u_census.cur_tag_reg == run_base_reg[3]);
      if (prev_active) assert (u_census.prev_tag_reg == prev_base_reg[3]);
      if (setup_busy) assert (u_census.setup_tag_reg == setup_base_reg[3]);
      if (setup_busy) assert (u_census.setup_pair_reg == setup_pair_reg);
      if (setup_busy && taken_reg) assert ({setup_pair_reg, setup_base_reg} == after_run);
      if (setup_busy && !taken_reg) assert ({setup_pair_reg, setup_base_reg} == first_pair);
      if (setup_busy) assert (issued_any_reg && {issued_pair_reg, issued_base_reg} == {setup_pair_reg, setup_base_reg});
      if (setup_busy) assert (!u_census.start_pending_reg);
      if (u_census.setup_state_reg > 2'd1) assert (u_census.setup_last_pair_reg == (setup_pair_reg == LAST_PAIR));
      if (u_census.start_pending_reg) assert (issued_any_reg);
      if (u_census.start_pending_reg) assert (u_census.start_index_reg == issued_pair_reg);
      if (u_census.start_pending_reg) assert (u_census.start_tag_reg == issued_base_reg[3]);
      if (u_census.start_pending_reg && taken_reg) assert ({issued_pair_reg, issued_base_reg} == after_run);
      if (u_census.start_pending_reg && !taken_reg) assert ({issued_pair_reg, issued_base_reg} == first_pair);
      if (issued_any_reg) assert ({pair_reg, pair_base_reg} == after_issued);
      if (!issued_any_reg) assert ({pair_reg, pair_base_reg} == first_pair && !taken_reg);
      if (!issued_any_reg) assert (!setup_busy && !u_census.start_pending_reg);
      if (issued_any_reg && !setup_busy && !u_census.start_pending_reg) assert (taken_reg && {run_pair_reg, run_base_reg} == {issued_pair_reg, issued_base_reg});
      assert (pair_reg <= LAST_PAIR);
      if (issued_any_reg) assert (issued_pair_reg <= LAST_PAIR && issued_base_reg[2:0] == 3'd0);
      if (taken_reg) assert (run_pair_reg <= LAST_PAIR && run_base_reg[2:0] == 3'd0);
      if (taken_twice_reg) assert (prev_pair_reg <= LAST_PAIR && prev_base_reg[2:0] == 3'd0);
      if (cur_active) assert (u_census.cur_last_pair_reg == (run_pair_reg == LAST_PAIR));
      if (prev_active) assert (u_census.prev_last_pair_reg == (prev_pair_reg == LAST_PAIR));
      if (cur_active && run_pair_reg == LAST_PAIR) assert (u_census.cur_low_next_reg == run_base_reg + FRAME_ROWS);
      if (prev_active && prev_pair_reg == LAST_PAIR) assert (u_census.prev_low_next_reg == prev_base_reg + FRAME_ROWS);
      assert (pair_base_reg[4:3] == pair_frame_reg);
      assert (pair_base_reg[2:0] == 3'd0);
      // Ring rows of the pairs
      // A pair is taken only once its newest row is complete, so every row
      // of a running pair is in the ring, and low_reg, the first row of the
      // oldest pair, keeps a later row from replacing one of them.
      assert (u_census.low_reg == oldest_low);
      if (taken_reg) assert (u_census.cur_low_next_reg == after_run_low);
      if (taken_reg) assert (u_census.cur_top_seq_reg == run_seq[7]);
      if (prev_active) assert (u_census.prev_low_next_reg == run_seq[0]);
      assert (newest_started + 1'b1 - u_census.low_reg <= 6'd15);
      if (taken_reg) assert (row_complete(run_seq[7]));
      if (prev_active) assert (row_complete(prev_seq[7]));
      if (run_kept) assert (newest_started - run_seq[0] < 6'd15);
      if (prev_active) assert (newest_started - prev_seq[0] < 6'd15);
      if (cur_active) assert (u_census.cur_step_reg <= STEP_LAST);
      if (prev_active) assert (u_census.prev_step_reg <= STEP_LAST && u_census.prev_step_reg >= u_census.cur_step_reg + IMG_WIDTH);
      assert (frames_ahead <= 2'd2);
      assert (started_seq_reg - rect_row_reg[SEQ_W-1:0] == pair_base_reg + frames_ahead * FRAME_ROWS);

      // Early rows, before row numbers wrap
      if (rows_seen_reg <= 5'd16) begin
        assert (pair_base_reg <= started_seq_reg);
        assert (u_census.low_reg <= started_seq_reg);
        if (taken_reg) assert (run_seq[7] <= newest_started && run_base_reg <= pair_base_reg);
        if (watch_valid_reg) assert (watch_seq_reg <= seq_reg && rows_seen_reg != 5'd0);
      end

      if (u_census.right_read_reg && u_census.phase_reg == 2'd1) begin
        if (u_census.right_prev_reg) assert (prev_active);
        else assert (taken_reg);
      end
    end
  end

endmodule
