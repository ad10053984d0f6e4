// Checkers for gsn_top and its pacer, bound to every instance

// Stream rules at the ports, the unit contracts that the sequencer relies on,
// and the pixel count of every frame.
module gsn_top_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] s_axis_left_tdata,
    input logic        s_axis_left_tvalid,
    input logic        s_axis_left_tready,
    input logic        s_axis_left_tuser,
    input logic        s_axis_left_tlast,
    input logic [15:0] s_axis_right_tdata,
    input logic        s_axis_right_tvalid,
    input logic        s_axis_right_tready,
    input logic        s_axis_right_tuser,
    input logic        s_axis_right_tlast,

    input logic [31:0] m_axis_out_tdata,
    input logic        m_axis_out_tvalid,
    input logic        m_axis_out_tready,
    input logic        m_axis_out_tuser,
    input logic        m_axis_out_tlast,

    input logic        src_left_valid,
    input logic        src_left_ready,
    input logic [11:0] src_left_luma,
    input logic [11:0] src_left_row,
    input logic [11:0] src_left_col,
    input logic        src_left_tag,
    input logic        src_right_valid,
    input logic        src_right_ready,
    input logic [11:0] src_right_luma,
    input logic [11:0] src_right_row,
    input logic [11:0] src_right_col,
    input logic        src_right_tag,

    input logic [8:0] pipe_en,
    input logic       row_start,
    input logic       row_busy_left,
    input logic       row_busy_right,
    input logic       pair_start,
    input logic       census_idle,
    input logic       queue_push,
    input logic       queue_full,

    input logic        rect_valid,
    input logic        rect_right_valid,
    input logic [11:0] rect_row,
    input logic [11:0] rect_right_row,
    input logic [11:0] rect_col,
    input logic [11:0] rect_right_col,
    input logic        rect_tag,
    input logic        rect_right_tag,

    input logic        out_valid,
    input logic        out_ready,
    input logic [11:0] out_row,
    input logic [11:0] out_col,
    input logic        out_tag,

    input logic frame_paired,
    input logic frame_done,
    input logic refine_row_in,
    input logic refine_hold
);

  localparam int FRAME_PIXELS = IMG_WIDTH * IMG_HEIGHT;

  // Output never held back
  // Until the output first refuses a beat, gsn_refine may hold the pipeline
  // only with all 16 rows of its record ring taken. A row is counted from its
  // first pixel into refinement to its last word out of it.
  localparam int RING_ROWS = 16;

  logic refused_seen;
  int   refine_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_seen <= 1'b0;
    end else if (m_axis_out_tvalid && !m_axis_out_tready) begin
      refused_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refine_rows <= 0;
    end else begin
      refine_rows <= refine_rows + int'(refine_row_in) -
          int'(out_valid && out_ready && int'(out_col) == IMG_WIDTH - 1);
    end
  end

  a_no_freeze_output_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !refused_seen && refine_hold |-> refine_rows >= RING_ROWS)
  else $error("gsn_top: pipeline held with the output ready and %0d rows in refinement", refine_rows);

  // Reset
  a_left_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_left_tready)
  else $error("gsn_top: left tready high in reset");

  a_right_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_right_tready)
  else $error("gsn_top: right tready high in reset");

  a_out_valid_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_out_tvalid)
  else $error("gsn_top: output tvalid high in reset");

  // Stream hold rules, the inputs as the testbench drives them
  // A source may drop tvalid in reset, so the rules start after it.
  a_left_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_left_tvalid && !s_axis_left_tready |=> s_axis_left_tvalid &&
      $stable(
      s_axis_left_tdata
  ) && $stable(
      s_axis_left_tuser
  ) && $stable(
      s_axis_left_tlast
  ))
  else $error("gsn_top: left input beat changed while stalled");

  a_right_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_right_tvalid && !s_axis_right_tready |=> s_axis_right_tvalid &&
      $stable(
      s_axis_right_tdata
  ) && $stable(
      s_axis_right_tuser
  ) && $stable(
      s_axis_right_tlast
  ))
  else $error("gsn_top: right input beat changed while stalled");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_out_tvalid && !m_axis_out_tready |=> m_axis_out_tvalid &&
      $stable(
      m_axis_out_tdata
  ) && $stable(
      m_axis_out_tuser
  ) && $stable(
      m_axis_out_tlast
  ))
  else $error("gsn_top: output beat changed while stalled");

  a_src_left_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && src_left_valid && !src_left_ready |=> src_left_valid && $stable(
      src_left_luma
  ) && $stable(
      src_left_row
  ) && $stable(
      src_left_col
  ) && $stable(
      src_left_tag
  ))
  else $error("gsn_top: left source pixel changed while stalled");

  a_src_right_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && src_right_valid && !src_right_ready |=> src_right_valid && $stable(
      src_right_luma
  ) && $stable(
      src_right_row
  ) && $stable(
      src_right_col
  ) && $stable(
      src_right_tag
  ))
  else $error("gsn_top: right source pixel changed while stalled");

  // Source rasters
  // The rectifiers count rows in whole frames, so each eye must deliver
  // every frame it starts as an unbroken raster of W x H pixels.
  logic [11:0] left_row_reg, left_col_reg, right_row_reg, right_col_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_row_reg  <= '0;
      left_col_reg  <= '0;
      right_row_reg <= '0;
      right_col_reg <= '0;
    end else begin
      if (src_left_valid && src_left_ready) begin
        left_col_reg <= (src_left_col == 12'(IMG_WIDTH - 1)) ? '0 : src_left_col + 1'b1;
        if (src_left_col == 12'(IMG_WIDTH - 1))
          left_row_reg <= (src_left_row == 12'(IMG_HEIGHT - 1)) ? '0 : src_left_row + 1'b1;
      end
      if (src_right_valid && src_right_ready) begin
        right_col_reg <= (src_right_col == 12'(IMG_WIDTH - 1)) ? '0 : src_right_col + 1'b1;
        if (src_right_col == 12'(IMG_WIDTH - 1))
          right_row_reg <= (src_right_row == 12'(IMG_HEIGHT - 1)) ? '0 : src_right_row + 1'b1;
      end
    end
  end

  a_src_left_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_left_valid |-> src_left_row == left_row_reg && src_left_col == left_col_reg)
  else
    $error(
        "gsn_top: left source pixel (%0d, %0d), expected (%0d, %0d)",
        src_left_col,
        src_left_row,
        left_col_reg,
        left_row_reg
    );

  a_src_right_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_right_valid |-> src_right_row == right_row_reg && src_right_col == right_col_reg)
  else
    $error(
        "gsn_top: right source pixel (%0d, %0d), expected (%0d, %0d)",
        src_right_col,
        src_right_row,
        right_col_reg,
        right_row_reg
    );

  // Freeze copies
  a_pipe_en_copies :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_en == '0 || pipe_en == '1)
  else $error("gsn_top: pipe_en copies differ (%b)", pipe_en);

  // Unit contracts of the sequencer
  a_row_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) row_start |-> pipe_en[8])
  else $error("gsn_top: row start in a frozen cycle");

  a_pair_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) pair_start |-> pipe_en[8])
  else $error("gsn_top: pair start in a frozen cycle");

  a_row_busy_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_start |=> row_busy_left && row_busy_right)
  else $error("gsn_top: a rectifier did not raise row_busy after row_start");

  a_census_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pair_start |=> !census_idle)
  else $error("gsn_top: census still idle after pair_start");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("gsn_top: reach queue overflow");

  a_rect_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      rect_valid == rect_right_valid &&
      (!rect_valid || (rect_row == rect_right_row && rect_col == rect_right_col &&
      rect_tag == rect_right_tag)))
  else $error("gsn_top: rectifiers out of lockstep");

  // Raster order into the output buffer
  logic [11:0] fill_row_reg;
  logic [11:0] fill_col_reg;
  logic        fill_tag_reg;
  logic        fill_started_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_row_reg <= '0;
      fill_col_reg <= '0;
      fill_tag_reg <= 1'b0;
      fill_started_reg <= 1'b0;
    end else if (out_valid && out_ready) begin
      fill_started_reg <= 1'b1;
      if (out_col == 12'(IMG_WIDTH - 1)) begin
        fill_col_reg <= '0;
        if (out_row == 12'(IMG_HEIGHT - 1)) begin
          fill_row_reg <= '0;
          fill_tag_reg <= ~out_tag;
        end else begin
          fill_row_reg <= out_row + 1'b1;
          fill_tag_reg <= out_tag;
        end
      end else begin
        fill_col_reg <= out_col + 1'b1;
        fill_row_reg <= out_row;
        fill_tag_reg <= out_tag;
      end
    end
  end

  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready |-> out_col == fill_col_reg && out_row == fill_row_reg &&
      (!fill_started_reg || out_tag == fill_tag_reg))
  else
    $error(
        "gsn_top: buffer word (%0d, %0d) tag %0d out of raster order", out_col, out_row, out_tag
    );

  // Output positions and counts
  // Every paired frame leaves exactly W x H pixels, tuser on the first and
  // tlast on every W-th.
  int unsigned out_count;
  int unsigned paired_count;
  int unsigned done_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= 0;
      paired_count <= 0;
      done_count <= 0;
    end else begin
      if (m_axis_out_tvalid && m_axis_out_tready) out_count <= out_count + 1;
      if (frame_paired) paired_count <= paired_count + 1;
      if (frame_done) done_count <= done_count + 1;
    end
  end

  a_out_tuser :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> m_axis_out_tuser == (out_count % FRAME_PIXELS == 0))
  else $error("gsn_top: tuser wrong on output pixel %0d", out_count);

  a_out_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> m_axis_out_tlast == (out_count % IMG_WIDTH == IMG_WIDTH - 1))
  else $error("gsn_top: tlast wrong on output pixel %0d", out_count);

  a_out_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> out_count < paired_count * FRAME_PIXELS)
  else $error("gsn_top: more output pixels than paired frames hold");

  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done |-> out_count >= (done_count + 1) * FRAME_PIXELS)
  else $error("gsn_top: frame done before its %0d pixels left", FRAME_PIXELS);

