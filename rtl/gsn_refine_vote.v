`include "gsn_defs.vh"

// Vertical pass of refinement. Row A of a pair is delayed by the skew so that
// both rows of the pair meet at one column, and each B slot is a tick that
// works on that column: the pair's horizontal votes go into run-length lines
// and luma rows, and a job votes output rows y and y + 1 (y = A - 8) from the
// 16 closed lines above the pair, decoded in parallel, and from the pair
// itself, which reaches the vote uncompressed. After a frame's last pair, tail
// jobs vote its bottom rows at one column a cycle, back to back. The vote
// stages never freeze, so a tail keeps going while the pipeline waits.
module gsn_refine_vote #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           pipe_en,
    input  wire                           refine_en_bank0,
    input  wire                           refine_en_bank1,
    input  wire [       `GSN_LUMA8_W-1:0] arm_thr_bank0,
    input  wire [       `GSN_LUMA8_W-1:0] arm_thr_bank1,
    input  wire                           in_slot,
    input  wire                           in_stream,
    input  wire                           in_present,
    input  wire [  $clog2(IMG_WIDTH)-1:0] in_col,
    input  wire [         `GSN_ROW_W-1:0] in_row,
    input  wire                           in_tag,
    input  wire [       `GSN_LUMA8_W-1:0] in_luma,
    input  wire                           in_vote_valid,
    input  wire [   $clog2(NUM_DISP)-1:0] in_vote,
    input  wire [                    3:0] jobs_emitted,
    output wire                           run_overflow,
    output wire                           vote_wr_en,
    output wire [$clog2(8*IMG_WIDTH)-1:0] vote_wr_addr,
    output wire [ 2*$clog2(NUM_DISP)+3:0] vote_wr_data,
    output wire [                    3:0] jobs_done,
    output wire [  $clog2(IMG_WIDTH)-1:0] cols_done
);

  localparam IDX_W = $clog2(NUM_DISP);
  localparam COL_W = $clog2(IMG_WIDTH);
  localparam ROW_W = `GSN_ROW_W;
  localparam LUMA_W = `GSN_LUMA8_W;
  localparam VALUE_W = IDX_W + 1;
  localparam SKEW = `GSN_SKEW;

  // Nine pairs of lines: eight closed pairs above the current one
  localparam PAIRS = 9;
  localparam PAIR_W = 4;
  localparam [PAIR_W-1:0] PAIR_COUNT = PAIRS;
  localparam LINES = 2 * PAIRS;
  localparam REACH = 8;
  localparam POSITIONS = 2 * REACH + 2;
  localparam TAPS = 2 * REACH + 1;

  // Eight vote slots, one for each pair of rows of the record ring
  localparam JOB_W = 4;
  localparam SLOT_W = 3;
  localparam VOTE_JOBS = 8;
  localparam VOTE_DEPTH = VOTE_JOBS * IMG_WIDTH;
  localparam VADDR_W = $clog2(VOTE_DEPTH);
  localparam [JOB_W-1:0] SLOTS = VOTE_JOBS;

  localparam MODE_LATENCY = $clog2(TAPS) + 2;

  localparam [31:0] LAST_COL_FULL = IMG_WIDTH - 1;
  localparam [31:0] HEIGHT_FULL = IMG_HEIGHT;
  localparam [31:0] WIDTH_FULL = IMG_WIDTH;
  localparam [COL_W-1:0] LAST_COL = LAST_COL_FULL[COL_W-1:0];
  localparam [ROW_W:0] HEIGHT = HEIGHT_FULL[ROW_W:0];
  localparam [ROW_W:0] REACH_ROWS = REACH;
  localparam [ROW_W:0] PAIR_ROWS = 2;
  localparam [ROW_W-1:0] NEXT_TOP = 2;
  localparam [ROW_W-1:0] TAIL_LEAD = 6;
  localparam [ROW_W-1:0] TOP_LEAD = REACH;
  localparam [VADDR_W-1:0] SLOT_WORDS = WIDTH_FULL[VADDR_W-1:0];

  function [PAIR_W-1:0] next_pair;
    input [PAIR_W-1:0] pair;
    begin
      next_pair = (pair == PAIRS - 1) ? {PAIR_W{1'b0}} : pair + 1'b1;
    end
  endfunction

  function [LUMA_W-1:0] abs_diff;
    input [LUMA_W-1:0] a;
    input [LUMA_W-1:0] b;
    begin
      abs_diff = (a > b) ? a - b : b - a;
    end
  endfunction

  integer i;
  integer j;
  genvar g;

  // Skew delay of row A
  reg                delay_present_reg                        [0:SKEW];
  reg  [  COL_W-1:0] delay_col_reg                            [0:SKEW];
  reg  [  ROW_W-1:0] delay_row_reg                            [0:SKEW];
  reg                delay_tag_reg                            [0:SKEW];
  reg  [ LUMA_W-1:0] delay_luma_reg                           [0:SKEW];
  reg  [VALUE_W-1:0] delay_value_reg                          [0:SKEW];
  reg                delay_first_reg                          [0:SKEW];
  reg                delay_last_reg                           [0:SKEW];
  reg                delay_bottom_reg                         [0:SKEW];

  wire               a_shift = pipe_en & in_slot & ~in_stream;
  wire [VALUE_W-1:0] in_value = {in_vote_valid, in_vote};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i <= SKEW; i = i + 1) begin
        delay_present_reg[i] <= 1'b0;
      end
    end else if (a_shift) begin
      delay_present_reg[0] <= in_present;
      for (i = 1; i <= SKEW; i = i + 1) begin
        delay_present_reg[i] <= delay_present_reg[i-1];
      end
    end
  end

  always @(posedge clk) begin
    if (a_shift) begin
      delay_col_reg[0] <= in_col;
      delay_row_reg[0] <= in_row;
      delay_tag_reg[0] <= in_tag;
      delay_luma_reg[0] <= in_luma;
      delay_value_reg[0] <= in_value;
      delay_first_reg[0] <= (in_col == {COL_W{1'b0}});
      delay_last_reg[0] <= (in_col == LAST_COL);
      delay_bottom_reg[0] <= ({1'b0, in_row} + PAIR_ROWS >= HEIGHT);
      for (i = 1; i <= SKEW; i = i + 1) begin
        delay_col_reg[i]    <= delay_col_reg[i-1];
        delay_row_reg[i]    <= delay_row_reg[i-1];
        delay_tag_reg[i]    <= delay_tag_reg[i-1];
        delay_luma_reg[i]   <= delay_luma_reg[i-1];
        delay_value_reg[i]  <= delay_value_reg[i-1];
        delay_first_reg[i]  <= delay_first_reg[i-1];
        delay_last_reg[i]   <= delay_last_reg[i-1];
        delay_bottom_reg[i] <= delay_bottom_reg[i-1];
      end
    end
  end

  // Pair event
  wire tick = pipe_en & in_slot & in_stream;
  wire event_valid = tick & delay_present_reg[SKEW];
  wire [COL_W-1:0] event_col = delay_col_reg[SKEW];
  wire [ROW_W-1:0] event_row = delay_row_reg[SKEW];
  wire event_tag = delay_tag_reg[SKEW];
  wire event_b = in_present;
  // The column and row compares ride along the delay, because the delayed
  // column also addresses every tile of the line RAMs.
  wire event_first = delay_first_reg[SKEW];
  wire event_last = delay_last_reg[SKEW];
  wire event_job = event_valid & (event_row >= REACH);
  wire frame_end = event_valid & event_last & delay_bottom_reg[SKEW];

  reg [PAIR_W-1:0] pair_reg;
  reg [PAIR_W-1:0] pair_next_reg;
  wire [PAIR_W-1:0] event_pair = event_first ? pair_next_reg : pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_reg      <= {PAIR_W{1'b0}};
      pair_next_reg <= {PAIR_W{1'b0}};
    end else if (event_valid && event_first) begin
      pair_reg      <= pair_next_reg;
      pair_next_reg <= next_pair(pair_next_reg);
    end
  end

  // Tail jobs
  // A job takes one column a cycle and starts as soon as a vote slot is free,
  // without waiting for the read-out. The slots match the ring's 16 rows, and
  // a job waits only where one-row jobs of odd frames leave nine jobs in 15 or
  // 16 ring rows. The next frame's pair k writes the lines that tail jobs 1 to
  // k read, and it comes 4W or more after the one before it, well after the
  // tail job has decoded them.
  reg tail_active_reg;
  reg [COL_W-1:0] tail_col_reg;
  reg [ROW_W-1:0] tail_top_reg;
  reg [PAIR_W-1:0] tail_pair_reg;
  reg tail_tag_reg;
  reg tail_start_ok_reg;
  reg [JOB_W-1:0] jobs_started_reg;

  wire [JOB_W-1:0] jobs_waiting = jobs_started_reg - jobs_emitted;
  wire slot_free = jobs_waiting < SLOTS;
  wire tail_begin = tail_col_reg == {COL_W{1'b0}};
  wire tail_step = tail_active_reg & (~tail_begin | tail_start_ok_reg);
  wire tail_row_end = tail_step & (tail_col_reg == LAST_COL);
  wire tail_end = tail_row_end & ({1'b0, tail_top_reg} + PAIR_ROWS >= HEIGHT);

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_start_ok_reg <= 1'b0;
    end else begin
      tail_start_ok_reg <= slot_free & ~tail_step;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_active_reg <= 1'b0;
    end else if (frame_end) begin
      tail_active_reg <= 1'b1;
    end else if (tail_end) begin
      tail_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (frame_end) begin
      tail_col_reg  <= {COL_W{1'b0}};
      tail_top_reg  <= event_row - TAIL_LEAD;
      tail_pair_reg <= next_pair(event_pair);
      tail_tag_reg  <= event_tag;
    end else if (tail_step) begin
      if (tail_col_reg == LAST_COL) begin
        tail_col_reg  <= {COL_W{1'b0}};
        tail_top_reg  <= tail_top_reg + NEXT_TOP;
        tail_pair_reg <= next_pair(tail_pair_reg);
      end else begin
        tail_col_reg <= tail_col_reg + 1'b1;
      end
    end
  end

  // Job of this cycle: output rows top and top + 1 at one column
  wire              job_tail = tail_step;
  wire              job_valid = event_job | job_tail;
  wire [ COL_W-1:0] job_col = event_job ? event_col : tail_col_reg;
  wire [ ROW_W-1:0] job_top = event_job ? event_row - TOP_LEAD : tail_top_reg;
  wire [PAIR_W-1:0] job_pair = event_job ? event_pair : tail_pair_reg;
  wire              job_tag = event_job ? event_tag : tail_tag_reg;
  wire              job_first = event_job ? event_first : tail_begin;
  wire [SLOT_W-1:0] job_slot = job_first ? jobs_started_reg[SLOT_W-1:0] :
      jobs_started_reg[SLOT_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_started_reg <= {JOB_W{1'b0}};
    end else if (job_valid && job_first) begin
      jobs_started_reg <= jobs_started_reg + 1'b1;
    end
  end

  // Line ports
  wire [        LINES-1:0] enc_tick;
  wire [        LINES-1:0] dec_tick;
  wire [        LINES-1:0] enc_overflow;
  wire [        LINES-1:0] enc_overflow_start;
  wire [LINES*VALUE_W-1:0] dec_value;
  wire [        LINES-1:0] dec_overflow;
  wire [ LINES*LUMA_W-1:0] luma_rd_data;
  wire [        LINES-1:0] line_active;

  // Stage 0: the job registered
  // The lines a job decodes are found here, so the decoders and the luma
  // reads start from registers.
  wire [        LINES-1:0] line_decode_next;
  reg                      s0_valid_reg;
  reg  [        LINES-1:0] s0_decode_reg;
  reg  [        COL_W-1:0] s0_col_reg;
  reg  [        ROW_W-1:0] s0_top_reg;
  reg  [       PAIR_W-1:0] s0_pair_reg;
  reg                      s0_tag_reg;
  reg  [       SLOT_W-1:0] s0_job_reg;
  reg  [       LUMA_W-1:0] s0_luma_reg        [0:1];
  reg  [      VALUE_W-1:0] s0_value_reg       [0:1];
  reg  [              1:0] s0_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg  <= 1'b0;
      s0_decode_reg <= {LINES{1'b0}};
    end else begin
      s0_valid_reg  <= job_valid;
      s0_decode_reg <= line_decode_next;
    end
  end

  always @(posedge clk) begin
    s0_col_reg         <= job_col;
    s0_top_reg         <= job_top;
    s0_pair_reg        <= job_pair;
    s0_tag_reg         <= job_tag;
    s0_job_reg         <= job_slot;
    s0_luma_reg[0]     <= delay_luma_reg[SKEW];
    s0_luma_reg[1]     <= in_luma;
    s0_value_reg[0]    <= delay_value_reg[SKEW];
    s0_value_reg[1]    <= in_value;
    s0_overflow_reg[0] <= |(enc_overflow & enc_tick &{PAIRS{2'b01}});
    s0_overflow_reg[1] <= |(enc_overflow & enc_tick &{PAIRS{2'b10}});
  end

  // Lines
  // Line 2q + b holds row b of the pair in slot q. A job at slot pair p reads
  // the eight slot pairs after p, oldest first, as positions 0 to 15. The
  // decoders run in every cycle out of reset, like the stages after them.

  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_line
      localparam [31:0] SLOT_FULL = g / 2;
      localparam [PAIR_W-1:0] SLOT = SLOT_FULL[PAIR_W-1:0];
      localparam STREAM = g % 2;
      localparam [PAIR_W:0] SLOT_AHEAD = SLOT + PAIRS - 1;
      localparam [ROW_W:0] STREAM_ROW = STREAM;

      wire [PAIR_W:0] ahead = SLOT_AHEAD - {1'b0, job_pair};
      wire [PAIR_W:0] relative = (ahead >= PAIRS) ? ahead - PAIRS : ahead;
      wire [ROW_W:0] depth = {{(ROW_W - PAIR_W - 1) {1'b0}}, relative, 1'b0} + STREAM_ROW +
          {1'b0, job_top};
      wire in_frame = (depth >= REACH_ROWS) & (depth < HEIGHT + REACH_ROWS);

      assign line_active[g] = relative != PAIRS - 1;
      assign enc_tick[g] = event_valid & (event_pair == SLOT) & ((STREAM == 0) | event_b);
      assign line_decode_next[g] = job_valid & line_active[g] & in_frame;
      assign dec_tick[g] = s0_decode_reg[g];

      gsn_refine_rlc #(
          .IMG_WIDTH(IMG_WIDTH),
          .VALUE_W  (VALUE_W)
      ) u_rlc (
          .clk               (clk),
          .rst_n             (rst_n),
          .enable            (rst_n),
          .enc_tick          (enc_tick[g]),
          .enc_col           (event_col),
          .enc_value         ((STREAM == 0) ? delay_value_reg[SKEW] : in_value),
          .enc_overflow      (enc_overflow[g]),
          .enc_overflow_start(enc_overflow_start[g]),
          .dec_tick          (dec_tick[g]),
          .dec_col           (s0_col_reg),
          .dec_value         (dec_value[g*VALUE_W+:VALUE_W]),
          .dec_overflow      (dec_overflow[g])
      );

      // Luma row
      gsn_ram_1r1w #(
          .DEPTH(IMG_WIDTH),
          .WIDTH(LUMA_W)
      ) u_luma (
          .clk    (clk),
          .wr_en  (rst_n & enc_tick[g]),
          .wr_addr(event_col),
          .wr_data((STREAM == 0) ? delay_luma_reg[SKEW] : in_luma),
          .rd_en  (rst_n & dec_tick[g]),
          .rd_addr(s0_col_reg),
          .rd_data(luma_rd_data[g*LUMA_W+:LUMA_W])
      );
    end
  endgenerate

  // Overflow count
  // Rows A and B can both run out of budget on one tick, so B's count goes
  // out a cycle later. Ticks are four cycles apart.
  wire refine_en = event_tag ? refine_en_bank1 : refine_en_bank0;
  reg  overflow_a_reg;
  reg  overflow_b_reg;
  reg  overflow_b_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_a_reg      <= 1'b0;
      overflow_b_reg      <= 1'b0;
      overflow_b_late_reg <= 1'b0;
    end else begin
      overflow_a_reg      <= refine_en & (|(enc_overflow_start &{PAIRS{2'b01}}));
      overflow_b_reg      <= refine_en & (|(enc_overflow_start &{PAIRS{2'b10}}));
      overflow_b_late_reg <= overflow_b_reg;
    end
  end

  assign run_overflow = overflow_a_reg | overflow_b_late_reg;

  // Stage 1: decoded lines and the current pair
  reg               s1_valid_reg;
  reg [  COL_W-1:0] s1_col_reg;
  reg [  ROW_W-1:0] s1_top_reg;
  reg [ PAIR_W-1:0] s1_pair_reg;
  reg               s1_tag_reg;
  reg [ SLOT_W-1:0] s1_job_reg;
  reg [ LUMA_W-1:0] s1_luma_reg     [0:1];
  reg [VALUE_W-1:0] s1_value_reg    [0:1];
  reg [        1:0] s1_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_col_reg         <= s0_col_reg;
    s1_top_reg         <= s0_top_reg;
    s1_pair_reg        <= s0_pair_reg;
    s1_tag_reg         <= s0_tag_reg;
    s1_job_reg         <= s0_job_reg;
    s1_luma_reg[0]     <= s0_luma_reg[0];
    s1_luma_reg[1]     <= s0_luma_reg[1];
    s1_value_reg[0]    <= s0_value_reg[0];
    s1_value_reg[1]    <= s0_value_reg[1];
    s1_overflow_reg[0] <= s0_overflow_reg[0];
    s1_overflow_reg[1] <= s0_overflow_reg[1];
  end

  // Stage 2: lines turned into positions, top row first
  wire [ POSITIONS*LUMA_W-1:0] position_luma;
  wire [POSITIONS*VALUE_W-1:0] position_value;
  wire [        POSITIONS-1:0] position_overflow;
  wire [        POSITIONS-1:0] position_inside;

  generate
    for (g = 0; g < POSITIONS; g = g + 1) begin : g_position
      localparam [PAIR_W:0] AHEAD = 1 + g / 2;
      localparam [ROW_W:0] DEPTH = g;
      wire [ROW_W:0] depth = {1'b0, s1_top_reg} + DEPTH;

      assign position_inside[g] = (depth >= REACH_ROWS) & (depth < HEIGHT + REACH_ROWS);

      if (g < POSITIONS - 2) begin : g_decoded
        wire [PAIR_W:0] sum = {1'b0, s1_pair_reg} + AHEAD;
        wire [PAIR_W-1:0] slot = (sum >= PAIRS) ? sum[PAIR_W-1:0] - PAIR_COUNT : sum[PAIR_W-1:0];
        reg [LUMA_W-1:0] luma_pick;
        reg [VALUE_W-1:0] value_pick;
        reg overflow_pick;
        integer q;

        // An and-or pick over the nine slot pairs, so no index runs past the lines
        always @* begin
          luma_pick = {LUMA_W{1'b0}};
          value_pick = {VALUE_W{1'b0}};
          overflow_pick = 1'b0;
          for (q = 0; q < PAIRS; q = q + 1) begin
            if (slot == q[PAIR_W-1:0]) begin
              luma_pick = luma_rd_data[(2*q+g%2)*LUMA_W+:LUMA_W];
              value_pick = dec_value[(2*q+g%2)*VALUE_W+:VALUE_W];
              overflow_pick = dec_overflow[2*q+g%2];
            end
          end
        end

        assign position_luma[g*LUMA_W+:LUMA_W] = luma_pick;
        assign position_value[g*VALUE_W+:VALUE_W] = value_pick;
        assign position_overflow[g] = overflow_pick;
      end else begin : g_pair
        assign position_luma[g*LUMA_W+:LUMA_W] = s1_luma_reg[g-POSITIONS+2];
        assign position_value[g*VALUE_W+:VALUE_W] = s1_value_reg[g-POSITIONS+2];
        assign position_overflow[g] = s1_overflow_reg[g-POSITIONS+2];
      end
    end
  endgenerate

  reg                         s2_valid_reg;
  reg [            COL_W-1:0] s2_col_reg;
  reg                         s2_tag_reg;
  reg [           SLOT_W-1:0] s2_job_reg;
  reg [ POSITIONS*LUMA_W-1:0] s2_luma_reg;
  reg [POSITIONS*VALUE_W-1:0] s2_value_reg;
  reg [        POSITIONS-1:0] s2_overflow_reg;
  reg [        POSITIONS-1:0] s2_inside_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_col_reg      <= s1_col_reg;
    s2_tag_reg      <= s1_tag_reg;
    s2_job_reg      <= s1_job_reg;
    s2_luma_reg     <= position_luma;
    s2_value_reg    <= position_value;
    s2_overflow_reg <= position_overflow;
    s2_inside_reg   <= position_inside;
  end

  // Stage 3: arm steps of both rows, centers at positions 8 and 9
  wire [LUMA_W-1:0] thr = s2_tag_reg ? arm_thr_bank1 : arm_thr_bank0;
  reg [2*REACH-1:0] step_next[0:1];
  reg [2*REACH-1:0] s3_step_reg[0:1];
  reg [LUMA_W-1:0] center_luma;
  integer center;

  // Step k - 1 of a row's up half is k rows above its center, and of the down
  // half k rows below
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      center = REACH + i;
      center_luma = s2_luma_reg[center*LUMA_W+:LUMA_W];
      for (j = 1; j <= REACH; j = j + 1) begin
        step_next[i][j-1] = s2_inside_reg[center-j] &&
            (abs_diff(s2_luma_reg[(center-j)*LUMA_W+:LUMA_W], center_luma) <= thr);
        step_next[i][REACH+j-1] = s2_inside_reg[center+j] &&
            (abs_diff(s2_luma_reg[(center+j)*LUMA_W+:LUMA_W], center_luma) <= thr);
      end
    end
  end

  reg                         s3_valid_reg;
  reg [            COL_W-1:0] s3_col_reg;
  reg [           SLOT_W-1:0] s3_job_reg;
  reg [POSITIONS*VALUE_W-1:0] s3_value_reg;
  reg [        POSITIONS-1:0] s3_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_col_reg      <= s2_col_reg;
    s3_job_reg      <= s2_job_reg;
    s3_value_reg    <= s2_value_reg;
    s3_overflow_reg <= s2_overflow_reg;
    s3_step_reg[0]  <= step_next[0];
    s3_step_reg[1]  <= step_next[1];
  end

  // Stage 4: segments, voters and the overflow rule
  // Tap t of row i is position t + i. A segment that reaches an overflowed
  // column in any of its rows takes the row's own horizontal vote.
  reg [TAPS-1:0] segment[0:1];
  reg [TAPS-1:0] member_next[0:1];
  reg [1:0] touched_next;

  reg up_run;
  reg down_run;

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      segment[i][REACH] = 1'b1;
      up_run = 1'b1;
      down_run = 1'b1;
      for (j = 1; j <= REACH; j = j + 1) begin
        up_run = up_run & s3_step_reg[i][j-1];
        down_run = down_run & s3_step_reg[i][REACH+j-1];
        segment[i][REACH-j] = up_run;
        segment[i][REACH+j] = down_run;
      end
      for (j = 0; j < TAPS; j = j + 1) begin
        member_next[i][j] = segment[i][j] & s3_value_reg[(j+i)*VALUE_W+IDX_W];
      end
      touched_next[i] = |(segment[i] & s3_overflow_reg[i+:TAPS]);
    end
  end

  reg                       s4_valid_reg;
  reg [          COL_W-1:0] s4_col_reg;
  reg [        VADDR_W-1:0] s4_addr_reg;
  reg [           TAPS-1:0] s4_member_reg  [0:1];
  reg [POSITIONS*IDX_W-1:0] s4_index_reg;
  reg [                1:0] s4_touched_reg;
  reg [        VADDR_W-1:0] slot_base;
  reg [POSITIONS*IDX_W-1:0] s4_index_next;

  always @* begin
    for (i = 0; i < POSITIONS; i = i + 1) begin
      s4_index_next[i*IDX_W+:IDX_W] = s3_value_reg[i*VALUE_W+:IDX_W];
    end
    slot_base = SLOT_WORDS * {{(VADDR_W - SLOT_W) {1'b0}}, s3_job_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_col_reg       <= s3_col_reg;
    s4_addr_reg      <= slot_base + {{(VADDR_W - COL_W) {1'b0}}, s3_col_reg};
    s4_member_reg[0] <= member_next[0];
    s4_member_reg[1] <= member_next[1];
    s4_index_reg     <= s4_index_next;
    s4_touched_reg   <= touched_next;
  end

  // Stage 5 on: modes of both rows
  wire [1:0] mode_valid;
  wire [2*IDX_W-1:0] mode_vote;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_mode
      gsn_refine_mode #(
          .TAPS   (TAPS),
          .VALUE_W(IDX_W)
      ) u_mode (
          .clk       (clk),
          .enable    (1'b1),
          .value     (s4_index_reg[g*IDX_W+:TAPS*IDX_W]),
          .member    (s4_member_reg[g]),
          .vote_valid(mode_valid[g]),
          .vote      (mode_vote[g*IDX_W+:IDX_W])
      );
    end
  endgenerate

  reg [MODE_LATENCY-1:0] mode_pipe_valid_reg;
  reg [MODE_LATENCY-1:0] mode_last_reg;
  reg [COL_W-1:0] mode_next_col_reg[0:MODE_LATENCY-1];
  reg [VADDR_W-1:0] mode_addr_reg[0:MODE_LATENCY-1];
  reg [1:0] mode_touched_reg[0:MODE_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_pipe_valid_reg <= {MODE_LATENCY{1'b0}};
    end else begin
      mode_pipe_valid_reg <= {mode_pipe_valid_reg[MODE_LATENCY-2:0], s4_valid_reg};
    end
  end

  always @(posedge clk) begin
    mode_last_reg <= {mode_last_reg[MODE_LATENCY-2:0], s4_col_reg == LAST_COL};
    mode_next_col_reg[0] <= s4_col_reg + 1'b1;
    mode_addr_reg[0] <= s4_addr_reg;
    mode_touched_reg[0] <= s4_touched_reg;
    for (i = 1; i < MODE_LATENCY; i = i + 1) begin
      mode_next_col_reg[i] <= mode_next_col_reg[i-1];
      mode_addr_reg[i]    <= mode_addr_reg[i-1];
      mode_touched_reg[i] <= mode_touched_reg[i-1];
    end
  end

  // Vote words, {touched, valid, vote} for each row
  // A touched column takes the pixel's horizontal vote, which only the record
  // ring still holds, so the read-out makes that choice.
  wire               done_last = mode_last_reg[MODE_LATENCY-1];
  wire [        1:0] done_touched = mode_touched_reg[MODE_LATENCY-1];
  wire               done_write = mode_pipe_valid_reg[MODE_LATENCY-1];

  // Vote RAM write
  // The write goes out a cycle late from registers loaded every cycle, because
  // its address and data reach every tile of the vote RAM and the mode
  // registers also hold their own value. Progress below still counts the
  // column at once. The read-out judges readiness through a register, so a
  // counted column is read two cycles later at the earliest.
  reg                vote_write_reg;
  reg  [VADDR_W-1:0] vote_addr_reg;
  reg  [2*IDX_W+3:0] vote_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vote_write_reg <= 1'b0;
    end else begin
      vote_write_reg <= done_write;
    end
    vote_addr_reg <= mode_addr_reg[MODE_LATENCY-1];
    vote_word_reg <= {
      done_touched[1],
      mode_valid[1],
      mode_vote[2*IDX_W-1:IDX_W],
      done_touched[0],
      mode_valid[0],
      mode_vote[IDX_W-1:0]
    };
  end

  // No write in reset, where the register still holds what it had before it
  assign vote_wr_en   = rst_n & vote_write_reg;
  assign vote_wr_addr = vote_addr_reg;
  assign vote_wr_data = vote_word_reg;

  // Progress, for the raster read-out
  // The column after the written one and the last-column flag ride along with
  // the mode, because the write address, which shares its low bits with the
  // column at full width, drives every tile of the vote RAM.
  reg [JOB_W-1:0] jobs_done_reg;
  reg [COL_W-1:0] cols_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_done_reg <= {JOB_W{1'b0}};
      cols_done_reg <= {COL_W{1'b0}};
    end else if (done_write) begin
      if (done_last) begin
        jobs_done_reg <= jobs_done_reg + 1'b1;
        cols_done_reg <= {COL_W{1'b0}};
      end else begin
        cols_done_reg <= mode_next_col_reg[MODE_LATENCY-1];
      end
    end
  end

  assign jobs_done = jobs_done_reg;
  assign cols_done = cols_done_reg;

endmodule
