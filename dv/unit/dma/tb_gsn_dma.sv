// Unit testbench of the map write path of gsn_dma

`include "gsn_defs.vh"

module tb_gsn_dma;

  localparam int Width = 40;
  localparam int Height = 3;
  localparam logic [31:0] Base0 = 32'h0001_0000;
  localparam logic [31:0] Base1 = 32'h0004_0000;

  logic clk;
  logic rst_n = 1'b0;

  gsn_dma_harness #(
      .IMG_WIDTH (Width),
      .IMG_HEIGHT(Height)
  ) bench (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (3'b000),
      .rd_req_ready (),
      .rd_req_addr  (96'd0),
      .rd_beat_valid(),
      .rd_beat_data (),
      .rd_beat_index()
  );

  always @(posedge clk) begin
    if (rst_n && bench.arvalid) bench.fail("read issued");
  end

  initial begin
    int missing;
    process::self().srandom(7);
    bench.set_map(1'b0, 1'b1, Base0);
    bench.set_map(1'b1, 1'b1, Base1);
    bench.b_hold_pct = 75;
    repeat (5) @(posedge clk);
    if (!bench.ports_idle()) bench.fail("port active in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    // Clean frame, random backpressure
    bench.aw_ready_pct = 60;
    bench.w_ready_pct = 50;
    bench.send_frame(1'b0, 1, 1);
    bench.wait_done(1);
    void'(bench.check_frame(Base0, 1, 1'b1));
    if (bench.drops != 0) bench.fail("drops on a clean frame");
    if (bench.last_done_tag != 0) bench.fail("done tag");

    // Second bank, words every cycle
    bench.memory.delete();
    bench.send_frame(1'b1, 2, 0);
    bench.wait_done(2);
    void'(bench.check_frame(Base1, 2, 1'b1));
    if (bench.last_done_tag != 1) bench.fail("done tag of bank 1");

    // W held off: the buffer fills and whole blocks are dropped
    bench.memory.delete();
    bench.drops = 0;
    bench.w_ready_pct = 0;
    fork
      bench.send_frame(1'b0, 3, 1);
      begin
        repeat (Width * Height) @(posedge clk);
        bench.w_ready_pct = 100;
      end
    join
    bench.wait_done(3);
    missing = bench.check_frame(Base0, 3, 1'b0);
    if (missing == 0) bench.fail("no word dropped with W held off");
    $display("held-off W: %0d words dropped and counted %0d", missing, bench.drops);
    if (missing != bench.drops) bench.fail($sformatf("%0d words missing, %0d drops counted", missing, bench.drops));

    // BRESP error
    bench.b_error_next = 1'b1;
    bench.memory.delete();
    bench.send_frame(1'b1, 4, 1);
    bench.wait_done(4);
    if (bench.write_errors != 1) bench.fail($sformatf("write errors %0d", bench.write_errors));

    // MAP_EN clear: nothing written
    bench.set_map(1'b0, 1'b0, Base0);
    bench.memory.delete();
    bench.send_frame(1'b0, 5, 1);
    repeat (200) @(posedge clk);
    if (bench.memory.size() != 0) bench.fail("write with MAP_EN clear");

    bench.finish("tb_gsn_dma");
  end

endmodule
