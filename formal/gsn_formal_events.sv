// Proof harness for the source row events of gsn_top_events
`include "gsn_defs.vh"

// We drive the events unit with the row pulses of both framers, each with
// the port cycle that its framer stamped on the row, and with the frame
// acceptance that clears a tag. For a watched tag and source row the event
// is the later of the two eyes' stamps, and so is every ring read of that
// row once the row is complete, which is the base the target engine takes,
// on both read ports of the ring.
module gsn_formal_events #(
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input                   left_done,
    input [`GSN_TIME_W-1:0] left_stamp,
    input                   right_done,
    input [`GSN_TIME_W-1:0] right_stamp,
    input                   accept,

    input                  ring_rd_en,
    input                  ring_rd_tag,
    input [`GSN_ROW_W-1:0] ring_rd_row,
    input                  pair_rd_en,
    input                  pair_rd_tag,
    input [`GSN_ROW_W-1:0] pair_rd_row,

    input                  watch_tag,
    input [`GSN_ROW_W-1:0] watch_row
);

  localparam ROW_W = `GSN_ROW_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [ROW_W-1:0] ROWS = IMG_HEIGHT;

  function [TIME_W-1:0] later;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    begin
      later = `GSN_WRAP_BEFORE(first, second, TIME_W) ? second : first;
    end
  endfunction

  // Start in reset, hold the watched row
  reg started_reg = 1'b0;
  reg watch_tag_reg;
  reg [ROW_W-1:0] watch_row_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watch_tag_reg <= watch_tag;
    watch_row_reg <= watch_row;
  end

  wire running = started_reg && rst_n;

  // Frames of both eyes
  // Frames are accepted in order with tags 0, 1, 0, ... and each eye
  // delivers the H rows of every accepted frame in order. A frame is
  // accepted only once both eyes have delivered the frame two before it,
  // the last frame of its tag, at least three cycles earlier, which the two
  // frames in flight of gsn_top_accept give with a wide margin.
  reg [1:0] accepted_reg;
  reg [1:0] left_frame_reg;
  reg [ROW_W-1:0] left_row_reg;
  reg [1:0] left_quiet_reg;
  reg [1:0] right_frame_reg;
  reg [ROW_W-1:0] right_row_reg;
  reg [1:0] right_quiet_reg;

  wire accept_tag = accepted_reg[0];
  wire left_tag = left_frame_reg[0];
  wire right_tag = right_frame_reg[0];
  wire [1:0] left_ahead = accepted_reg - left_frame_reg;
  wire [1:0] right_ahead = accepted_reg - right_frame_reg;
  wire left_end = left_done && left_row_reg == LAST_ROW;
  wire right_end = right_done && right_row_reg == LAST_ROW;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg <= 2'd0;
      left_frame_reg <= 2'd0;
      left_row_reg <= {ROW_W{1'b0}};
      left_quiet_reg <= 2'd3;
      right_frame_reg <= 2'd0;
      right_row_reg <= {ROW_W{1'b0}};
      right_quiet_reg <= 2'd3;
    end else begin
      if (accept) accepted_reg <= accepted_reg + 2'd1;
      if (left_done) left_row_reg <= left_end ? {ROW_W{1'b0}} : left_row_reg + 1'b1;
      if (left_end) left_frame_reg <= left_frame_reg + 2'd1;
      if (left_end) left_quiet_reg <= 2'd0;
      else if (left_quiet_reg != 2'd3) left_quiet_reg <= left_quiet_reg + 2'd1;
      if (right_done) right_row_reg <= right_end ? {ROW_W{1'b0}} : right_row_reg + 1'b1;
      if (right_end) right_frame_reg <= right_frame_reg + 2'd1;
      if (right_end) right_quiet_reg <= 2'd0;
      else if (right_quiet_reg != 2'd3) right_quiet_reg <= right_quiet_reg + 2'd1;
    end
  end

  // Rows delivered per tag since its last acceptance
  reg [ROW_W-1:0] left_count_reg[0:1];
  reg [ROW_W-1:0] right_count_reg[0:1];

  genvar tag;
  generate
    for (tag = 0; tag < 2; tag = tag + 1) begin : g_count
      always @(posedge clk) begin
        if (!rst_n || (accept && accept_tag == tag)) begin
          left_count_reg[tag]  <= {ROW_W{1'b0}};
          right_count_reg[tag] <= {ROW_W{1'b0}};
        end else begin
          if (left_done && left_tag == tag) left_count_reg[tag] <= left_count_reg[tag] + 1'b1;
          if (right_done && right_tag == tag) right_count_reg[tag] <= right_count_reg[tag] + 1'b1;
        end
      end
    end
  endgenerate

  // Stamps of the watched row
  reg left_seen_reg;
  reg [TIME_W-1:0] left_watch_reg;
  reg right_seen_reg;
  reg [TIME_W-1:0] right_watch_reg;

  wire left_watched = left_done && left_tag == watch_tag_reg && left_row_reg == watch_row_reg;
  wire right_watched = right_done && right_tag == watch_tag_reg && right_row_reg == watch_row_reg;
  wire clear_watched = accept && accept_tag == watch_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || clear_watched) left_seen_reg <= 1'b0;
    else if (left_watched) left_seen_reg <= 1'b1;
    if (left_watched) left_watch_reg <= left_stamp;
    if (!rst_n || clear_watched) right_seen_reg <= 1'b0;
    else if (right_watched) right_seen_reg <= 1'b1;
    if (right_watched) right_watch_reg <= right_stamp;
  end

  wire [TIME_W-1:0] watch_event = later(left_watch_reg, right_watch_reg);

  // Environment
  // The two stamps of the watched row lie within 2^30 cycles of each other,
  // so the wrap-around compare orders them.
  wire [TIME_W-1:0] right_apart = right_stamp - left_watch_reg;
  wire [TIME_W-1:0] left_apart = left_stamp - right_watch_reg;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (left_done) assume (left_ahead == 2'd1 || left_ahead == 2'd2);
    if (right_done) assume (right_ahead == 2'd1 || right_ahead == 2'd2);
    if (accept) assume (left_ahead <= 2'd1 && right_ahead <= 2'd1);
    if (accept) assume (left_quiet_reg == 2'd3 && right_quiet_reg == 2'd3);
    if (right_watched && left_seen_reg)
      assume (right_apart[TIME_W-1:TIME_W-2] == 2'b00 || right_apart[TIME_W-1:TIME_W-2] == 2'b11);
    if (left_watched && right_seen_reg)
      assume (left_apart[TIME_W-1:TIME_W-2] == 2'b00 || left_apart[TIME_W-1:TIME_W-2] == 2'b11);
    if (started_reg) assume (watch_tag == watch_tag_reg && watch_row == watch_row_reg);
    assume (watch_row <= LAST_ROW);
    assume (ring_rd_row <= LAST_ROW);
    assume (pair_rd_row <= LAST_ROW);
  end

  wire [TIME_W-1:0] cycle;
  wire [ROW_W-1:0] rows_done0;
  wire [ROW_W-1:0] rows_done1;
  wire [TIME_W-1:0] ring_rd_data;
  wire [TIME_W-1:0] pair_rd_data;

  gsn_top_events #(
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_events (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cycle               (cycle),
      .row_done_left       (left_done),
      .row_done_left_tag   (left_tag),
      .row_done_left_stamp (left_stamp),
      .row_done_right      (right_done),
      .row_done_right_tag  (right_tag),
      .row_done_right_stamp(right_stamp),
      .clear               (accept),
      .clear_tag           (accept_tag),
      .rows_done0          (rows_done0),
      .rows_done1          (rows_done1),
      .last_event0         (),
      .last_event1         (),
      .period0             (),
      .period1             (),
      .newest_event0       (),
      .newest_event1       (),
      .ring_rd_en          (ring_rd_en),
      .ring_rd_tag         (ring_rd_tag),
      .ring_rd_row         (ring_rd_row),
      .ring_rd_data        (ring_rd_data),
      .pair_rd_en          (pair_rd_en),
      .pair_rd_tag         (pair_rd_tag),
      .pair_rd_row         (pair_rd_row),
      .pair_rd_data        (pair_rd_data)
  );

  // Properties
  // The event of the watched row, committed when both eyes have counted it,
  // and every ring read of it while its frame is the newest of its tag.
  wire [ROW_W-1:0] watch_done = watch_tag_reg ? rows_done1 : rows_done0;
  wire watch_event_now = u_events.event_now[watch_tag_reg] && watch_done == watch_row_reg;
  wire [TIME_W-1:0] watch_stamp = u_events.event_stamp_reg[watch_tag_reg];
  reg read_watched_reg;
  reg pair_watched_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_watched_reg <= 1'b0;
      pair_watched_reg <= 1'b0;
    end else begin
      read_watched_reg <= ring_rd_en && ring_rd_tag == watch_tag_reg && ring_rd_row == watch_row_reg &&
          watch_done > watch_row_reg;
      pair_watched_reg <= pair_rd_en && pair_rd_tag == watch_tag_reg && pair_rd_row == watch_row_reg &&
          watch_done > watch_row_reg;
    end
  end

  always @(*) begin
    if (running) begin
      if (watch_event_now) assert (left_seen_reg && right_seen_reg && watch_stamp == watch_event);
      if (read_watched_reg) assert (ring_rd_data == watch_event);
      if (pair_watched_reg) assert (pair_rd_data == watch_event);
    end
  end

  // Reachability
  always @(*) begin
    if (running) begin
      cover (watch_event_now && watch_row_reg != {ROW_W{1'b0}} && left_watch_reg != right_watch_reg);
      cover (read_watched_reg && watch_row_reg != {ROW_W{1'b0}} && accepted_reg == 2'd3);
      cover (pair_watched_reg && watch_row_reg != {ROW_W{1'b0}} && accepted_reg == 2'd3);
    end
  end

  // Invariants for the induction
  // The unit's counts trail the harness counts by the registered pulse, the
  // completed count trails the lower of the two by at most one row, and the
  // watched row's stamps sit where the unit will look for them: in the
  // registered pulse, in the first-stamp ring or its bypass, in the read
  // word of the first-stamp ring, in the event register and in the ring.
  wire [ROW_W-1:0] unit_left[0:1];
  wire [ROW_W-1:0] unit_right[0:1];
  wire [ROW_W-1:0] unit_both[0:1];

  generate
    for (tag = 0; tag < 2; tag = tag + 1) begin : g_tag
      assign unit_left[tag] = u_events.left_rows_reg[tag];
      assign unit_right[tag] = u_events.right_rows_reg[tag];
      assign unit_both[tag] = u_events.both_rows_reg[tag];
      wire [ROW_W-1:0] lower = (unit_left[tag] < unit_right[tag]) ? unit_left[tag] : unit_right[tag];

      always @(*) begin
        if (running) begin
          assert (left_count_reg[tag] <= ROWS && right_count_reg[tag] <= ROWS);
          assert (left_count_reg[tag] == unit_left[tag] +
              {{(ROW_W - 1) {1'b0}}, u_events.left_reg && u_events.left_tag_reg == tag});
          assert (right_count_reg[tag] == unit_right[tag] +
              {{(ROW_W - 1) {1'b0}}, u_events.right_reg && u_events.right_tag_reg == tag});
          assert (unit_both[tag] <= lower && lower - unit_both[tag] <= 1);

          // Each eye's count of the tag against its position
          if (left_tag == tag && left_ahead != 2'd0) assert (left_count_reg[tag] == left_row_reg);
          else if (left_ahead == 2'd2) assert (left_count_reg[tag] == {ROW_W{1'b0}});
          else assert (left_count_reg[tag] == ROWS || left_count_reg[tag] == {ROW_W{1'b0}});
          if (right_tag == tag && right_ahead != 2'd0) assert (right_count_reg[tag] == right_row_reg);
          else if (right_ahead == 2'd2) assert (right_count_reg[tag] == {ROW_W{1'b0}});
          else assert (right_count_reg[tag] == ROWS || right_count_reg[tag] == {ROW_W{1'b0}});
        end
      end
    end
  endgenerate

  // Harness positions against the counts per tag
  wire [ROW_W-1:0] watch_left = unit_left[watch_tag_reg];
  wire [ROW_W-1:0] watch_right = unit_right[watch_tag_reg];
  wire [ROW_W-1:0] watch_left_count = left_count_reg[watch_tag_reg];
  wire [ROW_W-1:0] watch_right_count = right_count_reg[watch_tag_reg];
  wire left_pending = u_events.left_reg && u_events.left_tag_reg == watch_tag_reg && watch_left == watch_row_reg;
  wire right_pending = u_events.right_reg && u_events.right_tag_reg == watch_tag_reg && watch_right == watch_row_reg;
  wire [TIME_W-1:0] first_mem = u_events.g_tag[0].u_first.g_array.mem[watch_row_reg[$clog2(IMG_HEIGHT)-1:0]];
  wire [TIME_W-1:0] first_mem1 = u_events.g_tag[1].u_first.g_array.mem[watch_row_reg[$clog2(IMG_HEIGHT)-1:0]];
  wire [TIME_W-1:0] first_stored = watch_tag_reg ? first_mem1 : first_mem;
  wire [TIME_W-1:0] ring_mem0 = u_events.g_tag[0].u_ring.g_array.mem[watch_row_reg[$clog2(IMG_HEIGHT)-1:0]];
  wire [TIME_W-1:0] ring_mem1 = u_events.g_tag[1].u_ring.g_array.mem[watch_row_reg[$clog2(IMG_HEIGHT)-1:0]];
  wire [TIME_W-1:0] ring_stored = watch_tag_reg ? ring_mem1 : ring_mem0;
  wire [TIME_W-1:0] pair_mem0 = u_events.g_tag[0].u_pair_ring.g_array.mem[watch_row_reg[$clog2(IMG_HEIGHT)-1:0]];
  wire [TIME_W-1:0] pair_mem1 = u_events.g_tag[1].u_pair_ring.g_array.mem[watch_row_reg[$clog2(IMG_HEIGHT)-1:0]];
  wire [TIME_W-1:0] pair_stored = watch_tag_reg ? pair_mem1 : pair_mem0;
  wire [TIME_W-1:0] first_read = watch_tag_reg ? u_events.first_data[1] : u_events.first_data[0];
  wire left_first_only = watch_left > watch_row_reg && watch_right <= watch_row_reg;
  wire right_first_only = watch_right > watch_row_reg && watch_left <= watch_row_reg;

  always @(*) begin
    if (running) begin
      assert (left_ahead != 2'd3 && right_ahead != 2'd3);
      if (left_ahead == 2'd0) assert (left_row_reg == {ROW_W{1'b0}});
      if (right_ahead == 2'd0) assert (right_row_reg == {ROW_W{1'b0}});
      assert (left_row_reg <= LAST_ROW && right_row_reg <= LAST_ROW);
      assert (left_seen_reg == (watch_left_count > watch_row_reg));
      assert (right_seen_reg == (watch_right_count > watch_row_reg));
      if (left_pending) assert (u_events.left_stamp_reg == left_watch_reg);
      if (right_pending) assert (u_events.right_stamp_reg == right_watch_reg);

      // First eye's stamp
      if (left_first_only) assert (first_stored == left_watch_reg);
      if (right_first_only) assert (first_stored == right_watch_reg);
      if (right_pending && watch_left > watch_row_reg) assert (first_read == left_watch_reg);
      if (left_pending && watch_right > watch_row_reg) assert (first_read == right_watch_reg);

      // Event and ring
      if (left_seen_reg && right_seen_reg && !left_pending && !right_pending) begin
        if (unit_both[watch_tag_reg] == watch_row_reg) assert (watch_stamp == watch_event);
        if (unit_both[watch_tag_reg] > watch_row_reg) assert (ring_stored == watch_event);
        if (unit_both[watch_tag_reg] > watch_row_reg) assert (pair_stored == watch_event);
      end
      if (unit_both[watch_tag_reg] > watch_row_reg) assert (left_seen_reg && right_seen_reg);
    end
  end

endmodule
