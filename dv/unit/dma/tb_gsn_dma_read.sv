// Unit testbench of the read side of gsn_dma, with map writes alongside

`include "gsn_defs.vh"

module tb_gsn_dma_read #(
    parameter int IMG_WIDTH = 40
);

  localparam int Width = IMG_WIDTH;
  localparam int Height = 3;
  localparam int Pitch = ((Width * 4 + 63) / 64) * 64;
  localparam int Clients = `GSN_RD_CLIENTS;
  localparam int MaxReads = `GSN_AXI_MAX_READS;
  localparam int GridL = `GSN_RD_GRID_L;
  localparam int GridR = `GSN_RD_GRID_R;
  localparam int Prev = `GSN_RD_PREV;
  localparam logic [31:0] MapBase = 32'h0001_0000;
  localparam logic [31:0] ClientBase[Clients] = '{32'h1000_0000, 32'h2000_0000, 32'h3000_0000};
  localparam logic [3:0] ClientId[Clients] = '{`GSN_AXI_ID_GRID_L, `GSN_AXI_ID_GRID_R, `GSN_AXI_ID_PREV};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [`GSN_CFG_W-1:0] cfg_bank0;
  logic [`GSN_CFG_W-1:0] cfg_bank1;
  logic map_valid;
  logic [31:0] map_word;
  logic [11:0] map_row;
  logic [11:0] map_col;
  logic map_tag;
  logic dma_drop, dma_write_error, dma_read_error, dma_frame_done, dma_frame_done_tag;

  logic [Clients-1:0] rd_req_valid;
  logic [Clients-1:0] rd_req_ready;
  logic [Clients*32-1:0] rd_req_addr;
  logic [Clients-1:0] rd_beat_valid;
  logic [127:0] rd_beat_data;
  logic [1:0] rd_beat_index;

  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid, awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast, wvalid, wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid, bready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid, arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast, rvalid, rready;

  gsn_dma #(
      .IMG_WIDTH (Width),
      .IMG_HEIGHT(Height)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
      .map_valid         (map_valid),
      .map_word          (map_word),
      .map_row           (map_row),
      .map_col           (map_col),
      .map_tag           (map_tag),
      .rd_req_valid      (rd_req_valid),
      .rd_req_ready      (rd_req_ready),
      .rd_req_addr       (rd_req_addr),
      .rd_beat_valid     (rd_beat_valid),
      .rd_beat_data      (rd_beat_data),
      .rd_beat_index     (rd_beat_index),
      .dma_drop          (dma_drop),
      .dma_write_error   (dma_write_error),
      .dma_read_error    (dma_read_error),
      .dma_frame_done    (dma_frame_done),
      .dma_frame_done_tag(dma_frame_done_tag),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awlock      (awlock),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_awqos       (awqos),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arlock      (arlock),
      .m_axi_arcache     (arcache),
      .m_axi_arprot      (arprot),
      .m_axi_arqos       (arqos),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (arready),
      .m_axi_rid         (rid),
      .m_axi_rdata       (rdata),
      .m_axi_rresp       (rresp),
      .m_axi_rlast       (rlast),
      .m_axi_rvalid      (rvalid),
      .m_axi_rready      (rready)
  );

  // The AXI checker is bound to gsn_top in the full build, so it is placed
  // here by hand, with the read-client vectors of the unit.
  gsn_axi_checker u_axi_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .awid         (awid),
      .awaddr       (awaddr),
      .awlen        (awlen),
      .awsize       (awsize),
      .awburst      (awburst),
      .awlock       (awlock),
      .awcache      (awcache),
      .awprot       (awprot),
      .awqos        (awqos),
      .awvalid      (awvalid),
      .awready      (awready),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .wlast        (wlast),
      .wvalid       (wvalid),
      .wready       (wready),
      .bid          (bid),
      .bresp        (bresp),
      .bvalid       (bvalid),
      .bready       (bready),
      .arid         (arid),
      .araddr       (araddr),
      .arlen        (arlen),
      .arsize       (arsize),
      .arburst      (arburst),
      .arlock       (arlock),
      .arcache      (arcache),
      .arprot       (arprot),
      .arqos        (arqos),
      .arvalid      (arvalid),
      .arready      (arready),
      .rid          (rid),
      .rdata        (rdata),
      .rresp        (rresp),
      .rlast        (rlast),
      .rvalid       (rvalid),
      .rready       (rready),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat_data (rd_beat_data),
      .rd_beat_index(rd_beat_index)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

  // Data of beat k of the burst at addr, as the memory returns it
  function automatic logic [127:0] beat_pattern(input logic [31:0] addr, input int beat, input logic [3:0] id);
    logic [31:0] beat_addr;
    beat_addr = addr + 32'(beat * 16);
    return {beat_addr, ~beat_addr, beat_addr ^ 32'h5A5A_0000, 28'h0C0FFEE, id};
  endfunction

  always @(posedge clk) cycle++;

  // Read memory
  // Bursts wait in one queue per ID until their latency has passed. Beats of
  // different IDs interleave at random, as AXI4 allows.
  typedef struct {
    logic [31:0] addr;
    int due;
    bit error;
  } burst_t;

  burst_t read_queue[4][$];
  int read_beat[4];
  int ar_ready_pct = 100;
  int r_gap_pct = 0;
  int latency_min = 1;
  int latency_max = 1;
  bit error_next = 1'b0;
  int error_beats_sent = 0;
  int ar_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= 4'd0;
      rdata <= '0;
      rresp <= 2'd0;
      rlast <= 1'b0;
      for (int id = 0; id < 4; id++) begin
        read_queue[id].delete();
        read_beat[id] = 0;
      end
    end else begin
      int ready_ids[$];
      ready_ids.delete();
      arready <= ($urandom_range(99) < ar_ready_pct);

      if (arvalid && arready) begin
        burst_t burst;
        burst.addr = araddr;
        burst.due = cycle + int'($urandom_range(latency_max, latency_min));
        burst.error = error_next;
        error_next = 1'b0;
        read_queue[arid[1:0]].push_back(burst);
        ar_count++;
      end

      // rready is high out of reset, so every beat shown is taken
      rvalid <= 1'b0;
      for (int id = 1; id < 4; id++)
      if (read_queue[id].size() > 0 && read_queue[id][0].due <= cycle) ready_ids.push_back(id);
      if (ready_ids.size() > 0 && $urandom_range(99) >= r_gap_pct) begin
        int id;
        burst_t burst;
        id = ready_ids[$urandom_range(ready_ids.size() - 1)];
        burst = read_queue[id][0];
        rvalid <= 1'b1;
        rid <= 4'(id);
        rdata <= beat_pattern(burst.addr, read_beat[id], 4'(id));
        rlast <= (read_beat[id] == 3);
        rresp <= (burst.error && read_beat[id] == 2) ? 2'b10 : 2'b00;
        if (burst.error && read_beat[id] == 2) error_beats_sent++;
        if (read_beat[id] == 3) begin
          read_beat[id] = 0;
          void'(read_queue[id].pop_front());
        end else begin
          read_beat[id]++;
        end
      end
    end
  end

  // Outstanding reads at the port
  int reads_open = 0;
  int reads_open_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open = 0;
    end else begin
      if (rready !== 1'b1) fail("rready low out of reset");
      reads_open += int'(arvalid && arready) - int'(rvalid && rready && rlast);
      if (reads_open > MaxReads) fail($sformatf("%0d reads outstanding", reads_open));
      if (reads_open > reads_open_max) reads_open_max = reads_open;
    end
  end

  // Read clients
  // A client reserves room for a burst before it raises its request, and frees
  // it a random time after the last beat has arrived.
  int capacity[Clients] = '{8, 8, 8};
  int request_pct[Clients] = '{0, 0, 0};
  int quota[Clients] = '{0, 0, 0};
  int reserved[Clients];
  int requested[Clients];
  int completed[Clients];
  int client_beat[Clients];
  logic [31:0] next_addr[Clients];
  logic [31:0] expected_addr[Clients][$];
  int free_at[Clients][$];
  int error_beats_seen = 0;
  int last_grid = GridR;
  bit kick[Clients] = '{0, 0, 0};
  int prev_grants = 0;
  int both_grid_grants = 0;
  logic [3:0] ar_order[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      // A kicked client holds a request through reset, so that it is seen in
      // the first cycle after reset
      for (int client = 0; client < Clients; client++) begin
        reserved[client] = int'(kick[client]);
        client_beat[client] = 0;
        expected_addr[client].delete();
        free_at[client].delete();
        rd_req_valid[client] <= kick[client];
        rd_req_addr[client*32+:32] <= next_addr[client];
      end
      last_grid = GridR;
    end else begin
      // Arbitration seen at the clients
      if ($countones(rd_req_ready) > 1) fail($sformatf("ready %b to several clients", rd_req_ready));
      if ((rd_req_ready & ~rd_req_valid) != '0) fail("ready without a request");
      if (rd_req_ready[Prev] && (rd_req_valid[GridL] || rd_req_valid[GridR]))
        fail("previous map granted while a grid asks");
      if (rd_req_valid[GridL] && rd_req_valid[GridR] && (rd_req_ready[GridL] || rd_req_ready[GridR])) begin
        both_grid_grants++;
        if (rd_req_ready[last_grid]) fail("a grid took two turns in a row");
      end
      if (rd_req_ready[GridL]) last_grid = GridL;
      if (rd_req_ready[GridR]) last_grid = GridR;
      if (rd_req_ready[Prev]) prev_grants++;

      for (int client = 0; client < Clients; client++) begin
        bit fire;
        fire = rd_req_valid[client] && rd_req_ready[client];
        if (fire) begin
          expected_addr[client].push_back(rd_req_addr[client*32+:32]);
          requested[client]++;
          next_addr[client] += 32'd64;
        end

        // Beats
        if (rd_beat_valid[client]) begin
          if (expected_addr[client].size() == 0) begin
            fail($sformatf("client %0d got a beat with no burst outstanding", client));
          end else begin
            logic [127:0] expected;
            expected = beat_pattern(expected_addr[client][0], client_beat[client], ClientId[client]);
            if (32'(rd_beat_index) != client_beat[client])
              fail($sformatf("client %0d beat index %0d, expected %0d", client, rd_beat_index, client_beat[client]));
            if (rd_beat_data !== expected)
              fail($sformatf("client %0d burst %h beat %0d data %h, expected %h", client,
                             expected_addr[client][0], client_beat[client], rd_beat_data, expected));
            if (dma_read_error) error_beats_seen++;
            if (client_beat[client] == 3) begin
              client_beat[client] = 0;
              void'(expected_addr[client].pop_front());
              completed[client]++;
              free_at[client].push_back(cycle + int'($urandom_range(40)));
            end else begin
              client_beat[client]++;
            end
          end
        end

        // Room comes back once the client has used a burst
        while (free_at[client].size() > 0 && free_at[client][0] <= cycle) begin
          void'(free_at[client].pop_front());
          reserved[client]--;
        end

        // Next request, with its room reserved first
        if (!rd_req_valid[client] || fire) begin
          if (quota[client] > 0 && reserved[client] < capacity[client] &&
              $urandom_range(99) < request_pct[client]) begin
            reserved[client]++;
            quota[client]--;
            rd_req_valid[client] <= 1'b1;
            rd_req_addr[client*32+:32] <= next_addr[client];
          end else begin
            rd_req_valid[client] <= 1'b0;
          end
        end
      end

      if ($countones(rd_beat_valid) > 1) fail($sformatf("beat to several clients %b", rd_beat_valid));
      if (dma_read_error && rd_beat_valid == '0) fail("read error without a beat");
      if (arvalid && arready) ar_order.push_back(arid);
    end
  end

  // Map writes
  logic [7:0] memory[int unsigned];
  int unsigned aw_queue[$];
  logic [127:0] w_data_queue[$];
  logic [15:0] w_strb_queue[$];
  int unsigned b_pending;
  int drops = 0;
  int done_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= 2'd0;
      bid <= 4'd0;
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      b_pending = 0;
    end else begin
      awready <= 1'b1;
      wready <= 1'b1;
      if (awvalid && awready) aw_queue.push_back(awaddr);
      if (wvalid && wready) begin
        w_data_queue.push_back(wdata);
        w_strb_queue.push_back(wstrb);
      end
      while (aw_queue.size() > 0 && w_data_queue.size() >= 4) begin
        for (int beat = 0; beat < 4; beat++) begin
          logic [127:0] data;
          logic [ 15:0] strb;
          data = w_data_queue.pop_front();
          strb = w_strb_queue.pop_front();
          for (int lane = 0; lane < 16; lane++)
          if (strb[lane]) memory[aw_queue[0]+beat*16+lane] = data[lane*8+:8];
        end
        void'(aw_queue.pop_front());
        b_pending++;
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_pending > 0) begin
        bvalid <= 1'b1;
        b_pending--;
      end
      if (dma_drop) drops++;
      if (dma_frame_done) done_count++;
    end
  end

  task automatic send_frame(input int seed);
    for (int row = 0; row < Height; row++) begin
      for (int col = 0; col < Width; col++) begin
        map_valid <= 1'b1;
        map_word <= seed * 65536 + row * 256 + col;
        map_row <= row[11:0];
        map_col <= col[11:0];
        map_tag <= 1'b0;
        @(posedge clk);
      end
    end
    map_valid <= 1'b0;
  endtask

  task automatic check_frame(input int seed);
    int wrong = 0;
    for (int row = 0; row < Height; row++)
    for (int col = 0; col < Width; col++) begin
      int unsigned addr;
      logic [31:0] seen;
      addr = MapBase + row * Pitch + col * 4;
      seen = memory.exists(addr) ? {memory[addr+3], memory[addr+2], memory[addr+1], memory[addr]} : 'x;
      if (seen !== 32'(seed * 65536 + row * 256 + col)) wrong++;
    end
    if (wrong != 0) fail($sformatf("%0d map words missing or wrong", wrong));
  endtask

  // Waits until every client has all its bursts back, or fails
  task automatic wait_reads(input int limit);
    int waited = 0;
    while (waited < limit) begin
      bit idle;
      idle = 1'b1;
      for (int client = 0; client < Clients; client++)
      if (quota[client] != 0 || rd_req_valid[client] || expected_addr[client].size() != 0) idle = 1'b0;
      if (idle) break;
      @(posedge clk);
      waited++;
    end
    if (waited == limit) fail("reads did not finish (watchdog)");
  endtask

  task automatic wait_open(input int count);
    int waited = 0;
    while (reads_open < count && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (reads_open < count) fail($sformatf("never %0d reads open (watchdog)", count));
  endtask

  task automatic run_reads(input int bursts, input int pct);
    for (int client = 0; client < Clients; client++) begin
      quota[client] = bursts;
      request_pct[client] = pct;
    end
  endtask

  function automatic int total_completed();
    return completed[GridL] + completed[GridR] + completed[Prev];
  endfunction

  initial begin
    int count_before;
    process::self().srandom(11);
    cfg_bank0 = '0;
    cfg_bank1 = '0;
    cfg_bank0[`GSN_CFG_MAP_EN] = 1'b1;
    cfg_bank0[`GSN_CFG_MAP_BASE] = MapBase;
    map_valid = 1'b0;
    map_word = '0;
    map_row = '0;
    map_col = '0;
    map_tag = 1'b0;
    for (int client = 0; client < Clients; client++) begin
      next_addr[client] = ClientBase[client];
      requested[client] = 0;
      completed[client] = 0;
    end

    // Ports refuse transfers in reset, and take requests in the first cycle
    for (int client = 0; client < Clients; client++) kick[client] = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (rd_req_valid != '1) fail("kicked requests not raised");
      if (rd_req_ready != '0 || arvalid || rready || bready || rd_beat_valid != '0)
        fail("port active in reset");
    end
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    for (int client = 0; client < Clients; client++) kick[client] = 1'b0;
    if (rd_req_ready != 3'b001) fail($sformatf("first cycle after reset: ready %b, 001 expected", rd_req_ready));

    // Short latency, AR backpressure and R gaps, map writes alongside
    ar_ready_pct = 60;
    r_gap_pct = 30;
    latency_min = 2;
    latency_max = 40;
    run_reads(120, 70);
    fork
      send_frame(1);
      wait_reads(20000);
    join
    repeat (100) @(posedge clk);
    check_frame(1);
    $display("short latency: %0d bursts back, at most %0d open", total_completed(), reads_open_max);

    // Latency up to 400, enough room to reach the limit
    memory.delete();
    reads_open_max = 0;
    ar_ready_pct = 80;
    r_gap_pct = 10;
    latency_min = 300;
    latency_max = 400;
    run_reads(60, 100);
    fork
      send_frame(2);
      wait_reads(40000);
    join
    repeat (100) @(posedge clk);
    check_frame(2);
    $display("latency 400: %0d bursts back, at most %0d open", total_completed(), reads_open_max);
    if (reads_open_max != MaxReads) fail($sformatf("the read limit was never reached (%0d)", reads_open_max));

    // Reads at the limit, then AR held off: a full-rate frame must still be written
    memory.delete();
    drops = 0;
    count_before = done_count;
    latency_min = 400;
    latency_max = 400;
    ar_ready_pct = 100;
    run_reads(8, 100);
    wait_open(MaxReads);
    ar_ready_pct = 0;
    send_frame(3);
    repeat (100) @(posedge clk);
    if (drops != 0) fail($sformatf("%0d map words dropped while reads wait", drops));
    if (done_count != count_before + 1) fail("frame not done while reads wait");
    check_frame(3);
    ar_ready_pct = 100;
    wait_reads(20000);

    // Arbitration order with every client asking at once
    latency_min = 1;
    latency_max = 4;
    repeat (60) @(posedge clk);
    ar_ready_pct = 0;
    ar_order.delete();
    quota[GridL] = 6;
    quota[GridR] = 6;
    quota[Prev] = 4;
    repeat (20) @(posedge clk);
    ar_ready_pct = 100;
    wait_reads(20000);
    begin
      string order;
      order = "";
      foreach (ar_order[index]) order = {order, $sformatf("%0d", ar_order[index])};
      $display("AR order with all clients asking: %s", order);
      if (ar_order.size() != 16) fail("arbitration run lost a burst");
      else begin
        for (int index = 1; index < 12; index++)
        if (ar_order[index] == ar_order[index-1]) fail("grids did not alternate");
        for (int index = 0; index < 12; index++) if (ar_order[index] == `GSN_AXI_ID_PREV) fail("previous map before a grid");
      end
    end

    // RRESP error on beat 2 of one burst: data passed on, one pulse
    latency_min = 2;
    latency_max = 40;
    error_next = 1'b1;
    run_reads(8, 100);
    wait_reads(20000);
    if (error_beats_sent != 1) fail("the error burst was not returned");
    if (error_beats_seen != 1) fail($sformatf("%0d read error pulses with a beat, 1 expected", error_beats_seen));

    // Reset with reads in flight, and a request in the first cycle after it
    latency_min = 50;
    latency_max = 100;
    run_reads(40, 100);
    wait_open(10);
    $display("reset with %0d reads open", reads_open);
    rst_n <= 1'b0;
    for (int client = 0; client < Clients; client++) quota[client] = 0;
    kick[GridR] = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (rd_req_ready != '0 || arvalid || rready || bready || awvalid || wvalid || rd_beat_valid != '0)
        fail("port active in reset");
    end
    count_before = completed[GridR];
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    kick[GridR] = 1'b0;
    if (!rd_req_valid[GridR] || !rd_req_ready[GridR]) fail("request in the first cycle after reset refused");
    wait_reads(2000);
    if (completed[GridR] != count_before + 1) fail("burst after reset did not come back");

    for (int client = 0; client < Clients; client++)
      $display("client %0d: %0d bursts asked, %0d came back", client, requested[client], completed[client]);
    $display("%0d grants with both grids asking, %0d grants of the previous map", both_grid_grants, prev_grants);
    if (both_grid_grants == 0 || prev_grants == 0) fail("arbitration cases not reached");

    if (errors == 0) $display("PASS tb_gsn_dma_read");
    else $display("FAIL tb_gsn_dma_read: %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
