// Proof harness for one run-length line of the vertical refine pass
`include "gsn_defs.vh"

module gsn_formal_rlc #(
    parameter IMG_WIDTH = `GSN_IMG_WIDTH,
    parameter NUM_DISP  = `GSN_NUM_DISP,
    parameter RUNS      = IMG_WIDTH / 8
) (
    input clk,
    input rst_n,
    input enable,

    input [$clog2(NUM_DISP):0] value,
    input                      again
);

  localparam COL_W = $clog2(IMG_WIDTH);
  localparam VALUE_W = $clog2(NUM_DISP) + 1;
  localparam RUN_W = $clog2(RUNS + 2);
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [RUN_W-1:0] BUDGET = RUNS;

  // Line under proof
  reg                decode_reg;
  reg  [  COL_W-1:0] col_reg;
  wire               enc_overflow;
  wire               enc_overflow_start;
  wire [VALUE_W-1:0] dec_value;
  wire               dec_overflow;

  gsn_refine_rlc #(
      .IMG_WIDTH(IMG_WIDTH),
      .VALUE_W  (VALUE_W),
      .RUNS     (RUNS)
  ) u_line (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (enable),
      .enc_tick          (!decode_reg),
      .enc_col           (col_reg),
      .enc_value         (value),
      .enc_overflow      (enc_overflow),
      .enc_overflow_start(enc_overflow_start),
      .dec_tick          (decode_reg),
      .dec_col           (col_reg),
      .dec_value         (dec_value),
      .dec_overflow      (dec_overflow)
  );

  // Row sequence
  // A row is encoded in column order and then decoded in column order any
  // number of times before the next row is encoded. A step is a tick in an
  // enabled cycle, and enable is free.
  wire step = rst_n && enable;
  wire encode_step = step && !decode_reg;
  wire decode_step = step && decode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_reg <= 1'b0;
      col_reg    <= {COL_W{1'b0}};
    end else if (step) begin
      if (col_reg == LAST_COL) begin
        col_reg <= {COL_W{1'b0}};
        if (!decode_reg || !again) begin
          decode_reg <= !decode_reg;
        end
      end else begin
        col_reg <= col_reg + 1'b1;
      end
    end
  end

  // Reference row
  // The harness keeps the whole row, the start of every stored run and the
  // first column that found no room.
  reg [VALUE_W-1:0] row_value[0:IMG_WIDTH-1];
  reg [COL_W-1:0] run_start[0:RUNS-1];
  reg [VALUE_W-1:0] run_value[0:RUNS-1];
  reg [RUN_W-1:0] runs_reg;
  reg [COL_W-1:0] overflow_col_reg;
  reg [RUN_W-1:0] col_run[0:IMG_WIDTH-1];

  wire first = col_reg == {COL_W{1'b0}};
  wire new_run = !first && value != row_value[col_reg-1'b1];
  wire [RUN_W-1:0] runs_next = first ? {{(RUN_W - 1) {1'b0}}, 1'b1} :
      (new_run && runs_reg <= BUDGET) ? runs_reg + 1'b1 : runs_reg;
  wire overflowed = runs_reg > BUDGET;

  integer n;
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      runs_reg <= {RUN_W{1'b0}};
    end else if (encode_step) begin
      runs_reg <= runs_next;
    end
  end

  always @(posedge clk) begin
    if (encode_step) begin
      row_value[col_reg] <= value;
      col_run[col_reg]   <= runs_next - 1'b1;
      if (first || (new_run && runs_reg < BUDGET)) begin
        run_start[runs_next-1'b1] <= col_reg;
        run_value[runs_next-1'b1] <= value;
      end
      if (new_run && runs_reg == BUDGET) begin
        overflow_col_reg <= col_reg;
      end
    end
  end

  // Last decode step
  reg             decoded_reg;
  reg [COL_W-1:0] decoded_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decoded_reg <= 1'b0;
    end else if (step) begin
      decoded_reg <= decode_step;
    end
  end

  always @(posedge clk) begin
    if (decode_step) begin
      decoded_col_reg <= col_reg;
    end
  end

  // Properties
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire decoded_overflow = overflowed && decoded_col_reg >= overflow_col_reg;

  always @* begin
    if (!started_reg) assume (!rst_n);

    if (started_reg && rst_n) begin
      // Encoder status of the column being encoded
      if (!decode_reg) begin
        assert (enc_overflow == (!first && runs_next > BUDGET));
      end
      assert (enc_overflow_start == (encode_step && new_run && runs_reg == BUDGET));

      // Round trip: a column of a row within budget decodes to its value, and
      // the row's columns from the first without a run decode as overflowed
      if (decoded_reg) begin
        assert (dec_overflow == decoded_overflow);
        if (!decoded_overflow) assert (dec_value == row_value[decoded_col_reg]);
      end
    end
  end

  // Invariants for the induction
  // A column is filled once encoded in this row. Its run index grows by one
  // at every change of value until the budget is reached.
  wire [COL_W-1:0] last_filled = decode_reg ? LAST_COL : col_reg - 1'b1;
  wire [RUN_W-1:0] stored_runs = overflowed ? BUDGET : runs_reg;

  always @* begin
    if (started_reg && rst_n) begin
      assert (runs_reg <= BUDGET + 1'b1);
      assert (col_reg <= LAST_COL);
      if (decode_reg || !first) begin
        assert (runs_reg == col_run[last_filled] + 1'b1);
        assert (col_run[0] == {RUN_W{1'b0}});
        for (c = 1; c < IMG_WIDTH; c = c + 1) begin
          if (c <= last_filled) begin
            assert (col_run[c] == col_run[c-1] +
                    (row_value[c] != row_value[c-1] && col_run[c-1] < BUDGET));
          end
        end
        for (n = 0; n < RUNS; n = n + 1) begin
          if (n < stored_runs) begin
            assert (run_start[n] <= last_filled);
            assert (col_run[run_start[n]] == n);
            assert (row_value[run_start[n]] == run_value[n]);
            if (n == 0)
              assert (run_start[n] == {COL_W{1'b0}});
              else assert (run_start[n] != {COL_W{1'b0}} && col_run[run_start[n]-1'b1] == n - 1);
          end
        end
        if (overflowed) begin
          assert (overflow_col_reg != {COL_W{1'b0}} && overflow_col_reg <= last_filled);
          assert (col_run[overflow_col_reg] == BUDGET);
          assert (col_run[overflow_col_reg-1'b1] == BUDGET - 1'b1);
        end
        assert (u_line.count_reg == stored_runs);
        assert (u_line.overflow_reg == overflowed);
        assert (u_line.first_value_reg == row_value[0]);
        if (overflowed) assert (u_line.overflow_col_reg == overflow_col_reg);
        if (!decode_reg) assert (u_line.last_value_reg == row_value[col_reg-1'b1]);
        for (n = 1; n < RUNS; n = n + 1) begin
          if (n < stored_runs) begin
            assert (u_line.u_runs.g_array.mem[n-1] == {run_start[n], run_value[n]});
          end
        end
      end
      if (decode_reg && !first) begin
        assert (decoded_reg);
        assert (decoded_col_reg == col_reg - 1'b1);
      end
      if (decode_reg && decoded_reg) begin
        assert (u_line.next_run_reg ==
                ((col_run[decoded_col_reg] + 1'b1 > BUDGET) ? BUDGET : col_run[decoded_col_reg] + 1'b1));
        if (u_line.next_run_reg < u_line.count_reg) begin
          assert (u_line.u_runs.g_array.rd_data_reg ==
                  {run_start[u_line.next_run_reg], run_value[u_line.next_run_reg]});
        end
      end
    end
  end

  // Covers: a row that fills the budget exactly comes back whole, and a row
  // that overflows is read past its first column without a run
  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      cover (decoded_reg && decoded_col_reg == LAST_COL && runs_reg == BUDGET);
      cover (decoded_reg && decoded_overflow && decoded_col_reg == LAST_COL);
    end
  end

endmodule
