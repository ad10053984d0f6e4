// Proof harness for the map write path and the read side of gsn_dma
`include "gsn_defs.vh"

module gsn_formal_dma #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,

    input                   map_valid,
    input [`GSN_WORD_W-1:0] map_word,

    input [                         `GSN_RD_CLIENTS-1:0] rd_req_valid,
    input [`GSN_RD_CLIENTS*`GSN_AXI_ADDR_W-1:0] rd_req_addr,

    input m_axi_awready,
    input m_axi_wready,

    input [`GSN_AXI_ID_W-1:0] m_axi_bid,
    input [              1:0] m_axi_bresp,
    input                     m_axi_bvalid,

    input                       m_axi_arready,
    input [  `GSN_AXI_ID_W-1:0] m_axi_rid,
    input [`GSN_AXI_DATA_W-1:0] m_axi_rdata,
    input [                1:0] m_axi_rresp,
    input                       m_axi_rlast,
    input                       m_axi_rvalid,

    input [15:0] watch_index
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam WORD_W = `GSN_WORD_W;
  localparam ADDR_W = `GSN_AXI_ADDR_W;
  localparam SEQ_W = 16;
  localparam SLOTS = 4;
  localparam [SEQ_W-1:0] SLOT_COUNT = SLOTS;
  localparam [SEQ_W-1:0] SLOT_SPAN = 2 * SLOTS;
  localparam [SEQ_W-1:0] OPEN_LIMIT = 256;
  localparam [SEQ_W-1:0] SPAN = 2 * OPEN_LIMIT;
  localparam [ADDR_W-1:0] MAP_PITCH = ((IMG_WIDTH * 4 + 63) / 64) * 64;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [COL_W:0] WIDTH = IMG_WIDTH;

  // Raster position of the next map word
  // Frames take tags 0, 1, 0, ... from reset, as gsn_top_accept gives them.
  reg [COL_W-1:0] col_reg;
  reg [ROW_W-1:0] row_reg;
  reg tag_reg;

  wire frame_first = (col_reg == {COL_W{1'b0}}) && (row_reg == {ROW_W{1'b0}});
  wire frame_last = (col_reg == LAST_COL) && (row_reg == LAST_ROW);

  always @(posedge clk) begin
    if (!rst_n) begin
      col_reg <= {COL_W{1'b0}};
      row_reg <= {ROW_W{1'b0}};
      tag_reg <= 1'b0;
    end else if (map_valid) begin
      col_reg <= (col_reg == LAST_COL) ? {COL_W{1'b0}} : col_reg + 1'b1;
      if (col_reg == LAST_COL) row_reg <= (row_reg == LAST_ROW) ? {ROW_W{1'b0}} : row_reg + 1'b1;
      if (frame_last) tag_reg <= ~tag_reg;
    end
  end

  wire [`GSN_CFG_W-1:0] cfg = tag_reg ? cfg_bank1 : cfg_bank0;
  wire map_enabled = cfg[`GSN_CFG_MAP_EN];
  wire [ADDR_W-1:0] map_base = cfg[`GSN_CFG_MAP_BASE];

  wire m_axi_bready;
  wire m_axi_awvalid;
  wire [ADDR_W-1:0] m_axi_awaddr;
  wire [`GSN_AXI_ID_W-1:0] m_axi_awid;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_wvalid;
  wire [`GSN_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`GSN_AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire dma_drop;
  wire dma_write_error;
  wire dma_read_error;
  wire dma_frame_done;
  wire dma_frame_done_tag;
  wire [`GSN_RD_CLIENTS-1:0] rd_req_ready;
  wire [`GSN_RD_CLIENTS-1:0] rd_beat_valid;
  wire [`GSN_AXI_DATA_W-1:0] rd_beat_data;
  wire [`GSN_RD_BEAT_W-1:0] rd_beat_index;
  wire [`GSN_AXI_ID_W-1:0] m_axi_arid;
  wire [ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  wire m_axi_rready;

  gsn_dma #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_bank0         (cfg_bank0),
      .cfg_bank1         (cfg_bank1),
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

  // Channel counts
  // Bursts are numbered from reset in the order their blocks are reserved.
  // The drop pulse tells, one cycle late, whether a block got a slot.
  wire take = map_valid & map_enabled;
  wire block_first = (col_reg[3:0] == 4'd0);
  wire block_last = (col_reg[3:0] == 4'd15) || (col_reg == LAST_COL);
  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire b_fire = m_axi_bvalid & m_axi_bready;

  reg took_reg;
  reg took_first_reg;
  reg took_last_reg;
  reg block_stored_reg;
  reg [SEQ_W-1:0] reserved_reg;
  reg [SEQ_W-1:0] closed_reg;
  reg [SEQ_W-1:0] aw_count_reg;
  reg [SEQ_W-1:0] w_count_reg;
  reg [SEQ_W-1:0] b_count_reg;
  reg [SEQ_W-1:0] taken_count_reg;
  reg [1:0] beat_reg;

  wire decided = took_reg & took_first_reg;
  wire stored_now = decided ? ~dma_drop : block_stored_reg;
  wire [SEQ_W-1:0] reserved_now = reserved_reg + {{(SEQ_W - 1) {1'b0}}, decided & ~dma_drop};
  wire [SEQ_W-1:0] closed_now = closed_reg + {{(SEQ_W - 1) {1'b0}}, took_reg & took_last_reg & stored_now};
  wire w_burst_done = w_fire && (beat_reg == 2'd3);
  wire [SEQ_W-1:0] done_min = (aw_count_reg - w_count_reg <= SLOT_COUNT) ? w_count_reg : aw_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      took_reg <= 1'b0;
      block_stored_reg <= 1'b0;
      reserved_reg <= {SEQ_W{1'b0}};
      closed_reg <= {SEQ_W{1'b0}};
      aw_count_reg <= {SEQ_W{1'b0}};
      w_count_reg <= {SEQ_W{1'b0}};
      b_count_reg <= {SEQ_W{1'b0}};
      taken_count_reg <= {SEQ_W{1'b0}};
      beat_reg <= 2'd0;
    end else begin
      took_reg <= take;
      block_stored_reg <= stored_now;
      reserved_reg <= reserved_now;
      closed_reg <= closed_now;
      if (take) taken_count_reg <= taken_count_reg + 1'b1;
      if (aw_fire) aw_count_reg <= aw_count_reg + 1'b1;
      if (w_burst_done) w_count_reg <= w_count_reg + 1'b1;
      if (b_fire) b_count_reg <= b_count_reg + 1'b1;
      if (w_fire) beat_reg <= beat_reg + 1'b1;
    end
    took_first_reg <= block_first;
    took_last_reg <= block_last;
  end

  // Frame targets
  // A frame is done once the B responses reach the bursts closed up to its
  // last word. Two frames at most wait, because a third is not accepted. The
  // last word of a frame is never the first of its block (W mod 16 is not 1),
  // so whether it closes a burst is known in its own cycle.
  reg [1:0] target_count_reg;
  reg target_head_reg;
  reg [SEQ_W-1:0] target_seq_reg[0:1];
  reg target_tag_reg[0:1];

  wire target_push = take & frame_last;
  wire target_slot = target_head_reg ^ target_count_reg[0];
  wire [SEQ_W-1:0] head_seq = target_seq_reg[target_head_reg];
  wire head_tag = target_tag_reg[target_head_reg];
  wire head_due = (target_count_reg != 2'd0) && (b_count_reg - head_seq < SPAN);

  always @(posedge clk) begin
    if (!rst_n) begin
      target_count_reg <= 2'd0;
      target_head_reg <= 1'b0;
    end else begin
      target_count_reg <= target_count_reg + {1'b0, target_push} - {1'b0, dma_frame_done};
      if (dma_frame_done) target_head_reg <= ~target_head_reg;
    end
    if (target_push) begin
      target_seq_reg[target_slot] <= closed_now + {{(SEQ_W - 1) {1'b0}}, stored_now};
      target_tag_reg[target_slot] <= tag_reg;
    end
  end

  if (IMG_WIDTH % 16 == 1) begin : g_width_check
    $error("gsn_formal_dma: a row that ends on a block's first word is not modelled");
  end

  // Watched word
  // The word taken with number watch_index must reach its own lane of its own
  // burst, with the address of its block on that burst's AW. The number is
  // taken modulo 2^16, and a later word with it is watched only once the
  // earlier one is through.
  reg watch_pending_reg;
  reg watch_aw_reg;
  reg watch_w_reg;
  reg [SEQ_W-1:0] watch_block_reg;
  reg [3:0] watch_lane_reg;
  reg [COL_W-1:0] watch_base_col_reg;
  reg [WORD_W-1:0] watch_word_reg;
  reg [ADDR_W-1:0] watch_addr_reg;

  wire watch_busy = watch_pending_reg | watch_aw_reg | watch_w_reg;
  wire watch_take = take && (taken_count_reg == watch_index) && !watch_busy;
  wire watch_kept = watch_pending_reg && !dma_drop;
  wire [ADDR_W-1:0] expected_addr = map_base + row_reg * MAP_PITCH +
      {{(ADDR_W - COL_W - 2) {1'b0}}, col_reg[COL_W-1:4], 6'd0};
  wire watch_burst = watch_w_reg && (w_count_reg == watch_block_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_pending_reg <= 1'b0;
      watch_aw_reg <= 1'b0;
      watch_w_reg <= 1'b0;
    end else begin
      watch_pending_reg <= watch_take && block_first;
      if (watch_kept || (watch_take && !block_first && stored_now)) begin
        watch_aw_reg <= 1'b1;
        watch_w_reg  <= 1'b1;
      end
      if (aw_fire && aw_count_reg == watch_block_reg) watch_aw_reg <= 1'b0;
      if (w_burst_done && watch_burst) watch_w_reg <= 1'b0;
    end
    if (watch_take) begin
      watch_block_reg <= block_first ? reserved_now : reserved_now - 1'b1;
      watch_lane_reg <= col_reg[3:0];
      watch_base_col_reg <= {col_reg[COL_W-1:4], 4'd0};
      watch_word_reg <= map_word;
      watch_addr_reg <= expected_addr;
    end
  end


  // Read side
  // The memory keeps, per ID, the bursts whose AR has gone and the beat it
  // returns next. The clients keep the bursts granted and not yet handed back.
  localparam OPEN_W = 6;
  localparam [OPEN_W-1:0] MAX_READS = `GSN_AXI_MAX_READS;
  localparam [OPEN_W-1:0] GRID_READS = `GSN_AXI_GRID_READS;
  localparam [OPEN_W-1:0] GRID_EYE_READS = `GSN_AXI_GRID_EYE_READS;
  localparam [OPEN_W-1:0] PREV_READS = `GSN_AXI_PREV_READS;
  localparam GRID_L = `GSN_RD_GRID_L;
  localparam GRID_R = `GSN_RD_GRID_R;
  localparam PREV = `GSN_RD_PREV;

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire [1:0] rid_index = m_axi_rid[1:0];
  wire rid_known = (m_axi_rid >= 4'd1) && (m_axi_rid <= 4'd3);

  reg [OPEN_W-1:0] mem_open_reg[1:3];
  reg [1:0] mem_beat_reg[1:3];
  reg [OPEN_W-1:0] client_open_reg[0:2];
  reg [1:0] client_beat_reg[0:2];
  reg ar_pending_reg;
  reg [`GSN_AXI_ID_W-1:0] ar_pending_id_reg;
  reg [ADDR_W-1:0] ar_pending_addr_reg;
  reg last_left_reg;

  wire grant_any = |rd_req_ready;
  wire [`GSN_AXI_ID_W-1:0] grant_id = rd_req_ready[GRID_L] ? `GSN_AXI_ID_GRID_L :
      rd_req_ready[GRID_R] ? `GSN_AXI_ID_GRID_R : `GSN_AXI_ID_PREV;
  wire [ADDR_W-1:0] grant_addr = rd_req_ready[GRID_L] ? rd_req_addr[GRID_L*ADDR_W+:ADDR_W] :
      rd_req_ready[GRID_R] ? rd_req_addr[GRID_R*ADDR_W+:ADDR_W] : rd_req_addr[PREV*ADDR_W+:ADDR_W];

  wire [1:0] r_beat = mem_beat_reg[rid_index];
  wire r_last = r_fire && (r_beat == 2'd3);
  wire [OPEN_W-1:0] mem_open_total = mem_open_reg[1] + mem_open_reg[2] + mem_open_reg[3];
  wire [OPEN_W-1:0] client_open_total = client_open_reg[0] + client_open_reg[1] + client_open_reg[2];

  integer id;
  integer client;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 1; id < 4; id = id + 1) begin
        mem_open_reg[id] <= {OPEN_W{1'b0}};
        mem_beat_reg[id] <= 2'd0;
      end
      for (client = 0; client < 3; client = client + 1) begin
        client_open_reg[client] <= {OPEN_W{1'b0}};
        client_beat_reg[client] <= 2'd0;
      end
      ar_pending_reg <= 1'b0;
      last_left_reg <= 1'b0;
    end else begin
      for (id = 1; id < 4; id = id + 1) begin
        mem_open_reg[id] <= mem_open_reg[id] + {{(OPEN_W - 1) {1'b0}}, ar_fire && m_axi_arid == id} -
            {{(OPEN_W - 1) {1'b0}}, r_last && m_axi_rid == id};
        if (r_fire && m_axi_rid == id) mem_beat_reg[id] <= mem_beat_reg[id] + 1'b1;
      end
      for (client = 0; client < 3; client = client + 1) begin
        client_open_reg[client] <= client_open_reg[client] +
            {{(OPEN_W - 1) {1'b0}}, rd_req_valid[client] && rd_req_ready[client]} -
            {{(OPEN_W - 1) {1'b0}}, rd_beat_valid[client] && client_beat_reg[client] == 2'd3};
        if (rd_beat_valid[client]) client_beat_reg[client] <= client_beat_reg[client] + 1'b1;
      end
      if (grant_any) ar_pending_reg <= 1'b1;
      else if (ar_fire) ar_pending_reg <= 1'b0;
      if (rd_req_ready[GRID_L]) last_left_reg <= 1'b1;
      if (rd_req_ready[GRID_R]) last_left_reg <= 1'b0;
    end
    if (grant_any) begin
      ar_pending_id_reg <= grant_id;
      ar_pending_addr_reg <= grant_addr;
    end
  end

  // R beat of the previous cycle
  reg past_r_fire_reg;
  reg [`GSN_AXI_ID_W-1:0] past_rid_reg;
  reg [`GSN_AXI_DATA_W-1:0] past_rdata_reg;
  reg [1:0] past_r_beat_reg;
  reg past_arvalid_reg;
  reg past_arready_reg;
  reg [`GSN_AXI_ID_W-1:0] past_arid_reg;
  reg [ADDR_W-1:0] past_araddr_reg;
  reg [`GSN_RD_CLIENTS-1:0] past_req_valid_reg;
  reg [`GSN_RD_CLIENTS-1:0] past_req_ready_reg;
  reg [`GSN_RD_CLIENTS*ADDR_W-1:0] past_req_addr_reg;

  always @(posedge clk) begin
    past_r_fire_reg <= r_fire;
    past_rid_reg <= m_axi_rid;
    past_rdata_reg <= m_axi_rdata;
    past_r_beat_reg <= r_beat;
    past_arvalid_reg <= m_axi_arvalid;
    past_arready_reg <= m_axi_arready;
    past_arid_reg <= m_axi_arid;
    past_araddr_reg <= m_axi_araddr;
    past_req_valid_reg <= rd_req_valid;
    past_req_ready_reg <= rd_req_ready;
    past_req_addr_reg <= rd_req_addr;
  end

  wire [`GSN_RD_CLIENTS-1:0] past_client;
  assign past_client[GRID_L] = past_r_fire_reg && (past_rid_reg == `GSN_AXI_ID_GRID_L);
  assign past_client[GRID_R] = past_r_fire_reg && (past_rid_reg == `GSN_AXI_ID_GRID_R);
  assign past_client[PREV] = past_r_fire_reg && (past_rid_reg == `GSN_AXI_ID_PREV);

  // Environment
  reg started_reg = 1'b0;
  reg [15:0] watch_index_reg;
  reg [`GSN_CFG_W-1:0] cfg_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watch_index_reg <= watch_index;
    cfg_reg <= cfg;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (started_reg) assume (watch_index == watch_index_reg);

    // A frame's bank holds still while its words pass, and bases are 64-byte aligned
    if (started_reg && !frame_first) assume (cfg[`GSN_CFG_MAP_EN] == cfg_reg[`GSN_CFG_MAP_EN]);
    if (started_reg && !frame_first) assume (cfg[`GSN_CFG_MAP_BASE] == cfg_reg[`GSN_CFG_MAP_BASE]);
    assume (map_base[5:0] == 6'd0);

    // A frame starts with at most one earlier frame waiting
    if (map_valid && frame_first) assume (target_count_reg <= 2'd1);

    // B only for a burst whose address and data have both gone, and at most
    // 256 bursts waiting for B
    if (m_axi_bvalid) assume (b_count_reg != done_min);
    if (aw_count_reg - b_count_reg >= OPEN_LIMIT) assume (!m_axi_awready);
    if (w_count_reg - b_count_reg >= OPEN_LIMIT) assume (!m_axi_wready);

    // The cover tasks run one side at a time, since a search as deep as the
    // write covers over both sides takes several times as long.
`ifdef GSN_FORMAL_READS_IDLE
    assume (rd_req_valid == 3'd0);
`endif
`ifdef GSN_FORMAL_WRITES_IDLE
    assume (!map_valid);
`endif

    // Request addresses are 64-byte aligned
    for (client = 0; client < 3; client = client + 1) assume (rd_req_addr[client*ADDR_W+:6] == 6'd0);

    // R only for a burst whose AR has gone, with rlast on its fourth beat,
    // and nothing from the memory in reset
    if (m_axi_rvalid) assume (rid_known && mem_open_reg[rid_index] != {OPEN_W{1'b0}});
    if (m_axi_rvalid) assume (m_axi_rlast == (r_beat == 2'd3));
    if (!rst_n) assume (!m_axi_rvalid);
  end

  // Previous cycle
  reg past_rst_n_reg = 1'b0;
  reg past_awvalid_reg;
  reg past_awready_reg;
  reg [ADDR_W-1:0] past_awaddr_reg;
  reg past_wvalid_reg;
  reg past_wready_reg;
  reg [`GSN_AXI_DATA_W-1:0] past_wdata_reg;
  reg [`GSN_AXI_STRB_W-1:0] past_wstrb_reg;
  reg past_wlast_reg;
  reg past_aw_wait_reg;
  reg past_w_wait_reg;
  reg past_due_reg;

  always @(posedge clk) begin
    past_rst_n_reg <= rst_n;
    past_awvalid_reg <= m_axi_awvalid;
    past_awready_reg <= m_axi_awready;
    past_awaddr_reg <= m_axi_awaddr;
    past_wvalid_reg <= m_axi_wvalid;
    past_wready_reg <= m_axi_wready;
    past_wdata_reg <= m_axi_wdata;
    past_wstrb_reg <= m_axi_wstrb;
    past_wlast_reg <= m_axi_wlast;
    past_aw_wait_reg <= (closed_reg != aw_count_reg);
    past_w_wait_reg <= (closed_reg != w_count_reg);
    past_due_reg <= head_due && !dma_frame_done;
  end

  wire running = started_reg && past_rst_n_reg && rst_n;
  wire aw_hold = running && past_awvalid_reg && !past_awready_reg;
  wire w_hold = running && past_wvalid_reg && !past_wready_reg;
  wire ar_read_hold = running && past_arvalid_reg && !past_arready_reg;

  // Clients hold a request and its address until granted
  always @(*) begin
    if (running) begin
      assume ((past_req_valid_reg & ~past_req_ready_reg & ~rd_req_valid) == 3'd0);
      for (client = 0; client < 3; client = client + 1)
        if (past_req_valid_reg[client] && !past_req_ready_reg[client])
          assume (rd_req_addr[client*ADDR_W+:ADDR_W] == past_req_addr_reg[client*ADDR_W+:ADDR_W]);
    end
  end

  integer lane;

  // Reads per client from the grant to the last R beat
  wire [OPEN_W-1:0] held_l = mem_open_reg[1] +
      {{(OPEN_W - 1) {1'b0}}, ar_pending_reg && ar_pending_id_reg == `GSN_AXI_ID_GRID_L};
  wire [OPEN_W-1:0] held_r = mem_open_reg[2] +
      {{(OPEN_W - 1) {1'b0}}, ar_pending_reg && ar_pending_id_reg == `GSN_AXI_ID_GRID_R};
  wire [OPEN_W-1:0] held_p = mem_open_reg[3] +
      {{(OPEN_W - 1) {1'b0}}, ar_pending_reg && ar_pending_id_reg == `GSN_AXI_ID_PREV};
  wire [OPEN_W-1:0] grid_held = held_l + held_r;
  wire [OPEN_W-1:0] reads_held = grid_held + held_p;

  // Which clients may go, by their limits and the grid cap
  wire cap_l = (held_l < GRID_EYE_READS) && (grid_held < GRID_READS);
  wire cap_r = (held_r < GRID_EYE_READS) && (grid_held < GRID_READS);
  wire may_l = rd_req_valid[GRID_L] && cap_l;
  wire may_r = rd_req_valid[GRID_R] && cap_r;
  wire may_p = rd_req_valid[PREV] && (held_p < PREV_READS);

  // Properties
  always @(*) begin
    if (running) begin
      // Hold rules
      if (aw_hold) assert (m_axi_awvalid);
      if (aw_hold) assert (m_axi_awaddr == past_awaddr_reg);
      if (w_hold) assert (m_axi_wvalid);
      if (w_hold) assert (m_axi_wdata == past_wdata_reg);
      if (w_hold) assert (m_axi_wstrb == past_wstrb_reg);
      if (w_hold) assert (m_axi_wlast == past_wlast_reg);

      // Fixed fields
      if (m_axi_awvalid) assert (m_axi_awid == `GSN_AXI_ID_MAP);
      if (m_axi_awvalid) assert (m_axi_awlen == 8'd3);
      if (m_axi_awvalid) assert (m_axi_awsize == 3'd4);
      if (m_axi_awvalid) assert (m_axi_awburst == 2'd1);
      if (m_axi_awvalid) assert (m_axi_awlock == 1'b0);
      if (m_axi_awvalid) assert (m_axi_awcache == 4'b0011);
      if (m_axi_awvalid) assert (m_axi_awprot == 3'd0);
      if (m_axi_awvalid) assert (m_axi_awqos == 4'd0);

      // Four beats to a burst
      if (m_axi_wvalid) assert (m_axi_wlast == (beat_reg == 2'd3));

      // AW and W follow the closed blocks, and no block outlives its slot
      if (aw_fire) assert (closed_reg - aw_count_reg - 1'b1 < SLOT_COUNT);
      if (w_fire) assert (closed_reg - w_count_reg - 1'b1 < SLOT_COUNT);
      assert (reserved_now - aw_count_reg <= SLOT_COUNT);
      assert (reserved_now - w_count_reg <= SLOT_COUNT);
      if (past_aw_wait_reg && closed_reg != aw_count_reg) assert (m_axi_awvalid);
      if (past_w_wait_reg && closed_reg != w_count_reg) assert (m_axi_wvalid);

      // Drops
      if (!took_reg) assert (!dma_drop);
      if (took_reg && !took_first_reg) assert (dma_drop == !block_stored_reg);

      // Watched word
      if (aw_fire && watch_aw_reg && aw_count_reg == watch_block_reg)
        assert (m_axi_awaddr == watch_addr_reg);
      if (w_fire && watch_burst && beat_reg == watch_lane_reg[3:2])
        assert (m_axi_wdata[watch_lane_reg[1:0]*WORD_W+:WORD_W] == watch_word_reg);
      if (w_fire && watch_burst)
        for (lane = 0; lane < 4; lane = lane + 1)
          assert (m_axi_wstrb[lane*4+:4] ==
              ((watch_base_col_reg + beat_reg * 4 + lane < WIDTH) ? 4'hF : 4'h0));

      // Frame done
      if (dma_frame_done) assert (target_count_reg != 2'd0);
      if (dma_frame_done) assert (head_due);
      if (dma_frame_done) assert (dma_frame_done_tag == head_tag);
      if (past_due_reg && head_due) assert (dma_frame_done);

      // Read limit, counted at the port and from the grants
      assert (mem_open_total <= MAX_READS);
      assert (client_open_total <= MAX_READS);
      assert (reads_held <= MAX_READS);
      assert (held_l <= GRID_EYE_READS);
      assert (held_r <= GRID_EYE_READS);
      assert (grid_held <= GRID_READS);
      assert (held_p <= PREV_READS);
      assert (m_axi_rready);

      // AR hold rule, fixed fields, and every grant on AR with its address
      if (ar_read_hold) assert (m_axi_arvalid);
      if (ar_read_hold) assert (m_axi_araddr == past_araddr_reg);
      if (ar_read_hold) assert (m_axi_arid == past_arid_reg);
      if (m_axi_arvalid) assert (m_axi_arlen == 8'd3);
      if (m_axi_arvalid) assert (m_axi_arsize == 3'd4);
      if (m_axi_arvalid) assert (m_axi_arburst == 2'd1);
      if (m_axi_arvalid) assert (m_axi_arlock == 1'b0);
      if (m_axi_arvalid) assert (m_axi_arcache == 4'b0011);
      if (m_axi_arvalid) assert (m_axi_arprot == 3'd0);
      if (m_axi_arvalid) assert (m_axi_arqos == 4'd0);
      assert (m_axi_arvalid == ar_pending_reg);
      if (m_axi_arvalid) assert (m_axi_arid == ar_pending_id_reg);
      if (m_axi_arvalid) assert (m_axi_araddr == ar_pending_addr_reg);

      // Arbitration
      assert ((rd_req_ready & ~rd_req_valid) == 3'd0);
      assert ((rd_req_ready & (rd_req_ready - 1'b1)) == 3'd0);
      if (rd_req_ready[PREV]) assert (held_p < PREV_READS);
      if (rd_req_ready[PREV]) assert (!may_l && !may_r);
      if (rd_req_ready[GRID_L]) assert (cap_l);
      if (rd_req_ready[GRID_R]) assert (cap_r);
      if (may_l && may_r && last_left_reg) assert (!rd_req_ready[GRID_L]);
      if (may_l && may_r && !last_left_reg) assert (!rd_req_ready[GRID_R]);
      if ((may_l || may_r || may_p) && (!m_axi_arvalid || m_axi_arready) && reads_held < MAX_READS)
        assert (grant_any);

      // Every R beat handed on in the next cycle to the client of its ID, as
      // the beat of that client's burst it is, and only to a client with a
      // burst open
      assert (rd_beat_valid == past_client);
      if (past_r_fire_reg) assert (rd_beat_data == past_rdata_reg);
      if (past_r_fire_reg) assert (rd_beat_index == past_r_beat_reg);
      for (client = 0; client < 3; client = client + 1)
        if (rd_beat_valid[client]) assert (client_open_reg[client] != {OPEN_W{1'b0}});
      for (client = 0; client < 3; client = client + 1)
        if (rd_beat_valid[client]) assert (rd_beat_index == client_beat_reg[client]);
    end

    // Reset
    if (started_reg && !rst_n) begin
      assert (rd_req_ready == 3'd0);
      assert (!m_axi_arvalid);
      assert (!m_axi_rready);
      assert (rd_beat_valid == 3'd0);
    end
  end

  // Reachability
  always @(*) begin
    if (running) begin
`ifndef GSN_FORMAL_WRITES_IDLE
      cover (w_fire && watch_burst && beat_reg == watch_lane_reg[3:2] && watch_lane_reg == 4'd5);
      cover (aw_fire && watch_aw_reg && aw_count_reg == watch_block_reg && w_count_reg == watch_block_reg);
      cover (b_fire && b_count_reg == 16'd1);
      cover (dma_drop);
      cover (reserved_now - w_count_reg == SLOT_COUNT && aw_count_reg - w_count_reg == SLOT_COUNT - 1'b1);
`endif
`ifndef GSN_FORMAL_READS_IDLE
      cover (client_open_total == MAX_READS && rd_req_valid != 3'd0);
      cover (rd_beat_valid[PREV] && rd_beat_index == 2'd3);
      cover (rd_req_ready[GRID_R] && rd_req_valid[GRID_L] && past_req_ready_reg[GRID_L]);
      cover (rd_req_ready[PREV] && rd_req_valid[GRID_L] && rd_req_valid[GRID_R]);
      cover (rd_req_ready[GRID_R] && rd_req_valid[GRID_L] && held_l == GRID_EYE_READS && may_p);
      cover (rd_req_ready[PREV] && rd_req_valid[GRID_L] && held_l == GRID_EYE_READS);
      cover (rd_req_ready[GRID_L] && held_r == GRID_EYE_READS - 1'b1 && grid_held == GRID_READS - 1'b1);
      cover (rd_req_ready[PREV] && rd_req_valid[GRID_L] && rd_req_valid[GRID_R] && grid_held == GRID_READS);
      cover (rd_req_ready[GRID_L] && rd_req_valid[PREV] && held_p == PREV_READS);
`endif
    end
  end

  // Invariants for the induction
  wire mid_block = (col_reg[3:0] != 4'd0);
  wire open_stored = mid_block && map_enabled && stored_now;
  wire [2:0] aw_waiting = closed_now[2:0] - aw_count_reg[2:0];
  wire [2:0] w_waiting = closed_now[2:0] - w_count_reg[2:0];
  wire [SEQ_W-1:0] released = aw_count_reg - {{(SEQ_W - 3) {1'b0}}, u_dma.aw_sent_count_reg};
  wire [ROW_W-1:0] offset_row = (col_reg == {COL_W{1'b0}}) ? row_reg - 1'b1 : row_reg;
  wire [1:0] watch_slot = watch_block_reg[1:0];
  wire watch_data_held = (watch_pending_reg && !dma_drop) ||
      (watch_w_reg && !(watch_burst && beat_reg > watch_lane_reg[3:2]));
  wire watch_addr_held = (watch_pending_reg && !dma_drop) || watch_aw_reg;
  wire watch_closed = (closed_now - watch_block_reg - 1'b1 < SPAN);
  wire [15:0] closed_mask = (watch_base_col_reg + 16 <= IMG_WIDTH) ? 16'hFFFF :
      ((16'd1 << (WIDTH - watch_base_col_reg)) - 1'b1);
  wire [15:0] open_mask = (16'd1 << col_reg[3:0]) - 1'b1;
  wire dma_head = u_dma.target_head_reg;
  wire [1:0] dma_count = u_dma.target_count_reg;

  integer slot;

  always @(*) begin
    if (started_reg && rst_n) begin
      assert (u_dma.taken_seq_reg == closed_now);
      assert (u_dma.answered_seq_reg == b_count_reg);
      assert (u_dma.fill_slot_reg == closed_now[1:0]);
      assert (u_dma.aw_slot_reg == aw_count_reg[1:0]);
      assert (u_dma.w_slot_reg == w_count_reg[1:0]);
      assert (u_dma.beat_reg == beat_reg);
      assert (u_dma.aw_ready_count_reg == aw_waiting);
      assert (u_dma.w_ready_count_reg == w_waiting);
      assert (closed_now - aw_count_reg <= SLOT_COUNT);
      assert (closed_now - w_count_reg <= SLOT_COUNT);
      assert (u_dma.awvalid_reg == (closed_reg != aw_count_reg));
      assert (u_dma.wvalid_reg == (closed_reg != w_count_reg));
      assert (reserved_now - closed_now == {{(SEQ_W - 1) {1'b0}}, open_stored});
      assert ({{(SEQ_W - 3) {1'b0}}, u_dma.used_reg} == reserved_now - released);
      assert (w_count_reg - {{(SEQ_W - 3) {1'b0}}, u_dma.w_sent_count_reg} == released);
      assert (u_dma.used_reg <= 3'd4);
      assert (u_dma.aw_sent_count_reg <= 3'd4);
      assert (u_dma.w_sent_count_reg <= 3'd4);
      assert (u_dma.aw_sent_count_reg <= 3'd1 || u_dma.w_sent_count_reg <= 3'd1);
      assert (aw_count_reg - b_count_reg <= OPEN_LIMIT);
      assert (w_count_reg - b_count_reg <= OPEN_LIMIT);
      assert (done_min - b_count_reg <= OPEN_LIMIT);
      assert (aw_count_reg - w_count_reg + SLOT_COUNT <= SLOT_SPAN);
      assert (u_dma.filling_reg == open_stored);
      if (open_stored) assert (u_dma.slot_mask_reg[closed_now[1:0]] == open_mask);
      if (open_stored) assert (u_dma.slot_addr_reg[closed_now[1:0]] == expected_addr);
      assert (u_dma.dropping_reg == (mid_block && map_enabled && !stored_now));
      if (map_enabled && !frame_first) assert (u_dma.row_offset_reg == offset_row * MAP_PITCH);
      assert (col_reg <= LAST_COL);
      assert (row_reg <= LAST_ROW);

      // Frame targets, the model one done pulse behind
      assert (target_count_reg == dma_count + {1'b0, dma_frame_done});
      assert (target_head_reg == (dma_head ^ dma_frame_done));
      assert (target_count_reg <= 2'd2);
      if (!frame_first) assert (target_count_reg <= 2'd1);
      if ((frame_first || !map_enabled) && target_count_reg != 2'd0)
        assert (target_seq_reg[target_head_reg ^ !target_count_reg[0]] == closed_now);
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if ((dma_count != 2'd0 && slot == dma_head) || (dma_count == 2'd2)) begin
          assert (u_dma.target_seq_reg[slot] == target_seq_reg[slot]);
          assert (u_dma.target_tag_reg[slot] == target_tag_reg[slot]);
          assert (closed_now - target_seq_reg[slot] < SPAN);
        end
      end
      if (dma_count != 2'd0) assert (target_seq_reg[dma_head] - b_count_reg < SPAN);
      if (dma_count == 2'd2) assert (target_seq_reg[!dma_head] - target_seq_reg[dma_head] < SPAN);
      if (dma_frame_done && dma_count != 2'd0)
        assert (target_seq_reg[dma_head] - target_seq_reg[!dma_head] < SPAN);

      // Watched word in its slot
      if (watch_pending_reg) assert (watch_block_reg == reserved_reg);
      if (watch_aw_reg) assert (watch_block_reg - aw_count_reg < SLOT_COUNT);
      if (watch_w_reg) assert (watch_block_reg - w_count_reg < SLOT_COUNT);
      if (watch_aw_reg || watch_w_reg) assert (reserved_now - watch_block_reg - 1'b1 < SLOT_COUNT);
      if (watch_pending_reg || watch_aw_reg || watch_w_reg) assert (watch_block_reg - b_count_reg < SPAN);
      if (watch_data_held) assert (u_dma.slot_word_reg[{watch_slot, watch_lane_reg}] == watch_word_reg);
      if (watch_data_held || watch_w_reg) begin
        if (watch_closed) assert (u_dma.slot_mask_reg[watch_slot] == closed_mask);
        if (!watch_closed) assert (u_dma.slot_mask_reg[watch_slot] == open_mask);
        if (!watch_closed) assert (watch_block_reg == closed_now);
        if (!watch_closed) assert (watch_base_col_reg == {col_reg[COL_W-1:4], 4'd0});
        if (!watch_closed) assert (watch_lane_reg < col_reg[3:0]);
      end
      if (watch_w_reg && watch_closed) assert (watch_base_col_reg + watch_lane_reg < WIDTH);
      if (watch_addr_held) assert (u_dma.slot_addr_reg[watch_slot] == watch_addr_reg);
      if (watch_pending_reg) assert (watch_lane_reg == 4'd0);
      if (watch_busy) assert (watch_base_col_reg[3:0] == 4'd0);
      if (watch_busy) assert (watch_base_col_reg + watch_lane_reg <= LAST_COL);
      if (watch_pending_reg) assert (!watch_aw_reg && !watch_w_reg);

      // Read side
      assert (u_dma.u_read.open_reg == {4'd0, ar_pending_reg} + mem_open_total);
      assert (u_dma.u_read.arvalid_reg == ar_pending_reg);
      if (ar_pending_reg) assert (u_dma.u_read.arid_reg == ar_pending_id_reg);
      if (ar_pending_reg) assert (u_dma.u_read.araddr_reg == ar_pending_addr_reg);
      if (ar_pending_reg) assert (ar_pending_id_reg >= 4'd1 && ar_pending_id_reg <= 4'd3);
      assert (u_dma.u_read.right_turn_reg == last_left_reg);
      assert (u_dma.u_read.grid_open_reg == grid_held);
      assert (u_dma.u_read.client_open_reg[GRID_L] == held_l);
      assert (u_dma.u_read.client_open_reg[GRID_R] == held_r);
      assert (u_dma.u_read.client_open_reg[PREV] == held_p);
      assert (mem_open_total + {5'd0, ar_pending_reg} <= MAX_READS);
      for (id = 1; id < 4; id = id + 1) begin
        assert (u_dma.u_read.beat_reg[id-1] == mem_beat_reg[id]);
        assert (client_open_reg[id-1] == mem_open_reg[id] +
            {5'd0, ar_pending_reg && ar_pending_id_reg == id} +
            {5'd0, past_client[id-1] && past_r_beat_reg == 2'd3});
        assert (client_beat_reg[id-1] == mem_beat_reg[id] - {1'b0, past_client[id-1]});
        if (mem_beat_reg[id] != 2'd0) assert (mem_open_reg[id] != {OPEN_W{1'b0}});
        assert (mem_open_reg[id] <= MAX_READS);
      end
      if (past_r_fire_reg) assert (past_rid_reg >= 4'd1 && past_rid_reg <= 4'd3);
      if (past_r_fire_reg) assert (past_r_beat_reg == mem_beat_reg[past_rid_reg[1:0]] - 1'b1);
      assert (u_dma.u_read.beat_valid_reg == past_client);
      if (past_r_fire_reg) assert (u_dma.u_read.beat_data_reg == past_rdata_reg);
      if (past_r_fire_reg) assert (u_dma.u_read.beat_index_reg == past_r_beat_reg);
    end
  end

endmodule
