`include "gsn_defs.vh"

// Source pixel packing and bank port sharing for the line cache. Pixels of
// one column parity are paired into a two-pixel word (columns 4k and 4k+2, or
// 4k+1 and 4k+3) and written whole to both copies of the cache. Reads from
// the sampler always win the bank, and a waiting word takes the next cycle
// its bank in that copy is not read.
module gsn_rect_writer #(
    parameter IMG_WIDTH = `GSN_IMG_WIDTH,
    parameter ROW_NUM_W = 16
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             wr_valid,
    input  wire [          `GSN_LUMA_W-1:0] wr_luma,
    input  wire [           `GSN_COL_W-1:0] wr_col,
    output wire [            ROW_NUM_W-1:0] wr_row,
    input  wire [                      7:0] rd_en,
    input  wire [4*$clog2(8*IMG_WIDTH)-1:0] rd_addr,
    output wire [                      7:0] bank_en,
    output wire [                      7:0] bank_we,
    output wire [8*$clog2(8*IMG_WIDTH)-1:0] bank_addr,
    output wire [       16*`GSN_LUMA_W-1:0] bank_wdata
);

  localparam LUMA_W = `GSN_LUMA_W;
  localparam COL_W = `GSN_COL_W;
  localparam WORD_W = 2 * LUMA_W;
  localparam QUARTER_W = IMG_WIDTH / 4;
  localparam ADDR_W = $clog2(32 * QUARTER_W);
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH[COL_W-1:0] - 1'b1;
  localparam U_INT_W = $clog2(IMG_WIDTH);
  localparam LAST_BASE_VALUE = 31 * QUARTER_W;
  localparam [ADDR_W-1:0] ROW_STEP = QUARTER_W[ADDR_W-1:0];
  localparam [ADDR_W-1:0] LAST_BASE = LAST_BASE_VALUE[ADDR_W-1:0];

  genvar parity;
  genvar bank;
  genvar copy;

  // Row numbering
  // Rows are counted across frames, so the cache slot of a row is its number
  // modulo 64 and the bank address base follows every second row.
  reg [ROW_NUM_W-1:0] row_reg;
  reg [ADDR_W-1:0] base_reg;

  wire row_end = wr_valid & (wr_col == LAST_COL);

  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg  <= {ROW_NUM_W{1'b0}};
      base_reg <= {ADDR_W{1'b0}};
    end else if (row_end) begin
      row_reg <= row_reg + {{(ROW_NUM_W - 1) {1'b0}}, 1'b1};
      if (row_reg[0]) begin
        base_reg <= (base_reg == LAST_BASE) ? {ADDR_W{1'b0}} : base_reg + ROW_STEP;
      end
    end
  end

  assign wr_row = row_reg;

  // Word assembly, one per column parity
  wire [ADDR_W-1:0] word_addr = base_reg + {{(ADDR_W - U_INT_W + 2) {1'b0}}, wr_col[U_INT_W-1:2]};

  reg [LUMA_W-1:0] low_reg[0:1];
  reg [3:0] pend_valid_reg;
  reg [1:0] pend_row_parity_reg;
  reg [ADDR_W-1:0] pend_addr_reg[0:1];
  reg [WORD_W-1:0] pend_data_reg[0:1];
  wire [3:0] pend_done;

  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_word
      localparam [0:0] SIDE = parity;
      wire pick = wr_valid & (wr_col[0] == SIDE);
      wire fill = pick & wr_col[1];

      always @(posedge clk) begin
        if (pick && !wr_col[1]) begin
          low_reg[parity] <= wr_luma;
        end
        if (fill) begin
          pend_row_parity_reg[parity] <= row_reg[0];
          pend_addr_reg[parity]       <= word_addr;
          pend_data_reg[parity]       <= {wr_luma, low_reg[parity]};
        end
      end

      for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
        always @(posedge clk) begin
          if (!rst_n) begin
            pend_valid_reg[2*copy+parity] <= 1'b0;
          end else if (fill) begin
            pend_valid_reg[2*copy+parity] <= 1'b1;
          end else if (pend_done[2*copy+parity]) begin
            pend_valid_reg[2*copy+parity] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Bank ports, {copy, row parity, column parity}
  // A bank is read at most every second cycle and a column parity completes
  // a word at most every fourth, so one waiting word per parity and copy is
  // enough, and its address and data stay put until both copies have it.
  wire [7:0] grant;

  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      localparam [2:0] INDEX = bank;
      localparam SIDE = INDEX[0];
      localparam COPY = INDEX[2];
      localparam PORT = bank % 4;
      wire request = pend_valid_reg[2*COPY+SIDE] & (pend_row_parity_reg[SIDE] == INDEX[1]);

      assign grant[bank] = request & !rd_en[bank];
      assign bank_en[bank] = rd_en[bank] | grant[bank];
      assign bank_we[bank] = grant[bank];
      assign bank_addr[bank*ADDR_W+:ADDR_W] = rd_en[bank] ? rd_addr[PORT*ADDR_W+:ADDR_W]
                                                          : pend_addr_reg[SIDE];
      assign bank_wdata[bank*WORD_W+:WORD_W] = pend_data_reg[SIDE];
    end
  endgenerate

  assign pend_done = {
    grant[7] | grant[5], grant[6] | grant[4], grant[3] | grant[1], grant[2] | grant[0]
  };

endmodule
