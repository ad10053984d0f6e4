// Engine port properties of formal/gsn_formal_engine.sv, bound to gsn_top
`include "gsn_defs.vh"

module gsn_formal_engine_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8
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
    input logic        target_pop,
    input logic [76:0] target_data,
    input logic [64:0] target_late,
    input logic [31:0] cycle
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
  localparam int WaitingMax = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH + 1;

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
    if (take) target_step_one <= target_late[64];
  end

  a_engine_target_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !target_held)
  else $error("%m: target taken while the previous one is unused");

  a_engine_first_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && out_col == '0 |-> target_held && !cycle_before(cycle, target_time - FirstLead))
  else $error("%m: row %0d started at cycle %0d, before %0d", out_row, cycle, target_time - FirstLead);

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

endmodule

bind gsn_top gsn_formal_engine_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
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
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .target_pop       (target_pop),
    .target_data      (target_data),
    .target_late      (target_late),
    .cycle            (cycle)
);
