// Previous-map read client of the cost unit
`include "gsn_defs.vh"

// We fetch the previous map of every accepted frame with TEMPORAL_EN in the
// order the slots use it (burst j of row A, then burst j of row B) into one
// 16-burst ring per row stream. Bursts are numbered per stream, and every ring
// slot keeps the number of the burst it was reserved for, so a slot only
// answers for its own burst and a late beat for a slot that has moved on is
// dropped. A burst the slots have already passed is skipped, not fetched, and
// a cancelled frame gives its bursts back and drops whatever is still in
// flight for it.
module gsn_cost_prefetch #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input wire                  clk,
    input wire                  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only TEMPORAL_EN and PREV_MAP_BASE are read here
    input wire [`GSN_CFG_W-1:0] cfg_bank0,
    input wire [`GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire frame_accept,
    input wire accept_tag,
    input wire frame_cancel,
    input wire cancel_tag,

    output wire                       prev_req_valid,
    input  wire                       prev_req_ready,
    output wire [`GSN_AXI_ADDR_W-1:0] prev_req_addr,
    input  wire                       prev_beat_valid,
    input  wire [`GSN_AXI_DATA_W-1:0] prev_beat_data,
    input  wire [ `GSN_RD_BEAT_W-1:0] prev_beat_index,

    input  wire                       take,
    input  wire                       take_slot_b,
    input  wire                       take_tag,
    input  wire [                3:0] take_col,
    input  wire                       take_last,
    output wire                       take_hit,
    output wire                       take_miss,
    output wire [`GSN_AXI_DATA_W-1:0] take_beat
);

  localparam ADDR_W = `GSN_AXI_ADDR_W;
  localparam DATA_W = `GSN_AXI_DATA_W;
  localparam BEAT_W = `GSN_RD_BEAT_W;
  localparam ROW_W = `GSN_ROW_W;
  localparam LINE_W = ADDR_W - 6;
  localparam ROW_BURSTS = (IMG_WIDTH + 15) / 16;
  localparam BURST_W = $clog2(ROW_BURSTS + 1);
  localparam PAIRS = (IMG_HEIGHT + 1) / 2;
  localparam B_PAIRS = IMG_HEIGHT / 2;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam SEQ_W = 16;
  localparam ID_W = SEQ_W - SLOT_W;
  localparam QUEUE = `GSN_AXI_MAX_READS;
  localparam QUEUE_W = $clog2(QUEUE);
  localparam RAM_DEPTH = 2 * SLOTS * `GSN_AXI_BURST_BEATS;

  localparam [LINE_W-1:0] PITCH = ROW_BURSTS[LINE_W-1:0];
  localparam [LINE_W-1:0] NEXT_ROW = ROW_BURSTS[LINE_W-1:0] + 1'b1;
  localparam [LINE_W-1:0] NEXT_BURST = 1;
  localparam [BURST_W-1:0] LAST_BURST = ROW_BURSTS[BURST_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] LAST_PAIR = PAIRS[ROW_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] B_PAIR_LIMIT = B_PAIRS[ROW_W-1:0];
  localparam [SEQ_W-1:0] ROOM = SLOTS;
  localparam [QUEUE_W:0] QUEUE_LIMIT = QUEUE;

  // Frames to fetch
  // A frame waits one cycle after its acceptance, until its bank is loaded.
  reg        accept_reg;
  reg        accept_tag_reg;
  reg        pend_reg;
  reg        pend_tag_reg;
  reg        active_reg;
  reg        active_tag_reg;
  reg        newest_reg;
  reg        newest_tag_reg;
  reg [SEQ_W-1:0] newest_start_a_reg;
  reg [SEQ_W-1:0] newest_start_b_reg;

  wire       cancel_accept = frame_cancel && accept_reg && (accept_tag_reg == cancel_tag);
  wire       cancel_pend = frame_cancel && !accept_reg && pend_reg && (pend_tag_reg == cancel_tag);
  wire       cancel_started = frame_cancel && !accept_reg && !pend_reg && newest_reg
      && (newest_tag_reg == cancel_tag);
  wire       cancel_active = cancel_started && active_reg && (active_tag_reg == cancel_tag);

  wire       pend_temporal = pend_tag_reg ? cfg_bank1[`GSN_CFG_TEMPORAL_EN]
      : cfg_bank0[`GSN_CFG_TEMPORAL_EN];
  wire [ADDR_W-1:0] pend_base = pend_tag_reg ? cfg_bank1[`GSN_CFG_PREV_MAP_BASE]
      : cfg_bank0[`GSN_CFG_PREV_MAP_BASE];
  wire       start = pend_reg && !active_reg && !cancel_pend;

  // Cursor
  reg [ ROW_W-1:0] pair_reg;
  reg [BURST_W-1:0] burst_reg;
  reg              phase_b_reg;
  reg [LINE_W-1:0] line_a_reg;
  reg [LINE_W-1:0] line_b_reg;

  reg [ SEQ_W-1:0] next_a_reg;
  reg [ SEQ_W-1:0] next_b_reg;
  reg [ SEQ_W-1:0] used_a_reg;
  reg [ SEQ_W-1:0] used_b_reg;

  wire             has_b = (pair_reg < B_PAIR_LIMIT);
  wire             row_end = (burst_reg == LAST_BURST);
  wire             step_b = phase_b_reg;
  wire [SEQ_W-1:0] step_seq = step_b ? next_b_reg : next_a_reg;

  // Each stream's next burst is judged one cycle ahead and acted on only if
  // that stream has not stepped since. This keeps the subtract off the step.
  // The cursor takes the streams in turn, so it can still step every cycle
  // and keep its request up while the ring has room. Slots that move on
  // meanwhile only make room, and a burst they have just passed is fetched
  // and not used.
  wire [SEQ_W-1:0] lead_a = next_a_reg - used_a_reg;
  wire [SEQ_W-1:0] lead_b = next_b_reg - used_b_reg;
  wire             room_a = !lead_a[SEQ_W-1] && (lead_a < ROOM);
  wire             room_b = !lead_b[SEQ_W-1] && (lead_b < ROOM);

  reg              judged_a_reg;
  reg              judged_b_reg;
  reg              passed_a_reg;
  reg              passed_b_reg;
  reg              room_a_reg;
  reg              room_b_reg;

  wire             judged = step_b ? judged_b_reg : judged_a_reg;
  wire             passed = step_b ? passed_b_reg : passed_a_reg;
  wire             room = step_b ? room_b_reg : room_a_reg;

  // Request register and queue places
  reg              req_valid_reg;
  reg [LINE_W-1:0] req_line_reg;
  reg              req_stream_reg;
  reg [ SEQ_W-1:0] req_seq_reg;
  reg              req_tag_reg;
  reg              req_drop_reg;
  reg [QUEUE_W:0]  queue_count_reg;

  wire             req_done = req_valid_reg && prev_req_ready;
  wire             req_free = !req_valid_reg || prev_req_ready;
  wire             queue_room = (queue_count_reg + {{QUEUE_W{1'b0}}, req_valid_reg}) < QUEUE_LIMIT;

  wire             step_enable = active_reg && judged;
  wire             skip = step_enable && passed;
  wire             reserve = step_enable && !passed && room && req_free && queue_room;
  wire             step = skip || reserve;
  wire             frame_end = (pair_reg == LAST_PAIR) && row_end && (step_b || !has_b);

  // Ring slots
  reg [ ID_W-1:0] slot_id_a   [0:SLOTS-1];
  reg [ ID_W-1:0] slot_id_b   [0:SLOTS-1];
  reg [SLOTS-1:0] slot_tag_a;
  reg [SLOTS-1:0] slot_tag_b;
  reg [      3:0] arrived_a   [0:SLOTS-1];
  reg [      3:0] arrived_b   [0:SLOTS-1];
  integer         slot;

  // Frames and cursor
  always @(posedge clk) begin
    if (!rst_n) begin
      judged_a_reg <= 1'b0;
      judged_b_reg <= 1'b0;
      passed_a_reg <= 1'b0;
      passed_b_reg <= 1'b0;
      room_a_reg   <= 1'b0;
      room_b_reg   <= 1'b0;
    end else begin
      judged_a_reg <= !((step && !step_b) || start || cancel_started);
      judged_b_reg <= !((step && step_b) || start || cancel_started);
      passed_a_reg <= lead_a[SEQ_W-1];
      passed_b_reg <= lead_b[SEQ_W-1];
      room_a_reg   <= room_a;
      room_b_reg   <= room_b;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_reg         <= 1'b0;
      accept_tag_reg     <= 1'b0;
      pend_reg           <= 1'b0;
      pend_tag_reg       <= 1'b0;
      active_reg         <= 1'b0;
      active_tag_reg     <= 1'b0;
      newest_reg         <= 1'b0;
      newest_tag_reg     <= 1'b0;
      newest_start_a_reg <= {SEQ_W{1'b0}};
      newest_start_b_reg <= {SEQ_W{1'b0}};
      pair_reg           <= {ROW_W{1'b0}};
      burst_reg          <= {BURST_W{1'b0}};
      phase_b_reg        <= 1'b0;
      line_a_reg         <= {LINE_W{1'b0}};
      line_b_reg         <= {LINE_W{1'b0}};
      next_a_reg         <= {SEQ_W{1'b0}};
      next_b_reg         <= {SEQ_W{1'b0}};
    end else begin
      accept_reg     <= frame_accept;
      accept_tag_reg <= accept_tag;

      if (accept_reg && !cancel_accept) begin
        pend_reg     <= 1'b1;
        pend_tag_reg <= accept_tag_reg;
      end else if (start || cancel_pend) begin
        pend_reg <= 1'b0;
      end

      if (start) begin
        active_reg         <= pend_temporal;
        active_tag_reg     <= pend_tag_reg;
        newest_reg         <= 1'b1;
        newest_tag_reg     <= pend_tag_reg;
        newest_start_a_reg <= next_a_reg;
        newest_start_b_reg <= next_b_reg;
        pair_reg           <= {ROW_W{1'b0}};
        burst_reg          <= {BURST_W{1'b0}};
        phase_b_reg        <= 1'b0;
        line_a_reg         <= pend_base[ADDR_W-1:6];
        line_b_reg         <= pend_base[ADDR_W-1:6] + PITCH;
      end else if (cancel_started) begin
        // The slots never reach a cancelled frame, so its bursts are handed
        // back to the next frame.
        active_reg <= 1'b0;
        newest_reg <= 1'b0;
        next_a_reg <= newest_start_a_reg;
        next_b_reg <= newest_start_b_reg;
      end else if (step) begin
        if (step_b) next_b_reg <= next_b_reg + 1'b1;
        else next_a_reg <= next_a_reg + 1'b1;

        if (frame_end) active_reg <= 1'b0;

        if (!step_b && has_b) begin
          phase_b_reg <= 1'b1;
        end else begin
          phase_b_reg <= 1'b0;
          burst_reg   <= row_end ? {BURST_W{1'b0}} : burst_reg + 1'b1;
          if (row_end) pair_reg <= pair_reg + 1'b1;
        end

        if (step_b) line_b_reg <= line_b_reg + (row_end ? NEXT_ROW : NEXT_BURST);
        else line_a_reg <= line_a_reg + (row_end ? NEXT_ROW : NEXT_BURST);
      end
    end
  end

  // Request
  // A burst reserved in the cycle of its frame's cancel still goes out, so the
  // cancel stays off the cursor step, and its data is dropped.
  wire queue_push = req_done;
  wire queue_push_drop = req_drop_reg || (frame_cancel && (req_tag_reg == cancel_tag));

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg  <= 1'b0;
      req_line_reg   <= {LINE_W{1'b0}};
      req_stream_reg <= 1'b0;
      req_seq_reg    <= {SEQ_W{1'b0}};
      req_tag_reg    <= 1'b0;
      req_drop_reg   <= 1'b0;
    end else begin
      if (reserve) begin
        req_valid_reg  <= 1'b1;
        req_line_reg   <= step_b ? line_b_reg : line_a_reg;
        req_stream_reg <= step_b;
        req_seq_reg    <= step_seq;
        req_tag_reg    <= active_tag_reg;
        req_drop_reg   <= cancel_active;
      end else begin
        if (req_done) req_valid_reg <= 1'b0;
        if (frame_cancel && req_tag_reg == cancel_tag) req_drop_reg <= 1'b1;
      end
    end
  end

  assign prev_req_valid = req_valid_reg;
  assign prev_req_addr  = {req_line_reg, 6'd0};

  // Outstanding bursts
  reg [QUEUE-1:0] queue_stream;
  reg [QUEUE-1:0] queue_tag;
  reg [QUEUE-1:0] queue_drop;
  reg [SEQ_W-1:0] queue_seq    [0:QUEUE-1];
  reg [QUEUE_W-1:0] queue_head_reg;
  reg [QUEUE_W-1:0] queue_tail_reg;
  integer entry;

  // Beats are registered once and then land in the ring.
  reg              beat_valid_reg;
  reg [BEAT_W-1:0] beat_index_reg;
  reg [DATA_W-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_index_reg <= {BEAT_W{1'b0}};
    end else begin
      beat_valid_reg <= prev_beat_valid;
      beat_index_reg <= prev_beat_index;
    end
  end

  always @(posedge clk) begin
    if (prev_beat_valid) beat_data_reg <= prev_beat_data;
  end

  wire              land_stream = queue_stream[queue_head_reg];
  wire [ SEQ_W-1:0] land_seq = queue_seq[queue_head_reg];
  wire [SLOT_W-1:0] land_slot = land_seq[SLOT_W-1:0];
  wire [  ID_W-1:0] land_id = land_stream ? slot_id_b[land_slot] : slot_id_a[land_slot];
  wire              land_pop = beat_valid_reg && (beat_index_reg == 2'd3);
  // A burst that the slots passed and the cursor then skipped past can leave
  // its ring slot free for a new reservation while its beats are still on the
  // way, so a beat lands only if the slot still carries its burst number.
  wire              land = beat_valid_reg && !queue_drop[queue_head_reg]
      && (land_id == land_seq[SEQ_W-1:SLOT_W])
      && !(reserve && (step_b == land_stream) && (step_seq[SLOT_W-1:0] == land_slot));

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= {QUEUE_W{1'b0}};
      queue_tail_reg  <= {QUEUE_W{1'b0}};
      queue_count_reg <= {(QUEUE_W + 1) {1'b0}};
      queue_drop      <= {QUEUE{1'b0}};
    end else begin
      if (queue_push) queue_tail_reg <= queue_tail_reg + 1'b1;
      if (land_pop) queue_head_reg <= queue_head_reg + 1'b1;
      queue_count_reg <= queue_count_reg + {{QUEUE_W{1'b0}}, queue_push}
          - {{QUEUE_W{1'b0}}, land_pop};

      for (entry = 0; entry < QUEUE; entry = entry + 1) begin
        if (frame_cancel && queue_tag[entry] == cancel_tag) queue_drop[entry] <= 1'b1;
      end
      if (queue_push) queue_drop[queue_tail_reg] <= queue_push_drop;
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_stream[queue_tail_reg] <= req_stream_reg;
      queue_tag[queue_tail_reg]    <= req_tag_reg;
      queue_seq[queue_tail_reg]    <= req_seq_reg;
    end
  end

  // Slot states
  // A reservation clears a slot after any landing of the same cycle, and a
  // cancel clears the slots of its tag after both.
  wire [SLOT_W-1:0] step_slot = step_seq[SLOT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_id_a[slot] <= {ID_W{1'b0}};
        slot_id_b[slot] <= {ID_W{1'b0}};
        arrived_a[slot] <= 4'd0;
        arrived_b[slot] <= 4'd0;
      end
      slot_tag_a <= {SLOTS{1'b0}};
      slot_tag_b <= {SLOTS{1'b0}};
    end else begin
      if (land && !land_stream) arrived_a[land_slot][beat_index_reg] <= 1'b1;
      if (land && land_stream) arrived_b[land_slot][beat_index_reg] <= 1'b1;

      if (reserve && !step_b) begin
        slot_id_a[step_slot]  <= step_seq[SEQ_W-1:SLOT_W];
        slot_tag_a[step_slot] <= active_tag_reg;
        arrived_a[step_slot]  <= 4'd0;
      end
      if (reserve && step_b) begin
        slot_id_b[step_slot]  <= step_seq[SEQ_W-1:SLOT_W];
        slot_tag_b[step_slot] <= active_tag_reg;
        arrived_b[step_slot]  <= 4'd0;
      end

      if (frame_cancel) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (slot_tag_a[slot] == cancel_tag) arrived_a[slot] <= 4'd0;
          if (slot_tag_b[slot] == cancel_tag) arrived_b[slot] <= 4'd0;
        end
      end
    end
  end

  // Slots taking words
  // Every pixel of a frame with TEMPORAL_EN takes one word, found or not, and
  // the last word of a burst or row moves the stream to its next burst.
  wire take_temporal = take_tag ? cfg_bank1[`GSN_CFG_TEMPORAL_EN] : cfg_bank0[`GSN_CFG_TEMPORAL_EN];
  wire take_word = take && take_temporal;
  wire [SEQ_W-1:0] take_seq = take_slot_b ? used_b_reg : used_a_reg;
  wire [SLOT_W-1:0] take_slot = take_seq[SLOT_W-1:0];
  wire [1:0] take_beat_index = take_col[3:2];
  wire [ID_W-1:0] take_id = take_slot_b ? slot_id_b[take_slot] : slot_id_a[take_slot];
  wire [3:0] take_arrived = take_slot_b ? arrived_b[take_slot] : arrived_a[take_slot];
  wire take_found = (take_id == take_seq[SEQ_W-1:SLOT_W]) && take_arrived[take_beat_index];
  wire take_burst_end = (take_col == 4'd15) || take_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_a_reg <= {SEQ_W{1'b0}};
      used_b_reg <= {SEQ_W{1'b0}};
    end else if (take_word && take_burst_end) begin
      if (take_slot_b) used_b_reg <= used_b_reg + 1'b1;
      else used_a_reg <= used_a_reg + 1'b1;
    end
  end

  assign take_hit  = take_word && take_found;
  assign take_miss = take_word && !take_found;

  // Landing buffer
  gsn_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_ring (
      .clk    (clk),
      .wr_en  (land),
      .wr_addr({land_stream, land_slot, beat_index_reg}),
      .wr_data(beat_data_reg),
      .rd_en  (take_hit),
      .rd_addr({take_slot_b, take_slot, take_beat_index}),
      .rd_data(take_beat)
  );

endmodule
