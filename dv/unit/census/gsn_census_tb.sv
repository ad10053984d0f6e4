// Census and cost on random rectified frames, logged for the golden model
`include "gsn_defs.vh"

module gsn_census_tb #(
    parameter int IMG_WIDTH  = 32,
    parameter int IMG_HEIGHT = 12,
    parameter int NUM_DISP   = 16,
    parameter int MAX_FRAMES = 8
);

  localparam int PIXELS = IMG_WIDTH * IMG_HEIGHT;
  localparam int PAIRS = (IMG_HEIGHT + 1) / 2;
  localparam longint CYCLE_LIMIT = 400 * PIXELS * MAX_FRAMES + 100000;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    pipe_en;
  logic [  `GSN_CFG_W-1:0] cfg_bank              [2];

  logic                    s_rect_valid = 1'b0;
  logic [ `GSN_LUMA_W-1:0] s_rect_luma_l = '0;
  logic [ `GSN_LUMA_W-1:0] s_rect_luma_r = '0;
  logic                    s_rect_clamp_l = 1'b0;
  logic [  `GSN_ROW_W-1:0] s_rect_row = '0;
  logic [  `GSN_COL_W-1:0] s_rect_col = '0;
  logic                    s_rect_tag = 1'b0;
  logic                    row_free;
  logic                    idle;
  logic                    pair_start = 1'b0;
  logic [  `GSN_ROW_W-1:0] pair_index = '0;
  logic                    pair_tag = 1'b0;

  logic                    census_strobe;
  logic                    census_slot_b;
  logic                    census_valid;
  logic [  `GSN_ROW_W-1:0] census_row;
  logic [  `GSN_COL_W-1:0] census_col;
  logic                    census_tag;
  logic                    census_first;
  logic                    census_last;
  logic                    census_last_row;
  logic [`GSN_LUMA8_W-1:0] census_luma8;
  logic                    census_clamp;
  logic [  `GSN_SIG_W-1:0] census_left_sig;
  logic [  `GSN_SIG_W-1:0] census_right_sig;
  logic                    census_right_valid;
  logic [ `GSN_EDGE_W-1:0] census_edge;

  always #5 clk = ~clk;

  // Units under test
  gsn_census #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_census (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (pipe_en),
      .cfg_bank0     (cfg_bank[0]),
      .cfg_bank1     (cfg_bank[1]),
      .s_rect_valid  (s_rect_valid),
      .s_rect_luma_l (s_rect_luma_l),
      .s_rect_luma_r (s_rect_luma_r),
      .s_rect_clamp_l(s_rect_clamp_l),
      .s_rect_row    (s_rect_row),
      .s_rect_col    (s_rect_col),
      .s_rect_tag    (s_rect_tag),
      .row_free      (row_free),
      .idle          (idle),
      .pair_start    (pair_start),
      .pair_index    (pair_index),
      .pair_tag      (pair_tag),
      .m_strobe      (census_strobe),
      .m_slot_b      (census_slot_b),
      .m_valid       (census_valid),
      .m_row         (census_row),
      .m_col         (census_col),
      .m_tag         (census_tag),
      .m_first       (census_first),
      .m_last        (census_last),
      .m_last_row    (census_last_row),
      .m_luma8       (census_luma8),
      .m_clamp       (census_clamp),
      .m_left_sig    (census_left_sig),
      .m_right_sig   (census_right_sig),
      .m_right_valid (census_right_valid),
      .m_edge        (census_edge)
  );

  gsn_cost_harness #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP),
      .MAX_FRAMES(MAX_FRAMES)
  ) bench (
      .clk            (clk),
      .rst_n          (rst_n),
      .pipe_en        (pipe_en),
      .cfg_bank0      (cfg_bank[0]),
      .cfg_bank1      (cfg_bank[1]),
      .s_strobe       (census_strobe),
      .s_slot_b       (census_slot_b),
      .s_valid        (census_valid),
      .s_row          (census_row),
      .s_col          (census_col),
      .s_tag          (census_tag),
      .s_first        (census_first),
      .s_last         (census_last),
      .s_last_row     (census_last_row),
      .s_luma8        (census_luma8),
      .s_clamp        (census_clamp),
      .s_left_sig     (census_left_sig),
      .s_right_sig    (census_right_sig),
      .s_right_valid  (census_right_valid),
      .s_edge         (census_edge),
      .frame_accept   (1'b0),
      .accept_tag     (1'b0),
      .frame_cancel   (1'b0),
      .cancel_tag     (1'b0),
      .prev_req_ready (1'b0),
      .prev_beat_valid(1'b0),
      .prev_beat_data (128'd0),
      .prev_beat_index(2'd0),
      .prev_req_valid (),
      .prev_req_addr  ()
  );

  // Stimulus
  // A pixel word holds the right luma in bits 24:13, the left clamp flag in
  // bit 12 and the left luma in bits 11:0.
  logic   [          24:0] pixel_mem        [MAX_FRAMES*PIXELS];
  logic   [`GSN_CFG_W-1:0] cfg_mem          [       MAX_FRAMES];
  int                      frames;
  int                      rows_started     [       MAX_FRAMES];
  int                      census_count     [       MAX_FRAMES];
  int                      ring_waits = 0;
  int                      column_waits = 0;
  longint                  enabled_cycles = 0;
  longint                  row_done_at      [MAX_FRAMES][IMG_HEIGHT];
  longint                  pair_start_at    [MAX_FRAMES][PAIRS];
  int                      freeze_percent;
  string                   pixels_path;
  string                   cfg_path;
  string                   log_path;

  initial begin
    if (!$value$plusargs("pixels=%s", pixels_path)) $fatal(1, "no +pixels file");
    if (!$value$plusargs("cfg=%s", cfg_path)) $fatal(1, "no +cfg file");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "no +log file");
    if (!$value$plusargs("frames=%d", frames)) $fatal(1, "no +frames count");
    if (!$value$plusargs("freeze=%d", freeze_percent)) freeze_percent = 12;
    bench.freeze_percent = freeze_percent;
    if (frames < 1 || frames > MAX_FRAMES) $fatal(1, "frame count %0d out of range", frames);
    $readmemh(pixels_path, pixel_mem);
    $readmemh(cfg_path, cfg_mem);
    bench.log_file = $fopen(log_path, "w");
    if (bench.log_file == 0) $fatal(1, "cannot open %s", log_path);
    foreach (rows_started[i]) rows_started[i] = 0;
    foreach (census_count[i]) census_count[i] = 0;
    foreach (row_done_at[i, j]) row_done_at[i][j] = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (pair_start_at[i, j]) pair_start_at[i][j] = 64'h7FFF_FFFF_FFFF_FFFF;
    cfg_bank[0] = cfg_mem[0];
    cfg_bank[1] = cfg_mem[0];
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Frame pacing
  // The largest gap before a rectified row and the largest hold before a pair
  // start, per frame. Fast rows with held pairs fill the ring, and slow rows
  // with eager pairs make the census wait for its newest row.
  int row_gap[MAX_FRAMES] = '{0, 2, 6 * IMG_WIDTH, 0, IMG_WIDTH, 8 * IMG_WIDTH, 0, 2};
  int pair_hold[MAX_FRAMES] = '{3, 24 * IMG_WIDTH, 0, 24 * IMG_WIDTH, 3, 0, 16 * IMG_WIDTH, 3};

  // Rectifier model
  // The starter takes a row once the census has a free ring row and hands it
  // to the emitter, and may take the next one as soon as the emitter has
  // begun the last, before its first pixel has reached the census. Rows leave
  // at up to one pixel every enabled cycle, with a random pause after about
  // one pixel in five, and run on into the next frame.
  int started_frame[$];
  int started_row[$];

  initial begin
    wait (rst_n);
    for (int frame = 0; frame < frames; frame++) begin
      for (int row = 0; row < IMG_HEIGHT; row++) begin
        repeat ($urandom_range(row_gap[frame], 0)) bench.enabled_edge();
        bench.enabled_edge();
        if (!row_free) ring_waits++;
        while (!row_free) bench.enabled_edge();
        rows_started[frame] = row + 1;
        started_frame.push_back(frame);
        started_row.push_back(row);
        while (started_row.size() != 0) bench.enabled_edge();
      end
    end
  end

  initial begin
    logic [24:0] word;
    int frame;
    int row;
    wait (rst_n);
    forever begin
      while (started_row.size() == 0) bench.enabled_edge();
      frame = started_frame.pop_front();
      row   = started_row.pop_front();
      repeat ($urandom_range(24, 1)) bench.enabled_edge();
      // Pixels are driven at the falling edge, where pipe_en already shows
      // whether the next rising edge takes them.
      for (int col = 0; col < IMG_WIDTH; col++) begin
        word = pixel_mem[(frame*IMG_HEIGHT+row)*IMG_WIDTH+col];
        do begin
          @(negedge clk);
          s_rect_valid = 1'b0;
          if ($urandom_range(4, 0) == 0) repeat ($urandom_range(2, 1)) @(negedge clk);
        end while (!pipe_en);
        s_rect_valid   = 1'b1;
        s_rect_luma_l  = word[11:0];
        s_rect_clamp_l = word[12];
        s_rect_luma_r  = word[24:13];
        s_rect_row     = 12'(row);
        s_rect_col     = 12'(col);
        s_rect_tag     = 1'(frame % 2);
      end
      @(negedge clk);
      s_rect_valid = 1'b0;
      row_done_at[frame][row] = enabled_cycles;
    end
  end

  // Pair sequencer
  // A frame's bank is loaded before its first pair, once the frame that last
  // used the bank has left the cost unit. A start goes out in any cycle,
  // frozen or not, once the newest row the pair needs has started and the
  // census is idle, after a random hold like the one of the output pacer.
  initial begin
    int need;
    wait (rst_n);
    for (int frame = 0; frame < frames; frame++) begin
      wait (bench.frames_done >= frame - 1);
      @(posedge clk);
      cfg_bank[frame%2]     = cfg_mem[frame];
      bench.frame_of_tag[frame%2] = frame;
      for (int pair = 0; pair < PAIRS; pair++) begin
        need = (2 * pair + 4 < IMG_HEIGHT - 1) ? 2 * pair + 4 : IMG_HEIGHT - 1;
        do bench.enabled_edge(); while (!(rows_started[frame] > need && idle));
        repeat ($urandom_range(pair_hold[frame], 0)) @(posedge clk);
        pair_start <= 1'b1;
        pair_start_at[frame][pair] = enabled_cycles;
        pair_index <= 12'(pair);
        pair_tag   <= 1'(frame % 2);
        @(posedge clk);
        pair_start <= 1'b0;
        @(posedge clk);
      end
    end
  end

  // Census log
  always @(posedge clk) begin
    if (rst_n && pipe_en) begin
      if (u_census.reading_reg && u_census.phase_reg == 2'd0 && !u_census.avail_reg) begin
        column_waits++;
      end
      if (census_strobe && census_valid) begin
        $fdisplay(bench.log_file, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %h %0d %0d",
                  bench.frame_of_tag[census_tag], census_row, census_col, census_slot_b, census_tag,
                  census_first, census_last, census_last_row, census_luma8, census_clamp,
                  census_left_sig, census_right_sig, census_right_valid, census_edge);
        census_count[bench.frame_of_tag[census_tag]]++;
      end
    end
  end

  // Pair pitch
  // Back-to-back pairs start their A rows exactly 4W enabled cycles apart,
  // the next pair's first A slot right after the previous pair's last. A
  // pair is due back to back when its start was given, and its newest row
  // was in, at least a step and its set-up before the slot pair that would
  // then carry its first ring read. No two pairs may come closer.
  localparam int PITCH = 4 * IMG_WIDTH;
  localparam longint EARLIEST = longint'(PITCH) - 64;
  int     pitch_pairs = 0;
  int     pitch_exact = 0;
  int     pitch_due = 0;
  int     pitch_min = 1 << 30;
  int     pitch_errors = 0;
  longint a_first_at;
  int     a_first_frame = -1;
  int     a_first_row;

  always @(posedge clk) begin
    if (rst_n && pipe_en) begin
      enabled_cycles <= enabled_cycles + 1;
      if (census_strobe && census_valid && !census_slot_b && census_first) begin
        automatic int frame = bench.frame_of_tag[census_tag];
        automatic int row = int'(census_row);
        if (frame == a_first_frame && row == a_first_row + 2) begin
          automatic int pitch = int'(enabled_cycles - a_first_at);
          automatic int pair = row / 2;
          automatic int top = (row + 4 < IMG_HEIGHT - 1) ? row + 4 : IMG_HEIGHT - 1;
          automatic longint due_by = a_first_at + EARLIEST;
          automatic bit due = pair_start_at[frame][pair] <= due_by &&
              row_done_at[frame][top] <= due_by;
          pitch_pairs++;
          if (pitch < pitch_min) pitch_min = pitch;
          if (pitch == PITCH) pitch_exact++;
          if (due) pitch_due++;
          if (pitch < PITCH || (due && pitch != PITCH)) begin
            pitch_errors++;
            $display("PITCH frame %0d pair %0d: A row began %0d enabled cycles after the pair before, %0s %0d",
                     frame, pair, pitch, due ? "due back to back at" : "at least", PITCH);
          end
        end
        a_first_at <= enabled_cycles;
        a_first_frame <= frame;
        a_first_row <= row;
      end
    end
  end

  // End of test
  initial begin
    wait (rst_n);
    while (bench.frames_done < frames && bench.cycle < CYCLE_LIMIT) @(posedge clk);
    repeat (50) @(posedge clk);
    if (bench.frames_done < frames) begin
      for (int frame = 0; frame < frames; frame++) begin
        $display("frame %0d: %0d rows started, %0d census and %0d cost pixels", frame,
                 rows_started[frame], census_count[frame], bench.cost_count[frame]);
      end
      $display("census idle %0d, row_free %0d", idle, row_free);
      $fclose(bench.log_file);
      $fatal(1, "time-out after %0d cycles with %0d of %0d frames done", bench.cycle, bench.frames_done,
             frames);
    end
    $fdisplay(bench.log_file, "END %0d", bench.cycle);
    $fclose(bench.log_file);
    $display("gsn_census_tb: pair pitch at least %0d enabled cycles over %0d pairs, %0d of them %0d, %0d due back to back",
             pitch_min, pitch_pairs, pitch_exact, PITCH, pitch_due);
    if (pitch_errors != 0) $fatal(1, "%0d pairs off the pitch", pitch_errors);
    if (pitch_due == 0) $fatal(1, "no pair was due back to back, so the pitch was not measured");
    $display(
        "gsn_census_tb: %0d frames in %0d cycles, %0d rows held for a ring row, %0d steps held for a column",
        frames, bench.cycle, ring_waits, column_waits);
    $finish;
  end

endmodule
