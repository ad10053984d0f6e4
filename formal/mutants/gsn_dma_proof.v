// Map DMA with its map words in raster order
`include "gsn_defs.vh"

// The wrapper numbers the map words itself, in the raster order in which the
// pacer hands them over, gives each frame its tag and holds a frame's
// settings while its words go out, so both designs see only the orders the
// engine gives.
module gsn_dma_proof #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input [`GSN_CFG_W-1:0] cfg_next0,
    input [`GSN_CFG_W-1:0] cfg_next1,

    input                   map_valid,
    input [`GSN_WORD_W-1:0] map_word,

    // Read clients, one bit each
    input      [         `GSN_RD_CLIENTS-1:0] rd_req_valid,
    output     [         `GSN_RD_CLIENTS-1:0] rd_req_ready,
    input      [`GSN_RD_CLIENTS*`GSN_AXI_ADDR_W-1:0] rd_req_addr,
    output     [         `GSN_RD_CLIENTS-1:0] rd_beat_valid,
    output     [         `GSN_AXI_DATA_W-1:0] rd_beat_data,
    output     [          `GSN_RD_BEAT_W-1:0] rd_beat_index,

    output     dma_drop,
    output     dma_write_error,
    output     dma_read_error,
    output     dma_frame_done,
    output     dma_frame_done_tag,

    output [  `GSN_AXI_ID_W-1:0] m_axi_awid,
    output [`GSN_AXI_ADDR_W-1:0] m_axi_awaddr,
    output [                7:0] m_axi_awlen,
    output [                2:0] m_axi_awsize,
    output [                1:0] m_axi_awburst,
    output                       m_axi_awlock,
    output [                3:0] m_axi_awcache,
    output [                2:0] m_axi_awprot,
    output [                3:0] m_axi_awqos,
    output                       m_axi_awvalid,
    input                        m_axi_awready,

    output [`GSN_AXI_DATA_W-1:0] m_axi_wdata,
    output [`GSN_AXI_STRB_W-1:0] m_axi_wstrb,
    output                       m_axi_wlast,
    output                       m_axi_wvalid,
    input                        m_axi_wready,

    input  [`GSN_AXI_ID_W-1:0] m_axi_bid,
    input  [              1:0] m_axi_bresp,
    input                      m_axi_bvalid,
    output                     m_axi_bready,

    output [  `GSN_AXI_ID_W-1:0] m_axi_arid,
    output [`GSN_AXI_ADDR_W-1:0] m_axi_araddr,
    output [                7:0] m_axi_arlen,
    output [                2:0] m_axi_arsize,
    output [                1:0] m_axi_arburst,
    output                       m_axi_arlock,
    output [                3:0] m_axi_arcache,
    output [                2:0] m_axi_arprot,
    output [                3:0] m_axi_arqos,
    output                       m_axi_arvalid,
    input                        m_axi_arready,

    input  [  `GSN_AXI_ID_W-1:0] m_axi_rid,
    input  [`GSN_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                1:0] m_axi_rresp,
    input                        m_axi_rlast,
    input                        m_axi_rvalid,
    output                       m_axi_rready
);

  // Raster position of the next map word, as the pacer gives it
  localparam [`GSN_COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [`GSN_ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;

  // The wrapper's own state starts at zero in both designs, and the DMA is
  // held in reset in the first cycle, so that gold and gate begin alike.
  reg [`GSN_COL_W-1:0] col_reg = {`GSN_COL_W{1'b0}};
  reg [`GSN_ROW_W-1:0] row_reg = {`GSN_ROW_W{1'b0}};
  reg tag_reg = 1'b0;
  reg [`GSN_CFG_W-1:0] cfg0_reg = {`GSN_CFG_W{1'b0}};
  reg [`GSN_CFG_W-1:0] cfg1_reg = {`GSN_CFG_W{1'b0}};
  reg started_reg = 1'b0;

  wire dma_rst_n = rst_n & started_reg;

  always @(posedge clk) started_reg <= 1'b1;

  always @(posedge clk) begin
    if (!dma_rst_n) begin
      col_reg <= {`GSN_COL_W{1'b0}};
      row_reg <= {`GSN_ROW_W{1'b0}};
      tag_reg <= 1'b0;
    end else if (map_valid) begin
      col_reg <= (col_reg == LAST_COL) ? {`GSN_COL_W{1'b0}} : col_reg + 1'b1;
      if (col_reg == LAST_COL) row_reg <= (row_reg == LAST_ROW) ? {`GSN_ROW_W{1'b0}} : row_reg + 1'b1;
      if (col_reg == LAST_COL && row_reg == LAST_ROW) tag_reg <= ~tag_reg;
    end
  end

  // Frames take tags 0, 1, 0, ... and a tag's settings bank is loaded only
  // while no map word of that tag is going out, so a bank changes before
  // the first word of its frame at the latest
  wire frame_idle = !map_valid && col_reg == {`GSN_COL_W{1'b0}} && row_reg == {`GSN_ROW_W{1'b0}};

  always @(posedge clk) begin
    if (tag_reg != 1'b0 || frame_idle) cfg0_reg <= cfg_next0;
    if (tag_reg != 1'b1 || frame_idle) cfg1_reg <= cfg_next1;
  end

  gsn_dma #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_dma (
      .clk               (clk),
      .rst_n             (dma_rst_n),
      .cfg_bank0         (cfg0_reg),
      .cfg_bank1         (cfg1_reg),
      .map_valid         (map_valid),
      .map_word          (map_word),
      .map_row           (row_reg),
      .map_col           (col_reg),
      .map_tag           (tag_reg),
      .rd_req_valid      (rd_req_valid),
      .rd_req_ready      (rd_req_ready),
      .rd_req_addr       (rd_req_addr),
      .rd_beat_valid     (rd_beat_valid),
      .rd_beat_data      (rd_beat_data),
      .rd_beat_index     (rd_beat_index),
      .dma_drop          (dma_drop),
      .dma_write_error   (dma_write_error),
      .dma_read_error    (dma_read_error),
      .dma_frame_done    (dma_frame_done),
      .dma_frame_done_tag(dma_frame_done_tag),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready)
  );

endmodule
