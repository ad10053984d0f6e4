// AXI4 master: map write combining, frame-done tracking and the read clients
//
// Map words arrive in raster order, at most one a cycle, and are written
// straight into a slot of a small burst buffer, sixteen words to a slot. A slot
// is reserved at the first word of each 64-byte block, or the block is dropped
// word by word when no slot is free, so the core never waits. Full slots leave
// as four-beat INCR bursts with AW and W handled independently. A frame is done
// when the B responses have caught up with the bursts taken before its last word.
// Reads of the three clients go through gsn_dma_read on their own channels.

`include "gsn_defs.vh"

module gsn_dma #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,

    input                   map_valid,
    input [`GSN_WORD_W-1:0] map_word,
    input [ `GSN_ROW_W-1:0] map_row,
    input [ `GSN_COL_W-1:0] map_col,
    input [ `GSN_TAG_W-1:0] map_tag,

    // Read clients, one bit each
    input      [         `GSN_RD_CLIENTS-1:0] rd_req_valid,
    output     [         `GSN_RD_CLIENTS-1:0] rd_req_ready,
    input      [`GSN_RD_CLIENTS*`GSN_AXI_ADDR_W-1:0] rd_req_addr,
    output     [         `GSN_RD_CLIENTS-1:0] rd_beat_valid,
    output     [         `GSN_AXI_DATA_W-1:0] rd_beat_data,
    output     [          `GSN_RD_BEAT_W-1:0] rd_beat_index,

    output reg dma_drop,
    output reg dma_write_error,
    output reg dma_read_error,
    output reg dma_frame_done,
    output reg dma_frame_done_tag,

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

  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam WORDS = 16;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam SEQ_W = 16;
  localparam [`GSN_AXI_ADDR_W-1:0] MAP_PITCH = ((IMG_WIDTH * 4 + 63) / 64) * 64;
  localparam [`GSN_COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [`GSN_ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;

  // Fixed burst fields
  assign m_axi_awid = `GSN_AXI_ID_MAP;
  assign m_axi_awlen = {6'd0, LAST_BEAT};
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'd1;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_awqos = 4'd0;

  assign m_axi_arlen = {6'd0, LAST_BEAT};
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'd1;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;
  assign m_axi_arqos = 4'd0;

  // B channel
  reg ready_reg;
  always @(posedge clk) begin
    if (!rst_n) ready_reg <= 1'b0;
    else ready_reg <= 1'b1;
  end
  // Outputs are gated with the reset itself, so no port moves in its first cycle
  assign m_axi_bready = ready_reg & rst_n;

  // Word settings by frame tag
  wire [`GSN_CFG_W-1:0] cfg = map_tag ? cfg_bank1 : cfg_bank0;
  wire map_enabled = cfg[`GSN_CFG_MAP_EN];
  wire [`GSN_AXI_ADDR_W-1:0] map_base = cfg[`GSN_CFG_MAP_BASE];

  wire take = map_valid & map_enabled;
  wire block_first = (map_col[3:0] == 4'd0);
  wire block_last = (map_col[3:0] == 4'd15) || (map_col == LAST_COL);
  wire frame_last = (map_row == LAST_ROW) && (map_col == LAST_COL);
  wire [3:0] word_index = map_col[3:0];

  // Slot storage
  reg [`GSN_WORD_W-1:0] slot_word_reg[0:SLOTS*WORDS-1];
  reg [WORDS-1:0] slot_mask_reg[0:SLOTS-1];
  reg [`GSN_AXI_ADDR_W-1:0] slot_addr_reg[0:SLOTS-1];

  reg [SLOT_W-1:0] fill_slot_reg;
  reg [SLOT_W-1:0] aw_slot_reg;
  reg [SLOT_W-1:0] w_slot_reg;
  reg [SLOT_W:0] used_reg;
  reg [SLOT_W:0] aw_ready_count_reg;
  reg [SLOT_W:0] w_ready_count_reg;
  reg [1:0] beat_reg;
  reg filling_reg;
  reg dropping_reg;
  reg [`GSN_AXI_ADDR_W-1:0] row_offset_reg;

  reg [SEQ_W-1:0] taken_seq_reg;
  reg [SEQ_W-1:0] answered_seq_reg;
  reg [SEQ_W-1:0] target_seq_reg[0:1];
  reg target_tag_reg[0:1];
  reg [1:0] target_count_reg;
  reg target_head_reg;

  // Block start decision
  wire slot_free = (used_reg < SLOTS);
  wire reserve = take && block_first && slot_free;
  wire drop_word = take && ((block_first && !slot_free) || (!block_first && dropping_reg));
  wire store_word = take && (reserve || (!block_first && filling_reg));
  wire [SLOT_W-1:0] store_slot = fill_slot_reg;
  wire close_block = store_word && block_last;

  wire [`GSN_AXI_ADDR_W-1:0] row_offset = (map_col == {`GSN_COL_W{1'b0}}) ?
      ((map_row == {`GSN_ROW_W{1'b0}}) ? {`GSN_AXI_ADDR_W{1'b0}} : row_offset_reg + MAP_PITCH) :
      row_offset_reg;
  wire [`GSN_AXI_ADDR_W-1:0] block_addr = map_base + row_offset +
      {{(`GSN_AXI_ADDR_W - `GSN_COL_W - 2) {1'b0}}, map_col[`GSN_COL_W-1:4], 6'd0};

  // Channel handshakes
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire w_burst_done = w_fire && (beat_reg == LAST_BEAT);
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // A slot is free again once both its address and its last beat have gone.
  // AW and W run in the same slot order, so the oldest slot in use is released
  // once both sent counts are nonzero.
  reg [SLOT_W:0] aw_sent_count_reg;
  reg [SLOT_W:0] w_sent_count_reg;
  wire release_slot = (aw_sent_count_reg != 0) && (w_sent_count_reg != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_slot_reg <= {SLOT_W{1'b0}};
      filling_reg <= 1'b0;
      dropping_reg <= 1'b0;
      row_offset_reg <= {`GSN_AXI_ADDR_W{1'b0}};
      taken_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (take) row_offset_reg <= row_offset;

      if (take && block_first) begin
        filling_reg  <= slot_free && !block_last;
        dropping_reg <= !slot_free && !block_last;
      end else if (take && block_last) begin
        filling_reg  <= 1'b0;
        dropping_reg <= 1'b0;
      end

      if (close_block) begin
        fill_slot_reg <= fill_slot_reg + 1'b1;
        taken_seq_reg <= taken_seq_reg + 1'b1;
      end
    end
  end

  // Slot contents
  integer clear_index;
  always @(posedge clk) begin
    if (reserve) begin
      slot_addr_reg[store_slot] <= block_addr;
    end
    if (store_word) begin
      slot_word_reg[{store_slot, word_index}] <= map_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (clear_index = 0; clear_index < SLOTS; clear_index = clear_index + 1)
      slot_mask_reg[clear_index] <= {WORDS{1'b0}};
    end else if (store_word) begin
      if (reserve) slot_mask_reg[store_slot] <= {{(WORDS - 1) {1'b0}}, 1'b1} << word_index;
      else
        slot_mask_reg[store_slot] <= slot_mask_reg[store_slot] | ({{(WORDS - 1) {1'b0}}, 1'b1} << word_index);
    end
  end

  // Slot accounting
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {(SLOT_W + 1) {1'b0}};
      aw_ready_count_reg <= {(SLOT_W + 1) {1'b0}};
      w_ready_count_reg <= {(SLOT_W + 1) {1'b0}};
      aw_sent_count_reg <= {(SLOT_W + 1) {1'b0}};
      w_sent_count_reg <= {(SLOT_W + 1) {1'b0}};
      aw_slot_reg <= {SLOT_W{1'b0}};
      w_slot_reg <= {SLOT_W{1'b0}};
      beat_reg <= 2'd0;
    end else begin
      used_reg <= used_reg + {{SLOT_W{1'b0}}, reserve} - {{SLOT_W{1'b0}}, release_slot};
      aw_ready_count_reg <= aw_ready_count_reg + {{SLOT_W{1'b0}}, close_block} -
          {{SLOT_W{1'b0}}, aw_fire};
      w_ready_count_reg <= w_ready_count_reg + {{SLOT_W{1'b0}}, close_block} -
          {{SLOT_W{1'b0}}, w_burst_done};
      aw_sent_count_reg <= aw_sent_count_reg + {{SLOT_W{1'b0}}, aw_fire} -
          {{SLOT_W{1'b0}}, release_slot};
      w_sent_count_reg <= w_sent_count_reg + {{SLOT_W{1'b0}}, w_burst_done} -
          {{SLOT_W{1'b0}}, release_slot};
      if (aw_fire) aw_slot_reg <= aw_slot_reg + 1'b1;
      if (w_fire) beat_reg <= beat_reg + 1'b1;
      if (w_burst_done) w_slot_reg <= w_slot_reg + 1'b1;
    end
  end

  // AW channel
  reg awvalid_reg;
  reg [`GSN_AXI_ADDR_W-1:0] awaddr_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (aw_fire || !awvalid_reg) begin
      awvalid_reg <= (aw_ready_count_reg - {{SLOT_W{1'b0}}, aw_fire}) != 0;
    end
  end
  always @(*) begin
    awaddr_reg = slot_addr_reg[aw_slot_reg];
  end
  assign m_axi_awvalid = awvalid_reg & rst_n;
  assign m_axi_awaddr  = awaddr_reg;

  // W channel
  reg wvalid_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid_reg <= 1'b0;
    end else if (w_burst_done || !wvalid_reg) begin
      wvalid_reg <= (w_ready_count_reg - {{SLOT_W{1'b0}}, w_burst_done}) != 0;
    end
  end

  wire [3:0] beat_mask = slot_mask_reg[w_slot_reg][{beat_reg, 2'b00}+:4];
  assign m_axi_wvalid = wvalid_reg & rst_n;
  assign m_axi_wlast = (beat_reg == LAST_BEAT);
  wire [`GSN_AXI_DATA_W-1:0] beat_words = {
    slot_word_reg[{w_slot_reg, beat_reg, 2'd3}],
    slot_word_reg[{w_slot_reg, beat_reg, 2'd2}],
    slot_word_reg[{w_slot_reg, beat_reg, 2'd1}],
    slot_word_reg[{w_slot_reg, beat_reg, 2'd0}]
  };

  // Lanes past a row's end are driven as zero. Their slot words are never
  // written, so they would otherwise carry stale or unknown data.
  assign m_axi_wdata = beat_words & {{32{beat_mask[3]}}, {32{beat_mask[2]}}, {32{beat_mask[1]}}, {32{beat_mask[0]}}};
  assign m_axi_wstrb = {{4{beat_mask[3]}}, {4{beat_mask[2]}}, {4{beat_mask[1]}}, {4{beat_mask[0]}}};

  // Frame done targets
  always @(posedge clk) begin
    if (!rst_n) begin
      answered_seq_reg <= {SEQ_W{1'b0}};
      target_count_reg <= 2'd0;
      target_head_reg <= 1'b0;
      dma_frame_done <= 1'b0;
      dma_frame_done_tag <= 1'b0;
    end else begin
      if (b_fire) answered_seq_reg <= answered_seq_reg + 1'b1;

      dma_frame_done <= 1'b0;
      if (target_count_reg != 2'd0 && answered_seq_reg == target_seq_reg[target_head_reg]) begin
        dma_frame_done <= 1'b1;
        dma_frame_done_tag <= target_tag_reg[target_head_reg];
        target_head_reg <= ~target_head_reg;
      end

      target_count_reg <= target_count_reg + {1'b0, take && frame_last} -
          {1'b0, target_count_reg != 2'd0 && answered_seq_reg == target_seq_reg[target_head_reg]};
    end
  end

  wire target_tail = target_head_reg ^ target_count_reg[0];
  always @(posedge clk) begin
    if (take && frame_last) begin
      target_seq_reg[target_tail] <= taken_seq_reg + {{(SEQ_W - 1) {1'b0}}, close_block};
      target_tag_reg[target_tail] <= map_tag;
    end
  end

  // Event pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      dma_drop <= 1'b0;
      dma_write_error <= 1'b0;
      dma_read_error <= 1'b0;
    end else begin
      dma_drop <= drop_word;
      dma_write_error <= b_fire && (m_axi_bresp != 2'b00);
      dma_read_error <= m_axi_rvalid && m_axi_rready && (m_axi_rresp != 2'b00);
    end
  end

  // Read clients
  gsn_dma_read u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat_data (rd_beat_data),
      .rd_beat_index(rd_beat_index),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  wire unused_ok = &{1'b0, m_axi_bid, m_axi_rlast};

endmodule
