// Unit test of gsn_select and gsn_lrc against the model's expected results
`include "gsn_defs.vh"

module gsn_select_tb;

  parameter int IMG_WIDTH = 40;
  parameter int IMG_HEIGHT = 8;
  parameter int NUM_DISP = 16;

  localparam int INDEX_W = $clog2(NUM_DISP);
  localparam int SUM_BITS = NUM_DISP * `GSN_SUM_W;
  localparam int PIXELS = IMG_WIDTH * IMG_HEIGHT;
  localparam int PAIRS = (IMG_HEIGHT + 1) / 2;
  localparam longint MAX_CYCLES = 4_000_000;
  localparam int MAX_REPORTS = 20;

  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  // The driver and scoreboard are procedural testbench code that updates its
  // state in program order and starts from declared values.

  typedef struct packed {
    logic        valid;
    logic        slot_b;
    logic [15:0] frame;
    logic [11:0] row;
    logic [11:0] col;
  } slot_t;

  // Expected data, one entry per pixel of every frame
  logic   [  SUM_BITS-1:0] pixel_sum       [$];
  logic   [  NUM_DISP-1:0] pixel_invalid   [$];
  logic                    pixel_clamp     [$];
  logic   [           7:0] pixel_luma8     [$];
  logic                    want_sel_ok     [$];
  logic   [   INDEX_W-1:0] want_sel_best   [$];
  logic                    want_sel_unique [$];
  logic   [           4:0] want_sel_frac   [$];
  logic   [           7:0] want_sel_margin [$];
  logic                    want_ok         [$];
  logic   [          15:0] want_disp       [$];
  logic   [           7:0] want_conf       [$];
  logic   [   INDEX_W-1:0] want_index      [$];
  logic   [`GSN_CFG_W-1:0] frame_cfg       [$];
  int                      frames;

  // Clock, reset and freeze
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    pipe_en = 1'b1;
  int                      freeze_left = 0;
  longint                  cycle = 0;

  always #1 clk = ~clk;

  // Slot stream into gsn_select
  logic                        s_strobe;
  logic                        s_slot_b;
  logic                        s_valid;
  logic [      `GSN_ROW_W-1:0] s_row;
  logic [      `GSN_COL_W-1:0] s_col;
  logic                        s_tag;
  logic                        s_first;
  logic                        s_last;
  logic                        s_last_row;
  logic [    `GSN_LUMA8_W-1:0] s_luma8;
  logic                        s_clamp;
  logic [        SUM_BITS-1:0] s_sum;
  logic [        NUM_DISP-1:0] s_invalid;
  logic [                15:0] s_frame;
  logic [      `GSN_CFG_W-1:0] cfg_bank0;
  logic [      `GSN_CFG_W-1:0] cfg_bank1;

  // Selection to check
  logic                        sel_strobe;
  logic                        sel_slot_b;
  logic                        sel_valid;
  logic [      `GSN_ROW_W-1:0] sel_row;
  logic [      `GSN_COL_W-1:0] sel_col;
  logic                        sel_tag;
  logic                        sel_first;
  logic                        sel_last;
  logic                        sel_last_row;
  logic [    `GSN_LUMA8_W-1:0] sel_luma8;
  logic                        sel_clamp;
  logic [         INDEX_W-1:0] sel_best;
  logic                        sel_best_ok;
  logic                        sel_unique;
  logic [     `GSN_FRAC_W-1:0] sel_frac;
  logic [                 7:0] sel_margin;
  logic [         INDEX_W-1:0] sel_rv_index;
  logic [NUM_DISP*INDEX_W-1:0] sel_rv_tail;

  // Check output
  logic                        lrc_strobe;
  logic                        lrc_slot_b;
  logic                        lrc_valid;
  logic [      `GSN_ROW_W-1:0] lrc_row;
  logic [      `GSN_COL_W-1:0] lrc_col;
  logic                        lrc_tag;
  logic                        lrc_first;
  logic                        lrc_last;
  logic                        lrc_last_row;
  logic [    `GSN_LUMA8_W-1:0] lrc_luma8;
  logic                        lrc_clamp;
  logic [     `GSN_DISP_W-1:0] lrc_disp;
  logic [     `GSN_CONF_W-1:0] lrc_conf;
  logic                        lrc_ok;
  logic [         INDEX_W-1:0] lrc_index;

  gsn_select #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe_en   (pipe_en),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .s_strobe  (s_strobe),
      .s_slot_b  (s_slot_b),
      .s_valid   (s_valid),
      .s_row     (s_row),
      .s_col     (s_col),
      .s_tag     (s_tag),
      .s_first   (s_first),
      .s_last    (s_last),
      .s_last_row(s_last_row),
      .s_luma8   (s_luma8),
      .s_clamp   (s_clamp),
      .s_sum     (s_sum),
      .s_invalid (s_invalid),
      .m_strobe  (sel_strobe),
      .m_slot_b  (sel_slot_b),
      .m_valid   (sel_valid),
      .m_row     (sel_row),
      .m_col     (sel_col),
      .m_tag     (sel_tag),
      .m_first   (sel_first),
      .m_last    (sel_last),
      .m_last_row(sel_last_row),
      .m_luma8   (sel_luma8),
      .m_clamp   (sel_clamp),
      .m_best    (sel_best),
      .m_best_ok (sel_best_ok),
      .m_unique  (sel_unique),
      .m_frac    (sel_frac),
      .m_margin  (sel_margin),
      .m_rv_index(sel_rv_index),
      .m_rv_tail (sel_rv_tail)
  );

  gsn_lrc #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_lrc (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe_en   (pipe_en),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .s_strobe  (sel_strobe),
      .s_slot_b  (sel_slot_b),
      .s_valid   (sel_valid),
      .s_row     (sel_row),
      .s_col     (sel_col),
      .s_tag     (sel_tag),
      .s_first   (sel_first),
      .s_last    (sel_last),
      .s_last_row(sel_last_row),
      .s_luma8   (sel_luma8),
      .s_clamp   (sel_clamp),
      .s_best    (sel_best),
      .s_best_ok (sel_best_ok),
      .s_unique  (sel_unique),
      .s_frac    (sel_frac),
      .s_margin  (sel_margin),
      .s_rv_index(sel_rv_index),
      .s_rv_tail (sel_rv_tail),
      .m_strobe  (lrc_strobe),
      .m_slot_b  (lrc_slot_b),
      .m_valid   (lrc_valid),
      .m_row     (lrc_row),
      .m_col     (lrc_col),
      .m_tag     (lrc_tag),
      .m_first   (lrc_first),
      .m_last    (lrc_last),
      .m_last_row(lrc_last_row),
      .m_luma8   (lrc_luma8),
      .m_clamp   (lrc_clamp),
      .m_disp    (lrc_disp),
      .m_conf    (lrc_conf),
      .m_ok      (lrc_ok),
      .m_index   (lrc_index)
  );

  // Files
  function automatic logic [`GSN_CFG_W-1:0] make_cfg(
      input bit uniq_en, input bit subpix_en, input bit lrc_en, input logic [11:0] offset,
      input logic [7:0] uniqueness, input logic [3:0] tolerance);
    logic [`GSN_CFG_W-1:0] cfg;
    // Fields this pair does not use get random values.
    for (int i = 0; i < `GSN_CFG_W; i++) cfg[i] = 1'($urandom_range(0, 1));
    cfg[`GSN_CFG_UNIQ_EN] = uniq_en;
    cfg[`GSN_CFG_SUBPIX_EN] = subpix_en;
    cfg[`GSN_CFG_LRC_EN] = lrc_en;
    cfg[`GSN_CFG_OFFSET] = offset;
    cfg[`GSN_CFG_UNIQUENESS] = uniqueness;
    cfg[`GSN_CFG_LRC_TOL] = tolerance;
    return cfg;
  endfunction

  task automatic load(input string folder);
    int fd;
    int count;
    int tag;
    int uniq_en;
    int subpix_en;
    int lrc_en;
    int offset;
    int uniqueness;
    int tolerance;
    logic [SUM_BITS-1:0] sum;
    logic [NUM_DISP-1:0] invalid;
    logic [31:0] field[11];

    fd = $fopen({folder, "/frames.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/frames.txt", folder);
    frames = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d\n",
          tag,
          uniq_en,
          subpix_en,
          lrc_en,
          offset,
          uniqueness,
          tolerance
      );
      if (count != 7) begin
        if (count > 0) $fatal(1, "frames.txt line %0d unreadable", frames + 1);
        break;
      end
      if (tag != frames % 2) $fatal(1, "frames.txt: frame %0d has tag %0d", frames, tag);
      if (uniq_en > 1 || subpix_en > 1 || lrc_en > 1 || offset > 4095 - NUM_DISP ||
          uniqueness > 255 || tolerance > 15 || offset < 0 || uniqueness < 0 || tolerance < 0 ||
          uniq_en < 0 || subpix_en < 0 || lrc_en < 0)
        $fatal(1, "frames.txt: frame %0d has a setting out of range", frames);
      frame_cfg.push_back(
          make_cfg(
          1'(uniq_en), 1'(subpix_en), 1'(lrc_en), 12'(offset), 8'(uniqueness), 4'(tolerance)));
      frames++;
    end
    $fclose(fd);

    fd = $fopen({folder, "/pixels.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/pixels.txt", folder);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          sum,
          invalid,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10]
      );
      if (count != 13) begin
        if (count > 0) $fatal(1, "pixels.txt line %0d unreadable", pixel_sum.size() + 1);
        break;
      end
      pixel_sum.push_back(sum);
      pixel_invalid.push_back(invalid);
      pixel_clamp.push_back(field[0][0]);
      pixel_luma8.push_back(field[1][7:0]);
      want_sel_ok.push_back(field[2][0]);
      want_sel_best.push_back(field[3][INDEX_W-1:0]);
      want_sel_unique.push_back(field[4][0]);
      want_sel_frac.push_back(field[5][4:0]);
      want_sel_margin.push_back(field[6][7:0]);
      want_ok.push_back(field[7][0]);
      want_disp.push_back(field[8][15:0]);
      want_conf.push_back(field[9][7:0]);
      want_index.push_back(field[10][INDEX_W-1:0]);
    end
    $fclose(fd);
    if (frames == 0 || pixel_sum.size() != frames * PIXELS)
      $fatal(1, "%0d frames but %0d pixels", frames, pixel_sum.size());
  endtask

  // Frame schedule
  slot_t slots[$];
  int    next_frame = 0;
  int    frames_done = 0;

  function automatic int gap_pairs();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 70) return 0;
    if (pick < 92) return $urandom_range(1, 3);
    return $urandom_range(10, 30);
  endfunction

  task automatic queue_frame(input int frame);
    int pair;
    int count;
    int pad;
    slot_t slot;

    if (frame % 2 == 0) cfg_bank0 = frame_cfg[frame];
    else cfg_bank1 = frame_cfg[frame];
    for (pair = 0; pair < PAIRS; pair++) begin
      for (pad = gap_pairs(); pad > 0; pad--) begin
        slots.push_back('{1'b0, 1'b0, 16'(frame), 12'(0), 12'(0)});
        slots.push_back('{1'b0, 1'b1, 16'(frame), 12'(0), 12'(0)});
      end
      for (count = 0; count < IMG_WIDTH + `GSN_SKEW; count++) begin
        slot.frame  = 16'(frame);
        slot.valid  = count < IMG_WIDTH;
        slot.slot_b = 1'b0;
        slot.row    = 12'(2 * pair);
        slot.col    = 12'(count);
        slots.push_back(slot);
        slot.valid  = count >= `GSN_SKEW && 2 * pair + 1 < IMG_HEIGHT;
        slot.slot_b = 1'b1;
        slot.row    = 12'(2 * pair + 1);
        slot.col    = 12'(count - `GSN_SKEW);
        slots.push_back(slot);
      end
    end
  endtask

  // Driver
  function automatic logic [SUM_BITS-1:0] random_sum();
    logic [SUM_BITS-1:0] value;
    for (int i = 0; i < SUM_BITS; i++) value[i] = 1'($urandom_range(0, 1));
    return value;
  endfunction

  function automatic logic [NUM_DISP-1:0] random_invalid();
    logic [NUM_DISP-1:0] value;
    for (int i = 0; i < NUM_DISP; i++) value[i] = 1'($urandom_range(0, 1));
    return value;
  endfunction

  logic last_slot_b = 1'b1;

  always @(posedge clk) begin
    slot_t slot;
    int    index;

    cycle <= cycle + 1;
    if (freeze_left > 0) begin
      freeze_left = freeze_left - 1;
      pipe_en <= 1'b0;
    end else if ($urandom_range(0, 999) < 4) begin
      freeze_left = $urandom_range(20, 80);
      pipe_en <= 1'b0;
    end else begin
      pipe_en <= $urandom_range(0, 99) >= 15;
    end

    if (!rst_n) begin
      s_strobe <= 1'b0;
      s_valid  <= 1'b0;
    end else if (pipe_en) begin
      if (next_frame < frames && slots.size() < 4 && frames_done >= next_frame - 1) begin
        queue_frame(next_frame);
        next_frame++;
      end

      s_strobe  <= !s_strobe;
      // Sums are only meant to be taken in the strobe cycle.
      s_sum     <= random_sum();
      s_invalid <= random_invalid();
      if (!s_strobe) begin
        if (slots.size() > 0 && slots[0].slot_b != last_slot_b) begin
          slot = slots.pop_front();
        end else begin
          slot = '{1'b0, !last_slot_b, 16'($urandom()), 12'($urandom()), 12'($urandom())};
        end
        last_slot_b = slot.slot_b;
        s_slot_b   <= slot.slot_b;
        s_valid    <= slot.valid;
        s_row      <= slot.row;
        s_col      <= slot.col;
        s_frame    <= slot.frame;
        s_tag      <= slot.frame[0];
        s_first    <= slot.col == 0;
        s_last     <= slot.col == 12'(IMG_WIDTH - 1);
        s_last_row <= slot.row == 12'(IMG_HEIGHT - 1);
        if (slot.valid) begin
          index = int'(slot.frame) * PIXELS + int'(slot.row) * IMG_WIDTH + int'(slot.col);
          s_sum     <= pixel_sum[index];
          s_invalid <= pixel_invalid[index];
          s_luma8   <= pixel_luma8[index];
          s_clamp   <= pixel_clamp[index];
        end else begin
          s_luma8 <= 8'($urandom());
          s_clamp <= 1'($urandom());
        end
      end
    end
  end

  // Scoreboard
  int sel_expect[$];
  int lrc_expect[$];
  int frame_outputs[$];
  int errors = 0;
  int sel_checked = 0;
  int lrc_checked = 0;
  int valid_seen = 0;

  task automatic mismatch(input string unit, input int index, input string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("%s: frame %0d row %0d col %0d: %s", unit, index / PIXELS,
               (index % PIXELS) / IMG_WIDTH, index % IMG_WIDTH, what);
    end
  endtask

  always @(posedge clk) begin
    int index;
    int frame;

    if (rst_n && pipe_en) begin
      if (s_strobe && s_valid) begin
        index = int'(s_frame) * PIXELS + int'(s_row) * IMG_WIDTH + int'(s_col);
        sel_expect.push_back(index);
        lrc_expect.push_back(index);
      end

      if (sel_strobe && sel_valid) begin
        if (sel_expect.size() == 0) begin
          mismatch("select", -1, "output with nothing expected");
        end else begin
          index = sel_expect.pop_front();
          sel_checked++;
          if (sel_best_ok !== want_sel_ok[index]) begin
            mismatch("select", index, $sformatf(
                     "best_ok %0d, expected %0d", sel_best_ok, want_sel_ok[index]));
          end else if (sel_best_ok && (sel_best !== want_sel_best[index] ||
                                       sel_unique !== want_sel_unique[index] ||
                                       sel_frac !== want_sel_frac[index] ||
                                       sel_margin !== want_sel_margin[index])) begin
            mismatch("select", index, $sformatf(
                     "best %0d unique %0d frac %0d margin %0d, expected %0d %0d %0d %0d",
                     sel_best,
                     sel_unique,
                     $signed(
                         sel_frac
                     ),
                     sel_margin,
                     want_sel_best[index],
                     want_sel_unique[index],
                     $signed(
                         want_sel_frac[index]
                     ),
                     want_sel_margin[index]
                     ));
          end
        end
      end

      if (lrc_strobe && lrc_valid) begin
        if (lrc_expect.size() == 0) begin
          mismatch("lrc", -1, "output with nothing expected");
        end else begin
          index = lrc_expect.pop_front();
          frame = index / PIXELS;
          lrc_checked++;
          if (lrc_row !== 12'((index % PIXELS) / IMG_WIDTH) ||
              lrc_col !== 12'(index % IMG_WIDTH) || lrc_tag !== 1'(frame % 2) ||
              lrc_slot_b !== lrc_row[0] || lrc_first !== (lrc_col == 0) ||
              lrc_last !== (lrc_col == 12'(IMG_WIDTH - 1)) ||
              lrc_last_row !== (lrc_row == 12'(IMG_HEIGHT - 1)) ||
              lrc_luma8 !== pixel_luma8[index] || lrc_clamp !== pixel_clamp[index]) begin
            mismatch("lrc", index, $sformatf(
                     "sideband row %0d col %0d tag %0d", lrc_row, lrc_col, lrc_tag));
          end
          if (lrc_ok !== want_ok[index] || lrc_disp !== want_disp[index] ||
              lrc_conf !== want_conf[index] || (lrc_ok && lrc_index !== want_index[index])) begin
            mismatch("lrc", index, $sformatf(
                     "ok %0d disp %h conf %0d index %0d, expected %0d %h %0d %0d",
                     lrc_ok,
                     lrc_disp,
                     lrc_conf,
                     lrc_index,
                     want_ok[index],
                     want_disp[index],
                     want_conf[index],
                     want_index[index]
                     ));
          end
          if (lrc_ok) valid_seen++;
          while (frame_outputs.size() <= frame) frame_outputs.push_back(0);
          frame_outputs[frame]++;
          if (frame_outputs[frame] == PIXELS) frames_done++;
        end
      end
    end
  end

  // Run
  initial begin
    string folder;

    if (!$value$plusargs("data=%s", folder)) $fatal(1, "no +data=FOLDER given");
    load(folder);
    cfg_bank0 = frame_cfg[0];
    cfg_bank1 = frames > 1 ? frame_cfg[1] : frame_cfg[0];
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    while (frames_done < frames && cycle < MAX_CYCLES) @(posedge clk);
    repeat (200) @(posedge clk);

    if (cycle >= MAX_CYCLES) begin
      $display("timed out with %0d of %0d frames done", frames_done, frames);
      errors++;
    end
    if (sel_expect.size() != 0 || lrc_expect.size() != 0) begin
      $display("%0d select and %0d check results missing", sel_expect.size(), lrc_expect.size());
      errors++;
    end
    if (lrc_checked != frames * PIXELS || sel_checked != frames * PIXELS) begin
      $display("checked %0d select and %0d check results of %0d", sel_checked, lrc_checked,
               frames * PIXELS);
      errors++;
    end
    $display("gsn_select_tb W=%0d H=%0d D=%0d: %0d frames, %0d pixels, %0d valid, %0d cycles",
             IMG_WIDTH, IMG_HEIGHT, NUM_DISP, frames, lrc_checked, valid_seen, cycle);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  /* verilator lint_on PROCASSINIT */
  /* verilator lint_on BLKSEQ */

endmodule
