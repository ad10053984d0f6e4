// Winner selection behind a strobe filter that enforces the slot cadence
`include "gsn_defs.vh"

module gsn_select_proof #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8,
    parameter NUM_DISP   = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 pipe_en,
    input  wire [               `GSN_CFG_W-1:0] cfg_bank0,
    input  wire [               `GSN_CFG_W-1:0] cfg_bank1,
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
    input  wire [      NUM_DISP*`GSN_SUM_W-1:0] s_sum,
    input  wire [                 NUM_DISP-1:0] s_invalid,
    output wire                                 m_strobe,
    output wire                                 m_slot_b,
    output wire                                 m_valid,
    output wire [               `GSN_ROW_W-1:0] m_row,
    output wire [               `GSN_COL_W-1:0] m_col,
    output wire                                 m_tag,
    output wire                                 m_first,
    output wire                                 m_last,
    output wire                                 m_last_row,
    output wire [             `GSN_LUMA8_W-1:0] m_luma8,
    output wire                                 m_clamp,
    output wire [         $clog2(NUM_DISP)-1:0] m_best,
    output wire                                 m_best_ok,
    output wire                                 m_unique,
    output wire [              `GSN_FRAC_W-1:0] m_frac,
    output wire [                          7:0] m_margin,
    output wire [         $clog2(NUM_DISP)-1:0] m_rv_index,
    output wire [NUM_DISP*$clog2(NUM_DISP)-1:0] m_rv_tail
);

  // Cadence filter
  // A strobe is dropped when the previous enabled cycle had one, so the unit
  // sees exactly the strobe sequences the aggregator can give it and every
  // such sequence passes unchanged.
  reg  strobed_reg;
  wire strobe = s_strobe && !strobed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      strobed_reg <= 1'b0;
    end else if (pipe_en) begin
      strobed_reg <= strobe;
    end
  end

  gsn_select #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe_en   (pipe_en),
      .cfg_bank0 (cfg_bank0),
      .cfg_bank1 (cfg_bank1),
      .s_strobe  (strobe),
      .s_slot_b  (s_slot_b),
      .s_valid   (s_valid),
      .s_row     (s_row),
      .s_col     (s_col),
      .s_tag     (s_tag),
      .s_first   (s_first),
      .s_last    (s_last),
      .s_last_row(s_last_row),
      .s_luma8   (s_luma8),
      .s_clamp   (s_clamp),
      .s_sum     (s_sum),
      .s_invalid (s_invalid),
      .m_strobe  (m_strobe),
      .m_slot_b  (m_slot_b),
      .m_valid   (m_valid),
      .m_row     (m_row),
      .m_col     (m_col),
      .m_tag     (m_tag),
      .m_first   (m_first),
      .m_last    (m_last),
      .m_last_row(m_last_row),
      .m_luma8   (m_luma8),
      .m_clamp   (m_clamp),
      .m_best    (m_best),
      .m_best_ok (m_best_ok),
      .m_unique  (m_unique),
      .m_frac    (m_frac),
      .m_margin  (m_margin),
      .m_rv_index(m_rv_index),
      .m_rv_tail (m_rv_tail)
  );

endmodule
