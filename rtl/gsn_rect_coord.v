`include "gsn_defs.vh"

// Source coordinates of a rectified row, one sample every enabled cycle.
// With a grid we first interpolate each node column vertically for the row,
// exactly, and then step along the row by the difference of two neighbouring
// columns, which gives the bilinear products of the specification without a
// multiply per pixel. The first two node columns of the next row are worked
// out while the row before walks, so a row can start in the cycle that issues
// the last column of the row before and follow it without a gap.
module gsn_rect_coord #(
    parameter IMG_WIDTH = `GSN_IMG_WIDTH,
    parameter COORD_W   = 27,
    parameter SLOT_W    = 3
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  pipe_en,
    input  wire                  start,
    input  wire                  next_valid,
    input  wire [`GSN_ROW_W-1:0] start_row,
    input  wire                  start_tag,
    input  wire                  start_identity,
    input  wire                  start_plain,
    input  wire [    SLOT_W-1:0] start_top_slot,
    input  wire [    SLOT_W-1:0] start_bottom_slot,
    input  wire [  `GSN_ROW_W:0] start_floor,
    input  wire [             5:0] start_slot_base,
    input  wire                  start_flag,
    output wire                  start_ready,
    output wire                  node_rd_en,
    output wire [$clog2(((1<<SLOT_W)*(((IMG_WIDTH+31)/32+1+15)/16))*4)-1:0] node_rd_addr,
    input  wire [`GSN_AXI_DATA_W-1:0] node_rd_data,
    output wire                  m_valid,
    output wire [   COORD_W-1:0] m_u,
    output wire [   COORD_W-1:0] m_v,
    output wire [`GSN_ROW_W-1:0] m_row,
    output wire [`GSN_COL_W-1:0] m_col,
    output wire                  m_tag,
    output wire                  m_last,
    output wire [  `GSN_ROW_W:0] m_floor,
    output wire [             5:0] m_slot_base,
    output wire                  m_flag
);

  localparam FRAC_W = 14;
  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH[COL_W-1:0] - 1'b1;
  localparam NODES = (IMG_WIDTH + 31) / 32 + 1;
  localparam WORDS = 4 * ((NODES + 15) / 16);
  localparam WORD_AW = $clog2((1 << SLOT_W) * WORDS);
  localparam NODE_W = ($clog2(NODES + 1) > 3) ? $clog2(NODES + 1) : 3;
  localparam [NODE_W-1:0] NODE_COUNT = NODES[NODE_W-1:0];
  localparam [NODE_W-1:0] PRIMED_COLUMNS = 2;
  localparam COLUMN_W = 22;
  localparam STEP_W = COLUMN_W + 1;
  localparam DIFF_W = 17;

  // Row setup
  reg [ROW_W-1:0] row_reg;
  reg tag_reg;
  reg identity_reg;
  reg plain_reg;
  reg [SLOT_W-1:0] top_slot_reg;
  reg [SLOT_W-1:0] bottom_slot_reg;
  reg [5:0] weight_reg;
  reg [ROW_W:0] floor_reg;
  reg [5:0] slot_base_reg;
  reg flag_reg;

  always @(posedge clk) begin
    if (pipe_en && start) begin
      floor_reg       <= start_floor;
      slot_base_reg   <= start_slot_base;
      flag_reg        <= start_flag;
      row_reg         <= start_row;
      tag_reg         <= start_tag;
      identity_reg    <= start_identity;
      plain_reg       <= start_plain;
      top_slot_reg    <= start_top_slot;
      bottom_slot_reg <= start_bottom_slot;
      weight_reg      <= {1'b0, start_row[4:0]};
    end
  end

  // Node columns
  // One node column every four enabled cycles: top read, bottom read,
  // difference, sum. The sum is top * (32 - w) + bottom * w, taken as
  // top * 32 + (bottom - top) * w, so that the bottom word goes from the
  // RAM into a subtract alone and the product meets the clock in the
  // cycle after. Two finished columns wait in a queue for the walk, which
  // needs one every 32 enabled cycles. Once the row has all its columns, the
  // same steps fill a second queue with the first two columns of the next
  // row, which must stay waiting on the start inputs. A start that finds this
  // queue short drops it and fills its own queue as usual.
  //
  // Only a plain row (RECT_EN clear) skips these steps. An underrun row that
  // falls back to the identity map goes through them with its reads off, so
  // that it starts exactly when a grid row would. The other eye may have its
  // grid rows for the same row, and the two walks must stay in lockstep.
  reg [1:0] node_step_reg;
  reg [NODE_W-1:0] node_index_reg;
  reg [1:0] node_lane_reg;
  reg fetch_next_reg;
  reg fetch_identity_reg;
  reg [NODE_W-1:0] fetch_column_reg;
  reg [SLOT_W-1:0] fetch_bottom_slot_reg;
  reg [5:0] fetch_weight_reg;
  reg signed [COLUMN_W-1:0] next_u_reg[0:1];
  reg signed [COLUMN_W-1:0] next_v_reg[0:1];
  reg [1:0] next_count_reg;
  reg [31:0] node_top_reg;
  reg signed [DIFF_W-1:0] diff_u_reg;
  reg signed [DIFF_W-1:0] diff_v_reg;
  reg signed [COLUMN_W-1:0] queue_u_reg[0:1];
  reg signed [COLUMN_W-1:0] queue_v_reg[0:1];
  reg [1:0] queue_count_reg;
  reg running_reg;

  wire queue_pop;
  wire fetch_current = running_reg & !plain_reg & (node_index_reg != NODE_COUNT);
  wire fetch_busy = (node_step_reg != 2'd0);
  wire [1:0] queue_pending = queue_count_reg + {1'b0, fetch_busy};
  wire [1:0] next_pending = next_count_reg + {1'b0, fetch_busy & fetch_next_reg};
  wire node_begin = !fetch_busy & fetch_current & (queue_pending < 2'd2);
  wire next_begin = !fetch_busy & !fetch_current & next_valid & !start_plain
                  & (next_pending < 2'd2);
  wire fetch_begin = node_begin | next_begin;
  wire node_push = (node_step_reg == 2'd3) & !fetch_next_reg;
  wire next_push = (node_step_reg == 2'd3) & fetch_next_reg;
  wire start_primed = !start_plain & (next_count_reg == 2'd2);
  wire [NODE_W-1:0] begin_column = next_begin ? {{(NODE_W - 1) {1'b0}}, next_count_reg[0]}
                                              : node_index_reg;
  wire begin_identity = next_begin ? start_identity : identity_reg;
  wire [NODE_W-1:0] node_column = fetch_busy ? fetch_column_reg : begin_column;
  wire [SLOT_W-1:0] node_slot = fetch_busy ? fetch_bottom_slot_reg
                              : (next_begin ? start_top_slot : top_slot_reg);
  wire [31:0] node_word = node_rd_data[32*node_lane_reg+:32];
  wire queue_slot = queue_count_reg[0] ^ queue_pop;
  wire signed [6:0] weight_bottom = $signed({1'b0, fetch_weight_reg});
  wire signed [COLUMN_W-1:0] column_u = $signed({node_top_reg[15:0], 5'd0}) + diff_u_reg * weight_bottom;
  wire signed [COLUMN_W-1:0] column_v = $signed({node_top_reg[31:16], 5'd0}) + diff_v_reg * weight_bottom;

  assign node_rd_en = pipe_en & ((fetch_begin & !begin_identity)
                                | ((node_step_reg == 2'd1) & !fetch_identity_reg));
  assign node_rd_addr = node_slot * WORDS[WORD_AW-1:0]
                      + {{(WORD_AW - NODE_W + 2) {1'b0}}, node_column[NODE_W-1:2]};

  always @(posedge clk) begin
    if (pipe_en && fetch_begin) begin
      fetch_next_reg        <= next_begin;
      fetch_identity_reg    <= begin_identity;
      fetch_column_reg      <= begin_column;
      fetch_bottom_slot_reg <= next_begin ? start_bottom_slot : bottom_slot_reg;
      fetch_weight_reg      <= next_begin ? {1'b0, start_row[4:0]} : weight_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      node_step_reg   <= 2'd0;
      node_index_reg  <= {NODE_W{1'b0}};
      queue_count_reg <= 2'd0;
      next_count_reg  <= 2'd0;
      running_reg     <= 1'b0;
    end else if (pipe_en) begin
      if (start) begin
        node_step_reg   <= 2'd0;
        node_index_reg  <= start_primed ? PRIMED_COLUMNS : {NODE_W{1'b0}};
        queue_count_reg <= 2'd0;
        next_count_reg  <= 2'd0;
        running_reg     <= 1'b1;
      end else begin
        if (fetch_begin || fetch_busy) begin
          node_step_reg <= node_step_reg + 2'd1;
        end
        if (node_push) begin
          node_index_reg <= node_index_reg + 1'b1;
        end
        queue_count_reg <= queue_count_reg + {1'b0, node_push} - {1'b0, queue_pop};
        next_count_reg  <= next_count_reg + {1'b0, next_push};
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      node_lane_reg <= node_column[1:0];
      if (node_step_reg == 2'd1) begin
        node_top_reg <= node_word;
      end
      if (node_step_reg == 2'd2) begin
        diff_u_reg <= $signed(node_word[15:0]) - $signed(node_top_reg[15:0]);
        diff_v_reg <= $signed(node_word[31:16]) - $signed(node_top_reg[31:16]);
      end
      if (queue_pop) begin
        queue_u_reg[0] <= queue_u_reg[1];
        queue_v_reg[0] <= queue_v_reg[1];
      end
      if (node_push) begin
        queue_u_reg[queue_slot] <= column_u;
        queue_v_reg[queue_slot] <= column_v;
      end
      if (next_push) begin
        next_u_reg[next_count_reg[0]] <= column_u;
        next_v_reg[next_count_reg[0]] <= column_v;
      end
    end
  end

  // Column walk
  // A grid row waits for its first two node columns before its first pixel.
  reg active_reg;
  reg primed_reg;
  reg [COL_W-1:0] col_reg;
  reg signed [COORD_W-1:0] step_u_acc_reg;
  reg signed [COORD_W-1:0] step_v_acc_reg;
  reg signed [STEP_W-1:0] step_u_reg;
  reg signed [STEP_W-1:0] step_v_reg;
  reg signed [COLUMN_W-1:0] right_u_reg;
  reg signed [COLUMN_W-1:0] right_v_reg;
  reg prime_half_reg;

  wire ready = plain_reg | primed_reg;
  wire issue = active_reg & ready;
  wire issue_last = issue & (col_reg == LAST_COL);
  assign start_ready = !active_reg | issue_last;

  wire cell_end = issue & !plain_reg & (col_reg[4:0] == 5'd31) & !issue_last;
  wire prime_pop = active_reg & !plain_reg & !primed_reg & (queue_count_reg != 2'd0);
  assign queue_pop = prime_pop | cell_end;

  wire signed [STEP_W-1:0] step_u_next = queue_u_reg[0] - right_u_reg;
  wire signed [STEP_W-1:0] step_v_next = queue_v_reg[0] - right_v_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      primed_reg     <= 1'b0;
      prime_half_reg <= 1'b0;
      col_reg        <= {COL_W{1'b0}};
    end else if (pipe_en) begin
      if (start) begin
        active_reg     <= 1'b1;
        primed_reg     <= start_primed;
        prime_half_reg <= start_primed;
        col_reg        <= {COL_W{1'b0}};
      end else if (active_reg) begin
        if (prime_pop) begin
          prime_half_reg <= 1'b1;
          primed_reg     <= prime_half_reg;
        end
        if (issue_last) begin
          active_reg <= 1'b0;
        end
        if (issue) begin
          col_reg <= col_reg + {{(COL_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  // A primed start takes both columns of the next queue at once.
  always @(posedge clk) begin
    if (pipe_en && start && start_primed) begin
      right_u_reg    <= next_u_reg[1];
      right_v_reg    <= next_v_reg[1];
      step_u_acc_reg <= $signed({next_u_reg[0], 5'd0});
      step_v_acc_reg <= $signed({next_v_reg[0], 5'd0});
      step_u_reg     <= next_u_reg[1] - next_u_reg[0];
      step_v_reg     <= next_v_reg[1] - next_v_reg[0];
    end else if (pipe_en) begin
      if (queue_pop) begin
        right_u_reg <= queue_u_reg[0];
        right_v_reg <= queue_v_reg[0];
      end
      if (prime_pop && prime_half_reg) begin
        step_u_acc_reg <= $signed({right_u_reg, 5'd0});
        step_v_acc_reg <= $signed({right_v_reg, 5'd0});
      end else if (issue) begin
        step_u_acc_reg <= step_u_acc_reg + {{(COORD_W - STEP_W) {step_u_reg[STEP_W-1]}}, step_u_reg};
        step_v_acc_reg <= step_v_acc_reg + {{(COORD_W - STEP_W) {step_v_reg[STEP_W-1]}}, step_v_reg};
      end
      if ((prime_pop && prime_half_reg) || cell_end) begin
        step_u_reg <= step_u_next;
        step_v_reg <= step_v_next;
      end
    end
  end

  // Identity map
  reg valid_reg;
  reg [COORD_W-1:0] u_reg;
  reg [COORD_W-1:0] v_reg;
  reg [ROW_W-1:0] out_row_reg;
  reg [COL_W-1:0] out_col_reg;
  reg out_tag_reg;
  reg out_last_reg;
  reg [ROW_W:0] out_floor_reg;
  reg [5:0] out_slot_base_reg;
  reg out_flag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else if (pipe_en) begin
      valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      u_reg <= identity_reg ? {{(COORD_W - COL_W - FRAC_W) {1'b0}}, col_reg, {FRAC_W{1'b0}}}
                            : step_u_acc_reg;
      v_reg <= identity_reg ? {{(COORD_W - ROW_W - FRAC_W) {1'b0}}, row_reg, {FRAC_W{1'b0}}}
                            : step_v_acc_reg;
      out_row_reg  <= row_reg;
      out_col_reg  <= col_reg;
      out_tag_reg  <= tag_reg;
      out_last_reg <= issue_last;
      out_floor_reg <= floor_reg;
      out_slot_base_reg <= slot_base_reg;
      out_flag_reg <= flag_reg;
    end
  end

  assign m_valid = valid_reg;
  assign m_u     = u_reg;
  assign m_v     = v_reg;
  assign m_row   = out_row_reg;
  assign m_col   = out_col_reg;
  assign m_tag   = out_tag_reg;
  assign m_last  = out_last_reg;
  assign m_floor = out_floor_reg;
  assign m_slot_base = out_slot_base_reg;
  assign m_flag = out_flag_reg;

endmodule
