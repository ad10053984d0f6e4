// Engine port properties of formal/gsn_formal_engine.sv, bound to gsn_top
`include "gsn_defs.vh"

module gsn_formal_engine_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8,
    parameter NUM_DISP   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        m_axis_out_tvalid,
    input logic        m_axis_out_tready,
    input logic        m_axis_out_tuser,
    input logic        m_axis_out_tlast,
    input logic        map_valid,
    input logic [11:0] map_row,
    input logic        map_tag,

    input logic        src_left_valid,
    input logic        src_left_ready,
    input logic [11:0] src_left_row,
    input logic [11:0] src_left_col,
    input logic        src_left_tag,
    input logic        src_right_valid,
    input logic        src_right_ready,
    input logic [11:0] src_right_row,
    input logic [11:0] src_right_col,
    input logic        src_right_tag,

    input logic        queue_push,
    input logic        queue_push_tag,
    input logic [11:0] queue_push_row,
    input logic [12:0] queue_push_reach,

    input logic        out_valid,
    input logic        out_ready,
    input logic [`GSN_WORD_W-1:0] out_word,
    input logic [11:0] fill_row,
    input logic [11:0] fill_col,
    input logic        fill_tag,
    input logic        target_pop,
    input logic [76:0] target_data,
    input logic [64:0] target_late,
    input logic        bound_pop,
    input logic [44:0] bound_data,
    input logic [31:0] cycle,

    input logic        ahead_valid,
    input logic        ahead_ready,
    input logic [11:0] ahead_row,
    input logic        ahead_tag,
    input logic [12:0] ahead_reach,
    input logic [11:0] rows_done0,
    input logic [11:0] rows_done1,
    input logic [31:0] newest_event0,
    input logic [31:0] newest_event1,
    input logic [31:0] period0,
    input logic [31:0] period1,
    input logic        frame_cancel
);

  localparam logic [11:0] LastCol = 12'(IMG_WIDTH - 1);
  localparam logic [11:0] LastRow = 12'(IMG_HEIGHT - 1);
  localparam int RowIndexW = $clog2(IMG_HEIGHT);
  localparam logic [31:0] FirstLead = 32'(2 * (IMG_WIDTH - 1));

  // Longest run of cycles with a pixel due and tvalid low, two within a row,
  // where a word that came late passes the buffer's skid stage, and three for
  // the first pixel of a row whose target entry came late
  localparam int WaitMax = 2;
  localparam int FirstWaitMax = 3;
  localparam logic [31:0] StartOffset = 32'(2 * IMG_WIDTH);

  function automatic logic cycle_before(input logic [31:0] now, input logic [31:0] mark);
    logic [31:0] difference;
    difference = now - mark;
    return difference[31];
  endfunction

  wire beat = m_axis_out_tvalid && m_axis_out_tready;

  // Output raster
  logic [11:0] out_col;
  logic [11:0] out_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_col <= '0;
      out_row <= '0;
    end else if (beat) begin
      out_col <= (out_col == LastCol) ? '0 : out_col + 1'b1;
      if (out_col == LastCol) out_row <= (out_row == LastRow) ? '0 : out_row + 1'b1;
    end
  end

  a_engine_tuser :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> m_axis_out_tuser == (out_col == '0 && out_row == '0))
  else $error("%m: tuser %b at (%0d, %0d)", m_axis_out_tuser, out_col, out_row);

  a_engine_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> m_axis_out_tlast == (out_col == LastCol))
  else $error("%m: tlast %b at column %0d", m_axis_out_tlast, out_col);

  // Source rows of each tag, and the reach of every started row
  logic [12:0] left_rows [2];
  logic [12:0] right_rows[2];
  logic [11:0] reach_row [2][IMG_HEIGHT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_rows  <= '{default: '0};
      right_rows <= '{default: '0};
    end else begin
      if (src_left_valid && src_left_ready && src_left_col == LastCol)
        left_rows[src_left_tag] <= 13'(src_left_row) + 1'b1;
      else if (src_left_valid && src_left_ready && src_left_col == '0 && src_left_row == '0)
        left_rows[src_left_tag] <= '0;
      if (src_right_valid && src_right_ready && src_right_col == LastCol)
        right_rows[src_right_tag] <= 13'(src_right_row) + 1'b1;
      else if (src_right_valid && src_right_ready && src_right_col == '0 && src_right_row == '0)
        right_rows[src_right_tag] <= '0;
    end
    if (queue_push)
      reach_row[queue_push_tag][queue_push_row[RowIndexW-1:0]] <= $signed(queue_push_reach) < 0 ? '0 :
          $signed(queue_push_reach) > $signed(13'(LastRow)) ? LastRow : queue_push_reach[11:0];
  end

  wire [11:0] need_row = reach_row[map_tag][map_row[RowIndexW-1:0]];

  a_engine_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_valid |-> left_rows[map_tag] > 13'(need_row) && right_rows[map_tag] > 13'(need_row))
  else
    $error(
        "%m: row %0d left before its source row %0d (left has %0d rows, right %0d)",
        map_row,
        need_row,
        left_rows[map_tag],
        right_rows[map_tag]
    );

  // Refinement as the engine harness models it
  // The proof black-boxes the datapath and assumes four things of the words
  // refinement hands the pacer. We check each on the real datapath here: one
  // word per pixel in raster order with frame tags 0, 1, 0, a stalled word
  // held, a row's words only once the sequencer has started that row, and
  // only after both eyes have handed over the row's source row Rc(y).
  logic [11:0] fill_col_next;
  logic [11:0] fill_row_next;
  logic        fill_tag_next;
  int unsigned fill_rows;
  int unsigned starts;
  logic        past_fill_stall;
  logic [`GSN_WORD_W-1:0] past_fill_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_col_next <= '0;
      fill_row_next <= '0;
      fill_tag_next <= 1'b0;
      fill_rows <= 0;
      starts <= 0;
      past_fill_stall <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        fill_col_next <= (fill_col_next == LastCol) ? '0 : fill_col_next + 1'b1;
        if (fill_col_next == LastCol) begin
          fill_rows <= fill_rows + 1;
          fill_row_next <= (fill_row_next == LastRow) ? '0 : fill_row_next + 1'b1;
          if (fill_row_next == LastRow) fill_tag_next <= ~fill_tag_next;
        end
      end
      if (queue_push) starts <= starts + 1;
      past_fill_stall <= out_valid && !out_ready;
    end
    past_fill_word <= out_word;
  end

  a_engine_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> fill_col == fill_col_next && fill_row == fill_row_next && fill_tag == fill_tag_next)
  else
    $error(
        "%m: refinement offers (%0d, %0d) of tag %0d, (%0d, %0d) of tag %0d expected",
        fill_col,
        fill_row,
        fill_tag,
        fill_col_next,
        fill_row_next,
        fill_tag_next
    );

  a_engine_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_fill_stall |-> out_valid && out_word == past_fill_word)
  else $error("%m: refinement dropped or changed a stalled word");

  a_engine_fill_started :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> starts > fill_rows)
  else $error("%m: a word of row %0d offered with %0d rows started", fill_rows, starts);

  wire [11:0] fill_need = reach_row[fill_tag][fill_row[RowIndexW-1:0]];

  a_engine_fill_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> left_rows[fill_tag] > 13'(fill_need) && right_rows[fill_tag] > 13'(fill_need))
  else
    $error(
        "%m: a word of row %0d offered before its source row %0d (left has %0d rows, right %0d)",
        fill_row,
        fill_need,
        left_rows[fill_tag],
        right_rows[fill_tag]
    );

  // Target entries in row order
  // The pacer pops the reach queue and the target queue together, so the
  // n-th target entry it takes must be for the n-th row the sequencer
  // started. We stop at a frame cancel, after which the target engine drops
  // the offers of the cancelled frame's tag.
  logic        pushed_tag[256];
  logic [11:0] pushed_row[256];
  logic [7:0]  take_index;
  logic        taken;
  logic        order_cancelled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_index <= '0;
      taken <= 1'b0;
      order_cancelled <= 1'b0;
    end else begin
      taken <= target_pop;
      if (taken) take_index <= take_index + 1'b1;
      if (frame_cancel) order_cancelled <= 1'b1;
    end
    if (rst_n && queue_push) begin
      pushed_tag[8'(starts)] <= queue_push_tag;
      pushed_row[8'(starts)] <= queue_push_row;
    end
  end

  int unsigned fills_checked;
  int unsigned takes_checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fills_checked <= 0;
      takes_checked <= 0;
    end else begin
      if (out_valid && out_ready) fills_checked <= fills_checked + 1;
      if (taken && !order_cancelled) takes_checked <= takes_checked + 1;
    end
  end

  final
    $display("Engine harness model %m: %0d refinement words and %0d target entries checked", fills_checked,
             takes_checked);

  a_engine_target_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && !order_cancelled |-> target_data[76] == pushed_tag[take_index] &&
          target_data[75:64] == pushed_row[take_index])
  else
    $error(
        "%m: target entry of row %0d tag %0d taken for row %0d tag %0d",
        target_data[75:64],
        target_data[76],
        pushed_row[take_index],
        pushed_tag[take_index]
    );

  // Words held for the output
  // The pacer writes an accepted word into its buffer a cycle later, and the
  // word can be read from the cycle after that write. We count it as stored
  // from then, so the wait limits below hold from the cycle it is readable.
  int unsigned fills;
  int unsigned stores;
  int unsigned beats;
  logic        fill_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fills <= 0;
      stores <= 0;
      beats <= 0;
      fill_written <= 1'b0;
    end else begin
      fill_written <= out_valid && out_ready;
      if (out_valid && out_ready) fills <= fills + 1;
      if (fill_written) stores <= stores + 1;
      if (beat) beats <= beats + 1;
    end
  end

  a_engine_word :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_out_tvalid |-> stores > beats)
  else $error("%m: pixel %0d offered with %0d words stored", beats, stores);

  // Rows in flight from the sequencer to the output
  localparam int StartedMax = 64 + 2 + 1;
  localparam int WaitingMax = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;

  int unsigned rows_started;
  int unsigned rows_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_started <= 0;
      rows_out <= 0;
    end else begin
      if (queue_push) rows_started <= rows_started + 1;
      if (beat && out_col == LastCol) rows_out <= rows_out + 1;
    end
  end

  a_engine_started :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_out_tvalid |-> rows_started > rows_out)
  else $error("%m: pixel of row %0d offered with %0d rows started", rows_out, rows_started);

  a_engine_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_started - rows_out <= StartedMax && fills - beats <= WaitingMax)
  else $error("%m: %0d rows and %0d words in flight", rows_started - rows_out, fills - beats);

  // Deadline rule
  logic        take;
  logic        target_held;
  logic        target_early;
  logic [31:0] target_time;
  logic [31:0] target_base;
  logic        target_step_one;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take <= 1'b0;
      target_held <= 1'b0;
      target_early <= 1'b1;
    end else begin
      take <= target_pop;
      if (take) target_held <= 1'b1;
      else if (beat && out_col == '0) target_held <= 1'b0;
      if (take) target_early <= cycle_before(cycle, target_data[63:32] - StartOffset);
    end
    if (take) target_time <= target_data[63:32];
    if (take) target_base <= target_data[31:0];
    if (take) target_step_one <= target_late[64];
  end

  a_engine_target_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !target_held)
  else $error("%m: target taken while the previous one is unused");

  // Room bound
  // The pacer takes a pair bound a cycle after its pop and drops it at its
  // next pop. Where the bound it holds is that of the pair that makes
  // rectified row y + 20 (a pair of the next frame past the frame's last
  // row, and none past the next frame), the row's line is the earlier of its
  // target's line and N - 2(W - 1).
  localparam logic [31:0] RoomFirst = 32'(-2 * (IMG_WIDTH - 1));

  logic        room_take;
  logic        room_held;
  logic        room_tag;
  logic [11:0] room_pair;
  logic [31:0] room_time;
  logic        want_tag;
  logic [11:0] want_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_take <= 1'b0;
      room_held <= 1'b0;
    end else begin
      room_take <= bound_pop;
      if (bound_pop) room_held <= 1'b0;
      else if (room_take) room_held <= 1'b1;
    end
    if (room_take) {room_tag, room_pair, room_time} <= bound_data;
    if (take) begin
      want_tag <= target_data[76] ^ (int'(target_data[75:64]) + 20 > IMG_HEIGHT - 1);
      want_pair <= (int'(target_data[75:64]) + 20 <= IMG_HEIGHT - 1) ? 12'((int'(target_data[75:64]) + 20) / 2) :
          (int'(target_data[75:64]) + 20 - IMG_HEIGHT <= IMG_HEIGHT - 1) ?
          12'((int'(target_data[75:64]) + 20 - IMG_HEIGHT) / 2) : 12'hFFF;
    end
  end

  wire room_known = target_held && room_held && room_tag == want_tag && room_pair == want_pair;
  wire [31:0] room_line = room_time + RoomFirst;
  wire [31:0] first_line = (room_known && cycle_before(room_line, target_time - FirstLead)) ? room_line :
      target_time - FirstLead;

  a_engine_first_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && out_col == '0 |-> target_held && !cycle_before(cycle, first_line))
  else $error("%m: row %0d started at cycle %0d, before %0d", out_row, cycle, first_line);

  // Pixel k of a row never leaves before its line, its first line + 2k, so
  // back-to-back beats come only from a row behind its line
  logic [31:0] row_line;

  always_ff @(posedge clk) if (beat && out_col == '0) row_line <= first_line;

  a_engine_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && out_col != '0 |-> !cycle_before(cycle, row_line + 32'(2 * out_col)))
  else $error("%m: pixel (%0d, %0d) left at cycle %0d, before its line %0d", out_col, out_row, cycle,
              row_line + 32'(2 * out_col));

  // A row whose reach advances by one from the row before may also wait for
  // the late-row term of its deadline, which this checker does not compute.
  wire first_due = target_held && !target_step_one && !cycle_before(cycle, target_time - FirstLead);
  wire due = stores > beats && (out_col != '0 || first_due);
  int unsigned wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !due || m_axis_out_tvalid) wait_cycles <= 0;
    else wait_cycles <= wait_cycles + 1;
  end

  a_engine_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_cycles <= (out_col == '0 && !target_early ? FirstWaitMax : WaitMax))
  else $error("%m: pixel (%0d, %0d) due for %0d cycles without tvalid", out_col, out_row, wait_cycles);



  // Lag targets
  // Every entry the pacer takes carries E(Rc(y)) of its row as its base, and
  // its target is no later than that base plus 12 P + PACE_CONST, with P the
  // line period of its frame. E is the cycle the events unit gave the source
  // row, and Rc(y) the clamped reach that the rectifiers offered for row y.
  // The check covers reaches that are still in the ring of events, and stops
  // after a cancelled frame, whose tag may be reused while its entries wait.
  // The proof's environment is checked as well: offers come in raster order
  // and a line period holds once more than PERIOD_ROWS rows of its frame are in.
  localparam logic [31:0] PaceConst = 32'(`GSN_PACE_CONST(IMG_WIDTH, NUM_DISP));
  localparam int PeriodRows = `GSN_PERIOD_ROWS(IMG_HEIGHT);
  localparam int RingRows = (IMG_HEIGHT > 128) ? 128 : (1 << $clog2(IMG_HEIGHT));

  logic [31:0] event_time[2][IMG_HEIGHT];
  logic [11:0] offer_reach[2][IMG_HEIGHT];
  logic [11:0] done_before[2];
  logic [11:0] next_offer;
  logic        cancel_seen;

  logic [11:0] rows_done[2];
  logic [31:0] newest_event[2];
  logic [31:0] period[2];

  always_comb begin
    rows_done = '{rows_done0, rows_done1};
    newest_event = '{newest_event0, newest_event1};
    period = '{period0, period1};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_before <= '{default: '0};
      next_offer <= '0;
      cancel_seen <= 1'b0;
    end else begin
      done_before <= rows_done;
      if (frame_cancel) cancel_seen <= 1'b1;
      if (ahead_valid && ahead_ready) next_offer <= (ahead_row == LastRow) ? '0 : ahead_row + 1'b1;
    end
    for (int tag = 0; tag < 2; tag++)
      if (rst_n && rows_done[tag] != done_before[tag] && rows_done[tag] != '0)
        event_time[tag][RowIndexW'(rows_done[tag]-1'b1)] <= newest_event[tag];
    if (ahead_valid && ahead_ready)
      offer_reach[ahead_tag][ahead_row[RowIndexW-1:0]] <= $signed(ahead_reach) < 0 ? '0 :
          $signed(ahead_reach) > $signed(13'(LastRow)) ? LastRow : ahead_reach[11:0];
  end

  wire        entry_tag = target_data[76];
  wire [11:0] entry_row = target_data[75:64];
  wire [31:0] entry_target = target_data[63:32];
  wire [31:0] entry_base = target_data[31:0];
  wire [11:0] entry_reach = offer_reach[entry_tag][entry_row[RowIndexW-1:0]];
  wire [31:0] entry_period = period[entry_tag];
  wire [31:0] entry_bound = entry_base + 32'd12 * entry_period + PaceConst;
  wire        entry_in_ring = 32'(rows_done[entry_tag]) <= 32'(entry_reach) + RingRows;

  a_engine_target_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !cancel_seen && entry_in_ring |-> entry_base == event_time[entry_tag][entry_reach[RowIndexW-1:0]])
  else $error("%m: row %0d has base %0d, not E(%0d) = %0d", entry_row, entry_base, entry_reach,
              event_time[entry_tag][entry_reach[RowIndexW-1:0]]);

  // The target is the later of the upper schedule, never past E + L, and the
  // floor schedule. The floor F(i) stays within E + L, and so does its ramp,
  // while no row of the look-ahead has a reach that gains more than 12 rows
  // over the 12 rows below it (PACE_FLOOR is below PACE_CONST at every size),
  // so the bound is checked on targets whose look-ahead has no steeper row.
  localparam int AheadRows = (IMG_WIDTH < `GSN_PACE_AHEAD_MAX) ? IMG_WIDTH : `GSN_PACE_AHEAD_MAX;

  function automatic logic steep_ahead(input logic tag, input logic [11:0] first);
    int row;
    int top;
    steep_ahead = 1'b0;
    for (int k = 0; k < AheadRows; k++) begin
      row = int'(first) + k;
      top = (row + 12 > int'(LastRow)) ? int'(LastRow) : row + 12;
      if (row <= int'(LastRow) &&
          int'(offer_reach[tag][top[RowIndexW-1:0]]) - int'(offer_reach[tag][row[RowIndexW-1:0]]) > 12)
        steep_ahead = 1'b1;
    end
  endfunction

  logic        bound_take;
  logic        bound_steep;
  logic [11:0] bound_row;
  logic [31:0] bound_target;
  logic [31:0] bound_time;

  always_ff @(posedge clk) begin
    if (!rst_n) bound_take <= 1'b0;
    else bound_take <= take && !cancel_seen;
    if (take) begin
      bound_steep <= steep_ahead(entry_tag, entry_row);
      bound_row <= entry_row;
      bound_target <= entry_target;
      bound_time <= entry_bound;
    end
  end

  a_engine_target_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_take && !bound_steep |-> !cycle_before(bound_time, bound_target))
  else $error("%m: row %0d has target %0d, after E + 12P + %0d = %0d", bound_row, bound_target,
              PaceConst, bound_time);

  // Upper schedule and late-row fields
  // U16(y) is no later than the base plus 16P - 64, and the target no
  // earlier than U(y) = U16(y) - 16P + 64 + L. The late-row flag is set
  // exactly where y > 0 and the reach advances by one at y, and the gap is
  // the base less the base of the entry before it.
  wire [31:0] entry_cap = target_late[31:0];
  wire [31:0] entry_gap = target_late[63:32];
  wire        entry_step_one = target_late[64];
  wire [31:0] entry_late_limit = 32'd16 * entry_period - 32'd64;
  wire [31:0] entry_lag = 32'd12 * entry_period + PaceConst;
  wire [11:0] entry_row_before = entry_row - 1'b1;
  wire [11:0] entry_reach_before = offer_reach[entry_tag][entry_row_before[RowIndexW-1:0]];
  wire        entry_advance = entry_row != '0 && entry_reach == entry_reach_before + 1'b1;

  logic        last_taken;
  logic [31:0] last_base;

  always_ff @(posedge clk) begin
    if (!rst_n) last_taken <= 1'b0;
    else if (take) last_taken <= 1'b1;
    if (take) last_base <= entry_base;
  end

  a_engine_target_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !cancel_seen |-> $signed(entry_cap - entry_base - entry_late_limit) <= 0)
  else $error("%m: row %0d has U16 %0d, after its base %0d plus 16P - 64", entry_row, entry_cap, entry_base);

  a_engine_target_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !cancel_seen |-> $signed(entry_target - (entry_cap - entry_late_limit + entry_lag)) >= 0)
  else $error("%m: row %0d has target %0d, before U = %0d", entry_row, entry_target,
              entry_cap - entry_late_limit + entry_lag);

  a_engine_target_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !cancel_seen && last_taken |-> entry_gap == entry_base - last_base)
  else $error("%m: row %0d has gap %0d, not %0d", entry_row, entry_gap, $sampled(entry_base - last_base));

  a_engine_target_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !cancel_seen && last_taken |-> entry_step_one == entry_advance)
  else $error("%m: row %0d has the late-row flag %b, reaches %0d and %0d", entry_row, entry_step_one,
              entry_reach_before, entry_reach);

  a_engine_offer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_valid && ahead_ready && !cancel_seen |-> ahead_row == next_offer)
  else $error("%m: row %0d offered, %0d expected", ahead_row, next_offer);

  a_engine_period_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_done0 > 12'(PeriodRows) && $past(rows_done0) > 12'(PeriodRows) |-> period0 == $past(period0))
  else $error("%m: line period of tag 0 changed after %0d rows", rows_done0);

  a_engine_period_held1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_done1 > 12'(PeriodRows) && $past(rows_done1) > 12'(PeriodRows) |-> period1 == $past(period1))
  else $error("%m: line period of tag 1 changed after %0d rows", rows_done1);

  // Drain time
  // The deadline of a row is the latest of its target, the previous row's
  // end plus W and, where the entry's late-row flag is set, the late-row
  // term min(previous end + gap - 64, U16). The last pixel leaves no later
  // than the deadline when the entry was taken more than 2W + 8 cycles
  // ahead, all its words were accepted by its floor, B(y) - 2(W - 1) - 4,
  // tready stayed high from the floor to the row's end and a flagged row's
  // gap is at least 2W + 128. Rows that miss any of these are not checked.
  localparam logic [31:0] FloorLead = FirstLead + 32'd4;
  localparam logic [31:0] RowTime = 32'(2 * IMG_WIDTH);
  localparam logic [31:0] RowGap = 32'(IMG_WIDTH);
  localparam logic [31:0] FastLine = 32'(2 * IMG_WIDTH + 128);
  localparam logic [31:0] LagStep = 32'(`GSN_LAG_STEP);

  logic        sched_ok;
  logic [31:0] sched_gap;
  logic [31:0] sched_cap;
  logic        row_ok;
  logic [31:0] row_deadline;
  logic [31:0] prev_end;
  logic        prev_end_valid;
  int unsigned drain_checked;

  wire [31:0] take_lead = target_data[63:32] - cycle;
  wire [31:0] row_rest = (out_col == '0) ? 0 : 32'(IMG_WIDTH) - 32'(out_col);
  wire        at_floor = target_held && cycle == target_time - FloorLead;
  wire        after_floor = target_held && !cycle_before(cycle, target_time - FloorLead);
  wire [31:0] spaced_end = prev_end + RowGap;
  wire [31:0] late_sum = prev_end + sched_gap - LagStep;
  wire [31:0] late_end = cycle_before(late_sum, sched_cap) ? late_sum : sched_cap;
  wire [31:0] prev_bound = (target_step_one && cycle_before(spaced_end, late_end)) ? late_end : spaced_end;
  wire [31:0] deadline = (prev_end_valid && cycle_before(target_time, prev_bound)) ? prev_bound : target_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_ok <= 1'b0;
      row_ok <= 1'b0;
      prev_end_valid <= 1'b0;
      drain_checked <= 0;
    end else begin
      if (take) begin
        sched_ok <= take_lead > RowTime + 32'd8 && take_lead < 32'h4000_0000 &&
            (!target_late[64] || target_late[63:32] >= FastLine);
      end else if (at_floor && fills - beats < row_rest + IMG_WIDTH) begin
        sched_ok <= 1'b0;
      end else if (after_floor && !m_axis_out_tready) begin
        sched_ok <= 1'b0;
      end
      if (beat && out_col == '0) begin
        row_ok <= sched_ok && m_axis_out_tready;
        row_deadline <= deadline;
      end else if (!m_axis_out_tready) begin
        row_ok <= 1'b0;
      end
      if (beat && out_col == LastCol) begin
        prev_end <= cycle;
        prev_end_valid <= 1'b1;
        if (row_ok) drain_checked <= drain_checked + 1;
      end
    end
    if (take) begin
      sched_gap <= target_late[63:32];
      sched_cap <= target_late[31:0];
    end
  end

  a_engine_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && out_col == LastCol && row_ok |-> !cycle_before(row_deadline, cycle))
  else
    $error(
        "%m: row %0d ended at cycle %0d, after %0d",
        $sampled(out_row),
        $sampled(cycle),
        $sampled(row_deadline)
    );
  // Drain assumptions
  // A case inside the lag envelope passes +drain_assumptions, and there the
  // assumptions of the pacer's drain proof are asserted rather than used to
  // skip rows: tready high, every entry taken more than 2W + 8 cycles ahead
  // with its times within 2^28 cycles, a flagged gap of at least 2W + 128,
  // and from its floor on the rest of the row in progress and every word of
  // the held row accepted.
  localparam logic [31:0] TimeWindow = 32'h1000_0000;

  bit          drain_assumed;
  int unsigned floors_checked;

  wire [31:0] take_cap = target_late[31:0] - cycle;
  wire [31:0] take_gap = target_late[63:32];

  initial drain_assumed = $test$plusargs("drain_assumptions");

  always_ff @(posedge clk) begin
    if (!rst_n) floors_checked <= 0;
    else if (drain_assumed && at_floor) floors_checked <= floors_checked + 1;
  end

  a_engine_ready_out :
  assert property (@(posedge clk) disable iff (!rst_n) drain_assumed |-> m_axis_out_tready)
  else $error("%m: tready low in a case that assumes it high");

  a_engine_take_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_assumed && take |-> take_lead > RowTime + 32'd8 && take_lead < TimeWindow &&
      (take_cap < TimeWindow || -take_cap < TimeWindow))
  else $error("%m: target %0d taken at cycle %0d", $sampled(target_data[63:32]), $sampled(cycle));

  a_engine_gap_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_assumed && take && target_late[64] |-> take_gap >= FastLine && take_gap < TimeWindow)
  else $error("%m: gap %0d of a flagged entry", $sampled(take_gap));

  a_engine_ready_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_assumed && after_floor |-> fills - beats >= row_rest + IMG_WIDTH)
  else
    $error(
        "%m: %0d words held at cycle %0d, after the floor %0d of target %0d",
        $sampled(fills - beats),
        $sampled(cycle),
        $sampled(target_time - FloorLead),
        $sampled(target_time)
    );

  // Lag argument
  // The argument that joins the lag proofs at the ports keeps every row's
  // end at or before its U16, with no floor target past U16 and the U16 of
  // consecutive rows of a frame at least W apart, which the recursion gives
  // where both look-aheads end at row H - 1, as at the proof size. In the
  // envelope cases these premises and the end itself are asserted.
  logic [31:0] row_cap;
  logic [31:0] last_cap;
  logic [11:0] last_row;
  logic        last_tag;
  logic        last_valid;

  wire take_follows = last_valid && target_data[76] == last_tag && target_data[75:64] == last_row + 12'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) last_valid <= 1'b0;
    else if (take) last_valid <= 1'b1;
    if (take) begin
      last_cap <= target_late[31:0];
      last_row <= target_data[75:64];
      last_tag <= target_data[76];
    end
    if (beat && out_col == '0) row_cap <= sched_cap;
  end

  a_engine_target_u16 :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_assumed && take |-> !cycle_before(target_late[31:0], target_data[63:32]))
  else $error("%m: target %0d after U16 %0d", $sampled(target_data[63:32]), $sampled(target_late[31:0]));

  a_engine_u16_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_assumed && take && take_follows |-> !cycle_before(target_late[31:0], last_cap + RowGap))
  else
    $error(
        "%m: U16 %0d of row %0d less than W after %0d",
        $sampled(target_late[31:0]),
        $sampled(target_data[75:64]),
        $sampled(last_cap)
    );

  a_engine_end_u16 :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_assumed && beat && out_col == LastCol |-> !cycle_before(row_cap, cycle))
  else
    $error(
        "%m: row %0d ended at cycle %0d, after its U16 %0d", $sampled(out_row), $sampled(cycle), $sampled(row_cap)
    );


  // First pixel of a row with the late-row term
  // Such a row's first pixel is due once the row before has ended, its word
  // is stored and the cycle has reached its deadline less 2(W - 1), the
  // deadline taking K from that row's end. It may wait as long as any other
  // first pixel, three cycles where its target entry came late and two
  // otherwise.
  wire late_first_due = target_held && target_step_one && prev_end_valid && out_col == '0 && stores > beats &&
      !cycle_before(cycle, deadline - FirstLead);
  int unsigned late_wait_cycles;
  int unsigned late_wait_longest;
  int unsigned late_first_checked;

  always_ff @(posedge clk) begin
    if (!rst_n || !late_first_due || m_axis_out_tvalid) late_wait_cycles <= 0;
    else late_wait_cycles <= late_wait_cycles + 1;
    if (!rst_n) late_wait_longest <= 0;
    else if (late_wait_cycles > late_wait_longest) late_wait_longest <= late_wait_cycles;
    if (!rst_n) late_first_checked <= 0;
    else if (late_first_due && beat) late_first_checked <= late_first_checked + 1;
  end

  a_engine_late_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n) late_wait_cycles <= (target_early ? WaitMax : FirstWaitMax))
  else $error("%m: first pixel of row %0d due at its deadline %0d less 2(W - 1) for %0d cycles without tvalid",
              out_row, deadline, late_wait_cycles);
  // Run report, read by make formal-sva
  int unsigned report_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_cycles <= 0;
    end else begin
      report_cycles <= report_cycles + 1;
    end
  end

  final begin
    $display(
        "SVA twin gsn_formal_engine_checker %m: %0d cycles, %0d pixels, %0d rows checked for the drain time",
        report_cycles,
        beats,
        drain_checked
    );
    $display("%m: %0d first pixels of rows with the late-row term checked for their wait, the longest %0d cycles",
             late_first_checked, late_wait_longest);
  end
  final
    if (drain_assumed)
      $display("Engine checker %m: drain assumptions asserted at %0d floors", floors_checked);
