// Read side of a macro-tiled RAM: row pick, read mux and read data hold
module gsn_ram_rowpick #(
    parameter WIDTH  = 32,
    parameter ROWS   = 1,
    parameter ROW_W  = 32,
    parameter BANK_W = 1
) (
    input  wire                  clk,
    input  wire                  read,
    input  wire [    BANK_W-1:0] bank,
    input  wire [ROWS*ROW_W-1:0] tile_data,
    output wire [     WIDTH-1:0] data
);

  // Each group of GROUP_W data bits has its own copy of the read flag, so that
  // no flag drives more than a few dozen muxes and hold enables.
  localparam GROUP_W = 16;
  localparam GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;

  wire    [ ROWS-1:0] row_pick;
  reg     [WIDTH-1:0] hold_reg;
  reg     [WIDTH-1:0] macro_data;
  integer             row_index;
  integer             bit_index;

  // Row pick
  // The pick is held one-hot, a register per row, rather than as the bank
  // number, because each row's pick gates a whole word of the read mux.
  genvar row;
  generate
    if (ROWS > 1) begin : g_pick
      reg [ROWS-1:0] pick_reg;

      for (row = 0; row < ROWS; row = row + 1) begin : g_bank
        localparam [BANK_W-1:0] ROW_BANK = row;

        always @(posedge clk) begin
          if (read) begin
            pick_reg[row] <= (bank == ROW_BANK);
          end
        end
      end

      assign row_pick = pick_reg;
    end else begin : g_single
      wire unused_ok = &{1'b0, bank};
      assign row_pick = 1'b1;
    end
  endgenerate

  // Read mux
  always @* begin
    macro_data = {WIDTH{1'b0}};
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
      macro_data = macro_data | ({WIDTH{row_pick[row_index]}} & tile_data[row_index*ROW_W+:WIDTH]);
    end
  end

  // Read data hold
  // The macros promise nothing about their read data after a write or a cycle
  // without a read, so we keep our own copy of the last word read. The copies
  // of the read flag are kept, because synthesis joins equal registers.
  (* keep *) reg [GROUPS-1:0] read_reg;
  reg [WIDTH-1:0] read_bits;

  always @(posedge clk) begin
    read_reg <= {GROUPS{read}};
  end

  always @* begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      read_bits[bit_index] = read_reg[bit_index/GROUP_W];
    end
  end

  always @(posedge clk) begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (read_bits[bit_index]) begin
        hold_reg[bit_index] <= macro_data[bit_index];
      end
    end
  end

  assign data = (read_bits & macro_data) | (~read_bits & hold_reg);

endmodule
