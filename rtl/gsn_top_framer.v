`include "gsn_defs.vh"

// Input framer of one eye. Beats enter a FIFO with the cycle they were taken
// at the port, each SOF beat with the acceptance decision that gsn_top_accept
// made in its handshake cycle. We deliver exactly W pixels a row and H rows a
// frame of an accepted frame to the rectifier, padding short lines and frames
// and dropping what is too long, and drop everything else. Each row that we
// hand over carries the port cycle of the beat that completed it.
module gsn_top_framer #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input [`GSN_TIME_W-1:0] cycle,

    input  [`GSN_IN_W-1:0] s_axis_tdata,
    input                  s_axis_tvalid,
    output                 s_axis_tready,
    input                  s_axis_tuser,
    input                  s_axis_tlast,

    output sof_seen,
    input  sof_accept,
    input  sof_tag,
    input  cancel,
    input  sof_pending,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only INPUT_BITS is read here
    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    output                   m_src_valid,
    input                    m_src_ready,
    output [`GSN_LUMA_W-1:0] m_src_luma,
    output [ `GSN_ROW_W-1:0] m_src_row,
    output [ `GSN_COL_W-1:0] m_src_col,
    output                   m_src_tag,
    output                   row_done,
    output                   row_done_tag,
    output [`GSN_TIME_W-1:0] row_done_stamp,

    output reg err_short_line,
    output reg err_long_line,
    output reg err_short_frame,
    output reg err_long_frame
);

  localparam LUMA_W = `GSN_LUMA_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam LINE_WORDS = IMG_WIDTH / 4;
  localparam LINE_ADDR_W = $clog2(LINE_WORDS);
  localparam LINE_WORD_W = 4 * LUMA_W;
  localparam [COL_W-1:0] PENULT_COL = IMG_WIDTH - 2;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;

  // Alignment to 12 bits
  function [LUMA_W-1:0] align;
    input [LUMA_W-1:0] raw;
    input [3:0] bits;
    begin
      case (bits)
        4'd9: align = {raw[8:0], 3'd0};
        4'd10: align = {raw[9:0], 2'd0};
        4'd11: align = {raw[10:0], 1'd0};
        4'd12: align = raw;
        default: align = {raw[7:0], 4'd0};
      endcase
    end
  endfunction

  // Input FIFO
  // Beats wait here while the SOF of a frame still looking for its partner
  // holds the head. The rectifiers count source rows in whole frames, so no
  // pixel of a frame may reach them before the frame is paired. At one pixel
  // every two cycles the SOF window brings 512 beats behind the SOF.
  localparam FIFO_DEPTH = 512;
  localparam BEAT_W = TIME_W + LUMA_W + 4;
  localparam SOFS_W = 3;
  localparam SOFS_MAX = (1 << SOFS_W) - 1;
  localparam [SOFS_W-1:0] SOFS_FULL = SOFS_MAX;

  reg               pad_line_reg;
  reg               pad_frame_reg;
  wire              fifo_full;
  wire              fifo_empty;
  wire              fifo_pop;
  wire [BEAT_W-1:0] fifo_data;
  reg  [SOFS_W-1:0] sofs_queued_reg;

  wire              in_hs = s_axis_tvalid & s_axis_tready;

  // The input also stops while we pad, one pixel a cycle, as the sensors
  // expect from a short line or frame.
  assign s_axis_tready = rst_n & ~fifo_full & (sofs_queued_reg != SOFS_FULL) &
      ~pad_line_reg & ~pad_frame_reg;
  assign sof_seen = in_hs & s_axis_tuser;

  gsn_top_queue #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(in_hs),
      .push_data({
        cycle, sof_tag, sof_accept, s_axis_tlast, s_axis_tuser, s_axis_tdata[LUMA_W-1:0]
      }),
      .full(fifo_full),
      .pop(fifo_pop),
      .pop_data(fifo_data),
      .empty(fifo_empty)
  );

  // Head of the FIFO
  // Two registers behind the RAM keep the head fed every cycle.
  reg main_valid_reg;
  reg [BEAT_W-1:0] main_reg;
  reg spare_valid_reg;
  reg [BEAT_W-1:0] spare_reg;
  reg arrive_reg;

  wire take;
  wire main_free = ~main_valid_reg | take;
  wire [1:0] held = {1'b0, main_valid_reg & ~take} + {1'b0, spare_valid_reg} + {1'b0, arrive_reg};

  assign fifo_pop = ~fifo_empty & (held < 2'd2);

  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      spare_valid_reg <= 1'b0;
      arrive_reg <= 1'b0;
    end else begin
      arrive_reg <= fifo_pop;
      if (main_free) begin
        main_valid_reg  <= spare_valid_reg | arrive_reg;
        spare_valid_reg <= spare_valid_reg & arrive_reg;
      end else if (arrive_reg) begin
        spare_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (main_free) begin
      main_reg  <= spare_valid_reg ? spare_reg : fifo_data;
      spare_reg <= fifo_data;
    end else if (arrive_reg) begin
      spare_reg <= fifo_data;
    end
  end

  wire [LUMA_W-1:0] main_raw = main_reg[LUMA_W-1:0];
  wire main_user = main_reg[LUMA_W];
  wire main_last = main_reg[LUMA_W+1];
  wire main_accept_bit = main_reg[LUMA_W+2];
  wire main_tag = main_reg[LUMA_W+3];
  wire [TIME_W-1:0] main_stamp = main_reg[BEAT_W-1-:TIME_W];

  // Cancelled SOFs
  // A cancel names the newest SOF of this eye, which is still queued because
  // its frame was not paired. We keep one flag per queued SOF, oldest first.
  reg [SOFS_MAX:0] cancelled_reg;
  wire take_sof = take & main_user;
  wire [SOFS_MAX:0] cancel_flag = {{SOFS_MAX{1'b0}}, cancel} << (sofs_queued_reg - 1'b1);
  wire main_accept = main_accept_bit & ~cancelled_reg[0];
  wire sof_hold = main_accept & sof_pending & (sofs_queued_reg == {{(SOFS_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      sofs_queued_reg <= {SOFS_W{1'b0}};
      cancelled_reg   <= {(SOFS_MAX + 1) {1'b0}};
    end else begin
      sofs_queued_reg <= sofs_queued_reg + {{(SOFS_W - 1) {1'b0}}, sof_seen} -
          {{(SOFS_W - 1) {1'b0}}, take_sof};
      cancelled_reg <= (cancelled_reg | cancel_flag) >> take_sof;
    end
  end

  // Frame state
  reg live_reg;
  reg tag_reg;
  reg [ROW_W-1:0] row_reg;
  reg [COL_W-1:0] col_reg;
  reg col_zero_reg;
  reg col_last_reg;
  reg row_last_reg;
  reg frame_full_reg;
  reg drop_line_reg;
  reg long_line_seen_reg;
  reg long_frame_seen_reg;
  reg pad_data_reg;
  reg [LUMA_W-1:0] last_luma_reg;
  reg [TIME_W-1:0] pad_stamp_reg;

  // Output register
  reg out_valid_reg;
  reg [LUMA_W-1:0] out_luma_reg;
  reg [ROW_W-1:0] out_row_reg;
  reg [COL_W-1:0] out_col_reg;
  reg out_tag_reg;
  reg out_last_reg;
  reg [TIME_W-1:0] out_stamp_reg;

  wire out_free = ~out_valid_reg | m_src_ready;
  wire col_penult = (col_reg == PENULT_COL);

  wire [3:0] frame_bits = tag_reg ? cfg_bank1[`GSN_CFG_INPUT_BITS] : cfg_bank0[`GSN_CFG_INPUT_BITS];
  wire [3:0] sof_bits = main_tag ? cfg_bank1[`GSN_CFG_INPUT_BITS] : cfg_bank0[`GSN_CFG_INPUT_BITS];

  wire [LINE_WORD_W-1:0] line_rd_word;
  wire [LUMA_W-1:0] line_rd_data = line_rd_word[col_reg[1:0]*LUMA_W+:LUMA_W];

  // Beat decision
  reg emit;
  reg start_frame;
  reg take_beat;
  reg [LUMA_W-1:0] emit_luma;
  reg line_short;
  reg line_long;
  reg frame_short;
  reg frame_long;
  reg begin_drop_line;

  always @(*) begin
    emit = 1'b0;
    start_frame = 1'b0;
    take_beat = 1'b0;
    emit_luma = last_luma_reg;
    line_short = 1'b0;
    line_long = 1'b0;
    frame_short = 1'b0;
    frame_long = 1'b0;
    begin_drop_line = 1'b0;

    if (pad_line_reg) begin
      emit = out_free;
    end else if (pad_frame_reg) begin
      emit = out_free & pad_data_reg;
      emit_luma = line_rd_data;
    end else if (main_valid_reg) begin
      if (main_user) begin
        if (live_reg && !col_zero_reg) begin
          line_short = 1'b1;
        end else if (live_reg && !frame_full_reg) begin
          frame_short = 1'b1;
        end else if (!main_accept) begin
          take_beat = 1'b1;
        end else if (out_free && !sof_hold) begin
          take_beat = 1'b1;
          start_frame = 1'b1;
          emit = 1'b1;
          emit_luma = align(main_raw, sof_bits);
          line_short = main_last;
        end
      end else if (!live_reg) begin
        take_beat = 1'b1;
      end else if (drop_line_reg) begin
        take_beat = 1'b1;
        line_long = ~long_line_seen_reg;
      end else if (frame_full_reg) begin
        take_beat  = 1'b1;
        frame_long = ~long_frame_seen_reg;
      end else if (out_free) begin
        take_beat = 1'b1;
        emit = 1'b1;
        emit_luma = align(main_raw, frame_bits);
        line_short = main_last & ~col_last_reg;
        begin_drop_line = ~main_last & col_last_reg;
      end
    end
  end

  assign take = take_beat;

  // Position of the pixel emitted this cycle
  wire [COL_W-1:0] emit_col = start_frame ? {COL_W{1'b0}} : col_reg;
  wire [ROW_W-1:0] emit_row = start_frame ? {ROW_W{1'b0}} : row_reg;
  wire emit_tag = start_frame ? main_tag : tag_reg;
  wire emit_col_last = ~start_frame & col_last_reg;
  wire [TIME_W-1:0] emit_stamp = (pad_line_reg | pad_frame_reg) ? pad_stamp_reg : main_stamp;
  wire line_end = emit & emit_col_last;
  wire pad_frame_end = pad_frame_reg & line_end & row_last_reg;

  // Pad line buffer reads
  // The line buffer holds four pixels a word, so padding reads a new word
  // after every fourth pixel.
  wire pad_word_end = (col_reg[1:0] == 2'd3);
  wire pad_read = rst_n & pad_frame_reg & (~pad_data_reg | (emit & pad_word_end & ~pad_frame_end));
  wire [LINE_ADDR_W-1:0] pad_word = col_reg[LINE_ADDR_W+1:2];
  wire [LINE_ADDR_W-1:0] pad_read_word = ~pad_data_reg ? pad_word :
      (col_last_reg ? {LINE_ADDR_W{1'b0}} : pad_word + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
      tag_reg <= 1'b0;
      row_reg <= {ROW_W{1'b0}};
      col_reg <= {COL_W{1'b0}};
      col_zero_reg <= 1'b1;
      col_last_reg <= 1'b0;
      row_last_reg <= 1'b0;
      frame_full_reg <= 1'b0;
      drop_line_reg <= 1'b0;
      long_line_seen_reg <= 1'b0;
      long_frame_seen_reg <= 1'b0;
      pad_line_reg <= 1'b0;
      pad_frame_reg <= 1'b0;
      pad_data_reg <= 1'b0;
    end else begin
      // Position
      if (start_frame) begin
        tag_reg <= main_tag;
        row_reg <= {ROW_W{1'b0}};
        col_reg <= {{(COL_W - 1) {1'b0}}, 1'b1};
        col_zero_reg <= 1'b0;
        col_last_reg <= (IMG_WIDTH == 2);
        row_last_reg <= (IMG_HEIGHT == 1);
        frame_full_reg <= 1'b0;
      end else if (emit) begin
        if (col_last_reg) begin
          row_reg <= row_reg + 1'b1;
          col_reg <= {COL_W{1'b0}};
          col_zero_reg <= 1'b1;
          col_last_reg <= 1'b0;
          row_last_reg <= (row_reg + 1'b1 == LAST_ROW);
          frame_full_reg <= row_last_reg;
        end else begin
          col_reg <= col_reg + 1'b1;
          col_zero_reg <= 1'b0;
          col_last_reg <= col_penult;
        end
      end

      // Frame and line modes
      if (take_beat && main_user) begin
        live_reg <= main_accept;
        drop_line_reg <= 1'b0;
        long_line_seen_reg <= 1'b0;
        long_frame_seen_reg <= 1'b0;
      end
      if (begin_drop_line) begin
        drop_line_reg <= 1'b1;
        long_line_seen_reg <= 1'b0;
      end else if (take_beat && !main_user && drop_line_reg) begin
        drop_line_reg <= ~main_last;
        long_line_seen_reg <= 1'b1;
      end
      if (frame_long) long_frame_seen_reg <= 1'b1;

      if (line_short) pad_line_reg <= 1'b1;
      else if (line_end) pad_line_reg <= 1'b0;

      if (frame_short) pad_frame_reg <= 1'b1;
      else if (pad_frame_end) pad_frame_reg <= 1'b0;

      if (pad_read) pad_data_reg <= 1'b1;
      else if (pad_frame_end) pad_data_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit) last_luma_reg <= emit_luma;
  end

  // Padded rows
  // A padded row is stamped with the beat that made it short, the tlast of a
  // short line or the SOF that cuts a line or a frame, because no later beat
  // of the port belongs to it.
  always @(posedge clk) begin
    if (line_short || frame_short) pad_stamp_reg <= main_stamp;
  end

  // Error events
  always @(posedge clk) begin
    if (!rst_n) begin
      err_short_line  <= 1'b0;
      err_long_line   <= 1'b0;
      err_short_frame <= 1'b0;
      err_long_frame  <= 1'b0;
    end else begin
      err_short_line  <= line_short;
      err_long_line   <= line_long;
      err_short_frame <= frame_short;
      err_long_frame  <= frame_long;
    end
  end

  // Last complete line
  // Four pixels a word, written when the fourth arrives. W is a multiple of
  // 4, so every line ends on a whole word. Padded rows are read back and never
  // written, so a read and a write of one address cannot meet.
  reg [3*LUMA_W-1:0] line_pack_reg;
  wire line_write = rst_n & emit & ~pad_frame_reg;

  always @(posedge clk) begin
    if (line_write) line_pack_reg[emit_col[1:0]*LUMA_W+:LUMA_W] <= emit_luma;
  end

  gsn_ram_1r1w #(
      .DEPTH(LINE_WORDS),
      .WIDTH(LINE_WORD_W)
  ) u_line (
      .clk    (clk),
      .wr_en  (line_write & (emit_col[1:0] == 2'd3)),
      .wr_addr(emit_col[LINE_ADDR_W+1:2]),
      .wr_data({emit_luma, line_pack_reg}),
      .rd_en  (pad_read),
      .rd_addr(pad_read_word),
      .rd_data(line_rd_word)
  );

  // Output to the rectifier
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (out_free && emit) begin
      out_luma_reg  <= emit_luma;
      out_row_reg   <= emit_row;
      out_col_reg   <= emit_col;
      out_tag_reg   <= emit_tag;
      out_last_reg  <= emit_col_last;
      out_stamp_reg <= emit_stamp;
    end
  end

  assign m_src_valid = out_valid_reg & rst_n;
  assign m_src_luma = out_luma_reg;
  assign m_src_row = out_row_reg;
  assign m_src_col = out_col_reg;
  assign m_src_tag = out_tag_reg;
  assign row_done = m_src_valid & m_src_ready & out_last_reg;
  assign row_done_tag = out_tag_reg;
  assign row_done_stamp = out_stamp_reg;

  wire unused_ok = &{1'b0, s_axis_tdata[`GSN_IN_W-1:LUMA_W]};

endmodule
