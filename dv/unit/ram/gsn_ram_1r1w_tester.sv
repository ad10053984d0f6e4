// Random traffic on one gsn_ram_1r1w against a reference array
// With collide_at set, the read of that random step goes to the address being
// written, which the bound checker must refuse.
module gsn_ram_1r1w_tester #(
    parameter int DEPTH = 20,
    parameter int WIDTH = 10,
    parameter int OPS   = 3000
) (
    input  logic clk,
    input  int   collide_at,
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

  logic                wr_en = 0;
  logic   [ADDR_W-1:0] wr_addr = '0;
  logic   [ WIDTH-1:0] wr_data = '0;
  logic                rd_en = 0;
  logic   [ADDR_W-1:0] rd_addr = '0;
  logic   [ WIDTH-1:0] rd_data;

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

  gsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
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
            "gsn_ram_1r1w %0dx%0d: macros %0dx%0d, %0d rows, %0d columns",
            DEPTH,
            WIDTH,
            u_dut.g_macro.MACRO_DEPTH,
            u_dut.g_macro.MACRO_WIDTH,
            u_dut.g_macro.ROWS,
            u_dut.g_macro.COLS
        );
    end else begin : g_report
      initial $display("gsn_ram_1r1w %0dx%0d: behavioral", DEPTH, WIDTH);
    end
  endgenerate

  initial begin
    if (u_dut.USE_MACROS != EXPECT_MACROS) begin
      $error("gsn_ram_1r1w %0dx%0d: body does not follow GSN_MACROS", DEPTH, WIDTH);
    end
    foreach (written[i]) written[i] = 0;
  end

  always @(posedge clk) begin
    logic [ADDR_W-1:0] next_wr_addr;
    logic [ADDR_W-1:0] next_rd_addr;
    logic              next_wr_en;
    logic              next_rd_en;

    // Check the word of the last edge
    if (expected_valid) begin
      check_count <= check_count + 1;
      if (rd_data !== expected) begin
        error_count <= error_count + 1;
        if (error_count < 10) begin
          $error("gsn_ram_1r1w %0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end
    end

    // Reference update, read before write
    if (rd_en === 1'b1) begin
      expected = ref_mem[rd_addr];
      expected_valid = written[rd_addr];
    end
    if (wr_en === 1'b1) begin
      ref_mem[wr_addr] = wr_data;
      written[wr_addr] = 1;
    end

    // Next access
    case (phase)
      FILL: begin
        next_wr_en   = 1;
        next_wr_addr = ADDR_W'(step);
        next_rd_en   = step > 0;
        next_rd_addr = ADDR_W'(step > 0 ? step - 1 : 0);
      end
      RANDOM: begin
        next_wr_en   = $urandom_range(99, 0) < 60;
        next_wr_addr = $urandom_range(3, 0) == 0 ? ADDR_W'($urandom_range(3, 0)) : random_addr();
        next_rd_en   = $urandom_range(99, 0) < 60;
        next_rd_addr = $urandom_range(3, 0) == 0 ? ADDR_W'($urandom_range(3, 0)) : random_addr();
        if (step == collide_at) begin
          next_wr_en   = 1;
          next_rd_en   = 1;
          next_rd_addr = next_wr_addr;
        end else if (next_wr_en && next_rd_en && next_rd_addr == next_wr_addr) begin
          next_rd_addr = (int'(next_wr_addr) == DEPTH - 1) ? '0 : next_wr_addr + 1'b1;
        end
      end
      SWEEP: begin
        next_wr_en   = 0;
        next_wr_addr = '0;
        next_rd_en   = 1;
        next_rd_addr = ADDR_W'(step);
      end
      default: begin
        next_wr_en   = 0;
        next_wr_addr = '0;
        next_rd_en   = 0;
        next_rd_addr = '0;
      end
    endcase

    wr_en   <= next_wr_en;
    wr_addr <= next_wr_addr;
    wr_data <= random_word();
    rd_en   <= next_rd_en;
    rd_addr <= next_rd_addr;

    step    <= step + 1;
    if (step == (phase == RANDOM ? OPS : DEPTH) - 1 && phase != FINISHED) begin
      step  <= 0;
      phase <= phase.next();
    end
    if (phase == FINISHED && step == 2) finished <= 1;
  end

endmodule
