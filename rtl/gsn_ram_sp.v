// Single-port RAM, behavioral or tiled from the PDK's SRAM macros.
// A read (en high, we low) shows the word on rdata after the clock edge, and
// rdata holds through writes and idle cycles. With GSN_MACROS defined, arrays
// over 4,096 bits are built from the fakeram7 shape of least footprint, tiled
// in width and depth. DEPTH must be at least 2.
module gsn_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_MIN_BITS = 4096;
  localparam SHAPES = 9;

`ifdef GSN_MACROS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif
  localparam USE_MACROS = (MACROS_ENABLED && DEPTH * WIDTH > MACRO_MIN_BITS) ? 1 : 0;

  // Macro shapes
  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0, 1, 2, 3: shape_depth = 64;
        4:          shape_depth = 128;
        5, 6, 7:    shape_depth = 256;
        default:    shape_depth = 2048;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0:       shape_width = 21;
        1:       shape_width = 25;
        2:       shape_width = 28;
        3:       shape_width = 256;
        4:       shape_width = 64;
        5:       shape_width = 32;
        6:       shape_width = 34;
        7:       shape_width = 256;
        default: shape_width = 39;
      endcase
    end
  endfunction

  // Footprints are in 0.01 um^2 and include a 4 um channel on every side of
  // the macro, so that a few large macros win over many small ones.
  function integer shape_footprint;
    input integer shape;
    begin
      case (shape)
        0:       shape_footprint = 25939;
        1:       shape_footprint = 29554;
        2:       shape_footprint = 31682;
        3:       shape_footprint = 226050;
        4:       shape_footprint = 73171;
        5:       shape_footprint = 81800;
        6:       shape_footprint = 84650;
        7:       shape_footprint = 379500;
        default: shape_footprint = 494642;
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

      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [      BANK_W-1:0] bank;
      wire [       ROW_W-1:0] wdata_row;
      wire [  ROWS*ROW_W-1:0] tile_rdata;
      wire                    read = en & ~we;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign bank = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_whole
        assign macro_addr = addr;
        assign bank = 1'b0;
      end else begin : g_short
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign bank = 1'b0;
      end

      // Write data padding
      assign wdata_row[WIDTH-1:0] = wdata;
      if (ROW_W > WIDTH) begin : g_pad
        assign wdata_row[ROW_W-1:WIDTH] = {(ROW_W - WIDTH) {1'b0}};
      end

      // Macro tiles
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [BANK_W-1:0] ROW_BANK = row;
        wire row_en = en & (bank == ROW_BANK);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam LSB = row * ROW_W + col * MACRO_WIDTH;
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_row[col*MACRO_WIDTH+:MACRO_WIDTH];

          case (SHAPE)
            0: begin : g_tile
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            1: begin : g_tile
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            2: begin : g_tile
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            3: begin : g_tile
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            4: begin : g_tile
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            5: begin : g_tile
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            6: begin : g_tile
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            7: begin : g_tile
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
              );
            end
            default:
            begin : g_tile
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata[LSB+:MACRO_WIDTH])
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
          .read     (read),
          .bank     (bank),
          .tile_data(tile_rdata),
          .data     (rdata)
      );

    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
