// Checker for gsn_rect, bound to both instances
// The checker keeps its own map of which source row every cache word holds,
// filled from the accepted source pixels, and numbers rows across frames the
// way the interface does (H rows a frame, every row of a frame read in order).
module gsn_rect_checker #(
    parameter int IMG_WIDTH  = 1920,
    parameter int IMG_HEIGHT = 1200,
    parameter int ADDR_W     = $clog2(8 * IMG_WIDTH)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pipe_en,
    input logic                       s_src_valid,
    input logic                       s_src_ready,
    input logic        [        11:0] s_src_col,
    input logic                       row_start,
    input logic        [        11:0] row_index,
    input logic                       row_tag,
    input logic        [        11:0] reach_row,
    input logic                       reach_tag,
    input logic                       reach_valid,
    input logic signed [        12:0] reach,
    input logic                       peer_reach_valid,
    input logic signed [        12:0] peer_reach,
    input logic                       row_busy,
    input logic        [        11:0] read_index,
    input logic                       read_tag,
    input logic                       take_valid,
    input logic        [        11:0] take_row,
    input logic                       take_tag,
    input logic                       walk_hold,
    input logic                       hold_valid,
    input logic        [        11:0] hold_col,
    input logic                       m_rect_valid,
    input logic        [        11:0] m_rect_row,
    input logic        [        11:0] m_rect_col,
    input logic                       m_rect_tag,
    input logic                       frame_cancel,
    input logic        [         1:0] grid_frames,
    input logic                       grid_evict,
    input logic                       grid_evict_done,
    input logic                       grid_req_valid,
    input logic                       grid_req_ready,
    input logic        [        31:0] grid_req_addr,
    input logic                       grid_beat_valid,
    input logic        [         1:0] grid_beat_index,
    input logic        [         4:0] grid_outstanding,
    input logic        [        15:0] ring_used,
    input logic                       grid_pop,
    input logic        [        15:0] grid_free_step,
    input logic                       ahead_valid,
    input logic                       ahead_ready,
    input logic        [        11:0] ahead_row,
    input logic                       ahead_tag,
    input logic signed [        12:0] ahead_reach,
    input logic        [         7:0] bank_en,
    input logic        [         7:0] bank_we,
    input logic        [8*ADDR_W-1:0] bank_addr
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int DEPTH = 8 * IMG_WIDTH;
  localparam int QUARTER_W = IMG_WIDTH / 4;
  localparam int QUEUE = 8;
  localparam int FLIGHT = 4;

  function automatic int limit(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  // Source rows and the words they fill
  int source_rows;
  int source_col;
  int queue_row[2][QUEUE];
  int queue_bank[2][QUEUE];
  int queue_addr[2][QUEUE];
  int queue_head[2][2];
  int queue_tail[2];
  int holds[8][DEPTH];

  wire take = s_src_valid && s_src_ready;

  // Read side rows
  bit started;
  int frame_base;
  int frame_rows;
  int last_index;
  bit last_tag;
  int last_floor;
  int pixels;
  int gap;
  int bubbles;

  // Rows from their start to their last pixel, oldest first
  int flight_count;
  int flight_index[FLIGHT];
  bit flight_tag[FLIGHT];
  int flight_floor[FLIGHT];
  int flight_top[FLIGHT];
  int read_floor;
  int read_top;
  int held_floor;

  // Range of the row whose samples read the cache in this cycle
  always_comb begin
    read_floor = 0;
    read_top   = -1;
    held_floor = last_floor;
    for (int slot = 0; slot < FLIGHT; slot++) begin
      if (slot < flight_count) begin
        if (int'(read_index) == flight_index[slot] && read_tag == flight_tag[slot]) begin
          read_floor = flight_floor[slot];
          read_top   = flight_top[slot];
        end
        if (flight_floor[slot] < held_floor) held_floor = flight_floor[slot];
      end
    end
  end

  // Word writes and reads against the map
  // Banks are {copy, row parity, column parity}. Each copy takes the words of
  // a column parity in source order.
  logic [7:0] write_ok;
  logic [7:0] read_ok;
  int read_row[8];

  always_comb begin
    for (int bank = 0; bank < 8; bank++) begin
      int addr;
      int row;
      int copy;
      int parity;
      int head;
      copy = bank / 4;
      parity = bank % 2;
      head = queue_head[copy][parity];
      addr = int'(bank_addr[bank*ADDR_W+:ADDR_W]);
      row = (addr < DEPTH) ? holds[bank][addr] : -1;
      read_row[bank] = row;
      write_ok[bank] = 1'b1;
      read_ok[bank] = 1'b1;
      if (bank_en[bank] && bank_we[bank]) begin
        write_ok[bank] = (head != queue_tail[parity])
            && (queue_bank[parity][head%QUEUE] == bank % 4)
            && (queue_addr[parity][head%QUEUE] == addr);
      end
      if (bank_en[bank] && !bank_we[bank]) begin
        read_ok[bank] = row >= read_floor && row <= read_top;
      end
    end
  end

  // Floor of the row the sequencer asks about, from the larger reach of the
  // two eyes once the other eye answers
  int query_floor;
  bit blocked;
  int pair_reach;

  assign pair_reach = (peer_reach_valid && peer_reach > reach) ? int'(peer_reach) : int'(reach);

  always_comb begin
    int base;
    bit same_frame;
    same_frame = started && reach_tag == last_tag && int'(reach_row) >= last_index;
    base = same_frame ? frame_base : (started ? frame_base + IMG_HEIGHT : 0);
    query_floor = base + limit(limit(pair_reach, 0, IMG_HEIGHT - 1) - 62, 0, IMG_HEIGHT - 1);
    blocked = (source_rows - 64) >= held_floor
            || (reach_valid && (source_rows - 64) >= query_floor);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_rows <= 0;
      source_col  <= 0;
      queue_head  <= '{'{0, 0}, '{0, 0}};
      queue_tail  <= '{0, 0};
      started     <= 1'b0;
      frame_base  <= 0;
      frame_rows  <= 0;
      last_index  <= 0;
      last_tag    <= 1'b0;
      last_floor  <= 0;
      pixels      <= 0;
      gap         <= 0;
      bubbles     <= 0;
      flight_count <= 0;
      for (int bank = 0; bank < 8; bank++) begin
        for (int addr = 0; addr < DEPTH; addr++) holds[bank][addr] <= -1;
      end
    end else begin
      if (take) begin
        if (s_src_col[1]) begin
          int parity;
          parity = int'(s_src_col[0]);
          queue_row[parity][queue_tail[parity]%QUEUE] <= source_rows;
          queue_bank[parity][queue_tail[parity]%QUEUE] <= (source_rows % 2) * 2 + parity;
          queue_addr[parity][queue_tail[parity]%QUEUE] <=
              ((source_rows % 64) / 2) * QUARTER_W + int'(s_src_col) / 4;
          queue_tail[parity] <= queue_tail[parity] + 1;
        end
        if (int'(s_src_col) == IMG_WIDTH - 1) begin
          source_rows <= source_rows + 1;
          source_col  <= 0;
        end else begin
          source_col <= source_col + 1;
        end
      end

      for (int bank = 0; bank < 8; bank++) begin
        if (bank_en[bank] && bank_we[bank]) begin
          int copy;
          int parity;
          copy = bank / 4;
          parity = bank % 2;
          holds[bank][queue_addr[parity][queue_head[copy][parity]%QUEUE]] <=
              queue_row[parity][queue_head[copy][parity]%QUEUE];
          queue_head[copy][parity] <= queue_head[copy][parity] + 1;
        end
      end

      if (pipe_en) begin
        int count;
        count = flight_count;
        if (m_rect_valid && int'(m_rect_col) == IMG_WIDTH - 1 && count > 0) begin
          for (int slot = 0; slot < FLIGHT - 1; slot++) begin
            flight_index[slot] <= flight_index[slot+1];
            flight_tag[slot]   <= flight_tag[slot+1];
            flight_floor[slot] <= flight_floor[slot+1];
            flight_top[slot]   <= flight_top[slot+1];
          end
          count = count - 1;
        end
        if (row_start && count < FLIGHT) begin
          int floor_row;
          int base;
          base = (started && frame_rows < IMG_HEIGHT) ? frame_base
                                                      : (started ? frame_base + IMG_HEIGHT : 0);
          floor_row = base + limit(limit(pair_reach, 0, IMG_HEIGHT - 1) - 62, 0, IMG_HEIGHT - 1);
          flight_index[count] <= int'(row_index);
          flight_tag[count]   <= row_tag;
          flight_floor[count] <= floor_row;
          flight_top[count]   <= base + limit(pair_reach, 0, IMG_HEIGHT - 1);
          count = count + 1;
        end
        flight_count <= count;
      end

      if (pipe_en && row_start) begin
        int base;
        if (started && frame_rows < IMG_HEIGHT) begin
          base = frame_base;
          frame_rows <= frame_rows + 1;
        end else begin
          base = started ? frame_base + IMG_HEIGHT : 0;
          frame_rows <= 1;
        end
        frame_base <= base;
        started    <= 1'b1;
        last_index <= int'(row_index);
        last_tag   <= row_tag;
        last_floor <= base + limit(limit(pair_reach, 0, IMG_HEIGHT - 1) - 62, 0, IMG_HEIGHT - 1);
      end

      if (pipe_en && m_rect_valid) begin
        pixels <= (int'(m_rect_col) == IMG_WIDTH - 1) ? 0 : pixels + 1;
      end

      if (pipe_en) begin
        gap <= m_rect_valid ? 0 : gap + 1;
      end

      // A sample held for the writer leaves one gap behind it in its row
      if (pipe_en) begin
        bubbles <= bubbles + int'(walk_hold && hold_valid && hold_col != 12'd0)
                 - int'(pixels > 0 && pixels < IMG_WIDTH && !m_rect_valid && bubbles > 0);
      end
    end
  end

  // Source side
  a_source_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> int'(s_src_col) == source_col)
  else $error("gsn_rect %m: source column %0d, expected %0d", s_src_col, source_col);

  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_src_ready)
  else $error("gsn_rect %m: source ready in reset");

  a_ready_needed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n, 3
  ) && !s_src_ready |-> blocked || $past(
      blocked
  ) || $past(
      blocked, 2
  ))
  else $error("gsn_rect %m: source held off while row %0d evicts no needed row", source_rows);

  // Cache words
  a_write_place :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &write_ok)
  else $error("gsn_rect %m: bank write out of source order or to the wrong word");

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &read_ok)
  else
    $error(
        "gsn_rect %m: bank read of a word outside rows %0d..%0d (%0d %0d %0d %0d %0d %0d %0d %0d)",
        read_floor,
        read_top,
        read_row[0],
        read_row[1],
        read_row[2],
        read_row[3],
        read_row[4],
        read_row[5],
        read_row[6],
        read_row[7]
    );

  // Row commands
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) row_start |-> pipe_en && !row_busy)
  else $error("gsn_rect %m: row start while busy or frozen");

  a_start_reach :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      row_start |-> reach_valid && reach_row == row_index && reach_tag == row_tag)
  else $error("gsn_rect %m: row %0d started without its reach", row_index);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) row_start |=> row_busy)
  else $error("gsn_rect %m: row_busy did not rise");

  // A row waits as pending, walks, and finishes its reads in the tail, so at
  // most three rows are between their start and their last pixel.
  a_rows_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flight_count <= 3)
  else $error("gsn_rect %m: %0d rows in flight", flight_count);

  // Rectified pixels
  a_pixel_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pipe_en && m_rect_valid |-> flight_count > 0)
  else $error("gsn_rect %m: pixel outside a row");

  a_pixel_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_rect_valid |-> int'(m_rect_col) == pixels
                                  && int'(m_rect_row) == flight_index[0]
                                  && m_rect_tag == flight_tag[0])
  else $error("gsn_rect %m: pixel (%0d, %0d) out of order", m_rect_col, m_rect_row);

  a_pixel_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && pixels > 0 && pixels < IMG_WIDTH |-> m_rect_valid || bubbles > 0)
  else $error("gsn_rect %m: pixel %0d late by %0d enabled cycles", pixels, gap + 1);

  // The reset clears row_busy, so a fall across it is not judged.
  a_busy_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(rst_n) && $fell(row_busy) |-> flight_count > 0)
  else $error("gsn_rect %m: row_busy fell with no row in flight");

  // Grid reads
  a_grid_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_req_valid && !grid_req_ready |=> grid_req_valid && $stable(grid_req_addr))
  else $error("gsn_rect %m: grid request withdrawn or changed before it was taken");

  a_grid_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_req_valid |-> grid_req_addr[5:0] == 6'd0)
  else $error("gsn_rect %m: grid request %08x not on a burst boundary", grid_req_addr);

  a_grid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_outstanding <= 5'd16)
  else $error("gsn_rect %m: %0d grid bursts outstanding", grid_outstanding);

  // The grid unit holds two frames at most. A frame accepted while it holds
  // two evicts the oldest, which must have decided and started all its rows.
  a_grid_frames :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_frames <= 2'd2)
  else $error("gsn_rect %m: %0d frames in the grid unit", grid_frames);

  a_grid_evict :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_evict |-> grid_evict_done)
  else $error("gsn_rect %m: grid frame evicted before all its rows were decided and started");

  a_grid_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_beat_valid |-> grid_outstanding != 5'd0)
  else $error("gsn_rect %m: grid beat %0d with no burst outstanding", grid_beat_index);

  // Look-ahead
  // An offer stays until it is taken, cancelled, or its row is taken by the
  // walk. A cancel withdraws every offer in its own cycle. The reach a row
  // starts with must be the one offered for it.
  int offered_reach[int];
  int offer_key;
  int start_key;

  assign offer_key = int'({ahead_tag, ahead_row});
  assign start_key = int'({row_tag, row_index});

  // The ring holds min(320, W) rows of look-ahead and half as many again
  localparam int AHEAD = (IMG_WIDTH < 320) ? IMG_WIDTH : 320;
  localparam int RING = 1 << $clog2(AHEAD + AHEAD / 2);

  // Keep values never go back along the ring, so a started row frees at
  // most the whole grid buffer.
  localparam int SLOTS = 1 << ((AHEAD / 32 + 4 > 8) ? $clog2(AHEAD / 32 + 4) : 3);

  a_grid_free_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_pop |-> grid_free_step <= 16'(SLOTS))
  else $error("gsn_rect %m: a started row frees %0d grid rows", grid_free_step);

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ring_used <= 16'(RING))
  else $error("gsn_rect %m: %0d rows in the reach ring", ring_used);

  a_ahead_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ahead_valid && !ahead_ready && !frame_cancel
      && !(take_valid && take_row == ahead_row && take_tag == ahead_tag)
      |=> frame_cancel && !ahead_valid
          || ahead_valid && $stable(ahead_row) && $stable(ahead_tag) && $stable(ahead_reach))
  else $error("gsn_rect %m: look-ahead row %0d changed before it was taken", $past(ahead_row));

  always @(posedge clk) begin
    if (!rst_n) begin
      offered_reach.delete();
    end else begin
      if (ahead_valid) offered_reach[offer_key] = int'(ahead_reach);
      if (pipe_en && row_start) begin
        if (offered_reach.exists(start_key)
            && offered_reach[start_key] != int'(reach)) begin
          $error("gsn_rect %m: row %0d starts with reach %0d, offered %0d", row_index, reach,
                 offered_reach[start_key]);
        end
        offered_reach.delete(start_key);
      end
    end
  end

endmodule

bind gsn_rect gsn_rect_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pipe_en     (pipe_en),
    .s_src_valid (s_src_valid),
    .s_src_ready (s_src_ready),
    .s_src_col   (s_src_col),
    .row_start   (row_start),
    .row_index   (row_index),
    .row_tag     (row_tag),
    .reach_row   (reach_row),
    .reach_tag   (reach_tag),
    .reach_valid (reach_valid),
    .reach       (reach),
    .peer_reach_valid(peer_reach_valid),
    .peer_reach  (peer_reach),
    .row_busy    (row_busy),
    .read_index  (u_sampler.e_row_reg),
    .read_tag    (u_sampler.e_tag_reg),
    .take_valid  (coord_go),
    .take_row    (row_index_reg),
    .take_tag    (row_tag_reg),
    .walk_hold   (u_sampler.hold),
    .hold_valid  (u_sampler.b_valid_reg),
    .hold_col    (u_sampler.b_col_reg),
    .m_rect_valid(m_rect_valid),
    .m_rect_row  (m_rect_row),
    .m_rect_col  (m_rect_col),
    .m_rect_tag  (m_rect_tag),
    .frame_cancel(frame_cancel),
    .grid_frames (u_grid.frame_count_reg),
    .grid_evict  (u_grid.head_evict),
    .grid_evict_done(u_grid.frame_reached_reg[u_grid.frame_head_reg]
                     && u_grid.frame_last_reg[u_grid.frame_head_reg]),
    .grid_req_valid(grid_req_valid),
    .grid_req_ready(grid_req_ready),
    .grid_req_addr(grid_req_addr),
    .grid_beat_valid(grid_beat_valid),
    .grid_beat_index(grid_beat_index),
    .grid_outstanding(u_grid.out_count_reg),
    .ring_used   (16'(u_grid.ring_used)),
    .grid_pop    (u_grid.pop),
    .grid_free_step(16'(u_grid.free_step)),
    .ahead_valid (ahead_valid),
    .ahead_ready (ahead_ready),
    .ahead_row   (ahead_row),
    .ahead_tag   (ahead_tag),
    .ahead_reach (ahead_reach),
    .bank_en     (bank_en),
    .bank_we     (bank_we),
    .bank_addr   (bank_addr)
);
