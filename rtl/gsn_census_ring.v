// Ring of rectified rows for the census, both eyes in one word per column
`include "gsn_defs.vh"

// Every ring row is one RAM with a read and a write port, holding the left
// luma, the left clamp flag and the right luma of a column. A rectified pixel
// is written in the enabled cycle after it arrives, so the rectifiers can
// deliver one every enabled cycle, and the reads of the two eyes take the
// read ports of the window rows. Rows are numbered by a 6-bit sequence that
// runs on across frames, and the bank of a row is its sequence modulo 16.
module gsn_census_ring #(
    parameter IMG_WIDTH = `GSN_IMG_WIDTH
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         pipe_en,
    input  wire                         s_rect_valid,
    input  wire [      `GSN_LUMA_W-1:0] s_rect_luma_l,
    input  wire [      `GSN_LUMA_W-1:0] s_rect_luma_r,
    input  wire                         s_rect_clamp_l,
    input  wire [       `GSN_COL_W-1:0] s_rect_col,
    input  wire                         read_left,
    input  wire                         read_right,
    input  wire [$clog2(IMG_WIDTH)-1:0] read_addr,
    input  wire [              8*4-1:0] read_slots_left,
    input  wire [              8*4-1:0] read_slots_right,
    output reg  [    8*`GSN_LUMA_W-1:0] column_left,
    output reg  [    8*`GSN_LUMA_W-1:0] column_right,
    output reg  [                  1:0] column_clamp,
    output reg  [                  5:0] received_seq,
    output reg  [                  5:0] written_seq,
    output reg  [$clog2(IMG_WIDTH)-1:0] written_col
);

  localparam LUMA_W = `GSN_LUMA_W;
  localparam ADDR_W = $clog2(IMG_WIDTH);
  localparam BANKS = 16;
  localparam SLOT_W = 4;
  localparam SEQ_W = 6;
  localparam WIN_ROWS = 8;
  localparam DATA_W = 2 * LUMA_W + 1;
  localparam CLAMP_BIT = LUMA_W;
  localparam RIGHT_LSB = LUMA_W + 1;
  localparam CENTRE_A = 3;
  localparam CENTRE_B = 4;

  // Row sequence
  wire             new_row = (s_rect_col == {`GSN_COL_W{1'b0}});
  wire [SEQ_W-1:0] pixel_seq = new_row ? received_seq + 1'b1 : received_seq;
  wire             push = pipe_en && s_rect_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      received_seq <= {SEQ_W{1'b1}};
    end else if (push) begin
      received_seq <= pixel_seq;
    end
  end

  // Pending write
  reg               pending_reg;
  reg  [ SEQ_W-1:0] head_seq_reg;
  reg  [ADDR_W-1:0] head_col_reg;
  reg  [DATA_W-1:0] head_data_reg;

  wire              write_now = pipe_en && pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (pipe_en) begin
      pending_reg <= s_rect_valid;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      head_seq_reg  <= pixel_seq;
      head_col_reg  <= s_rect_col[ADDR_W-1:0];
      head_data_reg <= {s_rect_luma_r, s_rect_clamp_l, s_rect_luma_l};
    end
  end

  // Write progress
  always @(posedge clk) begin
    if (!rst_n) begin
      written_seq <= {SEQ_W{1'b1}};
      written_col <= {ADDR_W{1'b0}};
    end else if (write_now) begin
      written_seq <= head_seq_reg;
      written_col <= head_col_reg;
    end
  end

  // Banks
  // Only the window rows are read, those of the left read or those of the
  // right read, which may belong to another pair. The one row that can be
  // written at the same time is the newest, and the census reads a column of
  // it only once written_col has passed it, so a read never meets a write of
  // its address.
  wire              reading = pipe_en && (read_left || read_right);
  wire [   8*4-1:0] read_slots = read_left ? read_slots_left : read_slots_right;
  wire [DATA_W-1:0] bank_data                                                   [0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [SLOT_W-1:0] BANK_SLOT = bank;
      wire bank_write = write_now && (head_seq_reg[SLOT_W-1:0] == BANK_SLOT);
      reg in_window;
      integer window_row;

      always @* begin
        in_window = 1'b0;
        for (window_row = 0; window_row < WIN_ROWS; window_row = window_row + 1) begin
          in_window = in_window | (read_slots[window_row*SLOT_W+:SLOT_W] == BANK_SLOT);
        end
      end

      gsn_ram_1r1w #(
          .DEPTH(IMG_WIDTH),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (bank_write),
          .wr_addr(head_col_reg),
          .wr_data(head_data_reg),
          .rd_en  (reading && in_window),
          .rd_addr(read_addr),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

  // Column capture
  // The read data is taken in the enabled cycle right after the read, with
  // the rows of the read.
  reg            left_read_reg;
  reg            right_read_reg;
  reg     [31:0] left_slots_reg;
  reg     [31:0] right_slots_reg;
  integer        row;

  always @(posedge clk) begin
    if (pipe_en && read_left) begin
      left_slots_reg <= read_slots_left;
    end
    if (pipe_en && read_right) begin
      right_slots_reg <= read_slots_right;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      left_read_reg  <= 1'b0;
      right_read_reg <= 1'b0;
    end else if (pipe_en) begin
      left_read_reg  <= read_left;
      right_read_reg <= read_right;
    end
  end

  always @(posedge clk) begin
    if (pipe_en && left_read_reg) begin
      for (row = 0; row < WIN_ROWS; row = row + 1) begin
        column_left[row*LUMA_W+:LUMA_W] <= bank_data[left_slots_reg[row*SLOT_W+:SLOT_W]][LUMA_W-1:0];
      end
      column_clamp[0] <= bank_data[left_slots_reg[CENTRE_A*SLOT_W+:SLOT_W]][CLAMP_BIT];
      column_clamp[1] <= bank_data[left_slots_reg[CENTRE_B*SLOT_W+:SLOT_W]][CLAMP_BIT];
    end
    if (pipe_en && right_read_reg) begin
      for (row = 0; row < WIN_ROWS; row = row + 1) begin
        column_right[row*LUMA_W+:LUMA_W] <= bank_data[right_slots_reg[row*SLOT_W+:SLOT_W]][RIGHT_LSB+:LUMA_W];
      end
    end
  end

endmodule
