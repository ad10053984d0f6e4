`include "gsn_defs.vh"

// One run-length-coded row of horizontal votes for the vertical pass. The
// encoder takes the row's columns in order and stores each new run as its
// start column and value, the first run in a register and the others in a
// RAM, up to RUNS runs. A run that finds no room marks the row as overflowed
// from its start column on. The decoder replays a closed row column by column,
// one column per tick, with the next run always waiting on the RAM's read
// port, so it reads at most one entry per column and never searches.
module gsn_refine_rlc #(
    parameter IMG_WIDTH = `GSN_IMG_WIDTH,
    parameter VALUE_W   = 8,
    parameter RUNS      = IMG_WIDTH / 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         enable,
    input  wire                         enc_tick,
    input  wire [$clog2(IMG_WIDTH)-1:0] enc_col,
    input  wire [          VALUE_W-1:0] enc_value,
    output wire                         enc_overflow,
    output wire                         enc_overflow_start,
    input  wire                         dec_tick,
    input  wire [$clog2(IMG_WIDTH)-1:0] dec_col,
    output wire [          VALUE_W-1:0] dec_value,
    output wire                         dec_overflow
);

  localparam COL_W = $clog2(IMG_WIDTH);
  localparam DEPTH = (RUNS - 1 < 2) ? 2 : RUNS - 1;
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(RUNS + 1);
  localparam ENTRY_W = COL_W + VALUE_W;
  localparam [31:0] RUNS_FULL = RUNS;
  localparam [COUNT_W-1:0] BUDGET = RUNS_FULL[COUNT_W-1:0];

  // Row state
  reg  [VALUE_W-1:0] first_value_reg;
  reg  [VALUE_W-1:0] last_value_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                overflow_reg;
  reg  [  COL_W-1:0] overflow_col_reg;

  // Encoder
  wire               enc_step = enable & enc_tick;
  wire               enc_first = enc_col == {COL_W{1'b0}};
  wire               new_run = ~enc_first & (enc_value != last_value_reg);
  wire               room = count_reg < BUDGET;
  wire               store = enc_step & new_run & ~overflow_reg & room;
  wire               refuse = new_run & ~overflow_reg & ~room;
  wire [COUNT_W-1:0] store_index = count_reg - 1'b1;
  wire [ ADDR_W-1:0] write_addr = store_index[ADDR_W-1:0];
  wire [ENTRY_W-1:0] write_entry = {enc_col, enc_value};

  assign enc_overflow = ~enc_first & (overflow_reg | refuse);
  assign enc_overflow_start = enc_step & ~enc_first & refuse;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg    <= {COUNT_W{1'b0}};
      overflow_reg <= 1'b0;
    end else if (enc_step) begin
      if (enc_first) begin
        count_reg    <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        overflow_reg <= 1'b0;
      end else if (store) begin
        count_reg <= count_reg + 1'b1;
      end else if (refuse) begin
        overflow_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_step) begin
      last_value_reg <= enc_value;
      if (enc_first) begin
        first_value_reg <= enc_value;
      end
      if (refuse) begin
        overflow_col_reg <= enc_col;
      end
    end
  end

  // Decoder
  // The entry on the read port is the run after the current one. It is read
  // in the tick that enters the current run, so it is there for the next tick.
  wire dec_step = enable & dec_tick;
  wire dec_first = dec_col == {COL_W{1'b0}};
  reg [COUNT_W-1:0] next_run_reg;
  reg [VALUE_W-1:0] value_reg;
  reg dec_overflow_reg;
  wire [ENTRY_W-1:0] read_entry;
  wire [COL_W-1:0] next_start = read_entry[ENTRY_W-1:VALUE_W];
  wire next_stored = next_run_reg < count_reg;
  wire enter_run = ~dec_first & next_stored & (next_start == dec_col);
  wire enter_overflow = ~dec_first & ~next_stored & overflow_reg & (overflow_col_reg == dec_col);
  wire [COUNT_W-1:0] read_run = dec_first ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : next_run_reg + 1'b1;
  wire [COUNT_W-1:0] read_index = read_run - 1'b1;
  wire read_en = dec_step & (dec_first | enter_run) & (read_run < BUDGET);

  always @(posedge clk) begin
    if (!rst_n) begin
      next_run_reg <= {COUNT_W{1'b0}};
    end else if (dec_step && (dec_first || enter_run)) begin
      next_run_reg <= read_run;
    end
  end

  always @(posedge clk) begin
    if (dec_step) begin
      if (dec_first) begin
        value_reg <= first_value_reg;
        dec_overflow_reg <= 1'b0;
      end else begin
        if (enter_run) begin
          value_reg <= read_entry[VALUE_W-1:0];
        end
        if (enter_overflow) begin
          dec_overflow_reg <= 1'b1;
        end
      end
    end
  end

  assign dec_value = value_reg;
  assign dec_overflow = dec_overflow_reg;

  // Runs after the first
  // The runs go to macros from 1,024 bits, below the wrapper's default. At 640
  // columns each RAM holds 1,264 bits, and the 18 of the refinement as flops
  // made up nearly two thirds of its cells.
  gsn_ram_1r1w #(
      .DEPTH         (DEPTH),
      .WIDTH         (ENTRY_W),
      .MACRO_MIN_BITS(1024)
  ) u_runs (
      .clk    (clk),
      .wr_en  (store),
      .wr_addr(write_addr),
      .wr_data(write_entry),
      .rd_en  (read_en),
      .rd_addr(read_index[ADDR_W-1:0]),
      .rd_data(read_entry)
  );

endmodule
