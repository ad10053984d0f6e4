`include "gsn_defs.vh"

// Control of the record ring and the raster hand-off. A row takes the next of
// the ring's rows when its first pixel arrives. Rows are read in ring order at
// up to one word per cycle. A ring word holds two columns, so only an even
// column needs the RAM port, in a cycle the pipeline does not write, and each
// column leaves as soon as the vertical pass has written its final vote,
// which is applied on the way out. A row that is already reserved follows the
// one before it without an idle cycle.
module gsn_refine_ring #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP,
    parameter RING_ROWS  = 16
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        reserve,
    input  wire [                      `GSN_ROW_W-1:0] reserve_row,
    input  wire                                        reserve_tag,
    output wire [               $clog2(RING_ROWS)-1:0] reserve_slot,
    input  wire                                        ram_write,
    output wire                                        read_gate,
    output wire [     $clog2(RING_ROWS*IMG_WIDTH)-1:0] read_addr,
    input  wire [2*`GSN_WORD_W+2*$clog2(NUM_DISP)-1:0] read_data,
    input  wire [                                 3:0] jobs_done,
    input  wire [               $clog2(IMG_WIDTH)-1:0] cols_done,
    output wire [                                 3:0] jobs_emitted,
    output wire [             $clog2(8*IMG_WIDTH)-1:0] vote_read_addr,
    input  wire [              2*$clog2(NUM_DISP)+3:0] vote_read_data,
    input  wire                                        refine_en_bank0,
    input  wire                                        refine_en_bank1,
    input  wire [                   `GSN_OFFSET_W-1:0] offset_bank0,
    input  wire [                   `GSN_OFFSET_W-1:0] offset_bank1,
    output wire                                        hold,
    output wire                                        m_out_valid,
    input  wire                                        m_out_ready,
    output wire [                     `GSN_WORD_W-1:0] m_out_word,
    output wire [                      `GSN_ROW_W-1:0] m_out_row,
    output wire [                      `GSN_COL_W-1:0] m_out_col,
    output wire                                        m_out_tag
);

  localparam IDX_W = $clog2(NUM_DISP);
  localparam COL_W = $clog2(IMG_WIDTH);
  localparam SLOT_W = $clog2(RING_ROWS);
  localparam ADDR_W = $clog2(RING_ROWS * IMG_WIDTH);
  localparam ROW_W = `GSN_ROW_W;
  localparam OFFSET_W = `GSN_OFFSET_W;
  localparam DISP_W = `GSN_DISP_W;
  localparam WORD_W = `GSN_WORD_W;
  localparam CONF_W = `GSN_CONF_W;
  localparam REC_W = WORD_W + IDX_W;
  localparam REC_VOTE = WORD_W;
  localparam VALUE_W = IDX_W + 2;
  localparam JOB_W = 4;
  localparam VOTE_SLOT_W = 3;
  localparam VADDR_W = $clog2(8 * IMG_WIDTH);

  // Row counters run modulo four rings, so differences stay unambiguous
  localparam COUNT_W = SLOT_W + 2;
  localparam [31:0] WIDTH_FULL = IMG_WIDTH;
  localparam [VADDR_W-1:0] SLOT_WORDS = WIDTH_FULL[VADDR_W-1:0];
  localparam [31:0] LAST_ROW_FULL = IMG_HEIGHT - 1;
  localparam [31:0] LAST_ADDR_FULL = RING_ROWS * IMG_WIDTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_FULL[ROW_W-1:0];
  localparam [COL_W:0] ROW_END = WIDTH_FULL[COL_W:0];
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_FULL[ADDR_W-1:0];
  localparam [COUNT_W-1:0] CAPACITY = RING_ROWS;

  localparam FIFO_DEPTH = 8;
  localparam PTR_W = 3;
  localparam CREDIT_W = PTR_W + 1;
  localparam [CREDIT_W-1:0] FULL_CREDIT = FIFO_DEPTH;

  localparam ST_FETCH = 1'b0;
  localparam ST_READ = 1'b1;

  integer i;

  // Row reservations
  reg [COUNT_W-1:0] reserved_reg;
  reg [COUNT_W-1:0] emitted_reg;
  reg [ROW_W-1:0] row_table[0:RING_ROWS-1];
  reg tag_table[0:RING_ROWS-1];

  assign reserve_slot = reserved_reg[SLOT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {COUNT_W{1'b0}};
    end else if (reserve) begin
      reserved_reg <= reserved_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (reserve) begin
      row_table[reserve_slot] <= reserve_row;
      tag_table[reserve_slot] <= reserve_tag;
    end
  end

  // Hold
  // A row is counted from its first pixel at the input, 74 enabled cycles
  // before its first write, so the two enabled cycles that follow a hold never
  // reach a ring row that is still being read.
  wire [COUNT_W-1:0] occupancy = reserved_reg - emitted_reg;

  assign hold = occupancy > CAPACITY;

  // Emission
  // A row belongs to the vote job of its pair of output rows, which ends with
  // an odd row or the frame's last row. A column is ready once the job has
  // written it.
  reg                 state_reg;
  reg  [  ADDR_W-1:0] read_addr_reg;
  reg  [ VADDR_W-1:0] vote_addr_reg;
  reg  [ VADDR_W-1:0] vote_next_addr_reg;
  reg  [     COL_W:0] next_col_reg;
  reg  [   ROW_W-1:0] row_reg;
  reg                 tag_reg;
  reg                 refine_reg;
  reg  [OFFSET_W-1:0] offset_reg;
  reg  [CREDIT_W-1:0] credit_reg;
  reg                 credit_ok_reg;
  reg                 vote_ready_reg;
  reg  [   JOB_W-1:0] job_reg;
  reg                 row_queued_reg;

  wire [  SLOT_W-1:0] emit_slot = emitted_reg[SLOT_W-1:0];
  wire [  SLOT_W-1:0] queued_slot = emit_slot + 1'b1;
  wire                pop = m_out_valid & m_out_ready;
  wire                job_end = row_reg[0] || (row_reg == LAST_ROW);
  wire                last_col = (next_col_reg == ROW_END);

  // Read gate
  // The gate comes from registers alone, because it enables every tile of the
  // ring and vote RAMs. The vote RAM may read in a cycle where the pipeline
  // writes the ring, since its address is then a finished column and the next
  // real read samples it again. An odd column takes its record from the word
  // that its even column read, which the RAM holds through writes, so it is
  // read in a write cycle too. No read in reset, where the state is still that
  // from before it.
  assign read_gate = rst_n && (state_reg == ST_READ) && credit_ok_reg && vote_ready_reg;
  wire ram_read = read_gate && (read_addr_reg[0] || !ram_write);
  assign read_addr = read_addr_reg;
  assign vote_read_addr = vote_addr_reg;
  assign jobs_emitted = job_reg;

  // Row after the one being read
  // A row reserved a cycle ago or more has its table entry written, so the
  // last read of a row can take it at once. One reserved later waits for the
  // fetch cycle.
  wire next_row = last_col & row_queued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_queued_reg <= 1'b0;
    end else begin
      row_queued_reg <= occupancy > {{(COUNT_W - 2) {1'b0}}, 2'd1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_FETCH;
      emitted_reg   <= {COUNT_W{1'b0}};
      read_addr_reg <= {ADDR_W{1'b0}};
      job_reg       <= {JOB_W{1'b0}};
    end else if (state_reg == ST_FETCH) begin
      if (occupancy != {COUNT_W{1'b0}}) begin
        state_reg <= ST_READ;
      end
    end else if (ram_read) begin
      read_addr_reg <= (read_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : read_addr_reg + 1'b1;
      if (last_col) begin
        emitted_reg <= emitted_reg + 1'b1;
        state_reg   <= row_queued_reg ? ST_READ : ST_FETCH;
        if (job_end) begin
          job_reg <= job_reg + 1'b1;
        end
      end
    end
  end

  // Vote progress
  // The column to read next cycle is judged against this cycle's progress of
  // the vertical pass. Progress only moves forward, so the judgement can be a
  // cycle late but never early. The compares run on the column of both
  // outcomes, and the read picks one. They use the column after the one
  // being read, since the vote address register, which the column would
  // otherwise share, drives every tile of the vote RAM. The last read of a
  // row judges column 0 of the row that follows, which belongs to the next
  // job where this row ends one.
  wire [JOB_W-1:0] next_job = job_reg + 1'b1;
  wire job_open = (job_reg != jobs_done);
  wire next_job_open = (next_job != jobs_done);
  wire stay_ready = job_open || (next_col_reg <= {1'b0, cols_done});
  wire step_ready = job_open || (next_col_reg < {1'b0, cols_done});
  wire fetch_ready = job_open || (cols_done != {COL_W{1'b0}});
  wire next_ready = (job_end ? next_job_open : job_open) || (cols_done != {COL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      vote_ready_reg <= 1'b0;
    end else if (state_reg == ST_FETCH) begin
      vote_ready_reg <= fetch_ready;
    end else if (ram_read) begin
      vote_ready_reg <= last_col ? next_row && next_ready : step_ready;
    end else begin
      vote_ready_reg <= stay_ready;
    end
  end

  // The oldest row's table entry is taken in the cycle after the last read of
  // the row before it, or with that read. A new row can reuse that entry one
  // cycle later at the earliest, because pipe_en follows hold through a
  // register.
  wire [SLOT_W-1:0] load_slot = (state_reg == ST_FETCH) ? emit_slot : queued_slot;
  wire load_tag = tag_table[load_slot];
  wire load_row = (state_reg == ST_FETCH) || (ram_read && next_row);

  always @(posedge clk) begin
    if (load_row) begin
      row_reg <= row_table[load_slot];
      tag_reg <= load_tag;
      refine_reg <= load_tag ? refine_en_bank1 : refine_en_bank0;
      offset_reg <= load_tag ? offset_bank1 : offset_bank0;
      next_col_reg <= {{COL_W{1'b0}}, 1'b1};
    end else if (ram_read) begin
      next_col_reg <= next_col_reg + 1'b1;
    end
  end

  // Vote address
  // The address register drives every tile of the vote RAM, so it is loaded
  // from a second counter one word ahead and never reads itself. A row that
  // follows at once takes the next job's slot where its row ends a job.
  wire [VADDR_W-1:0] slot_base = SLOT_WORDS *
      {{(VADDR_W - VOTE_SLOT_W) {1'b0}}, job_reg[VOTE_SLOT_W-1:0]};
  wire [VADDR_W-1:0] next_base = SLOT_WORDS *
      {{(VADDR_W - VOTE_SLOT_W) {1'b0}}, next_job[VOTE_SLOT_W-1:0]};
  wire [VADDR_W-1:0] row_base = job_end ? next_base : slot_base;

  always @(posedge clk) begin
    if (state_reg == ST_FETCH) begin
      vote_addr_reg <= slot_base;
      vote_next_addr_reg <= slot_base + 1'b1;
    end else if (ram_read && next_row) begin
      vote_addr_reg <= row_base;
      vote_next_addr_reg <= row_base + 1'b1;
    end else if (ram_read) begin
      vote_addr_reg <= vote_next_addr_reg;
      vote_next_addr_reg <= vote_next_addr_reg + 1'b1;
    end else begin
      vote_addr_reg <= vote_next_addr_reg - 1'b1;
    end
  end

  // Read pipeline: address, record, target, difference
  reg read_valid_reg;
  reg record_valid_reg;
  reg target_valid_reg;
  reg delta_valid_reg;

  reg [ROW_W-1:0] meta_row_reg[0:3];
  reg [COL_W-1:0] meta_col_reg[0:3];
  reg meta_tag_reg[0:3];
  reg meta_refine_reg[0:3];
  reg [OFFSET_W-1:0] meta_offset_reg[0:1];
  reg [REC_W-1:0] record_reg[1:3];
  reg [OFFSET_W-1:0] target_reg[2:3];
  reg [VALUE_W-1:0] vote_reg[1:3];
  reg [DISP_W+1:0] delta_reg;
  reg own_valid_reg;

  wire [COL_W-1:0] read_col = next_col_reg[COL_W-1:0] - 1'b1;

  // A vote word is {touched, valid, vote}, and a touched column takes the
  // record's horizontal vote
  wire [IDX_W-1:0] final_vote = vote_reg[1][IDX_W+1] ? record_reg[1][REC_VOTE+:IDX_W] :
      vote_reg[1][IDX_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg   <= 1'b0;
      record_valid_reg <= 1'b0;
      target_valid_reg <= 1'b0;
      delta_valid_reg  <= 1'b0;
    end else begin
      read_valid_reg   <= ram_read;
      record_valid_reg <= read_valid_reg;
      target_valid_reg <= record_valid_reg;
      delta_valid_reg  <= target_valid_reg;
    end
  end

  always @(posedge clk) begin
    meta_row_reg[0] <= row_reg;
    meta_col_reg[0] <= read_col;
    meta_tag_reg[0] <= tag_reg;
    meta_refine_reg[0] <= refine_reg;
    meta_offset_reg[0] <= offset_reg;
    for (i = 1; i < 4; i = i + 1) begin
      meta_row_reg[i] <= meta_row_reg[i-1];
      meta_col_reg[i] <= meta_col_reg[i-1];
      meta_tag_reg[i] <= meta_tag_reg[i-1];
      meta_refine_reg[i] <= meta_refine_reg[i-1];
    end
    meta_offset_reg[1] <= meta_offset_reg[0];

    record_reg[1] <= meta_col_reg[0][0] ? read_data[2*REC_W-1:REC_W] : read_data[REC_W-1:0];
    record_reg[2] <= record_reg[1];
    record_reg[3] <= record_reg[2];

    vote_reg[1] <= meta_row_reg[0][0] ? vote_read_data[2*VALUE_W-1:VALUE_W] :
        vote_read_data[VALUE_W-1:0];
    vote_reg[2] <= vote_reg[1];
    vote_reg[3] <= vote_reg[2];

    target_reg[2] <= meta_offset_reg[1] + {{(OFFSET_W - IDX_W) {1'b0}}, final_vote};
    target_reg[3] <= target_reg[2];

    delta_reg <= {2'b00, record_reg[2][DISP_W-1:0]} - {2'b00, target_reg[2], 4'b0000};
    own_valid_reg <= record_reg[2][DISP_W-1:0] != `GSN_DISP_INVALID;
  end

  // Own versus vote
  // The own disparity stays when it is valid and within 16 sixteenths of the
  // vote, otherwise the vote is taken with a zero fraction. An invalid pixel
  // keeps its horizontal vote-valid flag in the confidence field and leaves
  // with 0.
  wire [REC_W-1:0] done_record = record_reg[3];
  wire [CONF_W-1:0] own_conf = own_valid_reg ? done_record[DISP_W+:CONF_W] : {CONF_W{1'b0}};
  wire horizontal_valid = own_valid_reg | done_record[DISP_W];
  wire vote_valid = vote_reg[3][IDX_W+1] ? horizontal_valid : vote_reg[3][IDX_W];
  wire near_vote = ($signed(delta_reg) >= -18'sd16) && ($signed(delta_reg) <= 18'sd16);
  wire replace = meta_refine_reg[3] & vote_valid & ~(own_valid_reg & near_vote);
  wire [WORD_W-1:0] push_word = {
    done_record[WORD_W-1:DISP_W+CONF_W],
    own_conf,
    replace ? {target_reg[3], 4'b0000} : done_record[DISP_W-1:0]
  };

  // Output queue
  // Reads are issued against credits, so the queue takes every word that is
  // still in the read pipeline.
  reg [WORD_W-1:0] fifo_word[0:FIFO_DEPTH-1];
  reg [ROW_W-1:0] fifo_row[0:FIFO_DEPTH-1];
  reg [COL_W-1:0] fifo_col[0:FIFO_DEPTH-1];
  reg fifo_tag[0:FIFO_DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W:0] fill_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      fill_reg      <= {(PTR_W + 1) {1'b0}};
      credit_reg    <= FULL_CREDIT;
      credit_ok_reg <= 1'b1;
    end else begin
      if (delta_valid_reg) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      case ({
        delta_valid_reg, pop
      })
        2'b10:   fill_reg <= fill_reg + 1'b1;
        2'b01:   fill_reg <= fill_reg - 1'b1;
        default: fill_reg <= fill_reg;
      endcase
      case ({
        ram_read, pop
      })
        2'b10: begin
          credit_reg    <= credit_reg - 1'b1;
          credit_ok_reg <= (credit_reg != {{(CREDIT_W - 1) {1'b0}}, 1'b1});
        end
        2'b01: begin
          credit_reg    <= credit_reg + 1'b1;
          credit_ok_reg <= 1'b1;
        end
        default: begin
          credit_reg    <= credit_reg;
          credit_ok_reg <= credit_ok_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (delta_valid_reg) begin
      fifo_word[write_ptr_reg] <= push_word;
      fifo_row[write_ptr_reg]  <= meta_row_reg[3];
      fifo_col[write_ptr_reg]  <= meta_col_reg[3];
      fifo_tag[write_ptr_reg]  <= meta_tag_reg[3];
    end
  end

  reg [`GSN_COL_W-1:0] out_col;

  always @* begin
    out_col = {`GSN_COL_W{1'b0}};
    out_col[COL_W-1:0] = fifo_col[read_ptr_reg];
  end

  assign m_out_valid = fill_reg != {(PTR_W + 1) {1'b0}};
  assign m_out_word  = fifo_word[read_ptr_reg];
  assign m_out_row   = fifo_row[read_ptr_reg];
  assign m_out_col   = out_col;
  assign m_out_tag   = fifo_tag[read_ptr_reg];

endmodule
