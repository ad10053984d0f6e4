// gsn_rect with a source model, a row sequencer model, a grid memory and random freezes
`include "gsn_defs.vh"

module tb_rect;

  parameter int IMG_WIDTH = 16;
  parameter int IMG_HEIGHT = 20;
  parameter int FRAMES = 8;

  // Run options
  // +source_mode: 0 sensor pace (a pixel every 2 cycles, 128 or more cycles
  // of blanking), 1 full rate bursts, 2 random gaps. +start_delay: largest
  // extra wait of the sequencer before a row. +pixel_gap sets the idle cycles
  // between the pixels of a line in place of the mode's. +freeze=0 keeps
  // pipe_en high.
  // +force_map samples the coordinates of +coords. +reset_cycle resets the
  // unit once in mid-traffic. +expect_ready fails on any source stall.
  int SOURCE_MODE = 2;
  int PIXEL_GAP = -1;
  int FRAME_GAP = 0;
  int START_DELAY = 0;
  int FREEZE = 1;
  int FORCE_MAP = 0;
  int RESET_CYCLE = 0;
  int EXPECT_READY = 0;

  // Streaming options
  // The sequencer starts a row once a pixel of its reach row is in, or with
  // +whole_rows=1 once that row is complete. +expect_stalls=1 fails if no
  // sample waited for the writer. +first_max and +last_max bound the cycles
  // from E(Rc(y)) to the first and last pixel of every row. +first_no_wait=1
  // fails if the first sample of a row waits for the writer.
  int WHOLE_ROWS = 0;
  int EXPECT_STALLS = 0;
  int FIRST_NO_WAIT = 0;
  int FIRST_MAX = 1 << 30;
  int LAST_MAX = 1 << 30;

  // Grid options
  // +grid=1 sets RECT_EN in both banks and serves the grid words of +memory.
  // Read latency is drawn from +lat_min..+lat_max cycles, request ready and
  // beats come with +req_ready and +beat_rate percent. +hold_rows keeps every
  // beat back until that many source rows are in. +cancel_frame accepts and
  // cancels a frame with another grid base before that frame, +cancel_delay
  // cycles apart. +ahead_ready is the percent of cycles the look-ahead is taken.
  // +accept_lead is the blanking between a frame's acceptance and its first
  // pixel. +stall_after stops serving bursts once that many have been served
  // until cycle +stall_cycle, so a later grid row comes late. +rect_odd=0
  // clears RECT_EN in bank 1, so every second frame takes the identity map.
  // +accept_free=1 accepts a frame once the frame two back has left, as the
  // engine does, without waiting for the grid unit to let it go.
  int GRID = 0;
  int LAT_MIN = 20;
  int LAT_MAX = 400;
  int REQ_READY = 70;
  int BEAT_RATE = 80;
  int HOLD_ROWS = 0;
  int CANCEL_FRAME = -1;
  int CANCEL_DELAY = 300;
  int AHEAD_READY = 60;
  int ACCEPT_LEAD = 0;
  int RECT_ODD = 1;
  int STALL_AFTER = -1;
  int STALL_CYCLE = 0;
  int RESET_ACCEPT = 0;
  int ACCEPT_FREE = 0;
  localparam logic [31:0] GRID_BASE0 = 32'h0001_0000;
  localparam logic [31:0] GRID_BASE1 = 32'h0002_0000;
  localparam logic [31:0] GRID_BASE_CANCEL = 32'h0003_0000;

  localparam int COORD_W = 27;
  localparam int PIXELS = FRAMES * IMG_HEIGHT * IMG_WIDTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pipe_en = 1'b0;

  always #1 clk = ~clk;

  logic [11:0] source[PIXELS];
  logic [63:0] coords[PIXELS];
  int results;

  // Device under test
  logic [`GSN_CFG_W-1:0] cfg_bank0 = '0;
  logic [`GSN_CFG_W-1:0] cfg_bank1 = '0;
  logic s_src_valid = 1'b0;
  logic s_src_ready;
  logic [11:0] s_src_luma = '0;
  logic [11:0] s_src_row = '0;
  logic [11:0] s_src_col = '0;
  logic s_src_tag = 1'b0;
  logic row_start = 1'b0;
  logic [11:0] row_index = '0;
  logic row_tag = 1'b0;
  logic [11:0] reach_row = '0;
  logic reach_tag = 1'b0;
  logic reach_valid;
  logic signed [12:0] reach;
  logic row_busy;
  logic walk_stall;
  logic m_rect_valid;
  logic [11:0] m_rect_luma;
  logic m_rect_clamp;
  logic [11:0] m_rect_row;
  logic [11:0] m_rect_col;
  logic m_rect_tag;
  logic grid_underrun;
  logic grid_req_valid;
  logic grid_req_ready;
  logic [31:0] grid_req_addr;
  logic grid_beat_valid;
  logic [127:0] grid_beat_data;
  logic [1:0] grid_beat_index;
  logic frame_accept = 1'b0;
  logic accept_tag = 1'b0;
  logic frame_cancel = 1'b0;
  logic cancel_tag = 1'b0;
  logic ahead_ready = 1'b0;
  logic ahead_valid;
  logic [11:0] ahead_row;
  logic ahead_tag;
  logic signed [12:0] ahead_reach;

  gsn_rect #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (8)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pipe_en      (pipe_en),
      .rect_en_bank0   (cfg_bank0[`GSN_CFG_RECT_EN]),
      .rect_en_bank1   (cfg_bank1[`GSN_CFG_RECT_EN]),
      .grid_base_bank0 (cfg_bank0[`GSN_CFG_GRID_BASE_L]),
      .grid_base_bank1 (cfg_bank1[`GSN_CFG_GRID_BASE_L]),
      .s_src_valid  (s_src_valid),
      .s_src_ready  (s_src_ready),
      .s_src_luma   (s_src_luma),
      .s_src_row    (s_src_row),
      .s_src_col    (s_src_col),
      .s_src_tag    (s_src_tag),
      .row_start    (row_start),
      .row_index    (row_index),
      .row_tag      (row_tag),
      .reach_row    (reach_row),
      .reach_tag    (reach_tag),
      .reach_valid  (reach_valid),
      .reach        (reach),
      .peer_reach_valid(1'b0),
      .peer_reach   (13'sd0),
      .row_busy     (row_busy),
      .source_begun (),
      .walk_stall   (walk_stall),
      .peer_walk_stall(1'b0),
      .walk_wait    (),
      .peer_walk_wait(1'b0),
      .m_rect_valid (m_rect_valid),
      .m_rect_luma  (m_rect_luma),
      .m_rect_clamp (m_rect_clamp),
      .m_rect_row   (m_rect_row),
      .m_rect_col   (m_rect_col),
      .m_rect_tag   (m_rect_tag),
      .grid_underrun(grid_underrun),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (frame_cancel),
      .cancel_tag     (cancel_tag),
      .grid_req_valid (grid_req_valid),
      .grid_req_ready (grid_req_ready),
      .grid_req_addr  (grid_req_addr),
      .grid_beat_valid(grid_beat_valid),
      .grid_beat_data (grid_beat_data),
      .grid_beat_index(grid_beat_index),
      .ahead_valid    (ahead_valid),
      .ahead_ready    (ahead_ready),
      .ahead_row      (ahead_row),
      .ahead_tag      (ahead_tag),
      .ahead_reach    (ahead_reach)
  );

  // Rows in flight
  // Every started row keeps its frame and start time until its last pixel is
  // out, because the next row starts while its pixels are still coming.
  int flight_frame[$];
  int flight_row[$];
  int flight_start[$];
  int flight_event[$];

  function automatic int frame_of(int row, logic tag);
    foreach (flight_frame[slot]) begin
      if (flight_row[slot] == row && flight_frame[slot][0] == tag) return flight_frame[slot];
    end
    return 0;
  endfunction

  // Forced source coordinates
  // The coordinate generator is overridden with a map from the vector file,
  // so that the whole unit samples fractional and clamped coordinates.
  logic [COORD_W-1:0] forced_u;
  logic [COORD_W-1:0] forced_v;

  always_comb begin
    int index;
    index = (frame_of(int'(u_dut.coord_row), u_dut.coord_tag) * IMG_HEIGHT + int'(u_dut.coord_row))
          * IMG_WIDTH + int'(u_dut.coord_col);
    if (index < 0 || index >= PIXELS) index = 0;
    forced_u = coords[index][32+:COORD_W];
    forced_v = coords[index][0+:COORD_W];
  end

  // Freeze pattern
  // Segments of steady, random, alternating and long freezes.
  int freeze_kind = 0;
  int freeze_left = 0;
  int freeze_hold = 0;
  int enabled_cycles = 0;

  function automatic bit next_enable();
    if (FREEZE == 0) return 1'b1;
    if (freeze_left == 0) begin
      freeze_kind = $urandom_range(3);
      freeze_left = $urandom_range(600, 40);
    end
    freeze_left--;
    case (freeze_kind)
      0: return 1'b1;
      1: return $urandom_range(99) >= 30;
      2: return (freeze_left % 2) == 0;
      default: begin
        if (freeze_hold > 0) begin
          freeze_hold--;
          return 1'b0;
        end
        if ($urandom_range(99) < 3) freeze_hold = $urandom_range(200, 10);
        return 1'b1;
      end
    endcase
  endfunction

  // Bank conflicts, mid-row freezes and grid frames evicted
  int conflicts = 0;
  int row_freezes = 0;
  int evictions = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < 4; bank++) begin
        if (u_dut.read_en[bank] && u_dut.u_writer.pend_valid_reg[bank%2]
            && int'(u_dut.u_writer.pend_row_parity_reg[bank%2]) == bank / 2) begin
          conflicts <= conflicts + 1;
        end
      end
      if (flight_frame.size() != 0 && !pipe_en) row_freezes <= row_freezes + 1;
      if (u_dut.u_grid.head_evict) evictions <= evictions + 1;
    end
  end

  // Source model
  int source_frame = 0;
  int source_row = 0;
  int source_col = 0;
  int source_wait = 0;
  int rows_done = 0;
  int row_event[int];
  int frame_start = 0;
  int ready_low = 0;
  bit source_done = 1'b0;

  task automatic present_next();
    int index;
    index = (source_frame * IMG_HEIGHT + source_row) * IMG_WIDTH + source_col;
    s_src_valid <= 1'b1;
    s_src_luma  <= source[index];
    s_src_row   <= 12'(source_row);
    s_src_col   <= 12'(source_col);
    s_src_tag   <= source_frame[0];
  endtask

  function automatic int line_gap();
    case (SOURCE_MODE)
      0: return $urandom_range(300, 128);
      1: return $urandom_range(8, 0);
      default: return $urandom_range(40, 0);
    endcase
  endfunction

  function automatic int pixel_gap();
    if (PIXEL_GAP >= 0) return PIXEL_GAP;
    case (SOURCE_MODE)
      0: return 1;
      1: return 0;
      default: return ($urandom_range(3) == 0) ? $urandom_range(5, 1) : 0;
    endcase
  endfunction

  // Sequencer model
  int seq_frame = 0;
  int seq_row = 0;
  int seq_wait = 0;
  bit seq_armed = 1'b0;
  bit seq_started = 1'b0;
  bit seq_seen_busy = 1'b0;
  int seq_rows = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int out_pixels = 0;

  // Row gaps
  // Only rows started at least ROW_LEAD enabled cycles before the last pixel
  // of the row ahead count, as later starts leave a gap by their own delay.
  localparam int ROW_LEAD = 40;
  int row_end_cycle = -1;
  int rows_led = 0;
  int gap_max = 0;
  int gap_rows = 0;
  int cycle = 0;
  int restart_frame = 0;
  int errors = 0;

  function automatic int clamp_row(int value);
    return (value < 0) ? 0 : ((value > IMG_HEIGHT - 1) ? IMG_HEIGHT - 1 : value);
  endfunction

  // Source row begun, or complete with +whole_rows=1
  function automatic bit source_in(int row);
    if (WHOLE_ROWS != 0) return rows_done > row;
    return rows_done > row || (rows_done == row && source_col > 0);
  endfunction

  int stall_cycles = 0;
  int first_stalls = 0;
  int first_cycle = 0;
  int lead_event[$];
  int lead_first[$];
  int lead_last[$];
  int first_lead_min = 1 << 30;
  int first_lead_max = -(1 << 30);
  int last_lead_min = 1 << 30;
  int last_lead_max = -(1 << 30);

  // Grid memory
  // Every served burst and every look-ahead row taken is logged.
  int events;
  logic grid_hold;

  assign grid_hold = rows_done < HOLD_ROWS
                   || (STALL_AFTER >= 0 && u_memory.served >= STALL_AFTER && cycle < STALL_CYCLE);

  tb_rect_memory u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .lat_min      (LAT_MIN),
      .lat_max      (LAT_MAX),
      .req_ready_pct(REQ_READY),
      .beat_rate    (BEAT_RATE),
      .hold         (grid_hold),
      .events       (events),
      .req_valid    (grid_req_valid),
      .req_ready    (grid_req_ready),
      .req_addr     (grid_req_addr),
      .beat_valid   (grid_beat_valid),
      .beat_data    (grid_beat_data),
      .beat_index   (grid_beat_index)
  );

  // Look-ahead taker
  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_ready <= 1'b0;
    end else begin
      if (ahead_valid && ahead_ready) begin
        $fwrite(events, "ahead %0d %0d %0d %0d\n", cycle, ahead_tag, ahead_row, ahead_reach);
      end
      ahead_ready <= ($urandom_range(99) < AHEAD_READY);
    end
  end

  // Frame acceptance
  // A frame is accepted before its first pixel, once the frame two back has
  // started its last row and the grid unit has let it go, so at most two
  // frames are in flight. The engine accepts a frame only after the frame two
  // back has left the output, which is later still. Rows of late grids go out
  // as underruns faster than their grids are fetched, so the grid unit can
  // hold a frame past its last row.
  int accepted = 0;
  bit cancel_done = 1'b0;
  int accept_wait = 0;

  task automatic set_base(bit tag, logic [31:0] base);
    if (tag) cfg_bank1[`GSN_CFG_GRID_BASE_L] = base;
    else cfg_bank0[`GSN_CFG_GRID_BASE_L] = base;
  endtask

  always @(posedge clk) begin
    frame_accept <= 1'b0;
    frame_cancel <= 1'b0;
    if (rst_n && accepted == source_frame && !source_done && seq_frame >= accepted - 1
        && (ACCEPT_FREE != 0 ? (flight_frame.size() == 0 || flight_frame[0] >= accepted - 1)
                             : u_dut.u_grid.frame_count_reg != 2'd2)) begin
      if (accept_wait > 0) begin
        accept_wait--;
      end else if (accepted == CANCEL_FRAME && !cancel_done) begin
        // The frame to be cancelled fetches from another base, and the real
        // frame takes the same tag after it.
        set_base(accepted[0], GRID_BASE_CANCEL);
        frame_accept <= 1'b1;
        accept_tag   <= accepted[0];
        $fwrite(events, "accept %0d %0d cancelled\n", cycle, accepted);
        @(posedge clk);
        frame_accept <= 1'b0;
        repeat (CANCEL_DELAY - 1) @(posedge clk);
        frame_cancel <= 1'b1;
        cancel_tag   <= accepted[0];
        $fwrite(events, "cancel %0d %0d\n", cycle, accepted);
        @(posedge clk);
        frame_cancel <= 1'b0;
        set_base(accepted[0], accepted[0] ? GRID_BASE1 : GRID_BASE0);
        cancel_done = 1'b1;
        accept_wait = 3;
      end else begin
        frame_accept <= 1'b1;
        accept_tag   <= accepted[0];
        $fwrite(events, "accept %0d %0d\n", cycle, accepted);
        accepted = accepted + 1;
        accept_wait = 2;
        source_wait = source_wait + ACCEPT_LEAD;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst_n) begin
      // Source handshake
      if (s_src_valid && s_src_ready) begin
        s_src_valid <= 1'b0;
        if (source_col == IMG_WIDTH - 1) begin
          row_event[rows_done] = cycle;
          rows_done   = rows_done + 1;
          $fwrite(events, "source %0d %0d %0d\n", cycle, source_frame, source_row);
          source_col  = 0;
          source_wait = line_gap();
          if (source_row == IMG_HEIGHT - 1) begin
            source_row   = 0;
            source_frame = source_frame + 1;
            source_wait  = source_wait + FRAME_GAP;
            if (source_frame == FRAMES) source_done = 1'b1;
          end else begin
            source_row = source_row + 1;
          end
        end else begin
          source_col  = source_col + 1;
          source_wait = pixel_gap();
        end
      end else if (s_src_valid) begin
        ready_low <= ready_low + 1;
      end
      if (!source_done && (!s_src_valid || s_src_ready) && accepted > source_frame) begin
        if (source_wait == 0) present_next();
        else source_wait = source_wait - 1;
      end

      // Output capture and latency
      if (pipe_en) enabled_cycles <= enabled_cycles + 1;
      if (pipe_en && m_rect_valid) begin
        if (flight_frame.size() == 0) begin
          $error("pixel (%0d, %0d) with no row in flight", m_rect_col, m_rect_row);
          errors++;
        end else begin
          $fwrite(results, "%0d %0d %0d %03x %0d\n", flight_frame[0], m_rect_row, m_rect_col,
                  m_rect_luma, m_rect_clamp);
          if (m_rect_col == 0 && row_end_cycle >= 0) begin
            rows_led <= rows_led + 1;
            if (enabled_cycles - row_end_cycle - 1 > 0) gap_rows <= gap_rows + 1;
            if (enabled_cycles - row_end_cycle - 1 > gap_max)
              gap_max <= enabled_cycles - row_end_cycle - 1;
          end
          if (int'(m_rect_col) == IMG_WIDTH - 1) begin
            row_end_cycle <= (flight_start.size() > 1
                              && enabled_cycles - flight_start[1] >= ROW_LEAD) ? enabled_cycles : -1;
          end
          if (m_rect_col == 0) first_cycle = cycle;
          if (int'(m_rect_col) == IMG_WIDTH - 1) begin
            lead_event.push_back(flight_event[0]);
            lead_first.push_back(first_cycle);
            lead_last.push_back(cycle);
          end
          if (m_rect_col == 0) begin
            if (enabled_cycles - flight_start[0] < latency_min)
              latency_min <= enabled_cycles - flight_start[0];
            if (enabled_cycles - flight_start[0] > latency_max)
              latency_max <= enabled_cycles - flight_start[0];
          end
          if (int'(m_rect_col) == IMG_WIDTH - 1) begin
            void'(flight_frame.pop_front());
            void'(flight_row.pop_front());
            void'(flight_start.pop_front());
            void'(flight_event.pop_front());
          end
        end
        out_pixels <= out_pixels + 1;
      end
      if (grid_underrun) begin
        $fwrite(events, "underrun %0d\n", cycle);
        if (GRID == 0) begin
          $error("grid underrun with no grid");
          errors++;
        end
      end

      // Sequencer: row_start in this cycle is taken, then the next row is asked about
      if (row_start) begin
        row_start <= 1'b0;
        seq_started   = 1'b1;
        seq_seen_busy = 1'b0;
        flight_frame.push_back(seq_frame);
        flight_row.push_back(seq_row);
        flight_start.push_back(enabled_cycles);
        flight_event.push_back((seq_frame - restart_frame) * IMG_HEIGHT + clamp_row(int'(reach)));
        $fwrite(events, "start %0d %0d %0d %0d %0d\n", cycle, seq_frame, seq_row, reach,
                u_dut.u_grid.ring_used);
        seq_rows    <= seq_rows + 1;
        seq_armed = 1'b0;
        if (seq_row == IMG_HEIGHT - 1) begin
          seq_row   = 0;
          seq_frame = seq_frame + 1;
        end else begin
          seq_row = seq_row + 1;
        end
        reach_row <= 12'(seq_row);
        reach_tag <= seq_frame[0];
        $fwrite(events, "query %0d %0d %0d\n", cycle, seq_frame, seq_row);
      end
      if (seq_started && row_busy) seq_seen_busy = 1'b1;
      if (seq_started && seq_seen_busy && !row_busy) seq_started = 1'b0;
      if (!seq_armed) begin
        seq_armed = 1'b1;
        seq_wait  = ($urandom_range(7) == 0) ? $urandom_range(START_DELAY, 0) : 0;
      end

      // Reach of the identity map
      if (GRID == 0 && reach_valid && reach != 13'(reach_row)) begin
        $error("reach %0d for row %0d", reach, reach_row);
        errors++;
      end

      if (pipe_en && walk_stall) stall_cycles <= stall_cycles + 1;
      if (pipe_en && walk_stall && u_dut.u_sampler.b_col_reg == '0) first_stalls <= first_stalls + 1;

      pipe_en <= next_enable();
      if (seq_frame < FRAMES && !row_start && !seq_started && reach_valid
          && int'(reach_row) == seq_row && reach_tag == seq_frame[0]
          && source_in((seq_frame - restart_frame) * IMG_HEIGHT + clamp_row(int'(reach)))) begin
        if (seq_wait > 0) begin
          seq_wait = seq_wait - 1;
        end else begin
          // The sequencer starts a row only in an enabled cycle
          pipe_en   <= 1'b1;
          row_start <= 1'b1;
          row_index <= 12'(seq_row);
          row_tag   <= seq_frame[0];
        end
      end
    end
  end

  // Reset in mid-traffic
  // The frame in progress and the rows not yet out are dropped, and both
  // models restart at the next frame.
  initial begin
    void'($value$plusargs("source_mode=%d", SOURCE_MODE));
    void'($value$plusargs("pixel_gap=%d", PIXEL_GAP));
    void'($value$plusargs("frame_gap=%d", FRAME_GAP));
    void'($value$plusargs("start_delay=%d", START_DELAY));
    void'($value$plusargs("freeze=%d", FREEZE));
    void'($value$plusargs("force_map=%d", FORCE_MAP));
    void'($value$plusargs("reset_cycle=%d", RESET_CYCLE));
    void'($value$plusargs("expect_ready=%d", EXPECT_READY));
    void'($value$plusargs("grid=%d", GRID));
    void'($value$plusargs("lat_min=%d", LAT_MIN));
    void'($value$plusargs("lat_max=%d", LAT_MAX));
    void'($value$plusargs("req_ready=%d", REQ_READY));
    void'($value$plusargs("beat_rate=%d", BEAT_RATE));
    void'($value$plusargs("hold_rows=%d", HOLD_ROWS));
    void'($value$plusargs("cancel_frame=%d", CANCEL_FRAME));
    void'($value$plusargs("cancel_delay=%d", CANCEL_DELAY));
    void'($value$plusargs("ahead_ready=%d", AHEAD_READY));
    void'($value$plusargs("accept_lead=%d", ACCEPT_LEAD));
    void'($value$plusargs("stall_after=%d", STALL_AFTER));
    void'($value$plusargs("stall_cycle=%d", STALL_CYCLE));
    void'($value$plusargs("rect_odd=%d", RECT_ODD));
    void'($value$plusargs("accept_free=%d", ACCEPT_FREE));
    void'($value$plusargs("whole_rows=%d", WHOLE_ROWS));
    void'($value$plusargs("expect_stalls=%d", EXPECT_STALLS));
    void'($value$plusargs("first_no_wait=%d", FIRST_NO_WAIT));
    void'($value$plusargs("first_max=%d", FIRST_MAX));
    void'($value$plusargs("last_max=%d", LAST_MAX));
    #1;
    void'($value$plusargs("reset_accept=%d", RESET_ACCEPT));
    if (RESET_CYCLE > 0 || RESET_ACCEPT > 0) begin
      // +reset_accept resets that many cycles after the second acceptance,
      // while its grid reads are in flight.
      if (RESET_ACCEPT > 0) begin
        wait (accepted == 2);
        repeat (RESET_ACCEPT) @(posedge clk);
      end else begin
        wait (cycle == RESET_CYCLE);
      end
      @(negedge clk);
      rst_n = 1'b0;
      s_src_valid = 1'b0;
      row_start = 1'b0;
      pipe_en = 1'b0;
      restart_frame = source_frame + 1;
      $fwrite(results, "reset %0d\n", restart_frame);
      $fwrite(events, "reset %0d %0d\n", cycle, restart_frame);
      accepted = restart_frame;
      accept_wait = 0;
      source_frame = restart_frame;
      source_row = 0;
      source_col = 0;
      source_wait = 0;
      rows_done = 0;
      seq_frame = restart_frame;
      seq_row = 0;
      seq_started = 1'b0;
      seq_armed = 1'b0;
      flight_frame.delete();
      flight_row.delete();
      flight_start.delete();
      flight_event.delete();
      lead_event.delete();
      lead_first.delete();
      lead_last.delete();
      row_event.delete();
      row_end_cycle = -1;
      reach_row = '0;
      reach_tag = restart_frame[0];
      repeat (5) @(negedge clk);
      if (s_src_ready) begin
        $error("source ready in reset");
        errors++;
      end
      rst_n = 1'b1;
      #0.5;
      if (!s_src_ready) begin
        $error("source not ready in the first cycle after reset");
        errors++;
      end
    end
  end

  initial begin
    string source_file;
    string coord_file;
    string result_file;
    string event_file;
    string memory_file;
    if (!$value$plusargs("source=%s", source_file)) $fatal(1, "no +source file");
    if (!$value$plusargs("results=%s", result_file)) $fatal(1, "no +results file");
    $readmemh(source_file, source);
    #1;
    if (FORCE_MAP != 0) begin
      if (!$value$plusargs("coords=%s", coord_file)) $fatal(1, "no +coords file");
      $readmemh(coord_file, coords);
      force u_dut.coord_u = forced_u;
      force u_dut.coord_v = forced_v;
      // Forced coordinates come from no grid and read down to the span floor,
      // so the rows' node floors are put there for the write gate.
      force u_dut.u_grid.head_entry_floor = '0;
    end
    results = $fopen(result_file, "w");
    if (results == 0) $fatal(1, "cannot write %s", result_file);
    if (!$value$plusargs("events=%s", event_file)) $fatal(1, "no +events file");
    events = $fopen(event_file, "w");
    if (events == 0) $fatal(1, "cannot write %s", event_file);
    if (GRID != 0) begin
      if (!$value$plusargs("memory=%s", memory_file)) $fatal(1, "no +memory file");
      u_memory.load(memory_file);
    end

    cfg_bank0[`GSN_CFG_RECT_EN] = GRID[0];
    cfg_bank1[`GSN_CFG_RECT_EN] = GRID[0] & RECT_ODD[0];
    set_base(1'b0, GRID_BASE0);
    set_base(1'b1, GRID_BASE1);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    wait (seq_frame == FRAMES && !row_busy && !row_start && flight_frame.size() == 0);
    repeat (40) @(negedge clk);
    $fclose(results);
    $fclose(events);
    $display("rect grid: %0d bursts read, request waited %0d cycles", u_memory.reads,
             u_memory.request_waits);
    $display("rect: %0d rows started %0d enabled cycles ahead, %0d of them after a gap, at most %0d",
             rows_led, ROW_LEAD, gap_rows, gap_max);
    $display("rect %0dx%0d: %0d rows, %0d pixels, latency %0d..%0d enabled cycles, %0d cycles",
             IMG_WIDTH, IMG_HEIGHT, seq_rows, out_pixels, latency_min, latency_max, cycle);
    $display("rect: source held off for %0d cycles, %0d bank conflicts, %0d frozen row cycles",
             ready_low, conflicts, row_freezes);
    foreach (lead_event[index]) begin
      if (row_event.exists(lead_event[index])) begin
        int first_lead;
        int last_lead;
        first_lead = lead_first[index] - row_event[lead_event[index]];
        last_lead = lead_last[index] - row_event[lead_event[index]];
        if (first_lead < first_lead_min) first_lead_min = first_lead;
        if (first_lead > first_lead_max) first_lead_max = first_lead;
        if (last_lead < last_lead_min) last_lead_min = last_lead;
        if (last_lead > last_lead_max) last_lead_max = last_lead;
      end
    end
    $display("rect: %0d cycles waited for the writer, %0d of them by the first sample of a row",
             stall_cycles, first_stalls);
    $display("rect: first pixel %0d..%0d and last pixel %0d..%0d cycles after E(Rc(y))",
             first_lead_min, first_lead_max, last_lead_min, last_lead_max);
    if (FIRST_NO_WAIT != 0 && first_stalls != 0) begin
      $error("the first sample of a row waited %0d cycles for the writer", first_stalls);
      errors++;
    end
    if (EXPECT_STALLS != 0 && stall_cycles == 0) begin
      $error("no sample waited for the writer");
      errors++;
    end
    if (first_lead_max > FIRST_MAX || last_lead_max > LAST_MAX) begin
      $error("a row left later than %0d (first pixel) or %0d (last pixel) after E(Rc(y))",
             FIRST_MAX, LAST_MAX);
      errors++;
    end
    if (SOURCE_MODE == 1 && conflicts == 0) begin
      $error("no write met a read on its bank");
      errors++;
    end
    if (FREEZE != 0 && row_freezes == 0) begin
      $error("no freeze in the middle of a row");
      errors++;
    end
    if (ACCEPT_FREE != 0) begin
      $display("rect grid: %0d frames evicted from the grid unit", evictions);
      if (evictions == 0) begin
        $error("no frame found two frames held in the grid unit");
        errors++;
      end
    end
    if (EXPECT_READY != 0 && ready_low != 0) begin
      $error("source held off at sensor pace");
      errors++;
    end
    errors += u_memory.errors;
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    int limit;
    #2;
    limit = FRAMES * IMG_HEIGHT * (IMG_WIDTH * (8 + 2 * ((PIXEL_GAP > 0) ? PIXEL_GAP : 0)) + 400
                                   + START_DELAY) + FRAMES * FRAME_GAP + 10000;
    wait (cycle >= limit);
    $fatal(1, "time-out at frame %0d row %0d, source frame %0d row %0d", seq_frame, seq_row,
           source_frame, source_row);
  end

endmodule
