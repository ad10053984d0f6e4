// Run-length line properties of formal/gsn_formal_rlc.sv, bound to every line
module gsn_formal_rlc_checker #(
    parameter int IMG_WIDTH = 12,
    parameter int VALUE_W   = 4,
    parameter int RUNS      = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         enable,
    input logic                         enc_tick,
    input logic [$clog2(IMG_WIDTH)-1:0] enc_col,
    input logic [          VALUE_W-1:0] enc_value,
    input logic                         enc_overflow,
    input logic                         enc_overflow_start,
    input logic                         dec_tick,
    input logic [$clog2(IMG_WIDTH)-1:0] dec_col,
    input logic [          VALUE_W-1:0] dec_value,
    input logic                         dec_overflow
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Reference row, kept whole
  logic [VALUE_W-1:0] row_value                              [IMG_WIDTH];
  int                 runs;
  int                 overflow_col;
  logic               closed;
  logic               new_run;
  int                 runs_next;

  wire                enc_step = rst_n && enable && enc_tick;
  wire                dec_step = rst_n && enable && dec_tick;

  always_comb begin
    new_run   = enc_col != 0 && enc_value != row_value[int'(enc_col)-1];
    runs_next = (enc_col == 0) ? 1 : runs + int'(new_run && runs <= RUNS);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      runs   <= 0;
      closed <= 1'b0;
    end else if (enc_step) begin
      row_value[enc_col] <= enc_value;
      runs <= runs_next;
      closed <= int'(enc_col) == IMG_WIDTH - 1;
      if (new_run && runs == RUNS) overflow_col <= int'(enc_col);
    end
  end

  // Encoder status of the column being encoded
  a_enc_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enc_step |-> enc_overflow == (enc_col != 0 && runs_next > RUNS))
  else $error("gsn_refine_rlc %m: overflow status %0b at column %0d", enc_overflow, enc_col);

  a_enc_overflow_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enc_overflow_start == (enc_step && new_run && runs == RUNS))
  else $error("gsn_refine_rlc %m: overflow count %0b at column %0d", enc_overflow_start, enc_col);

  // Only closed rows are decoded, never while the line is written
  a_decode_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dec_step |-> closed && !enc_step)
  else $error("gsn_refine_rlc %m: decode of a row that is not closed");

  // Round trip
  // The column decoded in a step is there the cycle after: the encoded value
  // while the row is within budget, and the overflow flag from the first
  // column that found no run.
  logic               decoded;
  logic               expect_overflow;
  logic [VALUE_W-1:0] expect_value;
  int                 decoded_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded <= 1'b0;
    end else begin
      decoded <= dec_step;
      if (dec_step) begin
        expect_overflow <= runs > RUNS && int'(dec_col) >= overflow_col;
        expect_value <= row_value[dec_col];
        decoded_col <= int'(dec_col);
      end
    end
  end

  a_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decoded |-> dec_overflow == expect_overflow && (expect_overflow || dec_value == expect_value))
  else
    $error(
        "gsn_refine_rlc %m: column %0d decoded as %0h overflow %0b, expected %0h overflow %0b",
        decoded_col,
        dec_value,
        dec_overflow,
        expect_value,
        expect_overflow
    );

endmodule

bind gsn_refine_rlc gsn_formal_rlc_checker #(
    .IMG_WIDTH(IMG_WIDTH),
    .VALUE_W  (VALUE_W),
    .RUNS     (RUNS)
) u_formal_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .enable            (enable),
    .enc_tick          (enc_tick),
    .enc_col           (enc_col),
    .enc_value         (enc_value),
    .enc_overflow      (enc_overflow),
    .enc_overflow_start(enc_overflow_start),
    .dec_tick          (dec_tick),
    .dec_col           (dec_col),
    .dec_value         (dec_value),
    .dec_overflow      (dec_overflow)
);
