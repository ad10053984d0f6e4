// Proof harness for the output of gsn_top against its inputs
`include "gsn_defs.vh"

// We drive gsn_top at its ports and check the frame marks of the output, that
// every target entry is the row's own, that no pixel leaves before its row is
// in on both eyes, and the deadline rule of the pacer. The units from the
// rectifiers to refinement and the DMA are black boxes (see the script), and
// so is the target engine in every task but ports. The assumptions below give
// their outputs what their documented interfaces allow.
module gsn_formal_engine #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,

    input [`GSN_IN_W-1:0] left_tdata,
    input                 left_tvalid,
    input [`GSN_IN_W-1:0] right_tdata,
    input                 right_tvalid,
    input                 out_tready,

    input                       axi_awready,
    input                       axi_wready,
    input [  `GSN_AXI_ID_W-1:0] axi_bid,
    input [                1:0] axi_bresp,
    input                       axi_bvalid,
    input                       axi_arready,
    input [  `GSN_AXI_ID_W-1:0] axi_rid,
    input [`GSN_AXI_DATA_W-1:0] axi_rdata,
    input [                1:0] axi_rresp,
    input                       axi_rlast,
    input                       axi_rvalid
);

  localparam ROW_W = `GSN_ROW_W;
  localparam COL_W = `GSN_COL_W;
  localparam TIME_W = `GSN_TIME_W;
  localparam COUNT_W = 8;
  localparam [COL_W-1:0] LAST_COL = IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = IMG_HEIGHT - 1;
  localparam [TIME_W-1:0] FIRST_LEAD = 2 * (IMG_WIDTH - 1);

  // Longest run of cycles in which a pixel is due and tvalid is low. Within
  // a row it is the read and the landing of a word stored after its line
  // time. The first pixel of a row can wait one more, for the pacer's
  // registered time compare, but only when its target entry was taken after
  // the first pixel's time minus two.
  localparam WAIT_MAX = 2;
  localparam FIRST_WAIT_MAX = 3;
  localparam [TIME_W-1:0] LEAD_OFFSET = 2 * IMG_WIDTH - 1;
  localparam [TIME_W-1:0] START_OFFSET = 2 * IMG_WIDTH;

  function cycle_before;
    input [TIME_W-1:0] now;
    input [TIME_W-1:0] mark;
    reg [TIME_W-1:0] difference;
    begin
      difference   = now - mark;
      cycle_before = difference[TIME_W-1];
    end
  endfunction

  // Register set
  // The reset values with GO written once, in the first two cycles out of
  // reset: RECT_EN, TEMPORAL_EN and MAP_EN clear, so no AXI traffic.
  reg [1:0] apb_step_reg;
  wire apb_select = (apb_step_reg != 2'd2);
  wire apb_enable = (apb_step_reg == 2'd1);

  always @(posedge clk) begin
    if (!rst_n) apb_step_reg <= 2'd0;
    else if (apb_step_reg != 2'd2) apb_step_reg <= apb_step_reg + 2'd1;
  end

  // Input rasters
  // Both eyes send whole frames of W x H beats, tuser on the first beat and
  // tlast on every W-th.
  reg [COL_W-1:0] left_col_reg;
  reg [ROW_W-1:0] left_row_reg;
  reg [COUNT_W-1:0] left_beats_reg;
  reg [COUNT_W-1:0] left_rows_reg;
  reg [COUNT_W-1:0] left_frames_reg;
  reg [COL_W-1:0] right_col_reg;
  reg [ROW_W-1:0] right_row_reg;
  reg [COUNT_W-1:0] right_beats_reg;
  reg [COUNT_W-1:0] right_rows_reg;
  reg [COUNT_W-1:0] right_frames_reg;

  wire left_tready;
  wire right_tready;
  wire left_tuser = (left_col_reg == {COL_W{1'b0}}) && (left_row_reg == {ROW_W{1'b0}});
  wire left_tlast = (left_col_reg == LAST_COL);
  wire right_tuser = (right_col_reg == {COL_W{1'b0}}) && (right_row_reg == {ROW_W{1'b0}});
  wire right_tlast = (right_col_reg == LAST_COL);
  wire left_beat = left_tvalid && left_tready;
  wire right_beat = right_tvalid && right_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      left_col_reg <= {COL_W{1'b0}};
      left_row_reg <= {ROW_W{1'b0}};
      left_beats_reg <= {COUNT_W{1'b0}};
      left_rows_reg <= {COUNT_W{1'b0}};
      left_frames_reg <= {COUNT_W{1'b0}};
      right_col_reg <= {COL_W{1'b0}};
      right_row_reg <= {ROW_W{1'b0}};
      right_beats_reg <= {COUNT_W{1'b0}};
      right_rows_reg <= {COUNT_W{1'b0}};
      right_frames_reg <= {COUNT_W{1'b0}};
    end else begin
      if (left_beat) begin
        left_col_reg <= left_tlast ? {COL_W{1'b0}} : left_col_reg + 1'b1;
        if (left_tlast) left_row_reg <= (left_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : left_row_reg + 1'b1;
        left_beats_reg <= left_beats_reg + 1'b1;
        if (left_tlast) left_rows_reg <= left_rows_reg + 1'b1;
        if (left_tuser) left_frames_reg <= left_frames_reg + 1'b1;
      end
      if (right_beat) begin
        right_col_reg <= right_tlast ? {COL_W{1'b0}} : right_col_reg + 1'b1;
        if (right_tlast)
          right_row_reg <= (right_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : right_row_reg + 1'b1;
        right_beats_reg <= right_beats_reg + 1'b1;
        if (right_tlast) right_rows_reg <= right_rows_reg + 1'b1;
        if (right_tuser) right_frames_reg <= right_frames_reg + 1'b1;
      end
    end
  end

  wire m_axis_out_tvalid;
  wire m_axis_out_tuser;
  wire m_axis_out_tlast;
  wire [`GSN_WORD_W-1:0] m_axis_out_tdata;

  gsn_top #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_top (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_left_tdata  (left_tdata),
      .s_axis_left_tvalid (left_tvalid),
      .s_axis_left_tready (left_tready),
      .s_axis_left_tuser  (left_tuser),
      .s_axis_left_tlast  (left_tlast),
      .s_axis_right_tdata (right_tdata),
      .s_axis_right_tvalid(right_tvalid),
      .s_axis_right_tready(right_tready),
      .s_axis_right_tuser (right_tuser),
      .s_axis_right_tlast (right_tlast),
      .m_axis_out_tdata   (m_axis_out_tdata),
      .m_axis_out_tvalid  (m_axis_out_tvalid),
      .m_axis_out_tready  (out_tready),
      .m_axis_out_tuser   (m_axis_out_tuser),
      .m_axis_out_tlast   (m_axis_out_tlast),
      .m_axi_awid         (),
      .m_axi_awaddr       (),
      .m_axi_awlen        (),
      .m_axi_awsize       (),
      .m_axi_awburst      (),
      .m_axi_awlock       (),
      .m_axi_awcache      (),
      .m_axi_awprot       (),
      .m_axi_awqos        (),
      .m_axi_awvalid      (),
      .m_axi_awready      (axi_awready),
      .m_axi_wdata        (),
      .m_axi_wstrb        (),
      .m_axi_wlast        (),
      .m_axi_wvalid       (),
      .m_axi_wready       (axi_wready),
      .m_axi_bid          (axi_bid),
      .m_axi_bresp        (axi_bresp),
      .m_axi_bvalid       (axi_bvalid),
      .m_axi_bready       (),
      .m_axi_arid         (),
      .m_axi_araddr       (),
      .m_axi_arlen        (),
      .m_axi_arsize       (),
      .m_axi_arburst      (),
      .m_axi_arlock       (),
      .m_axi_arcache      (),
      .m_axi_arprot       (),
      .m_axi_arqos        (),
      .m_axi_arvalid      (),
      .m_axi_arready      (axi_arready),
      .m_axi_rid          (axi_rid),
      .m_axi_rdata        (axi_rdata),
      .m_axi_rresp        (axi_rresp),
      .m_axi_rlast        (axi_rlast),
      .m_axi_rvalid       (axi_rvalid),
      .m_axi_rready       (),
      .s_apb_psel         (apb_select),
      .s_apb_penable      (apb_enable),
      .s_apb_paddr        (`GSN_REG_CTRL),
      .s_apb_pwrite       (1'b1),
      .s_apb_pwdata       (32'd1),
      .s_apb_pstrb        (4'hF),
      .s_apb_pprot        (3'd0),
      .s_apb_prdata       (),
      .s_apb_pready       (),
      .s_apb_pslverr      (),
      .irq_done           (),
      .irq_error          ()
  );

  // Output raster
  wire out_beat = m_axis_out_tvalid && out_tready;

  reg [COL_W-1:0] out_col_reg;
  reg [ROW_W-1:0] out_row_reg;
  reg [COUNT_W-1:0] out_beats_reg;
  reg [COUNT_W-1:0] out_rows_reg;
  reg [COUNT_W-1:0] out_frames_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_col_reg <= {COL_W{1'b0}};
      out_row_reg <= {ROW_W{1'b0}};
      out_beats_reg <= {COUNT_W{1'b0}};
      out_rows_reg <= {COUNT_W{1'b0}};
      out_frames_reg <= {COUNT_W{1'b0}};
    end else if (out_beat) begin
      out_beats_reg <= out_beats_reg + 1'b1;
      out_col_reg <= (out_col_reg == LAST_COL) ? {COL_W{1'b0}} : out_col_reg + 1'b1;
      if (out_col_reg == LAST_COL) begin
        out_row_reg <= (out_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : out_row_reg + 1'b1;
        out_rows_reg <= out_rows_reg + 1'b1;
        if (out_row_reg == LAST_ROW) out_frames_reg <= out_frames_reg + 1'b1;
      end
    end
  end

  // Frames done, three cycles late, so that a frame counts as out of flight
  // only once the engine has seen its end
  reg [COUNT_W-1:0] done_frames1_reg;
  reg [COUNT_W-1:0] done_frames2_reg;
  reg [COUNT_W-1:0] done_frames_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_frames1_reg <= {COUNT_W{1'b0}};
      done_frames2_reg <= {COUNT_W{1'b0}};
      done_frames_reg <= {COUNT_W{1'b0}};
    end else begin
      done_frames1_reg <= out_frames_reg;
      done_frames2_reg <= done_frames1_reg;
      done_frames_reg <= done_frames2_reg;
    end
  end

  // Refinement words as the pacer takes them. Refinement leaves reset a cycle
  // after rst_n and may show a word from before it in that cycle, which
  // gsn_top masks, so its own valid is free then.
  wire fill_valid = u_top.u_pacer.s_out_valid;

  // Start in reset
  reg started_reg = 1'b0;
  reg past_rst_n_reg = 1'b0;
  reg past_left_stall_reg;
  reg past_right_stall_reg;
  reg [`GSN_IN_W-1:0] past_left_tdata_reg;
  reg [`GSN_IN_W-1:0] past_right_tdata_reg;
  reg past_fill_stall_reg;
  reg [`GSN_WORD_W-1:0] past_fill_word_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    past_rst_n_reg <= rst_n;
    past_left_stall_reg <= left_tvalid && !left_tready;
    past_right_stall_reg <= right_tvalid && !right_tready;
    past_left_tdata_reg <= left_tdata;
    past_right_tdata_reg <= right_tdata;
    past_fill_stall_reg <= fill_valid && !u_top.out_ready;
    past_fill_word_reg <= u_top.out_word;
  end

  wire running = started_reg && past_rst_n_reg && rst_n;

  // The counters wrap, so the sources are limited by differences. A compare
  // of the counts themselves would stall both eyes for good at the first
  // wrap and leave every later state out of the proof.
  wire [COUNT_W-1:0] eye_lead = left_beats_reg - right_beats_reg + IMG_WIDTH;
  wire [COUNT_W-1:0] left_frames_ahead = left_frames_reg - done_frames_reg;
  wire [COUNT_W-1:0] right_frames_ahead = right_frames_reg - done_frames_reg;

  // Sources
  // Both eyes stay idle until GO is set, hold a stalled beat, and stay
  // within one line of each other. A source starts a frame only while fewer
  // than two are in flight, so that no frame is skipped.
  always @(*) begin
    if (!started_reg) assume (!rst_n);

    if (rst_n && apb_step_reg != 2'd2) assume (!left_tvalid && !right_tvalid);
    if (running && past_left_stall_reg) assume (left_tvalid && left_tdata == past_left_tdata_reg);
    if (running && past_right_stall_reg) assume (right_tvalid && right_tdata == past_right_tdata_reg);
    assume (eye_lead <= 2 * IMG_WIDTH);
    if (left_tvalid && left_tuser) assume (left_frames_ahead < 2);
    if (right_tvalid && right_tuser) assume (right_frames_ahead < 2);
  end

  // Black-boxed units
  // Rectifiers with RECT_EN clear: the reach of row y is y and no grid is
  // fetched. Census answers, ready, busy, hold and the target entries are
  // free. Refinement hands out words in order, holds a stalled word, and
  // gives the words of a row only once the sequencer has started that row.
  // A row now starts once its source row has begun on both eyes, and the
  // rectifiers and the census wait for the rest of it. Both are black boxes
  // here, so the source task assumes that wait, as words of row y only after
  // both eyes have sent the last beat of source row y.
  reg [COUNT_W-1:0] rows_started_reg;
  reg [COUNT_W-1:0] fills_reg;
  reg [COUNT_W-1:0] stores_reg;
  reg fill_written_reg;
  reg [COL_W-1:0] fill_col_reg;
  reg [COUNT_W-1:0] fill_rows_reg;
  wire fill = fill_valid && u_top.out_ready;
  wire [COUNT_W-1:0] fill_ahead = rows_started_reg - fill_rows_reg;
  wire [COUNT_W-1:0] left_fill_lead = left_rows_reg - fill_rows_reg;
  wire [COUNT_W-1:0] right_fill_lead = right_rows_reg - fill_rows_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_started_reg <= {COUNT_W{1'b0}};
      fills_reg <= {COUNT_W{1'b0}};
      stores_reg <= {COUNT_W{1'b0}};
      fill_written_reg <= 1'b0;
      fill_col_reg <= {COL_W{1'b0}};
      fill_rows_reg <= {COUNT_W{1'b0}};
    end else begin
      if (u_top.queue_push) rows_started_reg <= rows_started_reg + 1'b1;
      fill_written_reg <= fill;
      if (fill_written_reg) stores_reg <= stores_reg + 1'b1;
      if (fill) begin
        fills_reg <= fills_reg + 1'b1;
        fill_col_reg <= (fill_col_reg == LAST_COL) ? {COL_W{1'b0}} : fill_col_reg + 1'b1;
        if (fill_col_reg == LAST_COL) fill_rows_reg <= fill_rows_reg + 1'b1;
      end
    end
  end

  always @(*) begin
    assume (u_top.reach_left == {1'b0, u_top.reach_row});
    assume (u_top.reach_right == {1'b0, u_top.reach_row});
    assume (!u_top.grid_underrun_left && !u_top.grid_underrun_right);
    assume (u_top.rd_req_valid == {`GSN_RD_CLIENTS{1'b0}});
    assume (!u_top.prev_underrun);
    assume (!u_top.run_overflow);
    assume (!u_top.dma_frame_done && !u_top.dma_drop);
    assume (!u_top.dma_write_error && !u_top.dma_read_error);

    if (fill_valid) assume (fill_ahead != {COUNT_W{1'b0}} && !fill_ahead[COUNT_W-1]);
`ifdef GSN_FORMAL_SOURCE
    if (fill_valid) assume (left_fill_lead != {COUNT_W{1'b0}} && !left_fill_lead[COUNT_W-1]);
    if (fill_valid) assume (right_fill_lead != {COUNT_W{1'b0}} && !right_fill_lead[COUNT_W-1]);
`endif
    if (running && past_fill_stall_reg) assume (fill_valid && u_top.out_word == past_fill_word_reg);
  end

  // Look-ahead offers
  // With RECT_EN clear both rectifiers offer every row in raster order with
  // its own row as its reach. Frames take tags 0, 1, 0 from reset, as the
  // sequencer gives them. An offer may come at any time. The target engine
  // leaves reset a cycle after the pacer (its own reset from the glue), so
  // its counts here follow that reset.
  reg [COUNT_W-1:0] offers_reg;
  wire offer = u_top.pace_ahead_valid && u_top.pace_ahead_ready;
  wire [ROW_W-1:0] offer_row = {{(ROW_W - $clog2(IMG_HEIGHT)) {1'b0}}, offers_reg[$clog2(IMG_HEIGHT)-1:0]};
  wire offer_tag = offers_reg[$clog2(IMG_HEIGHT)];

  always @(posedge clk) begin
    if (!rst_n || !u_top.target_rst_n) offers_reg <= {COUNT_W{1'b0}};
    else if (offer) offers_reg <= offers_reg + 1'b1;
  end

  // In ports both eyes start each frame within the SOF window of the other,
  // so no frame is cancelled.
  always @(*) begin
`ifdef GSN_FORMAL_PORTS
    if (running) assume (!u_top.frame_cancel);
`endif
    if (u_top.ahead_valid_left) assume (u_top.ahead_row_left == offer_row && u_top.ahead_tag_left == offer_tag);
    if (u_top.ahead_valid_right) assume (u_top.ahead_row_right == offer_row && u_top.ahead_tag_right == offer_tag);
    if (u_top.ahead_valid_left) assume (u_top.ahead_reach_left == {1'b0, offer_row});
    if (u_top.ahead_valid_right) assume (u_top.ahead_reach_right == {1'b0, offer_row});
  end

  // Target of the next row
  // The pacer takes an entry in the cycle after its pop. We keep its time
  // until the first pixel of its row leaves. The time is free, but within
  // 2^30 cycles of the current cycle while it is held, because the pacer
  // compares times modulo 2^32.
  reg take_reg;
  reg target_held_reg;
  reg target_early_reg;
  reg target_step_one_reg;
  reg [TIME_W-1:0] target_time_reg;
  reg [TIME_W-1:0] row_line_reg;
  reg [TIME_W-1:0] last_beat_reg;
  wire [TIME_W-1:0] entry_time = u_top.target_data[2*TIME_W-1:TIME_W];
  wire row_first_beat = out_beat && (out_col_reg == {COL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg <= 1'b0;
      target_held_reg <= 1'b0;
    end else begin
      take_reg <= u_top.target_pop;
      if (take_reg) target_held_reg <= 1'b1;
      else if (row_first_beat) target_held_reg <= 1'b0;
    end
    if (take_reg) target_time_reg <= entry_time;
    if (take_reg) target_step_one_reg <= u_top.target_late[2*TIME_W];
    if (row_first_beat) row_line_reg <= target_time_reg - FIRST_LEAD;
    if (out_beat) last_beat_reg <= u_top.cycle;
    if (take_reg) target_early_reg <= cycle_before(u_top.cycle, entry_time - START_OFFSET);
  end

  wire [TIME_W-1:0] entry_lead = entry_time - u_top.cycle;
  wire [TIME_W-1:0] held_lead = target_time_reg - u_top.cycle;
  wire [TIME_W-1:0] row_age = u_top.cycle - row_line_reg;

  always @(*) begin
    if (take_reg) assume (entry_lead[TIME_W-1:TIME_W-2] == 2'b00 || entry_lead[TIME_W-1:TIME_W-2] == 2'b11);
    if (target_held_reg)
      assume (held_lead[TIME_W-1:TIME_W-2] == 2'b00 || held_lead[TIME_W-1:TIME_W-2] == 2'b11);
  end

  // A pixel is due when its word can be read from the buffer, the one before
  // it has left, and for the first pixel of a row, when the row's target is
  // known and its first-pixel time has come. The pacer writes an accepted
  // word a cycle after acceptance and can read it the cycle after that, so a
  // word counts as stored from then, two cycles after its fill.
  wire word_waiting = (stores_reg != out_beats_reg);
  wire first_due = target_held_reg && !target_step_one_reg &&
      !cycle_before(u_top.cycle, target_time_reg - FIRST_LEAD);
  wire due = running && word_waiting && (out_col_reg != {COL_W{1'b0}} || first_due);
  wire [TIME_W-1:0] since_beat = u_top.cycle - last_beat_reg;

  reg [2:0] wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !due || m_axis_out_tvalid) wait_reg <= 3'd0;
    else if (wait_reg != 3'd7) wait_reg <= wait_reg + 3'd1;
  end

  reg past_out_beat_reg;
  always @(posedge clk) past_out_beat_reg <= out_beat;

  // Output buffer invariants
  // Words accepted and not yet out are count_reg, of which write_reg is
  // still on its way into the buffer, stored_reg can be read and the rest
  // are read into the skid buffer. Each address trails its counter by one
  // word, and the buffer holds stored_reg words between them, modulo its size.
  localparam BUFFER_WORDS = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;
  localparam BUFFER_ADDR_W = $clog2(BUFFER_WORDS);
  localparam [BUFFER_ADDR_W-1:0] BUFFER_LAST = BUFFER_WORDS - 1;

  wire [BUFFER_ADDR_W-1:0] wr_addr = u_top.u_pacer.wr_addr_reg;
  wire [BUFFER_ADDR_W-1:0] rd_addr = u_top.u_pacer.rd_addr_reg;
  wire [BUFFER_ADDR_W:0] buffer_span = (wr_addr >= rd_addr) ? {1'b0, wr_addr - rd_addr} :
      {1'b0, wr_addr} + BUFFER_WORDS - {1'b0, rd_addr};
  wire [COUNT_W-1:0] accepted_words = fills_reg - out_beats_reg;
  wire [COUNT_W-1:0] stored_words = stores_reg - out_beats_reg;
  wire [COUNT_W-1:0] skid_used = {{(COUNT_W - 3) {1'b0}}, u_top.u_pacer.skid_used_reg};
  wire [COUNT_W-1:0] skid_count = {{(COUNT_W - 3) {1'b0}}, u_top.u_pacer.skid_count_reg};
  wire [COUNT_W-1:0] pacer_accepted = {{(COUNT_W - 6) {1'b0}}, u_top.u_pacer.count_reg};
  wire [COUNT_W-1:0] pacer_stored = {{(COUNT_W - 6) {1'b0}}, u_top.u_pacer.stored_reg} + skid_used;

  always @(*) begin
    if (running) begin
      assert (fill_written_reg == u_top.u_pacer.write_reg);
      assert (u_top.u_pacer.count_reg <= BUFFER_WORDS);
      assert (pacer_accepted == {{(COUNT_W - 6) {1'b0}}, u_top.u_pacer.stored_reg} +
          {{(COUNT_W - 1) {1'b0}}, u_top.u_pacer.write_reg} + skid_used);
      assert (skid_used == skid_count + {{(COUNT_W - 1) {1'b0}}, u_top.u_pacer.landing_reg});
      assert (skid_used <= 4);
      assert (u_top.u_pacer.skid_wr_reg == u_top.u_pacer.skid_rd_reg + u_top.u_pacer.skid_count_reg[1:0]);
      if (m_axis_out_tvalid) assert (skid_count != {COUNT_W{1'b0}});
      assert (accepted_words == pacer_accepted);
      assert (stored_words == pacer_stored);
      assert (wr_addr <= BUFFER_LAST);
      assert (rd_addr <= BUFFER_LAST);
      assert (u_top.u_pacer.wr_ahead_reg == ((wr_addr == BUFFER_LAST) ? {BUFFER_ADDR_W{1'b0}} : wr_addr + 1'b1));
      assert (u_top.u_pacer.rd_ahead_reg == ((rd_addr == BUFFER_LAST) ? {BUFFER_ADDR_W{1'b0}} : rd_addr + 1'b1));
      if (u_top.u_pacer.stored_reg == BUFFER_WORDS) assert (buffer_span == 0);
      else assert (buffer_span == u_top.u_pacer.stored_reg);
    end
  end

  // Properties
  // Each group has its own task, and every task goes by induction. The
  // source task shares the invariants of the ports task and adds its own.
`ifdef GSN_FORMAL_DEADLINE
  always @(*) begin
    if (running) begin
      if (row_first_beat) assert (target_held_reg);
      if (row_first_beat) assert (!cycle_before(u_top.cycle, target_time_reg - FIRST_LEAD));
      if (take_reg) assert (!target_held_reg);
      if (out_beat && out_col_reg != {COL_W{1'b0}})
        assert (!cycle_before(u_top.cycle, row_line_reg + {out_col_reg, 1'b0}));
      if (out_col_reg == {COL_W{1'b0}} && !target_early_reg) assert (wait_reg <= FIRST_WAIT_MAX);
      else assert (wait_reg <= WAIT_MAX);
    end
  end

  // A row with the late-row term also waits for the smaller of its cap and
  // a sum of the previous row's end. Both lie within 2^29 cycles of its
  // target, as the target engine and the previous rows give them, so every
  // lead of the row compares with its target modulo 2^32. The wait of such a
  // row's first pixel is not checked. A row is never stalled for 2^30 cycles.
  reg [TIME_W-1:0] cap_time_reg;
  reg [TIME_W-1:0] gap_time_reg;

  always @(posedge clk) if (take_reg) cap_time_reg <= u_top.target_late[TIME_W-1:0];
  always @(posedge clk) if (take_reg) gap_time_reg <= u_top.target_late[2*TIME_W-1:TIME_W];

  wire [TIME_W-1:0] entry_cap_gap = u_top.target_late[TIME_W-1:0] - entry_time;
  wire [TIME_W-1:0] late_sum_gap = u_top.u_pacer.late_sum - u_top.u_pacer.row_lead_reg;

  // No room bound comes in. At 8 rows a frame no row has a pair 20 rows
  // below it in the next frame, so the pacer wants none, and the room line
  // is checked in the twin at larger sizes.
  always @(*) begin
    if (take_reg) assume (entry_cap_gap[TIME_W-1:TIME_W-3] == 3'b000 || entry_cap_gap[TIME_W-1:TIME_W-3] == 3'b111);
    if (running && u_top.u_pacer.late_resolve)
      assume (late_sum_gap[TIME_W-1:TIME_W-3] == 3'b000 || late_sum_gap[TIME_W-1:TIME_W-3] == 3'b111);
    if (running && out_col_reg != {COL_W{1'b0}}) assume (row_age[TIME_W-1:TIME_W-2] == 2'b00);
    assume (u_top.bound_empty);
  end

  // Invariants for the induction
  wire entry_loading = u_top.u_pacer.derive_reg || u_top.u_pacer.cap_derive_reg || u_top.u_pacer.sched_valid_reg;
  wire entry_derived = u_top.u_pacer.cap_derive_reg || u_top.u_pacer.sched_valid_reg;
  wire late_known = u_top.u_pacer.late_known_reg;
  wire [TIME_W-1:0] row_lead = target_time_reg - LEAD_OFFSET;
  wire [TIME_W-1:0] col_lead = row_line_reg - 1'b1 + {out_col_reg, 1'b0};
  wire [TIME_W-1:0] lead_gain = u_top.u_pacer.row_lead_reg - row_lead;
  wire [TIME_W-1:0] cap_gap = cap_time_reg - target_time_reg;
  wire [TIME_W-1:0] head_gain = u_top.u_pacer.head_lead_reg - col_lead;

  always @(*) begin
    if (running) begin
      assert (take_reg == u_top.u_pacer.take_reg);
      assert (target_held_reg == entry_loading);
      assert (u_top.u_pacer.take_reg + u_top.u_pacer.derive_reg + u_top.u_pacer.cap_derive_reg +
          u_top.u_pacer.sched_valid_reg <= 1);
      if (target_held_reg) assert (u_top.u_pacer.sched_target_reg == target_time_reg);
      if (target_held_reg) assert (u_top.u_pacer.sched_gap_reg == gap_time_reg);
      if (target_held_reg) assert (u_top.u_pacer.sched_cap_reg == cap_time_reg);
      if (u_top.u_pacer.derive_reg && target_early_reg)
        assert (cycle_before(u_top.cycle - 1'b1, target_time_reg - START_OFFSET));
      if (u_top.u_pacer.cap_derive_reg && target_early_reg)
        assert (cycle_before(u_top.cycle - 2'd2, target_time_reg - START_OFFSET));
      if (target_held_reg) assert (u_top.u_pacer.sched_step_one_reg == target_step_one_reg);
      if (u_top.u_pacer.derive_reg || u_top.u_pacer.cap_derive_reg) assert (!late_known);
      if (entry_derived && late_known) assert (u_top.u_pacer.sched_step_one_reg);
      if (entry_derived && !late_known)
        assert (u_top.u_pacer.row_lead_reg == row_lead && u_top.u_pacer.row_lead2_reg == row_lead + 2'd2);
      if (entry_derived && late_known)
        assert (lead_gain[TIME_W-1:TIME_W-3] == 3'b000 &&
            u_top.u_pacer.row_lead2_reg == u_top.u_pacer.row_lead_reg + 2'd2);
      if (entry_derived) begin
        assert (u_top.u_pacer.late_cap_reg == cap_time_reg - LEAD_OFFSET &&
            (cap_gap[TIME_W-1:TIME_W-3] == 3'b000 || cap_gap[TIME_W-1:TIME_W-3] == 3'b111));
        assert (u_top.u_pacer.late_cap2_reg == u_top.u_pacer.late_cap_reg + 2'd2);
        assert (u_top.u_pacer.late_gap_reg == gap_time_reg - `GSN_LAG_STEP - LEAD_OFFSET);
        assert (u_top.u_pacer.late_gap2_reg == u_top.u_pacer.late_gap_reg + 2'd2);
        assert (u_top.u_pacer.gap_passed_reg == !cycle_before({TIME_W{1'b0}}, u_top.u_pacer.late_gap_reg));
        assert (u_top.u_pacer.cap_switch_reg == u_top.u_pacer.late_cap_reg - u_top.u_pacer.late_gap_reg);
        assert (u_top.u_pacer.target_switch_reg == row_lead - u_top.u_pacer.late_gap_reg);
        assert (u_top.u_pacer.cap_low_reg == cap_gap[TIME_W-1]);
      end
      if (m_axis_out_tvalid && out_col_reg == {COL_W{1'b0}})
        assert (!cycle_before(u_top.cycle - 1'b1, row_lead));
      if (m_axis_out_tvalid && out_col_reg == {COL_W{1'b0}})
        assert (!cycle_before(u_top.cycle - 1'b1, u_top.u_pacer.row_lead_reg));
      if (m_axis_out_tvalid && out_col_reg == {COL_W{1'b0}} && target_step_one_reg) assert (late_known);
      assert (out_col_reg == u_top.u_pacer.col_reg);
      assert (out_col_reg <= LAST_COL);
      if (out_col_reg != {COL_W{1'b0}})
        assert (head_gain[TIME_W-1:TIME_W-3] == 3'b000 &&
            u_top.u_pacer.head_lead2_reg == u_top.u_pacer.head_lead_reg + 2'd2);
      if (m_axis_out_tvalid && out_col_reg != {COL_W{1'b0}})
        assert (!cycle_before(u_top.cycle - 1'b1, u_top.u_pacer.head_lead_reg));
      if (m_axis_out_tvalid && out_col_reg != {COL_W{1'b0}})
        assert (!cycle_before(u_top.cycle - 1'b1, col_lead));
      if (out_col_reg != {COL_W{1'b0}}) assert (cycle_before(col_lead, last_beat_reg + 2'd2));
      if (out_col_reg != {COL_W{1'b0}}) assert (cycle_before(u_top.u_pacer.head_lead_reg, last_beat_reg + 2'd2));
      if (out_col_reg != {COL_W{1'b0}}) assert (since_beat != 0 && since_beat[TIME_W-1:TIME_W-2] == 2'b00);
      assert (!u_top.u_pacer.bound_fetch_reg && !u_top.u_pacer.bound_valid_reg && !u_top.u_pacer.room_valid_reg);
      if (out_col_reg != {COL_W{1'b0}}) assert (!u_top.u_pacer.room_head_valid_reg);
      if (m_axis_out_tvalid && out_col_reg == {COL_W{1'b0}}) assert (target_held_reg);
      if (m_axis_out_tvalid && out_col_reg == {COL_W{1'b0}})
        assert (!cycle_before(u_top.cycle, target_time_reg - FIRST_LEAD));
    end
  end
`else
  // Rows started and not yet out, counted modulo 2^8. The reach queue holds
  // up to 64 of them and the pacer two more (one taken, one scheduled), plus
  // the row being drained. Words waiting are those accepted into the output
  // buffer, which counts them to their beat, and an offered word was stored.
  localparam [COUNT_W-1:0] STARTED_MAX = 64 + 2 + 1;
  localparam [COUNT_W-1:0] WAITING_MAX = `GSN_OUT_BUFFER_ROWS * IMG_WIDTH;

  wire [COUNT_W-1:0] started_ahead = rows_started_reg - out_rows_reg;

  always @(*) begin
    if (running) begin
      if (m_axis_out_tvalid)
        assert (m_axis_out_tuser == (out_col_reg == {COL_W{1'b0}} && out_row_reg == {ROW_W{1'b0}}));
      if (m_axis_out_tvalid) assert (m_axis_out_tlast == (out_col_reg == LAST_COL));
      if (m_axis_out_tvalid) assert (started_ahead != {COUNT_W{1'b0}});
      assert (started_ahead <= STARTED_MAX);
      if (m_axis_out_tvalid) assert (stored_words != {COUNT_W{1'b0}});
      assert (accepted_words <= WAITING_MAX);
    end
  end

  // Invariants for the induction
  // A row number is its count modulo H, because H is a power of two at the
  // proof size. Rows pass from the sequencer through the reach queue to the
  // pacer's schedule and then to its drain, one queue entry per output row.
  localparam ROW_BITS = $clog2(IMG_HEIGHT);
  localparam QUEUE_DEPTH = 64;
  localparam QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam QUEUE_W = 1 + ROW_W + 13;

  reg [COUNT_W-1:0] pops_reg;

  always @(posedge clk) begin
    if (!rst_n) pops_reg <= {COUNT_W{1'b0}};
    else if (u_top.queue_pop) pops_reg <= pops_reg + 1'b1;
  end

  function [ROW_W-1:0] row_of;
    input [COUNT_W-1:0] count;
    begin
      row_of = {{(ROW_W - ROW_BITS) {1'b0}}, count[ROW_BITS-1:0]};
    end
  endfunction

  function tag_of;
    input [COUNT_W-1:0] count;
    begin
      tag_of = count[ROW_BITS];
    end
  endfunction

  wire [COUNT_W-1:0] queued = rows_started_reg - pops_reg;
  wire [COUNT_W-1:0] drained = out_rows_reg + {{(COUNT_W - 1) {1'b0}}, out_col_reg != {COL_W{1'b0}}};
  wire entry_loading = u_top.u_pacer.derive_reg || u_top.u_pacer.cap_derive_reg || u_top.u_pacer.sched_valid_reg;
  wire entry_taken = u_top.u_pacer.take_reg || entry_loading;
  wire [COUNT_W-1:0] scheduled = drained + {{(COUNT_W - 1) {1'b0}}, entry_taken};
  wire [QUEUE_W-1:0] queue_head = u_top.u_queue.u_ram.g_array.rd_data_reg;

  always @(*) begin
    if (running) begin
      assert (u_top.u_seq.rect_row_reg == row_of(rows_started_reg));
      assert ({{(COUNT_W - QUEUE_ADDR_W - 1) {1'b0}}, u_top.u_queue.count_reg} == queued);
      assert (u_top.u_queue.count_reg <= QUEUE_DEPTH);
      assert (u_top.u_queue.wr_addr_reg - u_top.u_queue.rd_addr_reg == u_top.u_queue.count_reg[QUEUE_ADDR_W-1:0]);
      assert (pops_reg == scheduled);
      assert (u_top.u_pacer.take_reg + u_top.u_pacer.derive_reg + u_top.u_pacer.cap_derive_reg +
          u_top.u_pacer.sched_valid_reg <= 1);
      if (u_top.u_pacer.take_reg) assert (queue_head[QUEUE_W-2-:ROW_W] == row_of(pops_reg - 1'b1));
      if (entry_loading) assert (u_top.u_pacer.sched_row_reg == row_of(pops_reg - 1'b1));
      if (u_top.u_pacer.tvalid_reg && out_col_reg == {COL_W{1'b0}}) assert (u_top.u_pacer.sched_valid_reg);
      assert (out_col_reg == u_top.u_pacer.col_reg);
      assert (out_col_reg <= LAST_COL);
      assert (out_row_reg == row_of(out_rows_reg));
      if (out_col_reg != {COL_W{1'b0}}) assert (u_top.u_pacer.cur_row_reg == out_row_reg);
      if (u_top.u_pacer.tvalid_reg) assert (u_top.u_pacer.out_row == out_row_reg);
    end
  end

  // Every entry between the read and write addresses holds the row of its
  // place in the queue
  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_queue_entry
      wire [QUEUE_ADDR_W-1:0] place = entry - u_top.u_queue.rd_addr_reg;
      wire [QUEUE_W-1:0] word = u_top.u_queue.u_ram.g_array.mem[entry];

      always @(*) begin
        if (running && {1'b0, place} < u_top.u_queue.count_reg) begin
          assert (word[QUEUE_W-2-:ROW_W] == row_of(pops_reg + place));
          assert (word[QUEUE_W-1] == tag_of(pops_reg + place));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (running) begin
      assert (u_top.u_seq.rect_tag_reg == tag_of(rows_started_reg));
      if (u_top.u_pacer.take_reg) assert (queue_head[QUEUE_W-1] == tag_of(pops_reg - 1'b1));
    end
  end

`ifdef GSN_FORMAL_PORTS
  // Target entries
  // The pacer pops the reach queue and the target queue together, so the
  // entry it takes must name the row and tag of the started row it takes
  // with it. The target engine keeps offers in its look-ahead buffer, walks
  // the head row and pushes its result, and every row in each of these
  // places is the next one in raster order. Offer n is written at address n
  // modulo 64, and 2H divides 64, so the row and tag of a held entry follow
  // from its address alone.
  localparam TARGET_DEPTH = 1 << $clog2(2 * (IMG_WIDTH + `GSN_LOOK_ROWS) + 16);
  localparam TARGET_ADDR_W = $clog2(TARGET_DEPTH);
  // A walk is longer than a row at one pixel a cycle at this size, so the
  // result queue holds 8 targets
  localparam RESULT_DEPTH = 8;
  localparam RESULT_ADDR_W = $clog2(RESULT_DEPTH);
  localparam ENTRY_W = 1 + 2 * ROW_W;
  localparam RESULT_W = 1 + ROW_W + 2 * TIME_W + 1 + 2 * TIME_W;

  reg [COUNT_W-1:0] results_reg;

  always @(posedge clk) begin
    if (!rst_n || !u_top.target_rst_n) results_reg <= {COUNT_W{1'b0}};
    else if (u_top.u_target.free_head) results_reg <= results_reg + 1'b1;
  end

  wire [COUNT_W-1:0] offers_held = offers_reg - results_reg;
  wire [COUNT_W-1:0] results_held = results_reg - pops_reg;
  wire [TARGET_ADDR_W:0] target_count = u_top.u_target.count_reg;
  wire [RESULT_ADDR_W:0] result_count = u_top.u_target.u_results.count_reg;
  wire [ENTRY_W-1:0] head_entry = u_top.u_target.u_buffer.g_array.rd_data_reg;
  wire [RESULT_W-1:0] result_head = u_top.u_target.u_results.u_ram.g_array.rd_data_reg;
  wire [3:0] walk_state = u_top.u_target.walk_state_reg;

  always @(*) begin
    if (running) begin
      if (u_top.u_pacer.take_reg)
        assert (u_top.target_data[2*TIME_W+ROW_W:2*TIME_W] == {queue_head[QUEUE_W-1], queue_head[QUEUE_W-2-:ROW_W]});
    end
  end

  // Invariants for the induction
  always @(*) begin
    if (running) begin
      assert ({{(COUNT_W - TARGET_ADDR_W - 1) {1'b0}}, target_count} == offers_held);
      assert (target_count <= TARGET_DEPTH);
      assert (u_top.u_target.wr_addr_reg == offers_reg[TARGET_ADDR_W-1:0]);
      assert (u_top.u_target.head_addr_reg == results_reg[TARGET_ADDR_W-1:0]);
      assert ({{(COUNT_W - RESULT_ADDR_W - 1) {1'b0}}, result_count} == results_held);
      assert (result_count <= RESULT_DEPTH);
      assert (u_top.u_target.u_results.wr_addr_reg - u_top.u_target.u_results.rd_addr_reg ==
          result_count[RESULT_ADDR_W-1:0]);
      assert (walk_state <= 4'd8);
      if (walk_state != 4'd0) assert (target_count != 0 && result_count < RESULT_DEPTH);
      if (walk_state == 4'd1)
        assert (head_entry == {tag_of(results_reg), row_of(results_reg), row_of(results_reg)});
      if (walk_state > 4'd1)
        assert (u_top.u_target.row_tag_reg == tag_of(results_reg) &&
            u_top.u_target.row_index_reg == row_of(results_reg));
      if (u_top.u_pacer.take_reg)
        assert (result_head[2*TIME_W+ROW_W:2*TIME_W] == {tag_of(pops_reg - 1'b1), row_of(pops_reg - 1'b1)});
    end
  end

  genvar offer_entry;
  generate
    for (offer_entry = 0; offer_entry < TARGET_DEPTH; offer_entry = offer_entry + 1) begin : g_offer_entry
      wire [TARGET_ADDR_W-1:0] place = offer_entry - u_top.u_target.head_addr_reg;
      wire [ENTRY_W-1:0] word = u_top.u_target.u_buffer.g_array.mem[offer_entry];
      localparam [TARGET_ADDR_W-1:0] ADDRESS = offer_entry;
      wire [ROW_W-1:0] address_row = {{(ROW_W - ROW_BITS) {1'b0}}, ADDRESS[ROW_BITS-1:0]};

      always @(*) begin
        if (running && {1'b0, place} < target_count) assert (word == {ADDRESS[ROW_BITS], address_row, address_row});
      end
    end
  endgenerate

  genvar result_entry;
  generate
    for (result_entry = 0; result_entry < RESULT_DEPTH; result_entry = result_entry + 1) begin : g_result_entry
      wire [RESULT_ADDR_W-1:0] place = result_entry - u_top.u_target.u_results.rd_addr_reg;
      wire [RESULT_W-1:0] word = u_top.u_target.u_results.u_ram.g_array.mem[result_entry];
      wire [COUNT_W-1:0] count = pops_reg + place;

      always @(*) begin
        if (running && {1'b0, place} < result_count)
          assert (word[2*TIME_W+ROW_W:2*TIME_W] == {tag_of(count), row_of(count)});
      end
    end
  endgenerate
`endif

`ifdef GSN_FORMAL_SOURCE
  // Source rows
  // Rows are counted per eye from the first beat of each frame, so a
  // count is its frames times H less the rows still to come. Frames done are
  // at most one behind the output and one frame end ripples through them at
  // a time. With at most two frames ahead of the output, no count gets 128
  // rows ahead of another and the differences below never wrap.
  wire [COUNT_W-1:0] left_out_lead = left_rows_reg - out_rows_reg;
  wire [COUNT_W-1:0] right_out_lead = right_rows_reg - out_rows_reg;
  wire [COUNT_W-1:0] fill_out_lead = fill_rows_reg - out_rows_reg;
  wire [COUNT_W-1:0] fill_position = {fill_out_lead[4:0], 3'b000} + {fill_out_lead[5:0], 2'b00} +
      fill_col_reg[COUNT_W-1:0] - out_col_reg[COUNT_W-1:0];
  wire left_at_start = (left_col_reg == {COL_W{1'b0}}) && (left_row_reg == {ROW_W{1'b0}});
  wire right_at_start = (right_col_reg == {COL_W{1'b0}}) && (right_row_reg == {ROW_W{1'b0}});
  wire [COUNT_W-1:0] left_frame_rows = {left_frames_reg[COUNT_W-ROW_BITS-1:0], {ROW_BITS{1'b0}}};
  wire [COUNT_W-1:0] right_frame_rows = {right_frames_reg[COUNT_W-ROW_BITS-1:0], {ROW_BITS{1'b0}}};
  wire [COUNT_W-1:0] out_frame_rows = {out_frames_reg[COUNT_W-ROW_BITS-1:0], {ROW_BITS{1'b0}}};
  wire [COUNT_W-1:0] frame_rows = IMG_HEIGHT;
  wire [COUNT_W-1:0] done_step1 = out_frames_reg - done_frames1_reg;
  wire [COUNT_W-1:0] done_step2 = done_frames1_reg - done_frames2_reg;
  wire [COUNT_W-1:0] done_step3 = done_frames2_reg - done_frames_reg;

  always @(*) begin
    if (running) begin
      if (m_axis_out_tvalid) assert (left_out_lead != {COUNT_W{1'b0}} && !left_out_lead[COUNT_W-1]);
      if (m_axis_out_tvalid) assert (right_out_lead != {COUNT_W{1'b0}} && !right_out_lead[COUNT_W-1]);
    end
  end

  // Invariants for the induction
  always @(*) begin
    if (running) begin
      assert (left_col_reg <= LAST_COL && left_row_reg <= LAST_ROW);
      assert (right_col_reg <= LAST_COL && right_row_reg <= LAST_ROW);
      assert (fill_col_reg <= LAST_COL);
      if (left_at_start) assert (left_rows_reg == left_frame_rows);
      else assert (left_rows_reg == left_frame_rows - frame_rows + left_row_reg[COUNT_W-1:0]);
      if (right_at_start) assert (right_rows_reg == right_frame_rows);
      else assert (right_rows_reg == right_frame_rows - frame_rows + right_row_reg[COUNT_W-1:0]);
      assert (out_rows_reg == out_frame_rows + out_row_reg[COUNT_W-1:0]);
      assert (done_step1 <= 1 && done_step2 <= 1 && done_step3 <= 1);
      if (out_frames_reg != done_frames1_reg)
        assert (done_frames1_reg == done_frames2_reg && done_frames2_reg == done_frames_reg &&
            out_col_reg == {COL_W{1'b0}} && out_row_reg == {ROW_W{1'b0}});
      if (done_frames1_reg != done_frames2_reg)
        assert (done_frames2_reg == done_frames_reg && out_col_reg <= 1 && out_row_reg == {ROW_W{1'b0}});
      if (done_frames2_reg != done_frames_reg) assert (out_col_reg <= 2 && out_row_reg == {ROW_W{1'b0}});
      assert (left_frames_ahead <= 2 && right_frames_ahead <= 2);
      assert (left_out_lead <= 3 * IMG_HEIGHT && right_out_lead <= 3 * IMG_HEIGHT);
      assert (fill_out_lead <= `GSN_OUT_BUFFER_ROWS + 1);
      assert (fill_position == accepted_words);
      if (fill_col_reg != {COL_W{1'b0}})
        assert (left_fill_lead != {COUNT_W{1'b0}} && right_fill_lead != {COUNT_W{1'b0}});
      assert (!left_fill_lead[COUNT_W-1] && !right_fill_lead[COUNT_W-1]);
    end
  end
`endif
`endif

  // Reachability
  always @(*) begin
    if (running) begin
      cover (out_beat && m_axis_out_tuser);
      cover (m_axis_out_tvalid && !out_tready && m_axis_out_tuser);
    end
  end

endmodule