endmodule

// Output buffer bounds of the pacer, its two schedule entries, which must
// belong to the same row, and the pixel rate against the line of each row
module gsn_top_pacer_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cycle,
    input logic [12:0] count_reg,
    input logic        s_out_valid,
    input logic        s_out_ready,
    input logic [ 2:0] skid_count_reg,
    input logic        tvalid_reg,
    input logic        handshake,
    input logic        col_last,
    input logic [31:0] lead_now,
    input logic        room_now,
    input logic [31:0] room_lead_now,
    input logic        take_reg,
    input logic        queue_tag,
    input logic [11:0] queue_row,
    input logic [76:0] target_data,
    input logic        sched_tag_reg,
    input logic [11:0] sched_row_reg,
    input logic        room_valid_reg,
    input logic        bound_tag_reg,
    input logic [11:0] bound_pair_reg,
    input logic [31:0] room_lead_reg,
    input logic [31:0] room_lead2_reg,
    input logic        bound_match
);

  localparam int BUFFER_WORDS = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 13'(BUFFER_WORDS))
  else $error("gsn_top_pacer: output buffer holds %0d words", count_reg);

  a_no_fill_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_reg == 13'(BUFFER_WORDS) |-> !(s_out_valid && s_out_ready))
  else $error("gsn_top_pacer: write into a full output buffer");

  a_word_behind_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid_reg |-> skid_count_reg != 3'd0)
  else $error("gsn_top_pacer: output offered without its word");

  // A pixel never leaves before its line time, which is its lead plus one.
  // With the room bound known the line is the earlier of the deadline's line
  // and the room line.
  logic [31:0] line_now;
  assign line_now = (room_now && $signed(room_lead_now - lead_now) < 0) ? room_lead_now + 32'd1 :
      lead_now + 32'd1;

  a_pixel_on_line :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> $signed(cycle - line_now) >= 0)
  else $error("gsn_top_pacer: pixel left at %0d before its line time %0d", cycle, line_now);

  // Catch-up is one pixel a cycle at most, and a pixel that left on its line
  // keeps the next pixel of the row two cycles behind
  a_on_line_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && !col_last && cycle == line_now |=> !handshake)
  else $error("gsn_top_pacer: a row on its line sent two pixels in consecutive cycles");

  // Rows end at least W cycles apart, so no row left faster than a pixel a cycle
  logic [31:0] row_end_cycle;
  logic row_end_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) row_end_seen <= 1'b0;
    else if (handshake && col_last) row_end_seen <= 1'b1;
    if (handshake && col_last) row_end_cycle <= cycle;
  end

  a_catch_up_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && col_last && row_end_seen |-> cycle - row_end_cycle >= 32'(IMG_WIDTH))
  else $error("gsn_top_pacer: row ended %0d cycles after the one before", cycle - row_end_cycle);

  a_target_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_reg |-> target_data[75:64] == queue_row && target_data[76] == queue_tag)
  else $error("gsn_top_pacer: target of row %0d taken for started row %0d", target_data[75:64],
              queue_row);

  // Room bound of the row at the head: N of the pair that makes rectified
  // row y + 20, past the frame's last row a pair of the next frame, and
  // none where that row lies past the next frame too
  int   room_row;
  logic room_tag;
  int   room_pair;

  always_comb begin
    room_row  = int'(sched_row_reg) + 20;
    room_tag  = sched_tag_reg;
    if (room_row > IMG_HEIGHT - 1) begin
      room_row = room_row - IMG_HEIGHT;
      room_tag = ~sched_tag_reg;
    end
    room_pair = (room_row > IMG_HEIGHT - 1) ? -1 : room_row / 2;
  end

  a_room_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_match && !take_reg |-> bound_tag_reg == room_tag && int'(bound_pair_reg) == room_pair)
  else $error("gsn_top_pacer: bound of tag %0d pair %0d taken for row %0d of tag %0d", bound_tag_reg,
              bound_pair_reg, sched_row_reg, sched_tag_reg);

  a_room_leads :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_valid_reg |-> room_lead2_reg == room_lead_reg + 32'd2)
  else $error("gsn_top_pacer: room leads %0d and %0d", room_lead_reg, room_lead2_reg);

