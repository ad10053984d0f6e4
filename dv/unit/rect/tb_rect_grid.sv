// gsn_rect_grid alone, with sensor-paced source rows, a grid memory and a row sequencer
`include "gsn_defs.vh"

module tb_rect_grid;

  parameter int IMG_WIDTH = 1920;
  parameter int IMG_HEIGHT = 1200;
  parameter int FRAMES = 2;

  localparam int AHEAD = (IMG_WIDTH < `GSN_PACE_AHEAD_MAX) ? IMG_WIDTH : `GSN_PACE_AHEAD_MAX;
  localparam int SLOT_W = ($clog2(AHEAD / 32 + 4) > 3) ? $clog2(AHEAD / 32 + 4) : 3;
  localparam int NODE_AW = $clog2(((1 << SLOT_W) * (((IMG_WIDTH + 31) / 32 + 1 + 15) / 16)) * 4);
  localparam int PERIOD = 2 * IMG_WIDTH + 128;
  localparam int ROW_TIME = 2 * IMG_WIDTH + 24;
  localparam logic [31:0] GRID_BASE = 32'h0001_0000;

  // Run options
  // +latency is the read latency in cycles, +req_ready and +ahead_ready the
  // percent of cycles the request and the look-ahead are taken. +blank is the
  // vertical blanking between frames.
  int LATENCY = 400;
  int REQ_READY = 100;
  int AHEAD_READY = 100;
  int BLANK = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Device under test
  logic [`GSN_CFG_W-1:0] cfg_bank = '0;
  logic frame_accept = 1'b0;
  logic accept_tag = 1'b0;
  logic grid_req_valid;
  logic grid_req_ready;
  logic [31:0] grid_req_addr;
  logic grid_beat_valid;
  logic [127:0] grid_beat_data;
  logic [1:0] grid_beat_index;
  logic [15:0] source_rows = '0;
  logic row_go = 1'b0;
  logic [11:0] row_index = '0;
  logic row_tag = 1'b0;
  logic head_valid;
  logic [11:0] head_row;
  logic head_tag;
  logic signed [12:0] head_reach;
  logic head_underrun;
  logic head_identity;
  logic [11:0] head_floor;
  logic [11:0] head_lead;
  logic [15:0] rest_floor;
  logic [SLOT_W-1:0] head_top_slot;
  logic [SLOT_W-1:0] head_bottom_slot;
  logic ahead_valid;
  logic ahead_ready = 1'b0;
  logic [11:0] ahead_row;
  logic ahead_tag;
  logic signed [12:0] ahead_reach;
  logic [127:0] node_rd_data;

  gsn_rect_grid #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .SLOT_W    (SLOT_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rect_en_bank0   (cfg_bank[`GSN_CFG_RECT_EN]),
      .rect_en_bank1   (cfg_bank[`GSN_CFG_RECT_EN]),
      .grid_base_bank0 (cfg_bank[`GSN_CFG_GRID_BASE_L]),
      .grid_base_bank1 (cfg_bank[`GSN_CFG_GRID_BASE_L]),
      .frame_accept    (frame_accept),
      .accept_tag      (accept_tag),
      .frame_cancel    (1'b0),
      .cancel_tag      (1'b0),
      .grid_req_valid  (grid_req_valid),
      .grid_req_ready  (grid_req_ready),
      .grid_req_addr   (grid_req_addr),
      .grid_beat_valid (grid_beat_valid),
      .grid_beat_data  (grid_beat_data),
      .grid_beat_index (grid_beat_index),
      .node_rd_en      (1'b0),
      .node_rd_addr    (NODE_AW'(0)),
      .node_rd_data    (node_rd_data),
      .source_rows     (source_rows),
      .force_valid     (1'b0),
      .force_row       (12'd0),
      .force_tag       (1'b0),
      .row_go          (row_go),
      .row_index       (row_index),
      .row_tag         (row_tag),
      .head_valid      (head_valid),
      .head_row        (head_row),
      .head_tag        (head_tag),
      .head_reach      (head_reach),
      .head_underrun   (head_underrun),
      .head_identity   (head_identity),
      .head_floor      (head_floor),
      .head_lead       (head_lead),
      .head_top_slot   (head_top_slot),
      .head_bottom_slot(head_bottom_slot),
      .ahead_valid     (ahead_valid),
      .ahead_ready     (ahead_ready),
      .ahead_row       (ahead_row),
      .ahead_tag       (ahead_tag),
      .ahead_reach     (ahead_reach),
      .rest_floor      (rest_floor)
  );

  int cycle = 0;
  int events;

  // Grid memory, answered after the fixed latency
  tb_rect_memory u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .lat_min      (LATENCY),
      .lat_max      (LATENCY),
      .req_ready_pct(REQ_READY),
      .beat_rate    (100),
      .hold         (1'b0),
      .events       (0),
      .req_valid    (grid_req_valid),
      .req_ready    (grid_req_ready),
      .req_addr     (grid_req_addr),
      .beat_valid   (grid_beat_valid),
      .beat_data    (grid_beat_data),
      .beat_index   (grid_beat_index)
  );

  // Grid rows in, logged with the cycle their last beat was driven
  int grid_rows_in = 0;
  int grid_bursts_in = 0;
  localparam int NX = (IMG_WIDTH + 31) / 32 + 1;
  localparam int NY = (IMG_HEIGHT + 31) / 32 + 1;
  localparam int ROW_BURSTS = (NX + 15) / 16;

  always @(posedge clk) begin
    if (rst_n && grid_beat_valid && grid_beat_index == 2'd3) begin
      grid_bursts_in = grid_bursts_in + 1;
      if (grid_bursts_in == ROW_BURSTS) begin
        grid_bursts_in = 0;
        $fwrite(events, "grid %0d %0d %0d\n", cycle - 1, grid_rows_in / NY, grid_rows_in % NY);
        grid_rows_in = grid_rows_in + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ahead_valid && ahead_ready) begin
        $fwrite(events, "ahead %0d %0d %0d %0d\n", cycle, ahead_tag, ahead_row, ahead_reach);
      end
      ahead_ready <= ($urandom_range(99) < AHEAD_READY);
    end
  end

  // Frames and source rows
  // Frame f is accepted with its first pixel, and its source row r is complete
  // 2W cycles plus r line periods later.
  int frame_start[FRAMES];
  int frame_next = 0;
  int rows_in = 0;

  always @(posedge clk) begin
    frame_accept <= 1'b0;
    if (rst_n) begin
      if (frame_next < FRAMES && cycle == frame_start[frame_next]) begin
        frame_accept <= 1'b1;
        accept_tag   <= frame_next[0];
        $fwrite(events, "accept %0d %0d\n", cycle, frame_next);
        frame_next <= frame_next + 1;
      end
      if (rows_in < FRAMES * IMG_HEIGHT) begin
        int frame;
        int row;
        frame = rows_in / IMG_HEIGHT;
        row = rows_in % IMG_HEIGHT;
        if (cycle == frame_start[frame] + 2 * IMG_WIDTH + row * PERIOD) begin
          $fwrite(events, "source %0d %0d %0d\n", cycle, frame, row);
          rows_in = rows_in + 1;
          source_rows <= 16'(rows_in);
        end
      end
    end
  end

  // Sequencer
  // Row y starts once its entry is at the head and its clamped reach is in,
  // and rows are ROW_TIME cycles apart as in the rectifier.
  int seq_frame = 0;
  int seq_row = 0;
  int seq_free = 0;

  function automatic int clamp_row(int value);
    return (value < 0) ? 0 : ((value > IMG_HEIGHT - 1) ? IMG_HEIGHT - 1 : value);
  endfunction

  always @(posedge clk) begin
    row_go <= 1'b0;
    if (rst_n && !row_go && seq_frame < FRAMES && cycle >= seq_free && head_valid
        && int'(head_row) == seq_row && head_tag == seq_frame[0]
        && rows_in > seq_frame * IMG_HEIGHT + clamp_row(int'(head_reach))) begin
      row_go    <= 1'b1;
      row_index <= 12'(seq_row);
      row_tag   <= seq_frame[0];
      seq_free  <= cycle + ROW_TIME;
      $fwrite(events, "start %0d %0d %0d %0d %0d\n", cycle, seq_frame, seq_row, head_reach,
              head_underrun);
      $fwrite(events, "floor %0d %0d %0d %0d %0d %0d\n", cycle, seq_frame, seq_row, head_floor,
              head_identity, head_lead);
      if (seq_row == IMG_HEIGHT - 1) begin
        seq_row   <= 0;
        seq_frame <= seq_frame + 1;
      end else begin
        seq_row <= seq_row + 1;
      end
    end
  end

  // Bound for the rows not started, on every change
  logic [15:0] rest_last = '1;

  always @(posedge clk) begin
    if (rst_n && rest_floor != rest_last) begin
      $fwrite(events, "rest %0d %0d\n", cycle, rest_floor);
      rest_last <= rest_floor;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    string memory_file;
    string event_file;
    void'($value$plusargs("latency=%d", LATENCY));
    void'($value$plusargs("req_ready=%d", REQ_READY));
    void'($value$plusargs("ahead_ready=%d", AHEAD_READY));
    void'($value$plusargs("blank=%d", BLANK));
    if (!$value$plusargs("memory=%s", memory_file)) $fatal(1, "no +memory file");
    if (!$value$plusargs("events=%s", event_file)) $fatal(1, "no +events file");
    u_memory.load(memory_file);
    events = $fopen(event_file, "w");
    if (events == 0) $fatal(1, "cannot write %s", event_file);
    for (int frame = 0; frame < FRAMES; frame++) begin
      frame_start[frame] = 100 + frame * (IMG_HEIGHT * PERIOD + BLANK);
    end

    cfg_bank[`GSN_CFG_RECT_EN] = 1'b1;
    cfg_bank[`GSN_CFG_GRID_BASE_L] = GRID_BASE;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    wait (seq_frame == FRAMES);
    repeat (10) @(negedge clk);
    $fclose(events);
    if (u_memory.errors != 0) $fatal(1, "%0d grid request errors", u_memory.errors);
    $display("rect grid alone %0dx%0d: %0d frames, %0d cycles, look-ahead %0d rows", IMG_WIDTH,
             IMG_HEIGHT, FRAMES, cycle, AHEAD);
    $finish;
  end

  initial begin
    #2;
    wait (cycle >= 100 + FRAMES * (IMG_HEIGHT * PERIOD + BLANK) + 200000);
    $fatal(1, "time-out at frame %0d row %0d", seq_frame, seq_row);
  end

endmodule
