// Checker for the pair bounds of gsn_top_pairs, bound to every instance

module gsn_top_pairs_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        offer_take,
    input logic        offer_tag,
    input logic [11:0] offer_row,
    input logic signed [12:0] offer_reach,
    input logic        frame_cancel,
    input logic        cancel_tag,
    input logic [11:0] rows_done0,
    input logic [11:0] rows_done1,
    input logic        ring_rd_en,
    input logic        ring_rd_tag,
    input logic [11:0] ring_rd_row,

    input logic        consume,
    input logic        from_head,
    input logic        head_tag,
    input logic [11:0] head_reach,
    input logic [11:0] pair_reg,
    input logic [ 2:0] step_reg,
    input logic        frame_tag_reg,
    input logic        term_push,
    input logic        term_full,
    input logic        push_reg,
    input logic [31:0] bound_reg,
    input logic        start_full,
    input logic        room_take,
    input logic        room_tag_reg,
    input logic [11:0] room_pair_reg
);

  localparam int RING_ROWS = (IMG_HEIGHT > 128) ? 128 : (1 << $clog2(IMG_HEIGHT));
  localparam int LAST_PAIR = (IMG_HEIGHT - 1) / 2;
  localparam int PAIR_TIME = 4 * IMG_WIDTH;

  // The unit's reset comes through a register of gsn_top, so nothing is
  // judged until an edge has seen it low.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Kept offers
  // Rows 0 to 4 and every even row of each frame, in offer order. A cancel
  // drops the rows of the newest frame that are left, when it has the
  // cancelled tag. Each term taken from the head must be the row its pair
  // asks for.
  typedef struct packed {
    logic        tag;
    logic [11:0] row;
    logic [11:0] reach;
  } kept_t;

  kept_t kept[$];
  logic  newest_tag;
  int    newest_left;
  int    want_row;

  always_comb want_row = (pair_reg == 12'd0) ? int'(step_reg) - 1 : 2 * int'(pair_reg) + 4;

  always @(posedge clk) begin
    if (!rst_n) begin
      kept.delete();
      newest_left = 0;
    end else if (reset_seen) begin
      if (frame_cancel && newest_tag == cancel_tag) begin
        repeat (newest_left) void'(kept.pop_back());
        newest_left = 0;
      end
      if (consume) begin
        a_pairs_head :
        assert (kept.size() != 0 && int'(kept[0].row) == want_row && kept[0].tag == head_tag &&
            kept[0].reach == head_reach && head_tag == frame_tag_reg)
        else $error("gsn_top_pairs: pair %0d step %0d took row %0d of tag %0d, expected row %0d", pair_reg,
                    step_reg, (kept.size() != 0) ? int'(kept[0].row) : -1, head_tag, want_row);
        if (kept.size() != 0) begin
          if (newest_left == kept.size()) newest_left--;
          void'(kept.pop_front());
        end
      end
      if (offer_take && (offer_row <= 12'd4 || !offer_row[0])) begin
        kept.push_back('{offer_tag, offer_row, (offer_reach < 0) ? 12'd0 :
                         (offer_reach > IMG_HEIGHT - 1) ? 12'(IMG_HEIGHT - 1) : offer_reach[11:0]});
        if (offer_row == 12'd0) begin
          newest_tag  = offer_tag;
          newest_left = 1;
        end else begin
          newest_left++;
        end
      end
    end
  end

  a_pairs_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      from_head == (!(pair_reg == 12'd0 && step_reg == 3'd0) && int'(pair_reg) <= (IMG_HEIGHT - 5) / 2))
  else $error("gsn_top_pairs: pair %0d takes its row from the %s", pair_reg, from_head ? "head" : "pair before");

  // Events read on the second ring port are still in the ring
  logic [11:0] ring_rows_done;
  assign ring_rows_done = ring_rd_tag ? rows_done1 : rows_done0;

  a_pairs_ring_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ring_rd_en |-> ring_rows_done > ring_rd_row && 32'(ring_rows_done) <= 32'(ring_rd_row) + RING_ROWS)
  else $error("gsn_top_pairs: event of row %0d of tag %0d read while not in the ring, rows done %0d", ring_rd_row,
              ring_rd_tag, ring_rows_done);

  // The events of the frame being walked are not cleared under it, and a
  // frame whose pair 0 has begun is not cancelled, so no term or bound of a
  // cancelled frame is ever formed
  logic [11:0] frame_rows_done;
  logic [11:0] frame_rows_before;
  logic        mid_frame;
  logic        mid_frame_before;
  logic        frame_tag_before;

  assign frame_rows_done = frame_tag_reg ? rows_done1 : rows_done0;
  assign mid_frame = (pair_reg != 12'd0) || (step_reg != 3'd0);

  always_ff @(posedge clk) begin
    frame_rows_before <= frame_rows_done;
    mid_frame_before <= mid_frame;
    frame_tag_before <= frame_tag_reg;
  end

  a_pairs_events_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mid_frame && mid_frame_before && frame_tag_reg == frame_tag_before |->
      frame_rows_done >= frame_rows_before)
  else $error("gsn_top_pairs: events of tag %0d cleared at pair %0d", frame_tag_reg, pair_reg);

  a_pairs_cancel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_cancel && pair_reg == 12'd0 && step_reg != 3'd0 |-> frame_tag_reg != cancel_tag)
  else $error("gsn_top_pairs: frame of tag %0d cancelled after its pair 0 began", cancel_tag);

  // Room bounds in pair order, and each S at least 4W after the one before
  logic        taken_any;
  logic        last_tag;
  logic [11:0] last_pair;
  logic        pushed_any;
  logic [31:0] last_bound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_any  <= 1'b0;
      pushed_any <= 1'b0;
    end else begin
      if (room_take) begin
        taken_any <= 1'b1;
        last_tag  <= room_tag_reg;
        last_pair <= room_pair_reg;
      end
      if (push_reg) begin
        pushed_any <= 1'b1;
        last_bound <= bound_reg;
      end
    end
  end

  a_pairs_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (push_reg |-> !start_full) and (term_push |-> !term_full))
  else $error("gsn_top_pairs: term or S pushed into a full queue");

  a_pairs_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      room_take |-> (!taken_any && room_pair_reg == 12'd0) ||
      (taken_any && int'(last_pair) < LAST_PAIR && room_pair_reg == last_pair + 1'b1 && room_tag_reg == last_tag) ||
      (taken_any && int'(last_pair) == LAST_PAIR && room_pair_reg == 12'd0 && room_tag_reg != last_tag))
  else $error("gsn_top_pairs: bound of tag %0d pair %0d after tag %0d pair %0d", room_tag_reg, room_pair_reg,
              last_tag, last_pair);

  a_pairs_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push_reg && pushed_any |-> $signed(bound_reg - last_bound - 32'(PAIR_TIME)) >= 0)
  else $error("gsn_top_pairs: S = %0d less than 4W after S = %0d", bound_reg, last_bound);

endmodule

bind gsn_top_pairs gsn_top_pairs_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .offer_take   (offer_take),
    .offer_tag    (offer_tag),
    .offer_row    (12'(offer_row)),
    .offer_reach  (13'(offer_reach)),
    .frame_cancel (frame_cancel),
    .cancel_tag   (cancel_tag),
    .rows_done0   (12'(rows_done0)),
    .rows_done1   (12'(rows_done1)),
    .ring_rd_en   (ring_rd_en),
    .ring_rd_tag  (ring_rd_tag),
    .ring_rd_row  (12'(ring_rd_row)),
    .consume      (consume),
    .from_head    (from_head),
    .head_tag     (head_tag),
    .head_reach   (12'(head_reach)),
    .pair_reg     (12'(pair_reg)),
    .step_reg     (step_reg),
    .frame_tag_reg(frame_tag_reg),
    .term_push    (term_push),
    .term_full    (term_full),
    .push_reg     (push_reg),
    .bound_reg    (bound_reg),
    .start_full   (start_full),
    .room_take    (room_take),
    .room_tag_reg (room_tag_reg),
    .room_pair_reg(12'(room_pair_reg))
);

// The pacer leaves reset a cycle before the target engine, whose pair bounds
// still show their old state in that cycle, so the glue must hide them
module gsn_top_pairs_hold_checker (
    input logic clk,
    input logic rst_n,
    input logic target_rst_n,
    input logic pace_bound_empty
);

  a_pairs_reset_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !target_rst_n |-> pace_bound_empty)
  else $error("gsn_top: pair bounds shown to the pacer while the target engine is in reset");

endmodule

bind gsn_top gsn_top_pairs_hold_checker u_pairs_hold_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .target_rst_n    (target_rst_n),
    .pace_bound_empty(pace_bound_empty)
);
