// gsn_top netlist leaving reset from unknown register contents

`timescale 1ns / 10ps

module tb_gate_reset;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 1000;
  localparam logic [31:0] ID_VALUE = 32'h47534E01;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n = 1'b0;

  // Inputs, idle and known from the start
  logic [15:0] s_axis_left_tdata = '0;
  logic s_axis_left_tvalid = 1'b0;
  logic s_axis_left_tuser = 1'b0;
  logic s_axis_left_tlast = 1'b0;
  logic [15:0] s_axis_right_tdata = '0;
  logic s_axis_right_tvalid = 1'b0;
  logic s_axis_right_tuser = 1'b0;
  logic s_axis_right_tlast = 1'b0;
  logic m_axis_out_tready = 1'b0;
  logic m_axi_awready = 1'b0;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic [11:0] s_apb_paddr = '0;
  logic s_apb_pwrite = 1'b0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;

  // Outputs
  wire s_axis_left_tready;
  wire s_axis_right_tready;
  wire [31:0] m_axis_out_tdata;
  wire m_axis_out_tvalid;
  wire m_axis_out_tuser;
  wire m_axis_out_tlast;
  wire [3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_awvalid;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq_done;
  wire irq_error;

  gsn_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_left_tdata  (s_axis_left_tdata),
      .s_axis_left_tvalid (s_axis_left_tvalid),
      .s_axis_left_tready (s_axis_left_tready),
      .s_axis_left_tuser  (s_axis_left_tuser),
      .s_axis_left_tlast  (s_axis_left_tlast),
      .s_axis_right_tdata (s_axis_right_tdata),
      .s_axis_right_tvalid(s_axis_right_tvalid),
      .s_axis_right_tready(s_axis_right_tready),
      .s_axis_right_tuser (s_axis_right_tuser),
      .s_axis_right_tlast (s_axis_right_tlast),
      .m_axis_out_tdata   (m_axis_out_tdata),
      .m_axis_out_tvalid  (m_axis_out_tvalid),
      .m_axis_out_tready  (m_axis_out_tready),
      .m_axis_out_tuser   (m_axis_out_tuser),
      .m_axis_out_tlast   (m_axis_out_tlast),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awqos        (m_axi_awqos),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arqos        (m_axi_arqos),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq_done           (irq_done),
      .irq_error          (irq_error)
  );

  // Control outputs
  // The specification holds the readies and valids low in reset, and the
  // others must be known.
  localparam int HELD = 9;
  localparam int OTHERS = 6;

  wire [HELD-1:0] held = {
    s_axis_left_tready,
    s_axis_right_tready,
    s_apb_pready,
    m_axi_bready,
    m_axi_rready,
    m_axis_out_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_arvalid
  };
  wire [OTHERS-1:0] others = {
    m_axis_out_tuser, m_axis_out_tlast, m_axi_wlast, s_apb_pslverr, irq_done, irq_error
  };

  string held_names[HELD] = '{
      "s_axis_left_tready",
      "s_axis_right_tready",
      "s_apb_pready",
      "m_axi_bready",
      "m_axi_rready",
      "m_axis_out_tvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_arvalid"
  };
  string other_names[OTHERS] = '{
      "m_axis_out_tuser",
      "m_axis_out_tlast",
      "m_axi_wlast",
      "s_apb_pslverr",
      "irq_done",
      "irq_error"
  };

  int errors = 0;
  int checks = 0;

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("GATE RESET ERROR t=%0t %s", $time, text);
  endtask

  // Every control output known, and in reset the readies and valids low
  task automatic check_controls(bit in_reset);
    for (int k = 0; k < HELD; k++) begin
      checks++;
      if ($isunknown(held[HELD-1-k])) error($sformatf("%s is unknown", held_names[k]));
      else if (in_reset && held[HELD-1-k] !== 1'b0) error($sformatf("%s is high in reset", held_names[k]));
    end
    for (int k = 0; k < OTHERS; k++) begin
      checks++;
      if ($isunknown(others[OTHERS-1-k])) error($sformatf("%s is unknown", other_names[k]));
    end
  endtask

  // One APB read, checked against the specification's reset value
  task automatic apb_read(logic [11:0] address, logic [31:0] expected);
    int waited;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_paddr = address;
    s_apb_penable = 1'b0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      #0.5;
      checks++;
      if ($isunknown(s_apb_pready)) begin
        error($sformatf("pready unknown in the read of %03h", address));
        break;
      end
      if (s_apb_pready) break;
      waited++;
      if (waited > 16) begin
        error($sformatf("no pready in 16 cycles for the read of %03h", address));
        break;
      end
    end
    checks++;
    if (s_apb_pready === 1'b1) begin
      if (s_apb_pslverr !== 1'b0) error($sformatf("pslverr %b in the read of %03h", s_apb_pslverr, address));
      else if (s_apb_prdata !== expected)
        error($sformatf("read of %03h gave %h, expected %h", address, s_apb_prdata, expected));
    end
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  initial begin
    int unknown;

    // Before the first edge some control output must be unknown, else the
    // run did not start from unknown register contents.
    #0.5;
    unknown = 0;
    for (int k = 0; k < HELD; k++) unknown += int'($isunknown(held[k]));
    for (int k = 0; k < OTHERS; k++) unknown += int'($isunknown(others[k]));
    $display("GATE RESET %0d of %0d control outputs unknown before the first edge", unknown, HELD + OTHERS);
    checks++;
    if (unknown == 0) error("every control output is known before the first edge");

    // Reset, judged from the third edge, when the units behind the reset
    // register have taken it too
    repeat (2) @(posedge clk);
    for (int cycle = 2; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls(1'b1);
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b1;

    // The first cycle out of reset: the streams and the read data are accepted
    @(posedge clk);
    #0.5;
    checks += 2;
    if (s_axis_left_tready !== 1'b1 || s_axis_right_tready !== 1'b1)
      error($sformatf("tready %b %b in the first cycle after reset", s_axis_left_tready, s_axis_right_tready));
    if (m_axi_rready !== 1'b1) error($sformatf("rready %b after reset", m_axi_rready));

    // Idle
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls(1'b0);
    end

    // Identifier and sizes
    apb_read(12'h000, ID_VALUE);
    apb_read(12'h004, {4'h0, 12'(`GSN_IMG_HEIGHT), 4'h0, 12'(`GSN_IMG_WIDTH)});
    apb_read(12'h008, 32'(`GSN_NUM_DISP));
    repeat (4) begin
      @(negedge clk);
      check_controls(1'b0);
    end

    if (errors != 0) begin
      $display("GATE RESET FAIL %0d errors in %0d checks", errors, checks);
      $fatal(1, "gate reset");
    end
    $display("GATE RESET PASS %0d checks over %0d cycles", checks, RESET_CYCLES + IDLE_CYCLES);
    $finish;
  end

  // Watchdog
  initial begin
    #(4 * (RESET_CYCLES + IDLE_CYCLES + 200));
    $display("GATE RESET FAIL watchdog");
    $fatal(1, "watchdog");
  end

endmodule
