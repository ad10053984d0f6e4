`include "gsn_defs.vh"

// Mode of up to TAPS values with ties to the lowest, for the horizontal and
// the vertical vote. Each member counts the members equal to it, and a max
// tree over the keys {count, ~value} picks the winner. The result follows its
// taps by $clog2(TAPS) + 2 enabled cycles.
module gsn_refine_mode #(
    parameter TAPS    = 17,
    parameter VALUE_W = 7
) (
    input  wire                    clk,
    input  wire                    enable,
    input  wire [TAPS*VALUE_W-1:0] value,
    input  wire [        TAPS-1:0] member,
    output wire                    vote_valid,
    output wire [     VALUE_W-1:0] vote
);

  localparam GROUP = 8;
  localparam GROUPS = (TAPS + GROUP - 1) / GROUP;
  localparam PART_W = $clog2(GROUP + 1);
  localparam COUNT_W = $clog2(TAPS + 1);
  localparam KEY_W = COUNT_W + VALUE_W;
  localparam LEVELS = $clog2(TAPS);

  function [PART_W-1:0] popcount;
    input [GROUP-1:0] bits;
    integer n;
    begin
      popcount = {PART_W{1'b0}};
      for (n = 0; n < GROUP; n = n + 1) begin
        popcount = popcount + {{(PART_W - 1) {1'b0}}, bits[n]};
      end
    end
  endfunction

  function [KEY_W-1:0] larger;
    input [KEY_W-1:0] a;
    input [KEY_W-1:0] b;
    begin
      larger = (a >= b) ? a : b;
    end
  endfunction

  // Keys at tree level n, with the level's width halved and rounded up
  function integer level_size;
    input integer level;
    integer n;
    begin
      level_size = TAPS;
      for (n = 0; n < level; n = n + 1) begin
        level_size = (level_size + 1) / 2;
      end
    end
  endfunction

  integer i;
  integer j;
  integer k;
  genvar g;

  // Hit stage
  reg [         TAPS*TAPS-1:0] same;
  reg [      GROUPS*GROUP-1:0] hit;
  reg [TAPS*GROUPS*PART_W-1:0] part_next;
  reg [TAPS*GROUPS*PART_W-1:0] part_reg;
  reg [              TAPS-1:0] member_reg;
  reg [      TAPS*VALUE_W-1:0] value_reg;

  // Each pair of positions is compared once
  always @* begin
    for (i = 0; i < TAPS; i = i + 1) begin
      for (j = 0; j < TAPS; j = j + 1) begin
        if (j < i) begin
          same[i*TAPS+j] = same[j*TAPS+i];
        end else if (j == i) begin
          same[i*TAPS+j] = 1'b1;
        end else begin
          same[i*TAPS+j] = value[j*VALUE_W+:VALUE_W] == value[i*VALUE_W+:VALUE_W];
        end
      end
    end
  end

  always @* begin
    hit = {GROUPS * GROUP{1'b0}};
    for (i = 0; i < TAPS; i = i + 1) begin
      for (j = 0; j < TAPS; j = j + 1) begin
        hit[j] = member[j] & same[i*TAPS+j];
      end
      for (k = 0; k < GROUPS; k = k + 1) begin
        part_next[(i*GROUPS+k)*PART_W+:PART_W] = popcount(hit[k*GROUP+:GROUP]);
      end
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      part_reg   <= part_next;
      member_reg <= member;
      value_reg  <= value;
    end
  end

  // Key stage
  reg [COUNT_W-1:0] count;
  reg [TAPS*KEY_W-1:0] key_next;
  reg [TAPS*KEY_W-1:0] key_reg;

  always @* begin
    for (i = 0; i < TAPS; i = i + 1) begin
      count = {COUNT_W{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        count = count + {{(COUNT_W - PART_W) {1'b0}}, part_reg[(i*GROUPS+k)*PART_W+:PART_W]};
      end
      key_next[i*KEY_W+:KEY_W] = member_reg[i] ? {count, ~value_reg[i*VALUE_W+:VALUE_W]} :
          {KEY_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      key_reg <= key_next;
    end
  end

  // Max tree
  generate
    for (g = 0; g < LEVELS; g = g + 1) begin : g_level
      localparam IN_SIZE = level_size(g);
      localparam OUT_SIZE = level_size(g + 1);
      reg  [OUT_SIZE*KEY_W-1:0] keys_reg;
      wire [ IN_SIZE*KEY_W-1:0] keys_in;

      if (g == 0) begin : g_first
        assign keys_in = key_reg;
      end else begin : g_next
        assign keys_in = g_level[g-1].keys_reg;
      end

      always @(posedge clk) begin
        if (enable) begin
          for (i = 0; i < OUT_SIZE; i = i + 1) begin
            if (2 * i + 1 < IN_SIZE) begin
              keys_reg[i*KEY_W+:KEY_W] <=
                  larger(keys_in[2*i*KEY_W+:KEY_W], keys_in[(2*i+1)*KEY_W+:KEY_W]);
            end else begin
              keys_reg[i*KEY_W+:KEY_W] <= keys_in[2*i*KEY_W+:KEY_W];
            end
          end
        end
      end
    end
  endgenerate

  wire [KEY_W-1:0] best = g_level[LEVELS-1].keys_reg;

  // A count of zero means no member
  assign vote_valid = |best[KEY_W-1:VALUE_W];
  assign vote = ~best[VALUE_W-1:0];

endmodule
