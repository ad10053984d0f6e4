// Sampler on its own, with coordinates forced from a vector file
`include "gsn_defs.vh"

module tb_rect_sampler;

  parameter int IMG_WIDTH = 24;
  parameter int IMG_HEIGHT = 40;
  parameter int SAMPLES = 20000;
  parameter int FREEZE_PERCENT = 30;
  parameter int GAP_PERCENT = 20;

  localparam int COORD_W = 27;
  localparam int WORD_W = 24;
  localparam int QUARTER_W = IMG_WIDTH / 4;
  localparam int DEPTH = 8 * IMG_WIDTH;
  localparam int ADDR_W = $clog2(DEPTH);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pipe_en = 1'b0;

  always #1 clk = ~clk;

  // Stimulus files
  string cache_file;
  string vector_file;
  string result_file;
  string read_file;
  logic [11:0] cache_pixels[64*IMG_WIDTH];
  logic [95:0] vectors[SAMPLES];

  // Device under test and its banks
  logic s_valid = 1'b0;
  logic [COORD_W-1:0] s_u = '0;
  logic [COORD_W-1:0] s_v = '0;
  logic [`GSN_ROW_W:0] s_floor = '0;
  logic [5:0] s_slot_base = '0;
  logic [`GSN_ROW_W-1:0] s_row = '0;
  logic [`GSN_COL_W-1:0] s_col = '0;
  logic s_last = 1'b0;
  logic [7:0] rd_en;
  logic [4*ADDR_W-1:0] rd_addr;
  logic [8*WORD_W-1:0] rd_data;
  logic rd_last;
  logic m_valid;
  logic [11:0] m_luma;
  logic m_clamp;
  logic [`GSN_ROW_W-1:0] m_row;
  logic [`GSN_COL_W-1:0] m_col;
  logic m_tag;

  logic fill = 1'b1;
  logic [7:0] fill_en = '0;
  logic [ADDR_W-1:0] fill_addr = '0;
  logic [WORD_W-1:0] fill_word = '0;

  gsn_rect_sampler #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .COORD_W   (COORD_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe_en    (pipe_en),
      .s_valid    (s_valid),
      .s_u        (s_u),
      .s_v        (s_v),
      .s_clamp    (1'b0),
      .s_floor    (s_floor),
      .s_slot_base(s_slot_base),
      .s_row      (s_row),
      .s_col      (s_col),
      .s_tag      (1'b0),
      .s_last     (s_last),
      .wr_slot    (6'd0),
      .wr_count   (12'hfff),
      .peer_stall (1'b0),
      .stall      (),
      .walk_en    (),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data),
      .rd_last    (rd_last),
      .m_valid    (m_valid),
      .m_luma     (m_luma),
      .m_clamp    (m_clamp),
      .m_row      (m_row),
      .m_col      (m_col),
      .m_tag      (m_tag)
  );

  for (genvar bank = 0; bank < 8; bank++) begin : g_bank
    gsn_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk  (clk),
        .en   (fill ? fill_en[bank] : rd_en[bank]),
        .we   (fill),
        .addr (fill ? fill_addr : rd_addr[(bank%4)*ADDR_W+:ADDR_W]),
        .wdata(fill_word),
        .rdata(rd_data[bank*WORD_W+:WORD_W])
    );
  end

  // Cache layout: slot q, column c in bank {copy, q[0], c[0]}, word
  // q/2 * W/4 + c/4, upper half when c[1] is set. Both copies are filled.
  task automatic load_cache();
    for (int slot = 0; slot < 64; slot++) begin
      for (int col = 0; col < IMG_WIDTH; col += 4) begin
        for (int parity = 0; parity < 2; parity++) begin
          @(negedge clk);
          fill_en = '0;
          fill_en[(slot%2)*2+parity] = 1'b1;
          fill_en[4+(slot%2)*2+parity] = 1'b1;
          fill_addr = ADDR_W'((slot / 2) * QUARTER_W + col / 4);
          fill_word = {
            cache_pixels[slot*IMG_WIDTH+col+parity+2], cache_pixels[slot*IMG_WIDTH+col+parity]
          };
        end
      end
    end
    @(negedge clk);
    fill_en = '0;
    fill = 1'b0;
  endtask

  // Issue and capture
  int issued = 0;
  int received = 0;
  int enabled_cycles = 0;
  int reads = 0;
  int results;
  int read_log;

  always @(posedge clk) begin
    if (!fill && rst_n) begin
      // Drive the next cycle
      pipe_en <= ($urandom_range(99) >= FREEZE_PERCENT);
      if (pipe_en) begin
        enabled_cycles <= enabled_cycles + 1;
        reads <= reads + $countones(rd_en);
        if (rd_en != 0) begin
          $fwrite(read_log, "%0d %0d\n", int'(u_dut.e_row_reg) * 4096 + int'(u_dut.e_col_reg),
                  rd_en);
        end
        if (m_valid) begin
          $fwrite(results, "%03x %0x %03x\n", m_luma, m_clamp, m_col);
          if (m_row != `GSN_ROW_W'(received / 4096)) begin
            $error("sample %0d came out with row tag %0d", received, m_row);
          end
          received <= received + 1;
        end
        if (issued < SAMPLES && $urandom_range(99) >= GAP_PERCENT) begin
          s_valid     <= 1'b1;
          s_v         <= vectors[issued][COORD_W-1:0];
          s_u         <= vectors[issued][32+:COORD_W];
          s_floor     <= vectors[issued][64+:`GSN_ROW_W+1];
          s_slot_base <= vectors[issued][80+:6];
          s_row       <= `GSN_ROW_W'(issued / 4096);
          s_col       <= `GSN_COL_W'(issued % 4096);
          s_last      <= (issued == SAMPLES - 1);
          issued      <= issued + 1;
        end else begin
          s_valid <= 1'b0;
        end
      end
    end
  end

  // A bank of one copy is read every second enabled cycle at most
  logic [7:0] last_read = '0;
  always @(posedge clk) begin
    if (pipe_en) begin
      if ((rd_en & last_read) != 0) begin
        $error("bank read in two consecutive enabled cycles");
      end
      last_read <= rd_en;
    end
  end

  initial begin
    if (!$value$plusargs("cache=%s", cache_file)) $fatal(1, "no +cache file");
    if (!$value$plusargs("vectors=%s", vector_file)) $fatal(1, "no +vectors file");
    if (!$value$plusargs("results=%s", result_file)) $fatal(1, "no +results file");
    if (!$value$plusargs("reads=%s", read_file)) $fatal(1, "no +reads file");
    $readmemh(cache_file, cache_pixels);
    $readmemh(vector_file, vectors);
    results = $fopen(result_file, "w");
    if (results == 0) $fatal(1, "cannot write %s", result_file);
    read_log = $fopen(read_file, "w");
    if (read_log == 0) $fatal(1, "cannot write %s", read_file);

    load_cache();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    wait (received == SAMPLES);
    repeat (20) @(posedge clk);
    if (m_valid && pipe_en) $error("output after the last sample");
    $fclose(results);
    $fclose(read_log);
    $display("sampler: %0d samples over %0d enabled cycles, %0d bank reads", received,
             enabled_cycles, reads);
    $finish;
  end

  initial begin
    #(200 * SAMPLES + 40 * 64 * IMG_WIDTH + 1000);
    $fatal(1, "time-out with %0d of %0d samples out", received, SAMPLES);
  end

endmodule
