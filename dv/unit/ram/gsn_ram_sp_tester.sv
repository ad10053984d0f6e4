// Random traffic on one gsn_ram_sp against a reference array
module gsn_ram_sp_tester #(
    parameter int DEPTH = 48,
    parameter int WIDTH = 12,
    parameter int OPS   = 3000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ADDR_W = $clog2(DEPTH);

`ifdef GSN_MACROS
  localparam bit EXPECT_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit EXPECT_MACROS = 0;
`endif

  typedef enum int {
    FILL,
    RANDOM,
    SWEEP,
    FINISHED
  } phase_t;

  logic                en = 0;
  logic                we = 0;
  logic   [ADDR_W-1:0] addr = '0;
  logic   [ WIDTH-1:0] wdata = '0;
  logic   [ WIDTH-1:0] rdata;

  logic   [ WIDTH-1:0] ref_mem            [DEPTH];
  bit                  written            [DEPTH];
  logic   [ WIDTH-1:0] expected;
  bit                  expected_valid = 0;
  phase_t              phase = FILL;
  int                  step = 0;
  int                  error_count = 0;
  int                  check_count = 0;
  bit                  finished = 0;

  assign done   = finished;
  assign errors = error_count;
  assign checks = check_count;

  gsn_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) word[i*32+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  // Body report
  generate
    if (EXPECT_MACROS) begin : g_report
      initial
        $display(
            "gsn_ram_sp %0dx%0d: macros %0dx%0d, %0d rows, %0d columns",
            DEPTH,
            WIDTH,
            u_dut.g_macro.MACRO_DEPTH,
            u_dut.g_macro.MACRO_WIDTH,
            u_dut.g_macro.ROWS,
            u_dut.g_macro.COLS
        );
    end else begin : g_report
      initial $display("gsn_ram_sp %0dx%0d: behavioral", DEPTH, WIDTH);
    end
  endgenerate

  initial begin
    if (u_dut.USE_MACROS != EXPECT_MACROS) begin
      $error("gsn_ram_sp %0dx%0d: body does not follow GSN_MACROS", DEPTH, WIDTH);
    end
    foreach (written[i]) written[i] = 0;
  end

  always @(posedge clk) begin
    // Check the word of the last edge
    if (expected_valid) begin
      check_count <= check_count + 1;
      if (rdata !== expected) begin
        error_count <= error_count + 1;
        if (error_count < 10) begin
          $error("gsn_ram_sp %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end
    end

    // Reference update
    if (en === 1'b1 && we === 1'b1) begin
      ref_mem[addr] = wdata;
      written[addr] = 1;
    end else if (en === 1'b1) begin
      expected = ref_mem[addr];
      expected_valid = written[addr];
    end

    // Next access
    case (phase)
      FILL: begin
        en    <= 1;
        we    <= 1;
        addr  <= ADDR_W'(step);
        wdata <= random_word();
      end
      RANDOM: begin
        en    <= $urandom_range(99, 0) < 75;
        we    <= $urandom_range(99, 0) < 40;
        addr  <= $urandom_range(3, 0) == 0 ? ADDR_W'($urandom_range(3, 0)) : random_addr();
        wdata <= random_word();
      end
      SWEEP: begin
        en    <= 1;
        we    <= 0;
        addr  <= ADDR_W'(step);
        wdata <= random_word();
      end
      default: begin
        en <= 0;
        we <= 0;
      end
    endcase

    step <= step + 1;
    if (step == (phase == RANDOM ? OPS : DEPTH) - 1 && phase != FINISHED) begin
      step  <= 0;
      phase <= phase.next();
    end
    if (phase == FINISHED && step == 2) finished <= 1;
  end

endmodule
