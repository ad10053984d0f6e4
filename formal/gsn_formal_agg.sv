// Proof harness for the path state of gsn_agg: path-row SRAM and skew buffer
`include "gsn_defs.vh"

module gsn_formal_agg #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,
    input pipe_en,

    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,

    input                              go,
    input                              stall,
    input                              start,
    input [                       3:0] height,
    input [              `GSN_TAG_W-1:0] tag,
    input [            `GSN_LUMA8_W-1:0] luma8,
    input                              clamp,
    input [             `GSN_EDGE_W-1:0] edge_flags,
    input [NUM_DISP/2*`GSN_COST_W-1:0] cost_data,
    input [              NUM_DISP/2-1:0] cost_invalid,

    input                    junk_strobe,
    input                    junk_slot_b,
    input                    junk_valid,
    input [`GSN_ROW_W-1:0]   junk_row,
    input [`GSN_COL_W-1:0]   junk_col,
    input                    junk_first,
    input                    junk_last,
    input                    junk_last_row,

    input [$clog2(IMG_WIDTH)-1:0] watch_addr
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam SKEW = `GSN_SKEW;
  localparam ADDR_W = $clog2(IMG_WIDTH);
  localparam DEPTH = SKEW + 1;
  localparam AGES = 5;
  localparam GEN_ROW_W = $clog2(IMG_HEIGHT);
  localparam GEN_COL_W = $clog2(IMG_WIDTH);
  localparam [GEN_COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [3:0] WAIT_B = SKEW - 1;

  // Environment
  // These are the only assumptions, and each allows at least what the census
  // gives:
  // 1. The first cycle is a reset. Reset may come again at any cycle.
  // 2. pipe_en is free. In a frozen cycle every slot input is free.
  // 3. Strobes start at any enabled cycle after reset and then come in every
  //    second enabled cycle, A slots and B slots taking turns.
  // 4. A slot pair either stalls, with neither slot holding a pixel, or
  //    advances. Stalls may come at any slot pair.
  // 5. Row A of a pair starts in any advancing slot pair once the previous A
  //    row has ended, so pairs may overlap as far as the design allows. It
  //    gives W pixels in column order, one per advancing slot pair.
  // 6. Row B, when the frame has it, gives its pixel c in the advancing slot
  //    pair SKEW advances after row A's pixel c.
  // 7. Frames have any height from 1 to H, chosen when their row 0 starts,
  //    and rows come in pairs 0 and 1, 2 and 3, and so on, with last_row on
  //    the frame's last row.
  // 8. Sideband of a slot without a pixel, tag, luma, edge flags, costs and
  //    both configuration banks are free.
  reg started_reg = 1'b0;
  reg [ADDR_W-1:0] watch_addr_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watch_addr_reg <= watch_addr;
  end

  // Reset first, a constant watch_addr inside the row, heights 1 to H
  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (started_reg) assume (watch_addr == watch_addr_reg);
    assume (watch_addr <= LAST_COL);
    assume (height != 4'd0 && height <= IMG_HEIGHT);
  end

  reg running_reg;
  reg [1:0] phase_reg;

  wire [1:0] phase_now = running_reg ? phase_reg : 2'd0;
  wire strobe_now = running_reg ? !phase_now[0] : go;
  wire pair_step = pipe_en && strobe_now && phase_now == 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      phase_reg <= 2'd0;
    end else if (pipe_en && (running_reg || go)) begin
      running_reg <= 1'b1;
      phase_reg <= phase_now + 1'b1;
    end
  end

  // Rows
  reg a_run_reg;
  reg [GEN_COL_W-1:0] a_col_reg;
  reg [GEN_ROW_W-1:0] a_row_reg;
  reg a_last_row_reg;
  reg [GEN_ROW_W-1:0] next_row_reg;
  reg [3:0] height_reg;
  reg b_wait_reg;
  reg [3:0] b_count_reg;
  reg [GEN_ROW_W-1:0] b_next_row_reg;
  reg b_next_last_row_reg;
  reg b_run_reg;
  reg [GEN_COL_W-1:0] b_col_reg;
  reg [GEN_ROW_W-1:0] b_row_reg;
  reg b_last_row_reg;

  wire advance = pair_step && !stall;
  wire [3:0] frame_height = (next_row_reg == {GEN_ROW_W{1'b0}}) ? height : height_reg;
  wire a_begin = advance && !a_run_reg && start;
  wire a_valid = advance && (a_run_reg || a_begin);
  wire [GEN_COL_W-1:0] a_col = a_run_reg ? a_col_reg : {GEN_COL_W{1'b0}};
  wire [GEN_ROW_W-1:0] a_row = a_run_reg ? a_row_reg : next_row_reg;
  wire [GEN_ROW_W-1:0] a_last = frame_height[GEN_ROW_W-1:0] - 1'b1;
  wire a_last_row = a_run_reg ? a_last_row_reg : (next_row_reg == a_last);
  wire b_has_row = {1'b0, next_row_reg} + 1'b1 <= {1'b0, a_last};
  wire b_begin = advance && b_wait_reg && b_count_reg == 4'd0;
  wire b_valid = advance && (b_run_reg || b_begin);
  wire [GEN_COL_W-1:0] b_col = b_run_reg ? b_col_reg : {GEN_COL_W{1'b0}};
  wire [GEN_ROW_W-1:0] b_row = b_run_reg ? b_row_reg : b_next_row_reg;
  wire b_last_row = b_run_reg ? b_last_row_reg : b_next_last_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_run_reg <= 1'b0;
      next_row_reg <= {GEN_ROW_W{1'b0}};
      b_wait_reg <= 1'b0;
      b_run_reg <= 1'b0;
    end else if (advance) begin
      if (a_valid) begin
        a_run_reg <= a_col != LAST_COL;
        a_col_reg <= a_col + 1'b1;
        a_row_reg <= a_row;
        a_last_row_reg <= a_last_row;
      end
      if (a_begin) begin
        height_reg <= frame_height;
        next_row_reg <= ({1'b0, next_row_reg} + 2'd2 <= {1'b0, a_last}) ? next_row_reg + 2'd2 :
            {GEN_ROW_W{1'b0}};
      end
      if (a_begin && b_has_row) begin
        b_wait_reg <= 1'b1;
        b_count_reg <= WAIT_B;
        b_next_row_reg <= next_row_reg + 1'b1;
        b_next_last_row_reg <= next_row_reg + 1'b1 == a_last;
      end else if (b_begin) begin
        b_wait_reg <= 1'b0;
      end else if (b_wait_reg) begin
        b_count_reg <= b_count_reg - 1'b1;
      end
      if (b_valid) begin
        b_run_reg <= b_col != LAST_COL;
        b_col_reg <= b_col + 1'b1;
        b_row_reg <= b_row;
        b_last_row_reg <= b_last_row;
      end
    end
  end

  // Row B's slot of the pair, two enabled cycles after row A's
  reg b_slot_valid_reg;
  reg [GEN_COL_W-1:0] b_slot_col_reg;
  reg [GEN_ROW_W-1:0] b_slot_row_reg;
  reg b_slot_last_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_slot_valid_reg <= 1'b0;
    end else if (pair_step) begin
      b_slot_valid_reg <= b_valid;
      b_slot_col_reg <= b_col;
      b_slot_row_reg <= b_row;
      b_slot_last_row_reg <= b_last_row;
    end
  end

  // Slot stream
  wire slot_b_now = phase_now[1];
  wire valid_now = slot_b_now ? b_slot_valid_reg : a_valid;
  wire [GEN_COL_W-1:0] col_now = slot_b_now ? b_slot_col_reg : a_col;

  wire s_strobe = pipe_en ? strobe_now : junk_strobe;
  wire s_slot_b = pipe_en ? slot_b_now : junk_slot_b;
  wire s_valid = (pipe_en && strobe_now) ? valid_now : junk_valid;
  wire pixel = pipe_en && strobe_now && valid_now;
  wire [ROW_W-1:0] s_row = pixel ? {{(ROW_W - GEN_ROW_W) {1'b0}}, slot_b_now ? b_slot_row_reg : a_row} :
      junk_row;
  wire [COL_W-1:0] s_col = pixel ? {{(COL_W - GEN_COL_W) {1'b0}}, col_now} : junk_col;
  wire s_first = pixel ? col_now == {GEN_COL_W{1'b0}} : junk_first;
  wire s_last = pixel ? col_now == LAST_COL : junk_last;
  wire s_last_row = pixel ? (slot_b_now ? b_slot_last_row_reg : a_last_row) : junk_last_row;

  gsn_agg #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_agg (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (pipe_en),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .s_strobe      (s_strobe),
      .s_slot_b      (s_slot_b),
      .s_valid       (s_valid),
      .s_row         (s_row),
      .s_col         (s_col),
      .s_tag         (tag),
      .s_first       (s_first),
      .s_last        (s_last),
      .s_last_row    (s_last_row),
      .s_luma8       (luma8),
      .s_clamp       (clamp),
      .s_edge        (edge_flags),
      .s_cost_data   (cost_data),
      .s_cost_invalid(cost_invalid),
      .m_strobe      (),
      .m_slot_b      (),
      .m_valid       (),
      .m_row         (),
      .m_col         (),
      .m_tag         (),
      .m_first       (),
      .m_last        (),
      .m_last_row    (),
      .m_luma8       (),
      .m_clamp       (),
      .m_sum         (),
      .m_invalid     ()
  );

  // Pixels by pair and column
  // The harness numbers pairs, modulo 4, from the slot stream alone: a pair
  // begins with row A's first pixel, and row B takes the number of the A row
  // beside it. Row A of pair q finds its upper predecessors in row B of pair
  // q-1, which is the row above it whenever row A is not row 0. Fields:
  // known, pair, column, last column, last row.
  localparam ID_COL_W = $clog2(IMG_WIDTH);
  localparam ID_W = 1 + 2 + ID_COL_W + 2;
  localparam ID_KNOWN = ID_W - 1;
  localparam ID_LAST = 1;

  function same_pixel;
    input [ID_W-1:0] held;
    input [ID_W-1:0] wanted;
    begin
      same_pixel = held[ID_KNOWN] && held[ID_W-2:2] == wanted[ID_W-2:2];
    end
  endfunction

  function [ID_W-1:0] moved;
    input [ID_W-1:0] pixel;
    input [1:0] pairs;
    input [ID_COL_W-1:0] cols;
    begin
      moved = pixel;
      moved[2+ID_COL_W+:2] = pixel[2+ID_COL_W+:2] + pairs;
      moved[2+:ID_COL_W] = pixel[2+:ID_COL_W] + cols;
    end
  endfunction

  reg [1:0] pair_a_reg;
  reg [1:0] pair_b_reg;

  wire capture = pipe_en && s_strobe;
  wire a_starts = capture && s_valid && !s_slot_b && s_first;
  wire [1:0] pair_now = pair_a_reg + a_starts;
  wire [1:0] pixel_pair = !s_slot_b ? pair_now : s_first ? pair_a_reg : pair_b_reg;
  wire [ID_W-1:0] pixel_in = {1'b1, pixel_pair, s_col[ID_COL_W-1:0], s_last, s_last_row};

  // Slots by age in enabled cycles
  reg [AGES:1] age_strobe_reg;
  reg [AGES:1] age_valid_reg;
  reg [AGES:1] age_b_reg;
  reg [ID_W-1:0] age_pixel_reg[1:AGES];
  reg [ROW_W-1:0] age_row_reg[1:1];
  integer age;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_a_reg <= 2'd0;
      pair_b_reg <= 2'd0;
      age_strobe_reg <= {AGES{1'b0}};
    end else if (pipe_en) begin
      pair_a_reg <= pair_now;
      if (capture && s_valid && s_slot_b && s_first) pair_b_reg <= pair_a_reg;
      age_strobe_reg <= {age_strobe_reg[AGES-1:1], s_strobe};
      age_valid_reg <= {age_valid_reg[AGES-1:1], s_valid};
      age_b_reg <= {age_b_reg[AGES-1:1], s_slot_b};
      age_pixel_reg[1] <= pixel_in;
      age_row_reg[1] <= s_row;
      for (age = 2; age <= AGES; age = age + 1) age_pixel_reg[age] <= age_pixel_reg[age-1];
    end
  end

  // Path results
  wire done_a = pipe_en && age_strobe_reg[4] && age_valid_reg[4] && !age_b_reg[4];
  wire done_b = pipe_en && age_strobe_reg[4] && age_valid_reg[4] && age_b_reg[4];
  reg [ID_W-1:0] result_a_reg;
  reg [ID_W-1:0] result_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_a_reg[ID_KNOWN] <= 1'b0;
      result_b_reg[ID_KNOWN] <= 1'b0;
    end else begin
      if (done_a) result_a_reg <= age_pixel_reg[4];
      if (done_b) result_b_reg <= age_pixel_reg[4];
    end
  end

  wire [3:0] path_write_a = {
    u_agg.u_upper_right.pipe_en && u_agg.u_upper_right.load_reg[3] &&
        u_agg.u_upper_right.valid_reg[3] && !u_agg.u_upper_right.slot_b_reg[3],
    u_agg.u_upper.pipe_en && u_agg.u_upper.load_reg[3] &&
        u_agg.u_upper.valid_reg[3] && !u_agg.u_upper.slot_b_reg[3],
    u_agg.u_upper_left.pipe_en && u_agg.u_upper_left.load_reg[3] &&
        u_agg.u_upper_left.valid_reg[3] && !u_agg.u_upper_left.slot_b_reg[3],
    u_agg.u_left.pipe_en && u_agg.u_left.load_reg[3] &&
        u_agg.u_left.valid_reg[3] && !u_agg.u_left.slot_b_reg[3]
  };
  wire [3:0] path_write_b = {
    u_agg.u_upper_right.pipe_en && u_agg.u_upper_right.load_reg[3] &&
        u_agg.u_upper_right.valid_reg[3] && u_agg.u_upper_right.slot_b_reg[3],
    u_agg.u_upper.pipe_en && u_agg.u_upper.load_reg[3] &&
        u_agg.u_upper.valid_reg[3] && u_agg.u_upper.slot_b_reg[3],
    u_agg.u_upper_left.pipe_en && u_agg.u_upper_left.load_reg[3] &&
        u_agg.u_upper_left.valid_reg[3] && u_agg.u_upper_left.slot_b_reg[3],
    u_agg.u_left.pipe_en && u_agg.u_left.load_reg[3] &&
        u_agg.u_left.valid_reg[3] && u_agg.u_left.slot_b_reg[3]
  };

  // Skew buffer, newest entry first
  // The harness marks where row A's pixel at column watch_addr sits in the
  // shift register and keeps that pixel aside. Rows are at least W shifts
  // apart, so the register never holds two such pixels.
  reg [DEPTH:1] mark_reg;
  reg [ID_W-1:0] marked_reg;

  wire result_a_marked = result_a_reg[ID_KNOWN] && result_a_reg[2+:ID_COL_W] == watch_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_reg <= {DEPTH{1'b0}};
    end else if (u_agg.skew_shift) begin
      mark_reg <= {mark_reg[DEPTH-1:1], result_a_marked};
      if (result_a_marked) marked_reg <= result_a_reg;
    end
  end

  // Path-row words
  // One word is watched, picked by the free constant watch_addr, so the proof
  // holds for every word. It keeps the pixels of its three parts and is
  // pending from a write of a row that another row will read until its one
  // read. held_part_reg is what the upper paths of row A start from, known
  // only when it came from the watched word.
  wire ram_write = pipe_en && u_agg.ram_en && !u_agg.ram_read;
  wire ram_read = pipe_en && u_agg.ram_read;
  wire [ADDR_W-1:0] ram_addr = u_agg.ram_addr;
  wire word_load = pipe_en && u_agg.phase_reg[1] && u_agg.fetch_reg;
  wire watch_write = ram_write && ram_addr == watch_addr;
  wire watch_read = ram_read && ram_addr == watch_addr;

  reg [ID_W-1:0] write_upper_reg;
  reg [ID_W-1:0] write_upper_left_reg;
  reg [ID_W-1:0] word_part_reg[0:2];
  reg pending_reg;
  reg [ID_W-1:0] read_part_reg[0:2];
  reg [ID_W-1:0] held_part_reg[0:2];
  integer part;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_upper_reg[ID_KNOWN] <= 1'b0;
      write_upper_left_reg[ID_KNOWN] <= 1'b0;
      pending_reg <= 1'b0;
      for (part = 0; part < 3; part = part + 1) begin
        word_part_reg[part][ID_KNOWN] <= 1'b0;
        read_part_reg[part][ID_KNOWN] <= 1'b0;
        held_part_reg[part][ID_KNOWN] <= 1'b0;
      end
    end else begin
      if (u_agg.b_done) begin
        write_upper_left_reg <= write_upper_reg;
        write_upper_reg <= result_b_reg;
      end
      if (watch_write) begin
        word_part_reg[0] <= write_upper_left_reg;
        word_part_reg[1] <= write_upper_reg;
        word_part_reg[2] <= result_b_reg;
        pending_reg <= write_upper_reg[ID_KNOWN] && !write_upper_reg[0];
      end
      if (watch_read) begin
        pending_reg <= 1'b0;
      end
      if (ram_read) begin
        for (part = 0; part < 3; part = part + 1) begin
          read_part_reg[part] <= word_part_reg[part];
          if (!watch_read) read_part_reg[part][ID_KNOWN] <= 1'b0;
        end
      end
      if (word_load) begin
        for (part = 0; part < 3; part = part + 1) held_part_reg[part] <= read_part_reg[part];
      end
    end
  end

  // Predecessors at the first path stage
  wire use_any = pipe_en && age_strobe_reg[1] && age_valid_reg[1];
  wire [ID_W-1:0] user = age_pixel_reg[1];
  wire [ID_COL_W-1:0] user_col = user[2+:ID_COL_W];
  wire [ROW_W-1:0] user_row = age_row_reg[1];
  wire use_word = use_any && !age_b_reg[1] && user_row != {ROW_W{1'b0}};
  wire use_skew = use_any && age_b_reg[1];
  wire has_left = user_col != {ID_COL_W{1'b0}};
  wire has_right = !user[ID_LAST];
  wire [1:0] up = 2'b11;
  wire [ID_COL_W-1:0] back = {ID_COL_W{1'b1}};

  // Invariants for the induction
  // The word and skew tasks run k-induction, so the harness keeps ghost state
  // that follows its slot generator and states every register in the cone of
  // their properties against it. a_lead_reg counts the A rows begun since the
  // newest B row began (up to 2), b_pos_reg the advances since that B row
  // began (up to 16), and the b_prev registers hold the B slot of the slot
  // pair before. The b_old registers keep the B row before the newest, and
  // b_old_gap_reg is set when an A row without a B row came between the two.
  // From these we know the last B pixel whose results are done, and so which
  // words each row has written.
`ifdef GSN_FORMAL_AGG_WORD
`define GSN_FORMAL_AGG_INDUCTION
`endif
`ifdef GSN_FORMAL_AGG_SKEW
`define GSN_FORMAL_AGG_INDUCTION
`endif

`ifdef GSN_FORMAL_AGG_INDUCTION
  localparam [4:0] POS_FULL = 5'd16;
  localparam [4:0] POS_ROW = IMG_WIDTH;
  localparam SIDE_LAST = `GSN_LUMA8_W + 2;
  localparam SIDE_FIRST = SIDE_LAST + 1;
  localparam SIDE_COL = SIDE_FIRST + 1 + `GSN_TAG_W;

  reg a_seen_reg;
  reg [1:0] a_lead_reg;
  reg [4:0] b_pos_reg;
  reg [1:0] b_pair_reg;
  reg b_old_seen_reg;
  reg [1:0] b_old_pair_reg;
  reg b_old_last_row_reg;
  reg b_old_gap_reg;
  reg [1:0] b_slot_pair_reg;
  reg advanced_reg;
  reg b_prev_valid_reg;
  reg [GEN_COL_W-1:0] b_prev_col_reg;
  reg [1:0] b_prev_pair_reg;
  reg b_prev_last_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_seen_reg <= 1'b0;
      a_lead_reg <= 2'd0;
      b_pos_reg <= 5'd0;
      b_old_seen_reg <= 1'b0;
      advanced_reg <= 1'b0;
      b_prev_valid_reg <= 1'b0;
    end else begin
      if (a_begin) a_seen_reg <= 1'b1;
      if (b_begin) begin
        a_lead_reg <= 2'd0;
        b_pos_reg <= 5'd1;
        b_pair_reg <= pair_a_reg;
        b_old_seen_reg <= b_pos_reg != 5'd0;
        b_old_pair_reg <= b_pair_reg;
        b_old_last_row_reg <= b_last_row_reg;
        b_old_gap_reg <= a_lead_reg == 2'd2;
      end else begin
        if (a_begin && a_lead_reg != 2'd2) a_lead_reg <= a_lead_reg + 1'b1;
        if (advance && b_pos_reg != 5'd0 && b_pos_reg != POS_FULL) b_pos_reg <= b_pos_reg + 1'b1;
      end
      if (pair_step) begin
        advanced_reg <= !stall;
        b_slot_pair_reg <= b_begin ? pair_a_reg : b_pair_reg;
        b_prev_valid_reg <= b_slot_valid_reg;
        b_prev_col_reg <= b_slot_col_reg;
        b_prev_pair_reg <= b_slot_pair_reg;
        b_prev_last_row_reg <= b_slot_last_row_reg;
      end
    end
  end

  function [ID_W-1:0] pixel_id;
    input [1:0] pair;
    input [ID_COL_W-1:0] col;
    input last_row;
    begin
      pixel_id = {1'b1, pair, col, col == LAST_COL, last_row};
    end
  endfunction

  function same_id;
    input [ID_W-1:0] held;
    input [ID_W-1:0] wanted;
    begin
      same_id = held[ID_KNOWN] == wanted[ID_KNOWN] && (!held[ID_KNOWN] || held == wanted);
    end
  endfunction

  // Phase and rows
  wire [1:0] phase = phase_reg;
  wire [3:0] row_ext = {1'b0, a_row_reg};
  wire [3:0] row_after = row_ext + 4'd2;

  // Done B pixels
  // The B pixel of this slot pair is not done yet, and that of the pair
  // before is done in phase 3. boundary marks a new B row whose column 0
  // follows the last column of the row before in the next slot pair.
  wire late = running_reg && phase != 2'd0;
  wire prev_open = late && b_prev_valid_reg;
  wire boundary = prev_open && b_slot_valid_reg && b_slot_col_reg == {GEN_COL_W{1'b0}};
  wire [4:0] b_made = (b_pos_reg > POS_ROW) ? POS_ROW : b_pos_reg;
  wire [4:0] b_done_cols = b_made - b_slot_valid_reg - (prev_open && !boundary);
  wire [ID_COL_W-1:0] done_col = b_done_cols[ID_COL_W-1:0] - 1'b1;
  wire [ID_COL_W-1:0] old_col = boundary ? LAST_COL - 1'b1 : LAST_COL;
  wire [ID_W-1:0] writer_now = (b_done_cols != 5'd0) ? pixel_id(b_pair_reg, done_col, b_last_row_reg) :
      b_old_seen_reg ? pixel_id(b_old_pair_reg, old_col, b_old_last_row_reg) : {ID_W{1'b0}};
  wire [ID_W-1:0] b_slot_id = pixel_id(b_slot_pair_reg, b_slot_col_reg, b_slot_last_row_reg);
  wire [ID_W-1:0] b_prev_id = pixel_id(b_prev_pair_reg, b_prev_col_reg, b_prev_last_row_reg);
  wire [4:0] prev_pos = b_pos_reg - 1'b1 - advanced_reg;

  // Writer of the newest words and its reader
  // reader is 0 while the A row of the writer's own pair is the newest, 1
  // once the A row after it has begun, and 2 after that.
  wire [ADDR_W-1:0] watch = watch_addr;
  wire writer_known = write_upper_reg[ID_KNOWN];
  wire writer_last_row = write_upper_reg[0];
  wire [1:0] writer_pair = write_upper_reg[2+ID_COL_W+:2];
  wire [ID_COL_W-1:0] writer_col = write_upper_reg[2+:ID_COL_W];
  wire [1:0] reader = (b_done_cols != 5'd0) ? a_lead_reg : b_old_gap_reg ? 2'd2 : 2'd1;
  wire wrote = writer_known && (watch < writer_col ||
      (watch == LAST_COL && writer_col == LAST_COL && !u_agg.tail_pending_reg));
  wire [ID_COL_W-1:0] watch_before = watch - 1'b1;
  wire a_passed = !a_run_reg || a_col_reg > watch_before;
  wire reader_done = (watch == {ADDR_W{1'b0}}) ? (reader != 2'd0 || !a_run_reg) :
      (reader == 2'd2 || (reader == 2'd1 && a_passed));
  wire pending_old = watch != {ADDR_W{1'b0}} && reader == 2'd0 && a_row_reg != {GEN_ROW_W{1'b0}} && !a_passed;
  wire pending_now = writer_known && (wrote ? !writer_last_row && !reader_done : pending_old);
  wire [1:0] word_pair = wrote ? writer_pair : writer_pair - 1'b1;

  function word_parts;
    input [ID_W-1:0] upper_left;
    input [ID_W-1:0] upper;
    input [ID_W-1:0] upper_right;
    input [1:0] pair;
    input [ADDR_W-1:0] col;
    begin
      word_parts = same_pixel(upper, pixel_id(pair, col, 1'b0)) &&
          (col == {ADDR_W{1'b0}} || same_pixel(upper_left, pixel_id(pair, col - 1'b1, 1'b0))) &&
          (col == LAST_COL || same_pixel(upper_right, pixel_id(pair, col + 1'b1, 1'b0)));
    end
  endfunction

  // Next A pixel to use the held word
  wire a_slot_now = running_reg && phase == 2'd1 && age_valid_reg[1];
  wire [1:0] next_pair = a_slot_now ? pair_a_reg : a_run_reg ? pair_a_reg : pair_a_reg + 1'b1;
  wire [ID_COL_W-1:0] next_col = a_slot_now ? a_col_reg - 1'b1 : a_run_reg ? a_col_reg : {ID_COL_W{1'b0}};
  wire [GEN_ROW_W-1:0] next_row = (a_slot_now || a_run_reg) ? a_row_reg : next_row_reg;

  // Word fetched in this slot pair
  wire [ID_COL_W-1:0] slot_col = a_col_reg - 1'b1;
  wire [ADDR_W-1:0] fetched = (slot_col == LAST_COL) ? {ADDR_W{1'b0}} : slot_col + 1'b1;
  wire [1:0] fetched_pair = (slot_col == LAST_COL) ? pair_a_reg : pair_a_reg - 1'b1;
  wire load_open = running_reg && phase == 2'd1 && u_agg.fetch_reg;

  integer stage;

  always @(*) begin
    if (started_reg && rst_n) begin
      // Phases and slot ages
      if (!running_reg) begin
        assert (age_strobe_reg == {AGES{1'b0}});
        assert (!a_run_reg && !b_run_reg && !b_wait_reg && !b_slot_valid_reg);
        assert (!a_seen_reg && b_pos_reg == 5'd0 && a_lead_reg == 2'd0 && !b_prev_valid_reg && !b_old_seen_reg);
        assert (!u_agg.valid0_reg && !u_agg.valid2_reg && !u_agg.valid4_reg && !u_agg.fetch_reg);
      end else begin
        assert (phase[0] ? age_strobe_reg[1] : age_strobe_reg[2]);
      end
      for (stage = 1; stage <= AGES; stage = stage + 1) begin
        assert (u_agg.phase_reg[stage] == age_strobe_reg[stage]);
        if (age_strobe_reg[stage]) assert (phase[0] == stage[0]);
        if (age_strobe_reg[stage]) assert (age_b_reg[stage] == (phase - stage[1:0] == 2'd2));
        if (stage > 2 && age_strobe_reg[stage]) assert (age_strobe_reg[stage-2]);
      end

      // Pipeline of gsn_agg against the slot ages
      if (running_reg && phase[0]) begin
        assert (u_agg.valid0_reg == age_valid_reg[1] && u_agg.slot_b0_reg == age_b_reg[1]);
        if (age_valid_reg[1])
          assert (u_agg.side0_reg[SIDE_COL+:ADDR_W] == age_pixel_reg[1][2+:ID_COL_W] &&
              u_agg.side0_reg[SIDE_FIRST] == (age_pixel_reg[1][2+:ID_COL_W] == {ID_COL_W{1'b0}}) &&
              u_agg.side0_reg[SIDE_LAST] == age_pixel_reg[1][ID_LAST]);
        if (!age_strobe_reg[3]) assert (!u_agg.valid2_reg);
        if (age_strobe_reg[3]) assert (u_agg.valid2_reg == age_valid_reg[3] && u_agg.slot_b2_reg == age_b_reg[3]);
        if (age_strobe_reg[3] && age_valid_reg[3])
          assert (u_agg.side2_reg[SIDE_COL+:ADDR_W] == age_pixel_reg[3][2+:ID_COL_W] &&
              u_agg.side2_reg[SIDE_FIRST] == (age_pixel_reg[3][2+:ID_COL_W] == {ID_COL_W{1'b0}}) &&
              u_agg.side2_reg[SIDE_LAST] == age_pixel_reg[3][ID_LAST]);
        if (!age_strobe_reg[5]) assert (!u_agg.valid4_reg);
        if (age_strobe_reg[5]) assert (u_agg.valid4_reg == age_valid_reg[5] && u_agg.slot_b4_reg == age_b_reg[5]);
        if (age_strobe_reg[5] && age_valid_reg[5])
          assert (u_agg.b_column == age_pixel_reg[5][2+:ID_COL_W] &&
              u_agg.b_first == (age_pixel_reg[5][2+:ID_COL_W] == {ID_COL_W{1'b0}}) &&
              u_agg.b_last == age_pixel_reg[5][ID_LAST]);
      end
      if (running_reg && !phase[0]) begin
        assert (u_agg.valid0_reg == age_valid_reg[2] && u_agg.slot_b0_reg == age_b_reg[2]);
        if (age_valid_reg[2])
          assert (u_agg.side0_reg[SIDE_COL+:ADDR_W] == age_pixel_reg[2][2+:ID_COL_W] &&
              u_agg.side0_reg[SIDE_FIRST] == (age_pixel_reg[2][2+:ID_COL_W] == {ID_COL_W{1'b0}}) &&
              u_agg.side0_reg[SIDE_LAST] == age_pixel_reg[2][ID_LAST]);
        if (!age_strobe_reg[4]) assert (!u_agg.valid2_reg && !u_agg.valid4_reg);
        if (age_strobe_reg[4]) assert (u_agg.valid2_reg == age_valid_reg[4] && u_agg.slot_b2_reg == age_b_reg[4]);
        if (age_strobe_reg[4] && age_valid_reg[4])
          assert (u_agg.side2_reg[SIDE_COL+:ADDR_W] == age_pixel_reg[4][2+:ID_COL_W] &&
              u_agg.side2_reg[SIDE_FIRST] == (age_pixel_reg[4][2+:ID_COL_W] == {ID_COL_W{1'b0}}) &&
              u_agg.side2_reg[SIDE_LAST] == age_pixel_reg[4][ID_LAST]);
      end

      // Row A of this slot pair
      if (a_slot_now) begin
        assert (same_id(age_pixel_reg[1], pixel_id(pair_a_reg, a_col_reg - 1'b1, a_last_row_reg)));
        assert (age_row_reg[1] == {{(ROW_W - GEN_ROW_W) {1'b0}}, a_row_reg});
        assert (a_col_reg != 4'd0);
      end

      // B slots of this slot pair and the one before
      if (running_reg && phase == 2'd3) begin
        assert (age_valid_reg[1] == b_slot_valid_reg);
        if (b_slot_valid_reg) assert (same_id(age_pixel_reg[1], b_slot_id));
        assert (age_strobe_reg[5] ? age_valid_reg[5] == b_prev_valid_reg : !b_prev_valid_reg);
        if (b_prev_valid_reg) assert (same_id(age_pixel_reg[5], b_prev_id));
      end
      if (running_reg && phase == 2'd0) begin
        assert (age_valid_reg[2] == b_slot_valid_reg);
        if (b_slot_valid_reg) assert (same_id(age_pixel_reg[2], b_slot_id));
      end
      if (running_reg && phase == 2'd1) begin
        assert (age_strobe_reg[3] ? age_valid_reg[3] == b_prev_valid_reg : !b_prev_valid_reg);
        if (b_prev_valid_reg) assert (same_id(age_pixel_reg[3], b_prev_id));
      end
      if (running_reg && phase == 2'd2) begin
        assert (age_strobe_reg[4] ? age_valid_reg[4] == b_prev_valid_reg : !b_prev_valid_reg);
        if (b_prev_valid_reg) assert (same_id(age_pixel_reg[4], b_prev_id));
      end

      // Generator
      if (a_seen_reg) begin
        assert (height_reg != 4'd0 && height_reg <= IMG_HEIGHT);
        assert (row_ext < height_reg && !a_row_reg[0]);
        assert (a_last_row_reg == (row_ext + 1'b1 == height_reg));
        assert (next_row_reg == ((row_after < height_reg) ? row_after[GEN_ROW_W-1:0] : {GEN_ROW_W{1'b0}}));
      end else begin
        assert (!a_run_reg && next_row_reg == {GEN_ROW_W{1'b0}} && !b_wait_reg && b_pos_reg == 5'd0);
      end
      if (a_run_reg) assert (a_col_reg != 4'd0 && a_col_reg <= LAST_COL);
      if (a_seen_reg && !a_run_reg) assert (a_col_reg == IMG_WIDTH);
      if (b_wait_reg) begin
        assert (a_run_reg && b_count_reg <= WAIT_B && a_col_reg + b_count_reg == SKEW);
        assert (!a_last_row_reg && a_lead_reg != 2'd0);
        assert (b_next_row_reg == a_row_reg + 1'b1 && b_next_last_row_reg == (row_after == height_reg));
      end
      assert (b_pos_reg <= POS_FULL && a_lead_reg != 2'd3);
      if (b_pos_reg == 5'd0) assert (!b_run_reg && !b_slot_valid_reg && !b_prev_valid_reg && !b_old_seen_reg);
      if (b_pos_reg != 5'd0) assert (b_run_reg == (b_pos_reg < POS_ROW));
      if (b_run_reg) assert (b_col_reg == b_pos_reg[GEN_COL_W-1:0]);
      if (a_seen_reg && a_lead_reg == 2'd0) assert (b_pos_reg != 5'd0);
      if (b_pos_reg != 5'd0 && a_lead_reg == 2'd0) begin
        if (a_run_reg) assert ({1'b0, a_col_reg} == b_pos_reg + SKEW);
        if (!a_run_reg) assert (b_pos_reg >= IMG_WIDTH - SKEW);
        assert (!a_last_row_reg && b_last_row_reg == (row_after == height_reg));
        assert (pair_a_reg == b_pair_reg);
        if (a_row_reg != {GEN_ROW_W{1'b0}}) assert (b_old_seen_reg && !b_old_gap_reg);
        if (b_old_seen_reg && !b_old_gap_reg)
          assert ((a_row_reg == {GEN_ROW_W{1'b0}}) == b_old_last_row_reg && b_old_pair_reg + 1'b1 == b_pair_reg);
        if (!(b_pos_reg == 5'd1 && b_slot_valid_reg && (phase == 2'd1 || phase == 2'd2)))
          assert (u_agg.b_last_row_reg == b_last_row_reg);
      end
      if (b_pos_reg != 5'd0 && a_lead_reg != 2'd0) begin
        if (a_run_reg) assert (b_pos_reg >= {1'b0, a_col_reg} + 5'd4);
        if (!a_run_reg) assert (b_pos_reg == POS_FULL);
      end
      if (b_pos_reg != 5'd0 && a_lead_reg == 2'd1) begin
        assert (pair_a_reg == b_pair_reg + 1'b1);
        assert ((a_row_reg == {GEN_ROW_W{1'b0}}) == b_last_row_reg);
      end
      if (b_pos_reg != 5'd0 && a_lead_reg == 2'd2) assert (b_pos_reg == POS_FULL);
      if (a_seen_reg && !b_wait_reg && a_lead_reg != 2'd0) assert (a_last_row_reg);
      if (a_seen_reg && a_row_reg != {GEN_ROW_W{1'b0}}) assert (a_lead_reg != 2'd2 && b_pos_reg != 5'd0);
      if (b_pos_reg != 5'd0 && !(b_pos_reg == 5'd1 && b_slot_valid_reg && (phase == 2'd1 || phase == 2'd2)))
        assert (pair_b_reg == b_pair_reg);
      if (advanced_reg && b_pos_reg != 5'd0 && b_pos_reg <= POS_ROW) assert (b_slot_valid_reg);
      if (b_slot_valid_reg) begin
        assert (advanced_reg && b_pos_reg != 5'd0 && b_pos_reg <= POS_ROW);
        assert ({1'b0, b_slot_col_reg} == b_pos_reg - 1'b1);
        assert (b_slot_pair_reg == b_pair_reg && b_slot_last_row_reg == b_last_row_reg);
      end
      if (b_prev_valid_reg && b_slot_valid_reg && b_slot_col_reg == {GEN_COL_W{1'b0}}) begin
        assert (b_old_seen_reg && !b_old_gap_reg && b_prev_col_reg == LAST_COL);
        assert (b_prev_pair_reg == b_old_pair_reg && b_prev_last_row_reg == b_old_last_row_reg);
      end
      if (b_prev_valid_reg && !(b_slot_valid_reg && b_slot_col_reg == {GEN_COL_W{1'b0}})) begin
        assert ({1'b0, b_prev_col_reg} == prev_pos && prev_pos < POS_ROW);
        assert (b_prev_pair_reg == b_pair_reg && b_prev_last_row_reg == b_last_row_reg);
      end
    end
  end
`endif

`ifdef GSN_FORMAL_AGG_WORD
  always @(*) begin
    if (started_reg && rst_n) begin
      if (!running_reg) begin
        assert (!u_agg.tail_pending_reg && !write_upper_reg[ID_KNOWN] && !result_b_reg[ID_KNOWN]);
        assert (!pending_reg && !held_part_reg[1][ID_KNOWN] && !read_part_reg[1][ID_KNOWN]);
      end

      // Done B pixels and their results
      assert (same_id(write_upper_reg, writer_now));
      if (running_reg && phase == 2'd3 && b_prev_valid_reg) assert (same_id(result_b_reg, b_prev_id));
      else assert (same_id(result_b_reg, write_upper_reg));
      if (writer_known && writer_col != {ID_COL_W{1'b0}})
        assert (same_id(write_upper_left_reg, pixel_id(writer_pair, writer_col - 1'b1, writer_last_row)));
      if (u_agg.tail_pending_reg) begin
        assert (running_reg && (phase == 2'd0 || phase == 2'd1) && u_agg.tail_addr_reg == LAST_COL);
        assert (writer_known && writer_col == LAST_COL);
        if (b_done_cols == 5'd0) assert (!b_old_gap_reg && b_pos_reg <= 5'd2);
        if (b_done_cols != 5'd0) assert (b_pos_reg >= POS_ROW && b_pos_reg <= POS_ROW + 2'd2);
      end
      if (running_reg && phase == 2'd0)
        assert (u_agg.tail_pending_reg == (b_prev_valid_reg && b_prev_col_reg == LAST_COL));
      if (running_reg && phase == 2'd1 && u_agg.tail_pending_reg) assert (u_agg.fetch_reg);

      // The watched word
      assert (pending_reg == pending_now);
      if (pending_reg)
        assert (word_parts(word_part_reg[0], word_part_reg[1], word_part_reg[2], word_pair, watch));

      // Fetched and held words
      if (running_reg && (phase == 2'd3 || phase == 2'd0)) assert (!u_agg.fetch_reg);
      if (running_reg && phase == 2'd1 && !age_valid_reg[1]) assert (!u_agg.fetch_reg);
      if (a_slot_now)
        assert (u_agg.fetch_reg == ((slot_col == LAST_COL) ? next_row_reg != {GEN_ROW_W{1'b0}} :
            a_row_reg != {GEN_ROW_W{1'b0}}));
      if (load_open) begin
        assert (a_slot_now);
        assert (read_part_reg[1][ID_KNOWN] == (fetched == watch));
        if (fetched == watch)
          assert (word_parts(read_part_reg[0], read_part_reg[1], read_part_reg[2], fetched_pair, watch));
      end else begin
        for (stage = 0; stage < 3; stage = stage + 1) assert (same_id(read_part_reg[stage], held_part_reg[stage]));
      end
      if (next_row != {GEN_ROW_W{1'b0}} && next_col == watch)
        assert (word_parts(held_part_reg[0], held_part_reg[1], held_part_reg[2], next_pair - 1'b1, watch));
    end
  end
`endif

  // Skew-buffer invariants
  // a_shifts_reg counts the shifts since the newest A row began and
  // b_shifts_reg those since the A row of the newest B row began. Row A's
  // pixel at column c enters the buffer in shift c + 2 of its row, so it sits
  // at tap b_shifts_reg - c - 1. Once row A has ended, result_a_reg keeps its
  // last pixel and every B shift enters that pixel again, so only the tap of
  // its first entry is stated.
`ifdef GSN_FORMAL_AGG_SKEW
  reg a_slot_valid_reg;
  reg a_prev_seen_reg;
  reg [4:0] a_shifts_reg;
  reg [4:0] b_shifts_reg;

  localparam [4:0] SHIFTS_FULL = 5'd31;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_slot_valid_reg <= 1'b0;
      a_prev_seen_reg <= 1'b0;
    end else begin
      if (pair_step) a_slot_valid_reg <= a_valid;
      if (a_begin) a_prev_seen_reg <= a_seen_reg;
      if (a_begin) a_shifts_reg <= 5'd0;
      else if (u_agg.skew_shift && a_shifts_reg != SHIFTS_FULL) a_shifts_reg <= a_shifts_reg + 1'b1;
      if (b_begin) b_shifts_reg <= a_shifts_reg;
      else if (u_agg.skew_shift && b_shifts_reg != SHIFTS_FULL) b_shifts_reg <= b_shifts_reg + 1'b1;
    end
  end

  wire shift_open = running_reg && (phase == 2'd1 || phase == 2'd2) && (a_slot_valid_reg || b_slot_valid_reg);
  wire [4:0] a_span = a_run_reg ? {1'b0, a_col_reg} : (a_lead_reg == 2'd0) ? b_made + SKEW : IMG_WIDTH;
  wire [ID_COL_W-1:0] a_latest_col = a_col_reg - 1'b1;
  wire [ID_W-1:0] a_latest = pixel_id(pair_a_reg, a_latest_col, 1'b0);
  wire [ID_W-1:0] a_before = (a_latest_col != {ID_COL_W{1'b0}}) ? pixel_id(pair_a_reg, a_latest_col - 1'b1, 1'b0) :
      a_prev_seen_reg ? pixel_id(pair_a_reg - 1'b1, LAST_COL, 1'b0) : {ID_W{1'b0}};
  wire [ID_W-1:0] a_done = a_slot_valid_reg ? a_before : a_latest;
  wire [4:0] watch_wide = {1'b0, watch_addr};
  wire [4:0] a_mark = a_shifts_reg - watch_wide - 1'b1;
  wire [4:0] b_mark = b_shifts_reg - watch_wide - 1'b1;

  always @(*) begin
    if (started_reg && rst_n) begin
      if (!running_reg) assert (!a_slot_valid_reg && !a_prev_seen_reg && mark_reg == {DEPTH{1'b0}});
      if (!a_seen_reg) assert (!a_prev_seen_reg && !a_slot_valid_reg);
      if (a_slot_valid_reg) assert (a_seen_reg && advanced_reg && (a_run_reg || a_col_reg == IMG_WIDTH));
      if (advanced_reg && a_run_reg) assert (a_slot_valid_reg);
      if (b_pos_reg != 5'd0 && a_lead_reg != 2'd0) assert (a_prev_seen_reg);
      if (b_pos_reg != 5'd0 && a_lead_reg == 2'd0)
        assert (a_slot_valid_reg == (advanced_reg && {1'b0, a_col_reg} == b_pos_reg + SKEW));

      // Row A slot by phase
      if (running_reg && phase == 2'd3) assert (age_strobe_reg[3]);
      if (running_reg && phase == 2'd0) assert (age_strobe_reg[4]);
      if (running_reg && phase == 2'd1) assert (age_valid_reg[1] == a_slot_valid_reg);
      if (running_reg && phase == 2'd2) assert (age_valid_reg[2] == a_slot_valid_reg);
      if (running_reg && phase == 2'd3) assert (age_valid_reg[3] == a_slot_valid_reg);
      if (running_reg && phase == 2'd0) assert (age_valid_reg[4] == a_slot_valid_reg);
      if (running_reg && phase == 2'd2 && a_slot_valid_reg) assert (same_pixel(age_pixel_reg[2], a_latest));
      if (running_reg && phase == 2'd3 && a_slot_valid_reg) assert (same_pixel(age_pixel_reg[3], a_latest));
      if (running_reg && phase == 2'd0 && a_slot_valid_reg) assert (same_pixel(age_pixel_reg[4], a_latest));

      // Last done A pixel
      if (a_seen_reg && a_done[ID_KNOWN]) assert (same_pixel(result_a_reg, a_done));
      if (!a_seen_reg || !a_done[ID_KNOWN]) assert (!result_a_reg[ID_KNOWN]);

      // Shift counts
      if (a_seen_reg) assert (a_shifts_reg == a_span - shift_open);
      if (b_pos_reg != 5'd0 && b_pos_reg <= POS_ROW) assert (b_shifts_reg == b_pos_reg + SKEW - shift_open);
      if (b_pos_reg != 5'd0 && a_lead_reg == 2'd0) assert (b_shifts_reg == a_shifts_reg);
      if (b_pos_reg != 5'd0 && a_lead_reg == 2'd1) assert (b_shifts_reg >= a_shifts_reg + IMG_WIDTH);

      // Marks
      if (a_seen_reg && a_shifts_reg >= watch_wide + 2'd2) begin
        assert (same_pixel(marked_reg, pixel_id(pair_a_reg, watch_addr, 1'b0)));
        if (a_mark <= DEPTH) assert (mark_reg[a_mark]);
      end
      if (b_pos_reg != 5'd0 && a_lead_reg == 2'd1 && b_shifts_reg >= watch_wide + 2'd2 && b_mark <= DEPTH) begin
        assert (mark_reg[b_mark]);
        if (a_shifts_reg < watch_wide + 2'd2) assert (same_pixel(marked_reg, pixel_id(b_pair_reg, watch_addr, 1'b0)));
      end
    end
  end
`endif

  // Properties
  // The sby tasks prove the result timing, word and skew-buffer groups
  // apart, so that each proof keeps only the state its group needs.
`ifdef GSN_FORMAL_AGG_WORD
  always @(*) begin
    if (started_reg && rst_n) begin
      if (watch_read) assert (pending_reg);
      if (watch_write) assert (!pending_reg);
      if (use_word && user_col == watch_addr) assert (same_pixel(held_part_reg[1], moved(user, up, 0)));
      if (use_word && user_col == watch_addr && has_left)
        assert (same_pixel(held_part_reg[0], moved(user, up, back)));
      if (use_word && user_col == watch_addr && has_right)
        assert (same_pixel(held_part_reg[2], moved(user, up, 1)));
    end
  end
`endif

`ifdef GSN_FORMAL_AGG_TIMING
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (path_write_a == {4{done_a}});
      assert (path_write_b == {4{done_b}});
    end
  end
`endif

`ifdef GSN_FORMAL_AGG_SKEW
  always @(*) begin
    if (started_reg && rst_n) begin
      if (use_skew && user_col == watch_addr)
        assert (mark_reg[SKEW] && same_pixel(marked_reg, moved(user, 2'd0, 0)));
      if (use_skew && has_left && user_col - 1'b1 == watch_addr)
        assert (mark_reg[SKEW+1] && same_pixel(marked_reg, moved(user, 2'd0, back)));
      if (use_skew && has_right && user_col + 1'b1 == watch_addr)
        assert (mark_reg[SKEW-1] && same_pixel(marked_reg, moved(user, 2'd0, 1)));
    end
  end
`endif

  // Reachability
  always @(*) begin
    if (started_reg && rst_n) begin
      cover (use_word && user_col == watch_addr && held_part_reg[1][ID_KNOWN]);
      cover (use_skew && user_col == watch_addr && mark_reg[SKEW]);
      cover (watch_read && pending_reg);
    end
  end

endmodule
