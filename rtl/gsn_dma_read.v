// AXI4 read side: client arbiter, AR register and R routing
//
// A client request is granted straight into the AR register while fewer than
// 16 bursts are open and the client is below its own limit. Each grid may have
// 2 reads open and both grids 3, and the previous map 13, so the limits add up
// to 16 and reads that the memory holds for one client never take a slot from
// another. Grid requests win over the previous map, and the two grids take
// turns. R beats are registered once and handed to the client named by RID,
// with the beat's place in its burst.

`include "gsn_defs.vh"

module gsn_dma_read (
    input clk,
    input rst_n,

    input  [                        `GSN_RD_CLIENTS-1:0] rd_req_valid,
    output [                        `GSN_RD_CLIENTS-1:0] rd_req_ready,
    input  [`GSN_RD_CLIENTS*`GSN_AXI_ADDR_W-1:0] rd_req_addr,
    output [                        `GSN_RD_CLIENTS-1:0] rd_beat_valid,
    output [                        `GSN_AXI_DATA_W-1:0] rd_beat_data,
    output [                         `GSN_RD_BEAT_W-1:0] rd_beat_index,

    output [  `GSN_AXI_ID_W-1:0] m_axi_arid,
    output [`GSN_AXI_ADDR_W-1:0] m_axi_araddr,
    output                       m_axi_arvalid,
    input                        m_axi_arready,

    input  [  `GSN_AXI_ID_W-1:0] m_axi_rid,
    input  [`GSN_AXI_DATA_W-1:0] m_axi_rdata,
    input                        m_axi_rvalid,
    output                       m_axi_rready
);

  localparam CLIENTS = `GSN_RD_CLIENTS;
  localparam ADDR_W = `GSN_AXI_ADDR_W;
  localparam ID_W = `GSN_AXI_ID_W;
  localparam BEAT_W = `GSN_RD_BEAT_W;
  localparam OPEN_W = 5;
  localparam [OPEN_W-1:0] MAX_READS = `GSN_AXI_MAX_READS;
  localparam [OPEN_W-1:0] GRID_READS = `GSN_AXI_GRID_READS;
  localparam [OPEN_W-1:0] GRID_EYE_READS = `GSN_AXI_GRID_EYE_READS;
  localparam [OPEN_W-1:0] PREV_READS = `GSN_AXI_PREV_READS;
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};
  localparam GRID_L = `GSN_RD_GRID_L;
  localparam GRID_R = `GSN_RD_GRID_R;
  localparam PREV = `GSN_RD_PREV;

  genvar client;

  reg arvalid_reg;
  reg [ID_W-1:0] arid_reg;
  reg [ADDR_W-1:0] araddr_reg;
  reg [OPEN_W-1:0] open_reg;
  reg [OPEN_W-1:0] grid_open_reg;
  reg [OPEN_W-1:0] client_open_reg[0:CLIENTS-1];
  reg right_turn_reg;

  // Arbitration
  wire ar_free = !arvalid_reg || m_axi_arready;
  wire issue_ok = rst_n && ar_free && (open_reg != MAX_READS);

  wire ask_prev = rd_req_valid[PREV] && (client_open_reg[PREV] != PREV_READS);

  // Grid cap
  wire grid_few = (grid_open_reg < GRID_READS);
  wire ask_l = rd_req_valid[GRID_L] && (client_open_reg[GRID_L] < GRID_EYE_READS) && grid_few;
  wire ask_r = rd_req_valid[GRID_R] && (client_open_reg[GRID_R] < GRID_EYE_READS) && grid_few;

  wire [CLIENTS-1:0] pick;
  assign pick[GRID_L] = ask_l && (!ask_r || !right_turn_reg);
  assign pick[GRID_R] = ask_r && (!ask_l || right_turn_reg);
  assign pick[PREV] = ask_prev && !ask_l && !ask_r;

  wire [CLIENTS-1:0] grant = pick & {CLIENTS{issue_ok}};
  wire grant_any = |grant;

  wire [ID_W-1:0] grant_id = grant[GRID_L] ? `GSN_AXI_ID_GRID_L :
      grant[GRID_R] ? `GSN_AXI_ID_GRID_R : `GSN_AXI_ID_PREV;

  wire [ADDR_W-1:0] grant_addr =
      ({ADDR_W{grant[GRID_L]}} & rd_req_addr[GRID_L*ADDR_W+:ADDR_W]) |
      ({ADDR_W{grant[GRID_R]}} & rd_req_addr[GRID_R*ADDR_W+:ADDR_W]) |
      ({ADDR_W{grant[PREV]}} & rd_req_addr[PREV*ADDR_W+:ADDR_W]);

  always @(posedge clk) begin
    if (!rst_n) right_turn_reg <= 1'b0;
    else if (grant[GRID_L]) right_turn_reg <= 1'b1;
    else if (grant[GRID_R]) right_turn_reg <= 1'b0;
  end

  // AR channel
  always @(posedge clk) begin
    if (!rst_n) arvalid_reg <= 1'b0;
    else if (ar_free) arvalid_reg <= grant_any;
  end

  always @(posedge clk) begin
    if (grant_any) begin
      arid_reg   <= grant_id;
      araddr_reg <= grant_addr;
    end
  end

  assign rd_req_ready = grant;
  assign m_axi_arvalid = arvalid_reg & rst_n;
  assign m_axi_arid = arid_reg;
  assign m_axi_araddr = araddr_reg;

  // R beats by client
  // rready is the reset alone, because every client has reserved room for
  // the bursts it asked for.
  wire r_fire = m_axi_rvalid && rst_n;

  wire [CLIENTS-1:0] r_client;
  assign r_client[GRID_L] = r_fire && (m_axi_rid == `GSN_AXI_ID_GRID_L);
  assign r_client[GRID_R] = r_fire && (m_axi_rid == `GSN_AXI_ID_GRID_R);
  assign r_client[PREV] = r_fire && (m_axi_rid == `GSN_AXI_ID_PREV);

  reg [BEAT_W-1:0] beat_reg[0:CLIENTS-1];
  wire [CLIENTS-1:0] burst_done;
  wire [CLIENTS*BEAT_W-1:0] beat_pick;

  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      assign burst_done[client] = r_client[client] && (beat_reg[client] == LAST_BEAT);
      assign beat_pick[client*BEAT_W+:BEAT_W] = {BEAT_W{r_client[client]}} & beat_reg[client];

      always @(posedge clk) begin
        if (!rst_n) beat_reg[client] <= {BEAT_W{1'b0}};
        else if (r_client[client]) beat_reg[client] <= beat_reg[client] + 1'b1;
      end

      always @(posedge clk) begin
        if (!rst_n) client_open_reg[client] <= {OPEN_W{1'b0}};
        else
          client_open_reg[client] <= client_open_reg[client] + {{(OPEN_W - 1) {1'b0}}, grant[client]} -
              {{(OPEN_W - 1) {1'b0}}, burst_done[client]};
      end
    end
  endgenerate

  wire [BEAT_W-1:0] r_index = beat_pick[GRID_L*BEAT_W+:BEAT_W] |
      beat_pick[GRID_R*BEAT_W+:BEAT_W] | beat_pick[PREV*BEAT_W+:BEAT_W];

  // Open bursts, counted from the grant to the last beat
  wire grid_grant = grant[GRID_L] || grant[GRID_R];
  wire grid_done = burst_done[GRID_L] || burst_done[GRID_R];

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= {OPEN_W{1'b0}};
      grid_open_reg <= {OPEN_W{1'b0}};
    end else begin
      open_reg <= open_reg + {{(OPEN_W - 1) {1'b0}}, grant_any} -
          {{(OPEN_W - 1) {1'b0}}, |burst_done};
      grid_open_reg <= grid_open_reg + {{(OPEN_W - 1) {1'b0}}, grid_grant} -
          {{(OPEN_W - 1) {1'b0}}, grid_done};
    end
  end

  // Beat register
  reg [CLIENTS-1:0] beat_valid_reg;
  reg [`GSN_AXI_DATA_W-1:0] beat_data_reg;
  reg [BEAT_W-1:0] beat_index_reg;

  always @(posedge clk) begin
    if (!rst_n) beat_valid_reg <= {CLIENTS{1'b0}};
    else beat_valid_reg <= r_client;
  end

  always @(posedge clk) begin
    if (r_fire) begin
      beat_data_reg  <= m_axi_rdata;
      beat_index_reg <= r_index;
    end
  end

  assign rd_beat_valid = beat_valid_reg & {CLIENTS{rst_n}};
  assign rd_beat_data = beat_data_reg;
  assign rd_beat_index = beat_index_reg;
  assign m_axi_rready = rst_n;

endmodule
