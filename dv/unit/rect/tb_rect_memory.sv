// Grid memory of the rectifier testbenches
module tb_rect_memory (
    input  logic         clk,
    input  logic         rst_n,
    input  int           cycle,
    input  int           lat_min,
    input  int           lat_max,
    input  int           req_ready_pct,
    input  int           beat_rate,
    input  logic         hold,
    input  int           events,
    input  logic         req_valid,
    output logic         req_ready,
    input  logic [ 31:0] req_addr,
    output logic         beat_valid,
    output logic [127:0] beat_data,
    output logic [  1:0] beat_index
);

  // Requests are answered in order, each after its own latency drawn from
  // lat_min..lat_max, four beats a burst. Beats wait while hold is high. A
  // served burst is logged to events when that file is open.
  logic [31:0] words[int];
  int addr_q[$];
  int due_q[$];
  int beat_next = 0;
  int reads = 0;
  int served = 0;
  int request_waits = 0;
  int errors = 0;
  bit request_held = 1'b0;
  logic [31:0] request_addr_held;

  task automatic load(string path);
    int handle;
    int addr;
    int word;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot read %s", path);
    while ($fscanf(handle, "%h %h", addr, word) == 2) words[addr] = word;
    $fclose(handle);
  endtask

  function automatic logic [31:0] word_at(int addr);
    return words.exists(addr) ? words[addr] : 32'h0;
  endfunction

  initial begin
    req_ready  = 1'b0;
    beat_valid = 1'b0;
    beat_data  = '0;
    beat_index = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_q.delete();
      due_q.delete();
      beat_next = 0;
      beat_valid <= 1'b0;
      req_ready  <= 1'b0;
      request_held = 1'b0;
    end else begin
      // Request side, with the request held until taken
      if (request_held && (!req_valid || req_addr != request_addr_held)) begin
        $error("grid request dropped or changed before it was taken");
        errors++;
      end
      request_held = req_valid && !req_ready;
      request_addr_held = req_addr;
      if (req_valid && req_ready) begin
        if (req_addr[5:0] != 6'd0) begin
          $error("grid request %08x not 64-byte aligned", req_addr);
          errors++;
        end
        addr_q.push_back(int'(req_addr));
        due_q.push_back(cycle + $urandom_range(lat_max, lat_min));
        reads <= reads + 1;
      end
      if (req_valid && !req_ready) request_waits <= request_waits + 1;
      req_ready <= ($urandom_range(99) < req_ready_pct);

      // Beats
      beat_valid <= 1'b0;
      if (addr_q.size() != 0 && due_q[0] <= cycle && !hold && $urandom_range(99) < beat_rate) begin
        int addr;
        addr = addr_q[0] + 16 * beat_next;
        beat_valid <= 1'b1;
        beat_index <= 2'(beat_next);
        beat_data  <= {word_at(addr + 12), word_at(addr + 8), word_at(addr + 4), word_at(addr)};
        if (beat_next == 3) begin
          if (events != 0) $fwrite(events, "grid %0d %0d\n", cycle, addr_q[0]);
          served++;
          beat_next = 0;
          void'(addr_q.pop_front());
          void'(due_q.pop_front());
        end else begin
          beat_next = beat_next + 1;
        end
      end
    end
  end

endmodule
