// RAM with one read port and one write port, behavioral or tiled from the
// PDK's register file macros. A read shows its word on rd_data after the clock
// edge and rd_data holds while rd_en is low. A read and a write of the same
// address in one cycle are not allowed. DEPTH must be at least 2.
module gsn_ram_1r1w #(
    parameter DEPTH          = 64,
    parameter WIDTH          = 32,
    parameter MACRO_MIN_BITS = 4096
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam SHAPES = 2;

`ifdef GSN_MACROS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif
  localparam USE_MACROS = (MACROS_ENABLED && DEPTH * WIDTH > MACRO_MIN_BITS) ? 1 : 0;

  // Macro shapes
  // fakeregfile_128x64 is left out on purpose. Its M4 supply rails start
  // 0.024 um from its pin edge, closer than the 0.072 um that wide metal needs,
  // so the router cannot reach those pins without spacing violations.
  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0:       shape_depth = 32;
        default: shape_depth = 64;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0:       shape_width = 46;
        default: shape_width = 64;
      endcase
    end
  endfunction

  // Footprints are in 0.01 um^2 and include a 4 um channel on every side of
  // the macro, as in gsn_ram_sp.
  function integer shape_footprint;
    input integer shape;
    begin
      case (shape)
        0:       shape_footprint = 34918;
        default: shape_footprint = 58896;
      endcase
    end
  endfunction

  function integer best_shape;
    input integer depth;
    input integer width;
    integer shape;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      best_shape = 0;
      best_cost  = 0;
      for (shape = 0; shape < SHAPES; shape = shape + 1) begin
        tiles = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
            ((width + shape_width(shape) - 1) / shape_width(shape));
        cost = tiles * shape_footprint(shape);
        if (shape == 0 || cost < best_cost) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

  generate
    if (USE_MACROS) begin : g_macro
      localparam SHAPE = best_shape(DEPTH, WIDTH);
      localparam MACRO_DEPTH = shape_depth(SHAPE);
      localparam MACRO_WIDTH = shape_width(SHAPE);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = COLS * MACRO_WIDTH;
      localparam BANK_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [      BANK_W-1:0] wr_bank;
      wire [      BANK_W-1:0] rd_bank;
      wire [       ROW_W-1:0] wr_data_row;
      wire [  ROWS*ROW_W-1:0] tile_rd_data;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_bank = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_bank = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_whole
        assign macro_wr_addr = wr_addr;
        assign macro_rd_addr = rd_addr;
        assign wr_bank = 1'b0;
        assign rd_bank = 1'b0;
      end else begin : g_short
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_bank = 1'b0;
        assign rd_bank = 1'b0;
      end

      // Write data padding
      assign wr_data_row[WIDTH-1:0] = wr_data;
      if (ROW_W > WIDTH) begin : g_pad
        assign wr_data_row[ROW_W-1:WIDTH] = {(ROW_W - WIDTH) {1'b0}};
      end

      // Macro tiles
      // Every bit is written, so the write mask is tied high.
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [BANK_W-1:0] ROW_BANK = row;
        wire row_wr_en = wr_en & (wr_bank == ROW_BANK);
        wire row_rd_en = rd_en & (rd_bank == ROW_BANK);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam LSB = row * ROW_W + col * MACRO_WIDTH;
          wire [MACRO_WIDTH-1:0] tile_wr_data = wr_data_row[col*MACRO_WIDTH+:MACRO_WIDTH];

          case (SHAPE)
            0: begin : g_tile
              fakeregfile_32x46 u_macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rd_data[LSB+:MACRO_WIDTH])
              );
            end
            default:
            begin : g_tile
              fakeregfile_64x64 u_macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rd_data[LSB+:MACRO_WIDTH])
              );
            end
          endcase
        end
      end

      // Read side
      gsn_ram_rowpick #(
          .WIDTH (WIDTH),
          .ROWS  (ROWS),
          .ROW_W (ROW_W),
          .BANK_W(BANK_W)
      ) u_rowpick (
          .clk      (clk),
          .read     (rd_en),
          .bank     (rd_bank),
          .tile_data(tile_rd_data),
          .data     (rd_data)
      );

    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
