`include "gsn_defs.vh"

// Grid rows and reach of one eye. Frames queue here from their acceptance, and
// we fetch their grid rows in order into a buffer of 2^SLOT_W rows, numbered
// across frames, as far ahead as the buffer allows. The reach unit walks the
// rows of each frame from those grid rows, four nodes per word pair, and
// writes one entry per row into a RAM ring that offers the rows to the pacer
// and answers the sequencer's reach query.
module gsn_rect_grid #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter SLOT_W     = 3,
    parameter G_W        = 9
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         rect_en_bank0,
    input  wire                                         rect_en_bank1,
    /* verilator lint_off UNUSEDSIGNAL */
    // The grid rows start on a 64-byte boundary, so the six low bits are not read.
    input  wire        [           `GSN_AXI_ADDR_W-1:0] grid_base_bank0,
    input  wire        [           `GSN_AXI_ADDR_W-1:0] grid_base_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                         frame_accept,
    input  wire                                         accept_tag,
    input  wire                                         frame_cancel,
    input  wire                                         cancel_tag,
    output wire                                         grid_req_valid,
    input  wire                                         grid_req_ready,
    output wire        [           `GSN_AXI_ADDR_W-1:0] grid_req_addr,
    input  wire                                         grid_beat_valid,
    input  wire        [           `GSN_AXI_DATA_W-1:0] grid_beat_data,
    input  wire        [            `GSN_RD_BEAT_W-1:0] grid_beat_index,
    input  wire                                         node_rd_en,
    input  wire        [$clog2(((1<<SLOT_W)*(((IMG_WIDTH+31)/32+1+15)/16))*4)-1:0] node_rd_addr,
    output wire        [           `GSN_AXI_DATA_W-1:0] node_rd_data,
    input  wire        [                          15:0] source_rows,
    input  wire                                         force_valid,
    input  wire        [                `GSN_ROW_W-1:0] force_row,
    input  wire                                         force_tag,
    input  wire                                         row_go,
    input  wire        [                `GSN_ROW_W-1:0] row_index,
    input  wire                                         row_tag,
    output wire                                         head_valid,
    output wire        [                `GSN_ROW_W-1:0] head_row,
    output wire                                         head_tag,
    output wire signed [                  `GSN_ROW_W:0] head_reach,
    output wire                                         head_underrun,
    output wire                                         head_identity,
    output wire        [                `GSN_ROW_W-1:0] head_floor,
    output wire        [                `GSN_COL_W-1:0] head_lead,
    output wire        [                    SLOT_W-1:0] head_top_slot,
    output wire        [                    SLOT_W-1:0] head_bottom_slot,
    output wire                                         ahead_valid,
    input  wire                                         ahead_ready,
    output wire        [                `GSN_ROW_W-1:0] ahead_row,
    output wire                                         ahead_tag,
    output wire signed [                  `GSN_ROW_W:0] ahead_reach,
    output wire        [                          15:0] rest_floor
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam REACH_W = ROW_W + 1;
  localparam ADDR_W = `GSN_AXI_ADDR_W;
  localparam DATA_W = `GSN_AXI_DATA_W;
  localparam NODES = (IMG_WIDTH + 31) / 32 + 1;
  localparam GRID_ROWS = (IMG_HEIGHT + 31) / 32 + 1;
  localparam BURSTS = (NODES + 15) / 16;
  localparam WORDS = 4 * BURSTS;
  localparam SLOTS = 1 << SLOT_W;
  localparam DEPTH = SLOTS * WORDS;
  localparam WORD_AW = $clog2(DEPTH);
  localparam BURST_W = (BURSTS > 1) ? $clog2(BURSTS) : 1;
  localparam AHEAD = (IMG_WIDTH < `GSN_PACE_AHEAD_MAX) ? IMG_WIDTH : `GSN_PACE_AHEAD_MAX;
  localparam RING_W = $clog2(AHEAD + AHEAD / 2);
  localparam RING = 1 << RING_W;
  localparam WORDS_ROW = (NODES + 3) / 4;
  localparam WORD_W = (WORDS_ROW > 1) ? $clog2(WORDS_ROW) : 1;
  localparam SOURCE_W = 16;
  localparam OUTSTANDING = 16;
  localparam OUT_W = 4;
  localparam [ADDR_W-1:0] PITCH = 64 * BURSTS;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT[ROW_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] LAST_GRID_ROW = GRID_ROWS[ROW_W-1:0] - 1'b1;
  localparam [BURST_W-1:0] LAST_BURST = BURSTS[BURST_W-1:0] - 1'b1;
  localparam [WORD_W-1:0] LAST_WORD = WORDS_ROW[WORD_W-1:0] - 1'b1;
  localparam [SOURCE_W-1:0] FRAME_ROWS = IMG_HEIGHT[SOURCE_W-1:0];
  localparam [G_W-1:0] FRAME_GRID_ROWS = GRID_ROWS[G_W-1:0];
  localparam [G_W-1:0] SLOT_COUNT = SLOTS;

  integer entry;

  // Frame queue
  // Two frames at most, oldest at frame_head_reg. Each frame keeps its own
  // progress so that a cancel of the newest one can undo exactly its share.
  reg frame_head_reg;
  reg [1:0] frame_count_reg;
  reg accept_pending_reg;
  reg accept_index_reg;
  reg frame_tag_reg[0:1];
  reg frame_ready_reg[0:1];
  reg frame_rect_reg[0:1];
  reg [ADDR_W-1:0] frame_base_reg[0:1];
  reg [G_W-1:0] frame_grid_reg[0:1];
  reg frame_fetching_reg[0:1];
  reg frame_fetched_reg[0:1];
  reg frame_reaching_reg[0:1];
  reg frame_reached_reg[0:1];
  reg [RING_W:0] frame_ring_reg[0:1];
  reg frame_last_reg[0:1];

  wire frame_other = ~frame_head_reg;
  wire newest = frame_head_reg ^ (frame_count_reg == 2'd2);
  wire cancel_now = frame_cancel & (frame_count_reg != 2'd0);
  wire cancel_match = cancel_now & (frame_tag_reg[newest] == cancel_tag);

  // Fetch target is the oldest frame not fetched yet
  wire fetch_first = (frame_count_reg != 2'd0) & !frame_fetched_reg[frame_head_reg];
  wire fetch_index = fetch_first ? frame_head_reg : frame_other;
  wire fetch_has = (fetch_first | ((frame_count_reg == 2'd2) & !frame_fetched_reg[frame_other]))
                 & frame_ready_reg[fetch_index];

  // Reach target likewise
  wire reach_first = (frame_count_reg != 2'd0) & !frame_reached_reg[frame_head_reg];
  wire reach_index = reach_first ? frame_head_reg : frame_other;
  wire reach_has = (reach_first | ((frame_count_reg == 2'd2) & !frame_reached_reg[frame_other]))
                 & frame_ready_reg[reach_index];

  // Global grid row counters
  reg [G_W-1:0] fetch_grid_reg;
  reg [G_W-1:0] done_grid_reg;
  reg [G_W-1:0] free_grid_reg;

  // Retirement
  // The oldest frame leaves once its last row has started and all its grid
  // rows are back. Every burst still out then belongs to a frame in the
  // queue, and as the two frames there differ in tag, a cancel drops exactly
  // its own bursts. A frame accepted while two are held evicts the oldest,
  // whose rows have all started by then, because the engine accepts a frame
  // only once the frame two back has left. That happens when a stalled memory
  // holds the oldest frame's grid rows past its last row. Its bursts still out
  // are dropped, and the arrival count skips them.
  wire [G_W-1:0] head_arrived_rows = done_grid_reg - frame_grid_reg[frame_head_reg];
  wire head_arrived = !frame_fetching_reg[frame_head_reg]
                    | (!head_arrived_rows[G_W-1] & (head_arrived_rows >= FRAME_GRID_ROWS));
  wire head_done = frame_last_reg[frame_head_reg] & frame_fetched_reg[frame_head_reg]
                 & frame_reached_reg[frame_head_reg] & head_arrived & (frame_count_reg != 2'd0);
  wire [1:0] count_kept = frame_count_reg - {1'b0, head_done} - {1'b0, cancel_match};
  wire head_evict = frame_accept & (count_kept == 2'd2);
  wire head_retire = head_done | head_evict;
  wire [1:0] count_after = count_kept - {1'b0, head_evict};
  wire evict_tag = frame_tag_reg[frame_head_reg];
  wire [G_W-1:0] evict_lead = done_grid_reg - frame_grid_reg[frame_other];
  wire evict_skip = head_evict & (!frame_fetching_reg[frame_other] | evict_lead[G_W-1]);
  wire [G_W-1:0] evict_done = frame_fetching_reg[frame_other] ? frame_grid_reg[frame_other]
                                                               : fetch_grid_reg;

  // Request
  reg req_valid_reg;
  reg [ADDR_W-1:0] req_addr_reg;
  reg req_tag_reg;
  reg req_drop_reg;
  reg [SLOT_W-1:0] req_slot_reg;
  reg [BURST_W-1:0] req_burst_reg;
  reg req_row_end_reg;
  reg [ROW_W-1:0] fetch_row_reg;
  reg [BURST_W-1:0] fetch_burst_reg;
  reg [ADDR_W-1:0] fetch_addr_reg;

  reg [OUT_W:0] out_count_reg;
  reg [OUT_W-1:0] out_head_reg;
  reg [OUT_W-1:0] out_tail_reg;
  reg out_tag_reg[0:OUTSTANDING-1];
  reg out_drop_reg[0:OUTSTANDING-1];
  reg [SLOT_W-1:0] out_slot_reg[0:OUTSTANDING-1];
  reg [BURST_W-1:0] out_burst_reg[0:OUTSTANDING-1];
  reg out_row_end_reg[0:OUTSTANDING-1];

  wire [G_W-1:0] held_rows = fetch_grid_reg - free_grid_reg;
  wire room = (held_rows < SLOT_COUNT);
  wire fetch_start = fetch_has & frame_rect_reg[fetch_index] & !frame_fetching_reg[fetch_index];
  wire fetch_skip = fetch_has & !frame_rect_reg[fetch_index];
  wire fetch_on = fetch_has & frame_rect_reg[fetch_index] & frame_fetching_reg[fetch_index];
  wire req_free = !req_valid_reg | grid_req_ready;
  wire req_take = req_valid_reg & grid_req_ready;
  wire want = fetch_on & room & (out_count_reg < OUTSTANDING - 1) & !frame_cancel & !head_evict;
  wire issue = req_free & want;
  wire issue_row_end = (fetch_burst_reg == LAST_BURST);
  wire issue_last = issue & issue_row_end & (fetch_row_reg == LAST_GRID_ROW);
  wire [G_W-1:0] cancel_done = done_grid_reg - frame_grid_reg[newest];
  wire cancel_fetched = cancel_match & frame_fetching_reg[newest];

  // Beats
  wire beat_drop = out_drop_reg[out_head_reg];
  wire beat_keep = grid_beat_valid & !beat_drop;
  wire beat_end = grid_beat_valid & (grid_beat_index == 2'd3);
  wire row_arrived = beat_keep & beat_end & out_row_end_reg[out_head_reg];
  wire [WORD_AW-1:0] beat_addr = out_slot_reg[out_head_reg] * WORDS[WORD_AW-1:0]
                               + {{(WORD_AW - BURST_W - 2) {1'b0}}, out_burst_reg[out_head_reg],
                                  grid_beat_index};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg   <= 1'b0;
      req_drop_reg    <= 1'b0;
      fetch_row_reg   <= {ROW_W{1'b0}};
      fetch_burst_reg <= {BURST_W{1'b0}};
      fetch_grid_reg  <= {G_W{1'b0}};
      done_grid_reg   <= {G_W{1'b0}};
      out_count_reg   <= {(OUT_W + 1) {1'b0}};
      out_head_reg    <= {OUT_W{1'b0}};
      out_tail_reg    <= {OUT_W{1'b0}};
    end else begin
      if (req_free) begin
        req_valid_reg <= want;
        req_drop_reg  <= 1'b0;
      end else if ((cancel_match && req_tag_reg == cancel_tag)
                   || (head_evict && req_tag_reg == evict_tag)) begin
        req_drop_reg <= 1'b1;
      end

      // A cancel of the frame being fetched rolls the counters back to its
      // first grid row. Beats still on their way are dropped by their entry.
      if (cancel_fetched) begin
        fetch_grid_reg  <= frame_grid_reg[newest];
        fetch_row_reg   <= {ROW_W{1'b0}};
        fetch_burst_reg <= {BURST_W{1'b0}};
      end else if (fetch_start || fetch_skip) begin
        fetch_row_reg   <= {ROW_W{1'b0}};
        fetch_burst_reg <= {BURST_W{1'b0}};
      end else if (issue) begin
        if (issue_row_end) begin
          fetch_burst_reg <= {BURST_W{1'b0}};
          fetch_row_reg   <= fetch_row_reg + 1'b1;
          fetch_grid_reg  <= fetch_grid_reg + 1'b1;
        end else begin
          fetch_burst_reg <= fetch_burst_reg + 1'b1;
        end
      end

      if (cancel_fetched && !cancel_done[G_W-1]) begin
        done_grid_reg <= frame_grid_reg[newest];
      end else if (evict_skip) begin
        done_grid_reg <= evict_done;
      end else if (row_arrived) begin
        done_grid_reg <= done_grid_reg + 1'b1;
      end

      if (req_take) begin
        out_tail_reg <= out_tail_reg + 1'b1;
      end
      if (beat_end) begin
        out_head_reg <= out_head_reg + 1'b1;
      end
      out_count_reg <= out_count_reg + {{OUT_W{1'b0}}, req_take} - {{OUT_W{1'b0}}, beat_end};
    end
  end

  always @(posedge clk) begin
    if (fetch_start) begin
      fetch_addr_reg <= frame_base_reg[fetch_index];
    end else if (issue) begin
      fetch_addr_reg <= fetch_addr_reg + (issue_row_end ? PITCH - 64 * LAST_BURST : 64);
    end

    if (issue) begin
      req_addr_reg    <= fetch_addr_reg;
      req_tag_reg     <= frame_tag_reg[fetch_index];
      req_slot_reg    <= fetch_grid_reg[SLOT_W-1:0];
      req_burst_reg   <= fetch_burst_reg;
      req_row_end_reg <= issue_row_end;
    end

    if (req_take) begin
      out_tag_reg[out_tail_reg]     <= req_tag_reg;
      out_slot_reg[out_tail_reg]    <= req_slot_reg;
      out_burst_reg[out_tail_reg]   <= req_burst_reg;
      out_row_end_reg[out_tail_reg] <= req_row_end_reg;
    end

    // Entries of a cancelled or evicted frame keep their place and only lose
    // their data
    for (entry = 0; entry < OUTSTANDING; entry = entry + 1) begin
      if (req_take && out_tail_reg == entry[OUT_W-1:0]) begin
        out_drop_reg[entry] <= req_drop_reg | (cancel_match & (req_tag_reg == cancel_tag))
                             | (head_evict & (req_tag_reg == evict_tag));
      end else if ((cancel_match && out_tag_reg[entry] == cancel_tag)
                   || (head_evict && out_tag_reg[entry] == evict_tag)) begin
        out_drop_reg[entry] <= 1'b1;
      end
    end
  end

  assign grid_req_valid = req_valid_reg;
  assign grid_req_addr = req_addr_reg;

  // Grid buffer, one copy for the coordinates and one for the reach unit
  wire [WORD_AW-1:0] reach_rd_addr;
  wire reach_rd_en;
  wire [DATA_W-1:0] reach_rd_data;

  gsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_coord_buffer (
      .clk    (clk),
      .wr_en  (beat_keep & rst_n),
      .wr_addr(beat_addr),
      .wr_data(grid_beat_data),
      .rd_en  (node_rd_en),
      .rd_addr(node_rd_addr),
      .rd_data(node_rd_data)
  );

  gsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_reach_buffer (
      .clk    (clk),
      .wr_en  (beat_keep & rst_n),
      .wr_addr(beat_addr),
      .wr_data(grid_beat_data),
      .rd_en  (reach_rd_en),
      .rd_addr(reach_rd_addr),
      .rd_data(reach_rd_data)
  );

  // Reach unit
  // A row waits for its two grid rows. Once the eye holds its identity source
  // row, or the sequencer wants it while the input is held, it goes ahead as
  // an underrun with the newest grid row of its frame, or with the identity
  // map if there is none.
  reg [ROW_W-1:0] reach_row_reg;
  reg [SOURCE_W-1:0] reach_source_reg;
  reg [SOURCE_W-1:0] source_rows_reg;
  reg walk_reg;
  reg walk_busy_reg;
  reg walk_phase_reg;
  reg [WORD_W-1:0] walk_word_reg;
  reg [SLOT_W:0] walk_top_reg;
  reg [SLOT_W-1:0] walk_bottom_reg;
  reg walk_underrun_reg;
  reg [5:0] walk_weight_reg;

  reg [RING_W:0] ring_head_reg;
  reg [RING_W:0] ring_ahead_reg;
  reg [RING_W:0] ring_tail_reg;

  wire [RING_W:0] ring_used = ring_tail_reg - ring_head_reg;
  wire ring_room = (ring_used < RING);
  wire [ROW_W-6:0] band = reach_row_reg[ROW_W-1:5];
  wire [G_W-1:0] row_base = frame_grid_reg[reach_index];
  wire [G_W-1:0] have_diff = done_grid_reg - row_base;
  wire [G_W-1:0] have = (frame_fetching_reg[reach_index] && !have_diff[G_W-1]) ? have_diff
                                                                              : {G_W{1'b0}};
  wire [G_W-1:0] band_top = {{(G_W - ROW_W + 5) {1'b0}}, band};
  wire grid_there = (have > band_top + 1'b1);
  wire forced = force_valid & (force_row == reach_row_reg)
              & (force_tag == frame_tag_reg[reach_index]);
  wire [G_W-1:0] newest_row = have - 1'b1;
  wire [G_W-1:0] sub_top = (band_top > newest_row) ? newest_row : band_top;
  wire [G_W-1:0] sub_bottom = (band_top + 1'b1 > newest_row) ? newest_row : band_top + 1'b1;

  // Source rows are numbered across frames from reset, and every frame that
  // reaches the rectifier brings exactly IMG_HEIGHT of them, so the source
  // row of the next row to decide just counts up.
  wire source_held = `GSN_WRAP_BEFORE(reach_source_reg, source_rows_reg, SOURCE_W);
  wire late = forced | source_held;

  wire walk_abort = cancel_match & reach_has & (reach_index == newest);
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of a grid row number are kept, enough to tell a slot
  // and, for the top row, how far the held rows may be freed.
  wire [G_W-1:0] walk_top = row_base + (grid_there ? band_top : sub_top);
  wire [G_W-1:0] walk_bottom = row_base + (grid_there ? band_top + 1'b1 : sub_bottom);

  // An identity row needs no grid row, but later rows of its frame may still
  // need any of the frame's, and the next frame its own.
  wire later_fetching = (reach_index == frame_head_reg) & (frame_count_reg == 2'd2)
                      & frame_fetching_reg[frame_other];
  wire [G_W-1:0] identity_keep = frame_fetching_reg[reach_index] ? row_base
                               : (later_fetching ? frame_grid_reg[frame_other] : fetch_grid_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire decide = reach_has & !walk_busy_reg & ring_room & !frame_cancel;
  wire decide_identity = decide & (!frame_rect_reg[reach_index] | (late & !grid_there
                                                                   & (have == 0)));
  wire decide_walk = decide & frame_rect_reg[reach_index] & (grid_there | (late & (have != 0)));

  // Word reads, top row then bottom row
  wire walk_last_word = (walk_word_reg == LAST_WORD);
  wire [SLOT_W-1:0] walk_slot = walk_phase_reg ? walk_bottom_reg : walk_top_reg[SLOT_W-1:0];
  assign reach_rd_en = walk_reg;
  assign reach_rd_addr = walk_slot * WORDS[WORD_AW-1:0]
                       + {{(WORD_AW - WORD_W) {1'b0}}, walk_word_reg};

  // Vertical interpolation, ceiling and row maximum
  wire signed [REACH_W-1:0] walk_result;
  wire [ROW_W-1:0] walk_floor;
  wire [COL_W-1:0] walk_lead;
  wire walk_done;

  gsn_rect_reach #(
      .NODES     (NODES),
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .REACH_W   (REACH_W),
      .WORD_W    (WORD_W),
      .LEAD_W    (COL_W)
  ) u_reach (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_valid (walk_reg),
      .rd_bottom(walk_phase_reg),
      .rd_word  (walk_word_reg),
      .abort    (walk_abort),
      .weight   (walk_weight_reg),
      .rd_data  (reach_rd_data),
      .result   (walk_result),
      .floor    (walk_floor),
      .lead     (walk_lead),
      .done     (walk_done)
  );

  // Ring entries
  // Two RAM copies, one read at the head for the sequencer and one at the
  // look-ahead pointer for the pacer. A read shows its entry one cycle later,
  // so each side keeps a flag that its RAM output holds the entry its pointer
  // names.
  localparam ENTRY_W = ROW_W + 1 + REACH_W + 3 + 2 * SLOT_W;

  wire ring_write = (decide_identity | walk_done) & !walk_abort;
  wire [RING_W-1:0] tail_index = ring_tail_reg[RING_W-1:0];
  wire signed [REACH_W-1:0] write_reach = decide_identity ? $signed({1'b0, reach_row_reg})
                                                          : walk_result;
  wire write_underrun = decide_identity ? frame_rect_reg[reach_index] : walk_underrun_reg;
  wire [SLOT_W:0] write_keep = decide_identity ? identity_keep[SLOT_W:0] : walk_top_reg;
  wire [ENTRY_W-1:0] write_entry = {write_reach, reach_row_reg, frame_tag_reg[reach_index],
                                    write_underrun, decide_identity, write_keep,
                                    walk_bottom_reg};

  // Only the head copy keeps the row's floor and lead, below the entry
  wire [ROW_W-1:0] write_floor = decide_identity ? reach_row_reg : walk_floor;
  wire [COL_W-1:0] write_lead = decide_identity ? {COL_W{1'b0}} : walk_lead;
  wire [ENTRY_W+ROW_W+COL_W-1:0] head_record;
  wire [ENTRY_W-1:0] head_entry = head_record[ENTRY_W+ROW_W+COL_W-1:ROW_W+COL_W];
  wire [ROW_W-1:0] head_entry_floor = head_record[ROW_W+COL_W-1:COL_W];
  wire [COL_W-1:0] head_entry_lead = head_record[COL_W-1:0];
  wire [ENTRY_W-1:0] ahead_entry;
  reg head_loaded_reg;
  reg ahead_loaded_reg;

  wire [ROW_W-1:0] head_entry_row = head_entry[2*SLOT_W+4+:ROW_W];
  wire head_entry_tag = head_entry[2*SLOT_W+3];
  wire head_entry_identity = head_entry[2*SLOT_W+1];
  wire [SLOT_W:0] head_entry_keep = head_entry[SLOT_W+:SLOT_W+1];
  wire [SLOT_W:0] free_step = head_entry_keep - free_grid_reg[SLOT_W:0];

  // The reach sits in the top bits of an entry. Verilator 5.052 at -O3 prints
  // a signed output cut from lower bits of a wider word with the bits above
  // it still set, which the testbenches would log as a wrong reach.
  wire signed [REACH_W-1:0] head_entry_reach = head_entry[ENTRY_W-1-:REACH_W];
  wire signed [REACH_W-1:0] ahead_entry_reach = ahead_entry[ENTRY_W-1-:REACH_W];

  wire reach_row_last = (reach_row_reg == LAST_ROW);
  wire cancel_reached = cancel_match & frame_reaching_reg[newest];
  wire head_ok = head_loaded_reg & (ring_head_reg != ring_tail_reg);
  wire pop = row_go & head_ok & (head_entry_row == row_index) & (head_entry_tag == row_tag);
  wire ahead_take = ahead_valid & ahead_ready;
  wire [RING_W:0] ahead_next = ring_ahead_reg + {{RING_W{1'b0}}, ahead_take};
  wire [RING_W:0] ahead_lead = ahead_next - ring_head_reg;
  wire [RING_W:0] cancel_lead = frame_ring_reg[newest] - ring_head_reg;
  wire [RING_W:0] head_pointer = ring_head_reg + {{RING_W{1'b0}}, pop};
  wire [RING_W:0] tail_pointer = cancel_reached ? frame_ring_reg[newest]
                                                : ring_tail_reg + {{RING_W{1'b0}}, ring_write};
  wire [SOURCE_W-1:0] abort_rows = {{(SOURCE_W - ROW_W) {1'b0}}, reach_row_reg};

  // Rows the pacer has not taken by their start are passed over, and a
  // cancel takes back what it offered of the newest frame.
  reg [RING_W:0] ahead_pointer;

  always @(*) begin
    if (cancel_reached && ahead_lead > cancel_lead) begin
      ahead_pointer = frame_ring_reg[newest];
    end else if (pop && ahead_lead == {(RING_W + 1) {1'b0}}) begin
      ahead_pointer = ring_head_reg + 1'b1;
    end else begin
      ahead_pointer = ahead_next;
    end
  end

  // An entry is read once its write is a cycle old, which also keeps the
  // read off the address being written. An entry read just as a cancel takes
  // it back is never shown, because its pointer then equals the tail.
  wire head_read = (head_pointer != ring_tail_reg);
  wire ahead_read = (ahead_pointer != ring_tail_reg);

  gsn_ram_1r1w #(
      .DEPTH(RING),
      .WIDTH(ENTRY_W + ROW_W + COL_W)
  ) u_head_ring (
      .clk    (clk),
      .wr_en  (ring_write & rst_n),
      .wr_addr(tail_index),
      .wr_data({write_entry, write_floor, write_lead}),
      .rd_en  (head_read & rst_n),
      .rd_addr(head_pointer[RING_W-1:0]),
      .rd_data(head_record)
  );

  gsn_ram_1r1w #(
      .DEPTH(RING),
      .WIDTH(ENTRY_W)
  ) u_ahead_ring (
      .clk    (clk),
      .wr_en  (ring_write & rst_n),
      .wr_addr(tail_index),
      .wr_data(write_entry),
      .rd_en  (ahead_read & rst_n),
      .rd_addr(ahead_pointer[RING_W-1:0]),
      .rd_data(ahead_entry)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      reach_row_reg     <= {ROW_W{1'b0}};
      reach_source_reg  <= {SOURCE_W{1'b0}};
      source_rows_reg   <= {SOURCE_W{1'b0}};
      walk_reg          <= 1'b0;
      walk_busy_reg     <= 1'b0;
      walk_phase_reg    <= 1'b0;
      walk_word_reg     <= {WORD_W{1'b0}};
      walk_underrun_reg <= 1'b0;
      ring_head_reg     <= {(RING_W + 1) {1'b0}};
      ring_ahead_reg    <= {(RING_W + 1) {1'b0}};
      ring_tail_reg     <= {(RING_W + 1) {1'b0}};
      head_loaded_reg   <= 1'b0;
      ahead_loaded_reg  <= 1'b0;
      free_grid_reg     <= {G_W{1'b0}};
    end else begin
      if (walk_abort) begin
        reach_row_reg <= {ROW_W{1'b0}};
        walk_reg      <= 1'b0;
        walk_busy_reg <= 1'b0;
      end else begin
        if (decide_walk) begin
          walk_busy_reg <= 1'b1;
        end else if (walk_done) begin
          walk_busy_reg <= 1'b0;
        end
        if (decide_walk) begin
          walk_reg          <= 1'b1;
          walk_phase_reg    <= 1'b0;
          walk_word_reg     <= {WORD_W{1'b0}};
          walk_underrun_reg <= !grid_there;
        end else if (walk_reg) begin
          walk_phase_reg <= !walk_phase_reg;
          if (walk_phase_reg) begin
            walk_word_reg <= walk_word_reg + 1'b1;
            if (walk_last_word) begin
              walk_reg <= 1'b0;
            end
          end
        end
        if (ring_write) begin
          reach_row_reg <= reach_row_last ? {ROW_W{1'b0}} : reach_row_reg + 1'b1;
        end
      end

      // A cancelled frame never brought source rows, so the count goes back
      // to the cancelled frame's first row.
      source_rows_reg <= source_rows;
      if (walk_abort) begin
        reach_source_reg <= reach_source_reg - abort_rows;
      end else if (cancel_match && frame_reached_reg[newest]) begin
        reach_source_reg <= reach_source_reg - FRAME_ROWS;
      end else if (ring_write) begin
        reach_source_reg <= reach_source_reg + 1'b1;
      end

      ring_tail_reg <= tail_pointer;
      ring_head_reg <= head_pointer;
      ring_ahead_reg <= ahead_pointer;
      head_loaded_reg <= head_read;
      ahead_loaded_reg <= ahead_read;

      // Rows below the first grid row a started row keeps are free
      if (pop) begin
        free_grid_reg <= free_grid_reg + {{(G_W - SLOT_W - 1) {1'b0}}, free_step};
      end
    end
  end

  always @(posedge clk) begin
    if (decide_walk) begin
      walk_top_reg    <= walk_top[SLOT_W:0];
      walk_bottom_reg <= walk_bottom[SLOT_W-1:0];
      walk_weight_reg <= {1'b0, reach_row_reg[4:0]};
    end
  end

  // Frame queue upkeep
  // The second frame can start its last row while the oldest one still
  // waits for late grid rows.
  wire last_start = pop & (row_index == LAST_ROW);
  wire head_last = last_start & (frame_count_reg != 2'd0)
                 & (row_tag == frame_tag_reg[frame_head_reg]);
  wire other_last = last_start & (frame_count_reg == 2'd2)
                  & (row_tag == frame_tag_reg[frame_other]);
  wire push_index = frame_head_reg ^ head_retire ^ (count_after == 2'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_head_reg     <= 1'b0;
      frame_count_reg    <= 2'd0;
      accept_pending_reg <= 1'b0;
      accept_index_reg   <= 1'b0;
      for (entry = 0; entry < 2; entry = entry + 1) begin
        frame_ready_reg[entry]    <= 1'b0;
        frame_fetching_reg[entry] <= 1'b0;
        frame_fetched_reg[entry]  <= 1'b0;
        frame_reaching_reg[entry] <= 1'b0;
        frame_reached_reg[entry]  <= 1'b0;
        frame_last_reg[entry]     <= 1'b0;
      end
    end else begin
      frame_count_reg <= count_after + {1'b0, frame_accept};
      if (head_retire) begin
        frame_head_reg <= frame_other;
      end
      accept_pending_reg <= frame_accept;
      accept_index_reg   <= push_index;

      if (fetch_start) begin
        frame_fetching_reg[fetch_index] <= 1'b1;
      end
      if (fetch_skip || issue_last) begin
        frame_fetched_reg[fetch_index] <= 1'b1;
      end
      if (ring_write && reach_row_reg == {ROW_W{1'b0}}) begin
        frame_reaching_reg[reach_index] <= 1'b1;
      end
      if (ring_write && reach_row_last) begin
        frame_reached_reg[reach_index] <= 1'b1;
      end
      if (head_last) begin
        frame_last_reg[frame_head_reg] <= 1'b1;
      end
      if (other_last) begin
        frame_last_reg[frame_other] <= 1'b1;
      end

      // A cancelled frame leaves its entry as a new one would find it
      if (cancel_match || frame_accept) begin
        frame_ready_reg[cancel_match ? newest : push_index]    <= 1'b0;
        frame_fetching_reg[cancel_match ? newest : push_index] <= 1'b0;
        frame_fetched_reg[cancel_match ? newest : push_index]  <= 1'b0;
        frame_reaching_reg[cancel_match ? newest : push_index] <= 1'b0;
        frame_reached_reg[cancel_match ? newest : push_index]  <= 1'b0;
        frame_last_reg[cancel_match ? newest : push_index]     <= 1'b0;
      end
      if (accept_pending_reg) begin
        frame_ready_reg[accept_index_reg] <= 1'b1;
      end
    end
  end

  // The bank is loaded in the cycle of the acceptance, so its fields are read
  // one cycle later.
  reg accept_tag_reg;
  wire accepted_rect_en = accept_tag_reg ? rect_en_bank1 : rect_en_bank0;
  wire [ADDR_W-7:0] accepted_base = accept_tag_reg ? grid_base_bank1[ADDR_W-1:6] : grid_base_bank0[ADDR_W-1:6];

  always @(posedge clk) begin
    accept_tag_reg <= accept_tag;
  end

  always @(posedge clk) begin
    if (frame_accept) begin
      frame_tag_reg[push_index] <= accept_tag;
    end
    if (accept_pending_reg) begin
      frame_rect_reg[accept_index_reg] <= accepted_rect_en;
      frame_base_reg[accept_index_reg] <= {accepted_base, 6'd0};
    end
    if (fetch_start) begin
      frame_grid_reg[fetch_index] <= fetch_grid_reg;
    end
    if (ring_write && reach_row_reg == {ROW_W{1'b0}}) begin
      frame_ring_reg[reach_index] <= ring_tail_reg;
    end
  end

  // Write floor of the rows ahead
  wire head_first_frame = (head_entry_tag == frame_tag_reg[frame_head_reg]);

  gsn_rect_bound #(
      .IMG_HEIGHT(IMG_HEIGHT),
      .RING_W    (RING_W)
  ) u_bound (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_write  (ring_write),
      .reach_index (reach_index),
      .reach_row   (reach_row_reg),
      .reach_source(reach_source_reg),
      .write_reach (write_reach),
      .write_floor (write_floor),
      .ring_head   (ring_head_reg),
      .ring_tail   (ring_tail_reg),
      .ring_used   (ring_used),
      .roll        (walk_abort | cancel_reached),
      .head_ok     (head_ok),
      .head_frame  (head_first_frame ? frame_head_reg : frame_other),
      .head_reach  (head_entry_reach),
      .head_node   (head_entry_floor),
      .rest_floor  (rest_floor)
  );

  assign head_valid = head_ok;
  assign head_row = head_entry_row;
  assign head_tag = head_entry_tag;
  assign head_reach = head_entry_reach;
  assign head_underrun = head_entry[2*SLOT_W+2];
  assign head_identity = head_entry_identity;
  assign head_floor = head_entry_floor;
  assign head_lead = head_entry_lead;
  assign head_top_slot = head_entry_keep[SLOT_W-1:0];
  assign head_bottom_slot = head_entry[SLOT_W-1:0];

  assign ahead_valid = ahead_loaded_reg & (ring_ahead_reg != ring_tail_reg) & !frame_cancel;
  assign ahead_row = ahead_entry[2*SLOT_W+4+:ROW_W];
  assign ahead_tag = ahead_entry[2*SLOT_W+3];
  assign ahead_reach = ahead_entry_reach;

endmodule