endmodule

// Refinement words as the pacer takes them, masked in the cycle after rst_n
// in which refinement is still in reset
bind gsn_top gsn_formal_engine_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT),
    .NUM_DISP  (NUM_DISP)
) u_formal_engine_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_out_tvalid(m_axis_out_tvalid),
    .m_axis_out_tready(m_axis_out_tready),
    .m_axis_out_tuser (m_axis_out_tuser),
    .m_axis_out_tlast (m_axis_out_tlast),
    .map_valid        (map_valid),
    .map_row          (map_row),
    .map_tag          (map_tag),
    .src_left_valid   (src_left_valid),
    .src_left_ready   (src_left_ready),
    .src_left_row     (src_left_row),
    .src_left_col     (src_left_col),
    .src_left_tag     (src_left_tag),
    .src_right_valid  (src_right_valid),
    .src_right_ready  (src_right_ready),
    .src_right_row    (src_right_row),
    .src_right_col    (src_right_col),
    .src_right_tag    (src_right_tag),
    .queue_push       (queue_push),
    .queue_push_tag   (queue_push_tag),
    .queue_push_row   (queue_push_row),
    .queue_push_reach (queue_push_reach),
    .out_valid        (u_pacer.s_out_valid),
    .out_ready        (out_ready),
    .out_word         (out_word),
    .fill_row         (out_row),
    .fill_col         (out_col),
    .fill_tag         (out_tag),
    .target_pop       (target_pop),
    .target_data      (target_data),
    .target_late      (target_late),
    .bound_pop        (bound_pop),
    .bound_data       (bound_data),
    .cycle            (cycle),
    .ahead_valid      (pace_ahead_valid),
    .ahead_ready      (pace_ahead_ready),
    .ahead_row        (ahead_row_left),
    .ahead_tag        (ahead_tag_left),
    .ahead_reach      (pace_ahead_reach),
    .rows_done0       (rows_done0),
    .rows_done1       (rows_done1),
    .newest_event0    (newest_event0),
    .newest_event1    (newest_event1),
    .period0          (period0),
    .period1          (period1),
    .frame_cancel     (frame_cancel)
);