endmodule

// Row event lookups and look-ahead buffer of the target engine
module gsn_top_target_checker #(
    parameter IMG_HEIGHT = 8,
    parameter AHEAD_DEPTH = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ring_rd_en,
    input logic        ring_rd_tag,
    input logic [11:0] ring_rd_row,
    input logic [11:0] rows_done0,
    input logic [11:0] rows_done1,
    input logic [15:0] count_reg,
    input logic [15:0] newest_count_reg,
    input logic        s_ahead_valid,
    input logic        s_ahead_ready,
    input logic        pairs_room,
    input logic        frame_cancel
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // The event ring of a tag keeps the last RING_ROWS rows.
  localparam int RING_ROWS = (IMG_HEIGHT > 128) ? 128 : (1 << $clog2(IMG_HEIGHT));

  logic [11:0] ring_rows_done;
  assign ring_rows_done = ring_rd_tag ? rows_done1 : rows_done0;

  a_ring_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ring_rd_en |-> ring_rows_done > ring_rd_row &&
      32'(ring_rows_done) <= 32'(ring_rd_row) + RING_ROWS)
  else $error("gsn_top_target: event of row %0d read while not in the ring", ring_rd_row);

  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      count_reg <= 16'(AHEAD_DEPTH) && newest_count_reg <= count_reg)
  else $error("gsn_top_target: look-ahead buffer holds %0d rows, %0d of the newest frame",
              count_reg, newest_count_reg);

  // The reach buffer of the pair bounds is sized so that it never holds an
  // offer that the look-ahead buffer would take
  a_pairs_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_ahead_valid && !pairs_room |-> count_reg == 16'(AHEAD_DEPTH))
  else $error("gsn_top_target: offer held by the pair bounds with %0d rows in the look-ahead", count_reg);

  // The engine takes an offer whenever it is ready, so the rectifiers must
  // offer nothing in the cycle of a cancel
  a_ahead_not_in_cancel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frame_cancel |-> !s_ahead_valid)
  else $error("gsn_top_target: look-ahead offer in the cycle of a frame cancel");

  a_ahead_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_ahead_valid && !s_ahead_ready |=> s_ahead_valid)
  else $error("gsn_top_target: look-ahead offer withdrawn");

