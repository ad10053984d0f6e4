// Checker for gsn_refine
module gsn_refine_checker #(
    parameter int IMG_WIDTH  = 1920,
    parameter int IMG_HEIGHT = 1200,
    parameter int RING_ROWS  = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   pipe_en,
    input logic                                   s_strobe,
    input logic                                   s_slot_b,
    input logic                                   s_valid,
    input logic [                           11:0] s_row,
    input logic [                           11:0] s_col,
    input logic                                   s_first,
    input logic                                   s_last,
    input logic [                           15:0] s_disp,
    input logic [                            7:0] s_conf,
    input logic                                   s_ok,
    input logic                                   hold,
    input logic                                   m_out_valid,
    input logic                                   m_out_ready,
    input logic [                           31:0] m_out_word,
    input logic [                           11:0] m_out_row,
    input logic [                           11:0] m_out_col,
    input logic                                   m_out_tag,
    input logic                                   record_write,
    input logic                                   record_stream,
    input logic [$clog2(RING_ROWS*IMG_WIDTH)-1:0] write_addr,
    input logic                                   record_read,
    input logic [$clog2(RING_ROWS*IMG_WIDTH)-1:0] read_addr
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  localparam int DEPTH = RING_ROWS * IMG_WIDTH;

  // Output handshake
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_out_valid && !m_out_ready |=> m_out_valid && $stable(
      m_out_word
  ) && $stable(
      m_out_row
  ) && $stable(
      m_out_col
  ) && $stable(
      m_out_tag
  ))
  else $error("gsn_refine %m: output word changed or withdrawn while not accepted");

  a_out_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_out_valid |-> int'(m_out_row) < IMG_HEIGHT && int'(m_out_col) < IMG_WIDTH)
  else
    $error("gsn_refine %m: output at row %0d column %0d outside the frame", m_out_row, m_out_col);

  // Ring records are written once and read once
  // A RAM word holds the records of an even column and the odd one after it,
  // and is written with the odd one, the even record having waited for it in
  // its stream's register. A record counts as written once its word is.
  bit unread[DEPTH];
  int next_complete_slot;
  int even_addr[2];
  bit even_held[2];
  int occupancy;
  int reserves;
  int frees;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < DEPTH; n++) begin
        unread[n] <= 1'b0;
      end
      next_complete_slot <= 0;
      even_held[0] <= 1'b0;
      even_held[1] <= 1'b0;
    end else if (reset_seen) begin
      if (record_write) begin
        if (!write_addr[0]) begin
          a_even_taken :
          assert (!even_held[record_stream])
          else $error("gsn_refine %m: even record %0d of stream %0d replaced before it was written",
                      even_addr[record_stream], record_stream);
          even_addr[record_stream] <= int'(write_addr);
          even_held[record_stream] <= 1'b1;
        end else begin
          a_pair_partner :
          assert (even_held[record_stream] && even_addr[record_stream] == int'(write_addr) - 1)
          else $error("gsn_refine %m: ring record %0d written without the record before it", write_addr);
          a_no_overwrite :
          assert (!unread[write_addr] && !unread[write_addr-1])
          else $error("gsn_refine %m: ring word of records %0d and %0d overwritten before it was read",
                      write_addr - 1, write_addr);
          unread[write_addr] <= 1'b1;
          unread[write_addr-1] <= 1'b1;
          even_held[record_stream] <= 1'b0;
          if (int'(write_addr) % IMG_WIDTH == IMG_WIDTH - 1) begin
            a_complete_order :
            assert (int'(write_addr) == next_complete_slot * IMG_WIDTH + IMG_WIDTH - 1)
            else $error("gsn_refine %m: row completed at record %0d out of ring order", write_addr);
            next_complete_slot <= (next_complete_slot + 1) % RING_ROWS;
          end
        end
      end
      if (record_read) begin
        a_read_written :
        assert (unread[read_addr])
        else $error("gsn_refine %m: ring record %0d read before it was written", read_addr);
        unread[read_addr] <= 1'b0;
      end
    end
  end

  // Ring occupancy
  // A row is counted from its first input pixel until its last read. The hold
  // must stop the input before a second row beyond the ring arrives.
  always_comb begin
    occupancy = reserves - frees;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserves <= 0;
      frees    <= 0;
    end else begin
      if (pipe_en && s_strobe && s_valid && s_first) begin
        reserves <= reserves + 1;
      end
      if (record_read && int'(read_addr) % IMG_WIDTH == IMG_WIDTH - 1) begin
        frees <= frees + 1;
      end
    end
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) occupancy <= RING_ROWS + 1)
  else $error("gsn_refine %m: %0d rows in a ring of %0d", occupancy, RING_ROWS);

  a_hold_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) occupancy > RING_ROWS |-> hold)
  else $error("gsn_refine %m: no hold with %0d rows in the ring", occupancy);

  // Raster order of the output
  logic [11:0] expect_row;
  logic [11:0] expect_col;
  logic        expect_tag;
  logic        started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_row <= '0;
      expect_col <= '0;
      started    <= 1'b0;
    end else if (reset_seen && m_out_valid && m_out_ready) begin
      a_out_order :
      assert (m_out_row == expect_row && m_out_col == expect_col)
      else
        $error(
            "gsn_refine %m: word of row %0d column %0d where row %0d column %0d was due",
            m_out_row,
            m_out_col,
            expect_row,
            expect_col
        );
      if (started && (expect_row != 0 || expect_col != 0)) begin
        a_out_frame_tag :
        assert (m_out_tag == expect_tag)
        else $error("gsn_refine %m: tag changed inside a frame");
      end
      started <= 1'b1;
      expect_tag <= m_out_tag;
      if (int'(m_out_col) == IMG_WIDTH - 1) begin
        expect_col <= '0;
        expect_row <= (int'(m_out_row) == IMG_HEIGHT - 1) ? '0 : m_out_row + 1'b1;
      end else begin
        expect_col <= m_out_col + 1'b1;
        expect_row <= m_out_row;
      end
    end
  end

  // Input words
  // The ring stores no valid flag. It takes a pixel as valid when its
  // disparity is not 0xFFFF.
  a_invalid_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && s_strobe && s_valid && !s_ok |-> s_disp == 16'hFFFF && s_conf == 8'd0)
  else $error("gsn_refine %m: invalid pixel with disparity %04x confidence %0d", s_disp, s_conf);

  a_valid_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pipe_en && s_strobe && s_valid && s_ok |-> s_disp != 16'hFFFF)
  else $error("gsn_refine %m: valid pixel with disparity 0xFFFF");

  // Slot cadence of the input
  // Slots alternate between the streams, and a bubble's slot flag is not
  // relied on. The vote reads a stream's window for four enabled cycles after
  // its slot, so strobes must be at least two enabled cycles apart.
  int          since_strobe;
  logic        last_stream;
  logic        synced;
  logic        stream_pixel [2];
  logic [11:0] stream_row   [2];
  logic [11:0] stream_col   [2];
  logic        stream;

  always_comb begin
    stream = s_valid ? s_slot_b : !last_stream;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_strobe <= 2;
      last_stream <= 1'b1;
      synced <= 1'b0;
      stream_pixel[0] <= 1'b0;
      stream_pixel[1] <= 1'b0;
    end else if (reset_seen && pipe_en) begin
      since_strobe <= (since_strobe < 2) ? since_strobe + 1 : 2;
      if (s_strobe) begin
        a_strobe_spacing :
        assert (since_strobe >= 2)
        else $error("gsn_refine %m: strobes in consecutive enabled cycles");
        since_strobe <= 1;
        last_stream  <= stream;

        // Pixels of a row come in consecutive slots of their stream
        if (s_valid) begin
          synced <= 1'b1;
          if (synced) begin
            a_alternate :
            assert (s_slot_b == !last_stream)
            else $error("gsn_refine %m: two slots of stream %0d in a row", s_slot_b);
          end
          a_first_col :
          assert (s_first == (s_col == 0))
          else $error("gsn_refine %m: first flag at column %0d", s_col);
          a_last_col :
          assert (s_last == (int'(s_col) == IMG_WIDTH - 1))
          else $error("gsn_refine %m: last flag at column %0d", s_col);
          if (!s_first) begin
            a_contiguous :
            assert (stream_pixel[stream] && s_row == stream_row[stream]
                && s_col == stream_col[stream] + 1'b1)
            else
              $error("gsn_refine %m: row %0d column %0d does not follow its stream", s_row, s_col);
          end
        end
        stream_pixel[stream] <= s_valid;
        stream_row[stream]   <= s_row;
        stream_col[stream]   <= s_col;
      end
    end
  end

endmodule

bind gsn_refine gsn_refine_checker #(
    .IMG_WIDTH (IMG_WIDTH),
    .IMG_HEIGHT(IMG_HEIGHT),
    .RING_ROWS (RING_ROWS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .pipe_en      (pipe_en),
    .s_strobe     (s_strobe),
    .s_slot_b     (s_slot_b),
    .s_valid      (s_valid),
    .s_row        (s_row),
    .s_col        (s_col),
    .s_first      (s_first),
    .s_last       (s_last),
    .s_disp       (s_disp),
    .s_conf       (s_conf),
    .s_ok         (s_ok),
    .hold         (hold),
    .m_out_valid  (m_out_valid),
    .m_out_ready  (m_out_ready),
    .m_out_word   (m_out_word),
    .m_out_row    (m_out_row),
    .m_out_col    (m_out_col),
    .m_out_tag    (m_out_tag),
    .record_write (record_write),
    .record_stream(slot_stream),
    .write_addr   (write_addr),
    .record_read  (u_ring.ram_read),
    .read_addr    (read_addr)
);

// Checker for the vertical pass of gsn_refine
module gsn_refine_vote_checker #(
    parameter int IMG_WIDTH = 1920,
    parameter int LINES     = 18
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pipe_en,
    input logic                         tick,
    input logic                         in_present,
    input logic [$clog2(IMG_WIDTH)-1:0] in_col,
    input logic [                 11:0] in_row,
    input logic                         event_valid,
    input logic [$clog2(IMG_WIDTH)-1:0] event_col,
    input logic [                 11:0] event_row,
    input logic                         event_job,
    input logic                         event_first,
    input logic                         event_tag,
    input logic                         frame_end,
    input logic                         job_tail,
    input logic [$clog2(IMG_WIDTH)-1:0] job_col,
    input logic [            LINES-1:0] enc_tick,
    input logic [            LINES-1:0] dec_tick,
    input logic [                  3:0] jobs_waiting
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Row B meets row A of its pair at the same column
  a_pair_column :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tick && in_present |-> event_valid && in_col == event_col && in_row == event_row + 1'b1)
  else
    $error(
        "gsn_refine %m: row %0d column %0d met row %0d column %0d",
        in_row,
        in_col,
        event_row,
        event_col
    );

  // A frame's tail jobs end before the next frame's first voting pair
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(event_job && job_tail))
  else $error("gsn_refine %m: a tail job and a pair job on one tick");

  // No line is written and decoded on one tick
  a_line_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pipe_en |-> (enc_tick & dec_tick) == '0)
  else $error("gsn_refine %m: lines %b written and decoded at once", enc_tick & dec_tick);

  // Every job starts with a vote slot free. Pair jobs have no guard of their
  // own, since the record ring fills first.
  a_job_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (job_tail || event_job) && job_col == '0 |-> jobs_waiting <= 4'd7)
  else $error("gsn_refine %m: job started with %0d jobs waiting", jobs_waiting);

  // The next frame's pair k writes the lines of tail jobs 1 to k, so its first
  // event must follow their last decoded column
  int  tail_jobs_done;
  bit  tail_open;
  bit  tail_tag;
  int  tail_last_job_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_open <= 1'b0;
      tail_jobs_done <= 0;
      tail_last_job_col <= 0;
    end else begin
      tail_last_job_col <= (job_tail && int'(job_col) == IMG_WIDTH - 1) ? 1 : 0;
      if (frame_end) begin
        tail_open <= 1'b1;
        tail_tag <= event_tag;
        tail_jobs_done <= 0;
      end else if (tail_last_job_col != 0) begin
        tail_jobs_done <= tail_jobs_done + 1;
        if (tail_jobs_done == 3) tail_open <= 1'b0;
      end
      if (reset_seen && tail_open && event_valid && event_first && event_tag != tail_tag) begin
        a_tail_lines :
        assert (int'(event_row) / 2 <= tail_jobs_done)
        else
          $error(
              "gsn_refine %m: row %0d of the next frame reached the lines with %0d tail jobs done",
              event_row,
              tail_jobs_done
          );
      end
    end
  end

  // Eight vote slots
  a_vote_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) jobs_waiting <= 4'd8)
  else $error("gsn_refine %m: %0d jobs hold vote slots", jobs_waiting);

endmodule

bind gsn_refine_vote gsn_refine_vote_checker #(
    .IMG_WIDTH(IMG_WIDTH),
    .LINES    (LINES)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pipe_en     (pipe_en),
    .tick        (tick),
    .in_present  (in_present),
    .in_col      (in_col),
    .in_row      (in_row),
    .event_valid (event_valid),
    .event_col   (event_col),
    .event_row   (event_row),
    .event_job   (event_job),
    .event_first (event_first),
    .event_tag   (event_tag),
    .frame_end   (frame_end),
    .job_tail    (job_tail),
    .job_col     (job_col),
    .enc_tick    (enc_tick),
    .dec_tick    (dec_tick),
    .jobs_waiting(jobs_waiting)
);

// Checker for the raster read-out of gsn_refine
module gsn_refine_ring_checker #(
    parameter int COL_W    = 11,
    parameter int CREDIT_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ram_read,
    input logic [CREDIT_W-1:0] credit_reg,
    input logic                credit_ok_reg,
    input logic [         3:0] job_reg,
    input logic [         3:0] jobs_done,
    input logic [   COL_W-1:0] read_col,
    input logic [   COL_W-1:0] cols_done
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Registered credit flag
  a_credit_ok :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) credit_ok_reg == (credit_reg != '0))
  else $error("gsn_refine %m: credit flag %b with %0d credits", credit_ok_reg, credit_reg);

  // A column is read only after the vertical pass has written its vote. The
  // vote RAM takes the write a cycle after the progress counts it, so the read
  // is judged against the progress of the cycle before.
  a_vote_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ram_read |-> job_reg != $past(jobs_done) || read_col < $past(cols_done))
  else
    $error(
        "gsn_refine %m: column %0d of job %0d read with %0d columns of job %0d done a cycle before",
        read_col,
        job_reg,
        $past(cols_done),
        $past(jobs_done)
    );

endmodule

bind gsn_refine_ring gsn_refine_ring_checker #(
    .COL_W   (COL_W),
    .CREDIT_W(CREDIT_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ram_read     (ram_read),
    .credit_reg   (credit_reg),
    .credit_ok_reg(credit_ok_reg),
    .job_reg      (job_reg),
    .jobs_done    (jobs_done),
    .read_col     (read_col),
    .cols_done    (cols_done)
);
