// Write path properties of formal/gsn_formal_dma.sv, bound to every gsn_dma
`include "gsn_defs.vh"

module gsn_formal_dma_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`GSN_CFG_W-1:0] cfg_bank0,
    input logic [`GSN_CFG_W-1:0] cfg_bank1,
    input logic                  map_valid,
    input logic [          31:0] map_word,
    input logic [          11:0] map_row,
    input logic [          11:0] map_col,
    input logic                  map_tag,
    input logic                  dma_drop,
    input logic                  dma_frame_done,
    input logic                  dma_frame_done_tag,
    input logic [           3:0] awid,
    input logic [          31:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awlock,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic [           3:0] awqos,
    input logic                  awvalid,
    input logic                  awready,
    input logic [         127:0] wdata,
    input logic [          15:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready
);

  localparam int Slots = 4;
  localparam int Blocks = 16;
  localparam int Pitch = ((IMG_WIDTH * 4 + 63) / 64) * 64;
  localparam logic [11:0] LastCol = 12'(IMG_WIDTH - 1);
  localparam logic [11:0] LastRow = 12'(IMG_HEIGHT - 1);

  wire [`GSN_CFG_W-1:0] cfg = map_tag ? cfg_bank1 : cfg_bank0;
  wire take = map_valid && cfg[`GSN_CFG_MAP_EN];
  wire block_first = map_col[3:0] == 4'd0;
  wire block_last = map_col[3:0] == 4'd15 || map_col == LastCol;
  wire frame_last = map_row == LastRow && map_col == LastCol;
  wire [31:0] block_addr = cfg[`GSN_CFG_MAP_BASE] + 32'(map_row) * Pitch + {18'd0, map_col[11:4], 6'd0};
  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;

  // Blocks as they are reserved, one cycle behind the drop decision
  logic        took;
  logic        took_first;
  logic        took_last;
  logic        took_frame_last;
  logic        took_tag;
  logic [ 3:0] took_lane;
  logic [31:0] took_word;
  logic [31:0] took_addr;
  logic        block_stored;
  int unsigned reserved;
  int unsigned closed;
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  logic [ 1:0] beat;

  logic [31:0] block_addrs[Blocks];
  logic [31:0] block_words[Blocks][16];
  logic [15:0] block_masks[Blocks];

  wire stored_now = (took && took_first) ? !dma_drop : block_stored;
  wire keep = took && stored_now;
  wire [3:0] keep_block = 4'(took_first ? reserved : reserved - 1);
  int unsigned reserved_now;
  int unsigned closed_now;

  always_comb begin
    reserved_now = reserved + 32'(took && took_first && !dma_drop);
    closed_now   = closed + 32'(keep && took_last);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      took <= 1'b0;
      block_stored <= 1'b0;
      reserved <= 0;
      closed <= 0;
      aw_count <= 0;
      w_count <= 0;
      b_count <= 0;
      beat <= 2'd0;
    end else begin
      took <= take;
      block_stored <= stored_now;
      reserved <= reserved_now;
      closed <= closed_now;
      if (aw_fire) aw_count <= aw_count + 1;
      if (w_fire && beat == 2'd3) w_count <= w_count + 1;
      if (b_fire) b_count <= b_count + 1;
      if (w_fire) beat <= beat + 2'd1;
      if (keep) begin
        if (took_first) begin
          block_addrs[keep_block] <= took_addr;
          block_masks[keep_block] <= 16'd1 << took_lane;
        end else begin
          block_masks[keep_block] <= block_masks[keep_block] | (16'd1 << took_lane);
        end
        block_words[keep_block][took_lane] <= took_word;
      end
    end
    took_first <= block_first;
    took_last <= block_last;
    took_frame_last <= frame_last;
    took_tag <= map_tag;
    took_lane <= map_col[3:0];
    took_word <= map_word;
    took_addr <= block_addr;
  end

  // Frame targets
  logic [1:0] target_count;
  logic       target_head;
  int unsigned target_seq[2];
  logic       target_tag[2];

  wire target_push = took && took_frame_last;
  wire head_due = target_count != 2'd0 && b_count >= target_seq[target_head];
  logic past_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_count <= 2'd0;
      target_head <= 1'b0;
      past_due <= 1'b0;
    end else begin
      target_count <= target_count + 2'(target_push) - 2'(dma_frame_done);
      if (dma_frame_done) target_head <= ~target_head;
      past_due <= head_due && !dma_frame_done;
    end
    if (target_push) begin
      target_seq[target_head^target_count[0]] <= closed_now;
      target_tag[target_head^target_count[0]] <= took_tag;
    end
  end

  // Hold rules and fixed fields
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(awaddr))
  else $error("%m: AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb) && $stable(wlast))
  else $error("%m: W dropped or changed before wready");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awid == `GSN_AXI_ID_MAP && awlen == 8'd3 && awsize == 3'd4 && awburst == 2'd1 && !awlock &&
      awcache == 4'b0011 && awprot == 3'd0 && awqos == 4'd0)
  else $error("%m: AW fixed field wrong");

  // Four beats to a burst
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == (beat == 2'd3))
  else $error("%m: wlast %b on beat %0d", wlast, beat);

  // AW and W follow the closed blocks, and no block outlives its slot
  a_aw_closed :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_count < closed && closed - aw_count <= Slots)
  else $error("%m: AW %0d with %0d blocks closed", aw_count, closed);

  a_w_closed :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_count < closed && closed - w_count <= Slots)
  else $error("%m: W of burst %0d with %0d blocks closed", w_count, closed);

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_now - aw_count <= Slots && reserved_now - w_count <= Slots)
  else $error("%m: %0d blocks reserved, %0d AW and %0d W sent", reserved_now, aw_count, w_count);

  a_aw_moves :
  assert property (@(posedge clk) disable iff (!rst_n) closed != aw_count ##1 closed != aw_count |-> awvalid)
  else $error("%m: closed burst %0d waits without awvalid", aw_count);

  a_w_moves :
  assert property (@(posedge clk) disable iff (!rst_n) closed != w_count ##1 closed != w_count |-> wvalid)
  else $error("%m: closed burst %0d waits without wvalid", w_count);

  // Drops are whole blocks
  a_drop_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !took |-> !dma_drop)
  else $error("%m: drop without a word");

  a_drop_block :
  assert property (@(posedge clk) disable iff (!rst_n) took && !took_first |-> dma_drop == !block_stored)
  else $error("%m: drop decision changed inside a block");

  // Every word in its lane of its own burst, at its block's address
  a_aw_addr :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> awaddr == block_addrs[4'(aw_count)])
  else $error("%m: burst %0d to %h, its block is at %h", aw_count, awaddr, block_addrs[4'(aw_count)]);

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    wire [15:0] mask = block_masks[4'(w_count)];
    wire        lane_on = mask[{beat, 2'(lane)}];

    a_w_strobe :
    assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> wstrb[lane*4+:4] == {4{lane_on}})
    else $error("%m: burst %0d beat %0d lane %0d strobe %h", w_count, beat, lane, wstrb[lane*4+:4]);

    a_w_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        w_fire && lane_on |-> wdata[lane*32+:32] == block_words[4'(w_count)][{beat, 2'(lane)}])
    else $error("%m: burst %0d beat %0d lane %0d data %h, expected %h", w_count, beat, lane,
                wdata[lane*32+:32], block_words[4'(w_count)][{beat, 2'(lane)}]);
  end

  // Frame done after the B response of the frame's last taken burst
  a_done_after_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_frame_done |-> head_due && dma_frame_done_tag == target_tag[target_head])
  else $error("%m: frame done with %0d B responses before burst %0d", b_count, target_seq[target_head]);

  a_done_comes :
  assert property (@(posedge clk) disable iff (!rst_n) past_due && head_due |-> dma_frame_done)
  else $error("%m: frame done missing after B response %0d", b_count);


  // Run report, read by make formal-sva
  int unsigned report_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_cycles <= 0;
    end else begin
      report_cycles <= report_cycles + 1;
    end
  end

  final $display("SVA twin gsn_formal_dma_checker %m: %0d cycles, %0d W beats", report_cycles, w_count);
endmodule

bind gsn_dma gsn_formal_dma_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_formal_dma_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_bank0         (cfg_bank0),
    .cfg_bank1         (cfg_bank1),
    .map_valid         (map_valid),
    .map_word          (map_word),
    .map_row           (map_row),
    .map_col           (map_col),
    .map_tag           (map_tag),
    .dma_drop          (dma_drop),
    .dma_frame_done    (dma_frame_done),
    .dma_frame_done_tag(dma_frame_done_tag),
    .awid              (m_axi_awid),
    .awaddr            (m_axi_awaddr),
    .awlen             (m_axi_awlen),
    .awsize            (m_axi_awsize),
    .awburst           (m_axi_awburst),
    .awlock            (m_axi_awlock),
    .awcache           (m_axi_awcache),
    .awprot            (m_axi_awprot),
    .awqos             (m_axi_awqos),
    .awvalid           (m_axi_awvalid),
    .awready           (m_axi_awready),
    .wdata             (m_axi_wdata),
    .wstrb             (m_axi_wstrb),
    .wlast             (m_axi_wlast),
    .wvalid            (m_axi_wvalid),
    .wready            (m_axi_wready),
    .bvalid            (m_axi_bvalid),
    .bready            (m_axi_bready)
);
