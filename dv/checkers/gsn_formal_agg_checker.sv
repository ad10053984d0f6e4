// Path-state properties of formal/gsn_formal_agg.sv, bound to every gsn_agg
`include "gsn_defs.vh"

module gsn_formal_agg_checker #(
    parameter int IMG_WIDTH = 1920,
    parameter int SKEW      = `GSN_SKEW
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pipe_en,
    input logic                         s_strobe,
    input logic                         s_slot_b,
    input logic                         s_valid,
    input logic [       `GSN_ROW_W-1:0] s_row,
    input logic [       `GSN_COL_W-1:0] s_col,
    input logic                         s_first,
    input logic                         s_last,
    input logic                         s_last_row,
    input logic [                  3:0] path_write_a,
    input logic [                  3:0] path_write_b,
    input logic                         skew_shift,
    input logic                         b_done,
    input logic                         ram_en,
    input logic                         ram_we,
    input logic [$clog2(IMG_WIDTH)-1:0] ram_addr,
    input logic                         word_load
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int Depth = SKEW + 1;
  localparam int Ages = 5;

  // A pixel by pair and column, with its row for messages. Pairs are
  // numbered from the slot stream: a pair begins with row A's first pixel,
  // and row B takes the number of the A row beside it. Row A of pair q finds
  // its upper predecessors in row B of pair q-1, which is the row above it
  // whenever row A is not row 0.
  typedef struct packed {
    logic                  known;
    logic [31:0]           pair;
    logic [`GSN_COL_W-1:0] col;
    logic                  last;
    logic                  last_row;
    logic [`GSN_ROW_W-1:0] row;
  } pixel_t;

  function automatic logic same_pixel(input pixel_t held, input pixel_t wanted);
    return held.known && held.pair == wanted.pair && held.col == wanted.col;
  endfunction

  function automatic pixel_t moved(input pixel_t pixel, input int pairs, input int cols);
    pixel_t result = pixel;
    result.pair = pixel.pair + 32'(pairs);
    result.col = pixel.col + `GSN_COL_W'(cols);
    return result;
  endfunction

  // Slots by age in enabled cycles
  logic [31:0] pair_a;
  logic [31:0] pair_b;
  logic        age_strobe[1:Ages];
  logic        age_valid [1:Ages];
  logic        age_b     [1:Ages];
  pixel_t      age_pixel [1:Ages];

  wire         capture = pipe_en && s_strobe;
  wire         a_starts = capture && s_valid && !s_slot_b && s_first;
  wire  [31:0] pair_now = a_starts ? pair_a + 1 : pair_a;
  pixel_t      pixel_in;

  always_comb begin
    pixel_in.known = 1'b1;
    pixel_in.pair = !s_slot_b ? pair_now : s_first ? pair_a : pair_b;
    pixel_in.col = s_col;
    pixel_in.last = s_last;
    pixel_in.last_row = s_last_row;
    pixel_in.row = s_row;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_a <= '0;
      pair_b <= '0;
      for (int age = 1; age <= Ages; age++) age_strobe[age] <= 1'b0;
    end else if (pipe_en) begin
      pair_a <= pair_now;
      if (capture && s_valid && s_slot_b && s_first) pair_b <= pair_a;
      age_strobe[1] <= s_strobe;
      age_valid[1] <= s_valid;
      age_b[1] <= s_slot_b;
      age_pixel[1] <= pixel_in;
      for (int age = 2; age <= Ages; age++) begin
        age_strobe[age] <= age_strobe[age-1];
        age_valid[age] <= age_valid[age-1];
        age_b[age] <= age_b[age-1];
        age_pixel[age] <= age_pixel[age-1];
      end
    end
  end

  // Path results
  // A pixel's results are written in the fourth enabled cycle after its
  // strobe and read from the fifth.
  wire    done_a = pipe_en && age_strobe[4] && age_valid[4] && !age_b[4];
  wire    done_b = pipe_en && age_strobe[4] && age_valid[4] && age_b[4];
  pixel_t result_a;
  pixel_t result_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_a.known <= 1'b0;
      result_b.known <= 1'b0;
    end else begin
      if (done_a) result_a <= age_pixel[4];
      if (done_b) result_b <= age_pixel[4];
    end
  end

  a_path_write_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) path_write_a == {4{done_a}})
  else $error("gsn_agg %m: row A path results not written exactly in the fourth cycle of their pixel");

  a_path_write_b :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) path_write_b == {4{done_b}})
  else $error("gsn_agg %m: row B path results not written exactly in the fourth cycle of their pixel");

  // Skew buffer, newest entry first
  pixel_t skew[1:Depth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 1; entry <= Depth; entry++) skew[entry].known <= 1'b0;
    end else if (skew_shift) begin
      skew[1] <= result_a;
      for (int entry = 2; entry <= Depth; entry++) skew[entry] <= skew[entry-1];
    end
  end

  // Path-row words
  // Each word keeps the pixels of its three parts. A word is pending from a
  // write of a row that another row will read until its one read.
  pixel_t                  write_upper;
  pixel_t                  write_upper_left;
  pixel_t                  word_upper_left [IMG_WIDTH];
  pixel_t                  word_upper      [IMG_WIDTH];
  pixel_t                  word_upper_right[IMG_WIDTH];
  logic   [IMG_WIDTH-1:0]  pending;
  pixel_t                  read_part       [3];
  pixel_t                  held_part       [3];

  wire ram_write = pipe_en && ram_en && ram_we;
  wire ram_read = pipe_en && ram_en && !ram_we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_upper.known <= 1'b0;
      write_upper_left.known <= 1'b0;
      pending <= '0;
      for (int column = 0; column < IMG_WIDTH; column++) begin
        word_upper_left[column].known <= 1'b0;
        word_upper[column].known <= 1'b0;
        word_upper_right[column].known <= 1'b0;
      end
      for (int part = 0; part < 3; part++) begin
        read_part[part].known <= 1'b0;
        held_part[part].known <= 1'b0;
      end
    end else begin
      if (b_done) begin
        write_upper_left <= write_upper;
        write_upper <= result_b;
      end
      if (ram_write) begin
        word_upper_left[ram_addr] <= write_upper_left;
        word_upper[ram_addr] <= write_upper;
        word_upper_right[ram_addr] <= result_b;
        pending[ram_addr] <= write_upper.known && !write_upper.last_row;
      end
      if (ram_read) begin
        read_part[0] <= word_upper_left[ram_addr];
        read_part[1] <= word_upper[ram_addr];
        read_part[2] <= word_upper_right[ram_addr];
        pending[ram_addr] <= 1'b0;
      end
      if (word_load) held_part <= read_part;
    end
  end

  a_word_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ram_read |-> pending[ram_addr])
  else $error("gsn_agg %m: path-row word %0d read before a B row wrote it", ram_addr);

  a_word_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ram_write |-> !pending[ram_addr])
  else
    $error(
        "gsn_agg %m: path-row word %0d of row %0d overwritten before it was read",
        ram_addr,
        word_upper[ram_addr].row
    );

  // Predecessors at the first path stage
  wire    use_any = pipe_en && age_strobe[1] && age_valid[1];
  pixel_t user;
  assign user = age_pixel[1];

  wire use_word = use_any && !age_b[1] && user.row != '0;
  wire use_skew = use_any && age_b[1];
  wire has_left = user.col != '0;
  wire has_right = !user.last;

  a_word_upper :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      use_word |-> same_pixel(held_part[1], moved(user, -1, 0)) &&
      (!has_left || same_pixel(held_part[0], moved(user, -1, -1))) &&
      (!has_right || same_pixel(held_part[2], moved(user, -1, 1))))
  else
    $error(
        "gsn_agg %m: path-row word used by row %0d column %0d does not hold row %0d",
        user.row,
        user.col,
        user.row - 1'b1
    );

  a_skew_upper :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      use_skew |-> same_pixel(skew[SKEW], moved(user, 0, 0)) &&
      (!has_left || same_pixel(skew[SKEW+1], moved(user, 0, -1))) &&
      (!has_right || same_pixel(skew[SKEW-1], moved(user, 0, 1))))
  else
    $error(
        "gsn_agg %m: skew-buffer entry used by row %0d column %0d does not hold row %0d",
        user.row,
        user.col,
        user.row - 1'b1
    );


  // Run report, read by make formal-sva
  int unsigned report_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_cycles <= 0;
    end else begin
      report_cycles <= report_cycles + 1;
    end
  end

  final $display("SVA twin gsn_formal_agg_checker %m: %0d cycles", report_cycles);
endmodule

bind gsn_agg gsn_formal_agg_checker #(
    .IMG_WIDTH(IMG_WIDTH)
) u_formal_agg_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pipe_en     (pipe_en),
    .s_strobe    (s_strobe),
    .s_slot_b    (s_slot_b),
    .s_valid     (s_valid),
    .s_row       (s_row),
    .s_col       (s_col),
    .s_first     (s_first),
    .s_last      (s_last),
    .s_last_row  (s_last_row),
    .path_write_a({
      u_upper_right.pipe_en && u_upper_right.load_reg[3] && u_upper_right.valid_reg[3] && !u_upper_right.slot_b_reg[3],
      u_upper.pipe_en && u_upper.load_reg[3] && u_upper.valid_reg[3] && !u_upper.slot_b_reg[3],
      u_upper_left.pipe_en && u_upper_left.load_reg[3] && u_upper_left.valid_reg[3] && !u_upper_left.slot_b_reg[3],
      u_left.pipe_en && u_left.load_reg[3] && u_left.valid_reg[3] && !u_left.slot_b_reg[3]
    }),
    .path_write_b({
      u_upper_right.pipe_en && u_upper_right.load_reg[3] && u_upper_right.valid_reg[3] && u_upper_right.slot_b_reg[3],
      u_upper.pipe_en && u_upper.load_reg[3] && u_upper.valid_reg[3] && u_upper.slot_b_reg[3],
      u_upper_left.pipe_en && u_upper_left.load_reg[3] && u_upper_left.valid_reg[3] && u_upper_left.slot_b_reg[3],
      u_left.pipe_en && u_left.load_reg[3] && u_left.valid_reg[3] && u_left.slot_b_reg[3]
    }),
    .skew_shift  (skew_shift),
    .b_done      (b_done),
    .ram_en      (ram_en),
    .ram_we      (~ram_read),
    .ram_addr    (ram_addr),
    .word_load   (pipe_en && phase_reg[1] && fetch_reg)
);
