// gsn_cost with random freezes and a log of its costs, for the cost and census tests
`include "gsn_defs.vh"

module gsn_cost_harness #(
    parameter int IMG_WIDTH  = 40,
    parameter int IMG_HEIGHT = 11,
    parameter int NUM_DISP   = 16,
    parameter int MAX_FRAMES = 12
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       pipe_en,
    input  logic [     `GSN_CFG_W-1:0] cfg_bank0,
    input  logic [     `GSN_CFG_W-1:0] cfg_bank1,
    input  logic                       s_strobe,
    input  logic                       s_slot_b,
    input  logic                       s_valid,
    input  logic [     `GSN_ROW_W-1:0] s_row,
    input  logic [     `GSN_COL_W-1:0] s_col,
    input  logic                       s_tag,
    input  logic                       s_first,
    input  logic                       s_last,
    input  logic                       s_last_row,
    input  logic [   `GSN_LUMA8_W-1:0] s_luma8,
    input  logic                       s_clamp,
    input  logic [     `GSN_SIG_W-1:0] s_left_sig,
    input  logic [     `GSN_SIG_W-1:0] s_right_sig,
    input  logic                       s_right_valid,
    input  logic [    `GSN_EDGE_W-1:0] s_edge,
    input  logic                       frame_accept,
    input  logic                       accept_tag,
    input  logic                       frame_cancel,
    input  logic                       cancel_tag,
    input  logic                       prev_req_ready,
    input  logic                       prev_beat_valid,
    input  logic [`GSN_AXI_DATA_W-1:0] prev_beat_data,
    input  logic [ `GSN_RD_BEAT_W-1:0] prev_beat_index,
    output logic                       prev_req_valid,
    output logic [`GSN_AXI_ADDR_W-1:0] prev_req_addr
);

  localparam int PIXELS = IMG_WIDTH * IMG_HEIGHT;
  localparam int LANES = NUM_DISP / 2;
  localparam int COST_BITS = LANES * `GSN_COST_W;

  logic                    prev_underrun;
  logic                    m_strobe;
  logic                    m_slot_b;
  logic                    m_valid;
  logic [  `GSN_ROW_W-1:0] m_row;
  logic [  `GSN_COL_W-1:0] m_col;
  logic                    m_tag;
  logic                    m_first;
  logic                    m_last;
  logic                    m_last_row;
  logic [`GSN_LUMA8_W-1:0] m_luma8;
  logic                    m_clamp;
  logic [ `GSN_EDGE_W-1:0] m_edge;
  logic [   COST_BITS-1:0] m_cost_data;
  logic [       LANES-1:0] m_cost_invalid;

  gsn_cost #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pipe_en        (pipe_en),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .s_strobe       (s_strobe),
      .s_slot_b       (s_slot_b),
      .s_valid        (s_valid),
      .s_row          (s_row),
      .s_col          (s_col),
      .s_tag          (s_tag),
      .s_first        (s_first),
      .s_last         (s_last),
      .s_last_row     (s_last_row),
      .s_luma8        (s_luma8),
      .s_clamp        (s_clamp),
      .s_left_sig     (s_left_sig),
      .s_right_sig    (s_right_sig),
      .s_right_valid  (s_right_valid),
      .s_edge         (s_edge),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (frame_cancel),
      .cancel_tag     (cancel_tag),
      .prev_req_ready (prev_req_ready),
      .prev_beat_valid(prev_beat_valid),
      .prev_beat_data (prev_beat_data),
      .prev_beat_index(prev_beat_index),
      .prev_req_valid (prev_req_valid),
      .prev_req_addr  (prev_req_addr),
      .prev_underrun  (prev_underrun),
      .m_strobe       (m_strobe),
      .m_slot_b       (m_slot_b),
      .m_valid        (m_valid),
      .m_row          (m_row),
      .m_col          (m_col),
      .m_tag          (m_tag),
      .m_first        (m_first),
      .m_last         (m_last),
      .m_last_row     (m_last_row),
      .m_luma8        (m_luma8),
      .m_clamp        (m_clamp),
      .m_edge         (m_edge),
      .m_cost_data    (m_cost_data),
      .m_cost_invalid (m_cost_invalid)
  );

  // Settings of the test
  int freeze_percent = 0;
  int log_file = 0;
  bit log_underruns = 1'b0;
  int frame_of_tag[2] = '{0, 0};

  // Freezes
  // pipe_en drops in bursts of one to six cycles.
  longint cycle = 0;
  int freeze_left = 0;

  initial pipe_en = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (freeze_left > 0) begin
      pipe_en     <= 1'b0;
      freeze_left <= freeze_left - 1;
    end else if ($urandom_range(99, 0) < 32'(freeze_percent) / 3) begin
      pipe_en     <= 1'b0;
      freeze_left <= $urandom_range(5, 0);
    end else begin
      pipe_en <= 1'b1;
    end
  end

  task automatic enabled_edge();
    do @(posedge clk); while (!pipe_en);
  endtask

  // Cost log
  // A pixel's costs take two enabled cycles, low candidates first. Its line
  // gives frame, row, column, slot, first, last, last row, clamp, luma8,
  // edge flags, costs and invalid flags. The underrun pulse comes with the
  // pixel's first output cycle, frozen or not, so it is sampled in every
  // cycle.
  int cost_count[MAX_FRAMES];
  int frames_done = 0;
  int underrun_pulses = 0;

  logic                    pending_cost = 1'b0;
  logic [   COST_BITS-1:0] held_cost;
  logic [       LANES-1:0] held_invalid;
  int                      held_frame;
  logic [  `GSN_ROW_W-1:0] held_row;
  logic [  `GSN_COL_W-1:0] held_col;
  logic [             4:0] held_flags;
  logic [`GSN_LUMA8_W-1:0] held_luma8;
  logic [ `GSN_EDGE_W-1:0] held_edge;

  initial foreach (cost_count[index]) cost_count[index] = 0;

  always @(posedge clk) begin
    if (rst_n && prev_underrun) begin
      underrun_pulses <= underrun_pulses + 1;
      if (log_underruns) $fdisplay(log_file, "U %0d %0d %0d", frame_of_tag[m_tag], m_row, m_col);
    end
    if (!rst_n) begin
      pending_cost <= 1'b0;
    end else if (pipe_en) begin
      if (m_strobe) begin
        pending_cost <= m_valid;
        held_cost    <= m_cost_data;
        held_invalid <= m_cost_invalid;
        held_frame   <= frame_of_tag[m_tag];
        held_row     <= m_row;
        held_col     <= m_col;
        held_flags   <= {m_slot_b, m_first, m_last, m_last_row, m_clamp};
        held_luma8   <= m_luma8;
        held_edge    <= m_edge;
      end else if (pending_cost) begin
        pending_cost <= 1'b0;
        $fdisplay(log_file, "K %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %h", held_frame, held_row,
                  held_col, held_flags[4], held_flags[3], held_flags[2], held_flags[1], held_flags[0],
                  held_luma8, held_edge, {m_cost_data, held_cost}, {m_cost_invalid, held_invalid});
        cost_count[held_frame]++;
        if (cost_count[held_frame] == PIXELS) frames_done++;
      end
    end
  end

endmodule
