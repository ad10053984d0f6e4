`include "gsn_defs.vh"

// Source coordinates of a rectified row, one sample every two enabled cycles
module gsn_rect_coord #(
    parameter IMG_WIDTH = `GSN_IMG_WIDTH,
    parameter COORD_W   = 27
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  pipe_en,
    input  wire                  start,
    input  wire [`GSN_ROW_W-1:0] start_row,
    input  wire                  start_tag,
    output wire                  m_valid,
    output wire [   COORD_W-1:0] m_u,
    output wire [   COORD_W-1:0] m_v,
    output wire [`GSN_ROW_W-1:0] m_row,
    output wire [`GSN_COL_W-1:0] m_col,
    output wire                  m_tag,
    output wire                  m_last
);

  localparam FRAC_W = 14;
  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH[COL_W-1:0] - 1'b1;

  // Column walk
  reg active_reg;
  reg phase_reg;
  reg [COL_W-1:0] col_reg;
  reg [ROW_W-1:0] row_reg;
  reg tag_reg;

  wire issue = active_reg & !phase_reg;
  wire issue_last = issue & (col_reg == LAST_COL);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      phase_reg  <= 1'b0;
      col_reg    <= {COL_W{1'b0}};
    end else if (pipe_en) begin
      if (start) begin
        active_reg <= 1'b1;
        phase_reg  <= 1'b0;
        col_reg    <= {COL_W{1'b0}};
      end else if (active_reg) begin
        phase_reg <= !phase_reg;
        if (issue_last) begin
          active_reg <= 1'b0;
        end
        if (phase_reg) begin
          col_reg <= col_reg + {{(COL_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_en && start) begin
      row_reg <= start_row;
      tag_reg <= start_tag;
    end
  end

  // Identity map
  reg valid_reg;
  reg [COORD_W-1:0] u_reg;
  reg [COORD_W-1:0] v_reg;
  reg [ROW_W-1:0] out_row_reg;
  reg [COL_W-1:0] out_col_reg;
  reg out_tag_reg;
  reg out_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else if (pipe_en) begin
      valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      u_reg        <= {{(COORD_W - COL_W - FRAC_W) {1'b0}}, col_reg, {FRAC_W{1'b0}}};
      v_reg        <= {{(COORD_W - ROW_W - FRAC_W) {1'b0}}, row_reg, {FRAC_W{1'b0}}};
      out_row_reg  <= row_reg;
      out_col_reg  <= col_reg;
      out_tag_reg  <= tag_reg;
      out_last_reg <= issue_last;
    end
  end

  assign m_valid = valid_reg;
  assign m_u     = u_reg;
  assign m_v     = v_reg;
  assign m_row   = out_row_reg;
  assign m_col   = out_col_reg;
  assign m_tag   = out_tag_reg;
  assign m_last  = out_last_reg;

endmodule
