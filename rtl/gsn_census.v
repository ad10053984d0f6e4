// Census of both rectified views, emitted as pair-interleaved slots
`include "gsn_defs.vh"

// Pair p walks rows A = 2p and B = 2p+1 through a 9x7 window, B eight columns
// behind A, and emits A in the first slot of each slot pair and B in the
// second. A free-running phase keeps the slots going between pairs and gives
// each slot pair a left read and a right read of the ring, while the ring
// takes a rectified pixel in any enabled cycle. The next pair of a frame
// starts reading as soon as the current one has read its last column, so
// back-to-back pairs start their A rows exactly 4W cycles apart while the
// earlier B row finishes. A pair starts only once its newest row is complete,
// so its steps are never held inside a row. Ring rows are
// counted rather than looked up by row number, so every frame must deliver
// exactly H rows in order, starting at row 0 after reset.
module gsn_census #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    /* verilator lint_off UNUSEDPARAM */
    // Every unit takes the three size parameters
    parameter NUM_DISP   = `GSN_NUM_DISP
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the search offset and the edge threshold are used here
    input  wire [  `GSN_CFG_W-1:0] cfg_bank0,
    input  wire [  `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    s_rect_valid,
    input  wire [ `GSN_LUMA_W-1:0] s_rect_luma_l,
    input  wire [ `GSN_LUMA_W-1:0] s_rect_luma_r,
    input  wire                    s_rect_clamp_l,
    /* verilator lint_off UNUSEDSIGNAL */
    // Rows are counted, so the row and tag of a pixel are only checked
    input  wire [  `GSN_ROW_W-1:0] s_rect_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `GSN_COL_W-1:0] s_rect_col,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    s_rect_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    row_free,
    output wire                    idle,
    input  wire                    pair_start,
    input  wire [  `GSN_ROW_W-1:0] pair_index,
    input  wire                    pair_tag,
    output reg                     m_strobe,
    output reg                     m_slot_b,
    output reg                     m_valid,
    output reg  [  `GSN_ROW_W-1:0] m_row,
    output reg  [  `GSN_COL_W-1:0] m_col,
    output reg                     m_tag,
    output reg                     m_first,
    output reg                     m_last,
    output reg                     m_last_row,
    output reg  [`GSN_LUMA8_W-1:0] m_luma8,
    output reg                     m_clamp,
    output reg  [  `GSN_SIG_W-1:0] m_left_sig,
    output reg  [  `GSN_SIG_W-1:0] m_right_sig,
    output reg                     m_right_valid,
    output reg  [ `GSN_EDGE_W-1:0] m_edge
);

  localparam LUMA_W = `GSN_LUMA_W;
  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam SIG_W = `GSN_SIG_W;
  localparam EDGE_W = `GSN_EDGE_W;
  localparam OFFSET_W = `GSN_OFFSET_W;
  localparam ADDR_W = $clog2(IMG_WIDTH);
  localparam RING_ROWS = 16;
  localparam SLOT_W = 4;
  localparam SEQ_W = 6;
  localparam WIN_ROWS = 8;
  localparam SKEW = `GSN_SKEW;
  localparam PREFILL = 4;
  localparam REACH = 4;
  localparam REACH_W = 3;
  localparam integer LAST_STEP = IMG_WIDTH + SKEW + PREFILL - 1;
  localparam STEP_W = COL_W;
  localparam SIGNED_ROW_W = ROW_W + 2;
  localparam SIGNED_COL_W = (STEP_W > OFFSET_W ? STEP_W : OFFSET_W) + 2;

  localparam integer WIDTH_LAST = IMG_WIDTH - 1;
  localparam integer HEIGHT_LAST = IMG_HEIGHT - 1;
  localparam integer A_LAST = IMG_WIDTH + PREFILL - 1;
  localparam integer FRAME_ROWS_INT = IMG_HEIGHT;
  localparam integer WIDTH_INT = IMG_WIDTH;
  localparam [ADDR_W-1:0] LAST_ADDR = WIDTH_LAST[ADDR_W-1:0];
  localparam [SIGNED_COL_W-1:0] COL_LAST = WIDTH_LAST[SIGNED_COL_W-1:0];
  localparam [STEP_W-1:0] STEP_LAST = LAST_STEP[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_READ_END = WIDTH_INT[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_A_FIRST = PREFILL;
  localparam [STEP_W-1:0] STEP_A_LAST = A_LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_B_FIRST = PREFILL + SKEW;
  localparam [SIGNED_COL_W-1:0] A_DELAY = PREFILL;
  localparam [SIGNED_COL_W-1:0] B_DELAY = PREFILL + SKEW;
  localparam [SIGNED_ROW_W-1:0] LAST_ROW = HEIGHT_LAST[SIGNED_ROW_W-1:0];
  localparam [SIGNED_ROW_W-1:0] FRAME_ROWS = FRAME_ROWS_INT[SIGNED_ROW_W-1:0];
  localparam [SIGNED_ROW_W-1:0] ROW_TWO = 2;
  localparam [SEQ_W-1:0] SEQ_TWO = 2;

  // Slot pair phases
  localparam [1:0] PH_LEFT = 2'd0;
  localparam [1:0] PH_RIGHT = 2'd1;
  localparam [1:0] PH_SHIFT = 2'd3;

  // Set-up states
  localparam [1:0] SETUP_IDLE = 2'd0;
  localparam [1:0] SETUP_LOAD = 2'd1;
  localparam [1:0] SETUP_CLAMP = 2'd2;
  localparam [1:0] SETUP_READY = 2'd3;

  // Columns a window tap may reach past the pixel, at most REACH, so that a
  // tap beyond the row repeats the row's end column
  function [REACH_W-1:0] reach_to;
    input [SIGNED_COL_W-1:0] distance;
    begin
      if (distance[SIGNED_COL_W-1]) reach_to = {REACH_W{1'b0}};
      else if (distance > REACH) reach_to = REACH;
      else reach_to = distance[REACH_W-1:0];
    end
  endfunction

  // Phase
  // The phase and the strobe stages leave reset part way through a slot, so
  // the strobe alternates from the first enabled cycle on.
  reg [1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 2'd1;
    end else if (pipe_en) begin
      phase_reg <= phase_reg + 2'd1;
    end
  end

  // Pair command
  // A start is latched in any cycle, so a command issued during a freeze is
  // kept, and taken in the next enabled cycle.
  reg             start_pending_reg;
  reg [ROW_W-1:0] start_index_reg;
  reg             start_tag_reg;
  reg [      1:0] setup_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_pending_reg <= 1'b0;
    end else if (pair_start) begin
      start_pending_reg <= 1'b1;
    end else if (pipe_en && setup_state_reg == SETUP_IDLE) begin
      start_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pair_start) begin
      start_index_reg <= pair_index;
      start_tag_reg   <= pair_tag;
    end
  end

  assign idle = (setup_state_reg == SETUP_IDLE) && !start_pending_reg;

  // Running pairs
  // The current pair reads the ring for its steps 0 to W-1. Once it is past
  // them the next pair may take over, and the current one carries on as the
  // previous pair for its last twelve steps, which emit A to column W-1 and
  // B, eight columns behind, to its end. Both pairs step together and share
  // the window, whose border taps keep each pixel on its own pair's columns.
  reg cur_active_reg;
  reg [STEP_W-1:0] cur_step_reg;
  reg [SIGNED_COL_W-1:0] cur_right_reg;
  reg [WIN_ROWS*SLOT_W-1:0] cur_slot_reg;
  reg [SEQ_W-1:0] cur_top_seq_reg;
  reg [SEQ_W-1:0] cur_low_next_reg;
  reg [ROW_W-1:0] cur_row_a_reg;
  reg cur_tag_reg;
  reg cur_has_b_reg;
  reg cur_last_pair_reg;
  reg cur_last_row_a_reg;
  reg cur_last_row_b_reg;
  reg cur_up_a_reg;

  reg prev_active_reg;
  reg [STEP_W-1:0] prev_step_reg;
  reg [SIGNED_COL_W-1:0] prev_right_reg;
  reg [WIN_ROWS*SLOT_W-1:0] prev_slot_reg;
  reg [SEQ_W-1:0] prev_low_next_reg;
  reg [ROW_W-1:0] prev_row_a_reg;
  reg prev_tag_reg;
  reg prev_has_b_reg;
  reg prev_last_pair_reg;
  reg prev_last_row_a_reg;
  reg prev_last_row_b_reg;
  reg prev_up_a_reg;

  reg [SEQ_W-1:0] low_reg;
  reg [SEQ_W-1:0] frame_base_reg;
  reg avail_reg;
  reg fetch_reg;
  reg right_prev_reg;
  reg right_read_reg;
  wire step;

  wire take;
  wire [SEQ_W-1:0] received_seq;
  wire [SEQ_W-1:0] written_seq;
  wire [ADDR_W-1:0] written_col;

  // Set-up of the next pair
  reg [ROW_W-1:0] setup_pair_reg;
  reg setup_tag_reg;
  reg [OFFSET_W-1:0] setup_offset_reg;
  reg setup_has_b_reg;
  reg setup_last_pair_reg;
  reg setup_last_row_a_reg;
  reg setup_last_row_b_reg;
  reg setup_up_a_reg;
  wire [SIGNED_ROW_W-1:0] window_row[0:WIN_ROWS-1];

  wire [SIGNED_ROW_W-1:0] pair_row = {1'b0, setup_pair_reg, 1'b0};
  wire [        OFFSET_W-1:0] offset_pair =
      setup_tag_reg ? cfg_bank1[`GSN_CFG_OFFSET] : cfg_bank0[`GSN_CFG_OFFSET];

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_state_reg <= SETUP_IDLE;
    end else if (pipe_en) begin
      case (setup_state_reg)
        SETUP_IDLE:  if (start_pending_reg) setup_state_reg <= SETUP_LOAD;
        SETUP_LOAD:  setup_state_reg <= SETUP_CLAMP;
        SETUP_CLAMP: setup_state_reg <= SETUP_READY;
        default:     if (take) setup_state_reg <= SETUP_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      if (setup_state_reg == SETUP_IDLE && start_pending_reg) begin
        setup_pair_reg <= start_index_reg;
        setup_tag_reg  <= start_tag_reg;
      end

      if (setup_state_reg == SETUP_LOAD) begin
        setup_offset_reg     <= offset_pair;
        setup_has_b_reg      <= pair_row < LAST_ROW;
        setup_last_pair_reg  <= pair_row + ROW_TWO > LAST_ROW;
        setup_last_row_a_reg <= pair_row == LAST_ROW;
        setup_last_row_b_reg <= pair_row + 1'b1 == LAST_ROW;
        setup_up_a_reg       <= setup_pair_reg != {ROW_W{1'b0}};
      end
    end
  end

  // Window rows of the next pair, clamped to the frame
  genvar win;
  generate
    for (win = 0; win < WIN_ROWS; win = win + 1) begin : g_row
      localparam [SIGNED_ROW_W-1:0] ROW_STEP = win;
      localparam [SIGNED_ROW_W-1:0] ROW_BACK = 3;

      reg [SIGNED_ROW_W-1:0] raw_reg;
      reg [SIGNED_ROW_W-1:0] row_reg;

      always @(posedge clk) begin
        if (pipe_en) begin
          if (setup_state_reg == SETUP_LOAD) begin
            raw_reg <= pair_row + ROW_STEP - ROW_BACK;
          end
          if (setup_state_reg == SETUP_CLAMP) begin
            if (raw_reg[SIGNED_ROW_W-1]) begin
              row_reg <= {SIGNED_ROW_W{1'b0}};
            end else if (raw_reg > LAST_ROW) begin
              row_reg <= LAST_ROW;
            end else begin
              row_reg <= raw_reg;
            end
          end
        end
      end

      assign window_row[win] = row_reg;
    end
  endgenerate

  // Hand-over
  // The next pair takes over in the right-read phase, so that its addresses
  // and its column check are settled by its first step. It starts only once
  // its newest row is complete, from idle as well as from a running pair.
  // Units downstream count a fixed number of slots for a row (the left-right
  // check holds a result 2D slots), so a step held for a column in the middle
  // of a row would outrun them, and an input line may arrive slower than the
  // census reads it or pause part way. A pair of the next frame waits for
  // both pairs to end, because the frame's last pair moves the ring base and
  // a new bank may bring another search offset.
  wire [SEQ_W-1:0] setup_top_seq = frame_base_reg + window_row[WIN_ROWS-1][SEQ_W-1:0];
  wire [SEQ_W-1:0] setup_top_lag = written_seq - setup_top_seq;
  wire setup_top_in = (setup_top_lag != {SEQ_W{1'b0}} && !setup_top_lag[SEQ_W-1]) ||
      (setup_top_lag == {SEQ_W{1'b0}} && written_col == LAST_ADDR);
  wire reads_done = cur_step_reg >= STEP_READ_END;
  wire same_frame = cur_tag_reg == setup_tag_reg;
  wire can_take = !prev_active_reg && setup_top_in &&
      (!cur_active_reg || (reads_done && same_frame));
  assign take = pipe_en && phase_reg == PH_RIGHT && setup_state_reg == SETUP_READY && can_take;

  wire [SEQ_W-1:0] low_next_row = setup_last_pair_reg ? FRAME_ROWS[SEQ_W-1:0] :
      window_row[2][SEQ_W-1:0];
  wire [WIN_ROWS*SLOT_W-1:0] setup_slots;

  generate
    for (win = 0; win < WIN_ROWS; win = win + 1) begin : g_slot
      assign setup_slots[win*SLOT_W+:SLOT_W] = frame_base_reg[SLOT_W-1:0] +
          window_row[win][SLOT_W-1:0];
    end
  endgenerate

  wire cur_end = step && cur_active_reg && cur_step_reg == STEP_LAST;
  wire prev_end = step && prev_active_reg && prev_step_reg == STEP_LAST;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_active_reg  <= 1'b0;
      prev_active_reg <= 1'b0;
      low_reg         <= {SEQ_W{1'b0}};
      frame_base_reg  <= {SEQ_W{1'b0}};
    end else if (take) begin
      cur_active_reg  <= 1'b1;
      prev_active_reg <= cur_active_reg;
    end else begin
      if (cur_end) begin
        cur_active_reg <= 1'b0;
        low_reg <= cur_low_next_reg;
        if (cur_last_pair_reg) begin
          frame_base_reg <= cur_low_next_reg;
        end
      end
      if (prev_end) begin
        prev_active_reg <= 1'b0;
        low_reg <= prev_low_next_reg;
        if (prev_last_pair_reg) begin
          frame_base_reg <= prev_low_next_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      prev_step_reg <= cur_step_reg;
      prev_right_reg <= cur_right_reg;
      prev_slot_reg <= cur_slot_reg;
      prev_low_next_reg <= cur_low_next_reg;
      prev_row_a_reg <= cur_row_a_reg;
      prev_tag_reg <= cur_tag_reg;
      prev_has_b_reg <= cur_has_b_reg;
      prev_last_pair_reg <= cur_last_pair_reg;
      prev_last_row_a_reg <= cur_last_row_a_reg;
      prev_last_row_b_reg <= cur_last_row_b_reg;
      prev_up_a_reg <= cur_up_a_reg;

      cur_step_reg <= {STEP_W{1'b0}};
      cur_right_reg       <= {SIGNED_COL_W{1'b0}} -
          {{(SIGNED_COL_W - OFFSET_W) {1'b0}}, setup_offset_reg};
      cur_slot_reg <= setup_slots;
      cur_top_seq_reg <= frame_base_reg + window_row[WIN_ROWS-1][SEQ_W-1:0];
      cur_low_next_reg <= frame_base_reg + low_next_row;
      cur_row_a_reg <= pair_row[ROW_W-1:0];
      cur_tag_reg <= setup_tag_reg;
      cur_has_b_reg <= setup_has_b_reg;
      cur_last_pair_reg <= setup_last_pair_reg;
      cur_last_row_a_reg <= setup_last_row_a_reg;
      cur_last_row_b_reg <= setup_last_row_b_reg;
      cur_up_a_reg <= setup_up_a_reg;
    end else if (step) begin
      cur_step_reg   <= cur_step_reg + 1'b1;
      cur_right_reg  <= cur_right_reg + 1'b1;
      prev_step_reg  <= prev_step_reg + 1'b1;
      prev_right_reg <= prev_right_reg + 1'b1;
    end
  end

  // Steps
  // Every running pair steps in the left phase once the current pair's
  // column is in the ring.
  assign step = pipe_en && phase_reg == PH_LEFT && avail_reg && (cur_active_reg || prev_active_reg);

  // Ring reads
  // The current pair reads its left column for steps 0 to W-1. One right
  // column is read per step: the previous pair's while its window still needs
  // columns of the row, else the current pair's from its column 0 on. Within
  // a frame the two never want the same step.
  wire [WIN_ROWS*LUMA_W-1:0] column_left;
  wire [WIN_ROWS*LUMA_W-1:0] column_right;
  wire [1:0] column_clamp;
  reg [ADDR_W-1:0] addr_left_reg;
  reg [ADDR_W-1:0] addr_right_reg;
  reg reading_reg;

  wire cur_reading = cur_active_reg && !reads_done;
  wire cur_right_in = cur_active_reg && !cur_right_reg[SIGNED_COL_W-1] && cur_right_reg <= COL_LAST;
  wire prev_right_in = prev_active_reg && prev_step_reg <= STEP_A_LAST &&
      !prev_right_reg[SIGNED_COL_W-1] && prev_right_reg <= COL_LAST;
  wire right_prev = prev_right_in && !cur_right_in;
  wire [ADDR_W-1:0] right_column = right_prev ? prev_right_reg[ADDR_W-1:0] :
      cur_right_reg[ADDR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg <= 1'b0;
      right_read_reg <= 1'b0;
    end else if (pipe_en && phase_reg == PH_LEFT) begin
      fetch_reg <= step;
      right_read_reg <= step && (cur_right_in || prev_right_in);
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      addr_left_reg <= reads_done ? LAST_ADDR : cur_step_reg[ADDR_W-1:0];
      reading_reg   <= cur_reading;
      if (phase_reg == PH_LEFT) begin
        right_prev_reg <= right_prev;
        addr_right_reg <= right_column;
      end
    end
  end

  gsn_census_ring #(
      .IMG_WIDTH(IMG_WIDTH)
  ) u_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .pipe_en         (pipe_en),
      .s_rect_valid    (s_rect_valid),
      .s_rect_luma_l   (s_rect_luma_l),
      .s_rect_luma_r   (s_rect_luma_r),
      .s_rect_clamp_l  (s_rect_clamp_l),
      .s_rect_col      (s_rect_col),
      .read_left       (step && cur_reading),
      .read_right      (right_read_reg && phase_reg == PH_RIGHT),
      .read_addr       (phase_reg[0] ? addr_right_reg : addr_left_reg),
      .read_slots_left (cur_slot_reg),
      .read_slots_right(right_prev_reg ? prev_slot_reg : cur_slot_reg),
      .column_left     (column_left),
      .column_right    (column_right),
      .column_clamp    (column_clamp),
      .received_seq    (received_seq),
      .written_seq     (written_seq),
      .written_col     (written_col)
  );

  // Column availability
  // Rows are written in order, so the window is ready once its newest row
  // holds the column.
  wire [SEQ_W-1:0] top_lag = written_seq - cur_top_seq_reg;
  wire             top_done = top_lag != {SEQ_W{1'b0}} && !top_lag[SEQ_W-1];
  wire             top_ready = top_lag == {SEQ_W{1'b0}} && written_col >= addr_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg <= 1'b0;
    end else if (pipe_en) begin
      avail_reg <= !reading_reg || top_done || top_ready;
    end
  end

  // Ring occupancy
  // The row after next is checked, so a row already started but not yet seen
  // here is covered as well.
  wire [SEQ_W-1:0] free_distance = received_seq + SEQ_TWO - low_reg;

  assign row_free = free_distance < RING_ROWS;

  // Fetch
  // The previous pair owns the A slot to its step W+3 and the B slot to its
  // end. A pixel's reach into the window is cut at the row's ends.
  wire                    a_prev = prev_active_reg && prev_step_reg <= STEP_A_LAST;
  wire [      STEP_W-1:0] step_a = a_prev ? prev_step_reg : cur_step_reg;
  wire [      STEP_W-1:0] step_b = prev_active_reg ? prev_step_reg : cur_step_reg;
  wire [SIGNED_COL_W-1:0] right_a = a_prev ? prev_right_reg : cur_right_reg;
  wire [SIGNED_COL_W-1:0] right_b = prev_active_reg ? prev_right_reg : cur_right_reg;
  wire                    has_b = prev_active_reg ? prev_has_b_reg : cur_has_b_reg;
  wire [SIGNED_COL_W-1:0] col_a = {2'b00, step_a} - A_DELAY;
  wire [SIGNED_COL_W-1:0] col_b = {2'b00, step_b} - B_DELAY;
  wire [SIGNED_COL_W-1:0] right_col_a = right_a - A_DELAY;
  wire [SIGNED_COL_W-1:0] right_col_b = right_b - B_DELAY;

  reg                     fetch_a_valid_reg;
  reg                     fetch_b_valid_reg;
  reg  [       COL_W-1:0] fetch_col_a_reg;
  reg  [       COL_W-1:0] fetch_col_b_reg;
  reg                     fetch_first_a_reg;
  reg                     fetch_first_b_reg;
  reg                     fetch_last_a_reg;
  reg                     fetch_last_b_reg;
  reg                     fetch_right_a_reg;
  reg                     fetch_right_b_reg;
  reg  [       ROW_W-1:0] fetch_row_a_reg;
  reg  [       ROW_W-1:0] fetch_row_b_reg;
  reg                     fetch_tag_a_reg;
  reg                     fetch_tag_b_reg;
  reg                     fetch_last_row_a_reg;
  reg                     fetch_last_row_b_reg;
  reg                     fetch_up_a_reg;
  reg  [   4*REACH_W-1:0] fetch_reach_a_reg;
  reg  [   4*REACH_W-1:0] fetch_reach_b_reg;

  always @(posedge clk) begin
    if (pipe_en && phase_reg == PH_LEFT) begin
      fetch_a_valid_reg    <= (a_prev || cur_active_reg) && step_a >= STEP_A_FIRST &&
          step_a <= STEP_A_LAST;
      fetch_b_valid_reg <= (prev_active_reg || cur_active_reg) && step_b >= STEP_B_FIRST && has_b;
      fetch_col_a_reg <= col_a[COL_W-1:0];
      fetch_col_b_reg <= col_b[COL_W-1:0];
      fetch_first_a_reg <= step_a == STEP_A_FIRST;
      fetch_first_b_reg <= step_b == STEP_B_FIRST;
      fetch_last_a_reg <= step_a == STEP_A_LAST;
      fetch_last_b_reg <= step_b == STEP_LAST;
      fetch_right_a_reg <= !right_col_a[SIGNED_COL_W-1];
      fetch_right_b_reg <= !right_col_b[SIGNED_COL_W-1];
      fetch_row_a_reg <= a_prev ? prev_row_a_reg : cur_row_a_reg;
      fetch_row_b_reg <= prev_active_reg ? prev_row_a_reg : cur_row_a_reg;
      fetch_tag_a_reg <= a_prev ? prev_tag_reg : cur_tag_reg;
      fetch_tag_b_reg <= prev_active_reg ? prev_tag_reg : cur_tag_reg;
      fetch_last_row_a_reg <= a_prev ? prev_last_row_a_reg : cur_last_row_a_reg;
      fetch_last_row_b_reg <= prev_active_reg ? prev_last_row_b_reg : cur_last_row_b_reg;
      fetch_up_a_reg <= a_prev ? prev_up_a_reg : cur_up_a_reg;
      fetch_reach_a_reg <= {
        reach_to(col_a),
        reach_to(COL_LAST - col_a),
        reach_to(right_col_a),
        reach_to(COL_LAST - right_col_a)
      };
      fetch_reach_b_reg <= {
        reach_to(col_b),
        reach_to(COL_LAST - col_b),
        reach_to(right_col_b),
        reach_to(COL_LAST - right_col_b)
      };
    end
  end

  // Window
  wire [        SIG_W-1:0] window_sig_left;
  wire [        SIG_W-1:0] window_sig_right;
  wire [ `GSN_LUMA8_W-1:0] window_luma8;
  wire                     window_clamp;
  wire [EDGE_W*LUMA_W-1:0] window_steps;
  reg  [    4*REACH_W-1:0] emit_reach_a_reg;
  reg  [    4*REACH_W-1:0] emit_reach_b_reg;
  wire [    4*REACH_W-1:0] slot_reach = phase_reg[1] ? emit_reach_b_reg : emit_reach_a_reg;

  gsn_census_window u_window (
      .clk         (clk),
      .pipe_en     (pipe_en),
      .shift       (fetch_reg && phase_reg == PH_SHIFT),
      .column_left (column_left),
      .column_right(column_right),
      .column_clamp(column_clamp),
      .select_b    (phase_reg[1]),
      .reach_left  (slot_reach[4*REACH_W-1-:2*REACH_W]),
      .reach_right (slot_reach[2*REACH_W-1:0]),
      .sig_left    (window_sig_left),
      .sig_right   (window_sig_right),
      .luma8       (window_luma8),
      .clamp       (window_clamp),
      .steps       (window_steps)
  );

  // Emit
  // The slot pair of a step is emitted after its window shift, A while the
  // phase is 0 or 1 and B while it is 2 or 3.
  reg             emit_a_valid_reg;
  reg             emit_b_valid_reg;
  reg [COL_W-1:0] emit_col_a_reg;
  reg [COL_W-1:0] emit_col_b_reg;
  reg             emit_first_a_reg;
  reg             emit_first_b_reg;
  reg             emit_last_a_reg;
  reg             emit_last_b_reg;
  reg             emit_right_a_reg;
  reg             emit_right_b_reg;
  reg [ROW_W-1:0] emit_row_a_reg;
  reg [ROW_W-1:0] emit_row_b_reg;
  reg             emit_tag_a_reg;
  reg             emit_tag_b_reg;
  reg             emit_last_row_a_reg;
  reg             emit_last_row_b_reg;
  reg             emit_up_a_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      emit_a_valid_reg <= 1'b0;
      emit_b_valid_reg <= 1'b0;
    end else if (pipe_en && phase_reg == PH_SHIFT) begin
      emit_a_valid_reg <= fetch_reg && fetch_a_valid_reg;
      emit_b_valid_reg <= fetch_reg && fetch_b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en && phase_reg == PH_SHIFT) begin
      emit_col_a_reg      <= fetch_col_a_reg;
      emit_col_b_reg      <= fetch_col_b_reg;
      emit_first_a_reg    <= fetch_first_a_reg;
      emit_first_b_reg    <= fetch_first_b_reg;
      emit_last_a_reg     <= fetch_last_a_reg;
      emit_last_b_reg     <= fetch_last_b_reg;
      emit_right_a_reg    <= fetch_right_a_reg;
      emit_right_b_reg    <= fetch_right_b_reg;
      emit_row_a_reg      <= fetch_row_a_reg;
      emit_row_b_reg      <= fetch_row_b_reg;
      emit_tag_a_reg      <= fetch_tag_a_reg;
      emit_tag_b_reg      <= fetch_tag_b_reg;
      emit_last_row_a_reg <= fetch_last_row_a_reg;
      emit_last_row_b_reg <= fetch_last_row_b_reg;
      emit_up_a_reg       <= fetch_up_a_reg;
      emit_reach_a_reg    <= fetch_reach_a_reg;
      emit_reach_b_reg    <= fetch_reach_b_reg;
    end
  end

  // Slot stage
  wire              slot_b = phase_reg[1];
  wire              slot_valid = slot_b ? emit_b_valid_reg : emit_a_valid_reg;
  wire              slot_first = slot_b ? emit_first_b_reg : emit_first_a_reg;
  wire              slot_last = slot_b ? emit_last_b_reg : emit_last_a_reg;
  wire              slot_up = slot_b || emit_up_a_reg;

  reg               strobe1_reg;
  reg               slot_b1_reg;
  reg               valid1_reg;
  reg  [ ROW_W-1:0] row1_reg;
  reg  [ COL_W-1:0] col1_reg;
  reg               tag1_reg;
  reg               first1_reg;
  reg               last1_reg;
  reg               last_row1_reg;
  reg               right1_reg;
  reg  [EDGE_W-1:0] exists1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe1_reg   <= 1'b1;
      slot_b1_reg   <= 1'b0;
      valid1_reg    <= 1'b0;
      first1_reg    <= 1'b0;
      last1_reg     <= 1'b0;
      last_row1_reg <= 1'b0;
    end else if (pipe_en) begin
      strobe1_reg   <= !phase_reg[0];
      slot_b1_reg   <= slot_b;
      valid1_reg    <= slot_valid;
      first1_reg    <= slot_valid && slot_first;
      last1_reg     <= slot_valid && slot_last;
      last_row1_reg <= slot_valid && (slot_b ? emit_last_row_b_reg : emit_last_row_a_reg);
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      row1_reg <= slot_b ? (emit_row_b_reg | {{(ROW_W - 1) {1'b0}}, 1'b1}) : emit_row_a_reg;
      col1_reg <= slot_b ? emit_col_b_reg : emit_col_a_reg;
      tag1_reg <= slot_b ? emit_tag_b_reg : emit_tag_a_reg;
      right1_reg <= slot_b ? emit_right_b_reg : emit_right_a_reg;
      exists1_reg[`GSN_PATH_LEFT] <= !slot_first;
      exists1_reg[`GSN_PATH_UPLEFT] <= !slot_first && slot_up;
      exists1_reg[`GSN_PATH_UP] <= slot_up;
      exists1_reg[`GSN_PATH_UPRIGHT] <= !slot_last && slot_up;
    end
  end

  // Output stage
  wire [    LUMA_W-1:0] edge_threshold =
      tag1_reg ? cfg_bank1[`GSN_CFG_EDGE_THR] : cfg_bank0[`GSN_CFG_EDGE_THR];
  integer path;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_strobe   <= 1'b0;
      m_slot_b   <= 1'b1;
      m_valid    <= 1'b0;
      m_first    <= 1'b0;
      m_last     <= 1'b0;
      m_last_row <= 1'b0;
    end else if (pipe_en) begin
      m_strobe   <= strobe1_reg;
      m_slot_b   <= slot_b1_reg;
      m_valid    <= valid1_reg;
      m_first    <= first1_reg;
      m_last     <= last1_reg;
      m_last_row <= last_row1_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      m_row         <= row1_reg;
      m_col         <= col1_reg;
      m_tag         <= tag1_reg;
      m_luma8       <= window_luma8;
      m_clamp       <= window_clamp;
      m_left_sig    <= window_sig_left;
      m_right_sig   <= window_sig_right;
      m_right_valid <= right1_reg;
      for (path = 0; path < EDGE_W; path = path + 1) begin
        m_edge[path] <= exists1_reg[path] && window_steps[path*LUMA_W+:LUMA_W] > edge_threshold;
      end
    end
  end

endmodule
