// Pacing test of gsn_top's row events, target engine and pacer on a stub datapath

`include "gsn_defs.vh"

module tb_gsn_top_pace;

  localparam int W = `GSN_IMG_WIDTH;
  localparam int H = `GSN_IMG_HEIGHT;
  localparam int D = `GSN_NUM_DISP;
  localparam int ROW_W = `GSN_ROW_W;
  localparam int TIME_W = `GSN_TIME_W;
  localparam int QUEUE_W = 1 + ROW_W + ROW_W + 1;
  localparam int TARGET_W = 1 + ROW_W + 2 * TIME_W;
  localparam int LATE_W = 1 + 2 * TIME_W;
  localparam int BOUND_W = 1 + ROW_W + TIME_W;
  localparam int RESET_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string dir;
  int log_file;
  int total_rows;
  int end_cycle;
  int failures = 0;

  // Output hold, m_axis_out_tready low from hold_start for hold_cycles
  int hold_start = 0;
  int hold_cycles = 0;

  // Row events
  logic [TIME_W-1:0] cycle;
  logic out_tready;

  assign out_tready = !(hold_cycles > 0 && int'(cycle) >= hold_start &&
                        int'(cycle) < hold_start + hold_cycles);
  logic row_done_left = 1'b0;
  logic row_done_left_tag = 1'b0;
  logic [TIME_W-1:0] row_done_left_stamp = '0;
  logic row_done_right = 1'b0;
  logic row_done_right_tag = 1'b0;
  logic [TIME_W-1:0] row_done_right_stamp = '0;
  logic clear = 1'b0;
  logic clear_tag = 1'b0;
  logic [ROW_W-1:0] rows_done0, rows_done1;
  logic [TIME_W-1:0] last_event0, last_event1, period0, period1;
  logic [TIME_W-1:0] newest_event0, newest_event1;
  logic ring_rd_en, ring_rd_tag;
  logic [ROW_W-1:0] ring_rd_row;
  logic [TIME_W-1:0] ring_rd_data;
  logic pair_rd_en, pair_rd_tag;
  logic [ROW_W-1:0] pair_rd_row;
  logic [TIME_W-1:0] pair_rd_data;

  gsn_top_events #(
      .IMG_HEIGHT(H)
  ) u_events (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cycle               (cycle),
      .row_done_left       (row_done_left),
      .row_done_left_tag   (row_done_left_tag),
      .row_done_left_stamp (row_done_left_stamp),
      .row_done_right      (row_done_right),
      .row_done_right_tag  (row_done_right_tag),
      .row_done_right_stamp(row_done_right_stamp),
      .clear               (clear),
      .clear_tag           (clear_tag),
      .rows_done0          (rows_done0),
      .rows_done1          (rows_done1),
      .last_event0         (last_event0),
      .last_event1         (last_event1),
      .period0             (period0),
      .period1             (period1),
      .newest_event0       (newest_event0),
      .newest_event1       (newest_event1),
      .ring_rd_en          (ring_rd_en),
      .ring_rd_tag         (ring_rd_tag),
      .ring_rd_row         (ring_rd_row),
      .ring_rd_data        (ring_rd_data),
      .pair_rd_en          (pair_rd_en),
      .pair_rd_tag         (pair_rd_tag),
      .pair_rd_row         (pair_rd_row),
      .pair_rd_data        (pair_rd_data)
  );

  // Started rows
  logic queue_push = 1'b0;
  logic [QUEUE_W-1:0] queue_push_data = '0;
  logic queue_full, queue_pop, queue_empty;
  logic [QUEUE_W-1:0] queue_data;

  gsn_top_queue #(
      .DEPTH(64),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(queue_push_data),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_data),
      .empty    (queue_empty)
  );

  // Reach look-ahead, targets and pair bounds
  logic ahead_valid = 1'b0;
  logic ahead_ready;
  logic [ROW_W-1:0] ahead_row = '0;
  logic ahead_tag = 1'b0;
  logic signed [ROW_W:0] ahead_reach = '0;
  logic target_pop, target_empty;
  logic [TARGET_W-1:0] target_data;
  logic [LATE_W-1:0] target_late;
  logic bound_pop, bound_empty;
  logic [BOUND_W-1:0] bound_data;

  gsn_top_target #(
      .IMG_WIDTH (W),
      .IMG_HEIGHT(H),
      .NUM_DISP  (D)
  ) u_target (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .s_ahead_valid(ahead_valid),
      .s_ahead_ready(ahead_ready),
      .s_ahead_row  (ahead_row),
      .s_ahead_tag  (ahead_tag),
      .s_ahead_reach(ahead_reach),
      .frame_cancel (1'b0),
      .cancel_tag   (1'b0),
      .rows_done0   (rows_done0),
      .rows_done1   (rows_done1),
      .period0      (period0),
      .period1      (period1),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_tag  (ring_rd_tag),
      .ring_rd_row  (ring_rd_row),
      .ring_rd_data (ring_rd_data),
      .pair_rd_en   (pair_rd_en),
      .pair_rd_tag  (pair_rd_tag),
      .pair_rd_row  (pair_rd_row),
      .pair_rd_data (pair_rd_data),
      .target_pop   (target_pop),
      .target_empty (target_empty),
      .target_data  (target_data),
      .target_late  (target_late),
      .bound_pop    (bound_pop),
      .bound_empty  (bound_empty),
      .bound_data   (bound_data)
  );

  // Pacer
  logic out_valid = 1'b0;
  logic out_ready;
  logic [31:0] out_word = '0;
  logic [31:0] tdata;
  logic tvalid, tuser, tlast;
  logic map_valid, map_tag, row_lag_valid, frame_done, frame_done_tag;
  logic [31:0] map_word;
  logic [ROW_W-1:0] map_row;
  logic [11:0] map_col;
  logic [TIME_W-1:0] row_lag;

  gsn_top_pacer #(
      .IMG_WIDTH (W),
      .IMG_HEIGHT(H)
  ) u_pacer (
      .clk              (clk),
      .rst_n            (rst_n),
      .cycle            (cycle),
      .s_out_valid      (out_valid),
      .s_out_ready      (out_ready),
      .s_out_word       (out_word),
      .queue_empty      (queue_empty),
      .queue_pop        (queue_pop),
      .queue_tag        (queue_data[QUEUE_W-1]),
      .queue_row        (queue_data[QUEUE_W-2-:ROW_W]),
      .queue_reach      ($signed(queue_data[ROW_W:0])),
      .target_empty     (target_empty),
      .target_pop       (target_pop),
      .target_data      (target_data),
      .target_late      (target_late),
      .bound_empty      (bound_empty),
      .bound_pop        (bound_pop),
      .bound_data       (bound_data),
      .m_axis_out_tdata (tdata),
      .m_axis_out_tvalid(tvalid),
      .m_axis_out_tready(out_tready),
      .m_axis_out_tuser (tuser),
      .m_axis_out_tlast (tlast),
      .map_valid        (map_valid),
      .map_word         (map_word),
      .map_row          (map_row),
      .map_col          (map_col),
      .map_tag          (map_tag),
      .row_lag_valid    (row_lag_valid),
      .row_lag          (row_lag),
      .frame_done       (frame_done),
      .frame_done_tag   (frame_done_tag)
  );

  // A word names its own tag, row and column
  function automatic logic [31:0] word_of(int tag, int row, int col);
    return {7'd0, tag[0], row[11:0], col[11:0]};
  endfunction

  // Stimulus, loaded before reset
  // The last field of a schedule line is the reach of a started row, and the
  // port cycle of a row event's last beat.
  int sched_when[$], sched_kind[$], sched_tag[$], sched_row[$], sched_reach[$];
  int ahead_when[$], ahead_tag_list[$], ahead_row_list[$], ahead_reach_list[$];
  int word_tag[$], word_row[$], word_first[$], word_step[$], word_reserve[$];

  task automatic load_stimulus();
    int file, when, kind, tag, row, reach, first, step, reserve;
    file = $fopen({dir, "/schedule.txt"}, "r");
    if (file == 0) $fatal(1, "tb_gsn_top_pace: cannot open the schedule");
    forever begin
      if ($fscanf(file, "%d %d %d %d %d", when, kind, tag, row, reach) != 5) $fatal(1, "bad schedule");
      if (when < 0) break;
      sched_when.push_back(when);
      sched_kind.push_back(kind);
      sched_tag.push_back(tag);
      sched_row.push_back(row);
      sched_reach.push_back(reach);
    end
    $fclose(file);

    file = $fopen({dir, "/ahead.txt"}, "r");
    if (file == 0) $fatal(1, "tb_gsn_top_pace: cannot open the reach offers");
    forever begin
      if ($fscanf(file, "%d %d %d %d", when, tag, row, reach) != 4) $fatal(1, "bad offer");
      if (when < 0) break;
      ahead_when.push_back(when);
      ahead_tag_list.push_back(tag);
      ahead_row_list.push_back(row);
      ahead_reach_list.push_back(reach);
    end
    $fclose(file);

    file = $fopen({dir, "/words.txt"}, "r");
    if (file == 0) $fatal(1, "tb_gsn_top_pace: cannot open the word schedule");
    forever begin
      if ($fscanf(file, "%d %d %d %d %d", tag, row, first, step, reserve) != 5) $fatal(1, "bad word line");
      if (tag < 0) break;
      word_tag.push_back(tag);
      word_row.push_back(row);
      word_first.push_back(first);
      word_step.push_back(step);
      word_reserve.push_back(reserve);
    end
    $fclose(file);
  endtask

  // Row events, frame acceptance and row starts at their cycles. The values
  // set before an edge are those of the cycle the counter shows.
  int sched_index = 0;

  always @(posedge clk) begin
    logic left, right, accept, push;
    left = 1'b0;
    right = 1'b0;
    accept = 1'b0;
    push = 1'b0;
    if (rst_n) begin
      while (sched_index < sched_when.size() && sched_when[sched_index] == int'(cycle) + 1) begin
        case (sched_kind[sched_index])
          0: begin
            accept = 1'b1;
            clear_tag <= sched_tag[sched_index][0];
          end
          1: begin
            left = 1'b1;
            row_done_left_tag <= sched_tag[sched_index][0];
            row_done_left_stamp <= TIME_W'(sched_reach[sched_index]);
          end
          2: begin
            right = 1'b1;
            row_done_right_tag <= sched_tag[sched_index][0];
            row_done_right_stamp <= TIME_W'(sched_reach[sched_index]);
          end
          default: begin
            push = 1'b1;
            queue_push_data <= {sched_tag[sched_index][0], sched_row[sched_index][ROW_W-1:0],
                                sched_reach[sched_index][ROW_W:0]};
          end
        endcase
        sched_index++;
      end
      if (sched_index < sched_when.size() && sched_when[sched_index] <= int'(cycle)) begin
        $error("tb_gsn_top_pace: schedule entry for cycle %0d missed", sched_when[sched_index]);
        failures++;
        sched_index++;
      end
    end
    row_done_left <= left;
    row_done_right <= right;
    clear <= accept;
    queue_push <= push;
    if (push && queue_full) begin
      $error("tb_gsn_top_pace: started-row queue full");
      failures++;
    end
  end

  // Reach offers, from the acceptance of their frame on
  int ahead_index = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int next;
      next = ahead_index + ((ahead_valid && ahead_ready) ? 1 : 0);
      ahead_index <= next;
      if (next < ahead_when.size()) begin
        ahead_valid <= ahead_when[next] <= int'(cycle) + 1;
        ahead_tag <= ahead_tag_list[next][0];
        ahead_row <= ahead_row_list[next][ROW_W-1:0];
        ahead_reach <= ahead_reach_list[next][ROW_W:0];
      end else begin
        ahead_valid <= 1'b0;
      end
    end
  end

  // Words of gsn_refine from their ready cycles on, in raster order. A row
  // holds a row of the record ring of gsn_refine from its reserve cycle until
  // its last word is in the buffer, and gsn_refine freezes the pipeline when
  // more than RING_ROWS rows are held. Cycles in which a word waits on the
  // buffer are counted as well, but only the freeze fails the test.
  localparam int RING_ROWS = 16;

  int waits = 0;
  int freezes = 0;
  int ring_held = 0;
  int freeze_from = -1;
  int ring_peak = 0;
  int word_index = 0;
  int word_col = 0;
  int reserved = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int index, col, held;
      index = word_index;
      col = word_col;
      if (out_valid && !out_ready && out_tready) waits++;
      if (out_valid && out_ready) begin
        if (col == W - 1) begin
          col = 0;
          index++;
        end else begin
          col++;
        end
      end
      word_index <= index;
      word_col <= col;

      if (index < word_tag.size()) begin
        out_valid <= word_first[index] + word_step[index] * col <= int'(cycle) + 1;
        out_word <= word_of(word_tag[index], word_row[index], col);
      end else begin
        out_valid <= 1'b0;
      end

      while (reserved < word_reserve.size() && word_reserve[reserved] <= int'(cycle)) reserved++;
      held = reserved - index;
      ring_held = held;
      if (held > ring_peak) ring_peak = held;

      // A freeze counts only with the output ready. Each run of freeze
      // cycles is logged, so that the check can take those after an output
      // hold apart.
      if (held > RING_ROWS && out_tready) begin
        freezes++;
        if (freeze_from < 0) freeze_from = int'(cycle);
      end else if (freeze_from >= 0) begin
        $fdisplay(log_file, "freeze_run %0d %0d", freeze_from, int'(cycle));
        freeze_from = -1;
      end
    end
  end

  // Output order, frame marks, and the leave cycle and lag of every row
  int beats = 0;
  int rows_out = 0;
  int frame_out = 0;
  int lag_rows = 0;
  int leave_cycle;
  int leave_row;
  int leave_frame;
  int expect_tag = 0;

  // Words held in the output buffer while rows 40 to H - 41 leave, away from
  // the frame edges
  int buffer_peak = 0;

  always @(posedge clk) begin
    if (rst_n && (beats / W) % H >= 40 && (beats / W) % H < H - 40 &&
        int'(u_pacer.count_reg) > buffer_peak)
      buffer_peak = int'(u_pacer.count_reg);
  end

  always @(posedge clk) begin
    if (rst_n && tvalid && out_tready) begin
      int row, col;
      row = (beats / W) % H;
      col = beats % W;
      if (tdata != word_of(expect_tag, row, col) || tuser != (row == 0 && col == 0) ||
          tlast != (col == W - 1)) begin
        $error("tb_gsn_top_pace: beat %0d word %h user %b last %b, expected %h at (%0d, %0d)",
               beats, tdata, tuser, tlast, word_of(expect_tag, row, col), col, row);
        failures++;
      end
      if (col == W - 1) begin
        leave_cycle = int'(cycle);
        leave_row   = row;
        leave_frame = frame_out;
        if (row == H - 1) begin
          frame_out++;
          expect_tag = 1 - expect_tag;
        end
      end
      beats++;
    end
    if (rst_n && row_lag_valid) begin
      $fdisplay(log_file, "row %0d %0d %0d %0d %0d %0d", leave_frame, leave_row, leave_cycle, row_lag,
                ring_held, int'(u_pacer.count_reg));
      lag_rows++;
    end
  end

  // Room bounds in the order the tracker hands them to the pacer: tag, pair,
  // N and the cycle it was formed
  int bound_file;

  always @(posedge clk) begin
    if (rst_n && u_target.u_pairs.room_take)
      $fdisplay(bound_file, "bound %0d %0d %0d %0d", u_target.u_pairs.room_tag_reg, u_target.u_pairs.room_pair_reg,
                u_target.u_pairs.room_time, cycle);
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_gsn_top_pace: +dir= missing");
    if (!$value$plusargs("rows=%d", total_rows)) $fatal(1, "+rows= missing");
    if (!$value$plusargs("end=%d", end_cycle)) $fatal(1, "+end= missing");
    void'($value$plusargs("hold_start=%d", hold_start));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    log_file = $fopen({dir, "/rows.log"}, "w");
    bound_file = $fopen({dir, "/bounds.log"}, "w");

    load_stimulus();

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    while (int'(cycle) < end_cycle && lag_rows < total_rows) @(posedge clk);
    repeat (10) @(posedge clk);
    $fdisplay(log_file, "freezes %0d", freezes);
    $fdisplay(log_file, "waits %0d", waits);
    $fdisplay(log_file, "ring %0d", ring_peak);
    $fdisplay(log_file, "buffer %0d", buffer_peak);
    $fclose(log_file);
    $fclose(bound_file);

    if (lag_rows != total_rows) begin
      $error("tb_gsn_top_pace: %0d rows left, expected %0d", lag_rows, total_rows);
      failures++;
    end
    if (failures == 0)
      $display("tb_gsn_top_pace: PASS, %0d rows, %0d freeze cycles, %0d wait cycles, ring peak %0d rows",
               lag_rows, freezes, waits, ring_peak);
    else $display("tb_gsn_top_pace: FAIL, %0d failures", failures);
    $finish;
  end

endmodule
