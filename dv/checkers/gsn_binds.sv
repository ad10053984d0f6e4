// Checker binds, one per checked module

bind gsn_ram_sp gsn_ram_sp_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind gsn_ram_1r1w gsn_ram_1r1w_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

// Cover points
bind gsn_top gsn_cover_top #(
    .IMG_HEIGHT(IMG_HEIGHT)
) u_cover_top (
    .clk                (clk),
    .rst_n              (rst_n),
    .err_event          (err_event),
    .frame_cancel       (frame_cancel),
    .grid_underrun_left (grid_underrun_left),
    .grid_underrun_right(grid_underrun_right),
    .prev_underrun      (prev_underrun),
    .run_overflow       (run_overflow),
    .dma_drop           (dma_drop),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bresp        (m_axi_bresp),
    .out_valid          (out_valid),
    .out_ready          (out_ready),
    .out_row            (out_row),
    .pair_start         (pair_start),
    .pair_index         (pair_index)
);

bind gsn_regs gsn_cover_regs u_cover_regs (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr              (wr),
    .index           (index),
    .frames_in_flight(frames_in_flight),
    .ctrl_write      (ctrl_write),
    .go_write_value  (s_apb_pwdata[0]),
    .go              (go_reg)
);

bind gsn_cost gsn_cover_cost #(
    .LANES(NUM_DISP / 2)
) u_cover_cost (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_en       (pipe_en),
    .m_strobe      (m_strobe),
    .m_valid       (m_valid),
    .m_cost_invalid(m_cost_invalid)
);

bind gsn_select gsn_cover_select #(
    .INDEX_W($clog2(NUM_DISP))
) u_cover_select (
    .clk      (clk),
    .rst_n    (rst_n),
    .pipe_en  (pipe_en),
    .m_strobe (m_strobe),
    .m_valid  (m_valid),
    .m_best_ok(m_best_ok),
    .m_best   (m_best),
    .m_margin (m_margin)
);

bind gsn_rect_sampler gsn_cover_sampler u_cover_sampler (
    .clk        (clk),
    .rst_n      (rst_n),
    .pipe_en    (pipe_en),
    .a_valid_reg(a_valid_reg),
    .span_below (span_below)
);

// The pacer and the target engine change with the pacing rules, so their
// points sit in files of their own.
bind gsn_top_pacer gsn_cover_pacer #(
    .IMG_WIDTH(IMG_WIDTH)
) u_cover_pacer (
    .clk              (clk),
    .rst_n            (rst_n),
    .cycle            (cycle),
    .s_out_ready      (s_out_ready),
    .m_axis_out_tready(m_axis_out_tready),
    .tvalid_reg       (tvalid_reg),
    .handshake        (handshake),
    .sched_valid_reg  (sched_valid_reg),
    .row_ready        (row_ready),
    .due_row          (due_row),
    .col_first        (col_first),
    .col_last         (col_last),
    .lead_now         (lead_now),
    .late_resolve     (late_resolve),
    .late_end         (late_end),
    .late_sum         (late_sum),
    .late_cap_reg     (late_cap_reg),
    .row_lead_reg     (row_lead_reg),
    .room_due_row     (room_due_row)
);

bind gsn_top_target gsn_cover_target u_cover_target (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_cancel   (frame_cancel),
    .walk_state_reg (walk_state_reg),
    .stage_valid_reg(stage_valid_reg),
    .capped         (capped),
    .first5_reg     (first5_reg),
    .keep_floor     (keep_floor),
    .offset_sum     (offset_sum),
    .offset_reg     (offset_reg),
    .lower_reg      (lower_reg)
);

bind gsn_refine_vote gsn_cover_refine u_cover_refine (
    .clk         (clk),
    .rst_n       (rst_n),
    .tail_active (tail_active_reg),
    .tail_begin  (tail_begin),
    .slot_free   (slot_free),
    .jobs_waiting(jobs_waiting)
);
