// Output stage properties of formal/gsn_formal_pacer.sv, bound to every pacer
module gsn_formal_pacer_checker #(
    parameter IMG_WIDTH  = 12,
    parameter IMG_HEIGHT = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_out_valid,
    input logic        s_out_ready,
    input logic [31:0] s_out_word,
    input logic [31:0] m_axis_out_tdata,
    input logic        m_axis_out_tvalid,
    input logic        m_axis_out_tready,
    input logic        m_axis_out_tuser,
    input logic        m_axis_out_tlast,
    input logic        map_valid,
    input logic [31:0] map_word,
    input logic [11:0] map_row,
    input logic [11:0] map_col,
    input logic        map_tag,
    input logic        row_lag_valid,
    input logic        frame_done,
    input logic        frame_done_tag,
    input logic [12:0] count_reg,
    input logic        write_reg,
    input logic        read_word,
    input logic [12:0] wr_addr_reg,
    input logic [12:0] rd_addr_reg
);

  localparam int BufferWords = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;
  localparam int Depth = BufferWords + 2;
  localparam logic [11:0] LastCol = 12'(IMG_WIDTH - 1);
  localparam logic [11:0] LastRow = 12'(IMG_HEIGHT - 1);

  wire beat = m_axis_out_tvalid && m_axis_out_tready;
  wire row_end = beat && map_col == LastCol;

  // Words in, in order
  logic [31:0] words[Depth];
  int unsigned in_index;
  int unsigned out_index;
  int unsigned held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_index  <= 0;
      out_index <= 0;
      held      <= 0;
    end else begin
      if (s_out_valid && s_out_ready) begin
        words[in_index] <= s_out_word;
        in_index <= (in_index == Depth - 1) ? 0 : in_index + 1;
      end
      if (beat) out_index <= (out_index == Depth - 1) ? 0 : out_index + 1;
      held <= held + 32'(s_out_valid && s_out_ready) - 32'(beat);
    end
  end

  // Raster position and tag of the next word out
  logic [11:0] out_col;
  logic [11:0] out_row;
  logic        out_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_col <= '0;
      out_row <= '0;
      out_tag <= 1'b0;
    end else if (beat) begin
      out_col <= (out_col == LastCol) ? '0 : out_col + 1'b1;
      if (out_col == LastCol) begin
        out_row <= (out_row == LastRow) ? '0 : out_row + 1'b1;
        if (out_row == LastRow) out_tag <= ~out_tag;
      end
    end
  end

  wire frame_end = beat && out_col == LastCol && out_row == LastRow;

  // Order and data
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> held != 0 && m_axis_out_tdata == words[out_index])
  else $error("%m: word %h left where %h was next (%0d held)", m_axis_out_tdata, words[out_index], held);

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held <= BufferWords)
  else $error("%m: %0d words held", held);

  // Frame marks
  a_tuser :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> m_axis_out_tuser == (out_col == '0 && out_row == '0))
  else $error("%m: tuser %b at (%0d, %0d)", m_axis_out_tuser, out_col, out_row);

  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid |-> m_axis_out_tlast == (out_col == LastCol))
  else $error("%m: tlast %b at column %0d", m_axis_out_tlast, out_col);

  // Hold rule
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid && !m_axis_out_tready |=> m_axis_out_tvalid)
  else $error("%m: tvalid dropped before tready");

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_out_tvalid && !m_axis_out_tready |=>
      $stable(m_axis_out_tdata) && $stable(m_axis_out_tuser) && $stable(m_axis_out_tlast))
  else $error("%m: payload changed while tvalid was held");

  // Map side
  a_map_valid :
  assert property (@(posedge clk) disable iff (!rst_n) map_valid == beat)
  else $error("%m: map_valid %b on a cycle with beat %b", map_valid, beat);

  a_map_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> map_word == m_axis_out_tdata && map_col == out_col && map_row == out_row && map_tag == out_tag)
  else $error("%m: map word at (%0d, %0d) tag %0d, expected (%0d, %0d) tag %0d", map_col, map_row, map_tag,
              out_col, out_row, out_tag);

  // Buffer
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 13'(BufferWords))
  else $error("%m: buffer count %0d", count_reg);

  a_held_back :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg == 13'(BufferWords) |-> !s_out_ready)
  else $error("%m: producer not held back with the buffer full");

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) write_reg && read_word |-> wr_addr_reg != rd_addr_reg)
  else $error("%m: buffer read and write of address %0d in one cycle", rd_addr_reg);

  // Row and frame ends
  a_row_lag_valid :
  assert property (@(posedge clk) disable iff (!rst_n) row_end |=> row_lag_valid)
  else $error("%m: no row lag after the end of a row");

  a_row_lag_only :
  assert property (@(posedge clk) disable iff (!rst_n) !row_end |=> !row_lag_valid)
  else $error("%m: row lag without the end of a row");

  a_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |=> frame_done && frame_done_tag == $past(out_tag))
  else $error("%m: frame end without frame_done or with the wrong tag");

  a_frame_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_end |=> !frame_done)
  else $error("%m: frame_done without the end of a frame");


  // Run report, read by make formal-sva
  int unsigned report_cycles;
  int unsigned report_beats;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_cycles <= 0;
      report_beats <= 0;
    end else begin
      report_cycles <= report_cycles + 1;
      if (beat) report_beats <= report_beats + 1;
    end
  end

  final $display("SVA twin gsn_formal_pacer_checker %m: %0d cycles, %0d pixels", report_cycles, report_beats);
endmodule

bind gsn_top_pacer gsn_formal_pacer_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT)
) u_formal_pacer_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_out_valid      (s_out_valid),
    .s_out_ready      (s_out_ready),
    .s_out_word       (s_out_word),
    .m_axis_out_tdata (m_axis_out_tdata),
    .m_axis_out_tvalid(m_axis_out_tvalid),
    .m_axis_out_tready(m_axis_out_tready),
    .m_axis_out_tuser (m_axis_out_tuser),
    .m_axis_out_tlast (m_axis_out_tlast),
    .map_valid        (map_valid),
    .map_word         (map_word),
    .map_row          (map_row),
    .map_col          (map_col),
    .map_tag          (map_tag),
    .row_lag_valid    (row_lag_valid),
    .frame_done       (frame_done),
    .frame_done_tag   (frame_done_tag),
    .count_reg        (13'(count_reg)),
    .write_reg        (write_reg),
    .read_word        (read_word),
    .wr_addr_reg      (13'(wr_addr_reg)),
    .rd_addr_reg      (13'(rd_addr_reg))
);
