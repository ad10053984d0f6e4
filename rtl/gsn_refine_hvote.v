`include "gsn_defs.vh"

// Cross arms and horizontal mode vote for the two row streams of a pair.
// Each stream keeps a 31-pixel window that shifts on every slot of that
// stream, bubbles included, so a row's tail drains without further input.
// One pipeline, shared by both streams, takes the center pixel of each slot
// through the arm test, a count of equal indices inside its segment and a max
// tree, and hands the pixel's record and ring address to the ring.
module gsn_refine_hvote #(
    parameter IMG_WIDTH = `GSN_IMG_WIDTH,
    parameter NUM_DISP  = `GSN_NUM_DISP,
    parameter RING_ROWS = 16
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    pipe_en,
    input  wire [                `GSN_LUMA8_W-1:0] arm_thr_bank0,
    input  wire [                `GSN_LUMA8_W-1:0] arm_thr_bank1,
    input  wire                                    s_strobe,
    input  wire                                    s_slot_b,
    input  wire                                    s_valid,
    input  wire [                  `GSN_ROW_W-1:0] s_row,
    input  wire [           $clog2(IMG_WIDTH)-1:0] s_col,
    input  wire                                    s_tag,
    input  wire                                    s_first,
    input  wire                                    s_last,
    input  wire [                `GSN_LUMA8_W-1:0] s_luma8,
    input  wire [                 `GSN_DISP_W-1:0] s_disp,
    input  wire [                 `GSN_CONF_W-1:0] s_conf,
    input  wire                                    s_ok,
    input  wire [            $clog2(NUM_DISP)-1:0] s_index,
    input  wire                                    reserve,
    input  wire [           $clog2(RING_ROWS)-1:0] reserve_slot,
    output wire                                    wr_valid,
    output wire [ $clog2(RING_ROWS*IMG_WIDTH)-1:0] wr_addr,
    output wire [`GSN_WORD_W+$clog2(NUM_DISP)-1:0] wr_record,
    output wire                                    out_slot,
    output wire                                    out_stream,
    output wire                                    out_present,
    output wire [           $clog2(IMG_WIDTH)-1:0] out_col,
    output wire [                  `GSN_ROW_W-1:0] out_row,
    output wire                                    out_tag,
    output wire [                `GSN_LUMA8_W-1:0] out_luma,
    output wire                                    out_vote_valid,
    output wire [            $clog2(NUM_DISP)-1:0] out_vote
);

  localparam IDX_W = $clog2(NUM_DISP);
  localparam COL_W = $clog2(IMG_WIDTH);
  localparam SLOT_W = $clog2(RING_ROWS);
  localparam ADDR_W = $clog2(RING_ROWS * IMG_WIDTH);
  localparam LUMA_W = `GSN_LUMA8_W;
  localparam DISP_W = `GSN_DISP_W;
  localparam CONF_W = `GSN_CONF_W;
  localparam ROW_W = `GSN_ROW_W;

  localparam REACH = 15;
  localparam TAPS = 2 * REACH + 1;
  localparam CENTER = REACH;

  // Center line entry: {slot, row, tag, col, conf, disp}
  localparam OWN_CONF = DISP_W;
  localparam OWN_COL = OWN_CONF + CONF_W;
  localparam OWN_TAG = OWN_COL + COL_W;
  localparam OWN_ROW = OWN_TAG + 1;
  localparam OWN_SLOT = OWN_ROW + ROW_W;
  localparam OWN_W = OWN_SLOT + SLOT_W;

  // Payload: {row, tag, col, stream, ok, luma, conf, disp}
  localparam PAY_CONF = DISP_W;
  localparam PAY_LUMA = PAY_CONF + CONF_W;
  localparam PAY_OK = PAY_LUMA + LUMA_W;
  localparam PAY_STREAM = PAY_OK + 1;
  localparam PAY_COL = PAY_STREAM + 1;
  localparam PAY_TAG = PAY_COL + COL_W;
  localparam PAY_ROW = PAY_TAG + 1;
  localparam PAY_W = PAY_ROW + ROW_W;

  // Arm and segment stages, then the mode's hit, key and five tree stages
  localparam STAGES = 9;
  localparam ST_HIT = 2;

  localparam [31:0] ROW_WORDS_FULL = IMG_WIDTH;
  localparam [ADDR_W-1:0] ROW_WORDS = ROW_WORDS_FULL[ADDR_W-1:0];

  function [LUMA_W-1:0] abs_diff;
    input [LUMA_W-1:0] a;
    input [LUMA_W-1:0] b;
    begin
      abs_diff = (a > b) ? a - b : b - a;
    end
  endfunction

  integer i;
  integer k;
  genvar g;

  // Windows, newest pixel at the top
  reg  [           TAPS-1:0] present_reg     [0:1];
  reg  [           TAPS-1:0] ok_reg          [0:1];
  reg  [           TAPS-1:0] first_reg       [0:1];
  reg  [           TAPS-1:0] last_reg        [0:1];
  reg  [    TAPS*LUMA_W-1:0] luma_reg        [0:1];
  reg  [     TAPS*IDX_W-1:0] index_reg       [0:1];
  reg  [(REACH+1)*OWN_W-1:0] own_reg         [0:1];
  reg  [         SLOT_W-1:0] row_slot_reg    [0:1];
  reg                        slot_valid_reg;
  reg                        slot_stream_reg;
  reg                        last_stream_reg;
  wire                       shift;
  wire                       stream;
  wire [         SLOT_W-1:0] entry_slot;
  wire [          OWN_W-1:0] own_entry;

  // Slot intake
  // Slots alternate between the streams. The slot flag of a bubble is not
  // trusted, because it can be stale after reset, so a bubble takes the
  // other stream than the slot before it.
  assign shift = pipe_en & s_strobe;
  assign stream = s_valid ? s_slot_b : ~last_stream_reg;
  assign entry_slot = reserve ? reserve_slot : row_slot_reg[stream];
  assign own_entry = {entry_slot, s_row, s_tag, s_col, s_conf, s_disp};

  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg[0]  <= {TAPS{1'b0}};
      present_reg[1]  <= {TAPS{1'b0}};
      slot_valid_reg  <= 1'b0;
      last_stream_reg <= 1'b1;
    end else if (pipe_en) begin
      slot_valid_reg <= s_strobe;
      if (s_strobe) begin
        present_reg[stream] <= {s_valid, present_reg[stream][TAPS-1:1]};
        last_stream_reg <= stream;
      end
    end
  end

  always @(posedge clk) begin
    if (shift) begin
      slot_stream_reg <= stream;
      ok_reg[stream] <= {s_ok, ok_reg[stream][TAPS-1:1]};
      first_reg[stream] <= {s_first, first_reg[stream][TAPS-1:1]};
      last_reg[stream] <= {s_last, last_reg[stream][TAPS-1:1]};
      luma_reg[stream] <= {s_luma8, luma_reg[stream][TAPS*LUMA_W-1:LUMA_W]};
      index_reg[stream] <= {s_index, index_reg[stream][TAPS*IDX_W-1:IDX_W]};
      own_reg[stream] <= {own_entry, own_reg[stream][(REACH+1)*OWN_W-1:OWN_W]};
    end
    if (reserve) begin
      row_slot_reg[stream] <= reserve_slot;
    end
  end

  // Arm stage
  wire [        TAPS-1:0] win_present = present_reg[slot_stream_reg];
  wire [        TAPS-1:0] win_ok = ok_reg[slot_stream_reg];
  wire [        TAPS-1:0] win_first = first_reg[slot_stream_reg];
  wire [        TAPS-1:0] win_last = last_reg[slot_stream_reg];
  wire [ TAPS*LUMA_W-1:0] win_luma = luma_reg[slot_stream_reg];
  wire [       OWN_W-1:0] center_own = own_reg[slot_stream_reg][OWN_W-1:0];
  wire [      LUMA_W-1:0] center_luma = win_luma[CENTER*LUMA_W+:LUMA_W];

  reg  [REACH*LUMA_W-1:0] right_diff_next;
  reg  [REACH*LUMA_W-1:0] left_diff_next;
  reg  [       REACH-1:0] right_inside_next;
  reg  [       REACH-1:0] left_inside_next;

  always @* begin
    for (k = 1; k <= REACH; k = k + 1) begin
      right_diff_next[(k-1)*LUMA_W+:LUMA_W] =
          abs_diff(win_luma[(CENTER+k)*LUMA_W+:LUMA_W], center_luma);
      left_diff_next[(k-1)*LUMA_W+:LUMA_W] =
          abs_diff(win_luma[(CENTER-k)*LUMA_W+:LUMA_W], center_luma);
      right_inside_next[k-1] = win_present[CENTER+k] & ~win_last[CENTER+k-1];
      left_inside_next[k-1] = win_present[CENTER-k] & ~win_first[CENTER-k+1];
    end
  end

  reg [REACH*LUMA_W-1:0] right_diff_reg;
  reg [REACH*LUMA_W-1:0] left_diff_reg;
  reg [       REACH-1:0] right_inside_reg;
  reg [       REACH-1:0] left_inside_reg;
  reg [        TAPS-1:0] voter_reg;
  reg [      LUMA_W-1:0] thr_reg;
  reg [      SLOT_W-1:0] arm_slot_reg;
  reg [       COL_W-1:0] arm_col_reg;

  reg [       PAY_W-1:0] pay_reg          [0:STAGES-1];
  reg [      STAGES-1:0] pixel_reg;
  reg [      STAGES-1:0] slot_reg;

  always @(posedge clk) begin
    if (pipe_en) begin
      right_diff_reg <= right_diff_next;
      left_diff_reg <= left_diff_next;
      right_inside_reg <= right_inside_next;
      left_inside_reg <= left_inside_next;
      voter_reg <= win_present & win_ok;
      thr_reg <= center_own[OWN_TAG] ? arm_thr_bank1 : arm_thr_bank0;
      arm_slot_reg <= center_own[OWN_SLOT+:SLOT_W];
      arm_col_reg <= center_own[OWN_COL+:COL_W];
      pay_reg[0] <= {
        center_own[OWN_ROW+:ROW_W],
        center_own[OWN_TAG],
        center_own[OWN_COL+:COL_W],
        slot_stream_reg,
        win_ok[CENTER],
        center_luma,
        center_own[OWN_CONF+:CONF_W],
        center_own[DISP_W-1:0]
      };
    end
  end

  // Payload and pixel flags follow every stage
  always @(posedge clk) begin
    if (!rst_n) begin
      pixel_reg <= {STAGES{1'b0}};
      slot_reg  <= {STAGES{1'b0}};
    end else if (pipe_en) begin
      pixel_reg <= {pixel_reg[STAGES-2:0], slot_valid_reg & win_present[CENTER]};
      slot_reg  <= {slot_reg[STAGES-2:0], slot_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      for (i = 1; i < STAGES; i = i + 1) begin
        pay_reg[i] <= pay_reg[i-1];
      end
    end
  end

  // Segment stage
  wire [REACH-1:0] right_step;
  wire [REACH-1:0] left_step;
  wire [REACH-1:0] right_reach;
  wire [REACH-1:0] left_reach;

  generate
    for (g = 0; g < REACH; g = g + 1) begin : g_arm
      assign right_step[g]  = right_inside_reg[g] & (right_diff_reg[g*LUMA_W+:LUMA_W] <= thr_reg);
      assign left_step[g]   = left_inside_reg[g] & (left_diff_reg[g*LUMA_W+:LUMA_W] <= thr_reg);
      assign right_reach[g] = &right_step[g:0];
      assign left_reach[g]  = &left_step[g:0];
    end
  endgenerate

  reg [      TAPS-1:0] member_next;
  reg [      TAPS-1:0] member_reg;
  reg [TAPS*IDX_W-1:0] seg_index_reg;
  reg [    ADDR_W-1:0] seg_base_reg;
  reg [     COL_W-1:0] seg_col_reg;

  always @* begin
    member_next[CENTER] = voter_reg[CENTER];
    for (k = 0; k < REACH; k = k + 1) begin
      member_next[CENTER+1+k] = voter_reg[CENTER+1+k] & right_reach[k];
      member_next[CENTER-1-k] = voter_reg[CENTER-1-k] & left_reach[k];
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      member_reg <= member_next;
      seg_index_reg <= index_reg[pay_reg[0][PAY_STREAM]];
      seg_base_reg <= {{(ADDR_W - SLOT_W) {1'b0}}, arm_slot_reg} * ROW_WORDS;
      seg_col_reg <= arm_col_reg;
    end
  end

  // Mode of the segment
  wire             vote_valid;
  wire [IDX_W-1:0] vote;

  gsn_refine_mode #(
      .TAPS   (TAPS),
      .VALUE_W(IDX_W)
  ) u_mode (
      .clk       (clk),
      .enable    (pipe_en),
      .value     (seg_index_reg),
      .member    (member_reg),
      .vote_valid(vote_valid),
      .vote      (vote)
  );

  // Ring address, alongside the mode
  reg [ADDR_W-1:0] addr_reg[ST_HIT:STAGES-1];

  always @(posedge clk) begin
    if (pipe_en) begin
      addr_reg[ST_HIT] <= seg_base_reg + {{(ADDR_W - COL_W) {1'b0}}, seg_col_reg};
      for (i = ST_HIT + 1; i < STAGES; i = i + 1) begin
        addr_reg[i] <= addr_reg[i-1];
      end
    end
  end

  // Record: {vote, luma, conf, disp}
  // A valid pixel always votes for itself, and an invalid one has disparity
  // 0xFFFF and confidence 0. The confidence field of an invalid pixel carries
  // its vote-valid flag instead, so a record fits the 39-bit RAM macros at
  // D = 128. The record keeps the horizontal vote because a pixel whose
  // vertical segment meets an overflowed run line takes it as its final vote,
  // and the line itself has not stored it.
  wire [PAY_W-1:0] done_pay = pay_reg[STAGES-1];
  wire [CONF_W-1:0] record_conf = done_pay[PAY_OK] ? done_pay[PAY_CONF+:CONF_W] :
      {{(CONF_W - 1) {1'b0}}, vote_valid};

  assign wr_valid = pixel_reg[STAGES-1];
  assign wr_addr = addr_reg[STAGES-1];
  assign wr_record = {vote, done_pay[PAY_LUMA+:LUMA_W], record_conf, done_pay[DISP_W-1:0]};

  // Slot stream for the vertical pass, bubbles included
  assign out_slot = slot_reg[STAGES-1];
  assign out_stream = done_pay[PAY_STREAM];
  assign out_present = pixel_reg[STAGES-1];
  assign out_col = done_pay[PAY_COL+:COL_W];
  assign out_row = done_pay[PAY_ROW+:ROW_W];
  assign out_tag = done_pay[PAY_TAG];
  assign out_luma = done_pay[PAY_LUMA+:LUMA_W];
  assign out_vote_valid = vote_valid;
  assign out_vote = vote;

endmodule
