// Census of both rectified views, emitted as pair-interleaved slots
`include "gsn_defs.vh"

// Pair p walks rows A = 2p and B = 2p+1 through a 9x7 window, B eight columns
// behind A, and emits A in the first slot of each slot pair and B in the
// second. A free-running phase keeps the slots going between pairs and gives
// each slot pair a left read and a right read of the ring, while the ring
// takes a rectified pixel in any enabled cycle. A step whose column the
// rectifiers have not written yet is held back, and its slot pair goes out as
// bubbles. Ring rows are counted rather
// than looked up by row number, so every frame must deliver exactly H rows in
// order, starting at row 0 after reset.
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
  localparam integer LAST_STEP = IMG_WIDTH + SKEW + PREFILL - 1;
  localparam STEP_W = COL_W;
  localparam SIGNED_ROW_W = ROW_W + 2;
  localparam SIGNED_COL_W = (STEP_W > OFFSET_W ? STEP_W : OFFSET_W) + 2;

  localparam integer WIDTH_LAST = IMG_WIDTH - 1;
  localparam integer HEIGHT_LAST = IMG_HEIGHT - 1;
  localparam integer A_LAST = IMG_WIDTH + PREFILL - 1;
  localparam integer FRAME_ROWS_INT = IMG_HEIGHT;
  localparam [ADDR_W-1:0] LAST_ADDR = WIDTH_LAST[ADDR_W-1:0];
  localparam [STEP_W-1:0] STEP_ADDR_LAST = WIDTH_LAST[STEP_W-1:0];
  localparam [SIGNED_COL_W-1:0] RIGHT_ADDR_LAST = WIDTH_LAST[SIGNED_COL_W-1:0];
  localparam [COL_W-1:0] COL_A_DELAY = PREFILL;
  localparam [COL_W-1:0] COL_B_DELAY = PREFILL + SKEW;
  localparam [STEP_W-1:0] STEP_LAST = LAST_STEP[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_A_FIRST = PREFILL;
  localparam [STEP_W-1:0] STEP_A_LAST = A_LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_B_FIRST = PREFILL + SKEW;
  localparam [SIGNED_COL_W-1:0] RIGHT_A_FIRST = PREFILL;
  localparam [SIGNED_COL_W-1:0] RIGHT_B_FIRST = PREFILL + SKEW;
  localparam [SIGNED_ROW_W-1:0] LAST_ROW = HEIGHT_LAST[SIGNED_ROW_W-1:0];
  localparam [SIGNED_ROW_W-1:0] FRAME_ROWS = FRAME_ROWS_INT[SIGNED_ROW_W-1:0];
  localparam [SIGNED_ROW_W-1:0] ROW_TWO = 2;
  localparam [SEQ_W-1:0] SEQ_TWO = 2;

  // Slot pair phases
  localparam [1:0] PH_LEFT = 2'd0;
  localparam [1:0] PH_RIGHT = 2'd1;
  localparam [1:0] PH_SHIFT = 2'd3;

  // Pair states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_CLAMP = 3'd2;
  localparam [2:0] ST_MAP = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_RUN = 3'd5;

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
  reg [      2:0] state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_pending_reg <= 1'b0;
    end else if (pair_start) begin
      start_pending_reg <= 1'b1;
    end else if (pipe_en && state_reg == ST_IDLE) begin
      start_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pair_start) begin
      start_index_reg <= pair_index;
      start_tag_reg   <= pair_tag;
    end
  end

  assign idle = (state_reg == ST_IDLE) && !start_pending_reg;

  // Ring
  wire [          SEQ_W-1:0] received_seq;
  wire [          SEQ_W-1:0] written_seq;
  wire [         ADDR_W-1:0] written_col;
  wire [WIN_ROWS*LUMA_W-1:0] column_left;
  wire [WIN_ROWS*LUMA_W-1:0] column_right;
  wire [                1:0] column_clamp;

  reg  [WIN_ROWS*SLOT_W-1:0] slot_reg;
  reg  [         ADDR_W-1:0] addr_left_reg;
  reg  [         ADDR_W-1:0] addr_right_reg;
  reg                        fetch_reg;
  wire                       step;

  gsn_census_ring #(
      .IMG_WIDTH(IMG_WIDTH)
  ) u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (pipe_en),
      .s_rect_valid  (s_rect_valid),
      .s_rect_luma_l (s_rect_luma_l),
      .s_rect_luma_r (s_rect_luma_r),
      .s_rect_clamp_l(s_rect_clamp_l),
      .s_rect_col    (s_rect_col),
      .read_left     (step),
      .read_right    (fetch_reg && phase_reg == PH_RIGHT),
      .read_addr     (phase_reg[0] ? addr_right_reg : addr_left_reg),
      .read_slots    (slot_reg),
      .column_left   (column_left),
      .column_right  (column_right),
      .column_clamp  (column_clamp),
      .received_seq  (received_seq),
      .written_seq   (written_seq),
      .written_col   (written_col)
  );

  // Pair set-up
  reg [ROW_W-1:0] pair_reg;
  reg tag_reg;
  wire [SIGNED_ROW_W-1:0] window_row[0:WIN_ROWS-1];
  reg [SEQ_W-1:0] base_reg;
  reg [SEQ_W-1:0] frame_base_reg;
  reg [SEQ_W-1:0] top_seq_reg;
  reg [SEQ_W-1:0] low_reg;
  reg [SEQ_W-1:0] low_next_reg;
  reg [OFFSET_W-1:0] offset_reg;
  reg [ROW_W-1:0] row_a_reg;
  reg has_b_reg;
  reg last_pair_reg;
  reg last_row_a_reg;
  reg last_row_b_reg;
  reg up_a_reg;
  reg [STEP_W-1:0] step_reg;
  reg [SIGNED_COL_W-1:0] right_reg;
  reg avail_reg;

  wire [SIGNED_ROW_W-1:0] pair_row = {1'b0, pair_reg, 1'b0};
  wire [    OFFSET_W-1:0] offset_pair =
      tag_reg ? cfg_bank1[`GSN_CFG_OFFSET] : cfg_bank0[`GSN_CFG_OFFSET];

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      low_reg        <= {SEQ_W{1'b0}};
      frame_base_reg <= {SEQ_W{1'b0}};
    end else if (pipe_en) begin
      case (state_reg)
        ST_IDLE:  if (start_pending_reg) state_reg <= ST_LOAD;
        ST_LOAD:  state_reg <= ST_CLAMP;
        ST_CLAMP: state_reg <= ST_MAP;
        ST_MAP:   state_reg <= ST_WAIT;
        ST_WAIT:  state_reg <= ST_RUN;
        ST_RUN: begin
          if (step && step_reg == STEP_LAST) begin
            state_reg <= ST_IDLE;
            low_reg   <= low_next_reg;
            if (last_pair_reg) begin
              frame_base_reg <= low_next_reg;
            end
          end
        end
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      if (state_reg == ST_IDLE && start_pending_reg) begin
        pair_reg <= start_index_reg;
        tag_reg  <= start_tag_reg;
      end

      if (state_reg == ST_LOAD) begin
        base_reg       <= frame_base_reg;
        offset_reg     <= offset_pair;
        row_a_reg      <= pair_row[ROW_W-1:0];
        has_b_reg      <= pair_row < LAST_ROW;
        last_pair_reg  <= pair_row + ROW_TWO > LAST_ROW;
        last_row_a_reg <= pair_row == LAST_ROW;
        last_row_b_reg <= pair_row + 1'b1 == LAST_ROW;
        up_a_reg       <= pair_reg != {ROW_W{1'b0}};
      end

      if (state_reg == ST_MAP) begin
        top_seq_reg <= base_reg + window_row[WIN_ROWS-1][SEQ_W-1:0];
        low_next_reg <= base_reg + (last_pair_reg ? FRAME_ROWS[SEQ_W-1:0] : window_row[2][SEQ_W-1:0]);
      end
    end
  end

  // Window rows, clamped to the frame, and their banks
  genvar win;
  generate
    for (win = 0; win < WIN_ROWS; win = win + 1) begin : g_row
      localparam [SIGNED_ROW_W-1:0] ROW_STEP = win;
      localparam [SIGNED_ROW_W-1:0] ROW_BACK = 3;

      reg [SIGNED_ROW_W-1:0] raw_reg;
      reg [SIGNED_ROW_W-1:0] row_reg;

      always @(posedge clk) begin
        if (pipe_en) begin
          if (state_reg == ST_LOAD) begin
            raw_reg <= pair_row + ROW_STEP - ROW_BACK;
          end
          if (state_reg == ST_CLAMP) begin
            if (raw_reg[SIGNED_ROW_W-1]) begin
              row_reg <= {SIGNED_ROW_W{1'b0}};
            end else if (raw_reg > LAST_ROW) begin
              row_reg <= LAST_ROW;
            end else begin
              row_reg <= raw_reg;
            end
          end
          if (state_reg == ST_MAP) begin
            slot_reg[win*SLOT_W+:SLOT_W] <= base_reg[SLOT_W-1:0] + row_reg[SLOT_W-1:0];
          end
        end
      end

      assign window_row[win] = row_reg;
    end
  endgenerate

  // Steps
  // Both counters move together, right_reg being the step less the offset.
  assign step = pipe_en && state_reg == ST_RUN && phase_reg == PH_LEFT && avail_reg;

  always @(posedge clk) begin
    if (pipe_en) begin
      if (state_reg == ST_LOAD) begin
        step_reg <= {STEP_W{1'b0}};
      end else if (step) begin
        step_reg <= step_reg + 1'b1;
      end

      if (state_reg == ST_CLAMP) begin
        right_reg <= {SIGNED_COL_W{1'b0}} - {{(SIGNED_COL_W - OFFSET_W) {1'b0}}, offset_reg};
      end else if (step) begin
        right_reg <= right_reg + 1'b1;
      end
    end
  end

  // Read addresses and column availability
  // Rows are written in order, so the window is ready once its newest row
  // holds the column.
  wire [SEQ_W-1:0] top_lag = written_seq - top_seq_reg;
  wire             top_done = top_lag != {SEQ_W{1'b0}} && !top_lag[SEQ_W-1];
  wire             top_ready = top_lag == {SEQ_W{1'b0}} && written_col >= addr_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg <= 1'b0;
    end else if (pipe_en) begin
      avail_reg <= top_done || top_ready;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      addr_left_reg <= step_reg > STEP_ADDR_LAST ? LAST_ADDR : step_reg[ADDR_W-1:0];
      if (right_reg[SIGNED_COL_W-1]) begin
        addr_right_reg <= {ADDR_W{1'b0}};
      end else if (right_reg > RIGHT_ADDR_LAST) begin
        addr_right_reg <= LAST_ADDR;
      end else begin
        addr_right_reg <= right_reg[ADDR_W-1:0];
      end
    end
  end

  // Ring occupancy
  // The row after next is checked, so a row already started but not yet seen
  // here is covered as well.
  wire [SEQ_W-1:0] free_distance = received_seq + SEQ_TWO - low_reg;

  assign row_free = free_distance < RING_ROWS;

  // Fetch
  reg             fetch_fill_reg;
  reg             fetch_a_valid_reg;
  reg             fetch_b_valid_reg;
  reg [COL_W-1:0] fetch_col_a_reg;
  reg [COL_W-1:0] fetch_col_b_reg;
  reg             fetch_first_a_reg;
  reg             fetch_first_b_reg;
  reg             fetch_last_a_reg;
  reg             fetch_last_b_reg;
  reg             fetch_right_a_reg;
  reg             fetch_right_b_reg;
  reg [ROW_W-1:0] fetch_row_reg;
  reg             fetch_tag_reg;
  reg             fetch_last_row_a_reg;
  reg             fetch_last_row_b_reg;
  reg             fetch_up_a_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg <= 1'b0;
    end else if (pipe_en && phase_reg == PH_LEFT) begin
      fetch_reg <= step;
    end
  end

  always @(posedge clk) begin
    if (pipe_en && phase_reg == PH_LEFT) begin
      fetch_fill_reg       <= step_reg == {STEP_W{1'b0}};
      fetch_a_valid_reg    <= step_reg >= STEP_A_FIRST && step_reg <= STEP_A_LAST;
      fetch_b_valid_reg    <= step_reg >= STEP_B_FIRST && has_b_reg;
      fetch_col_a_reg      <= step_reg - COL_A_DELAY;
      fetch_col_b_reg      <= step_reg - COL_B_DELAY;
      fetch_first_a_reg    <= step_reg == STEP_A_FIRST;
      fetch_first_b_reg    <= step_reg == STEP_B_FIRST;
      fetch_last_a_reg     <= step_reg == STEP_A_LAST;
      fetch_last_b_reg     <= step_reg == STEP_LAST;
      fetch_right_a_reg    <= !right_reg[SIGNED_COL_W-1] && right_reg >= RIGHT_A_FIRST;
      fetch_right_b_reg    <= !right_reg[SIGNED_COL_W-1] && right_reg >= RIGHT_B_FIRST;
      fetch_row_reg        <= row_a_reg;
      fetch_tag_reg        <= tag_reg;
      fetch_last_row_a_reg <= last_row_a_reg;
      fetch_last_row_b_reg <= last_row_b_reg;
      fetch_up_a_reg       <= up_a_reg;
    end
  end

  // Window
  wire [        SIG_W-1:0] window_sig_left;
  wire [        SIG_W-1:0] window_sig_right;
  wire [ `GSN_LUMA8_W-1:0] window_luma8;
  wire                     window_clamp;
  wire [EDGE_W*LUMA_W-1:0] window_steps;

  gsn_census_window u_window (
      .clk         (clk),
      .pipe_en     (pipe_en),
      .shift       (fetch_reg && phase_reg == PH_SHIFT),
      .fill        (fetch_fill_reg),
      .column_left (column_left),
      .column_right(column_right),
      .column_clamp(column_clamp),
      .select_b    (phase_reg[1]),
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
  reg [ROW_W-1:0] emit_row_reg;
  reg             emit_tag_reg;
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
      emit_row_reg        <= fetch_row_reg;
      emit_tag_reg        <= fetch_tag_reg;
      emit_last_row_a_reg <= fetch_last_row_a_reg;
      emit_last_row_b_reg <= fetch_last_row_b_reg;
      emit_up_a_reg       <= fetch_up_a_reg;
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
      row1_reg                       <= emit_row_reg | {{(ROW_W - 1) {1'b0}}, slot_b};
      col1_reg                       <= slot_b ? emit_col_b_reg : emit_col_a_reg;
      tag1_reg                       <= emit_tag_reg;
      right1_reg                     <= slot_b ? emit_right_b_reg : emit_right_a_reg;
      exists1_reg[`GSN_PATH_LEFT]    <= !slot_first;
      exists1_reg[`GSN_PATH_UPLEFT]  <= !slot_first && slot_up;
      exists1_reg[`GSN_PATH_UP]      <= slot_up;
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
