// Cost unit with the previous-map client, against a memory of set latency
`include "gsn_defs.vh"

module tb_gsn_cost #(
    parameter int IMG_WIDTH  = 40,
    parameter int IMG_HEIGHT = 11,
    parameter int NUM_DISP   = 16,
    parameter int MAX_FRAMES = 12
);

  localparam int PIXELS = IMG_WIDTH * IMG_HEIGHT;
  localparam int PAIRS = (IMG_HEIGHT + 1) / 2;
  localparam int MAX_READS = `GSN_AXI_MAX_READS;
  localparam longint CYCLE_LIMIT = 4000000;

  // Frame kinds, as in cost_case.py
  localparam int Cancelled = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pipe_en;
  logic [`GSN_CFG_W-1:0] cfg_bank[2];

  logic s_strobe = 1'b0;
  logic s_slot_b = 1'b1;
  logic s_valid = 1'b0;
  logic [`GSN_ROW_W-1:0] s_row = '0;
  logic [`GSN_COL_W-1:0] s_col = '0;
  logic s_tag = 1'b0;
  logic s_first = 1'b0;
  logic s_last = 1'b0;
  logic s_last_row = 1'b0;
  logic [`GSN_LUMA8_W-1:0] s_luma8 = '0;
  logic s_clamp = 1'b0;
  logic [`GSN_SIG_W-1:0] s_left_sig = '0;
  logic [`GSN_SIG_W-1:0] s_right_sig = '0;
  logic s_right_valid = 1'b0;
  logic [`GSN_EDGE_W-1:0] s_edge = '0;

  logic frame_accept = 1'b0;
  logic accept_tag = 1'b0;
  logic frame_cancel = 1'b0;
  logic cancel_tag = 1'b0;
  logic prev_req_valid;
  logic prev_req_ready = 1'b0;
  logic [`GSN_AXI_ADDR_W-1:0] prev_req_addr;
  logic prev_beat_valid = 1'b0;
  logic [`GSN_AXI_DATA_W-1:0] prev_beat_data = '0;
  logic [`GSN_RD_BEAT_W-1:0] prev_beat_index = '0;

  always #1 clk = ~clk;

  gsn_cost_harness #(
      .IMG_WIDTH (IMG_WIDTH),
      .IMG_HEIGHT(IMG_HEIGHT),
      .NUM_DISP  (NUM_DISP),
      .MAX_FRAMES(MAX_FRAMES)
  ) bench (
      .clk            (clk),
      .rst_n          (rst_n),
      .pipe_en        (pipe_en),
      .cfg_bank0      (cfg_bank[0]),
      .cfg_bank1      (cfg_bank[1]),
      .s_strobe       (s_strobe),
      .s_slot_b       (s_slot_b),
      .s_valid        (s_valid),
      .s_row          (s_row),
      .s_col          (s_col),
      .s_tag          (s_tag),
      .s_first        (s_first),
      .s_last         (s_last),
      .s_last_row     (s_last_row),
      .s_luma8        (s_luma8),
      .s_clamp        (s_clamp),
      .s_left_sig     (s_left_sig),
      .s_right_sig    (s_right_sig),
      .s_right_valid  (s_right_valid),
      .s_edge         (s_edge),
      .frame_accept   (frame_accept),
      .accept_tag     (accept_tag),
      .frame_cancel   (frame_cancel),
      .cancel_tag     (cancel_tag),
      .prev_req_ready (prev_req_ready),
      .prev_beat_valid(prev_beat_valid),
      .prev_beat_data (prev_beat_data),
      .prev_beat_index(prev_beat_index),
      .prev_req_valid (prev_req_valid),
      .prev_req_addr  (prev_req_addr)
  );

  // Frame script
  // A pixel word holds the left signature in bits 137:76, the right one at
  // column x - offset in 75:14, its valid flag in 13, luma8 in 12:5, the edge
  // flags in 4:1 and the clamp flag in 0.
  typedef struct {
    int kind;
    longint base;
    longint size;
    int latency;
    int stall_row;
    int stall_rows;
    int stall_extra;
    int lead;
    int overlap;
    int cancel_after;
    int reset_pair;
    int drain;
    int freeze;
    int gap;
    logic [`GSN_CFG_W-1:0] cfg;
  } frame_t;

  frame_t frame_list[MAX_FRAMES];
  logic [137:0] pixel_mem[MAX_FRAMES*PIXELS];
  logic [31:0] memory[longint];
  int frames = 0;
  int ready_percent;
  int beat_gap_percent;

  initial begin
    string path;
    int file;
    int count;
    longint address;
    logic [31:0] word;
    frame_t frame;

    if (!$value$plusargs("script=%s", path)) $fatal(1, "no +script file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(file, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %h\n", frame.kind,
                      frame.base, frame.size, frame.latency, frame.stall_row, frame.stall_rows,
                      frame.stall_extra, frame.lead, frame.overlap, frame.cancel_after,
                      frame.reset_pair, frame.drain, frame.freeze, frame.gap, frame.cfg);
      if (count != 15) break;
      if (frames == MAX_FRAMES) $fatal(1, "more than %0d frames", MAX_FRAMES);
      frame_list[frames] = frame;
      frames++;
    end
    $fclose(file);
    if (frames == 0) $fatal(1, "no frame in %s", path);

    if (!$value$plusargs("pixels=%s", path)) $fatal(1, "no +pixels file");
    $readmemh(path, pixel_mem);

    if (!$value$plusargs("memory=%s", path)) $fatal(1, "no +memory file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(file, "%h %h\n", address, word) == 2) memory[address] = word;
    $fclose(file);

    if (!$value$plusargs("log=%s", path)) $fatal(1, "no +log file");
    bench.log_file = $fopen(path, "w");
    if (bench.log_file == 0) $fatal(1, "cannot open %s", path);
    bench.log_underruns = 1'b1;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 60;
    if (!$value$plusargs("beat_gaps=%d", beat_gap_percent)) beat_gap_percent = 20;
  end

  // Memory and read side of the DMA
  // Bursts return whole and in order, after the latency of the frame whose
  // map holds them, plus a stall for the rows that have one. Grid traffic is
  // modelled by windows in which no request is taken and by gaps between
  // beats.
  typedef struct {
    longint address;
    longint due;
  } burst_t;

  burst_t bursts[$];
  int beat = 0;
  int grid_window = 0;
  int request_count = 0;

  function automatic int latency_of(longint address);
    int frame_index;
    int row;
    for (frame_index = 0; frame_index < frames; frame_index++) begin
      if (address >= frame_list[frame_index].base
          && address < frame_list[frame_index].base + frame_list[frame_index].size) begin
        row = int'((address - frame_list[frame_index].base)
                   / (frame_list[frame_index].size / longint'(IMG_HEIGHT)));
        if (row >= frame_list[frame_index].stall_row
            && row < frame_list[frame_index].stall_row + frame_list[frame_index].stall_rows) begin
          return frame_list[frame_index].latency + frame_list[frame_index].stall_extra;
        end
        return frame_list[frame_index].latency;
      end
    end
    return 100;
  endfunction

  function automatic logic [31:0] memory_word(longint address);
    if (memory.exists(address)) return memory[address];
    return 32'hDEAD_BEEF;
  endfunction

  always @(posedge clk) begin
    burst_t burst;
    if (!rst_n) begin
      bursts.delete();
      beat            <= 0;
      grid_window     <= 0;
      prev_req_ready  <= 1'b0;
      prev_beat_valid <= 1'b0;
    end else begin
      if (prev_req_valid && prev_req_ready) begin
        burst.address = longint'(prev_req_addr);
        burst.due = bench.cycle + longint'(latency_of(burst.address));
        bursts.push_back(burst);
        request_count <= request_count + 1;
        $fdisplay(bench.log_file, "R %0d %08h", bench.cycle, prev_req_addr);
      end

      if (grid_window > 0) grid_window <= grid_window - 1;
      else if ($urandom_range(199, 0) == 0) grid_window <= $urandom_range(64, 1);
      prev_req_ready <= grid_window == 0 && bursts.size() < MAX_READS
          && $urandom_range(99, 0) < 32'(ready_percent);

      prev_beat_valid <= 1'b0;
      if (bursts.size() != 0 && bench.cycle >= bursts[0].due
          && $urandom_range(99, 0) >= 32'(beat_gap_percent)) begin
        prev_beat_valid <= 1'b1;
        prev_beat_index <= 2'(beat);
        for (int word_index = 0; word_index < 4; word_index++) begin
          prev_beat_data[32*word_index+:32] <=
              memory_word(bursts[0].address + longint'(16 * beat + 4 * word_index));
        end
        if (beat == 3) begin
          beat <= 0;
          void'(bursts.pop_front());
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

  // Frames
  // Tags alternate over accepted frames, and a cancelled frame's tag goes to
  // the next one, as in the top level. A frame's bank is loaded in the cycle
  // its acceptance is taken.
  logic   next_tag = 1'b0;
  logic   tag_of[MAX_FRAMES];
  bit     accepted[MAX_FRAMES];
  longint accept_cycle[MAX_FRAMES];
  int     resets = 0;
  bit     aborted[MAX_FRAMES];

  task automatic accept_frame(int index);
    @(posedge clk);
    tag_of[index] = next_tag;
    frame_accept <= 1'b1;
    accept_tag   <= next_tag;
    @(posedge clk);
    frame_accept <= 1'b0;
    cfg_bank[tag_of[index]] <= frame_list[index].cfg;
    accepted[index] = 1'b1;
    accept_cycle[index] = bench.cycle;
    if (frame_list[index].kind != Cancelled) next_tag = ~next_tag;
  endtask

  task automatic cancel_frame(int index);
    @(posedge clk);
    frame_cancel <= 1'b1;
    cancel_tag   <= tag_of[index];
    @(posedge clk);
    frame_cancel <= 1'b0;
  endtask

  // Acceptances from a frame on, with the cancels of the cancelled ones and
  // the acceptance of the frame after each of them
  task automatic accept_from(int index);
    while (index < frames) begin
      accept_frame(index);
      if (frame_list[index].kind != Cancelled) break;
      repeat (frame_list[index].cancel_after) @(posedge clk);
      cancel_frame(index);
      index++;
    end
  endtask

  task automatic drive_slot(int index, bit slot_b, int row, int col, bit valid);
    logic [137:0] word;
    word = '0;
    if (valid) word = pixel_mem[(index*IMG_HEIGHT+row)*IMG_WIDTH+col];
    s_strobe      <= 1'b1;
    s_slot_b      <= slot_b;
    s_valid       <= valid;
    s_row         <= 12'(row);
    s_col         <= 12'(col);
    s_tag         <= valid ? tag_of[index] : 1'b0;
    s_first       <= valid && col == 0;
    s_last        <= valid && col == IMG_WIDTH - 1;
    s_last_row    <= valid && row == IMG_HEIGHT - 1;
    s_left_sig    <= word[137:76];
    s_right_sig   <= word[75:14];
    s_right_valid <= word[13];
    s_luma8       <= word[12:5];
    s_edge        <= word[4:1];
    s_clamp       <= word[0];
    bench.enabled_edge();
    s_strobe <= 1'b0;
    bench.enabled_edge();
  endtask

  function automatic bit outputs_done(int upto);
    for (int index = 0; index < upto; index++) begin
      if (frame_list[index].kind != Cancelled && !aborted[index] && bench.cost_count[index] != PIXELS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic reset_engine();
    rst_n    <= 1'b0;
    s_strobe <= 1'b0;
    s_slot_b <= 1'b1;
    s_valid  <= 1'b0;
    repeat (5) @(posedge clk);
    cfg_bank[0] <= '0;
    cfg_bank[1] <= '0;
    next_tag = 1'b0;
    resets++;
    rst_n <= 1'b1;
    bench.enabled_edge();
  endtask

  // Slots go on, empty, while the driver waits, as they do between frames.
  task automatic idle_pair();
    drive_slot(0, 1'b0, 0, 0, 1'b0);
    drive_slot(0, 1'b1, 0, 0, 1'b0);
  endtask

  bit requested[MAX_FRAMES];

  task automatic request_accept(int index);
    for (int later = index; later < frames; later++) begin
      requested[later] = 1'b1;
      if (frame_list[later].kind != Cancelled) break;
    end
    fork
      accept_from(index);
    join_none
  endtask

  initial begin
    int row;
    int gap;
    cfg_bank[0] = '0;
    cfg_bank[1] = '0;
    foreach (accepted[i]) accepted[i] = 1'b0;
    foreach (requested[i]) requested[i] = 1'b0;
    foreach (aborted[i]) aborted[i] = 1'b0;
    wait (frames > 0);
    reset_engine();

    for (int index = 0; index < frames; index++) begin
      if (!requested[index]) request_accept(index);
      while (!accepted[index]) idle_pair();
      if (frame_list[index].kind == Cancelled) begin
        while (!accepted[index+1] && index + 1 < frames) idle_pair();
        continue;
      end
      bench.freeze_percent = frame_list[index].freeze;
      while (bench.cycle < accept_cycle[index] + longint'(frame_list[index].lead)) idle_pair();
      if (frame_list[index].drain != 0) begin
        while (bursts.size() != 0) idle_pair();
        repeat (frame_list[index].lead / 4) idle_pair();
      end
      bench.frame_of_tag[tag_of[index]] = index;

      for (int pair = 0; pair < PAIRS; pair++) begin
        if (pair == frame_list[index].reset_pair) begin
          while (!outputs_done(index)) idle_pair();
          aborted[index] = 1'b1;
          reset_engine();
          for (int later = index + 1; later < frames; later++) begin
            accepted[later]  = 1'b0;
            requested[later] = 1'b0;
          end
          break;
        end
        if (index + 1 < frames && !requested[index+1] && frame_list[index+1].overlap > 0
            && PAIRS - pair == frame_list[index+1].overlap) begin
          request_accept(index + 1);
        end
        for (int step = 0; step < IMG_WIDTH + `GSN_SKEW; step++) begin
          drive_slot(index, 1'b0, 2 * pair, step, step < IMG_WIDTH);
          row = 2 * pair + 1;
          drive_slot(index, 1'b1, row, step - `GSN_SKEW,
                     step >= `GSN_SKEW && row < IMG_HEIGHT);
        end
        gap = $urandom_range(frame_list[index].gap, 1);
        repeat (gap) idle_pair();
      end
    end

    while (!outputs_done(frames) && bench.cycle < CYCLE_LIMIT) idle_pair();
    repeat (12) idle_pair();
    if (!outputs_done(frames)) begin
      for (int index = 0; index < frames; index++) begin
        $display("frame %0d: %0d cost pixels", index, bench.cost_count[index]);
      end
      $fatal(1, "time-out after %0d cycles", bench.cycle);
    end
    $fdisplay(bench.log_file, "END %0d %0d", bench.cycle, bench.underrun_pulses);
    $fclose(bench.log_file);
    $display("tb_gsn_cost: %0d frames in %0d cycles, %0d requests, %0d underruns, %0d resets",
             frames, bench.cycle, request_count, bench.underrun_pulses, resets);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (bench.cycle > CYCLE_LIMIT) $fatal(1, "time-out after %0d cycles", bench.cycle);
  end

endmodule
