// Checker for gsn_cost, bound to every instance
`include "gsn_defs.vh"

// The invalid flags are checked against the search offset of the slot's bank,
// which is independent of how the right windows are kept.
module gsn_cost_checker #(
    parameter int NUM_DISP = 128,
    parameter int CFG_W    = `GSN_CFG_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pipe_en,
    input logic [       CFG_W-1:0] cfg_bank0,
    input logic [       CFG_W-1:0] cfg_bank1,
    input logic                    s_strobe,
    input logic                    s_slot_b,
    input logic                    s_valid,
    input logic [            11:0] s_row,
    input logic [            11:0] s_col,
    input logic                    s_tag,
    input logic                    s_first,
    input logic                    s_last,
    input logic                    s_last_row,
    input logic [             7:0] s_luma8,
    input logic                    s_clamp,
    input logic [             3:0] s_edge,
    input logic                    prev_req_valid,
    input logic                    prev_req_ready,
    input logic [            31:0] prev_req_addr,
    input logic                    prev_beat_valid,
    input logic [             1:0] prev_beat_index,
    input logic                    prev_underrun,
    input logic                    accept_pending,
    input logic                    frame_pending,
    input logic                    frame_starting,
    input logic                    m_strobe,
    input logic                    m_slot_b,
    input logic                    m_valid,
    input logic [            11:0] m_row,
    input logic [            11:0] m_col,
    input logic                    m_tag,
    input logic                    m_first,
    input logic                    m_last,
    input logic                    m_last_row,
    input logic [             7:0] m_luma8,
    input logic                    m_clamp,
    input logic [             3:0] m_edge,
    input logic [NUM_DISP/2*6-1:0] m_cost_data,
    input logic [  NUM_DISP/2-1:0] m_cost_invalid
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int LANES = NUM_DISP / 2;
  localparam int LATENCY = 4;

  typedef struct packed {
    logic        strobe;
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
    logic [3:0]  edge_flags;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  side_t side_in;
  side_t side_out;
  side_t history       [LATENCY];
  int    enabled_count;
  logic  strobe_seen;
  side_t held;

  assign side_in = '{
          strobe: s_strobe,
          slot_b: s_slot_b,
          valid: s_valid,
          row: s_row,
          col: s_col,
          tag: s_tag,
          first: s_first,
          last: s_last,
          last_row: s_last_row,
          luma8: s_luma8,
          clamp: s_clamp,
          edge_flags: s_edge
      };
  assign side_out = '{
          strobe: m_strobe,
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
          edge_flags: m_edge
      };

  // Slot order and cadence
  gsn_slot_checker #(
      .UNIT   ("gsn_cost"),
      .STREAM ("output"),
      .CADENCE("every_second")
  ) u_output_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe_en(pipe_en),
      .strobe (m_strobe),
      .slot_b (m_slot_b),
      .started(),
      .seen   (strobe_seen)
  );

  // Enabled-cycle history
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_count <= 0;
    end else if (pipe_en) begin
      if (enabled_count <= LATENCY) enabled_count <= enabled_count + 1;
      history[0] <= side_in;
      for (int i = 1; i < LATENCY; i++) history[i] <= history[i-1];
      if (m_strobe) held <= side_out;
    end
  end

  // Second cycle of a slot
  a_slot_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && !m_strobe && strobe_seen && enabled_count > 0
      |-> m_slot_b == held.slot_b && m_valid == held.valid
          && (!held.valid || side_out[SIDE_W-2:0] === held[SIDE_W-2:0]))
  else $error("gsn_cost %m: slot changed in its second cycle");

  // Latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && enabled_count > LATENCY && history[LATENCY-1].strobe
      |-> side_out === history[LATENCY-1])
  else
    $error("gsn_cost %m: output slot is not the input slot of %0d enabled cycles before", LATENCY);

  a_freeze_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !pipe_en |=> $stable(
      side_out
  ) && $stable(
      m_cost_data
  ) && $stable(
      m_cost_invalid
  ))
  else $error("gsn_cost %m: output moved while frozen");

  // Candidates
  logic [11:0] offset;
  logic [NUM_DISP-1:0] expect_invalid;
  logic [LANES-1:0] half_invalid;
  logic [LANES-1:0] lane_bad;
  logic high_half;

  assign offset = m_tag ? cfg_bank1[`GSN_CFG_OFFSET] : cfg_bank0[`GSN_CFG_OFFSET];
  assign high_half = !m_strobe;

  always_comb begin
    for (int d = 0; d < NUM_DISP; d++) begin
      expect_invalid[d] = 13'(m_col) < 13'(offset) + 13'(d);
    end
    half_invalid = high_half ? expect_invalid[NUM_DISP-1:LANES] : expect_invalid[LANES-1:0];
    for (int i = 0; i < LANES; i++) begin
      lane_bad[i] = m_cost_data[6*i+:6] > 6'd62 || (m_cost_invalid[i] && m_cost_data[6*i+:6] != 6'd62);
    end
  end

  a_invalid_by_offset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_valid && strobe_seen && enabled_count > LATENCY |-> m_cost_invalid == half_invalid)
  else
    $error(
        "gsn_cost %m: invalid flags %h at column %0d, expected %h",
        m_cost_invalid,
        m_col,
        half_invalid
    );

  a_cost_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && m_valid && enabled_count > LATENCY |-> lane_bad == '0)
  else $error("gsn_cost %m: cost out of range or invalid cost not 62 at column %0d", m_col);

  // Underruns
  logic m_temporal;
  assign m_temporal = m_tag ? cfg_bank1[`GSN_CFG_TEMPORAL_EN] : cfg_bank0[`GSN_CFG_TEMPORAL_EN];

  a_underrun_on_pixel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      prev_underrun |-> m_strobe && m_valid && m_temporal)
  else $error("gsn_cost %m: underrun pulse without a pixel of a temporal frame");

  a_underrun_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) prev_underrun |=> !prev_underrun)
  else $error("gsn_cost %m: underrun pulse longer than one cycle");

  // Read requests
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      prev_req_valid && !prev_req_ready |=> prev_req_valid && $stable(prev_req_addr))
  else $error("gsn_cost %m: previous-map request dropped or changed before ready");

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      prev_req_valid |-> prev_req_addr[5:0] == 6'd0)
  else $error("gsn_cost %m: previous-map request %h not 64-byte aligned", prev_req_addr);

  // Bursts in flight
  // Bursts return whole and in order, so a beat needs an open burst and comes
  // with the next index.
  int       open_bursts;
  logic [1:0] next_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bursts <= 0;
      next_index  <= 2'd0;
    end else begin
      open_bursts <= open_bursts + int'(prev_req_valid && prev_req_ready)
          - int'(prev_beat_valid && prev_beat_index == 2'd3);
      if (prev_beat_valid) next_index <= prev_beat_index + 2'd1;
    end
  end

  a_beat_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) prev_beat_valid |-> open_bursts > 0)
  else $error("gsn_cost %m: previous-map beat without an open burst");

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      prev_beat_valid |-> prev_beat_index == next_index)
  else $error("gsn_cost %m: beat %0d where %0d was due", prev_beat_index, next_index);

  a_bursts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_bursts <= `GSN_AXI_MAX_READS)
  else $error("gsn_cost %m: %0d previous-map bursts open", open_bursts);

  // The client holds one frame that waits for its fetch to start. Two frames
  // in flight never need a second, because the fetch of a frame ends once the
  // slots are done with it.
  a_one_frame_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      accept_pending |-> !frame_pending || frame_starting)
  else $error("gsn_cost %m: frame accepted while another still waits for its fetch");

endmodule

bind gsn_cost gsn_cost_checker #(
    .NUM_DISP(NUM_DISP)
) u_cost_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_en       (pipe_en),
    .cfg_bank0     (cfg_bank0),
    .cfg_bank1     (cfg_bank1),
    .s_strobe      (s_strobe),
    .s_slot_b      (s_slot_b),
    .s_valid       (s_valid),
    .s_row         (s_row),
    .s_col         (s_col),
    .s_tag         (s_tag),
    .s_first       (s_first),
    .s_last        (s_last),
    .s_last_row    (s_last_row),
    .s_luma8       (s_luma8),
    .s_clamp       (s_clamp),
    .s_edge        (s_edge),
    .prev_req_valid (prev_req_valid),
    .prev_req_ready (prev_req_ready),
    .prev_req_addr  (prev_req_addr),
    .prev_beat_valid(prev_beat_valid),
    .prev_beat_index(prev_beat_index),
    .prev_underrun  (prev_underrun),
    .accept_pending (u_prefetch.accept_reg && !u_prefetch.cancel_accept),
    .frame_pending  (u_prefetch.pend_reg),
    .frame_starting (u_prefetch.start),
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
    .m_edge        (m_edge),
    .m_cost_data   (m_cost_data),
    .m_cost_invalid(m_cost_invalid)
);
