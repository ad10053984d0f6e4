`include "gsn_defs.vh"

// Rectifier of one eye. Source rows from the framer go into a 64-row line
// cache, numbered across frames so that the cache slot of a row is its number
// modulo 64. On row_start we walk the row's source coordinates through the
// bilinear sampler, one pixel every two enabled cycles, and the write side
// stalls only when its next row would evict a row that an unread row needs.
module gsn_rect #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    /* verilator lint_off UNUSEDPARAM */
    // The disparity count is passed to every unit, and EYE picks the grid
    // base, which the identity map does not read.
    parameter NUM_DISP   = `GSN_NUM_DISP,
    parameter EYE        = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // No configuration field is read while the map is the identity.
    input  wire        [ `GSN_CFG_W-1:0] cfg_bank0,
    input  wire        [ `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          s_src_valid,
    output wire                          s_src_ready,
    input  wire        [`GSN_LUMA_W-1:0] s_src_luma,
    /* verilator lint_off UNUSEDSIGNAL */
    // Source rows are counted here, so the framer's row and tag are not used.
    input  wire        [ `GSN_ROW_W-1:0] s_src_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        [ `GSN_COL_W-1:0] s_src_col,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                          s_src_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          row_start,
    input  wire        [ `GSN_ROW_W-1:0] row_index,
    input  wire                          row_tag,
    input  wire        [ `GSN_ROW_W-1:0] reach_row,
    input  wire                          reach_tag,
    output wire                          reach_valid,
    output wire signed [   `GSN_ROW_W:0] reach,
    output wire                          row_busy,
    output wire                          m_rect_valid,
    output wire        [`GSN_LUMA_W-1:0] m_rect_luma,
    output wire                          m_rect_clamp,
    output wire        [ `GSN_ROW_W-1:0] m_rect_row,
    output wire        [ `GSN_COL_W-1:0] m_rect_col,
    output wire                          m_rect_tag,
    output wire                          grid_underrun,

    input  wire                          frame_accept,
    input  wire                          accept_tag,
    input  wire                          frame_cancel,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the newest frame can be cancelled, and the grid is not fetched yet
    input  wire                          cancel_tag,
    input  wire                          grid_req_ready,
    input  wire                          grid_beat_valid,
    input  wire [`GSN_AXI_DATA_W-1:0]    grid_beat_data,
    input  wire [ `GSN_RD_BEAT_W-1:0]    grid_beat_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          grid_req_valid,
    output wire [`GSN_AXI_ADDR_W-1:0]    grid_req_addr,

    output wire                          ahead_valid,
    input  wire                          ahead_ready,
    output wire        [ `GSN_ROW_W-1:0] ahead_row,
    output wire                          ahead_tag,
    output wire signed [   `GSN_ROW_W:0] ahead_reach
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam LUMA_W = `GSN_LUMA_W;
  localparam WORD_W = 2 * LUMA_W;
  localparam COORD_W = 27;
  localparam ROW_NUM_W = 16;
  localparam BANK_DEPTH = 8 * IMG_WIDTH;
  localparam ADDR_W = $clog2(BANK_DEPTH);
  localparam LOW_W = ROW_W + 2;
  localparam [LOW_W-1:0] SPAN_BACK = `GSN_SPAN_ROWS - 1;
  localparam [ROW_NUM_W-1:0] CACHE_ROWS = `GSN_CACHE_ROWS;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH[COL_W-1:0] - 1'b1;
  localparam [ROW_W:0] FRAME_ROWS = IMG_HEIGHT[ROW_W:0];
  localparam [ROW_W:0] LAST_ROW = IMG_HEIGHT[ROW_W:0] - 1'b1;
  localparam [ROW_NUM_W-1:0] FRAME_STEP = IMG_HEIGHT[ROW_NUM_W-1:0];
  localparam [2:0] QUERY_READY = 3'd4;

  genvar bank;

  // Source side
  reg  src_ready_reg;
  wire src_take = s_src_valid & s_src_ready;
  wire src_row_end = src_take & (s_src_col == LAST_COL);

  // A row is open once its first pixel is in, and from then on the row 64
  // back is no longer whole. A pixel taken in this cycle counts as well, as
  // the last pixel of a row also completes the eviction of the row 64 back.
  reg  src_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      src_open_reg <= 1'b0;
    end else if (src_take) begin
      src_open_reg <= !src_row_end;
    end
  end

  wire [ROW_NUM_W-1:0] write_row;
  wire [3:0] read_en;
  wire [4*ADDR_W-1:0] read_addr;
  wire [3:0] bank_en;
  wire [3:0] bank_we;
  wire [4*ADDR_W-1:0] bank_addr;
  wire [4*WORD_W-1:0] bank_wdata;
  wire [4*WORD_W-1:0] bank_rdata;

  gsn_rect_writer #(
      .IMG_WIDTH(IMG_WIDTH),
      .ROW_NUM_W(ROW_NUM_W)
  ) u_writer (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (src_take),
      .wr_luma   (s_src_luma),
      .wr_col    (s_src_col),
      .wr_row    (write_row),
      .rd_en     (read_en),
      .rd_addr   (read_addr),
      .bank_en   (bank_en),
      .bank_we   (bank_we),
      .bank_addr (bank_addr),
      .bank_wdata(bank_wdata)
  );

  // Line cache banks, {row parity, column parity}
  // The enables are gated with the reset because the writer's pending words
  // hold random values until the first reset edge.
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      gsn_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en[bank] & rst_n),
          .we   (bank_we[bank]),
          .addr (bank_addr[bank*ADDR_W+:ADDR_W]),
          .wdata(bank_wdata[bank*WORD_W+:WORD_W]),
          .rdata(bank_rdata[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Read frame tracking
  // The read side numbers its rows on the same scale as the write side. A
  // row belongs to the next frame when it is the first row read, when its tag
  // differs, or when its index goes back.
  reg rd_started_reg;
  reg rd_tag_reg;
  reg [ROW_W-1:0] rd_last_row_reg;
  reg [ROW_NUM_W-1:0] rd_base_reg;
  reg [ROW_NUM_W-1:0] rd_next_base_reg;

  wire row_go = pipe_en & row_start;

  // Reach query
  // Every stage recomputes in each enabled cycle. A result counts once the
  // same request has stood for four enabled cycles with no row start between,
  // because a row start moves the frame numbering. The sequencer starts a row
  // only while the reach of that row is valid, so the row takes its numbering
  // and floors from the end of this pipeline.
  reg [ROW_W-1:0] q1_row_reg;
  reg q1_tag_reg;
  reg q1_next_frame_reg;
  reg [ROW_NUM_W-1:0] q2_base_reg;
  reg signed [ROW_W:0] q2_reach_reg;
  reg signed [LOW_W-1:0] q2_low_reg;
  reg [ROW_NUM_W-1:0] q3_base_reg;
  reg signed [ROW_W:0] q3_reach_reg;
  reg [ROW_W:0] q3_span_reg;
  reg [ROW_W:0] q3_gate_reg;
  reg [ROW_NUM_W-1:0] q4_base_reg;
  reg signed [ROW_W:0] q4_reach_reg;
  reg [ROW_W:0] q4_span_reg;
  reg [ROW_NUM_W-1:0] q4_floor_reg;
  reg [2:0] q_age_reg;

  wire query_match = (reach_row == q1_row_reg) && (reach_tag == q1_tag_reg);
  wire query_next_frame = !rd_started_reg || (reach_tag != rd_tag_reg)
                        || (reach_row < rd_last_row_reg);
  wire q2_negative = q2_low_reg[LOW_W-1];
  wire q2_past_end = !q2_negative && (q2_low_reg[ROW_W:0] > FRAME_ROWS);
  wire q2_past_last = !q2_negative && (q2_low_reg[ROW_W:0] > LAST_ROW);

  always @(posedge clk) begin
    if (!rst_n) begin
      q1_row_reg <= {ROW_W{1'b0}};
      q1_tag_reg <= 1'b0;
      q_age_reg  <= 3'd0;
    end else if (pipe_en) begin
      q1_row_reg <= reach_row;
      q1_tag_reg <= reach_tag;
      if (row_start || !query_match) begin
        q_age_reg <= 3'd0;
      end else if (q_age_reg != QUERY_READY) begin
        q_age_reg <= q_age_reg + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      q1_next_frame_reg <= query_next_frame;

      q2_base_reg <= q1_next_frame_reg ? rd_next_base_reg : rd_base_reg;
      q2_reach_reg <= $signed({1'b0, q1_row_reg});
      q2_low_reg <= $signed({2'b00, q1_row_reg}) - $signed(SPAN_BACK);

      q3_base_reg <= q2_base_reg;
      q3_reach_reg <= q2_reach_reg;
      q3_span_reg       <= q2_negative ? {(ROW_W + 1) {1'b0}}
                         : (q2_past_end ? FRAME_ROWS : q2_low_reg[ROW_W:0]);
      q3_gate_reg       <= q2_negative ? {(ROW_W + 1) {1'b0}}
                         : (q2_past_last ? LAST_ROW : q2_low_reg[ROW_W:0]);

      q4_base_reg <= q3_base_reg;
      q4_reach_reg <= q3_reach_reg;
      q4_span_reg <= q3_span_reg;
      q4_floor_reg <= q3_base_reg + {{(ROW_NUM_W - ROW_W - 1) {1'b0}}, q3_gate_reg};
    end
  end

  assign reach_valid = (q_age_reg == QUERY_READY) && query_match;
  assign reach = q4_reach_reg;

  // Row start
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_started_reg   <= 1'b0;
      rd_tag_reg       <= 1'b0;
      rd_last_row_reg  <= {ROW_W{1'b0}};
      rd_base_reg      <= {ROW_NUM_W{1'b0}};
      rd_next_base_reg <= {ROW_NUM_W{1'b0}};
    end else if (row_go) begin
      rd_started_reg   <= 1'b1;
      rd_tag_reg       <= row_tag;
      rd_last_row_reg  <= row_index;
      rd_base_reg      <= q4_base_reg;
      rd_next_base_reg <= q4_base_reg + FRAME_STEP;
    end
  end

  reg row_busy_reg;
  reg reading_reg;
  reg [ROW_NUM_W-1:0] floor_hold_reg;
  reg [2:0] setup_reg;
  wire sample_last;
  wire out_valid;
  wire out_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_busy_reg   <= 1'b0;
      reading_reg    <= 1'b0;
      floor_hold_reg <= {ROW_NUM_W{1'b0}};
      setup_reg      <= 3'b000;
    end else begin
      if (row_go) begin
        row_busy_reg <= 1'b1;
      end else if (pipe_en && out_valid && out_last) begin
        row_busy_reg <= 1'b0;
      end

      if (row_go) begin
        reading_reg    <= 1'b1;
        floor_hold_reg <= q4_floor_reg;
      end else if (sample_last) begin
        reading_reg <= 1'b0;
      end

      if (pipe_en) begin
        setup_reg <= {setup_reg[1:0], row_start};
      end
    end
  end

  // Usable rows of the cache
  // Rows the writer has already begun to overwrite are outside the span as
  // well. They can only exist when the reach went backwards, and then we raise
  // the floor to the oldest row still whole.
  reg [ROW_W-1:0] row_index_reg;
  reg row_tag_reg;
  reg [5:0] slot_base_reg;
  reg [ROW_W:0] span_reg;
  reg [ROW_NUM_W-1:0] oldest_reg;
  reg [ROW_NUM_W-1:0] evict_reg;
  reg [ROW_W:0] evict_row_reg;
  reg [ROW_W:0] floor_reg;

  wire evict_negative = evict_reg[ROW_NUM_W-1];
  wire evict_past_end = !evict_negative && (evict_reg > {{(ROW_NUM_W - ROW_W - 1) {1'b0}}, FRAME_ROWS});

  always @(posedge clk) begin
    if (pipe_en) begin
      if (row_start) begin
        row_index_reg <= row_index;
        row_tag_reg <= row_tag;
        slot_base_reg <= q4_base_reg[5:0];
        span_reg <= q4_span_reg;
        oldest_reg <= write_row - CACHE_ROWS + {{(ROW_NUM_W - 1) {1'b0}}, src_open_reg | src_take};
      end

      if (setup_reg[0]) begin
        evict_reg <= oldest_reg - rd_base_reg;
      end

      if (setup_reg[1]) begin
        evict_row_reg <= evict_negative ? {(ROW_W + 1) {1'b0}}
                       : (evict_past_end ? FRAME_ROWS : evict_reg[ROW_W:0]);
      end

      if (setup_reg[2]) begin
        floor_reg <= (evict_row_reg > span_reg) ? evict_row_reg : span_reg;
      end
    end
  end

  // Write gate
  // The gate follows the row being read, else the row the sequencer asks
  // about. Ready is registered, so we look one row ahead when this cycle
  // takes the last pixel of a row.
  reg [ROW_NUM_W-1:0] gate_floor_reg;

  wire [ROW_NUM_W-1:0] gate_floor = (reading_reg || !reach_valid) ? floor_hold_reg : q4_floor_reg;
  wire [ROW_NUM_W-1:0] gate_lead = write_row - gate_floor_reg;
  wire gate_behind = gate_lead[ROW_NUM_W-1];
  wire lead_ok = gate_behind || (gate_lead[ROW_NUM_W-2:6] == {(ROW_NUM_W - 7) {1'b0}});
  wire lead_next_ok = lead_ok && (gate_behind || (gate_lead[5:0] != 6'd63));

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_floor_reg <= {ROW_NUM_W{1'b0}};
      src_ready_reg  <= 1'b1;
    end else begin
      gate_floor_reg <= gate_floor;
      src_ready_reg  <= src_row_end ? lead_next_ok : lead_ok;
    end
  end

  // Ready is held low through reset and is high in the first cycle after it.
  assign s_src_ready = rst_n & src_ready_reg;

  // Coordinates and sampling
  wire coord_valid;
  wire [COORD_W-1:0] coord_u;
  wire [COORD_W-1:0] coord_v;
  wire [ROW_W-1:0] coord_row;
  wire [COL_W-1:0] coord_col;
  wire coord_tag;
  wire coord_last;

  gsn_rect_coord #(
      .IMG_WIDTH(IMG_WIDTH),
      .COORD_W  (COORD_W)
  ) u_coord (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .start    (setup_reg[2]),
      .start_row(row_index_reg),
      .start_tag(row_tag_reg),
      .m_valid  (coord_valid),
      .m_u      (coord_u),
      .m_v      (coord_v),
      .m_row    (coord_row),
      .m_col    (coord_col),
      .m_tag    (coord_tag),
      .m_last   (coord_last)
  );

  gsn_rect_sampler #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .COORD_W   (COORD_W)
  ) u_sampler (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe_en    (pipe_en),
      .s_valid    (coord_valid),
      .s_u        (coord_u),
      .s_v        (coord_v),
      .s_floor    (floor_reg),
      .s_slot_base(slot_base_reg),
      .s_row      (coord_row),
      .s_col      (coord_col),
      .s_tag      (coord_tag),
      .s_last     (coord_last),
      .rd_en      (read_en),
      .rd_addr    (read_addr),
      .rd_data    (bank_rdata),
      .rd_last    (sample_last),
      .m_valid    (out_valid),
      .m_luma     (m_rect_luma),
      .m_clamp    (m_rect_clamp),
      .m_row      (m_rect_row),
      .m_col      (m_rect_col),
      .m_tag      (m_rect_tag),
      .m_last     (out_last)
  );

  // Reach look-ahead
  // Frames queue here from their acceptance, at most two, and each offers
  // its rows in order. A cancelled frame is always the newest one.
  reg [1:0] ahead_frames_reg;
  reg ahead_head_tag_reg;
  reg ahead_tail_tag_reg;
  reg [ROW_W-1:0] ahead_row_reg;

  wire ahead_take = ahead_valid & ahead_ready;
  wire ahead_frame_end = ahead_take & (ahead_row_reg == LAST_ROW[ROW_W-1:0]);
  wire cancel_head = frame_cancel & (ahead_frames_reg == 2'd1);
  wire cancel_tail = frame_cancel & (ahead_frames_reg == 2'd2);
  wire [1:0] frames_after_pop = ahead_frames_reg - {1'b0, ahead_frame_end};
  wire [1:0] frames_after_cancel = frames_after_pop - {1'b0, cancel_head | cancel_tail};

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_frames_reg   <= 2'd0;
      ahead_head_tag_reg <= 1'b0;
      ahead_tail_tag_reg <= 1'b0;
      ahead_row_reg      <= {ROW_W{1'b0}};
    end else begin
      ahead_frames_reg <= frames_after_cancel + {1'b0, frame_accept};

      if (ahead_frame_end || cancel_head) begin
        ahead_row_reg <= {ROW_W{1'b0}};
      end else if (ahead_take) begin
        ahead_row_reg <= ahead_row_reg + 1'b1;
      end

      if (ahead_frame_end) begin
        ahead_head_tag_reg <= ahead_tail_tag_reg;
      end
      if (frame_accept) begin
        ahead_tail_tag_reg <= accept_tag;
        if (frames_after_cancel == 2'd0) begin
          ahead_head_tag_reg <= accept_tag;
        end
      end
    end
  end

  assign ahead_valid = (ahead_frames_reg != 2'd0) & !frame_cancel;
  assign ahead_row = ahead_row_reg;
  assign ahead_tag = ahead_head_tag_reg;
  assign ahead_reach = $signed({1'b0, ahead_row_reg});

  assign grid_req_valid = 1'b0;
  assign grid_req_addr = {`GSN_AXI_ADDR_W{1'b0}};

  assign m_rect_valid = out_valid;
  assign row_busy = row_busy_reg;
  assign grid_underrun = 1'b0;

endmodule