endmodule

// The late units leave reset a cycle after rst_n and show their state from
// before it in that cycle. Their words are taken as the pacer sees them, and
// a hold in that cycle is not judged, as it only freezes an empty pipeline.
// The pipe_en copies are in the order of the glue's register, the
// sequencer's at the top.
bind gsn_top gsn_top_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_top_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_left_tdata  (s_axis_left_tdata),
    .s_axis_left_tvalid (s_axis_left_tvalid),
    .s_axis_left_tready (s_axis_left_tready),
    .s_axis_left_tuser  (s_axis_left_tuser),
    .s_axis_left_tlast  (s_axis_left_tlast),
    .s_axis_right_tdata (s_axis_right_tdata),
    .s_axis_right_tvalid(s_axis_right_tvalid),
    .s_axis_right_tready(s_axis_right_tready),
    .s_axis_right_tuser (s_axis_right_tuser),
    .s_axis_right_tlast (s_axis_right_tlast),
    .m_axis_out_tdata   (m_axis_out_tdata),
    .m_axis_out_tvalid  (m_axis_out_tvalid),
    .m_axis_out_tready  (m_axis_out_tready),
    .m_axis_out_tuser   (m_axis_out_tuser),
    .m_axis_out_tlast   (m_axis_out_tlast),
    .src_left_valid     (src_left_valid),
    .src_left_ready     (src_left_ready),
    .src_left_luma      (src_left_luma),
    .src_left_row       (src_left_row),
    .src_left_col       (src_left_col),
    .src_left_tag       (src_left_tag),
    .src_right_valid    (src_right_valid),
    .src_right_ready    (src_right_ready),
    .src_right_luma     (src_right_luma),
    .src_right_row      (src_right_row),
    .src_right_col      (src_right_col),
    .src_right_tag      (src_right_tag),
    .pipe_en            ({seq_pipe_en, refine_pipe_en, lrc_pipe_en, select_pipe_en, agg_pipe_en,
                          cost_pipe_en, census_pipe_en, rect_right_pipe_en, rect_left_pipe_en}),
    .row_start          (row_start),
    .row_busy_left      (row_busy_left),
    .row_busy_right     (row_busy_right),
    .pair_start         (pair_start),
    .census_idle        (census_idle),
    .queue_push         (queue_push),
    .queue_full         (queue_full),
    .rect_valid         (rect_valid),
    .rect_right_valid   (rect_right_valid),
    .rect_row           (rect_row),
    .rect_right_row     (rect_right_row),
    .rect_col           (rect_col),
    .rect_right_col     (rect_right_col),
    .rect_tag           (rect_tag),
    .rect_right_tag     (rect_right_tag),
    .out_valid          (u_pacer.s_out_valid),
    .out_ready          (out_ready),
    .out_row            (out_row),
    .out_col            (out_col),
    .out_tag            (out_tag),
    .frame_paired       (frame_paired),
    .frame_done         (frame_done),
    .refine_row_in      (refine_pipe_en & lrc_strobe & lrc_valid & lrc_first),
    .refine_hold        (refine_hold & refine_rst_n)
);

