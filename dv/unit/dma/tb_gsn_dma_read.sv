// Unit testbench of the read side of gsn_dma, with map writes alongside

`include "gsn_defs.vh"

module tb_gsn_dma_read #(
    parameter int IMG_WIDTH = 40
);

  localparam int Width = IMG_WIDTH;
  localparam int Height = 3;
  localparam int Clients = `GSN_RD_CLIENTS;
  localparam int MaxReads = `GSN_AXI_MAX_READS;
  localparam int GridReads = `GSN_AXI_GRID_READS;
  localparam int GridEyeReads = `GSN_AXI_GRID_EYE_READS;
  localparam int PrevReads = `GSN_AXI_PREV_READS;
  localparam int GridL = `GSN_RD_GRID_L;
  localparam int GridR = `GSN_RD_GRID_R;
  localparam int Prev = `GSN_RD_PREV;
  localparam logic [31:0] MapBase = 32'h0001_0000;
  localparam logic [31:0] ClientBase[Clients] = '{32'h1000_0000, 32'h2000_0000, 32'h3000_0000};
  localparam logic [3:0] ClientId[Clients] = '{`GSN_AXI_ID_GRID_L, `GSN_AXI_ID_GRID_R, `GSN_AXI_ID_PREV};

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
  int yield_grants = 0;
  int held[Clients] = '{0, 0, 0};
  int both_grid_grants = 0;
  int limit_waits[Clients] = '{0, 0, 0};
  logic [3:0] ar_order[$];
  int cap_waits = 0;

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
      foreach (held[client]) held[client] = 0;
    end else begin
      // Arbitration seen at the clients. A client at its own limit waits, and
      // a grid also waits while both grids hold GridReads. A grid that may go
      // goes before the previous map.
      begin
        int grid_held;
        bit below[Clients];
        bit under_cap[Clients];
        bit may[Clients];
        grid_held = held[GridL] + held[GridR];
        for (int client = 0; client < Clients; client++) begin
          below[client] = held[client] < (client == Prev ? PrevReads : GridEyeReads);
          under_cap[client] = client == Prev || grid_held < GridReads;
          may[client] = rd_req_valid[client] && below[client] && under_cap[client];
        end
        for (int client = 0; client < Clients; client++) begin
          if (rd_req_ready[client] && !below[client])
            bench.fail($sformatf("client %0d granted with %0d reads held", client, held[client]));
          if (rd_req_ready[client] && !under_cap[client])
            bench.fail($sformatf("grid %0d granted over its cap with %0d of the grids' %0d reads", client,
                                 held[client], grid_held));
          if (rd_req_valid[client] && !below[client]) limit_waits[client]++;
          if (rd_req_valid[client] && below[client] && !under_cap[client]) cap_waits++;
        end
        if ($countones(rd_req_ready) > 1) bench.fail($sformatf("ready %b to several clients", rd_req_ready));
        if ((rd_req_ready & ~rd_req_valid) != '0) bench.fail("ready without a request");
        if (rd_req_ready[Prev] && (may[GridL] || may[GridR]))
          bench.fail($sformatf("previous map granted over a grid below its cap, grids hold %0d and %0d",
                               held[GridL], held[GridR]));
        if (rd_req_ready[Prev] && (rd_req_valid[GridL] || rd_req_valid[GridR])) yield_grants++;
        if ((may[GridL] || may[GridR] || may[Prev]) && rd_req_ready == '0 && grid_held + held[Prev] < MaxReads &&
            (!bench.arvalid || bench.arready))
          bench.fail("a client may go, AR is free, and nothing was granted");
        if (may[GridL] && may[GridR] && (rd_req_ready[GridL] || rd_req_ready[GridR])) begin
          both_grid_grants++;
          if (rd_req_ready[last_grid]) bench.fail("a grid took two turns in a row");
        end
        for (int client = 0; client < Clients; client++)
          held[client] += int'(rd_req_ready[client]) -
              int'(bench.rvalid && bench.rlast && bench.rid == ClientId[client]);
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
            bench.fail($sformatf("client %0d got a beat with no burst outstanding", client));
          end else begin
            logic [127:0] expected;
            expected = bench.beat_pattern(expected_addr[client][0], client_beat[client], ClientId[client]);
            if (32'(rd_beat_index) != client_beat[client])
              bench.fail($sformatf("client %0d beat index %0d, expected %0d", client, rd_beat_index, client_beat[client]));
            if (rd_beat_data !== expected)
              bench.fail($sformatf("client %0d burst %h beat %0d data %h, expected %h", client,
                             expected_addr[client][0], client_beat[client], rd_beat_data, expected));
            if (bench.dma_read_error) error_beats_seen++;
            if (client_beat[client] == 3) begin
              client_beat[client] = 0;
              void'(expected_addr[client].pop_front());
              completed[client]++;
              free_at[client].push_back(bench.cycle + int'($urandom_range(40)));
            end else begin
              client_beat[client]++;
            end
          end
        end

        // Room comes back once the client has used a burst
        while (free_at[client].size() > 0 && free_at[client][0] <= bench.cycle) begin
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

      if ($countones(rd_beat_valid) > 1) bench.fail($sformatf("beat to several clients %b", rd_beat_valid));
      if (bench.dma_read_error && rd_beat_valid == '0) bench.fail("read error without a beat");
      if (bench.arvalid && bench.arready) ar_order.push_back(bench.arid);
    end
  end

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
    if (waited == limit) bench.fail("reads did not finish (watchdog)");
  endtask

  task automatic wait_open(input int count);
    int waited = 0;
    while (bench.reads_open < count && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (bench.reads_open < count) bench.fail($sformatf("never %0d reads open (watchdog)", count));
  endtask

  // Waits until every client but one has all its bursts back, or fails
  task automatic wait_others(input int slow, input int limit);
    int waited = 0;
    while (waited < limit) begin
      bit idle;
      idle = 1'b1;
      for (int client = 0; client < Clients; client++)
      if (client != slow && (quota[client] != 0 || rd_req_valid[client] || expected_addr[client].size() != 0))
        idle = 1'b0;
      if (idle) break;
      @(posedge clk);
      waited++;
    end
    if (waited == limit) bench.fail($sformatf("reads stalled behind the held reads of client %0d (watchdog)", slow));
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
    bench.set_map(1'b0, 1'b1, MapBase);
    for (int client = 0; client < Clients; client++) begin
      next_addr[client] = ClientBase[client];
      requested[client] = 0;
      completed[client] = 0;
    end

    // Ports refuse transfers in reset, and take requests in the first cycle
    for (int client = 0; client < Clients; client++) kick[client] = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (rd_req_valid != '1) bench.fail("kicked requests not raised");
      if (!bench.ports_idle()) bench.fail("port active in reset");
    end
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    for (int client = 0; client < Clients; client++) kick[client] = 1'b0;
    if (rd_req_ready != 3'b001) bench.fail($sformatf("first cycle after reset: ready %b, 001 expected", rd_req_ready));

    // Short latency, AR backpressure and R gaps, map writes alongside
    bench.ar_ready_pct = 60;
    bench.r_gap_pct = 30;
    bench.latency_min = 2;
    bench.latency_max = 40;
    run_reads(120, 70);
    fork
      bench.send_frame(1'b0, 1, 0);
      wait_reads(20000);
    join
    repeat (100) @(posedge clk);
    void'(bench.check_frame(MapBase, 1, 1'b1));
    $display("short latency: %0d bursts back, at most %0d open", total_completed(), bench.reads_open_max);

    // Latency up to 400, enough room to reach the limit. The grids stop at 3
    // together, so the previous map needs room for its own 13.
    bench.memory.delete();
    capacity[Prev] = PrevReads;
    bench.reads_open_max = 0;
    bench.ar_ready_pct = 80;
    bench.r_gap_pct = 10;
    bench.latency_min = 300;
    bench.latency_max = 400;
    run_reads(60, 100);
    fork
      bench.send_frame(1'b0, 2, 0);
      wait_reads(40000);
    join
    repeat (100) @(posedge clk);
    void'(bench.check_frame(MapBase, 2, 1'b1));
    $display("latency 400: %0d bursts back, at most %0d open", total_completed(), bench.reads_open_max);
    if (bench.reads_open_max != MaxReads) bench.fail($sformatf("the read limit was never reached (%0d)", bench.reads_open_max));
    capacity[Prev] = 8;

    // Reads at the limit, then AR held off: a full-rate frame must still be written.
    // The previous map is busy throughout, so the grids stop at their cap and
    // the previous map takes the other 13.
    bench.memory.delete();
    bench.drops = 0;
    count_before = bench.done_count;
    bench.latency_min = 400;
    bench.latency_max = 400;
    bench.ar_ready_pct = 100;
    capacity[Prev] = PrevReads;
    run_reads(8, 100);
    quota[Prev] = MaxReads - GridReads;
    wait_open(MaxReads);
    bench.ar_ready_pct = 0;
    bench.send_frame(1'b0, 3, 0);
    repeat (100) @(posedge clk);
    if (bench.drops != 0) bench.fail($sformatf("%0d map words dropped while reads wait", bench.drops));
    if (bench.done_count != count_before + 1) bench.fail("frame not done while reads wait");
    void'(bench.check_frame(MapBase, 3, 1'b1));
    bench.ar_ready_pct = 100;
    wait_reads(20000);
    capacity[Prev] = 8;

    // Arbitration order with every client asking at once. No read completes
    // during the run, so the grids take their share, the previous map takes
    // all it asks for, and the grids take the rest in turn.
    bench.latency_min = 400;
    bench.latency_max = 400;
    repeat (60) @(posedge clk);
    bench.ar_ready_pct = 0;
    ar_order.delete();
    quota[GridL] = 6;
    quota[GridR] = 6;
    quota[Prev] = 4;
    repeat (20) @(posedge clk);
    bench.ar_ready_pct = 100;
    wait_reads(20000);
    begin
      string order;
      order = "";
      foreach (ar_order[index]) order = {order, $sformatf("%0d", ar_order[index])};
      $display("AR order with all clients asking: %s", order);
      if (ar_order.size() != 16) bench.fail("arbitration run lost a burst");
      else begin
        for (int index = 0; index < 16; index++) begin
          bit prev_turn;
          prev_turn = index >= GridReads && index < GridReads + 4;
          if ((ar_order[index] == `GSN_AXI_ID_PREV) != prev_turn)
            bench.fail($sformatf("AR %0d has ID %0d", index, ar_order[index]));
          if (!prev_turn && index > 0 && ar_order[index] != `GSN_AXI_ID_PREV &&
              ar_order[index] == ar_order[index == GridReads + 4 ? GridReads - 1 : index - 1])
            bench.fail("grids did not alternate");
        end
      end
    end
    bench.latency_min = 1;
    bench.latency_max = 4;

    // One client's reads held by the memory. It stops at its own limit while
    // still asking, and the other two clients get every burst back meanwhile.
    bench.ar_ready_pct = 100;
    bench.r_gap_pct = 10;
    bench.latency_min = 20;
    bench.latency_max = 60;
    for (int slow = 0; slow < Clients; slow++) begin
      int limit;
      int done_before;
      int waits_before;
      limit = slow == Prev ? PrevReads : GridEyeReads;
      done_before = completed[slow];
      waits_before = limit_waits[slow];
      capacity[slow] = 2 * MaxReads;
      bench.hold_ids = 4'd1 << ClientId[slow];
      run_reads(3 * MaxReads, 100);
      quota[slow] = MaxReads;
      wait_others(slow, 20000);
      repeat (100) @(posedge clk);
      $display("client %0d held: %0d reads open, %0d cycles asking at its limit, %0d and %0d bursts of the others back",
               slow, bench.id_open[ClientId[slow][1:0]], limit_waits[slow] - waits_before,
               completed[(slow + 1) % Clients], completed[(slow + 2) % Clients]);
      if (bench.id_open[ClientId[slow][1:0]] != limit || completed[slow] != done_before)
        bench.fail($sformatf("held client %0d has %0d reads open and %0d back, %0d and none expected", slow,
                             bench.id_open[ClientId[slow][1:0]], completed[slow] - done_before, limit));
      if (!rd_req_valid[slow] || limit_waits[slow] - waits_before < 50)
        bench.fail($sformatf("held client %0d did not keep asking at its limit", slow));
      bench.hold_ids = 4'd0;
      wait_reads(20000);
      capacity[slow] = 8;
    end

    // RRESP error on beat 2 of one burst: data passed on, one pulse
    bench.latency_min = 2;
    bench.latency_max = 40;
    bench.error_next = 1'b1;
    run_reads(8, 100);
    wait_reads(20000);
    if (bench.error_beats_sent != 1) bench.fail("the error burst was not returned");
    if (error_beats_seen != 1) bench.fail($sformatf("%0d read error pulses with a beat, 1 expected", error_beats_seen));

    // Reset with reads in flight, and a request in the first cycle after it
    bench.latency_min = 50;
    bench.latency_max = 100;
    run_reads(40, 100);
    wait_open(10);
    $display("reset with %0d reads open", bench.reads_open);
    rst_n <= 1'b0;
    for (int client = 0; client < Clients; client++) quota[client] = 0;
    kick[GridR] = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (!bench.ports_idle()) bench.fail("port active in reset");
    end
    count_before = completed[GridR];
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    kick[GridR] = 1'b0;
    if (!rd_req_valid[GridR] || !rd_req_ready[GridR]) bench.fail("request in the first cycle after reset refused");
    wait_reads(2000);
    if (completed[GridR] != count_before + 1) bench.fail("burst after reset did not come back");

    for (int client = 0; client < Clients; client++)
      $display("client %0d: %0d bursts asked, %0d came back", client, requested[client], completed[client]);
    $display("%0d grants with both grids asking, %0d grants of the previous map, %0d of them while a grid asked",
             both_grid_grants, prev_grants, yield_grants);
    $display("%0d cycles with a grid waiting at its cap", cap_waits);
    if (both_grid_grants == 0 || prev_grants == 0 || yield_grants == 0 || cap_waits == 0)
      bench.fail("arbitration cases not reached");

    bench.finish("tb_gsn_dma_read");
  end

endmodule
