// Previous-map prefetch across frame seams, with both grids fetching at every acceptance

`include "gsn_defs.vh"

module tb_gsn_dma_seam #(
    parameter int IMG_WIDTH   = 1920,
    parameter int IMG_HEIGHT  = 12,
    parameter int FRAMES      = 4,
    parameter int GRID_BURSTS = 48
);

  localparam int Width = IMG_WIDTH;
  localparam int Height = IMG_HEIGHT;
  localparam int Pairs = (Height + 1) / 2;
  localparam int Pitch = ((Width * 4 + 63) / 64) * 64;
  localparam int Clients = `GSN_RD_CLIENTS;
  localparam int GridL = `GSN_RD_GRID_L;
  localparam int GridR = `GSN_RD_GRID_R;
  localparam int Prev = `GSN_RD_PREV;
  localparam int GridCapacity = 15;
  localparam int TwoRowBursts = 2 * ((((Width + 31) / 32 + 1) * 4 + 63) / 64);
  localparam logic [31:0] PrevBase[4] = '{32'h0100_0000, 32'h0200_0000, 32'h0300_0000, 32'h0400_0000};
  localparam logic [31:0] GridBase[2] = '{32'h1000_0000, 32'h2000_0000};
  localparam logic [3:0] PrevId = `GSN_AXI_ID_PREV;

  logic clk;
  logic rst_n = 1'b0;

  logic [Clients-1:0] rd_req_valid;
  logic [Clients-1:0] rd_req_ready;
  logic [Clients*32-1:0] rd_req_addr;
  logic [Clients-1:0] rd_beat_valid;
  logic [127:0] rd_beat_data;
  logic [1:0] rd_beat_index;

  gsn_dma_harness #(
      .IMG_WIDTH (Width),
      .IMG_HEIGHT(Height)
  ) bench (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat_data (rd_beat_data),
      .rd_beat_index(rd_beat_index)
  );

  // Previous-map client
  logic frame_accept = 1'b0;
  logic accept_tag = 1'b0;
  logic take = 1'b0;
  logic take_slot_b = 1'b0;
  logic take_tag = 1'b0;
  logic [3:0] take_col = '0;
  logic take_last = 1'b0;
  logic take_hit;
  logic take_miss;
  logic [127:0] take_beat;

  gsn_cost_prefetch #(
      .IMG_WIDTH (Width),
      .IMG_HEIGHT(Height)
  ) u_prefetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bank0      (bench.cfg_bank0),
      .cfg_bank1      (bench.cfg_bank1),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (1'b0),
      .cancel_tag     (1'b0),
      .prev_req_valid (rd_req_valid[Prev]),
      .prev_req_ready (rd_req_ready[Prev]),
      .prev_req_addr  (rd_req_addr[Prev*32+:32]),
      .prev_beat_valid(rd_beat_valid[Prev]),
      .prev_beat_data (rd_beat_data),
      .prev_beat_index(rd_beat_index),
      .take           (take),
      .take_slot_b    (take_slot_b),
      .take_tag       (take_tag),
      .take_col       (take_col),
      .take_last      (take_last),
      .take_hit       (take_hit),
      .take_miss      (take_miss),
      .take_beat      (take_beat)
  );

  // Grid clients
  // At every acceptance each eye asks for GRID_BURSTS bursts, back to back,
  // with at most GridCapacity of them outstanding as in the rectifier.
  int grid_quota[2] = '{0, 0};
  int grid_back[2] = '{0, 0};
  int grid_beat[2] = '{0, 0};
  logic [31:0] grid_open[2][$];
  int grid_start = 0;
  int grid_first_rows = 0;
  int grid_first_rows_max = 0;
  int grid_done_max = 0;
  logic [31:0] grid_next[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid[GridL] <= 1'b0;
      rd_req_valid[GridR] <= 1'b0;
    end else begin
      for (int eye = 0; eye < 2; eye++) begin
        bit fire;
        fire = rd_req_valid[eye] && rd_req_ready[eye];
        if (fire) begin
          grid_open[eye].push_back(rd_req_addr[eye*32+:32]);
          grid_next[eye] += 32'd64;
        end
        if (rd_beat_valid[eye]) begin
          logic [31:0] expected;
          expected = (grid_open[eye][0] + 32'(16 * grid_beat[eye])) ^ {4'(eye + 1), 28'd0};
          if (rd_beat_data[31:0] != expected)
            bench.fail($sformatf("grid %0d beat %0d data %h, expected %h", eye, grid_beat[eye],
                                 rd_beat_data[31:0], expected));
          grid_beat[eye] = (grid_beat[eye] + 1) % 4;
          if (grid_beat[eye] == 0) begin
            void'(grid_open[eye].pop_front());
            grid_back[eye]++;
          end
        end
        if (!rd_req_valid[eye] || fire) begin
          if (grid_quota[eye] > 0 && grid_open[eye].size() < GridCapacity) begin
            grid_quota[eye]--;
            rd_req_valid[eye] <= 1'b1;
            rd_req_addr[eye*32+:32] <= grid_next[eye];
          end else begin
            rd_req_valid[eye] <= 1'b0;
          end
        end
      end
      if (grid_back[0] >= TwoRowBursts && grid_back[1] >= TwoRowBursts && grid_first_rows == 0) begin
        grid_first_rows = bench.cycle - grid_start;
        if (grid_first_rows > grid_first_rows_max) grid_first_rows_max = grid_first_rows;
      end
      if (grid_back[0] + grid_back[1] == 2 * GRID_BURSTS && grid_start != 0) begin
        if (bench.cycle - grid_start > grid_done_max) grid_done_max = bench.cycle - grid_start;
        grid_start = 0;
      end
    end
  end

  // Arrival of every previous-map beat, by the address of its first word
  logic [31:0] prev_addr_queue[$];
  int prev_beat = 0;
  int arrival[int unsigned];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_req_valid[Prev] && rd_req_ready[Prev]) prev_addr_queue.push_back(rd_req_addr[Prev*32+:32]);
      if (rd_beat_valid[Prev]) begin
        arrival[prev_addr_queue[0]+32'(16*prev_beat)] = bench.cycle;
        prev_beat = (prev_beat + 1) % 4;
        if (prev_beat == 0) void'(prev_addr_queue.pop_front());
      end
    end
  end

  // Slot takes
  // A take is judged in the cycle it is offered, and the word of a hit is on
  // take_beat one cycle later.
  int misses = 0;
  int hits = 0;
  int margin_min = 1 << 30;
  bit check_pending = 1'b0;
  logic [31:0] check_addr;
  logic [31:0] take_addr;

  always @(posedge clk) begin
    if (rst_n) begin
      if (check_pending) begin
        logic [31:0] word;
        word = take_beat[32*check_addr[3:2]+:32];
        if (word != (check_addr ^ {PrevId, 28'd0}))
          bench.fail($sformatf("word at %h reads %h", check_addr, word));
      end
      check_pending <= 1'b0;
      if (take && take_hit) begin
        int unsigned beat_addr;
        hits++;
        beat_addr = {take_addr[31:4], 4'd0};
        if (!arrival.exists(beat_addr)) bench.fail($sformatf("hit at %h before its beat", take_addr));
        else if (bench.cycle - arrival[beat_addr] < margin_min) margin_min = bench.cycle - arrival[beat_addr];
        check_pending <= 1'b1;
        check_addr <= take_addr;
      end
      if (take && take_miss) misses++;
      if (take && take_hit == take_miss) bench.fail("take judged as both or neither");
    end
  end

  task automatic take_word(input int frame, input bit slot_b, input int row, input int col, input bit valid);
    take <= valid;
    take_slot_b <= slot_b;
    take_tag <= 1'(frame % 2);
    take_col <= 4'(col);
    take_last <= col == Width - 1;
    take_addr <= PrevBase[frame%4] + 32'(row * Pitch + 4 * col);
    @(posedge clk);
    take <= 1'b0;
    @(posedge clk);
  endtask

  task automatic accept(input int frame);
    if (frame % 2 == 1) begin
      bench.cfg_bank1[`GSN_CFG_TEMPORAL_EN] = 1'b1;
      bench.cfg_bank1[`GSN_CFG_PREV_MAP_BASE] = PrevBase[frame%4];
    end else begin
      bench.cfg_bank0[`GSN_CFG_TEMPORAL_EN] = 1'b1;
      bench.cfg_bank0[`GSN_CFG_PREV_MAP_BASE] = PrevBase[frame%4];
    end
    frame_accept <= 1'b1;
    accept_tag <= 1'(frame % 2);
    @(posedge clk);
    frame_accept <= 1'b0;
    grid_start = bench.cycle;
    grid_first_rows = 0;
    grid_back = '{0, 0};
    grid_quota = '{GRID_BURSTS, GRID_BURSTS};
  endtask

  // Pairs of one frame at the fastest slot rate, one pixel every 4 cycles per
  // row stream, with the next frame accepted seam_delay cycles into pair
  // seam_pair
  task automatic run_frame(input int frame, input int seam_pair, input int seam_delay);
    for (int pair = 0; pair < Pairs; pair++) begin
      if (pair == seam_pair && frame + 1 < FRAMES) begin
        fork
          begin
            repeat (seam_delay) @(posedge clk);
            accept(frame + 1);
          end
        join_none
      end
      for (int step = 0; step < Width + `GSN_SKEW; step++) begin
        take_word(frame, 1'b0, 2 * pair, step, step < Width);
        take_word(frame, 1'b1, 2 * pair + 1, step - `GSN_SKEW,
                  step >= `GSN_SKEW && 2 * pair + 1 < Height);
      end
    end
  endtask

  initial begin
    int latency;
    int ar_pct;
    int gap_pct;
    process::self().srandom(5);
    if (!$value$plusargs("latency=%d", latency)) latency = 400;
    if (!$value$plusargs("ar_ready=%d", ar_pct)) ar_pct = 100;
    if (!$value$plusargs("r_gaps=%d", gap_pct)) gap_pct = 0;
    grid_next = '{GridBase[0], GridBase[1]};
    bench.latency_min = latency;
    bench.latency_max = latency;
    bench.ar_ready_pct = ar_pct;
    bench.r_gap_pct = gap_pct;
    rd_req_addr = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // The first frame's slots start once its rows 0 to 4 are in, and every
    // later one follows its predecessor without a gap. Each seam falls two or
    // three pairs before the end of a frame.
    accept(0);
    repeat (5 * (2 * Width + 128)) @(posedge clk);
    for (int frame = 0; frame < FRAMES; frame++) begin
      run_frame(frame, Pairs - 3 + frame % 2, 1000 * frame);
    end
    repeat (2000) @(posedge clk);

    $display("latency %0d, AR ready %0d%%, R gaps %0d%%: %0d words found, %0d missed, smallest margin %0d cycles",
             latency, ar_pct, gap_pct, hits, misses, margin_min);
    $display("grids: %0d bursts a seam, first two rows of both eyes back after at most %0d cycles, all after at most %0d",
             2 * GRID_BURSTS, grid_first_rows_max, grid_done_max);
    if (hits + misses != FRAMES * Width * Height) bench.fail($sformatf("%0d words taken", hits + misses));
    if (misses != 0) bench.fail($sformatf("%0d previous-map words late", misses));
    if (grid_back[0] != GRID_BURSTS || grid_back[1] != GRID_BURSTS) bench.fail("grid bursts missing");
    if (grid_first_rows_max > 2 * Width)
      bench.fail($sformatf("first grid rows after %0d cycles, source row 0 is complete after %0d",
                           grid_first_rows_max, 2 * Width));
    bench.finish("tb_gsn_dma_seam");
  end

endmodule
