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
