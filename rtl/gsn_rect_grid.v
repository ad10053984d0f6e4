`include "gsn_defs.vh"

// Grid rows and reach of one eye. Frames queue here from their acceptance, and
// we fetch their grid rows in order into an eight-row buffer, numbered across
// frames, as far ahead as the buffer allows. The reach unit walks the rows of
// each frame from those grid rows and writes one entry per row into a ring,
// which offers the rows to the pacer and answers the sequencer's reach query.
module gsn_rect_grid #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter EYE        = 0,
    parameter SLOT_W     = 3,
    parameter G_W        = 9
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only RECT_EN and the eye's grid base are read.
    input  wire        [                `GSN_CFG_W-1:0] cfg_bank0,
    input  wire        [                `GSN_CFG_W-1:0] cfg_bank1,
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
    input  wire        [$clog2((8*(((IMG_WIDTH+31)/32+1+15)/16))*4)-1:0] node_rd_addr,
    output wire        [           `GSN_AXI_DATA_W-1:0] node_rd_data,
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
    output wire        [                    SLOT_W-1:0] head_top_slot,
    output wire        [                    SLOT_W-1:0] head_bottom_slot,
    output wire                                         ahead_valid,
    input  wire                                         ahead_ready,
    output wire        [                `GSN_ROW_W-1:0] ahead_row,
    output wire                                         ahead_tag,
    output wire signed [                  `GSN_ROW_W:0] ahead_reach
);

  localparam ROW_W = `GSN_ROW_W;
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
  localparam NODE_W = ($clog2(NODES + 1) > 3) ? $clog2(NODES + 1) : 3;
  localparam RING = 64;
  localparam RING_W = 6;
  localparam OUTSTANDING = 16;
  localparam OUT_W = 4;
  localparam [ADDR_W-1:0] PITCH = 64 * BURSTS;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT[ROW_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] LAST_GRID_ROW = GRID_ROWS[ROW_W-1:0] - 1'b1;
  localparam [BURST_W-1:0] LAST_BURST = BURSTS[BURST_W-1:0] - 1'b1;
  localparam [NODE_W-1:0] LAST_NODE = NODES[NODE_W-1:0] - 1'b1;
  localparam [G_W-1:0] SLOT_COUNT = SLOTS;
  localparam BASE_LSB = (EYE == 0) ? 89 : 121;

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
  wire want = fetch_on & room & (out_count_reg < OUTSTANDING - 1) & !frame_cancel;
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
      end else if (cancel_match && req_tag_reg == cancel_tag) begin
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

    // Entries of a cancelled frame keep their place and only lose their data
    for (entry = 0; entry < OUTSTANDING; entry = entry + 1) begin
      if (req_take && out_tail_reg == entry[OUT_W-1:0]) begin
        out_drop_reg[entry] <= req_drop_reg | (cancel_match & (req_tag_reg == cancel_tag));
      end else if (cancel_match && out_tag_reg[entry] == cancel_tag) begin
        out_drop_reg[entry] <= 1'b1;
      end
    end
  end

  assign grid_req_valid = req_valid_reg;
  assign grid_req_addr = req_addr_reg;

  // Grid buffer, one copy for the coordinates and one for the reach unit
  wire [WORD_AW-1:0] reach_rd_addr;
  wire reach_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reach reads only the v halves of the nodes.
  wire [DATA_W-1:0] reach_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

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
  // A row waits for its two grid rows. If the sequencer already wants it and
  // its identity source row is in, it goes ahead as an underrun with the
  // newest grid row of its frame, or with the identity map if there is none.
  reg [ROW_W-1:0] reach_row_reg;
  reg walk_reg;
  reg walk_busy_reg;
  reg walk_phase_reg;
  reg [NODE_W-1:0] walk_node_reg;
  reg [SLOT_W-1:0] walk_top_reg;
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

  wire walk_abort = cancel_match & reach_has & (reach_index == newest);
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slot of a grid row is kept, its low bits.
  wire [G_W-1:0] walk_top = row_base + (grid_there ? band_top : sub_top);
  wire [G_W-1:0] walk_bottom = row_base + (grid_there ? band_top + 1'b1 : sub_bottom);
  /* verilator lint_on UNUSEDSIGNAL */
  wire decide = reach_has & !walk_busy_reg & ring_room & !frame_cancel;
  wire decide_identity = decide & (!frame_rect_reg[reach_index] | (forced & !grid_there
                                                                   & (have == 0)));
  wire decide_walk = decide & frame_rect_reg[reach_index] & (grid_there | (forced & (have != 0)));

  // Node reads, top row then bottom row
  wire walk_last_node = (walk_node_reg == LAST_NODE);
  wire [SLOT_W-1:0] walk_slot = walk_phase_reg ? walk_bottom_reg : walk_top_reg;
  assign reach_rd_en = walk_reg;
  assign reach_rd_addr = walk_slot * WORDS[WORD_AW-1:0]
                       + {{(WORD_AW - NODE_W + 2) {1'b0}}, walk_node_reg[NODE_W-1:2]};

  // Vertical interpolation and ceiling, one node every two cycles
  reg n1_valid_reg;
  reg n1_bottom_reg;
  reg n1_last_reg;
  reg n1_first_reg;
  reg [1:0] n1_lane_reg;
  reg signed [15:0] n2_top_reg;
  reg signed [21:0] n3_top_reg;
  reg signed [21:0] n3_bottom_reg;
  reg n3_valid_reg;
  reg n3_last_reg;
  reg signed [21:0] n4_sum_reg;
  reg n4_valid_reg;
  reg n4_last_reg;
  reg signed [REACH_W-1:0] n5_ceil_reg;
  reg n5_valid_reg;
  reg n5_last_reg;
  reg n5_first_reg;
  reg signed [REACH_W-1:0] walk_max_reg;
  reg n4_first_reg;
  reg n3_first_reg;

  reg signed [15:0] node_v;

  always @(*) begin
    case (n1_lane_reg)
      2'd0: node_v = reach_rd_data[31:16];
      2'd1: node_v = reach_rd_data[63:48];
      2'd2: node_v = reach_rd_data[95:80];
      default: node_v = reach_rd_data[127:112];
    endcase
  end

  wire signed [6:0] weight_top = $signed({1'b0, 6'd32 - walk_weight_reg});
  wire signed [6:0] weight_bottom = $signed({1'b0, walk_weight_reg});
  /* verilator lint_off UNUSEDSIGNAL */
  // The ceiling of a sum in 1/512 pixel drops the nine fraction bits.
  wire signed [21:0] n4_rounded = n4_sum_reg + 22'sd511;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [REACH_W-1:0] n4_ceil = n4_rounded[21:9];
  wire signed [REACH_W-1:0] walk_result = (n5_first_reg || n5_ceil_reg > walk_max_reg) ?
      n5_ceil_reg : walk_max_reg;
  wire walk_done = n5_valid_reg & n5_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n1_valid_reg <= 1'b0;
      n3_valid_reg <= 1'b0;
      n4_valid_reg <= 1'b0;
      n5_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= walk_reg & !walk_abort;
      n3_valid_reg <= n1_valid_reg & n1_bottom_reg & !walk_abort;
      n4_valid_reg <= n3_valid_reg & !walk_abort;
      n5_valid_reg <= n4_valid_reg & !walk_abort;
    end
  end

  always @(posedge clk) begin
    n1_bottom_reg <= walk_phase_reg;
    n1_last_reg <= walk_last_node;
    n1_first_reg <= (walk_node_reg == {NODE_W{1'b0}});
    n1_lane_reg <= walk_node_reg[1:0];
    if (n1_valid_reg && !n1_bottom_reg) begin
      n2_top_reg <= node_v;
    end
    n3_top_reg <= n2_top_reg * weight_top;
    n3_bottom_reg <= node_v * weight_bottom;
    n3_last_reg <= n1_last_reg;
    n3_first_reg <= n1_first_reg;
    n4_sum_reg <= n3_top_reg + n3_bottom_reg;
    n4_last_reg <= n3_last_reg;
    n4_first_reg <= n3_first_reg;
    n5_ceil_reg <= n4_ceil;
    n5_last_reg <= n4_last_reg;
    n5_first_reg <= n4_first_reg;
    if (n5_valid_reg) begin
      walk_max_reg <= walk_result;
    end
  end

  // Ring entries
  reg [ROW_W-1:0] ring_row_reg[0:RING-1];
  reg ring_tag_reg[0:RING-1];
  reg signed [REACH_W-1:0] ring_reach_reg[0:RING-1];
  reg ring_underrun_reg[0:RING-1];
  reg ring_identity_reg[0:RING-1];
  reg [SLOT_W-1:0] ring_top_reg[0:RING-1];
  reg [SLOT_W-1:0] ring_bottom_reg[0:RING-1];

  wire ring_write = (decide_identity | walk_done) & !walk_abort;
  wire [RING_W-1:0] tail_index = ring_tail_reg[RING_W-1:0];
  wire [RING_W-1:0] head_index = ring_head_reg[RING_W-1:0];
  wire [RING_W-1:0] ahead_index = ring_ahead_reg[RING_W-1:0];

  always @(posedge clk) begin
    if (ring_write) begin
      ring_row_reg[tail_index] <= reach_row_reg;
      ring_tag_reg[tail_index] <= frame_tag_reg[reach_index];
      ring_identity_reg[tail_index] <= decide_identity;
      ring_top_reg[tail_index] <= walk_top_reg;
      ring_bottom_reg[tail_index] <= walk_bottom_reg;
      if (decide_identity) begin
        ring_reach_reg[tail_index] <= $signed({1'b0, reach_row_reg});
        ring_underrun_reg[tail_index] <= frame_rect_reg[reach_index];
      end else begin
        ring_reach_reg[tail_index] <= walk_result;
        ring_underrun_reg[tail_index] <= walk_underrun_reg;
      end
    end
  end

  wire reach_row_last = (reach_row_reg == LAST_ROW);
  wire cancel_reached = cancel_match & frame_reaching_reg[newest];
  wire head_ok = (ring_head_reg != ring_tail_reg);
  wire pop = row_go & head_ok & (ring_row_reg[head_index] == row_index)
           & (ring_tag_reg[head_index] == row_tag);
  wire ahead_take = ahead_valid & ahead_ready;
  wire [RING_W:0] ahead_next = ring_ahead_reg + {{RING_W{1'b0}}, ahead_take};
  wire [RING_W:0] ahead_lead = ahead_next - ring_head_reg;
  wire [RING_W:0] cancel_lead = frame_ring_reg[newest] - ring_head_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reach_row_reg     <= {ROW_W{1'b0}};
      walk_reg          <= 1'b0;
      walk_busy_reg     <= 1'b0;
      walk_phase_reg    <= 1'b0;
      walk_node_reg     <= {NODE_W{1'b0}};
      walk_underrun_reg <= 1'b0;
      ring_head_reg     <= {(RING_W + 1) {1'b0}};
      ring_ahead_reg    <= {(RING_W + 1) {1'b0}};
      ring_tail_reg     <= {(RING_W + 1) {1'b0}};
      free_grid_reg     <= {G_W{1'b0}};
    end else begin
      if (walk_abort) begin
        reach_row_reg <= {ROW_W{1'b0}};
        walk_reg      <= 1'b0;
        walk_busy_reg <= 1'b0;
      end else begin
        if (decide_walk) begin
          walk_busy_reg     <= 1'b1;
        end else if (walk_done) begin
          walk_busy_reg <= 1'b0;
        end
        if (decide_walk) begin
          walk_reg          <= 1'b1;
          walk_phase_reg    <= 1'b0;
          walk_node_reg     <= {NODE_W{1'b0}};
          walk_underrun_reg <= !grid_there;
        end else if (walk_reg) begin
          walk_phase_reg <= !walk_phase_reg;
          if (walk_phase_reg) begin
            walk_node_reg <= walk_node_reg + 1'b1;
            if (walk_last_node) begin
              walk_reg <= 1'b0;
            end
          end
        end
        if (ring_write) begin
          reach_row_reg <= reach_row_last ? {ROW_W{1'b0}} : reach_row_reg + 1'b1;
        end
      end

      if (cancel_reached) begin
        ring_tail_reg <= frame_ring_reg[newest];
      end else if (ring_write) begin
        ring_tail_reg <= ring_tail_reg + 1'b1;
      end

      if (pop) begin
        ring_head_reg <= ring_head_reg + 1'b1;
      end

      // Rows the pacer has not taken by their start are passed over, and a
      // cancel takes back what it offered of the newest frame.
      if (cancel_reached && ahead_lead > cancel_lead) begin
        ring_ahead_reg <= frame_ring_reg[newest];
      end else if (pop && ahead_lead == {(RING_W + 1) {1'b0}}) begin
        ring_ahead_reg <= ring_head_reg + 1'b1;
      end else begin
        ring_ahead_reg <= ahead_next;
      end

      if (pop && !ring_identity_reg[head_index]) begin
        free_grid_reg <= free_grid_reg + {{(G_W - SLOT_W) {1'b0}},
                                          ring_top_reg[head_index] - free_grid_reg[SLOT_W-1:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (decide_walk) begin
      walk_top_reg    <= walk_top[SLOT_W-1:0];
      walk_bottom_reg <= walk_bottom[SLOT_W-1:0];
      walk_weight_reg <= {1'b0, reach_row_reg[4:0]};
    end
  end

  // Frame queue upkeep
  wire last_start = pop & (row_index == LAST_ROW) & (frame_count_reg != 2'd0)
                  & (row_tag == frame_tag_reg[frame_head_reg]);
  wire head_retire = frame_last_reg[frame_head_reg] & frame_fetched_reg[frame_head_reg]
                   & frame_reached_reg[frame_head_reg] & (frame_count_reg != 2'd0);
  wire [1:0] count_after = frame_count_reg - {1'b0, head_retire} - {1'b0, cancel_match};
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
      if (last_start) begin
        frame_last_reg[frame_head_reg] <= 1'b1;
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
  wire [`GSN_CFG_W-1:0] accepted_cfg = accept_tag_reg ? cfg_bank1 : cfg_bank0;

  always @(posedge clk) begin
    accept_tag_reg <= accept_tag;
  end

  always @(posedge clk) begin
    if (frame_accept) begin
      frame_tag_reg[push_index] <= accept_tag;
    end
    if (accept_pending_reg) begin
      frame_rect_reg[accept_index_reg] <= accepted_cfg[`GSN_CFG_RECT_EN];
      frame_base_reg[accept_index_reg] <= {accepted_cfg[BASE_LSB+6+:ADDR_W-6], 6'd0};
    end
    if (fetch_start) begin
      frame_grid_reg[fetch_index] <= fetch_grid_reg;
    end
    if (ring_write && reach_row_reg == {ROW_W{1'b0}}) begin
      frame_ring_reg[reach_index] <= ring_tail_reg;
    end
  end


  assign head_valid = head_ok;
  assign head_row = ring_row_reg[head_index];
  assign head_tag = ring_tag_reg[head_index];
  assign head_reach = ring_reach_reg[head_index];
  assign head_underrun = ring_underrun_reg[head_index];
  assign head_identity = ring_identity_reg[head_index];
  assign head_top_slot = ring_top_reg[head_index];
  assign head_bottom_slot = ring_bottom_reg[head_index];

  assign ahead_valid = (ring_ahead_reg != ring_tail_reg) & !frame_cancel;
  assign ahead_row = ring_row_reg[ahead_index];
  assign ahead_tag = ring_tag_reg[ahead_index];
  assign ahead_reach = ring_reach_reg[ahead_index];

endmodule
