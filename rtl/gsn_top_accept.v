`include "gsn_defs.vh"

// Frame acceptance, tags, frames in flight and frame completion. The first SOF
// handshake on either eye decides the frame from GO and the frames in flight
// as they were before the cycle, and opens a window for the partner SOF. The
// eye that started an accepted frame holds it until the partner comes. If the
// partner misses the window the frame is cancelled there, and its tag is used
// again by the next accepted frame.
module gsn_top_accept (
    input clk,
    input rst_n,

    input go,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only MAP_EN is read here
    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    input  sof_left,
    input  sof_right,
    output left_accept,
    output left_tag,
    output right_accept,
    output right_tag,
    output cancel_left,
    output cancel_right,
    output pending_left,
    output pending_right,

    output frame_accept,
    output accept_tag,
    output frame_paired,
    output paired_tag,
    output frame_cancel,
    output cancel_tag,

    input out_done,
    input out_done_tag,
    input dma_done,
    input dma_done_tag,

    output reg       frame_done,
    output     [1:0] frames_in_flight,

    output err_sof_unpaired,
    output err_frame_skipped
);

  localparam WINDOW_W = $clog2(`GSN_SOF_WINDOW + 2);
  localparam [WINDOW_W-1:0] WINDOW_END = `GSN_SOF_WINDOW + 1;

  reg                 pending_reg;
  reg                 pending_eye_reg;
  reg                 pending_accept_reg;
  reg                 pending_tag_reg;
  reg  [WINDOW_W-1:0] window_reg;
  reg                 next_tag_reg;
  reg  [         1:0] in_flight_reg;

  // Window
  // The partner may come up to SOF_WINDOW cycles after the first SOF.
  wire                timeout = pending_reg & (window_reg == WINDOW_END);
  wire                partner_left = pending_reg & pending_eye_reg & sof_left & ~timeout;
  wire                partner_right = pending_reg & ~pending_eye_reg & sof_right & ~timeout;
  wire                partner = partner_left | partner_right;
  wire                same_eye = pending_reg & (pending_eye_reg ? sof_right : sof_left);
  wire                unpaired = pending_reg & ~partner & (timeout | same_eye);

  // Cancel
  // The same as unpaired & pending_accept_reg, written out so that the SOF
  // inputs come in next to the output: the window's end, or the pending eye's
  // own SOF without the partner's.
  wire                pending_live = pending_reg & pending_accept_reg;
  wire                cancel_timeout = pending_live & timeout;
  wire                cancel_left_arm = pending_live & ~pending_eye_reg;
  wire                cancel_right_arm = pending_live & pending_eye_reg;
  wire                cancel = cancel_timeout | (cancel_left_arm & sof_left & ~sof_right) |
      (cancel_right_arm & sof_right & ~sof_left);

  // Decision on a first SOF
  wire                new_left = sof_left & ~partner_left;
  wire                new_right = sof_right & ~partner_right;
  wire                decide = new_left | new_right;
  wire                single = new_left ^ new_right;
  wire                full = (in_flight_reg == 2'd2);
  wire                decide_accept = go & ~full;
  wire                pair_pending = partner & pending_accept_reg;
  wire                new_tag = next_tag_reg ^ pair_pending;

  assign left_accept = partner_left ? pending_accept_reg : decide_accept;
  assign left_tag = partner_left ? pending_tag_reg : new_tag;
  assign right_accept = partner_right ? pending_accept_reg : decide_accept;
  assign right_tag = partner_right ? pending_tag_reg : new_tag;
  assign cancel_left = cancel & ~pending_eye_reg;
  assign cancel_right = cancel & pending_eye_reg;
  assign pending_left = pending_reg & pending_accept_reg & ~pending_eye_reg;
  assign pending_right = pending_reg & pending_accept_reg & pending_eye_reg;

  assign frame_accept = decide & decide_accept;
  assign accept_tag = new_tag;
  assign frame_paired = pair_pending | (new_left & new_right & decide_accept);
  assign paired_tag = pair_pending ? pending_tag_reg : next_tag_reg;
  assign frame_cancel = cancel;
  assign cancel_tag = pending_tag_reg;

  assign err_sof_unpaired = cancel;
  assign err_frame_skipped = decide & go & full;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      pending_eye_reg <= 1'b0;
      pending_accept_reg <= 1'b0;
      pending_tag_reg <= 1'b0;
      window_reg <= {WINDOW_W{1'b0}};
      next_tag_reg <= 1'b0;
    end else begin
      if (decide && single) begin
        pending_reg <= 1'b1;
        pending_eye_reg <= new_right;
        pending_accept_reg <= decide_accept;
        pending_tag_reg <= new_tag;
        window_reg <= {{(WINDOW_W - 1) {1'b0}}, 1'b1};
      end else if (partner || unpaired) begin
        pending_reg <= 1'b0;
      end else if (pending_reg) begin
        window_reg <= window_reg + 1'b1;
      end

      if (frame_paired) next_tag_reg <= ~paired_tag;
    end
  end

  // Completion
  // A frame is done once its last pixel has left and, with MAP_EN, once the
  // B response of its last burst is back. Frames finish in tag order.
  reg  [1:0] out_flag_reg;
  reg  [1:0] dma_flag_reg;
  reg        oldest_reg;

  wire       map_en = oldest_reg ? cfg_bank1[`GSN_CFG_MAP_EN] : cfg_bank0[`GSN_CFG_MAP_EN];
  wire       finish = out_flag_reg[oldest_reg] & (dma_flag_reg[oldest_reg] | ~map_en) & ~frame_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_flag_reg <= 2'b00;
      dma_flag_reg <= 2'b00;
      oldest_reg   <= 1'b0;
      frame_done   <= 1'b0;
    end else begin
      frame_done <= finish;
      if (finish) begin
        out_flag_reg[oldest_reg] <= 1'b0;
        dma_flag_reg[oldest_reg] <= 1'b0;
        oldest_reg <= ~oldest_reg;
      end
      if (out_done) out_flag_reg[out_done_tag] <= 1'b1;
      if (dma_done) dma_flag_reg[dma_done_tag] <= 1'b1;
    end
  end

  // Frames in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 2'd0;
    end else begin
      in_flight_reg <= in_flight_reg + {1'b0, frame_accept} - {1'b0, cancel} - {1'b0, frame_done};
    end
  end

  assign frames_in_flight = in_flight_reg;

endmodule
