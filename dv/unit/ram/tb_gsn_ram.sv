// Testbench for gsn_ram_sp and gsn_ram_1r1w
// The shapes are picked so that with GSN_MACROS every macro shape and both
// kinds of tiling are built at least once.
module tb_gsn_ram;

  localparam int SP_COUNT = 11;
  localparam int TWO_PORT_COUNT = 5;
  localparam int MIN_CHECKS = 20000;

  localparam int SP_DEPTH[SP_COUNT] = '{48, 300, 300, 64, 64, 100, 130, 600, 512, 1920, 4097};
  localparam int SP_WIDTH[SP_COUNT] = '{12, 21, 25, 84, 200, 100, 100, 24, 256, 8, 1};
  localparam int TWO_PORT_DEPTH[TWO_PORT_COUNT] = '{20, 32, 40, 200, 300};
  localparam int TWO_PORT_WIDTH[TWO_PORT_COUNT] = '{10, 130, 130, 50, 20};

  logic                      clk = 0;
  logic [      SP_COUNT-1:0] sp_done;
  int                        sp_errors       [      SP_COUNT];
  int                        sp_checks       [      SP_COUNT];
  logic [TWO_PORT_COUNT-1:0] two_port_done;
  int                        two_port_errors [TWO_PORT_COUNT];
  int                        two_port_checks [TWO_PORT_COUNT];
  int                        collide_at = -1;

  always #5 clk = ~clk;

  // Units under test
  for (genvar i = 0; i < SP_COUNT; i++) begin : g_sp
    gsn_ram_sp_tester #(
        .DEPTH(SP_DEPTH[i]),
        .WIDTH(SP_WIDTH[i])
    ) u_tester (
        .clk   (clk),
        .done  (sp_done[i]),
        .errors(sp_errors[i]),
        .checks(sp_checks[i])
    );
  end

  for (genvar i = 0; i < TWO_PORT_COUNT; i++) begin : g_two_port
    gsn_ram_1r1w_tester #(
        .DEPTH(TWO_PORT_DEPTH[i]),
        .WIDTH(TWO_PORT_WIDTH[i])
    ) u_tester (
        .clk       (clk),
        .collide_at(i == TWO_PORT_COUNT - 1 ? collide_at : -1),
        .done      (two_port_done[i]),
        .errors    (two_port_errors[i]),
        .checks    (two_port_checks[i])
    );
  end

  // Verdict
  initial begin
    int errors;
    int checks;

    if (!$value$plusargs("collide_at=%d", collide_at)) collide_at = -1;

    wait (&sp_done && &two_port_done);
    @(posedge clk);
    errors = 0;
    checks = 0;
    for (int i = 0; i < SP_COUNT; i++) begin
      errors += sp_errors[i];
      checks += sp_checks[i];
    end
    for (int i = 0; i < TWO_PORT_COUNT; i++) begin
      errors += two_port_errors[i];
      checks += two_port_checks[i];
    end

    if (errors != 0) $fatal(1, "tb_gsn_ram: FAIL, %0d errors in %0d checks", errors, checks);
    if (checks < MIN_CHECKS) $fatal(1, "tb_gsn_ram: FAIL, only %0d checks", checks);
    $display("tb_gsn_ram: PASS, %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "tb_gsn_ram: FAIL, time-out");
  end

endmodule
