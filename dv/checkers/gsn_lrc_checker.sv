// Checker for gsn_lrc, bound to every instance
// Every right column that arrives is recorded with its row, and the right
// disparity that the unit looks up for a pixel must be the one recorded for
// that column in the pixel's own row.
`include "gsn_defs.vh"

module gsn_lrc_checker #(
    parameter int IMG_WIDTH  = 1920,
    parameter int IMG_HEIGHT = 1200,
    parameter int NUM_DISP   = 128
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the check fields of the banks are needed here.
    input logic [               `GSN_CFG_W-1:0] cfg_bank0,
    input logic [               `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 s_strobe,
    input logic                                 s_slot_b,
    input logic                                 s_valid,
    input logic [                         11:0] s_row,
    input logic [                         11:0] s_col,
    input logic                                 s_tag,
    input logic                                 s_last,
    input logic [         $clog2(NUM_DISP)-1:0] s_best,
    input logic                                 s_best_ok,
    input logic                                 s_unique,
    input logic [         $clog2(NUM_DISP)-1:0] s_rv_index,
    input logic [NUM_DISP*$clog2(NUM_DISP)-1:0] s_rv_tail,
    input logic                                 m_strobe,
    input logic                                 m_slot_b,
    input logic                                 m_valid,
    input logic [                         11:0] m_row,
    input logic [                         11:0] m_col,
    input logic                                 m_tag,
    input logic [                         15:0] m_disp,
    input logic [                          7:0] m_conf,
    input logic                                 m_ok,
    input logic [         $clog2(NUM_DISP)-1:0] m_index,
    input logic                                 look_strobe,
    input logic                                 look_live,
    input logic [         $clog2(NUM_DISP)-1:0] look_right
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
  localparam longint LATENCY = 4 * NUM_DISP + 7;

  typedef struct packed {
    logic               slot_b;
    logic               tag;
    logic [11:0]        row;
    logic [11:0]        col;
    logic [INDEX_W-1:0] best;
    logic               best_ok;
    logic               unique_ok;
    longint             cycle;
  } slot_t;

  function automatic int offset_of(input logic tag);
    return tag ? int'(cfg_bank1[`GSN_CFG_OFFSET]) : int'(cfg_bank0[`GSN_CFG_OFFSET]);
  endfunction

  // Slot order
  logic m_strobe_seen;

  gsn_slot_checker #(
      .UNIT   ("gsn_lrc"),
      .STREAM ("output"),
      .CADENCE("no_two")
  ) u_output_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe_en(pipe_en),
      .strobe (m_strobe),
      .slot_b (m_slot_b),
      .started(),
      .seen   (m_strobe_seen)
  );

  // No pixel before the first slot
  // A consumer that watches the level of valid would take a pixel here.
  a_no_valid_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (!m_strobe_seen && !m_strobe) |-> !m_valid)
  else $error("gsn_lrc %m: valid before the first output slot");

  // Output word
  a_invalid_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pipe_en && m_strobe && m_valid && !m_ok) |-> (m_disp == 16'hFFFF && m_conf == 8'd0))
  else $error("gsn_lrc %m: invalid pixel with disparity %h, confidence %0d", m_disp, m_conf);

  a_valid_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pipe_en && m_strobe && m_valid && m_ok) |-> m_disp != 16'hFFFF)
  else $error("gsn_lrc %m: valid pixel with the invalid disparity");

  // Right-view records
  // The check waits for the pixel at the output, a few cycles after the
  // lookup, so the record of the row before is kept as well.
  logic [12:0] record_key[2][IMG_WIDTH][2];
  logic [INDEX_W-1:0] record_disp[2][IMG_WIDTH][2];
  logic record_known[2][IMG_WIDTH][2];
  slot_t pending[$];
  logic [INDEX_W-1:0] looked[$];
  longint enabled_cycles;

  task automatic record(input bit stream, input int column, input logic [12:0] key,
                        input logic [INDEX_W-1:0] disp);
    if (column >= 0 && column < IMG_WIDTH) begin
      if (record_known[stream][column][0] && record_key[stream][column][0] != key) begin
        record_key[stream][column][1]   = record_key[stream][column][0];
        record_disp[stream][column][1]  = record_disp[stream][column][0];
        record_known[stream][column][1] = 1'b1;
      end
      record_key[stream][column][0]   = key;
      record_disp[stream][column][0]  = disp;
      record_known[stream][column][0] = 1'b1;
    end
  endtask

  function automatic int generation(input bit stream, input int column, input logic [12:0] key);
    if (column < 0 || column >= IMG_WIDTH) return -1;
    for (int age = 0; age < 2; age++) begin
      if (record_known[stream][column][age] && record_key[stream][column][age] == key) return age;
    end
    return -1;
  endfunction

  /* verilator lint_off BLKSEQ */
  // The records are a testbench model, updated in program order within a clock.
  always @(posedge clk) begin
    int stream;
    int column;
    int k;
    int error;
    int age;
    logic lrc_en;
    logic [3:0] tolerance;
    slot_t sent;
    logic [INDEX_W-1:0] right;

    if (!rst_n) begin
      enabled_cycles = 0;
      pending.delete();
      looked.delete();
      for (stream = 0; stream < 2; stream++) begin
        for (column = 0; column < IMG_WIDTH; column++) begin
          record_known[stream][column][0] = 1'b0;
          record_known[stream][column][1] = 1'b0;
        end
      end
    end else if (pipe_en && reset_seen) begin
      enabled_cycles++;

      // Looked-up right disparity
      if (look_strobe && look_live) looked.push_back(look_right);

      // Output slot
      if (m_strobe && m_valid) begin
        a_output_expected :
        assert (pending.size() > 0 && looked.size() > 0)
        else $error("gsn_lrc %m: output at row %0d col %0d with no input", m_row, m_col);
        if (pending.size() > 0 && looked.size() > 0) begin
          sent  = pending.pop_front();
          right = looked.pop_front();
          a_order :
          assert (sent.slot_b == m_slot_b && sent.tag == m_tag && sent.row == m_row &&
                  sent.col == m_col && sent.best == m_index)
          else
            $error(
                "gsn_lrc %m: output row %0d col %0d, expected row %0d col %0d",
                m_row,
                m_col,
                sent.row,
                sent.col
            );
          a_latency :
          assert (enabled_cycles - sent.cycle == LATENCY)
          else
            $error("gsn_lrc %m: latency %0d, expected %0d", enabled_cycles - sent.cycle, LATENCY);

          stream = int'(sent.slot_b);
          column = int'(sent.col) - offset_of(sent.tag) - int'(sent.best);
          lrc_en = sent.tag ? cfg_bank1[`GSN_CFG_LRC_EN] : cfg_bank0[`GSN_CFG_LRC_EN];
          tolerance = sent.tag ? cfg_bank1[`GSN_CFG_LRC_TOL] : cfg_bank0[`GSN_CFG_LRC_TOL];
          if (sent.best_ok && column >= 0) begin
            age = generation(stream[0], column, {sent.tag, sent.row});
            a_right_known :
            assert (age >= 0)
            else
              $error(
                  "gsn_lrc %m: row %0d col %0d needs right column %0d before it closed",
                  sent.row,
                  sent.col,
                  column
              );
            if (age >= 0) begin
              a_right_value :
              assert (right == record_disp[stream][column][age])
              else
                $error(
                    "gsn_lrc %m: row %0d col %0d read %0d for right column %0d, closed as %0d",
                    sent.row,
                    sent.col,
                    right,
                    column,
                    record_disp[stream][column][age]
                );
            end
          end
          error = (int'(sent.best) > int'(right)) ? int'(sent.best) - int'(right) :
              int'(right) - int'(sent.best);
          a_ok_rule :
          assert (m_ok == (sent.best_ok && sent.unique_ok && (!lrc_en || error <= tolerance)))
          else
            $error(
                "gsn_lrc %m: row %0d col %0d valid %0d against the rule", sent.row, sent.col, m_ok
            );
        end
      end

      // Closed right columns
      if (s_strobe && s_valid) begin
        stream = int'(s_slot_b);
        record(stream[0], int'(s_col) - offset_of(s_tag) - (NUM_DISP - 1), {s_tag, s_row},
               s_rv_index);
        if (s_last) begin
          for (k = 0; k < NUM_DISP; k++) begin
            record(stream[0], IMG_WIDTH - 1 - offset_of(s_tag) - k, {s_tag, s_row},
                   s_rv_tail[k*INDEX_W+:INDEX_W]);
          end
        end
        pending.push_back('{s_slot_b, s_tag, s_row, s_col, s_best, s_best_ok, s_unique,
                          enabled_cycles});
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Build sizes
  initial begin
    a_size :
    assert (IMG_WIDTH % 4 == 0 && IMG_WIDTH >= 12 && IMG_HEIGHT >= 8 &&
            NUM_DISP >= 8 && NUM_DISP <= 128 && (NUM_DISP & (NUM_DISP - 1)) == 0)
    else
      $error("gsn_lrc %m: build size %0dx%0d, D %0d not allowed", IMG_WIDTH, IMG_HEIGHT, NUM_DISP);
  end

endmodule

bind gsn_lrc gsn_lrc_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT),
    .NUM_DISP  (NUM_DISP)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .pipe_en    (pipe_en),
    .cfg_bank0  (cfg_bank0),
    .cfg_bank1  (cfg_bank1),
    .s_strobe   (s_strobe),
    .s_slot_b   (s_slot_b),
    .s_valid    (s_valid),
    .s_row      (s_row),
    .s_col      (s_col),
    .s_tag      (s_tag),
    .s_last     (s_last),
    .s_best     (s_best),
    .s_best_ok  (s_best_ok),
    .s_unique   (s_unique),
    .s_rv_index (s_rv_index),
    .s_rv_tail  (s_rv_tail),
    .m_strobe   (m_strobe),
    .m_slot_b   (m_slot_b),
    .m_valid    (m_valid),
    .m_row      (m_row),
    .m_col      (m_col),
    .m_tag      (m_tag),
    .m_disp     (m_disp),
    .m_conf     (m_conf),
    .m_ok       (m_ok),
    .m_index    (m_index),
    .look_strobe(s_strobe),
    .look_live  (hold_live_reg),
    .look_right (right_disp)
);
