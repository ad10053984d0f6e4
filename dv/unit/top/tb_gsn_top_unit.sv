// Framing, acceptance and pacing test of gsn_top

`include "gsn_defs.vh"

module tb_gsn_top_unit;

  localparam int W = `GSN_IMG_WIDTH;
  localparam int H = `GSN_IMG_HEIGHT;
  localparam int D = `GSN_NUM_DISP;
  localparam int MAX_FRAMES = 16;
  localparam int RESET_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Test settings from the stimulus generator
  string dir;
  int expected_frames;
  int expected_errors;
  int pace_check;
  int expected_lag;
  int block_from;
  int block_to;
  int end_cycle;
  int ready_percent;
  int map_on;
  int failures = 0;

  // Cycles since the end of reset
  int cycle = -RESET_CYCLES;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic [15:0] left_tdata, right_tdata;
  logic left_tvalid, left_tready, left_tuser, left_tlast;
  logic right_tvalid, right_tready, right_tuser, right_tlast;
  logic [31:0] out_tdata;
  logic out_tvalid, out_tready, out_tuser, out_tlast;

  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;

  logic awready, wready, bvalid, arready, rvalid, rlast;
  logic [1:0] bresp, rresp;
  logic [3:0] bid, rid;
  logic [127:0] rdata;
  logic awvalid, wvalid, bready, arvalid, rready, wlast;
  logic [31:0] awaddr, araddr;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic [7:0] awlen, arlen;
  logic [3:0] awid, arid, awcache, arcache, awqos, arqos;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst;
  logic awlock, arlock;
  logic irq_done, irq_error;

  gsn_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_left_tdata  (left_tdata),
      .s_axis_left_tvalid (left_tvalid),
      .s_axis_left_tready (left_tready),
      .s_axis_left_tuser  (left_tuser),
      .s_axis_left_tlast  (left_tlast),
      .s_axis_right_tdata (right_tdata),
      .s_axis_right_tvalid(right_tvalid),
      .s_axis_right_tready(right_tready),
      .s_axis_right_tuser (right_tuser),
      .s_axis_right_tlast (right_tlast),
      .m_axis_out_tdata   (out_tdata),
      .m_axis_out_tvalid  (out_tvalid),
      .m_axis_out_tready  (out_tready),
      .m_axis_out_tuser   (out_tuser),
      .m_axis_out_tlast   (out_tlast),
      .m_axi_awid         (awid),
      .m_axi_awaddr       (awaddr),
      .m_axi_awlen        (awlen),
      .m_axi_awsize       (awsize),
      .m_axi_awburst      (awburst),
      .m_axi_awlock       (awlock),
      .m_axi_awcache      (awcache),
      .m_axi_awprot       (awprot),
      .m_axi_awqos        (awqos),
      .m_axi_awvalid      (awvalid),
      .m_axi_awready      (awready),
      .m_axi_wdata        (wdata),
      .m_axi_wstrb        (wstrb),
      .m_axi_wlast        (wlast),
      .m_axi_wvalid       (wvalid),
      .m_axi_wready       (wready),
      .m_axi_bid          (bid),
      .m_axi_bresp        (bresp),
      .m_axi_bvalid       (bvalid),
      .m_axi_bready       (bready),
      .m_axi_arid         (arid),
      .m_axi_araddr       (araddr),
      .m_axi_arlen        (arlen),
      .m_axi_arsize       (arsize),
      .m_axi_arburst      (arburst),
      .m_axi_arlock       (arlock),
      .m_axi_arcache      (arcache),
      .m_axi_arprot       (arprot),
      .m_axi_arqos        (arqos),
      .m_axi_arvalid      (arvalid),
      .m_axi_arready      (arready),
      .m_axi_rid          (rid),
      .m_axi_rdata        (rdata),
      .m_axi_rresp        (rresp),
      .m_axi_rlast        (rlast),
      .m_axi_rvalid       (rvalid),
      .m_axi_rready       (rready),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_paddr        (paddr),
      .s_apb_pwrite       (pwrite),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pwrite ? 4'hF : 4'h0),
      .s_apb_pprot        (3'd0),
      .s_apb_prdata       (prdata),
      .s_apb_pready       (pready),
      .s_apb_pslverr      (pslverr),
      .irq_done           (irq_done),
      .irq_error          (irq_error)
  );

  // AXI4 slave
  // Writes are taken at once and every burst gets OKAY after b_delay cycles.
  // Reads are never issued while the map is the identity.
  int b_delay;
  int aw_count = 0;
  int w_last_count = 0;
  int b_count = 0;
  int map_words = 0;
  int b_due[$];

  assign awready = 1'b1;
  assign wready = 1'b1;
  assign bresp = 2'b00;
  assign bid = 4'd0;
  assign arready = 1'b0;
  assign rvalid = 1'b0;
  assign rresp = 2'b00;
  assign rid = 4'd0;
  assign rdata = '0;
  assign rlast = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) begin
        map_words <= map_words + $countones(wstrb) / 4;
        if (wlast) begin
          w_last_count <= w_last_count + 1;
          b_due.push_back(cycle + b_delay);
        end
      end
      if (bvalid && bready) b_count <= b_count + 1;
      if ((!bvalid || bready) && b_due.size() != 0 && b_due[0] <= cycle &&
          b_count + (bvalid ? 1 : 0) < aw_count) begin
        bvalid <= 1'b1;
        void'(b_due.pop_front());
      end else if (bready) begin
        bvalid <= 1'b0;
      end
    end
  end

  // With the map on, a frame is done only once the B response of its last
  // burst is back, and every frame has H rows of ceil(W / 16) bursts.
  int done_count = 0;
  always @(posedge clk) begin
    if (rst_n && dut.frame_done) begin
      done_count++;
      if (map_on != 0 && b_count < done_count * H * ((W + 15) / 16)) begin
        $error("tb_gsn_top_unit: frame %0d done with %0d B responses back", done_count, b_count);
        failures++;
      end
    end
  end

  // APB
  // Driven at the falling edge like the sensors, so that back-to-back
  // transfers never race the rising edge.
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Sensors
  // Row-end handshake cycles per frame and row, for the pace check
  int left_row_end [MAX_FRAMES][H];
  int right_row_end[MAX_FRAMES][H];

  task automatic drive_eye(input string path, input bit right_eye);
    int file;
    int when, data, user, last;
    int frame = -1;
    int row = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_gsn_top_unit: cannot open %s", path);
    forever begin
      if ($fscanf(file, "%h %h %h %h", when, data, user, last) != 4)
        $fatal(1, "bad line in %s", path);
      if (when == 32'hFFFF_FFFF) break;
      // Beats change at the falling edge, where tready is settled, and move
      // at the next rising edge.
      @(negedge clk);
      while (cycle < when) begin
        if (right_eye) right_tvalid = 1'b0;
        else left_tvalid = 1'b0;
        @(negedge clk);
      end
      if (right_eye) begin
        right_tvalid = 1'b1;
        right_tdata  = data[15:0];
        right_tuser  = user[0];
        right_tlast  = last[0];
      end else begin
        left_tvalid = 1'b1;
        left_tdata  = data[15:0];
        left_tuser  = user[0];
        left_tlast  = last[0];
      end
      while (!(right_eye ? right_tready : left_tready)) @(negedge clk);
      @(posedge clk);
      if (user[0]) begin
        frame++;
        row = 0;
      end
      if (last[0] && frame >= 0 && frame < MAX_FRAMES && row < H) begin
        if (right_eye) right_row_end[frame][row] = cycle;
        else left_row_end[frame][row] = cycle;
        row++;
      end
    end
    @(negedge clk);
    if (right_eye) right_tvalid = 1'b0;
    else left_tvalid = 1'b0;
    $fclose(file);
  endtask

  task automatic drive_apb(input string path);
    int file;
    int when, addr, data;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_gsn_top_unit: cannot open %s", path);
    forever begin
      if ($fscanf(file, "%h %h %h", when, addr, data) != 3) $fatal(1, "bad line in %s", path);
      if (when == 32'hFFFF_FFFF) break;
      while (cycle < when) @(posedge clk);
      apb_write(addr[11:0], data);
    end
    $fclose(file);
  endtask

  // Output
  logic [7:0] expected[$];
  int out_pixels = 0;
  int out_row_end[MAX_FRAMES][H];
  int ready_seed;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tready <= 1'b0;
    end else begin
      out_tready <= !(cycle >= block_from && cycle < block_to) &&
          ($urandom_range(99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_tvalid && out_tready) begin
      int frame, row, col;
      frame = out_pixels / (W * H);
      row   = (out_pixels / W) % H;
      col   = out_pixels % W;
      if (out_pixels >= expected.size()) begin
        $error("tb_gsn_top_unit: output pixel %0d past the %0d expected", out_pixels,
               expected.size());
        failures++;
      end else if (out_tdata[31:24] != expected[out_pixels]) begin
        $error("tb_gsn_top_unit: frame %0d pixel (%0d, %0d) luma8 %02h, expected %02h", frame, col,
               row, out_tdata[31:24], expected[out_pixels]);
        failures++;
      end
      if (col == W - 1 && frame < MAX_FRAMES) out_row_end[frame][row] = cycle;
      out_pixels++;
    end
  end

  // Row lags as the register file sees them
  int lag_count = 0;
  always @(posedge clk) begin
    if (rst_n && dut.row_lag_valid) begin
      lag_count++;
      if (pace_check != 0 && dut.row_lag != expected_lag) begin
        $error("tb_gsn_top_unit: row lag %0d, expected 12P + PACE_CONST = %0d", dut.row_lag,
               expected_lag);
        failures++;
      end
    end
  end

  // Deadlines against the input
  // With the identity map and a constant line period, row y of a frame ends
  // exactly L = 12P + PACE_CONST after E(y), where E is taken at the input
  // ports and P = E(1) - E(0).
  task automatic check_pace();
    int offset = 0;
    for (int frame = 0; frame < expected_frames; frame++) begin
      int event_row[H];
      for (int row = 0; row < H; row++) begin
        event_row[row] = (left_row_end[frame][row] > right_row_end[frame][row]) ?
            left_row_end[frame][row] : right_row_end[frame][row];
      end
      for (int row = 0; row < H; row++) begin
        int gap = out_row_end[frame][row] - event_row[row] - expected_lag;
        if (frame == 0 && row == 0) begin
          offset = gap;
          $display("tb_gsn_top_unit: deadline offset %0d cycles", offset);
          if (gap < 0 || gap > 8) begin
            $error("tb_gsn_top_unit: first row ends %0d cycles past its deadline", gap);
            failures++;
          end
        end else if (gap != offset) begin
          $error("tb_gsn_top_unit: frame %0d row %0d ends %0d cycles off its deadline", frame, row,
                 gap - offset);
          failures++;
        end
      end
    end
  endtask

  initial begin
    logic [31:0] value;
    int file, luma;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_gsn_top_unit: +dir= missing");
    if (!$value$plusargs("frames=%d", expected_frames)) $fatal(1, "+frames= missing");
    if (!$value$plusargs("errors=%d", expected_errors)) $fatal(1, "+errors= missing");
    if (!$value$plusargs("pace_check=%d", pace_check)) pace_check = 0;
    if (!$value$plusargs("lag=%d", expected_lag)) expected_lag = 0;
    if (!$value$plusargs("block_from=%d", block_from)) block_from = 0;
    if (!$value$plusargs("block_to=%d", block_to)) block_to = 0;
    if (!$value$plusargs("end=%d", end_cycle)) $fatal(1, "+end= missing");
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("map=%d", map_on)) map_on = 0;
    if (!$value$plusargs("b_delay=%d", b_delay)) b_delay = 4;

    file = $fopen({dir, "/expect.hex"}, "r");
    if (file == 0) $fatal(1, "tb_gsn_top_unit: no expected output in %s", dir);
    while ($fscanf(file, "%h", luma) == 1) expected.push_back(luma[7:0]);
    $fclose(file);
    if (expected.size() != expected_frames * W * H)
      $fatal(1, "tb_gsn_top_unit: expected file size");

    left_tvalid = 1'b0;
    right_tvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    left_tdata = '0;
    right_tdata = '0;
    left_tuser = 1'b0;
    right_tuser = 1'b0;
    left_tlast = 1'b0;
    right_tlast = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    fork
      drive_eye({dir, "/left.hex"}, 1'b0);
      drive_eye({dir, "/right.hex"}, 1'b1);
      drive_apb({dir, "/apb.hex"});
    join

    while (cycle < end_cycle && out_pixels < expected.size()) @(posedge clk);
    repeat (200 + b_delay) @(posedge clk);

    if (out_pixels != expected.size()) begin
      $error("tb_gsn_top_unit: %0d output pixels, expected %0d", out_pixels, expected.size());
      failures++;
    end
    if (lag_count != expected_frames * H) begin
      $error("tb_gsn_top_unit: %0d row lags reported, expected %0d", lag_count,
             expected_frames * H);
      failures++;
    end
    if (pace_check != 0) check_pace();

    apb_read(`GSN_REG_ERROR_STATUS, value);
    if (value != expected_errors) begin
      $error("tb_gsn_top_unit: ERROR_STATUS %04h, expected %04h", value, expected_errors);
      failures++;
    end
    apb_read(`GSN_REG_FRAME_COUNT, value);
    if (value != expected_frames) begin
      $error("tb_gsn_top_unit: FRAME_COUNT %0d, expected %0d", value, expected_frames);
      failures++;
    end
    apb_read(`GSN_REG_STATUS, value);
    if (value[3:2] != 2'd0) begin
      $error("tb_gsn_top_unit: %0d frames still in flight", value[3:2]);
      failures++;
    end
    if (map_on != 0 && map_words != expected_frames * W * H) begin
      $error("tb_gsn_top_unit: %0d map words written, expected %0d", map_words,
             expected_frames * W * H);
      failures++;
    end
    if (map_on == 0 && aw_count != 0) begin
      $error("tb_gsn_top_unit: %0d map bursts with the map off", aw_count);
      failures++;
    end
    if (pace_check != 0) begin
      apb_read(`GSN_REG_MAX_ROW_LAG, value);
      if (value != expected_lag) begin
        $error("tb_gsn_top_unit: MAX_ROW_LAG %0d, expected %0d", value, expected_lag);
        failures++;
      end
    end

    if (failures == 0)
      $display("tb_gsn_top_unit: PASS, %0d frames, %0d pixels", expected_frames, out_pixels);
    else $display("tb_gsn_top_unit: FAIL, %0d failures", failures);
    $finish;
  end

  // Time limit
  initial begin
    int limit;
    #1;
    limit = end_cycle + 200000;
    while (cycle < limit) @(posedge clk);
    $fatal(1, "tb_gsn_top_unit: no end by cycle %0d", limit);
  end

endmodule
