// Unit testbench of gsn_refine against words from refine_golden.py
`include "gsn_defs.vh"

module gsn_refine_tb #(
    parameter int IMG_WIDTH  = 48,
    parameter int IMG_HEIGHT = 20,
    parameter int NUM_DISP   = 32,
    parameter int MAX_FRAMES = 16
);

  localparam int IDX_W = $clog2(NUM_DISP);
  localparam int PIXELS = IMG_WIDTH * IMG_HEIGHT;
  localparam int PAIRS = (IMG_HEIGHT + 1) / 2;
  localparam int PAIR_SLOTS = IMG_WIDTH + `GSN_SKEW;
  localparam int PACK_SLOTS = (PAIRS * IMG_WIDTH > IMG_HEIGHT / 2 * IMG_WIDTH + `GSN_SKEW) ?
      PAIRS * IMG_WIDTH : IMG_HEIGHT / 2 * IMG_WIDTH + `GSN_SKEW;

  // Settings
  string dir;
  int    frames;
  int    seed;
  int    gap_max;
  int    blank;
  int    ready_mode;
  int    pack;
  int    freeze_pct;
  int    hold_delay;
  int    min_hold;
  int    max_cycles;
  int    withhold_mode;
  int    max_hold;
  int    tail_max;
  int    min_slot_wait;

  logic [40:0] stim_mem[MAX_FRAMES*PIXELS];
  logic [31:0] expect_mem[MAX_FRAMES*PIXELS];
  logic [20:0] cfg_mem[MAX_FRAMES];
  logic [31:0] overflow_mem[1];

  // Random numbers, xorshift32
  int unsigned rand_state;

  function automatic int unsigned next_rand();
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return rand_state;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return next_rand() % range;
  endfunction

  // DUT
  logic                  clk;
  logic                  rst_n = 1'b0;
  logic                  pipe_en;
  logic [`GSN_CFG_W-1:0] cfg_bank0;
  logic [`GSN_CFG_W-1:0] cfg_bank1;
  logic                  s_strobe;
  logic                  s_slot_b;
  logic                  s_valid;
  logic [          11:0] s_row;
  logic [          11:0] s_col;
  logic                  s_tag;
  logic                  s_first;
  logic                  s_last;
  logic                  s_last_row;
  logic [           7:0] s_luma8;
  logic                  s_clamp;
  logic [          15:0] s_disp;
  logic [           7:0] s_conf;
  logic                  s_ok;
  logic [     IDX_W-1:0] s_index;
  logic                  hold;
  logic                  run_overflow;
  logic                  m_out_valid;
  logic                  m_out_ready;
  logic                  ready_pick;
  logic                  out_open;
  logic [          31:0] m_out_word;
  logic [          11:0] m_out_row;
  logic [          11:0] m_out_col;
  logic                  m_out_tag;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  gsn_refine #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe_en     (pipe_en),
      .cfg_bank0   (cfg_bank0),
      .cfg_bank1   (cfg_bank1),
      .s_strobe    (s_strobe),
      .s_slot_b    (s_slot_b),
      .s_valid     (s_valid),
      .s_row       (s_row),
      .s_col       (s_col),
      .s_tag       (s_tag),
      .s_first     (s_first),
      .s_last      (s_last),
      .s_last_row  (s_last_row),
      .s_luma8     (s_luma8),
      .s_clamp     (s_clamp),
      .s_disp      (s_disp),
      .s_conf      (s_conf),
      .s_ok        (s_ok),
      .s_index     (s_index),
      .hold        (hold),
      .run_overflow(run_overflow),
      .m_out_valid (m_out_valid),
      .m_out_ready (m_out_ready),
      .m_out_word  (m_out_word),
      .m_out_row   (m_out_row),
      .m_out_col   (m_out_col),
      .m_out_tag   (m_out_tag)
  );

  // Freeze as gsn_top does it, from a register of hold, plus random freezes
  logic hold_q;
  int   hold_cycles;

  always @(posedge clk) begin
    hold_q <= hold;
    if (!rst_n) begin
      pipe_en <= 1'b0;
      hold_cycles <= 0;
    end else begin
      pipe_en <= !(hold_delay == 2 ? hold_q : hold) && !(freeze_pct > 0 && pick(100) < freeze_pct);
      if (hold) hold_cycles <= hold_cycles + 1;
    end
  end

  // Source: pairs of rows in slots, as gsn_lrc sends them
  int src_frame;
  int src_pair;
  int src_count;
  bit src_active;
  bit src_phase;
  bit src_b;
  int src_gap;
  int frames_out;

  task automatic load_bank(input int frame);
    logic [`GSN_CFG_W-1:0] bank;
    logic [20:0] cfg;
    for (int n = 0; n < `GSN_CFG_W; n += 32) begin
      bank[n+:32] = next_rand();
    end
    cfg = cfg_mem[frame];
    bank[`GSN_CFG_REFINE_EN] = cfg[20];
    bank[`GSN_CFG_ARM_THR] = cfg[19:12];
    bank[`GSN_CFG_OFFSET] = cfg[11:0];
    if (frame % 2 == 0) cfg_bank0 <= bank;
    else cfg_bank1 <= bank;
  endtask

  task automatic drive_slot(input bit stream_b);
    int row;
    int col;
    logic [40:0] pixel;
    col = stream_b ? src_count - `GSN_SKEW : src_count;
    row = 2 * src_pair + int'(stream_b);
    if (pack != 0) begin
      // Each stream sends its rows back to back, B still 8 pixels behind A
      row = (col >= 0) ? 2 * (col / IMG_WIDTH) + int'(stream_b) : IMG_HEIGHT;
      col = col % IMG_WIDTH;
    end
    s_strobe <= 1'b1;
    s_slot_b <= stream_b;
    if (src_active && col >= 0 && col < IMG_WIDTH && row < IMG_HEIGHT) begin
      pixel = stim_mem[src_frame*PIXELS+row*IMG_WIDTH+col];
      if (int'(pixel[39:32]) >= NUM_DISP) $fatal(1, "index %0d in the stimulus", pixel[39:32]);
      s_valid <= 1'b1;
      s_row <= 12'(row);
      s_col <= 12'(col);
      s_tag <= src_frame[0];
      s_first <= col == 0;
      s_last <= col == IMG_WIDTH - 1;
      s_last_row <= row == IMG_HEIGHT - 1;
      s_ok <= pixel[40];
      s_index <= pixel[32+:IDX_W];
      s_luma8 <= pixel[31:24];
      s_conf <= pixel[23:16];
      s_disp <= pixel[15:0];
      s_clamp <= pixel[23:16] == 0 && pixel[40];
    end else begin
      // A bubble carries junk, its slot flag included, which the unit must ignore
      s_valid <= 1'b0;
      s_slot_b <= 1'(next_rand());
      s_row <= 12'(next_rand());
      s_col <= 12'(next_rand());
      s_tag <= 1'(next_rand());
      s_first <= 1'(next_rand());
      s_last <= 1'(next_rand());
      s_last_row <= 1'(next_rand());
      s_ok <= 1'(next_rand());
      s_index <= IDX_W'(next_rand());
      s_luma8 <= 8'(next_rand());
      s_conf <= 8'(next_rand());
      s_disp <= 16'(next_rand());
      s_clamp <= 1'(next_rand());
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      src_frame <= 0;
      src_pair <= 0;
      src_count <= 0;
      src_active <= 1'b0;
      src_phase <= 1'b0;
      src_b <= 1'b0;
      src_gap <= 3;
      s_strobe <= 1'b0;
      s_valid <= 1'b0;
    end else if (pipe_en) begin
      if (!src_phase) begin
        drive_slot(src_b);
        src_phase <= 1'b1;
      end else begin
        s_strobe <= 1'b0;
        s_valid <= 1'(next_rand());
        s_first <= 1'(next_rand());
        s_disp <= 16'(next_rand());
        src_phase <= 1'b0;
        src_b <= !src_b;
        // Slot pair boundary
        if (src_b) begin
          if (src_active) begin
            if (src_count == (pack != 0 ? PACK_SLOTS : PAIR_SLOTS) - 1) begin
              src_active <= 1'b0;
              src_gap <= pick(gap_max + 1) + ((pack != 0 || src_pair == PAIRS - 1) ? blank : 0);
              src_count <= 0;
              if (pack != 0 || src_pair == PAIRS - 1) begin
                src_pair  <= 0;
                src_frame <= src_frame + 1;
              end else begin
                src_pair <= src_pair + 1;
              end
            end else begin
              src_count <= src_count + 1;
            end
          end else if (src_gap > 0) begin
            src_gap <= src_gap - 1;
          end else if (src_frame < frames && (src_pair != 0 || frames_out >= src_frame - 1)) begin
            // Two frames in flight at most, so a bank is free when reloaded
            if (src_pair == 0) load_bank(src_frame);
            src_active <= 1'b1;
          end
        end
      end
    end
  end

  // Input progress, for the hand-off rule: the highest column in and the
  // cycle of the last column
  int in_col[MAX_FRAMES][IMG_HEIGHT];
  int in_time[MAX_FRAMES][IMG_HEIGHT];
  int in_frame;
  int cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 0;
      cycle <= 0;
      for (int f = 0; f < MAX_FRAMES; f++) begin
        for (int y = 0; y < IMG_HEIGHT; y++) begin
          in_col[f][y] <= -1;
        end
      end
    end else begin
      cycle <= cycle + 1;
      if (pipe_en && s_strobe && s_valid) begin
        in_col[in_frame][int'(s_row)] <= int'(s_col);
        if (s_last) begin
          in_time[in_frame][int'(s_row)] <= cycle;
          if (int'(s_row) == IMG_HEIGHT - 1) in_frame <= in_frame + 1;
        end
      end
    end
  end

  // Sink with backpressure
  int out_index;
  int errors;
  int stall_left;
  int run_left;
  int lag_min;
  int lag_max;
  int overflows;
  int tail_min;
  int tail_worst;
  int tail_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_pick <= 1'b0;
      stall_left <= 0;
      run_left <= 0;
    end else begin
      case (ready_mode)
        0: ready_pick <= 1'b1;
        1: ready_pick <= pick(100) < 60;
        default: begin
          // Long stalls fill the ring and force a hold
          if (stall_left > 0) begin
            ready_pick <= 1'b0;
            stall_left <= stall_left - 1;
          end else if (run_left > 0) begin
            ready_pick <= pick(100) < 80;
            run_left <= run_left - 1;
          end else begin
            stall_left <= 500 + pick(3000);
            run_left   <= 200 + pick(2000);
          end
        end
      endcase
    end
  end

  // Output withheld on top of the ready pattern: never, in random stretches,
  // or for a long while from each frame's last row on, so the tail waits on
  // the read-out, or from the read-out of each frame's last 16 rows on, so
  // they fill the ring
  int withhold_left;

  wire withhold_start = (withhold_mode == 2) ?
      pipe_en && s_strobe && s_valid && s_first && int'(s_row) == IMG_HEIGHT - 1 :
      m_out_valid && m_out_ready && out_index == (IMG_HEIGHT - 16) * IMG_WIDTH - 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      withhold_left <= 0;
    end else begin
      case (withhold_mode)
        0: out_open <= 1'b1;
        1: begin
          if (withhold_left > 0) begin
            withhold_left <= withhold_left - 1;
          end else begin
            out_open <= !out_open;
            withhold_left <= 1 + pick(out_open ? 400 : 100);
          end
        end
        default: begin
          if (withhold_start) begin
            out_open <= 1'b0;
            withhold_left <= 1000 + pick(4000);
          end else if (withhold_left > 0) begin
            withhold_left <= withhold_left - 1;
          end else begin
            out_open <= 1'b1;
          end
        end
      endcase
    end
  end

  assign m_out_ready = ready_pick & out_open;

  // Tail jobs held back at their first column with every vote slot taken
  int  slot_waits;
  wire slot_wait = dut.u_vote.tail_active_reg && dut.u_vote.tail_begin && !dut.u_vote.slot_free;
  bit  slot_wait_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_waits <= 0;
      slot_wait_prev <= 1'b0;
    end else begin
      slot_wait_prev <= slot_wait;
      if (slot_wait && !slot_wait_prev) slot_waits <= slot_waits + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_index <= 0;
      frames_out <= 0;
      errors <= 0;
      lag_min <= 1 << 30;
      lag_max <= 0;
      overflows <= 0;
      tail_min <= 1 << 30;
      tail_worst <= 0;
      tail_last <= 0;
    end else begin
      if (run_overflow) overflows <= overflows + 1;
      if (m_out_valid && m_out_ready) begin
        automatic int row = out_index / IMG_WIDTH;
        automatic int col = out_index % IMG_WIDTH;
        automatic int need = (row + 8 < IMG_HEIGHT - 1) ? row + 8 : IMG_HEIGHT - 1;
        automatic int need_col = (col + 15 < IMG_WIDTH - 1) ? col + 15 : IMG_WIDTH - 1;
        automatic logic [31:0] expected = expect_mem[frames_out*PIXELS+out_index];
        if (m_out_word !== expected || int'(m_out_row) != row || int'(m_out_col) != col
            || m_out_tag !== frames_out[0]) begin
          if (errors < 20) begin
            $display(
                "MISMATCH frame %0d row %0d col %0d: got word %08x row %0d col %0d tag %0d, expected %08x tag %0d",
                frames_out, row, col, m_out_word, m_out_row, m_out_col, m_out_tag, expected,
                frames_out[0]);
          end
          errors <= errors + 1;
        end
        // A column can leave once the columns its vote reads are in
        if (in_col[frames_out][need] < need_col) begin
          $display("EARLY frame %0d row %0d col %0d left before column %0d of row %0d was in",
                   frames_out, row, col, need_col, need);
          errors <= errors + 1;
        end
        // Hand-off: the row's last column against the last column of its row y + 8
        if (col == IMG_WIDTH - 1 && ready_mode == 0) begin
          lag_min <= (cycle - in_time[frames_out][need] < lag_min) ? cycle - in_time[frames_out][need] : lag_min;
          lag_max <= (cycle - in_time[frames_out][need] > lag_max) ? cycle - in_time[frames_out][need] : lag_max;
        end
        // Tail: the frame's last word against its last input pixel. Only the
        // last frame has no next frame writing the ring meanwhile, which
        // leaves the ring's port every other cycle for the output.
        if (out_index == PIXELS - 1 && ready_mode == 0 && withhold_mode == 0) begin
          automatic int tail = cycle - in_time[frames_out][IMG_HEIGHT-1];
          tail_min <= (tail < tail_min) ? tail : tail_min;
          tail_worst <= (tail > tail_worst) ? tail : tail_worst;
          if (frames_out == frames - 1) tail_last <= tail;
          if (tail_max > 0 && frames_out == frames - 1 && tail > tail_max) begin
            $display("SLOW TAIL frame %0d: last word %0d cycles after the last pixel, at most %0d",
                     frames_out, tail, tail_max);
            errors <= errors + 1;
          end
        end
        if (out_index == PIXELS - 1) begin
          out_index  <= 0;
          frames_out <= frames_out + 1;
        end else begin
          out_index <= out_index + 1;
        end
      end
    end
  end

  // Run
  initial begin
    int fd;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir given");
    if (!$value$plusargs("frames=%d", frames)) $fatal(1, "no +frames given");
    if (frames > MAX_FRAMES) $fatal(1, "%0d frames, at most %0d", frames, MAX_FRAMES);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("blank=%d", blank)) blank = 0;
    if (!$value$plusargs("ready=%d", ready_mode)) ready_mode = 0;
    if (!$value$plusargs("pack=%d", pack)) pack = 0;
    if (!$value$plusargs("freeze=%d", freeze_pct)) freeze_pct = 0;
    if (!$value$plusargs("hold_delay=%d", hold_delay)) hold_delay = 1;
    if (!$value$plusargs("min_hold=%d", min_hold)) min_hold = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("withhold=%d", withhold_mode)) withhold_mode = 0;
    if (!$value$plusargs("max_hold=%d", max_hold)) max_hold = -1;
    if (!$value$plusargs("tail_max=%d", tail_max)) tail_max = 0;
    if (!$value$plusargs("min_slot_wait=%d", min_slot_wait)) min_slot_wait = 0;
    if (withhold_mode == 3 && IMG_HEIGHT <= 16) $fatal(1, "+withhold=3 needs more than 16 rows");
    rand_state = 32'h9E37_79B9 ^ seed;
    foreach (stim_mem[n]) stim_mem[n] = 'x;
    foreach (expect_mem[n]) expect_mem[n] = 'x;
    foreach (cfg_mem[n]) cfg_mem[n] = 'x;
    fd = $fopen({dir, "/stim.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stim.hex", dir);
    $fclose(fd);
    fd = $fopen({dir, "/expect.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.hex", dir);
    $fclose(fd);
    fd = $fopen({dir, "/cfg.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cfg.hex", dir);
    $fclose(fd);
    fd = $fopen({dir, "/overflow.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/overflow.hex", dir);
    $fclose(fd);
    overflow_mem[0] = 'x;
    $readmemh({dir, "/overflow.hex"}, overflow_mem, 0, 0);
    if ($isunknown(overflow_mem[0])) $fatal(1, "no overflow count in %s/overflow.hex", dir);
    $readmemh({dir, "/stim.hex"}, stim_mem, 0, frames * PIXELS - 1);
    $readmemh({dir, "/expect.hex"}, expect_mem, 0, frames * PIXELS - 1);
    $readmemh({dir, "/cfg.hex"}, cfg_mem, 0, frames - 1);
    if ($isunknown(
            expect_mem[frames*PIXELS-1]
        ) || $isunknown(
            stim_mem[frames*PIXELS-1]
        ) || $isunknown(
            cfg_mem[frames-1]
        )) begin
      $fatal(1, "stimulus files in %s hold fewer than %0d frames", dir, frames);
    end
    cfg_bank0 = '0;
    cfg_bank1 = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (frames_out < frames && cycle < max_cycles) @(posedge clk);
    if (frames_out < frames) begin
      $fatal(1, "timeout after %0d cycles with %0d of %0d frames out, word %0d", cycle, frames_out,
             frames, out_index);
    end
    // Nothing more may come out
    repeat (2000) begin
      @(posedge clk);
      if (m_out_valid) $fatal(1, "a word past the last frame");
    end
    if (hold_cycles < min_hold) begin
      $fatal(1, "hold was high %0d cycles, the test needs at least %0d", hold_cycles, min_hold);
    end
    if (max_hold >= 0 && hold_cycles > max_hold) begin
      $fatal(1, "hold was high %0d cycles, the test allows %0d", hold_cycles, max_hold);
    end
    if (slot_waits < min_slot_wait) begin
      $fatal(1, "%0d tail jobs waited for a vote slot, the test needs at least %0d", slot_waits,
             min_slot_wait);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (overflows != int'(overflow_mem[0])) begin
      $fatal(1, "run_overflow counted %0d rows, expected %0d", overflows, overflow_mem[0]);
    end
    $display("PASS %0d frames of %0dx%0d, %0d cycles, hold %0d cycles, %0d run overflows, %0d slot waits%s%s",
             frames, IMG_WIDTH, IMG_HEIGHT, cycle, hold_cycles, overflows, slot_waits,
             ready_mode == 0 ?
             $sformatf(", row end after row y + 8 ends %0d to %0d cycles", lag_min, lag_max) : "",
             ready_mode == 0 && withhold_mode == 0 ? $sformatf(
             ", last word after last pixel %0d to %0d cycles, %0d in the last frame", tail_min,
             tail_worst, tail_last) : "");
    $finish;
  end

endmodule
