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

  wire    [ ROWS-1:0] row_pick;
  reg                 read_reg;
  reg     [WIDTH-1:0] hold_reg;
  reg     [WIDTH-1:0] macro_data;
  integer             row_index;

  // Row pick
  genvar row;
  generate
    if (ROWS > 1) begin : g_pick
      reg [BANK_W-1:0] bank_reg;

      always @(posedge clk) begin
        if (read) begin
          bank_reg <= bank;
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_bank
        localparam [BANK_W-1:0] ROW_BANK = row;
        assign row_pick[row] = (bank_reg == ROW_BANK);
      end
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
  // without a read, so we keep our own copy of the last word read.
  always @(posedge clk) begin
    read_reg <= read;
    if (read_reg) begin
      hold_reg <= macro_data;
    end
  end

  assign data = read_reg ? macro_data : hold_reg;

endmodule
