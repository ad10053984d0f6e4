// SVA twin of the framer stamp proof, bound to every gsn_top_framer

module gsn_formal_framer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cycle,
    input logic        push,
    input logic        pop,
    input logic        main_free,
    input logic        arrive,
    input logic        spare_valid,
    input logic        cut,
    input logic        hand_on,
    input logic        pad,
    input logic        src_valid,
    input logic        src_ready,
    input logic        row_done,
    input logic [31:0] out_stamp
);

  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Port cycles of the queued beats, and the stamp each head register
  // should hold, moved as the framer moves its registers
  logic [31:0] queued[$];
  logic [31:0] data_stamp;
  logic [31:0] spare_stamp;
  logic [31:0] main_stamp;
  logic [31:0] pad_stamp;
  logic [31:0] out_expected;
  logic data_known;
  logic spare_known;
  logic main_known;
  logic pad_known;
  logic out_known;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      queued.delete();
      data_known <= 1'b0;
      spare_known <= 1'b0;
      main_known <= 1'b0;
      pad_known <= 1'b0;
      out_known <= 1'b0;
    end else begin
      if (main_free) begin
        main_stamp <= spare_valid ? spare_stamp : data_stamp;
        main_known <= spare_valid ? spare_known : data_known;
      end
      if (main_free || arrive) begin
        spare_stamp <= data_stamp;
        spare_known <= data_known;
      end
      if (cut) begin
        pad_stamp <= main_stamp;
        pad_known <= main_known;
      end
      if (hand_on) begin
        out_expected <= pad ? pad_stamp : main_stamp;
        out_known <= pad ? pad_known : main_known;
      end

      if (pop) begin
        data_known <= queued.size() != 0;
        if (queued.size() != 0) begin
          data_stamp <= queued[0];
          void'(queued.pop_front());
        end
      end
      if (push) queued.push_back(cycle);
    end
  end

  // Every pixel handed on carries the port cycle of its beat, or of the beat
  // that cut its row short
  a_framer_stamp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      src_valid && out_known |-> out_stamp == out_expected)
  else $error("%m: pixel stamped %0d, its beat was taken at cycle %0d", out_stamp, out_expected);

  a_framer_pop_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> queued.size() != 0)
  else $error("%m: FIFO pop with no beat queued");

  int report_cycles = 0;
  int report_pixels = 0;
  int report_rows = 0;

  always_ff @(posedge clk) begin
    if (rst_n && reset_seen) begin
      report_cycles <= report_cycles + 1;
      if (src_valid && src_ready && out_known) report_pixels <= report_pixels + 1;
      if (row_done && out_known) report_rows <= report_rows + 1;
    end
  end

  final
    $display(
        "SVA twin gsn_formal_framer_checker %m: %0d cycles, %0d pixels, %0d rows checked",
        report_cycles,
        report_pixels,
        report_rows
    );
endmodule

bind gsn_top_framer gsn_formal_framer_checker u_formal_framer_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cycle      (cycle),
    .push       (u_fifo.do_push),
    .pop        (u_fifo.do_pop),
    .main_free  (main_free),
    .arrive     (arrive_reg),
    .spare_valid(spare_valid_reg),
    .cut        (line_short | frame_short),
    .hand_on    (out_free & emit),
    .pad        (pad_line_reg | pad_frame_reg),
    .src_valid  (m_src_valid),
    .src_ready  (m_src_ready),
    .row_done   (row_done),
    .out_stamp  (out_stamp_reg)
);
