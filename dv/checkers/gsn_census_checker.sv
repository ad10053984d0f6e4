// Checker for gsn_census, bound to every instance
// Slot-stream properties are sampled in enabled cycles only, as the next unit
// sees them. Only the data of a valid slot must hold for both of its cycles,
// because bubbles right after reset carry whatever the datapath registers held.
module gsn_census_checker #(
    parameter int IMG_WIDTH  = 1920,
    parameter int IMG_HEIGHT = 1200
) (
    input logic        clk,
    input logic        rst_n,
    input logic        pipe_en,
    input logic        s_rect_valid,
    input logic [11:0] s_rect_row,
    input logic [11:0] s_rect_col,
    input logic        s_rect_tag,
    input logic        idle,
    input logic        pair_start,
    input logic [11:0] pair_index,
    input logic        m_strobe,
    input logic        m_slot_b,
    input logic        m_valid,
    input logic [11:0] m_row,
    input logic [11:0] m_col,
    input logic        m_tag,
    input logic        m_first,
    input logic        m_last,
    input logic        m_last_row,
    input logic [ 7:0] m_luma8,
    input logic        m_clamp,
    input logic [61:0] m_left_sig,
    input logic [61:0] m_right_sig,
    input logic        m_right_valid,
    input logic [ 3:0] m_edge,
    input logic        ring_write,
    input logic [ 5:0] ring_write_seq,
    input logic [ 5:0] ring_low_seq
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int SKEW = 8;

  typedef struct packed {
    logic        slot_b;
    logic        valid;
    logic [11:0] row;
    logic [11:0] col;
    logic        tag;
    logic        first;
    logic        last;
    logic        last_row;
    logic [7:0]  luma8;
    logic        clamp;
    logic [61:0] left_sig;
    logic [61:0] right_sig;
    logic        right_valid;
    logic [3:0]  edge_flags;
  } slot_t;

  slot_t now;
  slot_t held;
  logic  started;
  logic  strobe_seen;

  assign now = '{
          slot_b: m_slot_b,
          valid: m_valid,
          row: m_row,
          col: m_col,
          tag: m_tag,
          first: m_first,
          last: m_last,
          last_row: m_last_row,
          luma8: m_luma8,
          clamp: m_clamp,
          left_sig: m_left_sig,
          right_sig: m_right_sig,
          right_valid: m_right_valid,
          edge_flags: m_edge
      };

  // Slot order and cadence
  gsn_slot_checker #(
      .UNIT   ("gsn_census"),
      .STREAM ("output"),
      .CADENCE("every_second")
  ) u_output_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe_en(pipe_en),
      .strobe (m_strobe),
      .slot_b (m_slot_b),
      .started(started),
      .seen   (strobe_seen)
  );

  // Slot of the last strobe
  always_ff @(posedge clk) begin
    if (rst_n && pipe_en && m_strobe) held <= now;
  end

  a_slot_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && started && !m_strobe && strobe_seen
      |-> m_slot_b == held.slot_b && m_valid == held.valid && (!held.valid || now === held))
  else $error("gsn_census %m: slot changed in its second cycle");

  a_freeze_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !pipe_en |=> $stable(
      now
  ) && $stable(
      m_strobe
  ))
  else $error("gsn_census %m: output moved while frozen");

  // One pixel per column per row
  logic [11:0] next_col     [2];
  logic [11:0] stream_row   [2];
  logic        in_row       [2];
  logic        pair_a_valid;
  logic [11:0] pair_a_col;
  logic [11:0] pair_a_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row[0]    <= 1'b0;
      in_row[1]    <= 1'b0;
      pair_a_valid <= 1'b0;
    end else if (pipe_en && m_strobe) begin
      if (m_valid) begin
        in_row[m_slot_b]     <= !m_last;
        next_col[m_slot_b]   <= m_col + 12'd1;
        stream_row[m_slot_b] <= m_row;
      end
      if (!m_slot_b) begin
        pair_a_valid <= m_valid;
        pair_a_col   <= m_col;
        pair_a_row   <= m_row;
      end
    end
  end

  a_column_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid && in_row[m_slot_b]
      |-> m_col == next_col[m_slot_b] && m_row == stream_row[m_slot_b])
  else $error("gsn_census %m: row %0d column %0d out of order", m_row, m_col);

  // The left-right check and refine count slots, so a row once begun must
  // fill every slot of its stream to its end.
  a_row_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && !m_valid |-> !in_row[m_slot_b])
  else $error("gsn_census %m: bubble inside row %0d after column %0d", stream_row[m_slot_b],
              next_col[m_slot_b] - 12'd1);

  a_row_begins_at_0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid && !in_row[m_slot_b] |-> m_col == 12'd0)
  else $error("gsn_census %m: row %0d begins at column %0d", m_row, m_col);

  a_position_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_valid
      |-> m_first == (m_col == 12'd0) && m_last == (m_col == 12'(IMG_WIDTH - 1))
          && m_last_row == (m_row == 12'(IMG_HEIGHT - 1)) && m_row[0] == m_slot_b
          && m_col < 12'(IMG_WIDTH) && m_row < 12'(IMG_HEIGHT))
  else $error("gsn_census %m: bad position flags at row %0d column %0d", m_row, m_col);

  // B runs eight columns behind its own A row, and the next pair's A row
  // starts no earlier than right after its A row ends
  a_b_trails_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_strobe && m_slot_b && m_valid && pair_a_valid
      |-> m_row == pair_a_row + 12'd1 ? m_col + 12'(SKEW) == pair_a_col
          : m_row + 12'd1 == pair_a_row && m_col + 12'(SKEW) >= pair_a_col + 12'(IMG_WIDTH))
  else $error("gsn_census %m: B column %0d does not trail A column %0d", m_col, pair_a_col);

  // Inputs
  // The census counts ring rows, so the rectified rows must come in raster
  // order, exactly H rows to a frame, from row 0 after reset.
  logic [11:0] rect_row;
  logic [11:0] rect_col;
  logic        rect_tag;
  logic        rect_tag_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rect_row      <= 12'd0;
      rect_col      <= 12'd0;
      rect_tag_seen <= 1'b0;
    end else if (pipe_en && s_rect_valid) begin
      rect_col <= (s_rect_col == 12'(IMG_WIDTH - 1)) ? 12'd0 : s_rect_col + 12'd1;
      if (s_rect_col == 12'(IMG_WIDTH - 1)) begin
        rect_row <= (s_rect_row == 12'(IMG_HEIGHT - 1)) ? 12'd0 : s_rect_row + 12'd1;
      end
      rect_tag      <= s_rect_tag;
      rect_tag_seen <= 1'b1;
    end
  end

  a_rect_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && s_rect_valid |-> s_rect_row == rect_row && s_rect_col == rect_col)
  else
    $error(
        "gsn_census %m: rectified pixel (%0d, %0d), expected (%0d, %0d)",
        s_rect_col,
        s_rect_row,
        rect_col,
        rect_row
    );

  a_rect_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && s_rect_valid && rect_tag_seen
      |-> s_rect_tag == (rect_tag ^ (s_rect_row == 12'd0 && s_rect_col == 12'd0)))
  else $error("gsn_census %m: rectified tag does not change exactly at a new frame");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pair_start |-> idle)
  else $error("gsn_census %m: pair start while busy");

  a_pair_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pair_start |-> {pair_index, 1'b0} < 13'(IMG_HEIGHT))
  else $error("gsn_census %m: pair %0d outside the frame", pair_index);

  // Ring
  a_ring_write_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ring_write |-> 6'(ring_write_seq - ring_low_seq) < 6'd16)
  else $error("gsn_census %m: write of row %0d over a row still needed", ring_write_seq);

endmodule

bind gsn_census gsn_census_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_census_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_en       (pipe_en),
    .s_rect_valid  (s_rect_valid),
    .s_rect_row    (s_rect_row),
    .s_rect_col    (s_rect_col),
    .s_rect_tag    (s_rect_tag),
    .idle          (idle),
    .pair_start    (pair_start),
    .pair_index    (pair_index),
    .m_strobe      (m_strobe),
    .m_slot_b      (m_slot_b),
    .m_valid       (m_valid),
    .m_row         (m_row),
    .m_col         (m_col),
    .m_tag         (m_tag),
    .m_first       (m_first),
    .m_last        (m_last),
    .m_last_row    (m_last_row),
    .m_luma8       (m_luma8),
    .m_clamp       (m_clamp),
    .m_left_sig    (m_left_sig),
    .m_right_sig   (m_right_sig),
    .m_right_valid (m_right_valid),
    .m_edge        (m_edge),
    .ring_write    (u_ring.write_now),
    .ring_write_seq(u_ring.head_seq_reg),
    .ring_low_seq  (low_reg)
);
