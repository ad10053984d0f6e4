// gsn_dma with its AXI checker, a map-word source and a memory for both channels
`include "gsn_defs.vh"

module gsn_dma_harness #(
    parameter int IMG_WIDTH  = 40,
    parameter int IMG_HEIGHT = 3
) (
    output logic                                     clk,
    input  logic                                     rst_n,
    input  logic [              `GSN_RD_CLIENTS-1:0] rd_req_valid,
    output logic [              `GSN_RD_CLIENTS-1:0] rd_req_ready,
    input  logic [`GSN_RD_CLIENTS*`GSN_AXI_ADDR_W-1:0] rd_req_addr,
    output logic [              `GSN_RD_CLIENTS-1:0] rd_beat_valid,
    output logic [              `GSN_AXI_DATA_W-1:0] rd_beat_data,
    output logic [               `GSN_RD_BEAT_W-1:0] rd_beat_index
);

  localparam int Pitch = ((IMG_WIDTH * 4 + 63) / 64) * 64;
  localparam int MaxReads = `GSN_AXI_MAX_READS;
  localparam int GridEyeReads = `GSN_AXI_GRID_EYE_READS;
  localparam int PrevReads = `GSN_AXI_PREV_READS;

  logic [`GSN_CFG_W-1:0] cfg_bank0 = '0;
  logic [`GSN_CFG_W-1:0] cfg_bank1 = '0;
  logic dma_drop, dma_write_error, dma_read_error, dma_frame_done, dma_frame_done_tag;

  logic map_valid = 1'b0;
  logic [31:0] map_word = '0;
  logic [11:0] map_row = '0;
  logic [11:0] map_col = '0;
  logic map_tag = 1'b0;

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
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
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

  // Clock and cycle count of the testbench
  int errors = 0;
  int cycle = 0;

  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

  // Read data
  // Every word carries its own address, and the top nibble the ID it was read
  // with, so a client can check both the word and its routing.
  function automatic logic [127:0] beat_pattern(input logic [31:0] addr, input int beat,
                                                input logic [3:0] id);
    logic [127:0] data;
    for (int lane = 0; lane < 4; lane++) begin
      data[32*lane+:32] = (addr + 32'(16 * beat + 4 * lane)) ^ {id, 28'd0};
    end
    return data;
  endfunction

  // Write memory
  // W may lead its address, so beats wait in a queue until both are there.
  logic [7:0] memory[int unsigned];
  int unsigned aw_queue[$];
  logic [127:0] w_data_queue[$];
  logic [15:0] w_strb_queue[$];
  int unsigned b_pending;
  int unsigned w_beat;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_hold_pct = 0;
  bit b_error_next = 1'b0;
  int drops = 0;
  int done_count = 0;
  int write_errors = 0;
  int last_done_tag = -1;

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
      w_beat = 0;
    end else begin
      awready <= ($urandom_range(99) < aw_ready_pct);
      wready <= ($urandom_range(99) < w_ready_pct);

      if (awvalid && awready) begin
        if (awaddr[5:0] != 0) fail($sformatf("unaligned burst %h", awaddr));
        if (awlen != 3 || awsize != 4 || awburst != 1) fail("burst shape");
        if (awid != 0 || awcache != 4'b0011 || awlock || awprot != 0 || awqos != 0)
          fail("fixed AW fields");
        aw_queue.push_back(awaddr);
      end

      if (wvalid && wready) begin
        if (wlast != (w_beat == 3)) fail("wlast position");
        w_data_queue.push_back(wdata);
        w_strb_queue.push_back(wstrb);
        w_beat = (w_beat + 1) % 4;
      end
      while (aw_queue.size() > 0 && w_data_queue.size() >= 4) begin
        for (int beat = 0; beat < 4; beat++) begin
          logic [127:0] data;
          logic [15:0] strb;
          data = w_data_queue.pop_front();
          strb = w_strb_queue.pop_front();
          for (int lane = 0; lane < 16; lane++)
          if (strb[lane]) memory[aw_queue[0]+beat*16+lane] = data[lane*8+:8];
        end
        void'(aw_queue.pop_front());
        b_pending++;
      end

      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_pending > 0 && $urandom_range(99) >= b_hold_pct) begin
        bvalid <= 1'b1;
        bresp <= b_error_next ? 2'b10 : 2'b00;
        b_error_next = 1'b0;
        b_pending--;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_drop) drops++;
      if (dma_write_error) write_errors++;
      if (dma_frame_done) begin
        done_count++;
        last_done_tag = int'(dma_frame_done_tag);
        if (b_pending != 0 || bvalid) fail("frame done before the last B response");
      end
    end
  end

  // Read memory
  // Bursts wait in one queue per ID until their latency has passed, and the
  // IDs set in hold_ids return nothing until it is cleared. Beats of different
  // IDs interleave at random, as AXI4 allows.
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
  bit [3:0] hold_ids = 4'd0;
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
      if (read_queue[id].size() > 0 && read_queue[id][0].due <= cycle && !hold_ids[id]) ready_ids.push_back(id);
      if (ready_ids.size() > 0 && $urandom_range(99) >= r_gap_pct) begin
        int id;
        burst_t burst;
        id = ready_ids[$urandom_range(ready_ids.size()-1)];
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

  // Outstanding reads at the port, in total and per ID
  int reads_open = 0;
  int reads_open_max = 0;
  int id_open[4] = '{0, 0, 0, 0};
  int id_open_max[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open = 0;
      foreach (id_open[id]) id_open[id] = 0;
    end else begin
      if (rready !== 1'b1) fail("rready low out of reset");
      reads_open += int'(arvalid && arready) - int'(rvalid && rready && rlast);
      if (reads_open > MaxReads) fail($sformatf("%0d reads outstanding", reads_open));
      if (reads_open > reads_open_max) reads_open_max = reads_open;
      for (int id = 1; id < 4; id++) begin
        id_open[id] += int'(arvalid && arready && arid == 4'(id)) - int'(rvalid && rready && rlast && rid == 4'(id));
        if (id_open[id] > (4'(id) == `GSN_AXI_ID_PREV ? PrevReads : GridEyeReads))
          fail($sformatf("%0d reads of ID %0d outstanding", id_open[id], id));
        if (id_open[id] > id_open_max[id]) id_open_max[id] = id_open[id];
      end
    end
  end

  // Map words
  function automatic void set_map(input bit bank, input bit enable, input logic [31:0] base);
    if (bank) begin
      cfg_bank1[`GSN_CFG_MAP_EN]   = enable;
      cfg_bank1[`GSN_CFG_MAP_BASE] = base;
    end else begin
      cfg_bank0[`GSN_CFG_MAP_EN]   = enable;
      cfg_bank0[`GSN_CFG_MAP_BASE] = base;
    end
  endfunction

  // A word holds its seed, row and column, so a check can name the frame
  // that wrote it.
  task automatic send_frame(input logic tag, input int seed, input int gap);
    for (int row = 0; row < IMG_HEIGHT; row++) begin
      for (int col = 0; col < IMG_WIDTH; col++) begin
        map_valid <= 1'b1;
        map_word <= seed * 65536 + row * 256 + col;
        map_row <= row[11:0];
        map_col <= col[11:0];
        map_tag <= tag;
        @(posedge clk);
        if (gap > 0) begin
          map_valid <= 1'b0;
          repeat (gap) @(posedge clk);
        end
      end
    end
    map_valid <= 1'b0;
  endtask

  // Returns the words not written. A wrong word, a byte past a row's end or,
  // with expect_all, a missing word fails.
  function automatic int check_frame(input logic [31:0] base, input int seed, input bit expect_all);
    int missing = 0;
    for (int row = 0; row < IMG_HEIGHT; row++)
    for (int col = 0; col < IMG_WIDTH; col++) begin
      int unsigned addr;
      logic [31:0] expected;
      addr = base + row * Pitch + col * 4;
      expected = seed * 65536 + row * 256 + col;
      if (!memory.exists(addr)) begin
        missing++;
        if (expect_all) fail($sformatf("word (%0d,%0d) not written", col, row));
      end else begin
        logic [31:0] seen;
        seen = {memory[addr+3], memory[addr+2], memory[addr+1], memory[addr]};
        if (seen != expected) fail($sformatf("word (%0d,%0d) %h expected %h", col, row, seen, expected));
      end
    end
    for (int row = 0; row < IMG_HEIGHT; row++)
    for (int offset = IMG_WIDTH * 4; offset < Pitch; offset++)
    if (memory.exists(base + row * Pitch + offset)) fail("strobe past the row end");
    return missing;
  endfunction

  task automatic wait_done(input int expected_done);
    int timeout = 0;
    while (done_count < expected_done && timeout < 20000) begin
      @(posedge clk);
      timeout++;
    end
    if (done_count < expected_done) fail("frame done missing (watchdog)");
  endtask

  // Ports that must be quiet in reset
  function automatic bit ports_idle();
    return !(rd_req_ready != '0 || arvalid || rready || bready || awvalid || wvalid || rd_beat_valid != '0);
  endfunction

  // Pass line and exit status
  task automatic finish(input string name);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, errors);
    if (errors != 0) $fatal(1);
    $finish;
  endtask

endmodule
