// Left-right check and confidence.
// Each left result waits 2D slots (D slots of its own row stream) in a delay
// RAM, by which time the right column it points at has closed. Closed right
// columns go into a ring per row stream, indexed by column, and the columns
// that close together at the end of a row go into a tail bank of the stream.
// The RAMs are read in the first cycle of a slot and written in the second.
`include "gsn_defs.vh"

module gsn_lrc #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    /* verilator lint_off UNUSEDPARAM */
    // The frame height does not matter here, the parameter is kept so that
    // every unit takes the same set.
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    /* verilator lint_on UNUSEDPARAM */
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the check fields of the banks are used here.
    input  wire [               `GSN_CFG_W-1:0] cfg_bank0,
    input  wire [               `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                 s_strobe,
    input  wire                                 s_slot_b,
    input  wire                                 s_valid,
    input  wire [               `GSN_ROW_W-1:0] s_row,
    input  wire [               `GSN_COL_W-1:0] s_col,
    input  wire                                 s_tag,
    input  wire                                 s_first,
    input  wire                                 s_last,
    input  wire                                 s_last_row,
    input  wire [             `GSN_LUMA8_W-1:0] s_luma8,
    input  wire                                 s_clamp,
    input  wire [         $clog2(NUM_DISP)-1:0] s_best,
    input  wire                                 s_best_ok,
    input  wire                                 s_unique,
    input  wire [              `GSN_FRAC_W-1:0] s_frac,
    input  wire [                          7:0] s_margin,
    input  wire [         $clog2(NUM_DISP)-1:0] s_rv_index,
    input  wire [NUM_DISP*$clog2(NUM_DISP)-1:0] s_rv_tail,
    output wire                                 m_strobe,
    output reg                                  m_slot_b,
    output reg                                  m_valid,
    output reg  [               `GSN_ROW_W-1:0] m_row,
    output reg  [               `GSN_COL_W-1:0] m_col,
    output reg                                  m_tag,
    output reg                                  m_first,
    output reg                                  m_last,
    output reg                                  m_last_row,
    output reg  [             `GSN_LUMA8_W-1:0] m_luma8,
    output reg                                  m_clamp,
    output reg  [              `GSN_DISP_W-1:0] m_disp,
    output reg  [              `GSN_CONF_W-1:0] m_conf,
    output reg                                  m_ok,
    output reg  [         $clog2(NUM_DISP)-1:0] m_index
);

  localparam INDEX_W = $clog2(NUM_DISP);
  localparam COL_W = `GSN_COL_W;
  localparam OFFSET_W = `GSN_OFFSET_W;
  localparam FRAC_W = `GSN_FRAC_W;
  localparam LATENCY = 7;
  localparam DELAY_DEPTH = 2 * NUM_DISP;
  localparam DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam RING_COLS = 2 * NUM_DISP;
  localparam RING_COL_W = $clog2(RING_COLS);
  localparam RING_DEPTH = 2 * RING_COLS;
  localparam RING_ADDR_W = RING_COL_W + 1;
  localparam SIDE_W = `GSN_ROW_W + COL_W + 4 + `GSN_LUMA8_W;
  localparam WORD_W = 1 + INDEX_W + 2 + FRAC_W + 8 + 2 + SIDE_W;
  localparam integer LAST_CAND = NUM_DISP - 1;
  localparam integer LAST_COL = IMG_WIDTH - 1;
  localparam integer TAIL_COL = (IMG_WIDTH > NUM_DISP) ? IMG_WIDTH - NUM_DISP : 0;
  localparam [INDEX_W:0] LAST_SINGLE = LAST_CAND[INDEX_W:0];
  localparam [RING_COL_W-1:0] SINGLE_BACK = LAST_CAND[RING_COL_W-1:0];
  localparam [INDEX_W-1:0] LAST_COL_LOW = LAST_COL[INDEX_W-1:0];
  localparam [COL_W-1:0] TAIL_START = TAIL_COL[COL_W-1:0];

  // Word fields, from the top down
  localparam BANK_BIT = WORD_W - 1;
  localparam BEST_LSB = BANK_BIT - INDEX_W;
  localparam BEST_OK_BIT = BEST_LSB - 1;
  localparam VALID_BIT = SIDE_W;
  localparam COL_LSB = SIDE_W - `GSN_ROW_W - COL_W;
  localparam TAG_BIT = COL_LSB - 1;

  // Rows of a stream start at least W + 8 slots of the stream apart. When W is
  // at least D a row's tail is used up before the next row of the stream
  // closes, else the stream alternates between two tail banks.
  localparam TAIL_BANKS = (IMG_WIDTH >= NUM_DISP) ? 1 : 2;

  // Slot phases
  // strobe_delay_reg[0] marks the second cycle of an input slot.
  reg  [LATENCY-1:0] strobe_delay_reg;
  wire               write_phase = strobe_delay_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_delay_reg <= {LATENCY{1'b0}};
    end else if (pipe_en) begin
      strobe_delay_reg <= {strobe_delay_reg[LATENCY-2:0], s_strobe};
    end
  end

  assign m_strobe = strobe_delay_reg[LATENCY-1];

  // Entry
  wire [OFFSET_W-1:0] entry_offset = s_tag ? cfg_bank1[`GSN_CFG_OFFSET] : cfg_bank0[`GSN_CFG_OFFSET];
  wire entry_bank;
  wire [WORD_W-1:0] entry_word = {
    entry_bank,
    s_best,
    s_best_ok,
    s_unique,
    s_frac,
    s_margin,
    s_clamp,
    s_valid,
    s_row,
    s_col,
    s_tag,
    s_first,
    s_last,
    s_last_row,
    s_luma8
  };

  reg [WORD_W-1:0] entry_word_reg;
  reg [COL_W:0] entry_gap_reg;
  reg [INDEX_W-1:0] entry_single_reg;
  reg entry_stream_reg;
  reg entry_live_reg;

  always @(posedge clk) begin
    if (pipe_en && s_strobe) begin
      entry_word_reg   <= entry_word;
      entry_gap_reg    <= {1'b0, s_col} - {1'b0, entry_offset};
      entry_single_reg <= s_rv_index;
      entry_stream_reg <= s_slot_b;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_live_reg <= 1'b0;
    end else if (pipe_en && s_strobe) begin
      entry_live_reg <= s_valid;
    end
  end

  // Delay line
  reg  [DELAY_ADDR_W-1:0] delay_ptr_reg;
  reg                     primed_reg;
  reg                     exit_primed_reg;
  wire [      WORD_W-1:0] delay_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_ptr_reg   <= {DELAY_ADDR_W{1'b0}};
      primed_reg      <= 1'b0;
      exit_primed_reg <= 1'b0;
    end else if (pipe_en) begin
      if (s_strobe) begin
        exit_primed_reg <= primed_reg;
      end
      if (write_phase) begin
        delay_ptr_reg <= delay_ptr_reg + 1'b1;
        if (&delay_ptr_reg) begin
          primed_reg <= 1'b1;
        end
      end
    end
  end

  gsn_ram_sp #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(WORD_W)
  ) u_delay (
      .clk  (clk),
      .en   (pipe_en && (s_strobe || write_phase)),
      .we   (write_phase),
      .addr (delay_ptr_reg),
      .wdata(entry_word_reg),
      .rdata(delay_rdata)
  );

  // Right ring
  wire [RING_ADDR_W-1:0] ring_read_addr;
  wire                   ring_write = write_phase && entry_live_reg &&
      !entry_gap_reg[COL_W] && (entry_gap_reg >= {{(COL_W - INDEX_W) {1'b0}}, LAST_SINGLE});
  wire [RING_COL_W-1:0] ring_write_col = entry_gap_reg[RING_COL_W-1:0] - SINGLE_BACK;
  wire ring_read;
  wire [INDEX_W-1:0] ring_rdata;

  gsn_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(INDEX_W)
  ) u_ring (
      .clk  (clk),
      .en   (pipe_en && (ring_read || ring_write)),
      .we   (ring_write),
      .addr (ring_write ? {entry_stream_reg, ring_write_col} : ring_read_addr),
      .wdata(entry_single_reg),
      .rdata(ring_rdata)
  );

  // Stream of the leaving slot
  // Slots alternate between the streams and the line is an even number of
  // slots long, so the slot leaving it belongs to the stream of the slot that
  // enters. We take the stream from the input, which also keeps the output
  // alternating before the line has filled.
  reg exit_slot_b_reg;
  reg hold_slot_b_reg;
  reg judge_slot_b_reg;

  always @(posedge clk) begin
    if (pipe_en && s_strobe) begin
      exit_slot_b_reg  <= s_slot_b;
      hold_slot_b_reg  <= exit_slot_b_reg;
      judge_slot_b_reg <= hold_slot_b_reg;
      m_slot_b         <= judge_slot_b_reg;
    end
  end

  // Exit word, valid in the two cycles after the read
  wire [INDEX_W-1:0] exit_best = delay_rdata[BEST_LSB+:INDEX_W];
  wire exit_best_ok = delay_rdata[BEST_OK_BIT];
  wire exit_valid = delay_rdata[VALID_BIT];
  wire [COL_W-1:0] exit_col = delay_rdata[COL_LSB+:COL_W];
  wire exit_tag = delay_rdata[TAG_BIT];
  /* verilator lint_off UNUSEDSIGNAL */
  // Ring columns wrap, so only the low bits of the offset are needed here.
  wire [  OFFSET_W-1:0] exit_offset = exit_tag ?
      cfg_bank1[`GSN_CFG_OFFSET] : cfg_bank0[`GSN_CFG_OFFSET];
  /* verilator lint_on UNUSEDSIGNAL */

  // Right column of the winner
  /* verilator lint_off UNUSEDSIGNAL */
  // With W below D every column is in the tail, and the high bits go unused.
  reg [COL_W-1:0] look_cd_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [RING_COL_W-1:0] look_offset_reg;
  reg look_live_reg;
  reg look_tail_reg;
  reg [INDEX_W-1:0] look_k_reg;
  reg [WORD_W-1:0] hold_word_reg;
  reg hold_live_reg;

  // Columns from W - D on close at the end of the row.
  wire look_tail;

  generate
    if (TAIL_COL == 0) begin : g_all_tail
      assign look_tail = 1'b1;
    end else begin : g_tail_compare
      assign look_tail = look_cd_reg >= TAIL_START;
    end
  endgenerate

  always @(posedge clk) begin
    if (pipe_en && write_phase) begin
      look_cd_reg     <= exit_col - {{(COL_W - INDEX_W) {1'b0}}, exit_best};
      look_offset_reg <= exit_offset[RING_COL_W-1:0];
    end
    if (pipe_en && s_strobe) begin
      look_tail_reg <= look_tail;
      look_k_reg    <= LAST_COL_LOW - look_cd_reg[INDEX_W-1:0];
      hold_word_reg <= delay_rdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      look_live_reg <= 1'b0;
      hold_live_reg <= 1'b0;
    end else if (pipe_en) begin
      if (write_phase) begin
        look_live_reg <= exit_primed_reg && exit_valid && exit_best_ok;
      end
      if (s_strobe) begin
        hold_live_reg <= exit_primed_reg && exit_valid;
      end
    end
  end

  assign ring_read = s_strobe && look_live_reg;

  assign ring_read_addr = {exit_slot_b_reg, look_cd_reg[RING_COL_W-1:0] - look_offset_reg};

  // Held word
  wire [INDEX_W-1:0] hold_best = hold_word_reg[BEST_LSB+:INDEX_W];
  wire hold_tag = hold_word_reg[TAG_BIT];
  wire [OFFSET_W-1:0] hold_offset = hold_tag ?
      cfg_bank1[`GSN_CFG_OFFSET] : cfg_bank0[`GSN_CFG_OFFSET];

  // Tail banks
  reg [INDEX_W-1:0] tail_pick_reg;
  wire [INDEX_W-1:0] tail_pick;

  generate
    if (TAIL_BANKS == 1) begin : g_one_bank
      reg [NUM_DISP*INDEX_W-1:0] tail_reg[0:1];

      always @(posedge clk) begin
        if (pipe_en && s_strobe && s_valid && s_last) begin
          tail_reg[s_slot_b] <= s_rv_tail;
        end
      end

      assign entry_bank = 1'b0;
      assign tail_pick  = tail_reg[hold_slot_b_reg][look_k_reg*INDEX_W+:INDEX_W];
    end else begin : g_two_banks
      reg [NUM_DISP*INDEX_W-1:0] tail_reg   [0:3];
      reg [                 1:0] select_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          select_reg <= 2'b00;
        end else if (pipe_en && s_strobe && s_valid && s_last) begin
          select_reg[s_slot_b] <= !select_reg[s_slot_b];
        end
      end

      always @(posedge clk) begin
        if (pipe_en && s_strobe && s_valid && s_last) begin
          tail_reg[{select_reg[s_slot_b], s_slot_b}] <= s_rv_tail;
        end
      end

      assign entry_bank = select_reg[s_slot_b];
      wire hold_bank = hold_word_reg[BANK_BIT];

      assign tail_pick = tail_reg[{hold_bank, hold_slot_b_reg}][look_k_reg*INDEX_W+:INDEX_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (pipe_en && write_phase) begin
      tail_pick_reg <= tail_pick;
    end
  end

  // Disagreement
  wire [ INDEX_W-1:0] right_disp = look_tail_reg ? tail_pick_reg : ring_rdata;
  wire [   INDEX_W:0] disp_over = {1'b0, hold_best} - {1'b0, right_disp};
  wire [ INDEX_W-1:0] disp_under = right_disp - hold_best;

  reg  [ INDEX_W-1:0] judge_error_reg;
  reg  [OFFSET_W-1:0] judge_base_reg;
  reg  [  WORD_W-1:0] judge_word_reg;
  reg                 judge_live_reg;

  always @(posedge clk) begin
    if (pipe_en && s_strobe) begin
      judge_error_reg <= disp_over[INDEX_W] ? disp_under : disp_over[INDEX_W-1:0];
      judge_base_reg  <= hold_offset + {{(OFFSET_W - INDEX_W) {1'b0}}, hold_best};
      judge_word_reg  <= hold_word_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      judge_live_reg <= 1'b0;
    end else if (pipe_en && s_strobe) begin
      judge_live_reg <= hold_live_reg;
    end
  end

  // Verdict
  wire [INDEX_W-1:0] judge_best = judge_word_reg[BEST_LSB+:INDEX_W];
  wire judge_best_ok = judge_word_reg[BEST_OK_BIT];
  wire judge_unique;
  wire [FRAC_W-1:0] judge_frac;
  wire [7:0] judge_margin;
  wire judge_clamp;
  wire [SIDE_W-1:0] judge_side = judge_word_reg[SIDE_W-1:0];
  wire judge_tag = judge_word_reg[TAG_BIT];
  wire lrc_en = judge_tag ? cfg_bank1[`GSN_CFG_LRC_EN] : cfg_bank0[`GSN_CFG_LRC_EN];
  wire [3:0] tolerance = judge_tag ? cfg_bank1[`GSN_CFG_LRC_TOL] : cfg_bank0[`GSN_CFG_LRC_TOL];

  assign {judge_unique, judge_frac, judge_margin, judge_clamp} =
      judge_word_reg[BEST_OK_BIT-1:VALID_BIT+1];

  reg               final_ok_reg;
  reg [        7:0] final_scale_reg;
  reg [INDEX_W+4:0] final_penalty_reg;

  always @(posedge clk) begin
    if (pipe_en && write_phase) begin
      final_ok_reg <= judge_best_ok && judge_unique &&
          (!lrc_en || {4'h0, judge_error_reg} <= {{INDEX_W{1'b0}}, tolerance});
      final_scale_reg <= (|judge_margin[7:6]) ? 8'hFF : {judge_margin[5:0], 2'b00};
      final_penalty_reg <= lrc_en ? {judge_error_reg, 5'b00000} : {(INDEX_W + 5) {1'b0}};
    end
  end

  // Output word
  wire [INDEX_W+5:0] conf_room = {{(INDEX_W - 2) {1'b0}}, final_scale_reg} -
      {1'b0, final_penalty_reg};
  wire [`GSN_DISP_W-1:0] disp_value = {judge_base_reg, 4'b0000} +
      {{(`GSN_DISP_W - FRAC_W) {judge_frac[FRAC_W-1]}}, judge_frac};

  always @(posedge clk) begin
    if (pipe_en && s_strobe) begin
      {m_row, m_col, m_tag, m_first, m_last, m_last_row, m_luma8} <= judge_side;
      m_clamp <= judge_clamp;
      m_ok <= final_ok_reg;
      m_index <= judge_best;
      m_disp <= final_ok_reg ? disp_value : `GSN_DISP_INVALID;
      if (!final_ok_reg || judge_clamp || conf_room[INDEX_W+5]) begin
        m_conf <= {`GSN_CONF_W{1'b0}};
      end else begin
        m_conf <= conf_room[`GSN_CONF_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else if (pipe_en && s_strobe) begin
      m_valid <= judge_live_reg;
    end
  end

endmodule
