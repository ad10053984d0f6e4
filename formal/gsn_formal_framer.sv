// Proof harness for the port stamps of gsn_top_framer
`include "gsn_defs.vh"

// We drive one framer with free beats and acceptance decisions and follow
// one watched beat, picked when it is taken at the port, through the FIFO
// and the head registers. Every pixel that the framer hands on from that
// beat carries the port cycle of its handshake, and so does every pixel of
// a padded row that the beat cut short. The row pulse then carries the
// stamp of the beat that completed the row.
module gsn_formal_framer #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT
) (
    input clk,
    input rst_n,

    input [`GSN_IN_W-1:0] tdata,
    input                 tvalid,
    input                 tuser,
    input                 tlast,
    input                 sof_accept,
    input                 sof_tag,
    input                 sof_pending,
    input [`GSN_CFG_W-1:0] cfg_bank0,
    input [`GSN_CFG_W-1:0] cfg_bank1,
    input                 src_ready,
    input                 pick
);

  localparam TIME_W = `GSN_TIME_W;
  localparam FIFO_DEPTH = 512;
  localparam COUNT_W = $clog2(FIFO_DEPTH) + 1;

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire running = started_reg && rst_n;

  // Port cycle, as the events unit counts it
  reg [TIME_W-1:0] cycle_reg;
  always @(posedge clk) begin
    if (!rst_n) cycle_reg <= {TIME_W{1'b0}};
    else cycle_reg <= cycle_reg + 1'b1;
  end

  wire tready;
  wire src_valid;
  wire row_done;
  wire [TIME_W-1:0] row_done_stamp;

  gsn_top_framer #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT)
  ) u_framer (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle_reg),
      .s_axis_tdata   (tdata),
      .s_axis_tvalid  (tvalid),
      .s_axis_tready  (tready),
      .s_axis_tuser   (tuser),
      .s_axis_tlast   (tlast),
      .sof_seen       (),
      .sof_accept     (sof_accept),
      .sof_tag        (sof_tag),
      .cancel         (1'b0),
      .sof_pending    (sof_pending),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .m_src_valid    (src_valid),
      .m_src_ready    (src_ready),
      .m_src_luma     (),
      .m_src_row      (),
      .m_src_col      (),
      .m_src_tag      (),
      .row_done       (row_done),
      .row_done_tag   (),
      .row_done_stamp (row_done_stamp),
      .err_short_line (),
      .err_long_line  (),
      .err_short_frame(),
      .err_long_frame ()
  );

  // Watched beat
  // It is picked in its handshake cycle, once. Each flag says that a
  // register of the framer holds the watched beat, or the stamp taken from
  // it, and moves as that register does.
  wire port_beat = tvalid && tready;
  wire do_push = u_framer.u_fifo.do_push;
  wire do_pop = u_framer.u_fifo.do_pop;
  wire [COUNT_W-1:0] fifo_count = u_framer.u_fifo.count_reg;
  wire main_free = u_framer.main_free;
  wire pad = u_framer.pad_line_reg || u_framer.pad_frame_reg;
  wire cut = u_framer.line_short || u_framer.frame_short;
  wire hand_on = u_framer.out_free && u_framer.emit;

  reg picked_reg;
  reg [TIME_W-1:0] watch_cycle_reg;
  reg in_fifo_reg;
  reg [COUNT_W-1:0] ahead_reg;
  reg in_data_reg;
  reg in_spare_reg;
  reg in_main_reg;
  reg in_pad_reg;
  reg in_out_reg;
  reg out_padded_reg;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (pick) assume (port_beat && !picked_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      picked_reg <= 1'b0;
      in_fifo_reg <= 1'b0;
      in_data_reg <= 1'b0;
      in_spare_reg <= 1'b0;
      in_main_reg <= 1'b0;
      in_pad_reg <= 1'b0;
      in_out_reg <= 1'b0;
    end else begin
      if (pick) begin
        picked_reg <= 1'b1;
        in_fifo_reg <= 1'b1;
        ahead_reg <= fifo_count - {{(COUNT_W - 1) {1'b0}}, do_pop};
      end else if (in_fifo_reg && do_pop) begin
        if (ahead_reg == {COUNT_W{1'b0}}) in_fifo_reg <= 1'b0;
        else ahead_reg <= ahead_reg - 1'b1;
      end
      if (do_pop) in_data_reg <= in_fifo_reg && ahead_reg == {COUNT_W{1'b0}} && !pick;
      if (main_free) in_main_reg <= u_framer.spare_valid_reg ? in_spare_reg : in_data_reg;
      if (main_free || u_framer.arrive_reg) in_spare_reg <= in_data_reg;
      if (cut) in_pad_reg <= in_main_reg;
      if (hand_on) in_out_reg <= pad ? in_pad_reg : in_main_reg;
    end
    if (hand_on) out_padded_reg <= pad;
    if (pick) watch_cycle_reg <= cycle_reg;
  end

  // Properties
  wire [TIME_W-1:0] out_stamp = u_framer.out_stamp_reg;

  always @(*) begin
    if (running) begin
      if (src_valid && in_out_reg) assert (out_stamp == watch_cycle_reg);
      if (row_done && in_out_reg) assert (row_done_stamp == watch_cycle_reg);
    end
  end

  // Reachability
  always @(*) begin
    if (running) begin
      cover (row_done && in_out_reg && !out_padded_reg);
      cover (row_done && in_out_reg && out_padded_reg);
    end
  end

  // Invariants for the induction
  // The watched beat sits ahead_reg places behind the FIFO's read address,
  // and each flag names a register that holds its stamp.
  localparam ADDR_W = $clog2(FIFO_DEPTH);
  localparam BEAT_W = TIME_W + `GSN_LUMA_W + 4;
  wire [ADDR_W-1:0] watch_addr = u_framer.u_fifo.rd_addr_reg + ahead_reg[ADDR_W-1:0];
  wire [BEAT_W-1:0] watch_word = u_framer.u_fifo.u_ram.g_array.mem[watch_addr];
  wire [BEAT_W-1:0] data_word = u_framer.fifo_data;

  always @(*) begin
    if (running) begin
      assert (fifo_count <= FIFO_DEPTH);
      assert (u_framer.u_fifo.wr_addr_reg - u_framer.u_fifo.rd_addr_reg == fifo_count[ADDR_W-1:0]);
      if (!picked_reg) assert (!in_fifo_reg && !in_data_reg && !in_spare_reg && !in_main_reg && !in_pad_reg && !in_out_reg);
      if (in_fifo_reg) assert (ahead_reg < fifo_count);
      if (in_fifo_reg) assert (watch_word[BEAT_W-1-:TIME_W] == watch_cycle_reg);
      if (in_data_reg) assert (data_word[BEAT_W-1-:TIME_W] == watch_cycle_reg);
      if (in_spare_reg) assert (u_framer.spare_reg[BEAT_W-1-:TIME_W] == watch_cycle_reg);
      if (in_main_reg) assert (u_framer.main_reg[BEAT_W-1-:TIME_W] == watch_cycle_reg);
      if (in_pad_reg) assert (u_framer.pad_stamp_reg == watch_cycle_reg);
      if (in_out_reg) assert (out_stamp == watch_cycle_reg);
    end
  end

endmodule
