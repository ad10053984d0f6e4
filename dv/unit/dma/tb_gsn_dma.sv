// Unit testbench of the map write path of gsn_dma

`include "gsn_defs.vh"

module tb_gsn_dma;

  localparam int Width = 40;
  localparam int Height = 3;
  localparam int Pitch = ((Width * 4 + 63) / 64) * 64;
  localparam logic [31:0] Base0 = 32'h0001_0000;
  localparam logic [31:0] Base1 = 32'h0004_0000;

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
  logic arvalid;

  gsn_dma #(
      .IMG_WIDTH (Width),
      .IMG_HEIGHT(Height)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .map_valid(map_valid),
      .map_word(map_word),
      .map_row(map_row),
      .map_col(map_col),
      .map_tag(map_tag),
      .rd_req_valid(3'b000),
      .rd_req_ready(),
      .rd_req_addr(96'd0),
      .rd_beat_valid(),
      .rd_beat_data(),
      .rd_beat_index(),
      .dma_drop(dma_drop),
      .dma_write_error(dma_write_error),
      .dma_read_error(dma_read_error),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_tag(dma_frame_done_tag),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock(awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awqos(awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock(arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arqos(arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid(4'd0),
      .m_axi_rdata(128'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready()
  );

  // Memory model
  logic [7:0] memory[int unsigned];
  int unsigned aw_queue[$];
  logic [127:0] w_data_queue[$];
  logic [15:0] w_strb_queue[$];
  int unsigned b_pending;
  int unsigned w_beat;
  int unsigned b_delay;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  bit b_error_next = 1'b0;
  int errors = 0;
  int drops = 0;
  int done_count = 0;
  int write_errors = 0;
  int last_done_tag = -1;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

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

      // W may lead its address, so beats wait in a queue until both are there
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
      if ((!bvalid || bready) && b_pending > 0 && $urandom_range(3) == 0) begin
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
      if (arvalid) fail("read issued");
    end
  end

  // Stream of one frame
  task automatic send_frame(input logic tag, input int seed, input int gap);
    for (int row = 0; row < Height; row++) begin
      for (int col = 0; col < Width; col++) begin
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

  function automatic int check_frame(input logic [31:0] base, input int seed, input bit expect_all);
    int missing = 0;
    for (int row = 0; row < Height; row++)
    for (int col = 0; col < Width; col++) begin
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
    // Bytes beyond each row inside the pitch must never be written
    for (int row = 0; row < Height; row++)
    for (int offset = Width * 4; offset < Pitch; offset++)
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

  initial begin
    int missing;
    process::self().srandom(7);
    cfg_bank0 = '0;
    cfg_bank1 = '0;
    cfg_bank0[`GSN_CFG_MAP_EN] = 1'b1;
    cfg_bank0[`GSN_CFG_MAP_BASE] = Base0;
    cfg_bank1[`GSN_CFG_MAP_EN] = 1'b1;
    cfg_bank1[`GSN_CFG_MAP_BASE] = Base1;
    map_valid = 1'b0;
    map_word = '0;
    map_row = '0;
    map_col = '0;
    map_tag = 1'b0;
    repeat (5) @(posedge clk);
    if (bready || awvalid || wvalid) fail("port active in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    // Clean frame, random backpressure
    aw_ready_pct = 60;
    w_ready_pct = 50;
    send_frame(1'b0, 1, 1);
    wait_done(1);
    void'(check_frame(Base0, 1, 1'b1));
    if (drops != 0) fail("drops on a clean frame");
    if (last_done_tag != 0) fail("done tag");

    // Second bank, words every cycle
    memory.delete();
    send_frame(1'b1, 2, 0);
    wait_done(2);
    void'(check_frame(Base1, 2, 1'b1));
    if (last_done_tag != 1) fail("done tag of bank 1");

    // W held off: the buffer fills and whole blocks are dropped
    memory.delete();
    drops = 0;
    w_ready_pct = 0;
    fork
      send_frame(1'b0, 3, 1);
      begin
        repeat (Width * Height) @(posedge clk);
        w_ready_pct = 100;
      end
    join
    wait_done(3);
    missing = check_frame(Base0, 3, 1'b0);
    if (missing == 0) fail("no word dropped with W held off");
    $display("held-off W: %0d words dropped and counted %0d", missing, drops);
    if (missing != drops) fail($sformatf("%0d words missing, %0d drops counted", missing, drops));

    // BRESP error
    b_error_next = 1'b1;
    memory.delete();
    send_frame(1'b1, 4, 1);
    wait_done(4);
    if (write_errors != 1) fail($sformatf("write errors %0d", write_errors));

    // MAP_EN clear: nothing written
    cfg_bank0[`GSN_CFG_MAP_EN] = 1'b0;
    memory.delete();
    send_frame(1'b0, 5, 1);
    repeat (200) @(posedge clk);
    if (memory.size() != 0) fail("write with MAP_EN clear");

    if (errors == 0) $display("PASS tb_gsn_dma");
    else $display("FAIL tb_gsn_dma: %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
