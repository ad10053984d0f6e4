// Sampling rate of both rectifiers into the census, with every source row waiting
`include "gsn_defs.vh"

module tb_rect_rate;

  parameter int IMG_WIDTH = 64;
  parameter int IMG_HEIGHT = 48;

  // Cycles from the last pixel of a row to the first of the next, when the
  // next row only waits for the rectifiers themselves
  parameter int ROW_GAP_MAX = 0;

  localparam int PIXELS = IMG_HEIGHT * IMG_WIDTH;
  localparam int QUIET = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Source frame, one per eye
  logic [11:0] source[2][PIXELS];

  // Sequencer and source signals
  logic s_src_valid = 1'b0;
  logic [11:0] s_src_luma[2];
  logic [11:0] s_src_row = '0;
  logic [11:0] s_src_col = '0;
  logic s_src_ready[2];
  logic row_start = 1'b0;
  logic [11:0] row_index = '0;
  logic [11:0] reach_row = '0;
  logic frame_accept = 1'b0;

  // Rectifier outputs
  logic reach_valid[2];
  logic signed [12:0] reach[2];
  logic row_busy[2];
  logic walk_stall[2];
  logic walk_wait[2];
  logic rect_valid[2];
  logic [11:0] rect_luma[2];
  logic rect_clamp[2];
  logic [11:0] rect_row[2];
  logic [11:0] rect_col[2];
  logic rect_tag[2];

  for (genvar eye = 0; eye < 2; eye++) begin : g_eye
    logic grid_req_valid;
    logic [31:0] grid_req_addr;
    logic grid_underrun;
    logic ahead_valid;
    logic [11:0] ahead_row;
    logic ahead_tag;
    logic signed [12:0] ahead_reach;

    gsn_rect #(
        .IMG_WIDTH (IMG_WIDTH),
        .IMG_HEIGHT(IMG_HEIGHT),
        .NUM_DISP  (8)
    ) u_rect (
        .clk             (clk),
        .rst_n           (rst_n),
        .pipe_en         (1'b1),
        .rect_en_bank0   (1'b0),
        .rect_en_bank1   (1'b0),
        .grid_base_bank0 ('0),
        .grid_base_bank1 ('0),
        .s_src_valid     (s_src_valid),
        .s_src_ready     (s_src_ready[eye]),
        .s_src_luma      (s_src_luma[eye]),
        .s_src_row       (s_src_row),
        .s_src_col       (s_src_col),
        .s_src_tag       (1'b0),
        .row_start       (row_start),
        .row_index       (row_index),
        .row_tag         (1'b0),
        .reach_row       (reach_row),
        .reach_tag       (1'b0),
        .reach_valid     (reach_valid[eye]),
        .reach           (reach[eye]),
        .peer_reach_valid(reach_valid[1-eye]),
        .peer_reach      (reach[1-eye]),
        .row_busy        (row_busy[eye]),
        .source_begun    (),
        .walk_stall      (walk_stall[eye]),
        .peer_walk_stall (walk_stall[1-eye]),
        .walk_wait       (walk_wait[eye]),
        .peer_walk_wait  (walk_wait[1-eye]),
        .m_rect_valid    (rect_valid[eye]),
        .m_rect_luma     (rect_luma[eye]),
        .m_rect_clamp    (rect_clamp[eye]),
        .m_rect_row      (rect_row[eye]),
        .m_rect_col      (rect_col[eye]),
        .m_rect_tag      (rect_tag[eye]),
        .grid_underrun   (grid_underrun),
        .frame_accept    (frame_accept),
        .accept_tag      (1'b0),
        .frame_cancel    (1'b0),
        .cancel_tag      (1'b0),
        .grid_req_ready  (1'b0),
        .grid_beat_valid (1'b0),
        .grid_beat_data  ('0),
        .grid_beat_index ('0),
        .grid_req_valid  (grid_req_valid),
        .grid_req_addr   (grid_req_addr),
        .ahead_valid     (ahead_valid),
        .ahead_ready     (1'b1),
        .ahead_row       (ahead_row),
        .ahead_tag       (ahead_tag),
        .ahead_reach     (ahead_reach)
    );
  end

  // Census
  logic row_free;
  logic census_idle;
  logic pair_start = 1'b0;
  logic [11:0] pair_index = '0;
  logic m_strobe;
  logic m_slot_b;
  logic m_valid;
  logic [11:0] m_row;
  logic [11:0] m_col;
  logic m_tag;
  logic m_first;
  logic m_last;
  logic m_last_row;
  logic [7:0] m_luma8;
  logic m_clamp;
  logic [61:0] m_left_sig;
  logic [61:0] m_right_sig;
  logic m_right_valid;
  logic [3:0] m_edge;

  gsn_census #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (8)
  ) u_census (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (1'b1),
      .cfg_bank0     ('0),
      .cfg_bank1     ('0),
      .s_rect_valid  (rect_valid[0]),
      .s_rect_luma_l (rect_luma[0]),
      .s_rect_luma_r (rect_luma[1]),
      .s_rect_clamp_l(rect_clamp[0]),
      .s_rect_row    (rect_row[0]),
      .s_rect_col    (rect_col[0]),
      .s_rect_tag    (rect_tag[0]),
      .row_free      (row_free),
      .idle          (census_idle),
      .pair_start    (pair_start),
      .pair_index    (pair_index),
      .pair_tag      (1'b0),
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

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Source
  // Both eyes send the whole frame at one pixel a cycle before the first row
  // starts, so every row waits from then on.
  int source_pixels = 0;

  always @(posedge clk) begin
    if (rst_n && source_pixels < PIXELS) begin
      if (s_src_valid && !(s_src_ready[0] && s_src_ready[1])) begin
        $error("source held at pixel %0d", source_pixels);
        errors++;
      end
      s_src_valid   <= 1'b1;
      s_src_luma[0] <= source[0][source_pixels];
      s_src_luma[1] <= source[1][source_pixels];
      s_src_row     <= 12'(source_pixels / IMG_WIDTH);
      s_src_col     <= 12'(source_pixels % IMG_WIDTH);
      source_pixels <= source_pixels + 1;
    end else begin
      s_src_valid <= 1'b0;
    end
  end

  // Rows
  // A row starts once both eyes answer its reach, neither is busy and the
  // census has a free ring row, after the same four quiet cycles as the
  // sequencer of the engine. Rows started while the census had no room are
  // marked and left out of the rate.
  int rows_started = 0;
  int quiet = 0;
  logic row_free_reg = 1'b0;
  bit census_waited[IMG_HEIGHT];

  always @(posedge clk) begin
    row_free_reg <= row_free;
    row_start <= 1'b0;
    if (row_start) reach_row <= 12'(rows_started);
    if (rst_n && rows_started < IMG_HEIGHT && source_pixels == PIXELS && !s_src_valid) begin
      if (row_busy[0] || row_busy[1] || row_start) quiet <= 0;
      else if (quiet < QUIET) quiet <= quiet + 1;
      if (!row_start && quiet == QUIET && reach_valid[0] && reach_valid[1]) begin
        if (!row_free_reg) begin
          census_waited[rows_started] = 1'b1;
        end else begin
          row_start    <= 1'b1;
          row_index    <= 12'(rows_started);
          rows_started <= rows_started + 1;
          quiet        <= 0;
        end
      end
    end
  end

  // Pairs
  int pairs_started = 0;

  always @(posedge clk) begin
    int need;
    pair_start <= 1'b0;
    need = (2 * pairs_started + 4 < IMG_HEIGHT - 1) ? 2 * pairs_started + 4 : IMG_HEIGHT - 1;
    if (rst_n && !pair_start && pairs_started < IMG_HEIGHT / 2 && rows_started > need && census_idle)
        begin
      pair_start    <= 1'b1;
      pair_index    <= 12'(pairs_started);
      pairs_started <= pairs_started + 1;
    end
  end

  // Rate
  // Both eyes must give the same pixel in the same cycle, the pixels of a row
  // in consecutive cycles. The gap to the next row counts where the census
  // had room for it.
  int first_cycle[IMG_HEIGHT];
  int last_cycle[IMG_HEIGHT];
  int pixels_out = 0;
  int luma_errors = 0;

  // Index of the pixel given in the cycle before, or -1
  int last_pixel_reg = -1;

  always @(posedge clk) begin
    last_pixel_reg <= rect_valid[0] ? pixels_out : -1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rect_valid[0] != rect_valid[1]
          || (rect_valid[0] && (rect_row[0] != rect_row[1] || rect_col[0] != rect_col[1]))) begin
        $error("eyes out of lockstep in cycle %0d", cycle);
        errors++;
      end
      if (rect_valid[0]) begin
        int row;
        int col;
        row = int'(rect_row[0]);
        col = int'(rect_col[0]);
        if (col == 0) first_cycle[row] = cycle;
        if (col == IMG_WIDTH - 1) last_cycle[row] = cycle;
        if (col != 0 && last_pixel_reg != pixels_out - 1) begin
          $error("row %0d column %0d not in the cycle after column %0d", row, col, col - 1);
          errors++;
        end
        for (int eye = 0; eye < 2; eye++) begin
          if (rect_luma[eye] != source[eye][row*IMG_WIDTH+col] || rect_clamp[eye]) begin
            luma_errors++;
          end
        end
        pixels_out <= pixels_out + 1;
      end
    end
  end

  initial begin
    int rows_timed;
    int gap;
    int gap_min;
    int gap_max;
    int gap_sum;
    int row_span;
    for (int eye = 0; eye < 2; eye++) begin
      for (int index = 0; index < PIXELS; index++) source[eye][index] = 12'($urandom);
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    frame_accept <= 1'b1;
    @(posedge clk);
    frame_accept <= 1'b0;

    wait (pixels_out == PIXELS);
    repeat (20) @(posedge clk);

    gap_min = 1 << 30;
    gap_max = 0;
    gap_sum = 0;
    rows_timed = 0;
    for (int row = 0; row < IMG_HEIGHT; row++) begin
      row_span = last_cycle[row] - first_cycle[row] + 1;
      if (row_span != IMG_WIDTH) begin
        $error("row %0d took %0d cycles for %0d pixels", row, row_span, IMG_WIDTH);
        errors++;
      end
      if (row > 0 && !census_waited[row]) begin
        gap = first_cycle[row] - last_cycle[row-1] - 1;
        if (gap > gap_max) gap_max = gap;
        if (gap < gap_min) gap_min = gap;
        gap_sum += gap;
        rows_timed++;
      end
    end
    if (rows_timed < 8) begin
      $error("only %0d rows started with room in the census", rows_timed);
      errors++;
    end
    if (gap_max > ROW_GAP_MAX) begin
      $error("%0d idle cycles between rows, at most %0d allowed", gap_max, ROW_GAP_MAX);
      errors++;
    end
    if (luma_errors != 0) begin
      $error("%0d rectified pixels differ from the source", luma_errors);
      errors++;
    end
    $display("rate %0dx%0d: every row at one pixel a cycle on both eyes, %0d rows timed, %0d %s",
             IMG_WIDTH, IMG_HEIGHT, rows_timed, IMG_HEIGHT - 1 - rows_timed,
             "rows waited for the census");
    $display("rate %0dx%0d: %0d to %0d idle cycles between timed rows, %0d in all, %0d pixels in %0d cycles",
             IMG_WIDTH, IMG_HEIGHT, gap_min, gap_max, gap_sum, IMG_WIDTH * rows_timed,
             IMG_WIDTH * rows_timed + gap_sum);
    if (errors == 0) $display("PASS tb_rect_rate");
    else $fatal(1, "FAIL tb_rect_rate, %0d errors", errors);
    $finish;
  end

  initial begin
    #(400 * PIXELS + 100000);
    $fatal(1, "time-out with %0d of %0d pixels out", pixels_out, PIXELS);
  end

endmodule
