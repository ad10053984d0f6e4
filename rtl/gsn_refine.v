`include "gsn_defs.vh"

// Cross-based refinement of the left-right check result. The horizontal vote
// runs on both row streams of a pair as they arrive, and the vertical pass
// votes rows y and y + 1 column by column while the pair of row y + 8 goes by.
// Every pixel's record waits in a ring of 16 rows and leaves in raster order
// as soon as its final vote is written, on a ready/valid stream that is not
// frozen with the pipeline. The tail rows of a frame are voted right after its
// last pair. When the ring would overflow we ask gsn_top to freeze the
// pipeline, and nothing else in the unit holds it.
module gsn_refine #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        pipe_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the refine enable, the search offset and the arm threshold are read
    input  wire [      `GSN_CFG_W-1:0] cfg_bank0,
    input  wire [      `GSN_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_strobe,
    input  wire                        s_slot_b,
    input  wire                        s_valid,
    input  wire [      `GSN_ROW_W-1:0] s_row,
    /* verilator lint_off UNUSEDSIGNAL */
    // A column fits in $clog2(IMG_WIDTH) bits
    input  wire [      `GSN_COL_W-1:0] s_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_tag,
    input  wire                        s_first,
    input  wire                        s_last,
    /* verilator lint_off UNUSEDSIGNAL */
    // The frame's last row is known from IMG_HEIGHT, and the confidence of a
    // clamped pixel is already 0
    input  wire                        s_last_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `GSN_LUMA8_W-1:0] s_luma8,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                        s_clamp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `GSN_DISP_W-1:0] s_disp,
    input  wire [     `GSN_CONF_W-1:0] s_conf,
    input  wire                        s_ok,
    input  wire [$clog2(NUM_DISP)-1:0] s_index,
    output wire                        hold,
    output wire                        run_overflow,
    output wire                        m_out_valid,
    input  wire                        m_out_ready,
    output wire [     `GSN_WORD_W-1:0] m_out_word,
    output wire [      `GSN_ROW_W-1:0] m_out_row,
    output wire [      `GSN_COL_W-1:0] m_out_col,
    output wire                        m_out_tag
);

  localparam RING_ROWS = 16;
  localparam IDX_W = $clog2(NUM_DISP);
  localparam COL_W = $clog2(IMG_WIDTH);
  localparam SLOT_W = $clog2(RING_ROWS);
  localparam DEPTH = RING_ROWS * IMG_WIDTH;
  localparam ADDR_W = $clog2(DEPTH);
  localparam REC_W = `GSN_WORD_W + IDX_W;
  localparam VALUE_W = IDX_W + 2;
  localparam VOTE_DEPTH = 8 * IMG_WIDTH;
  localparam VADDR_W = $clog2(VOTE_DEPTH);

  wire                    reserve = pipe_en & s_strobe & s_valid & s_first;
  wire [      SLOT_W-1:0] reserve_slot;

  wire                    write_valid;
  wire [      ADDR_W-1:0] write_addr;
  wire [       REC_W-1:0] write_record;

  wire                    slot_out;
  wire                    slot_stream;
  wire                    slot_present;
  wire [       COL_W-1:0] slot_col;
  wire [  `GSN_ROW_W-1:0] slot_row;
  wire                    slot_tag;
  wire [`GSN_LUMA8_W-1:0] slot_luma;
  wire                    slot_vote_valid;
  wire [       IDX_W-1:0] slot_vote;

  wire [             3:0] jobs_done;
  wire [             3:0] jobs_emitted;
  wire [       COL_W-1:0] cols_done;
  wire                    vote_write;
  wire [     VADDR_W-1:0] vote_write_addr;
  wire [   2*VALUE_W-1:0] vote_write_data;
  wire [     VADDR_W-1:0] vote_read_addr;
  wire [   2*VALUE_W-1:0] vote_read_data;

  wire                    record_write = pipe_en & write_valid;
  wire                    ram_write = record_write & write_addr[0];
  wire                    read_gate;
  /* verilator lint_off UNUSEDSIGNAL */
  // The read-out picks the half of a word by the column's parity itself
  wire [      ADDR_W-1:0] read_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    ram_en = ram_write | read_gate;
  wire [      ADDR_W-2:0] ram_addr = ram_write ? write_addr[ADDR_W-1:1] : read_addr[ADDR_W-1:1];
  wire [     2*REC_W-1:0] ram_rdata;

  gsn_refine_hvote #(
      .IMG_WIDTH(IMG_WIDTH),
      .NUM_DISP (NUM_DISP),
      .RING_ROWS(RING_ROWS)
  ) u_hvote (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (pipe_en),
      .arm_thr_bank0 (cfg_bank0[`GSN_CFG_ARM_THR]),
      .arm_thr_bank1 (cfg_bank1[`GSN_CFG_ARM_THR]),
      .s_strobe      (s_strobe),
      .s_slot_b      (s_slot_b),
      .s_valid       (s_valid),
      .s_row         (s_row),
      .s_col         (s_col[COL_W-1:0]),
      .s_tag         (s_tag),
      .s_first       (s_first),
      .s_last        (s_last),
      .s_luma8       (s_luma8),
      .s_disp        (s_disp),
      .s_conf        (s_conf),
      .s_ok          (s_ok),
      .s_index       (s_index),
      .reserve       (reserve),
      .reserve_slot  (reserve_slot),
      .wr_valid      (write_valid),
      .wr_addr       (write_addr),
      .wr_record     (write_record),
      .out_slot      (slot_out),
      .out_stream    (slot_stream),
      .out_present   (slot_present),
      .out_col       (slot_col),
      .out_row       (slot_row),
      .out_tag       (slot_tag),
      .out_luma      (slot_luma),
      .out_vote_valid(slot_vote_valid),
      .out_vote      (slot_vote)
  );

  // Slot stream into the vertical pass
  // The horizontal vote's result also drives the ring RAM's tiles, so the
  // vertical pass takes the slot stream from registers of its own, one
  // enabled cycle later.
  reg                    vertical_slot_reg;
  reg                    vertical_stream_reg;
  reg                    vertical_present_reg;
  reg [       COL_W-1:0] vertical_col_reg;
  reg [  `GSN_ROW_W-1:0] vertical_row_reg;
  reg                    vertical_tag_reg;
  reg [`GSN_LUMA8_W-1:0] vertical_luma_reg;
  reg                    vertical_vote_valid_reg;
  reg [       IDX_W-1:0] vertical_vote_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vertical_slot_reg    <= 1'b0;
      vertical_present_reg <= 1'b0;
    end else if (pipe_en) begin
      vertical_slot_reg    <= slot_out;
      vertical_present_reg <= slot_present;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      vertical_stream_reg     <= slot_stream;
      vertical_col_reg        <= slot_col;
      vertical_row_reg        <= slot_row;
      vertical_tag_reg        <= slot_tag;
      vertical_luma_reg       <= slot_luma;
      vertical_vote_valid_reg <= slot_vote_valid;
      vertical_vote_reg       <= slot_vote;
    end
  end

  gsn_refine_vote #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP)
  ) u_vote (
      .clk            (clk),
      .rst_n          (rst_n),
      .pipe_en        (pipe_en),
      .refine_en_bank0(cfg_bank0[`GSN_CFG_REFINE_EN]),
      .refine_en_bank1(cfg_bank1[`GSN_CFG_REFINE_EN]),
      .arm_thr_bank0  (cfg_bank0[`GSN_CFG_ARM_THR]),
      .arm_thr_bank1  (cfg_bank1[`GSN_CFG_ARM_THR]),
      .in_slot        (vertical_slot_reg),
      .in_stream      (vertical_stream_reg),
      .in_present     (vertical_present_reg),
      .in_col         (vertical_col_reg),
      .in_row         (vertical_row_reg),
      .in_tag         (vertical_tag_reg),
      .in_luma        (vertical_luma_reg),
      .in_vote_valid  (vertical_vote_valid_reg),
      .in_vote        (vertical_vote_reg),
      .jobs_emitted   (jobs_emitted),
      .run_overflow   (run_overflow),
      .vote_wr_en     (vote_write),
      .vote_wr_addr   (vote_write_addr),
      .vote_wr_data   (vote_write_data),
      .jobs_done      (jobs_done),
      .cols_done      (cols_done)
  );

  gsn_refine_ring #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP),
      .RING_ROWS (RING_ROWS)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .reserve        (reserve),
      .reserve_row    (s_row),
      .reserve_tag    (s_tag),
      .reserve_slot   (reserve_slot),
      .ram_write      (ram_write),
      .read_gate      (read_gate),
      .read_addr      (read_addr),
      .read_data      (ram_rdata),
      .jobs_done      (jobs_done),
      .cols_done      (cols_done),
      .jobs_emitted   (jobs_emitted),
      .vote_read_addr (vote_read_addr),
      .vote_read_data (vote_read_data),
      .refine_en_bank0(cfg_bank0[`GSN_CFG_REFINE_EN]),
      .refine_en_bank1(cfg_bank1[`GSN_CFG_REFINE_EN]),
      .offset_bank0   (cfg_bank0[`GSN_CFG_OFFSET]),
      .offset_bank1   (cfg_bank1[`GSN_CFG_OFFSET]),
      .hold           (hold),
      .m_out_valid    (m_out_valid),
      .m_out_ready    (m_out_ready),
      .m_out_word     (m_out_word),
      .m_out_row      (m_out_row),
      .m_out_col      (m_out_col),
      .m_out_tag      (m_out_tag)
  );

  // Record ring, written in slot order and read in raster order
  // A ring word holds an even column and the odd one after it. The even
  // record of each stream waits here for its partner, so the pipeline writes
  // the ring in a quarter of the enabled cycles, and the read-out, which needs
  // the port only for even columns, can hand on a word every cycle while pairs
  // run.
  reg [REC_W-1:0] even_record_reg[0:1];

  always @(posedge clk) begin
    if (record_write && !write_addr[0]) even_record_reg[slot_stream] <= write_record;
  end

  gsn_ram_sp #(
      .DEPTH(DEPTH / 2),
      .WIDTH(2 * REC_W)
  ) u_ring_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata({write_record, even_record_reg[slot_stream]}),
      .rdata(ram_rdata)
  );

  // Vertical votes of the last eight jobs, two rows to a word
  gsn_ram_1r1w #(
      .DEPTH(VOTE_DEPTH),
      .WIDTH(2 * VALUE_W)
  ) u_vote_ram (
      .clk    (clk),
      .wr_en  (vote_write),
      .wr_addr(vote_write_addr),
      .wr_data(vote_write_data),
      .rd_en  (read_gate),
      .rd_addr(vote_read_addr),
      .rd_data(vote_read_data)
  );

endmodule