bind gsn_top_pacer gsn_top_pacer_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_pacer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .count_reg     (13'(count_reg)),
    .s_out_valid   (s_out_valid),
    .s_out_ready   (s_out_ready),
    .skid_count_reg(skid_count_reg),
    .tvalid_reg    (tvalid_reg),
    .handshake     (handshake),
    .col_last      (col_last),
    .lead_now      (lead_now),
    .room_now      (col_first ? room_valid_reg : room_head_valid_reg),
    .room_lead_now (col_first ? room_lead_reg : room_head_lead_reg),
    .take_reg      (take_reg),
    .queue_tag     (queue_tag),
    .queue_row     (queue_row),
    .target_data   (target_data),
    .sched_tag_reg (sched_tag_reg),
    .sched_row_reg (sched_row_reg),
    .room_valid_reg(room_valid_reg),
    .bound_tag_reg (bound_tag_reg),
    .bound_pair_reg(bound_pair_reg),
    .room_lead_reg (room_lead_reg),
    .room_lead2_reg(room_lead2_reg),
    .bound_match   (bound_match)
);

bind gsn_top_target gsn_top_target_checker #(
    .IMG_HEIGHT (IMG_HEIGHT),
    .AHEAD_DEPTH(DEPTH)
) u_target_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ring_rd_en      (ring_rd_en),
    .ring_rd_tag     (ring_rd_tag),
    .ring_rd_row     (ring_rd_row),
    .rows_done0      (rows_done0),
    .rows_done1      (rows_done1),
    .count_reg       (16'(count_reg)),
    .newest_count_reg(16'(newest_count_reg)),
    .s_ahead_valid   (s_ahead_valid),
    .s_ahead_ready   (s_ahead_ready),
    .pairs_room      (pairs_room),
    .frame_cancel    (frame_cancel)
);
