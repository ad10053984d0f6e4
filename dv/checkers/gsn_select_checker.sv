// Checker for gsn_select, bound to every instance
// The checker keeps the sums of the last two rows of each row stream and
// searches them for every right column that the unit closes.
module gsn_select_checker #(
    parameter int IMG_WIDTH  = 1920,
    parameter int IMG_HEIGHT = 1200,
    parameter int NUM_DISP   = 128
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pipe_en,
    input logic                                 s_strobe,
    input logic                                 s_slot_b,
    input logic                                 s_valid,
    input logic [                         11:0] s_row,
    input logic [                         11:0] s_col,
    input logic                                 s_tag,
    input logic                                 s_first,
    input logic [              NUM_DISP*10-1:0] s_sum,
    input logic                                 m_strobe,
    input logic                                 m_slot_b,
    input logic                                 m_valid,
    input logic [                         11:0] m_row,
    input logic [                         11:0] m_col,
    input logic                                 m_tag,
    input logic                                 m_last,
    input logic                                 m_best_ok,
    input logic [                          4:0] m_frac,
    input logic [         $clog2(NUM_DISP)-1:0] m_rv_index,
    input logic [NUM_DISP*$clog2(NUM_DISP)-1:0] m_rv_tail
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int INDEX_W = $clog2(NUM_DISP);
  localparam longint LATENCY = longint'(INDEX_W) + 9;

  typedef struct packed {
    logic        slot_b;
    logic        tag;
    logic [11:0] row;
    logic [11:0] col;
    longint      cycle;
  } slot_t;

  // Build sizes
  initial begin
    a_size :
    assert (IMG_WIDTH % 4 == 0 && IMG_WIDTH >= 12 && IMG_HEIGHT >= 8 &&
            NUM_DISP >= 8 && NUM_DISP <= 128 && (NUM_DISP & (NUM_DISP - 1)) == 0)
    else
      $error(
          "gsn_select %m: build size %0dx%0d, D %0d not allowed", IMG_WIDTH, IMG_HEIGHT, NUM_DISP
      );
  end

  // Slot order
  gsn_slot_checker #(
      .UNIT   ("gsn_select"),
      .STREAM ("output"),
      .CADENCE("no_two")
  ) u_output_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe_en(pipe_en),
      .strobe (m_strobe),
      .slot_b (m_slot_b),
      .started(),
      .seen   ()
  );

  gsn_slot_checker #(
      .UNIT   ("gsn_select"),
      .STREAM ("input"),
      .CADENCE("none")
  ) u_input_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe_en(pipe_en),
      .strobe (s_strobe),
      .slot_b (s_slot_b),
      .started(),
      .seen   ()
  );

  // Fraction range
  a_frac_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pipe_en && m_strobe && m_valid && m_best_ok) |-> ($signed(
      m_frac
  ) >= -5'sd8 && $signed(
      m_frac
  ) <= 5'sd8))
  else $error("gsn_select %m: fraction %0d out of range", $signed(m_frac));

  // Row records
  logic [9:0] volume[2][2][IMG_WIDTH][NUM_DISP];
  logic [12:0] row_key[2][2];
  logic row_known[2][2];
  logic bank_now[2];
  slot_t pending[$];
  longint enabled_cycles;

  function automatic int best_of(input bit stream, input bit bank, input int base, input int last);
    int best;
    int d;
    best = 0;
    for (d = 1; d <= last && base + d < IMG_WIDTH; d++) begin
      if (volume[stream][bank][base+d][d] < volume[stream][bank][base+best][best]) best = d;
    end
    return best;
  endfunction

  /* verilator lint_off BLKSEQ */
  // The records are a testbench model, updated in program order within a clock.
  always @(posedge clk) begin
    int stream;
    int bank;
    int base;
    int k;
    int expected;
    slot_t sent;

    if (!rst_n) begin
      enabled_cycles = 0;
      pending.delete();
      for (stream = 0; stream < 2; stream++) begin
        bank_now[stream] = 1'b0;
        row_known[stream][0] = 1'b0;
        row_known[stream][1] = 1'b0;
      end
    end else if (pipe_en) begin
      enabled_cycles++;

      // Output slot
      if (m_strobe && m_valid) begin
        a_output_expected :
        assert (pending.size() > 0)
        else $error("gsn_select %m: output at row %0d col %0d with no input", m_row, m_col);
        if (pending.size() > 0) begin
          sent = pending.pop_front();
          a_order :
          assert (sent.slot_b == m_slot_b && sent.tag == m_tag && sent.row == m_row &&
                  sent.col == m_col)
          else
            $error(
                "gsn_select %m: output row %0d col %0d, expected row %0d col %0d",
                m_row,
                m_col,
                sent.row,
                sent.col
            );
          a_latency :
          assert (enabled_cycles - sent.cycle == LATENCY)
          else
            $error(
                "gsn_select %m: latency %0d, expected %0d", enabled_cycles - sent.cycle, LATENCY
            );
        end

        stream = int'(m_slot_b);
        bank   = -1;
        for (k = 0; k < 2; k++) begin
          if (row_known[stream][k] && row_key[stream][k] == {m_tag, m_row}) bank = k;
        end
        a_row_recorded :
        assert (bank >= 0)
        else $error("gsn_select %m: no record of row %0d", m_row);

        // Right column closed by this pixel
        base = int'(m_col) - (NUM_DISP - 1);
        if (bank >= 0 && base >= 0) begin
          expected = best_of(stream[0], bank[0], base, NUM_DISP - 1);
          a_right_single :
          assert (int'(m_rv_index) == expected)
          else
            $error(
                "gsn_select %m: row %0d right column u=%0d: %0d, full search %0d",
                m_row,
                base,
                m_rv_index,
                expected
            );
        end

        // Right columns closed by the end of the row
        if (bank >= 0 && m_last) begin
          for (k = 0; k < NUM_DISP; k++) begin
            base = IMG_WIDTH - 1 - k;
            if (base >= 0) begin
              expected = best_of(stream[0], bank[0], base, k);
              a_right_tail :
              assert (int'(m_rv_tail[k*INDEX_W+:INDEX_W]) == expected)
              else
                $error(
                    "gsn_select %m: row %0d tail entry %0d: %0d, full search %0d",
                    m_row,
                    k,
                    m_rv_tail[k*INDEX_W+:INDEX_W],
                    expected
                );
            end
          end
        end
      end

      // Input slot
      if (s_strobe && s_valid) begin
        a_col_range :
        assert (int'(s_col) < IMG_WIDTH)
        else $error("gsn_select %m: column %0d past the width", s_col);
        stream = int'(s_slot_b);
        if (s_first) begin
          bank_now[stream] = !bank_now[stream];
          row_key[stream][bank_now[stream]] = {s_tag, s_row};
          row_known[stream][bank_now[stream]] = 1'b1;
        end
        if (int'(s_col) < IMG_WIDTH) begin
          for (k = 0; k < NUM_DISP; k++) begin
            volume[stream][bank_now[stream]][int'(s_col)][k] = s_sum[k*10+:10];
          end
        end
        pending.push_back('{s_slot_b, s_tag, s_row, s_col, enabled_cycles});
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind gsn_select gsn_select_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT),
    .NUM_DISP  (NUM_DISP)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .pipe_en   (pipe_en),
    .s_strobe  (s_strobe),
    .s_slot_b  (s_slot_b),
    .s_valid   (s_valid),
    .s_row     (s_row),
    .s_col     (s_col),
    .s_tag     (s_tag),
    .s_first   (s_first),
    .s_sum     (s_sum),
    .m_strobe  (m_strobe),
    .m_slot_b  (m_slot_b),
    .m_valid   (m_valid),
    .m_row     (m_row),
    .m_col     (m_col),
    .m_tag     (m_tag),
    .m_last    (m_last),
    .m_best_ok (m_best_ok),
    .m_frac    (m_frac),
    .m_rv_index(m_rv_index),
    .m_rv_tail (m_rv_tail)
);
