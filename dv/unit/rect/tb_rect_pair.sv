// Both rectifiers with their own grids, one of them held, in lockstep
`include "gsn_defs.vh"

module tb_rect_pair;

  parameter int IMG_WIDTH = 64;
  parameter int IMG_HEIGHT = 40;
  parameter int FRAMES = 3;

  // Run options
  // +hold_eye keeps that eye's grid beats back until the sequencer has
  // started +hold_rows rows, while the other eye's grid is answered at
  // +lat_min..+lat_max. +accept_lead is the blanking between a frame's
  // acceptance and its first pixel. +rect_odd=0 clears RECT_EN in bank 1.
  // +cancel_frame accepts and cancels a frame with another grid base before
  // that frame, +cancel_delay cycles apart. +freeze_pct is the share of
  // cycles with pipe_en low.
  // Each line sends a pixel every +pixel_gap + 1 cycles and waits
  // +pause_cycles more before column +pause_col. Eye +lag_eye begins every
  // frame +lag_cycles after the other.
  int HOLD_EYE = 0;
  int HOLD_ROWS = 0;
  int LAT_MIN = 20;
  int LAT_MAX = 100;
  int ACCEPT_LEAD = 800;
  int RECT_ODD = 1;
  int CANCEL_FRAME = -1;
  int FREEZE_PCT = 15;
  int CANCEL_DELAY = 300;
  int PIXEL_GAP = 1;
  int PAUSE_COL = -1;
  int PAUSE_CYCLES = 0;
  int LAG_EYE = 1;
  int LAG_CYCLES = 0;
  localparam logic [31:0] GRID_BASE_CANCEL = 32'h0003_0000;
  localparam logic [31:0] GRID_BASE0 = 32'h0001_0000;
  localparam logic [31:0] GRID_BASE1 = 32'h0002_0000;
  localparam int PIXELS = FRAMES * IMG_HEIGHT * IMG_WIDTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pipe_en = 1'b0;

  always #1 clk = ~clk;

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Sequencer and frame signals, shared by both eyes
  logic [`GSN_CFG_W-1:0] cfg_bank0 = '0;
  logic [`GSN_CFG_W-1:0] cfg_bank1 = '0;
  logic row_start = 1'b0;
  logic [11:0] row_index = '0;
  logic row_tag = 1'b0;
  logic [11:0] reach_row = '0;
  logic reach_tag = 1'b0;
  logic frame_accept = 1'b0;
  logic accept_tag = 1'b0;
  logic frame_cancel = 1'b0;
  logic cancel_tag = 1'b0;
  bit cancel_done = 1'b0;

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
  logic grid_underrun[2];
  logic [1:0] frames_held;

  // Per-eye source, grid memory and files
  logic [11:0] source0[PIXELS];
  logic [11:0] source1[PIXELS];
  int events[2];
  int results[2];
  int flight_frame[2][$];
  int seq_frame = 0;
  int seq_row = 0;
  int rows_started = 0;
  int accepted = 0;

  for (genvar eye = 0; eye < 2; eye++) begin : g_eye
    logic s_src_valid = 1'b0;
    logic s_src_ready;
    logic [11:0] s_src_luma = '0;
    logic [11:0] s_src_row = '0;
    logic [11:0] s_src_col = '0;
    logic s_src_tag = 1'b0;
    logic grid_req_valid;
    logic grid_req_ready;
    logic [31:0] grid_req_addr;
    logic grid_beat_valid;
    logic [127:0] grid_beat_data;
    logic [1:0] grid_beat_index;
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
        .pipe_en         (pipe_en),
        .rect_en_bank0   (cfg_bank0[`GSN_CFG_RECT_EN]),
        .rect_en_bank1   (cfg_bank1[`GSN_CFG_RECT_EN]),
        .grid_base_bank0 ((eye == 1) ? cfg_bank0[`GSN_CFG_GRID_BASE_R] : cfg_bank0[`GSN_CFG_GRID_BASE_L]),
        .grid_base_bank1 ((eye == 1) ? cfg_bank1[`GSN_CFG_GRID_BASE_R] : cfg_bank1[`GSN_CFG_GRID_BASE_L]),
        .s_src_valid     (s_src_valid),
        .s_src_ready     (s_src_ready),
        .s_src_luma      (s_src_luma),
        .s_src_row       (s_src_row),
        .s_src_col       (s_src_col),
        .s_src_tag       (s_src_tag),
        .row_start       (row_start),
        .row_index       (row_index),
        .row_tag         (row_tag),
        .reach_row       (reach_row),
        .reach_tag       (reach_tag),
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
        .grid_underrun   (grid_underrun[eye]),
        .frame_accept    (frame_accept),
        .accept_tag      (accept_tag),
        .frame_cancel    (frame_cancel),
        .cancel_tag      (cancel_tag),
        .grid_req_valid  (grid_req_valid),
        .grid_req_ready  (grid_req_ready),
        .grid_req_addr   (grid_req_addr),
        .grid_beat_valid (grid_beat_valid),
        .grid_beat_data  (grid_beat_data),
        .grid_beat_index (grid_beat_index),
        .ahead_valid     (ahead_valid),
        .ahead_ready     (1'b1),
        .ahead_row       (ahead_row),
        .ahead_tag       (ahead_tag),
        .ahead_reach     (ahead_reach)
    );

    assign frames_held[eye] = (u_rect.u_grid.frame_count_reg == 2'd2);

    tb_rect_memory u_memory (
        .clk          (clk),
        .rst_n        (rst_n),
        .cycle        (cycle),
        .lat_min      (LAT_MIN),
        .lat_max      (LAT_MAX),
        .req_ready_pct(70),
        .beat_rate    (80),
        .hold         (eye == HOLD_EYE && rows_started < HOLD_ROWS),
        .events       (events[eye]),
        .req_valid    (grid_req_valid),
        .req_ready    (grid_req_ready),
        .req_addr     (grid_req_addr),
        .beat_valid   (grid_beat_valid),
        .beat_data    (grid_beat_data),
        .beat_index   (grid_beat_index)
    );

    // Source with 128 to 300 cycles of blanking, each eye on its own handshake
    int rows_done = 0;
    int ready_low = 0;
    int source_frame = 0;
    int source_row = 0;
    int source_col = 0;
    int source_wait = 0;

    always @(posedge clk) begin
      if (rst_n) begin
        if (s_src_valid && !s_src_ready) ready_low++;
        if (s_src_valid && s_src_ready) begin
          s_src_valid <= 1'b0;
          if (source_col == IMG_WIDTH - 1) begin
            rows_done++;
            $fwrite(events[eye], "source %0d %0d %0d\n", cycle, source_frame, source_row);
            source_col  = 0;
            source_wait = $urandom_range(300, 128);
            if (source_row == IMG_HEIGHT - 1) begin
              source_row = 0;
              source_frame++;
            end else begin
              source_row++;
            end
          end else begin
            source_col++;
            source_wait = PIXEL_GAP + ((source_col == PAUSE_COL) ? PAUSE_CYCLES : 0);
          end
        end
        if (source_frame < FRAMES && (!s_src_valid || s_src_ready)
            && accepted > source_frame) begin
          if (source_wait == 0) begin
            int index;
            s_src_valid <= 1'b1;
            index = (source_frame * IMG_HEIGHT + source_row) * IMG_WIDTH + source_col;
            s_src_luma  <= (eye == 0) ? source0[index] : source1[index];
            s_src_row   <= 12'(source_row);
            s_src_col   <= 12'(source_col);
            s_src_tag   <= source_frame[0];
          end else begin
            source_wait--;
          end
        end
      end
    end

    // Output, with the frame of each row from the rows in flight
    always @(posedge clk) begin
      if (rst_n) begin
        if (pipe_en && rect_valid[eye]) begin
          if (flight_frame[eye].size() == 0) begin
            $error("eye %0d: pixel (%0d, %0d) with no row in flight", eye, rect_col[eye],
                   rect_row[eye]);
            errors++;
          end else begin
            $fwrite(results[eye], "%0d %0d %0d %03x %0d\n", flight_frame[eye][0], rect_row[eye],
                    rect_col[eye], rect_luma[eye], rect_clamp[eye]);
            if (int'(rect_col[eye]) == IMG_WIDTH - 1) void'(flight_frame[eye].pop_front());
          end
        end
        if (grid_underrun[eye]) $fwrite(events[eye], "underrun %0d\n", cycle);
        if (ahead_valid) begin
          $fwrite(events[eye], "ahead %0d %0d %0d %0d\n", cycle, ahead_tag, ahead_row, ahead_reach);
        end
      end
    end
  end

  // Frame acceptance
  // A frame is accepted once both eyes have sent the frame before and at
  // most one frame is held by either grid unit. Both sources then wait
  // +accept_lead cycles.
  task automatic set_bases(bit tag, logic [31:0] base);
    if (tag) begin
      cfg_bank1[`GSN_CFG_GRID_BASE_L] = base;
      cfg_bank1[`GSN_CFG_GRID_BASE_R] = base;
    end else begin
      cfg_bank0[`GSN_CFG_GRID_BASE_L] = base;
      cfg_bank0[`GSN_CFG_GRID_BASE_R] = base;
    end
  endtask

  always @(posedge clk) begin
    frame_accept <= 1'b0;
    frame_cancel <= 1'b0;
    if (rst_n && !frame_accept && accepted < FRAMES && accepted == g_eye[0].source_frame
        && accepted == g_eye[1].source_frame && seq_frame >= accepted - 1 && frames_held == 2'b00
        && accepted == CANCEL_FRAME && !cancel_done) begin
      // The cancelled frame fetches from another base, and the real frame
      // takes the same tag after it.
      set_bases(accepted[0], GRID_BASE_CANCEL);
      frame_accept <= 1'b1;
      accept_tag   <= accepted[0];
      for (int eye = 0; eye < 2; eye++) begin
        $fwrite(events[eye], "accept %0d %0d cancelled\n", cycle, accepted);
      end
      @(posedge clk);
      frame_accept <= 1'b0;
      repeat (CANCEL_DELAY - 1) @(posedge clk);
      frame_cancel <= 1'b1;
      cancel_tag   <= accepted[0];
      for (int eye = 0; eye < 2; eye++) begin
        $fwrite(events[eye], "cancel %0d %0d\n", cycle, accepted);
      end
      @(posedge clk);
      frame_cancel <= 1'b0;
      set_bases(accepted[0], accepted[0] ? GRID_BASE1 : GRID_BASE0);
      cancel_done = 1'b1;
      repeat (3) @(posedge clk);
    end else if (rst_n && !frame_accept && accepted < FRAMES && accepted == g_eye[0].source_frame
        && accepted == g_eye[1].source_frame && seq_frame >= accepted - 1 && frames_held == 2'b00) begin
      frame_accept <= 1'b1;
      accept_tag   <= accepted[0];
      for (int eye = 0; eye < 2; eye++) begin
        $fwrite(events[eye], "accept %0d %0d\n", cycle, accepted);
      end
      g_eye[0].source_wait = g_eye[0].source_wait + ACCEPT_LEAD + ((LAG_EYE == 0) ? LAG_CYCLES : 0);
      g_eye[1].source_wait = g_eye[1].source_wait + ACCEPT_LEAD + ((LAG_EYE == 1) ? LAG_CYCLES : 0);
      accepted <= accepted + 1;
    end
  end

  // Sequencer
  // A row starts once both eyes answer its reach, neither has a row pending
  // and both have begun the source row of the larger reach. The next row is
  // asked about right after.
  int pair_reach;
  bit seq_wait_busy = 1'b0;

  function automatic int clamp_row(int value);
    return (value < 0) ? 0 : ((value > IMG_HEIGHT - 1) ? IMG_HEIGHT - 1 : value);
  endfunction

  function automatic bit begun(int rows_done, int source_col, int row);
    return rows_done > row || (rows_done == row && source_col > 0);
  endfunction

  assign pair_reach = (reach[0] > reach[1]) ? int'(reach[0]) : int'(reach[1]);

  always @(posedge clk) begin
    if (rst_n) begin
      pipe_en <= ($urandom_range(99) >= FREEZE_PCT);
      if (row_start) begin
        row_start <= 1'b0;
        seq_wait_busy = 1'b1;
        $fwrite(events[0], "start %0d %0d %0d %0d %0d\n", cycle, seq_frame, seq_row, reach[0],
                g_eye[0].u_rect.u_grid.ring_used);
        $fwrite(events[1], "start %0d %0d %0d %0d %0d\n", cycle, seq_frame, seq_row, reach[1],
                g_eye[1].u_rect.u_grid.ring_used);
        flight_frame[0].push_back(seq_frame);
        flight_frame[1].push_back(seq_frame);
        rows_started <= rows_started + 1;
        if (seq_row == IMG_HEIGHT - 1) begin
          seq_row = 0;
          seq_frame++;
        end else begin
          seq_row++;
        end
        reach_row <= 12'(seq_row);
        reach_tag <= seq_frame[0];
        for (int eye = 0; eye < 2; eye++) begin
          $fwrite(events[eye], "query %0d %0d %0d\n", cycle, seq_frame, seq_row);
        end
      end else if (seq_wait_busy && !row_busy[0] && !row_busy[1]) begin
        seq_wait_busy = 1'b0;
      end
      if (seq_frame < FRAMES && !row_start && !seq_wait_busy && reach_valid[0] && reach_valid[1]
          && int'(reach_row) == seq_row && reach_tag == seq_frame[0]
          && begun(g_eye[0].rows_done, g_eye[0].source_col, seq_frame * IMG_HEIGHT
                   + clamp_row(pair_reach))
          && begun(g_eye[1].rows_done, g_eye[1].source_col, seq_frame * IMG_HEIGHT
                   + clamp_row(pair_reach))) begin
        pipe_en   <= 1'b1;
        row_start <= 1'b1;
        row_index <= 12'(seq_row);
        row_tag   <= seq_frame[0];
      end
    end
  end

  // Lockstep
  int pixels = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rect_valid[0] != rect_valid[1] || (rect_valid[0] && (rect_row[0] != rect_row[1]
          || rect_col[0] != rect_col[1] || rect_tag[0] != rect_tag[1]))) begin
        if (errors < 10) begin
          $error("eyes out of lockstep in cycle %0d: valid %0d %0d, row %0d %0d, column %0d %0d",
                 cycle, rect_valid[0], rect_valid[1], rect_row[0], rect_row[1], rect_col[0],
                 rect_col[1]);
        end
        errors++;
      end
      if (pipe_en && rect_valid[0] && rect_valid[1]) pixels <= pixels + 1;
    end
  end

  initial begin
    string name;
    void'($value$plusargs("hold_eye=%d", HOLD_EYE));
    void'($value$plusargs("hold_rows=%d", HOLD_ROWS));
    void'($value$plusargs("lat_min=%d", LAT_MIN));
    void'($value$plusargs("lat_max=%d", LAT_MAX));
    void'($value$plusargs("accept_lead=%d", ACCEPT_LEAD));
    void'($value$plusargs("rect_odd=%d", RECT_ODD));
    void'($value$plusargs("cancel_frame=%d", CANCEL_FRAME));
    void'($value$plusargs("freeze_pct=%d", FREEZE_PCT));
    void'($value$plusargs("cancel_delay=%d", CANCEL_DELAY));
    void'($value$plusargs("pixel_gap=%d", PIXEL_GAP));
    void'($value$plusargs("pause_col=%d", PAUSE_COL));
    void'($value$plusargs("pause_cycles=%d", PAUSE_CYCLES));
    void'($value$plusargs("lag_eye=%d", LAG_EYE));
    void'($value$plusargs("lag_cycles=%d", LAG_CYCLES));
    if (!$value$plusargs("source0=%s", name)) $fatal(1, "no +source0 file");
    $readmemh(name, source0);
    if (!$value$plusargs("source1=%s", name)) $fatal(1, "no +source1 file");
    $readmemh(name, source1);
    for (int eye = 0; eye < 2; eye++) begin
      if (!$value$plusargs($sformatf("results%0d=%%s", eye), name)) $fatal(1, "no +results%0d file", eye);
      results[eye] = $fopen(name, "w");
      if (results[eye] == 0) $fatal(1, "cannot write %s", name);
      if (!$value$plusargs($sformatf("events%0d=%%s", eye), name)) $fatal(1, "no +events%0d file", eye);
      events[eye] = $fopen(name, "w");
      if (events[eye] == 0) $fatal(1, "cannot write %s", name);
    end
    if (!$value$plusargs("memory0=%s", name)) $fatal(1, "no +memory0 file");
    g_eye[0].u_memory.load(name);
    if (!$value$plusargs("memory1=%s", name)) $fatal(1, "no +memory1 file");
    g_eye[1].u_memory.load(name);

    cfg_bank0[`GSN_CFG_RECT_EN] = 1'b1;
    cfg_bank1[`GSN_CFG_RECT_EN] = RECT_ODD[0];
    cfg_bank0[`GSN_CFG_GRID_BASE_L] = GRID_BASE0;
    cfg_bank1[`GSN_CFG_GRID_BASE_L] = GRID_BASE1;
    cfg_bank0[`GSN_CFG_GRID_BASE_R] = GRID_BASE0;
    cfg_bank1[`GSN_CFG_GRID_BASE_R] = GRID_BASE1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    wait (seq_frame == FRAMES && flight_frame[0].size() == 0 && flight_frame[1].size() == 0);
    repeat (40) @(negedge clk);
    for (int eye = 0; eye < 2; eye++) begin
      $fclose(results[eye]);
      $fclose(events[eye]);
      errors += (eye == 0) ? g_eye[0].u_memory.errors : g_eye[1].u_memory.errors;
    end
    $display("rect pair %0dx%0d: %0d rows, %0d pixels on both eyes in lockstep, grid of eye %0d held for %0d rows, %0d cycles",
             IMG_WIDTH, IMG_HEIGHT, rows_started, pixels, HOLD_EYE, HOLD_ROWS, cycle);
    $display("rect pair: source held off for %0d and %0d cycles", g_eye[0].ready_low,
             g_eye[1].ready_low);
    if (pixels != PIXELS) begin
      $error("%0d pixels out on both eyes, %0d expected", pixels, PIXELS);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #2;
    wait (cycle >= FRAMES * IMG_HEIGHT * (IMG_WIDTH * (8 + 2 * PIXEL_GAP) + 800 + PAUSE_CYCLES)
                   + FRAMES * LAG_CYCLES + 20000);
    $fatal(1, "time-out at frame %0d row %0d", seq_frame, seq_row);
  end

endmodule
