`include "gsn_defs.vh"

// Rectifier of one eye. Source rows from the framer go into a 64-row line
// cache, numbered across frames so that the cache slot of a row is its number
// modulo 64, and kept in two copies so that the sampler can read a 2x2
// neighbourhood every cycle. The grid unit fetches the eye's grid and works
// out the reach of every row ahead of the sequencer. A started row waits in
// one pending slot until the coordinate walk of the row before issues its last
// column, and then walks its source coordinates through the bilinear sampler,
// one pixel every enabled cycle. A row can start while its newest source row
// is still coming in, and the walk of both eyes waits for a pixel of that row
// that is not written yet. The write side stalls only when its next row would
// evict a row that an unread row needs.
module gsn_rect #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    /* verilator lint_off UNUSEDPARAM */
    // The disparity count is passed to every unit
    parameter NUM_DISP   = `GSN_NUM_DISP
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          pipe_en,
    input  wire                          rect_en_bank0,
    input  wire                          rect_en_bank1,
    input  wire        [`GSN_AXI_ADDR_W-1:0] grid_base_bank0,
    input  wire        [`GSN_AXI_ADDR_W-1:0] grid_base_bank1,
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
    input  wire                          peer_reach_valid,
    input  wire signed [   `GSN_ROW_W:0] peer_reach,
    output wire                          row_busy,
    output wire                          source_begun,
    output wire                          walk_stall,
    input  wire                          peer_walk_stall,
    output wire                          walk_wait,
    input  wire                          peer_walk_wait,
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
    input  wire                          cancel_tag,
    input  wire                          grid_req_ready,
    input  wire                          grid_beat_valid,
    input  wire [`GSN_AXI_DATA_W-1:0]    grid_beat_data,
    input  wire [ `GSN_RD_BEAT_W-1:0]    grid_beat_index,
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
  localparam [ROW_NUM_W-1:0] CACHE_ROWS = `GSN_CACHE_ROWS;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH[COL_W-1:0] - 1'b1;
  localparam [ROW_W:0] FRAME_ROWS = IMG_HEIGHT[ROW_W:0];
  localparam [ROW_NUM_W-1:0] FRAME_STEP = IMG_HEIGHT[ROW_NUM_W-1:0];
  localparam [2:0] QUERY_READY = 3'd4;
  localparam AHEAD_ROWS = (IMG_WIDTH < `GSN_PACE_AHEAD_MAX) ? IMG_WIDTH : `GSN_PACE_AHEAD_MAX;
  localparam SLOT_W = ($clog2(AHEAD_ROWS / 32 + 4) > 3) ? $clog2(AHEAD_ROWS / 32 + 4) : 3;
  localparam ROW_INFO_W = 2 * SLOT_W + 2;
  localparam NODE_AW = $clog2(((1 << SLOT_W) * (((IMG_WIDTH + 31) / 32 + 1 + 15) / 16)) * 4);

  genvar bank;

  // Source side
  reg  src_ready_reg;
  reg  [1:0] wait_age_reg;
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

  // Pixels of the newest row taken so far
  // Until the first pixel of the next row is in, its cache slot still holds
  // the whole row 64 back, which rows may read, so no sample waits then.
  reg [COL_W-1:0] write_count_reg;
  wire [COL_W-1:0] write_count = src_open_reg ? write_count_reg : {COL_W{1'b1}};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_count_reg <= {COL_W{1'b0}};
    end else if (src_take) begin
      write_count_reg <= src_row_end ? {COL_W{1'b0}} : s_src_col + 1'b1;
    end
  end

  wire [ROW_NUM_W-1:0] write_row;
  wire [7:0] read_en;
  wire [4*ADDR_W-1:0] read_addr;
  wire [7:0] bank_en;
  wire [7:0] bank_we;
  wire [8*ADDR_W-1:0] bank_addr;
  wire [8*WORD_W-1:0] bank_wdata;
  wire [8*WORD_W-1:0] bank_rdata;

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

  // Line cache banks, {copy, row parity, column parity}
  // The enables are gated with the reset because the writer's pending words
  // hold random values until the first reset edge.
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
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
  // The answer comes from the head of the reach ring. Every stage recomputes
  // in each enabled cycle, and a result counts once the same request has
  // stood for four enabled cycles with no row start or cancel between. Only
  // a cancel of the asked frame counts. The sequencer asks for rows of an
  // accepted frame that is still unpaired, which a cancel takes back, but a
  // row of a paired frame keeps its answer, because the sequencer may start
  // it from a query three cycles old.
  wire head_valid;
  wire [ROW_W-1:0] head_row;
  wire head_tag;
  wire signed [ROW_W:0] head_reach;
  wire head_underrun;
  wire head_identity;
  wire [ROW_W-1:0] head_floor;
  wire [COL_W-1:0] head_lead;
  wire [ROW_NUM_W-1:0] rest_floor;
  wire [SLOT_W-1:0] head_top_slot;
  wire [SLOT_W-1:0] head_bottom_slot;

  reg [ROW_W-1:0] q1_row_reg;
  reg q1_tag_reg;
  reg q1_next_frame_reg;
  reg q1_hit_reg;
  reg signed [ROW_W:0] q1_reach_reg;
  reg [ROW_INFO_W-1:0] q1_info_reg;
  reg [ROW_W-1:0] q1_floor_reg;
  reg [COL_W-1:0] q1_lead_reg;
  reg [COL_W-1:0] q2_lead_reg;
  reg [COL_W-1:0] q3_lead_reg;
  reg [COL_W-1:0] q4_lead_reg;
  reg [ROW_NUM_W-1:0] q2_base_reg;
  reg [ROW_W-1:0] q2_row_reg;
  reg q2_hit_reg;
  reg signed [ROW_W:0] q2_reach_reg;
  reg [ROW_INFO_W-1:0] q2_info_reg;
  reg [ROW_W-1:0] q2_floor_reg;
  reg [ROW_NUM_W-1:0] q3_base_reg;
  reg [ROW_NUM_W-1:0] q3_source_reg;
  reg q3_hit_reg;
  reg signed [ROW_W:0] q3_reach_reg;
  reg [ROW_INFO_W-1:0] q3_info_reg;
  reg [ROW_W-1:0] q3_floor_reg;
  reg [ROW_NUM_W-1:0] q4_base_reg;
  reg q4_hit_reg;
  reg q4_held_reg;
  reg q4_blocked_reg;
  reg signed [ROW_W:0] q4_reach_reg;
  reg [ROW_INFO_W-1:0] q4_info_reg;
  reg [ROW_W-1:0] q4_floor_reg;
  reg [2:0] q_age_reg;
  reg q_stale_reg;

  wire query_match = (reach_row == q1_row_reg) && (reach_tag == q1_tag_reg);
  wire query_cancel = frame_cancel && (cancel_tag == reach_tag);
  wire query_next_frame = !rd_started_reg || (reach_tag != rd_tag_reg)
                        || (reach_row < rd_last_row_reg);
  wire query_hit = head_valid && (head_row == reach_row) && (head_tag == reach_tag);
  wire query_ready = (q_age_reg == QUERY_READY) && query_match && !q_stale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      q1_row_reg  <= {ROW_W{1'b0}};
      q1_tag_reg  <= 1'b0;
      q_age_reg   <= 3'd0;
      q_stale_reg <= 1'b0;
    end else begin
      if (query_cancel) begin
        q_stale_reg <= 1'b1;
      end else if (pipe_en) begin
        q_stale_reg <= 1'b0;
      end
      if (pipe_en) begin
        q1_row_reg <= reach_row;
        q1_tag_reg <= reach_tag;
        if (row_start || !query_match || q_stale_reg) begin
          q_age_reg <= 3'd0;
        end else if (q_age_reg != QUERY_READY) begin
          q_age_reg <= q_age_reg + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      q1_next_frame_reg <= query_next_frame;
      q1_hit_reg <= query_hit;
      q1_reach_reg <= head_reach;
      q1_info_reg <= {head_underrun, head_identity, head_top_slot, head_bottom_slot};
      q1_floor_reg <= head_floor;
      q1_lead_reg <= head_lead;
      q2_lead_reg <= q1_lead_reg;
      q3_lead_reg <= q2_lead_reg;
      q4_lead_reg <= q3_lead_reg;

      q2_base_reg <= q1_next_frame_reg ? rd_next_base_reg : rd_base_reg;
      q2_row_reg <= q1_row_reg;
      q2_hit_reg <= q1_hit_reg;
      q2_reach_reg <= q1_reach_reg;
      q2_info_reg <= q1_info_reg;
      q2_floor_reg <= q1_floor_reg;

      q3_base_reg <= q2_base_reg;
      q3_source_reg <= q2_base_reg + {{(ROW_NUM_W - ROW_W) {1'b0}}, q2_row_reg};
      q3_hit_reg <= q2_hit_reg;
      q3_reach_reg <= q2_reach_reg;
      q3_info_reg <= q2_info_reg;
      q3_floor_reg <= q2_floor_reg;

      q4_base_reg <= q3_base_reg;
      q4_held_reg <= `GSN_WRAP_BEFORE(q3_source_reg, write_row, ROW_NUM_W);
      q4_blocked_reg <= (wait_age_reg == 2'd3);
      q4_hit_reg <= q3_hit_reg;
      q4_reach_reg <= q3_reach_reg;
      q4_info_reg <= q3_info_reg;
      q4_floor_reg <= q3_floor_reg;
    end
  end

  assign reach_valid = query_ready && q4_hit_reg;
  assign reach = q4_reach_reg;

  wire q4_underrun = q4_info_reg[2*SLOT_W+1];
  wire q4_identity = q4_info_reg[2*SLOT_W];

  // Span of the row from the larger reach of the two eyes
  // The other eye's reach counts only once it answers the same query, and the
  // sequencer starts a row only when both do. Until then we keep the write
  // gate on our own reach, which is the lower floor.
  wire signed [ROW_W:0] pair_reach = (peer_reach_valid && peer_reach > q4_reach_reg) ? peer_reach
                                                                                     : q4_reach_reg;
  wire [ROW_W-1:0] pair_newest;
  wire [ROW_W-1:0] pair_span;
  wire [ROW_W-1:0] pair_row_floor;

  // The row reads nothing below its node floor either
  gsn_rect_span #(
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_span (
      .reach     (pair_reach),
      .node_floor(q4_floor_reg),
      .newest    (pair_newest),
      .span      (pair_span),
      .floor     (pair_row_floor)
  );

  wire [ROW_NUM_W-1:0] pair_floor = q4_base_reg + {{(ROW_NUM_W - ROW_W) {1'b0}}, pair_span};
  wire [ROW_NUM_W-1:0] row_floor = q4_base_reg + {{(ROW_NUM_W - ROW_W) {1'b0}}, pair_row_floor};

  // Newest source row of the pair begun on this eye
  // The sequencer starts a row once both eyes have taken a pixel of the row
  // at its pair reach. The answer trails the reach by two cycles, as the
  // sequencer's own compare stages do.
  reg [ROW_NUM_W-1:0] newest_row_reg;
  reg begun_reg;
  wire [ROW_NUM_W-1:0] write_rows = write_row + {{(ROW_NUM_W - 1) {1'b0}}, src_open_reg};

  always @(posedge clk) begin
    newest_row_reg <= q4_base_reg + {{(ROW_NUM_W - ROW_W) {1'b0}}, pair_newest};
    begun_reg <= `GSN_WRAP_BEFORE(newest_row_reg, write_rows, ROW_NUM_W);
  end

  assign source_begun = begun_reg;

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

  // Rows in flight
  // A started row is pending until the walk takes it, then walking until its
  // last sample has read the cache. The next row takes over the walk while
  // the last samples of the row before are still in the sampler, which then
  // moves to the tail slot. Each slot keeps the write floor of its row.
  reg pend_valid_reg;
  reg walk_valid_reg;
  reg tail_valid_reg;
  reg [ROW_NUM_W-1:0] floor_hold_reg;
  reg [ROW_NUM_W-1:0] pend_newest_reg;
  reg [COL_W-1:0] pend_need_reg;
  reg [ROW_NUM_W-1:0] walk_floor_reg;
  reg [ROW_NUM_W-1:0] tail_floor_reg;
  reg [2:0] setup_reg;
  wire sample_last;
  wire coord_ready;
  // A row whose newest source row is still coming in begins its walk once
  // the cache holds every column of that row up to the furthest right of
  // their own that the row's samples read. From then on every pixel finds
  // its source columns in at least as fast as the census takes the row, so
  // the census never waits for the row in mid-row.
  wire walk_en;
  // Both eyes take the row in the same cycle.
  wire pend_early = (pend_newest_reg == write_row) & (write_count <= pend_need_reg);
  wire pend_ready = pend_valid_reg & (setup_reg == 3'b000) & !pend_early & !peer_walk_wait;
  wire coord_go = walk_en & pend_ready & coord_ready;
  wire walk_done = sample_last & !tail_valid_reg;
  wire tail_done = sample_last & tail_valid_reg;
  wire reading = pend_valid_reg | walk_valid_reg;

  // A word holds columns c and c + 2 and is written once the one with bit 1
  // set is in. Columns up to a lead of 4k + 2 include 4k + 1, so we wait for
  // 4k + 3 then.
  wire [COL_W-1:0] need_col = {q4_lead_reg[COL_W-1:2], 1'b1, |q4_lead_reg[1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
      walk_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
      floor_hold_reg <= {ROW_NUM_W{1'b0}};
      setup_reg      <= 3'b000;
    end else begin
      if (row_go) begin
        pend_valid_reg <= 1'b1;
        floor_hold_reg <= row_floor;
        pend_newest_reg <= q4_base_reg + {{(ROW_NUM_W - ROW_W) {1'b0}}, pair_newest};
        pend_need_reg <= need_col;
      end else if (coord_go) begin
        pend_valid_reg <= 1'b0;
      end

      if (coord_go) begin
        walk_valid_reg <= 1'b1;
        walk_floor_reg <= floor_hold_reg;
        tail_valid_reg <= walk_valid_reg & !walk_done;
        tail_floor_reg <= walk_floor_reg;
      end else begin
        if (walk_done) begin
          walk_valid_reg <= 1'b0;
        end
        if (tail_done) begin
          tail_valid_reg <= 1'b0;
        end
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
  reg identity_reg;
  reg plain_reg;
  reg underrun_row_reg;
  reg [SLOT_W-1:0] top_slot_reg;
  reg [SLOT_W-1:0] bottom_slot_reg;

  wire evict_negative = evict_reg[ROW_NUM_W-1];
  wire evict_past_end = !evict_negative && (evict_reg > {{(ROW_NUM_W - ROW_W - 1) {1'b0}}, FRAME_ROWS});

  always @(posedge clk) begin
    if (pipe_en) begin
      if (row_start) begin
        row_index_reg <= row_index;
        row_tag_reg <= row_tag;
        slot_base_reg <= q4_base_reg[5:0];
        span_reg <= {1'b0, pair_span};
        identity_reg <= q4_identity;
        plain_reg <= q4_identity & !q4_underrun;
        underrun_row_reg <= q4_underrun;
        top_slot_reg <= q4_info_reg[2*SLOT_W-1:SLOT_W];
        bottom_slot_reg <= q4_info_reg[SLOT_W-1:0];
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
  // The gate takes the lowest floor of the rows in flight and the grid unit's
  // bound for the rows not started. Ready is registered, so we look one row
  // ahead when this cycle takes the last pixel of a row.
  reg [ROW_NUM_W-1:0] gate_floor_reg;
  reg [ROW_NUM_W-1:0] rest_gate_reg;

  wire tail_first = tail_valid_reg && `GSN_WRAP_BEFORE(tail_floor_reg, walk_floor_reg, ROW_NUM_W);
  wire [ROW_NUM_W-1:0] sample_floor = tail_first ? tail_floor_reg : walk_floor_reg;
  wire pend_first = pend_valid_reg
                  && (!walk_valid_reg || `GSN_WRAP_BEFORE(floor_hold_reg, sample_floor, ROW_NUM_W));
  wire [ROW_NUM_W-1:0] held_floor = pend_first ? floor_hold_reg : sample_floor;
  wire [ROW_NUM_W-1:0] gate_floor = (reading && `GSN_WRAP_BEFORE(held_floor, rest_gate_reg, ROW_NUM_W)) ? held_floor
                                                                                      : rest_gate_reg;

  // Span floor of the last row asked about
  // The grid unit's bound comes from this eye's reach alone, which can lie
  // far below the pair's, so we keep the pair span floor of the last row the
  // sequencer asked about as a second bound. No row after it reaches lower.
  // The compare is a cycle old, so it may pick the lower of the two for a
  // cycle, which is still a bound. A cancel drops the second bound at once.
  reg ask_valid_reg;
  reg [ROW_NUM_W-1:0] ask_floor_reg;
  reg ask_above_reg;

  always @(posedge clk) begin
    if (!rst_n || frame_cancel) begin
      ask_valid_reg <= 1'b0;
    end else if (reach_valid) begin
      ask_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (reach_valid) begin
      ask_floor_reg <= pair_floor;
    end
    ask_above_reg <= ask_valid_reg && `GSN_WRAP_BEFORE(rest_floor, ask_floor_reg, ROW_NUM_W);
  end

  wire [ROW_NUM_W-1:0] rest_ask = (ask_valid_reg && ask_above_reg) ? ask_floor_reg : rest_floor;

  // While the sequencer asks, we raise the bound to the span floor of that
  // row, so that the row's own source rows can come in.
  wire [ROW_NUM_W-1:0] rest_gate = (reach_valid && `GSN_WRAP_BEFORE(rest_ask, pair_floor, ROW_NUM_W)) ? pair_floor
                                                                                      : rest_ask;
  wire [ROW_NUM_W-1:0] gate_lead = write_row - gate_floor_reg;
  wire gate_behind = gate_lead[ROW_NUM_W-1];
  // A row once begun is written to its end. Every row that starts after that
  // counts the row 64 back as evicted, and the walk may wait for the rest of
  // the row, so holding it in mid-row would save nothing and could deadlock.
  wire lead_ok = gate_behind || (gate_lead[ROW_NUM_W-2:6] == {(ROW_NUM_W - 7) {1'b0}});
  wire lead_next_ok = lead_ok && (gate_behind || (gate_lead[5:0] != 6'd63));

  // Input held for the reach
  // The input counts as held once the gate has stood on the floor of the
  // last row for three cycles, which outlasts the two-cycle lag of ready
  // after a row has been read.
  always @(posedge clk) begin
    if (!rst_n || reading || reach_valid || src_ready_reg) begin
      wait_age_reg <= 2'd0;
    end else if (wait_age_reg != 2'd3) begin
      wait_age_reg <= wait_age_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_floor_reg <= {ROW_NUM_W{1'b0}};
      rest_gate_reg  <= {ROW_NUM_W{1'b0}};
      src_ready_reg  <= 1'b1;
    end else begin
      gate_floor_reg <= gate_floor;
      rest_gate_reg  <= rest_gate;
      src_ready_reg  <= src_row_end ? lead_next_ok : (lead_ok | src_take | src_open_reg);
    end
  end

  // Ready is held low through reset and is high in the first cycle after it.
  assign s_src_ready = rst_n & src_ready_reg;

  // Coordinates and sampling
  wire node_rd_en;
  wire [NODE_AW-1:0] node_rd_addr;
  wire [`GSN_AXI_DATA_W-1:0] node_rd_data;
  wire sampler_clamp;
  wire coord_valid;
  wire [COORD_W-1:0] coord_u;
  wire [COORD_W-1:0] coord_v;
  wire [ROW_W-1:0] coord_row;
  wire [COL_W-1:0] coord_col;
  wire coord_tag;
  wire coord_last;
  wire [ROW_W:0] coord_floor;
  wire [5:0] coord_slot_base;
  wire coord_flag;
  wire out_valid;

  gsn_rect_coord #(
      .IMG_WIDTH(IMG_WIDTH),
      .COORD_W  (COORD_W),
      .SLOT_W   (SLOT_W)
  ) u_coord (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_en          (walk_en),
      .start            (coord_go),
      .next_valid       (pend_valid_reg),
      .start_row        (row_index_reg),
      .start_tag        (row_tag_reg),
      .start_identity   (identity_reg),
      .start_plain      (plain_reg),
      .start_top_slot   (top_slot_reg),
      .start_bottom_slot(bottom_slot_reg),
      .start_floor      (floor_reg),
      .start_slot_base  (slot_base_reg),
      .start_flag       (underrun_row_reg),
      .start_ready      (coord_ready),
      .node_rd_en       (node_rd_en),
      .node_rd_addr     (node_rd_addr),
      .node_rd_data     (node_rd_data),
      .m_valid  (coord_valid),
      .m_u      (coord_u),
      .m_v      (coord_v),
      .m_row    (coord_row),
      .m_col    (coord_col),
      .m_tag    (coord_tag),
      .m_last   (coord_last),
      .m_floor  (coord_floor),
      .m_slot_base(coord_slot_base),
      .m_flag   (coord_flag)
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
      .s_clamp    (coord_flag),
      .s_floor    (coord_floor),
      .s_slot_base(coord_slot_base),
      .s_row      (coord_row),
      .s_col      (coord_col),
      .s_tag      (coord_tag),
      .s_last     (coord_last),
      .wr_slot    (write_row[5:0]),
      .wr_count   (write_count),
      .peer_stall (peer_walk_stall),
      .stall      (walk_stall),
      .walk_en    (walk_en),
      .rd_en      (read_en),
      .rd_addr    (read_addr),
      .rd_data    (bank_rdata),
      .rd_last    (sample_last),
      .m_valid    (out_valid),
      .m_luma     (m_rect_luma),
      .m_clamp    (sampler_clamp),
      .m_row      (m_rect_row),
      .m_col      (m_rect_col),
      .m_tag      (m_rect_tag)
  );

  // Grid rows and reach
  // The grid unit sees a row start only when the walk takes the row, because
  // it frees the grid rows below the new row's top then, and the row before
  // reads its node columns until its walk ends.
  gsn_rect_grid #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .SLOT_W    (SLOT_W)
  ) u_grid (
      .clk             (clk),
      .rst_n           (rst_n),
      .rect_en_bank0   (rect_en_bank0),
      .rect_en_bank1   (rect_en_bank1),
      .grid_base_bank0 (grid_base_bank0),
      .grid_base_bank1 (grid_base_bank1),
      .frame_accept    (frame_accept),
      .accept_tag      (accept_tag),
      .frame_cancel    (frame_cancel),
      .cancel_tag      (cancel_tag),
      .grid_req_valid  (grid_req_valid),
      .grid_req_ready  (grid_req_ready),
      .grid_req_addr   (grid_req_addr),
      .grid_beat_valid (grid_beat_valid),
      .grid_beat_data  (grid_beat_data),
      .grid_beat_index (grid_beat_index),
      .node_rd_en      (node_rd_en),
      .node_rd_addr    (node_rd_addr),
      .node_rd_data    (node_rd_data),
      .source_rows     (write_row),
      .force_valid     (query_ready & (q4_held_reg | q4_blocked_reg)),
      .force_row       (q1_row_reg),
      .force_tag       (q1_tag_reg),
      .row_go          (coord_go),
      .row_index       (row_index_reg),
      .row_tag         (row_tag_reg),
      .head_valid      (head_valid),
      .head_row        (head_row),
      .head_tag        (head_tag),
      .head_reach      (head_reach),
      .head_underrun   (head_underrun),
      .head_identity   (head_identity),
      .head_floor      (head_floor),
      .head_lead       (head_lead),
      .head_top_slot   (head_top_slot),
      .head_bottom_slot(head_bottom_slot),
      .ahead_valid     (ahead_valid),
      .ahead_ready     (ahead_ready),
      .ahead_row       (ahead_row),
      .ahead_tag       (ahead_tag),
      .ahead_reach     (ahead_reach),
      .rest_floor      (rest_floor)
  );

  // Underrun rows
  // Every pixel of such a row is flagged through the sampler's clamp, and
  // the row counts once, at its start.
  reg underrun_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      underrun_pulse_reg <= 1'b0;
    end else begin
      underrun_pulse_reg <= row_go & q4_underrun;
    end
  end

  assign m_rect_valid = out_valid;
  assign m_rect_clamp = sampler_clamp;
  assign row_busy = pend_valid_reg;
  assign walk_wait = pend_valid_reg & pend_early;
  assign grid_underrun = underrun_pulse_reg;

endmodule
