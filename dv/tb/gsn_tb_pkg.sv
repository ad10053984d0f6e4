// Testbench classes for gsn_top: case files, bus models, scoreboard and lag

package gsn_tb_pkg;

  localparam longint SOF_WINDOW = 1024;
  localparam longint PACE_BASE = 1344;
  localparam longint LAG_STEP = 64;

  // 7W + 4D + 1344, capped a lag step inside four line periods of 2W + 128
  function automatic longint pace_const(int width, int num_disp);
    longint need = 7 * width + 4 * num_disp + PACE_BASE;
    longint cap = 8 * width + 4 * 128 - LAG_STEP;
    return (need < cap) ? need : cap;
  endfunction

  localparam int MISMATCH_REPORTS = 20;

  typedef struct packed {
    bit        gap;
    bit [31:0] count;
    bit [15:0] data;
    bit        user;
    bit        last;
  } gsn_beat_t;

  typedef struct packed {
    bit [31:0] word;
    bit        user;
    bit        last;
  } gsn_word_t;

  typedef struct packed {
    bit [31:0] word;
    bit        user;
    bit        last;
    longint    cycle;
  } gsn_seen_t;

  typedef struct packed {int luma;} rect_sample_t;

  typedef enum bit [3:0] {
    OP_WRITE,
    OP_READ,
    OP_WAIT,
    OP_WAITFRAME,
    OP_WAITIRQ,
    OP_RESET,
    OP_READ_LAG,
    OP_READ_DROPS,
    OP_READ_DROP_FLAG,
    OP_READ_AT_LEAST
  } gsn_op_kind_e;

  typedef struct packed {
    gsn_op_kind_e kind;
    bit [11:0]    addr;
    bit [31:0]    data;
    bit [31:0]    mask;
    bit [3:0]     strb;
    bit           expect_error;
    bit [31:0]    count;
    bit           status;
    int           line;
  } gsn_op_t;

  // Messages and the error count
  class gsn_log;
    static longint cycle = -1;
    static int errors = 0;
    static int shown = 0;

    static function void error(string text);
      errors++;
      if (shown < 200) $display("[%0d] ERROR %s", cycle, text);
      else if (shown == 200) $display("[%0d] ERROR ... further errors are counted only", cycle);
      shown++;
    endfunction

    static function void note(string text);
      $display("[%0d] %s", cycle, text);
    endfunction
  endclass

  // Random draws
  // A local xorshift gives the same stimulus in both simulators for one seed.
  class gsn_rng;
    bit [31:0] state;

    function new(int unsigned seed);
      state = seed * 32'h9E37_79B9 + 32'h6A09_E667;
      if (state == 0) state = 32'h1;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function bit percent(int pct);
      return (next() % 100) < pct;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction
  endclass

  // Register map as the specification gives it, for PSLVERR
  function automatic bit reg_mapped(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    case (word)
      12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018,
      12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h038, 12'h03C,
      12'h040, 12'h044, 12'h048, 12'h04C, 12'h050,
      12'h060, 12'h064, 12'h068, 12'h070, 12'h074, 12'h078, 12'h07C,
      12'h080, 12'h084, 12'h088:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit reg_read_only(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    return word == 12'h000 || word == 12'h004 || word == 12'h008 || word == 12'h070;
  endfunction

  function automatic string word_fields(bit [31:0] word);
    return $sformatf("%08h (disp %04h conf %0d luma %0d)", word, word[15:0], word[23:16], word[31:24]);
  endfunction

  // One case directory
  class gsn_case;
    string dir;
    string name;
    int cfg[string];
    gsn_beat_t left_items[$];
    gsn_beat_t right_items[$];
    gsn_op_t ops[$];
    gsn_op_t status_ops[$];
    gsn_word_t expected[$];
    bit [31:0] expected_map[bit [31:0]];
    bit [31:0] partial_map[bit [31:0]];
    bit has_map;
    bit [31:0] memory_init[bit [31:0]];
    int reach[$];
    rect_sample_t rect_expected[$];

    function new(string dir, string name);
      this.dir = dir;
      this.name = name;
    endfunction

    function int get(string key);
      if (!cfg.exists(key)) begin
        gsn_log::error($sformatf("case.cfg: no value for %s", key));
        return 0;
      end
      return cfg[key];
    endfunction

    function string path(string file);
      return {dir, "/", file};
    endfunction

    function void set_defaults(int width, int height, int num_disp);
      cfg["width"] = width;
      cfg["height"] = height;
      cfg["num_disp"] = num_disp;
      cfg["frames"] = 0;
      cfg["pixel_gap"] = 2;
      cfg["line_blank"] = 128;
      cfg["frame_blank"] = 0;
      cfg["right_skew"] = 0;
      cfg["out_ready_pct"] = 100;
      cfg["out_ready_seed"] = 1;
      cfg["axi_rd_latency"] = 8;
      cfg["axi_wr_ready_pct"] = 100;
      cfg["axi_seed"] = 1;
      cfg["timeout_cycles"] = 0;
      cfg["check_lag"] = 0;
      cfg["check_lag_limit"] = 1;
      cfg["check_lag_step"] = 1;
      cfg["check_lag_rule"] = 1;
      cfg["check_tready"] = 0;
      cfg["map_base"] = 0;
      cfg["map_pitch"] = ((4 * width + 63) / 64) * 64;
      cfg["axi_ar_ready_pct"] = 75;
      cfg["axi_r_gap_pct"] = 10;
      cfg["axi_bresp_error"] = -1;
      cfg["axi_rresp_error"] = -1;
      cfg["axi_rd_hold_ids"] = 0;
      cfg["out_hold_start"] = 0;
      cfg["out_hold_cycles"] = 0;
      cfg["axi_rd_hold_until"] = 0;
      cfg["axi_rd_hold_from"] = 0;
      cfg["axi_r_interleave"] = 0;
      cfg["axi_read_log"] = 0;
      cfg["map_drops_expected"] = 0;
      cfg["reset_cuts_frame"] = 0;
      cfg["lag_register_slack"] = int'(LAG_STEP);
      cfg["min_read_bursts"] = 0;
      cfg["expect_input_stall"] = 0;
      cfg["check_hold"] = 0;
      cfg["check_pace"] = 0;
      cfg["check_events"] = 0;
    endfunction

    function void load(int width, int height, int num_disp);
      set_defaults(width, height, num_disp);
      read_cfg();
      read_beats("left.txt", left_items);
      read_beats("right.txt", right_items);
      read_ops("apb.txt", ops, 1'b0);
      read_ops("expected_status.txt", status_ops, 1'b1);
      read_expected();
      has_map = read_words("expected_map.txt", expected_map, 1'b1);
      void'(read_words("expected_map_partial.txt", partial_map, 1'b1));
      void'(read_words("memory.txt", memory_init, 1'b1));
      read_reach(width, height);
      read_rect(width, height);
    endfunction

    // Reach of every output row, frames in output order; the identity where absent
    function void read_reach(int width, int height);
      string line, fields[$];
      int number = 0, frame, row, value;
      int fd = open("expected_reach.txt", 1'b0);
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        number++;
        split(line, fields);
        if (fields.size() == 0) continue;
        if (fields.size() != 3 || !parse_int(fields[0], frame) || !parse_int(fields[1], row) ||
            !parse_int(fields[2], value) || row != reach.size() % height || frame != reach.size() / height) begin
          bad_line("expected_reach.txt", number, "expected 'frame row reach' in order", line);
          continue;
        end
        reach.push_back(value);
      end
      $fclose(fd);
    endfunction

    // Floating-point rectified left luma, 1/1024 LSB of the 12-bit scale, frames in output order
    function void read_rect(int width, int height);
      string line, fields[$];
      int number = 0, frame, row, col, value;
      int fd = open("rect_float.txt", 1'b0);
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        rect_sample_t item;
        number++;
        split(line, fields);
        if (fields.size() == 0) continue;
        if (fields.size() != 4 || !parse_int(fields[0], frame) || !parse_int(fields[1], row) ||
            !parse_int(fields[2], col) || !parse_int(fields[3], value) ||
            frame * width * height + row * width + col != rect_expected.size()) begin
          bad_line("rect_float.txt", number, "expected 'frame row col luma' in raster order", line);
          continue;
        end
        item.luma = value;
        rect_expected.push_back(item);
      end
      $fclose(fd);
    endfunction

    function int open(string file, bit required);
      int fd = $fopen(path(file), "r");
      if (fd == 0 && required) gsn_log::error($sformatf("cannot open %s", path(file)));
      return fd;
    endfunction

    // Fields of a line; a '#' starts a comment
    function void split(string line, ref string fields[$]);
      int start = -1;
      fields.delete();
      for (int k = 0; k <= line.len(); k++) begin
        bit space = k == line.len() || line[k] == " " || line[k] == "#" || line[k] < 8'd32;
        if (space && start >= 0) begin
          fields.push_back(line.substr(start, k - 1));
          start = -1;
        end else if (!space && start < 0) start = k;
        if (k < line.len() && line[k] == "#") break;
      end
    endfunction

    function bit parse_hex(string text, output bit [31:0] value);
      value = 0;
      if (text.len() == 0 || text.len() > 8) return 1'b0;
      for (int k = 0; k < text.len(); k++) begin
        int c = int'(text[k]);
        bit [3:0] digit;
        if (c >= int'("0") && c <= int'("9")) digit = 4'(c - int'("0"));
        else if (c >= int'("a") && c <= int'("f")) digit = 4'(c - int'("a") + 10);
        else if (c >= int'("A") && c <= int'("F")) digit = 4'(c - int'("A") + 10);
        else return 1'b0;
        value = {value[27:0], digit};
      end
      return 1'b1;
    endfunction

    function bit parse_int(string text, output int value);
      int start = 0;
      value = 0;
      if (text.len() > 0 && text[0] == "-") start = 1;
      if (text.len() == start || text.len() > 11) return 1'b0;
      for (int k = start; k < text.len(); k++) begin
        if (text[k] < "0" || text[k] > "9") return 1'b0;
        value = value * 10 + int'(text[k]) - int'("0");
      end
      if (start == 1) value = -value;
      return 1'b1;
    endfunction

    function void bad_line(string file, int number, string what, string line);
      gsn_log::error($sformatf("%s:%0d: %s: %s", file, number, what, line));
    endfunction

    function void read_cfg();
      string line, fields[$];
      int value, number = 0;
      int fd = open("case.cfg", 1'b1);
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        number++;
        split(line, fields);
        if (fields.size() == 0) continue;
        if (fields.size() != 2 || !parse_int(fields[1], value)) begin
          bad_line("case.cfg", number, "expected 'key value'", line);
          continue;
        end
        if (!cfg.exists(fields[0])) gsn_log::note($sformatf("WARNING case.cfg:%0d: unknown key %s", number, fields[0]));
        cfg[fields[0]] = value;
      end
      $fclose(fd);
    endfunction

    function void read_beats(string file, ref gsn_beat_t items[$]);
      string line, fields[$];
      int number = 0, count;
      bit [31:0] data, user, last;
      int fd = open(file, 1'b1);
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        gsn_beat_t item = '0;
        number++;
        split(line, fields);
        if (fields.size() == 0) continue;
        if (fields[0] == "GAP") begin
          if (fields.size() != 2 || !parse_int(fields[1], count) || count < 0) begin
            bad_line(file, number, "expected 'GAP n'", line);
            continue;
          end
          item.gap = 1'b1;
          item.count = count;
        end else begin
          if (fields.size() != 3 || !parse_hex(fields[0], data) || !parse_hex(fields[1], user) ||
              !parse_hex(fields[2], last) || data > 32'hFFFF || user > 1 || last > 1) begin
            bad_line(file, number, "expected 'tdata tuser tlast'", line);
            continue;
          end
          item.data = data[15:0];
          item.user = user[0];
          item.last = last[0];
        end
        items.push_back(item);
      end
      $fclose(fd);
    endfunction

    function void read_ops(string file, ref gsn_op_t list[$], input bit optional);
      string line, fields[$];
      int number = 0, count;
      bit [31:0] addr, data, extra;
      int fd = open(file, !optional);
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        gsn_op_t op = '0;
        bit good = 1'b1;
        number++;
        split(line, fields);
        if (fields.size() == 0) continue;
        op.line = number;
        op.status = optional;
        op.mask = 32'hFFFF_FFFF;
        op.strb = 4'hF;
        case (fields[0])
          "W": begin
            op.kind = OP_WRITE;
            good = fields.size() >= 3 && fields.size() <= 5 && parse_hex(fields[1], addr) &&
                   parse_hex(fields[2], data);
            op.addr = addr[11:0];
            op.data = data;
            for (int k = 3; good && k < fields.size(); k++)
              if (fields[k] == "ERR") op.expect_error = 1'b1;
              else if (k == 3 && parse_hex(fields[k], extra) && extra <= 32'hF) op.strb = extra[3:0];
              else good = 1'b0;
          end
          "R": begin
            op.kind = OP_READ;
            good = fields.size() >= 3 && fields.size() <= 4 && parse_hex(fields[1], addr);
            op.addr = addr[11:0];
            if (good && fields[2] == "ERR") begin
              op.expect_error = 1'b1;
              good = fields.size() == 3;
            end else if (good) begin
              good = parse_hex(fields[2], data);
              op.data = data;
              if (good && fields.size() == 4) begin
                good = parse_hex(fields[3], extra);
                op.mask = extra;
              end
            end
          end
          "RMIN": begin
            op.kind = OP_READ_AT_LEAST;
            good = fields.size() == 3 && parse_hex(fields[1], addr) && parse_int(fields[2], count) && count >= 0;
            op.addr = addr[11:0];
            op.data = count;
          end
          "WAIT", "WAITFRAME", "RESET": begin
            op.kind = fields[0] == "WAIT" ? OP_WAIT : fields[0] == "RESET" ? OP_RESET : OP_WAITFRAME;
            good = fields.size() == 2 && parse_int(fields[1], count) && count >= 0;
            op.count = count;
          end
          "WAITIRQ": begin
            op.kind = OP_WAITIRQ;
            good = fields.size() == 2 && (fields[1] == "done" || fields[1] == "error");
            op.count = (good && fields[1] == "error") ? 1 : 0;
          end
          default: good = 1'b0;
        endcase
        if (!good || addr > 32'hFFF) bad_line(file, number, "not an APB operation", line);
        else list.push_back(op);
      end
      $fclose(fd);
    endfunction

    function void read_expected();
      string line, fields[$];
      int number = 0;
      bit [31:0] word, user, last;
      int fd = open("expected_out.txt", 1'b1);
      if (fd == 0) return;
      while ($fgets(line, fd) > 0) begin
        gsn_word_t item;
        number++;
        split(line, fields);
        if (fields.size() == 0) continue;
        if (fields.size() != 3 || !parse_hex(fields[0], word) || !parse_hex(fields[1], user) ||
            !parse_hex(fields[2], last) || user > 1 || last > 1) begin
          bad_line("expected_out.txt", number, "expected 'word tuser tlast'", line);
          continue;
        end
        item.word = word;
        item.user = user[0];
        item.last = last[0];
        expected.push_back(item);
      end
      $fclose(fd);
    endfunction

    function bit read_words(string file, ref bit [31:0] words[bit [31:0]], input bit optional);
      string line, fields[$];
      int number = 0;
      bit [31:0] addr, word;
      int fd = open(file, !optional);
      if (fd == 0) return 1'b0;
      while ($fgets(line, fd) > 0) begin
        number++;
        split(line, fields);
        if (fields.size() == 0) continue;
        if (fields.size() != 2 || !parse_hex(fields[0], addr) || !parse_hex(fields[1], word) || addr[1:0] != 0) begin
          bad_line(file, number, "expected 'addr word'", line);
          continue;
        end
        words[addr] = word;
      end
      $fclose(fd);
      return 1'b1;
    endfunction
  endclass

  // One accepted frame as the lag measurement sees it
  class gsn_frame_rec;
    longint rows_left[$];
    longint rows_right[$];
    longint row_out[$];
    longint row_first[$];
    int words_out;
    int design_rows;
    int design_tag = -1;

    function bit has_event(int row);
      return row < rows_left.size() && row < rows_right.size();
    endfunction

    function longint row_event(int row);
      return rows_left[row] > rows_right[row] ? rows_left[row] : rows_right[row];
    endfunction
  endclass

  // Frame acceptance, row events E(s) and row lag
  class gsn_tracker;
    int width;
    int height;
    int num_disp;
    bit go;
    int in_flight;
    gsn_frame_rec frames[$];
    gsn_frame_rec eye_frame[2];
    int eye_pixels[2];
    bit eye_drop_line[2];
    bit pending;
    int pending_eye;
    longint pending_cycle;
    gsn_frame_rec pending_frame;
    longint max_lag;
    int reach[$];

    function new(int width, int height, int num_disp);
      this.width = width;
      this.height = height;
      this.num_disp = num_disp;
    endfunction

    function void reset();
      go = 1'b0;
      in_flight = 0;
      pending = 1'b0;
      max_lag = 0;
      for (int eye = 0; eye < 2; eye++) begin
        eye_frame[eye] = null;
        eye_pixels[eye] = 0;
        eye_drop_line[eye] = 1'b0;
      end
      // A frame cut before its first word left has no expected words either.
      while (frames.size() > 0 && frames[frames.size()-1].words_out == 0) void'(frames.pop_back());
    endfunction

    // Clamped reach of row y of output frame k
    function int reach_row(int k, int row);
      int value = row;
      if (k * height + row < reach.size()) value = reach[k*height+row];
      if (value < 0) return 0;
      if (value > height - 1) return height - 1;
      return value;
    endfunction

    function void ctrl_write(bit [31:0] data);
      go = data[0];
    endfunction

    function void expire();
      gsn_frame_rec frame = pending_frame;
      pending = 1'b0;
      if (frame == null) return;
      foreach (frames[k])
        if (frames[k] == frame) begin
          frames.delete(k);
          break;
        end
      in_flight--;
      for (int eye = 0; eye < 2; eye++) if (eye_frame[eye] == frame) eye_frame[eye] = null;
    endfunction

    function void tick(longint now);
      if (pending && now - pending_cycle > SOF_WINDOW) expire();
    endfunction

    function void beat(int eye, longint now, gsn_beat_t item);
      gsn_frame_rec frame;
      if (item.user) begin
        if (pending && pending_eye != eye) begin
          frame = pending_frame;
          pending = 1'b0;
        end else begin
          if (pending) expire();
          frame = null;
          if (go && in_flight < 2) begin
            frame = new();
            in_flight++;
            frames.push_back(frame);
          end
          pending = 1'b1;
          pending_eye = eye;
          pending_cycle = now;
          pending_frame = frame;
        end
        eye_frame[eye] = frame;
        eye_pixels[eye] = 0;
        eye_drop_line[eye] = 1'b0;
      end
      frame = eye_frame[eye];
      if (frame == null) return;
      if ((eye != 0 ? frame.rows_right.size() : frame.rows_left.size()) >= height) return;
      if (eye_drop_line[eye]) begin
        if (item.last) eye_drop_line[eye] = 1'b0;
        return;
      end
      eye_pixels[eye]++;
      if (eye_pixels[eye] == width || item.last) begin
        if (eye != 0) frame.rows_right.push_back(now);
        else frame.rows_left.push_back(now);
        eye_drop_line[eye] = !item.last;
        eye_pixels[eye] = 0;
      end
    endfunction

    function void out_word(int frame_index, int row, int col, longint now);
      gsn_frame_rec frame;
      int anchor = reach_row(frame_index, row);
      if (frame_index >= frames.size()) return;
      frame = frames[frame_index];
      frame.words_out++;
      if (col == 0) begin
        while (frame.row_first.size() < row) frame.row_first.push_back(-1);
        frame.row_first.push_back(now);
      end
      if (col != width - 1) return;
      while (frame.row_out.size() < row) frame.row_out.push_back(-1);
      frame.row_out.push_back(now);
      if (frame.has_event(anchor) && now - frame.row_event(anchor) > max_lag) max_lag = now - frame.row_event(anchor);
      if (row == height - 1 && in_flight > 0) in_flight--;
    endfunction

    // Lag of every output row, written to lag.txt and checked against the limits
    function void report(string file, bit check, bit check_limit, bit check_step);
      int fd = $fopen(file, "w");
      longint worst = 0, worst_step = 0;
      int worst_frame = -1, worst_row = -1;
      if (fd == 0) gsn_log::error($sformatf("cannot write %s", file));
      foreach (frames[k]) begin
        gsn_frame_rec frame = frames[k];
        longint period = 0, limit = 0, nominal = 0;
        bit constant = 1'b0, complete;
        longint previous = -1;
        complete = frame.rows_left.size() == height && frame.rows_right.size() == height;
        if (complete) begin
          // The limit takes the shortest line period, so one long line never loosens it.
          period = frame.row_event(1) - frame.row_event(0);
          constant = 1'b1;
          for (int s = 2; s < height; s++) begin
            longint line = frame.row_event(s) - frame.row_event(s - 1);
            if (line != period) constant = 1'b0;
            if (line < period) period = line;
          end
          nominal = 12 * period + pace_const(width, num_disp);
          limit = 16 * period;
          // Below the sensors' shortest line period the paced lag itself can pass 16 line periods.
          if (nominal > limit && period < 2 * width + 128) limit = nominal + LAG_STEP;
        end else if (check) begin
          gsn_log::error($sformatf("frame %0d: rows complete on the eyes %0d and %0d of %0d, no lag", k,
                                   frame.rows_left.size(), frame.rows_right.size(), height));
        end
        if (check && complete && !constant)
          gsn_log::note($sformatf("frame %0d: line period not constant, lag steps not checked", k));
        if (check && k == 0 && complete)
          gsn_log::note($sformatf("line period %0d cycles, paced lag %0d, lag limit %0d", period, nominal, limit));
        for (int y = 0; y < frame.row_out.size(); y++) begin
          longint lag;
          int anchor = reach_row(k, y);
          if (frame.row_out[y] < 0 || !frame.has_event(anchor)) begin
            previous = -1;
            continue;
          end
          lag = frame.row_out[y] - frame.row_event(anchor);
          if (fd != 0) $fdisplay(fd, "%0d %0d %0d", k, y, lag);
          if (lag > worst) begin
            worst = lag;
            worst_frame = k;
            worst_row = y;
          end
          // The variation is promised only where the clamped reach advances by one.
          if (previous >= 0 && y > 0 && anchor == reach_row(k, y - 1) + 1) begin
            longint step = lag > previous ? lag - previous : previous - lag;
            if (step > worst_step) worst_step = step;
            if (check && check_step && constant && step > LAG_STEP)
              gsn_log::error($sformatf("frame %0d row %0d: lag %0d moves by %0d from the row above", k, y, lag,
                                       lag - previous));
          end
          if (check && check_limit && complete && lag > limit)
            gsn_log::error($sformatf("frame %0d row %0d: lag %0d cycles exceeds %0d", k, y, lag, limit));
          previous = lag;
        end
        if (check && frame.row_out.size() != height)
          gsn_log::error($sformatf("frame %0d: %0d of %0d rows left", k, frame.row_out.size(), height));
      end
      if (fd != 0) $fclose(fd);
      gsn_log::note($sformatf("largest lag %0d cycles (frame %0d row %0d), largest change between rows %0d",
                              worst, worst_frame, worst_row, worst_step));
    endfunction

    // Port events of every accepted frame for the case checker: rows complete on each eye
    // (E frame row left right) and the last pixel of every output row (O frame row cycle)
    function void times(string file);
      int fd = $fopen(file, "w");
      if (fd == 0) begin
        gsn_log::error($sformatf("cannot write %s", file));
        return;
      end
      foreach (frames[k]) begin
        gsn_frame_rec frame = frames[k];
        for (int s = 0; s < frame.rows_left.size() && s < frame.rows_right.size(); s++)
          $fdisplay(fd, "E %0d %0d %0d %0d", k, s, frame.rows_left[s], frame.rows_right[s]);
        foreach (frame.row_out[y])
          if (frame.row_out[y] >= 0) $fdisplay(fd, "O %0d %0d %0d", k, y, frame.row_out[y]);
      end
      $fclose(fd);
    endfunction

    // Cycle in which the first pixel of every output row left
    function void first_times(string file);
      int fd = $fopen(file, "w");
      if (fd == 0) begin
        gsn_log::error($sformatf("cannot write %s", file));
        return;
      end
      foreach (frames[k])
        foreach (frames[k].row_first[y])
          if (frames[k].row_first[y] >= 0) $fdisplay(fd, "F %0d %0d %0d", k, y, frames[k].row_first[y]);
      $fclose(fd);
    endfunction
  endclass

  // Row events of the events unit against the port events of the tracker
  // The design's events of a tag go to the oldest accepted frame that is at
  // their row, and its row 0 claims the oldest frame not yet claimed. The
  // offset is the design's cycle counter less the testbench's, taken at the
  // event.
  class gsn_event_check;
    static gsn_tracker tracker;
    static bit enabled;
    static int compared;
    static int mismatches;
    static int unmatched;

    static function void sample(int tag, int row, longint stamp, longint offset);
      gsn_frame_rec frame = null;
      longint expected;
      if (!enabled || tracker == null) return;
      foreach (tracker.frames[k])
        if (tracker.frames[k].design_rows == row &&
            (row == 0 ? tracker.frames[k].design_tag < 0 : tracker.frames[k].design_tag == tag)) begin
          frame = tracker.frames[k];
          break;
        end
      if (frame == null || !frame.has_event(row)) begin
        unmatched++;
        if (unmatched <= MISMATCH_REPORTS)
          gsn_log::error($sformatf("row event of tag %0d row %0d without both rows at the ports", tag, row));
        else gsn_log::errors++;
        if (frame != null) frame.design_rows++;
        return;
      end
      frame.design_tag = tag;
      frame.design_rows++;
      expected = frame.row_event(row) + offset;
      compared++;
      if (stamp != expected) begin
        mismatches++;
        if (mismatches <= MISMATCH_REPORTS)
          gsn_log::error($sformatf("row event of tag %0d row %0d: E = %0d at the ports, %0d in the design (%0d late)",
                                   tag, row, frame.row_event(row), stamp - offset, stamp - expected));
        else gsn_log::errors++;
      end
    endfunction

    static function void finish();
      if (!enabled) return;
      if (compared == 0) gsn_log::error("row events: none compared with the ports");
      gsn_log::note($sformatf("row events: %0d compared with the ports, %0d differ, %0d without port rows",
                              compared, mismatches, unmatched));
    endfunction
  endclass

  // Rectified left luma against the floating-point sampler, within 1 LSB
  class gsn_rect_check;
    static rect_sample_t expected[$];
    static int width;
    static int height;
    static int frame = -1;
    static int last_row = -1;
    static int last_col = -1;
    static int pixels;
    static int mismatches;
    static int worst;
    static bit stopped;
    static gsn_tracker tracker;
    static longint start_least = -1;
    static longint start_most = -1;

    static function void sample(bit valid, int luma, int row, int col);
      int index, expect_luma, difference;
      if (!valid || stopped || expected.size() == 0) return;
      if (row == last_row && col == last_col) return;
      if (row == 0 && col == 0) frame++;
      last_row = row;
      last_col = col;
      if (col == 0) row_start(row);
      index = frame * width * height + row * width + col;
      if (frame < 0 || index >= expected.size()) begin
        mismatches++;
        if (mismatches <= MISMATCH_REPORTS)
          gsn_log::error($sformatf("rectified left pixel (%0d, %0d) of frame %0d is past the expected ones", col, row,
                                   frame));
        else gsn_log::errors++;
        return;
      end
      pixels++;
      expect_luma = expected[index].luma;
      difference = luma * 1024 - expect_luma;
      if (difference < 0) difference = -difference;
      if (difference > worst) worst = difference;
      if (difference > 1024) begin
        mismatches++;
        if (mismatches <= MISMATCH_REPORTS)
          gsn_log::error($sformatf("frame %0d rectified left (%0d, %0d): %0d, floating point %0.3f", frame, col, row,
                                   luma, expect_luma / 1024.0));
        else gsn_log::errors++;
      end
    endfunction

    // Cycles from the event of a row's clamped reach to its first rectified pixel
    static function void row_start(int row);
      int anchor;
      longint delay;
      if (tracker == null || frame < 0 || frame >= tracker.frames.size()) return;
      anchor = tracker.reach_row(frame, row);
      if (!tracker.frames[frame].has_event(anchor)) return;
      delay = gsn_log::cycle - tracker.frames[frame].row_event(anchor);
      if (start_least < 0 || delay < start_least) start_least = delay;
      if (delay > start_most) start_most = delay;
    endfunction

    // A reset between frames keeps the count. One that cuts a frame ends the comparison,
    // because the rest of that frame is never rectified.
    static function void reset();
      if (expected.size() == 0 || stopped) return;
      if (frame >= 0 && !(last_row == height - 1 && last_col == width - 1)) begin
        gsn_log::note("reset cuts a rectified frame: rectified luma no longer compared");
        stopped = 1'b1;
      end
      last_row = -1;
      last_col = -1;
    endfunction

    static function void finish();
      if (expected.size() == 0) return;
      if (!stopped && pixels != expected.size())
        gsn_log::error($sformatf("rectified left luma: %0d pixels seen, %0d expected", pixels, expected.size()));
      gsn_log::note($sformatf("rectified left luma: %0d pixels compared, %0d beyond 1 LSB, largest difference %0.3f",
                              pixels, mismatches, worst / 1024.0));
      if (start_least >= 0)
        gsn_log::note($sformatf("rectified rows: first left pixel %0d to %0d cycles after the source row of their reach",
                                start_least, start_most));
    endfunction
  endclass

  // Refused input beats, for the hold rule that check_case.py applies
  class gsn_hold_log;
    static int fd;
    static longint out_words;
    static longint refusals;

    static function void open(string file);
      fd = $fopen(file, "w");
      if (fd == 0) gsn_log::error($sformatf("cannot write %s", file));
    endfunction

    // Words counted so far left before this cycle, because the sink is sampled after the eyes.
    static function void refused(longint now, int eye, longint beat);
      refusals++;
      if (fd != 0) $fdisplay(fd, "%0d %0d %0d %0d", now, eye, beat, out_words);
    endfunction

    static function void finish();
      if (fd == 0) return;
      $fclose(fd);
      fd = 0;
      gsn_log::note($sformatf("hold log: %0d refused input beats", refusals));
    endfunction
  endclass

  // Camera eye: line bursts with blanking, skew and gaps from the case
  class gsn_axis_source;
    virtual gsn_axis_if vif;
    string name;
    int eye;
    gsn_tracker tracker;
    gsn_rng rng;
    gsn_beat_t items[$];
    int index;
    longint time_next;
    int beats;
    bit offering;
    bit probing;
    gsn_beat_t beat;
    int pixel_gap;
    int line_blank;
    int frame_blank;
    bit check_tready;
    longint first_after_reset;
    int refusals;
    longint transfers;

    function new(virtual gsn_axis_if vif, string name, int eye, gsn_tracker tracker, int seed);
      this.vif = vif;
      this.name = name;
      this.eye = eye;
      this.tracker = tracker;
      rng = new(seed);
      first_after_reset = -1;
      vif.tvalid = 1'b0;
      vif.tdata = '0;
      vif.tuser = 1'b0;
      vif.tlast = 1'b0;
    endfunction

    function void configure(ref gsn_beat_t list[$], input int pixel_gap, int line_blank, int frame_blank, int skew,
                            bit check_tready);
      items = list;
      this.pixel_gap = pixel_gap;
      this.line_blank = line_blank;
      this.frame_blank = frame_blank;
      this.check_tready = check_tready;
      time_next = longint'(skew);
    endfunction

    function bit done();
      return index >= items.size() && !offering;
    endfunction

    // An idle eye offers a junk beat in the first cycle after a reset.
    function void reset_ended(longint now);
      first_after_reset = now;
    endfunction

    function void drive(longint now);
      if (!offering) begin
        longint due;
        while (index < items.size() && items[index].gap) begin
          time_next += longint'(items[index].count);
          index++;
        end
        if (index < items.size()) begin
          due = time_next + ((items[index].user && beats > 0) ? longint'(frame_blank) : 0);
          if (now >= due) begin
            offering = 1'b1;
            probing = 1'b0;
            beat = items[index];
          end
        end
        if (!offering && now == first_after_reset) begin
          offering = 1'b1;
          probing = 1'b1;
          beat = '0;
          beat.data = 16'(rng.next());
        end
      end
      vif.tvalid = offering;
      if (offering) begin
        vif.tdata = {16'h0, beat.data};
        vif.tuser = beat.user;
        vif.tlast = beat.last;
      end else begin
        vif.tdata = rng.next();
        vif.tuser = 1'(rng.next());
        vif.tlast = 1'(rng.next());
      end
    endfunction

    function void sample(longint now, bit rst_n);
      if (!offering) return;
      if (vif.tready) begin
        if (!probing) begin
          tracker.beat(eye, now, beat);
          time_next = now + longint'(pixel_gap) + (beat.last ? longint'(line_blank) : 0);
          beats++;
          index++;
          transfers++;
        end
        offering = 1'b0;
        probing = 1'b0;
      end else if (rst_n) begin
        refusals++;
        if (!probing) gsn_hold_log::refused(now, eye, transfers);
        if (now == first_after_reset)
          gsn_log::error($sformatf("%s: tready low in the first cycle after reset", name));
        else if (check_tready && refusals <= 10)
          gsn_log::error($sformatf("%s: tready low while beat %0d is offered", name, index));
        else if (check_tready) gsn_log::errors++;
      end
    endfunction
  endclass

  // Output stream: backpressure and monitor
  class gsn_axis_sink;
    virtual gsn_axis_if vif;
    gsn_rng rng;
    int ready_pct;
    longint hold_start;
    longint hold_cycles;
    mailbox #(gsn_seen_t) seen;

    function new(virtual gsn_axis_if vif, int ready_pct, int seed);
      this.vif = vif;
      this.ready_pct = ready_pct;
      rng = new(seed);
      seen = new();
      vif.tready = 1'b0;
    endfunction

    function void drive(longint now);
      vif.tready = rng.percent(ready_pct);
      if (hold_cycles > 0 && now >= hold_start && now < hold_start + hold_cycles) vif.tready = 1'b0;
    endfunction

    function void sample(longint now, bit rst_n);
      gsn_seen_t item;
      if (!(rst_n && vif.tvalid && vif.tready)) return;
      gsn_hold_log::out_words++;
      item.word = vif.tdata;
      item.user = vif.tuser;
      item.last = vif.tlast;
      item.cycle = now;
      void'(seen.try_put(item));
    endfunction
  endclass

  // Output words against expected_out.txt
  class gsn_scoreboard;
    gsn_word_t expected[$];
    gsn_tracker tracker;
    int width;
    int height;
    int frame_words;
    int position;
    int observed;
    int mismatches;
    int extra;
    int frames_done;
    int cut_frames;
    int fd;

    function new(ref gsn_word_t expected[$], input gsn_tracker tracker, int width, int height, string file);
      this.expected = expected;
      this.tracker = tracker;
      this.width = width;
      this.height = height;
      frame_words = width * height;
      fd = $fopen(file, "w");
      if (fd == 0) gsn_log::error($sformatf("cannot write %s", file));
    endfunction

    function void check(gsn_seen_t item);
      int frame = position / frame_words;
      int row = (position % frame_words) / width;
      int col = position % width;
      observed++;
      if (fd != 0) $fdisplay(fd, "%08h %0h %0h", item.word, item.user, item.last);
      if (position >= expected.size()) begin
        extra++;
        if (extra <= MISMATCH_REPORTS)
          gsn_log::error($sformatf("output word %0d (frame %0d row %0d col %0d) %s is past the %0d expected",
                                   position, frame, row, col, word_fields(item.word), expected.size()));
        else gsn_log::errors++;
      end else if (item.word != expected[position].word || item.user != expected[position].user ||
                   item.last != expected[position].last) begin
        mismatches++;
        if (mismatches <= MISMATCH_REPORTS)
          gsn_log::error($sformatf("frame %0d row %0d col %0d: seen %s tuser %0d tlast %0d, expected %s tuser %0d tlast %0d",
                                   frame, row, col, word_fields(item.word), item.user, item.last,
                                   word_fields(expected[position].word), expected[position].user,
                                   expected[position].last));
        else gsn_log::errors++;
      end
      tracker.out_word(frame, row, col, item.cycle);
      position++;
      if (position % frame_words == 0) frames_done++;
    endfunction

    // A reset cuts the frame that is leaving; its remaining words are skipped.
    function void reset();
      if (position % frame_words != 0) begin
        gsn_log::note($sformatf("reset cuts output frame %0d after %0d words", position / frame_words,
                                position % frame_words));
        position += frame_words - position % frame_words;
        cut_frames++;
      end
    endfunction

    function void finish();
      if (fd != 0) $fclose(fd);
      if (position < expected.size())
        gsn_log::error($sformatf("%0d output words seen, %0d expected", position, expected.size()));
      gsn_log::note($sformatf("output: %0d words seen, %0d expected, %0d differ, %0d frames", observed,
                              expected.size(), mismatches, frames_done));
    endfunction
  endclass

  // AXI4 memory slave
  class gsn_axi_memory;
    typedef struct packed {
      bit [3:0]  id;
      bit [31:0] addr;
      bit [1:0]  resp;
      longint    due;
    } request_t;

    virtual gsn_axi_if vif;
    gsn_rng rng;
    bit [31:0] mem[bit [31:0]];
    bit written[bit [31:0]];
    int aw_pct;
    int w_pct;
    int ar_pct;
    int r_gap_pct;
    int rd_latency;
    int bresp_error;
    int rresp_error;
    request_t aw_queue[$];
    bit [127:0] w_data[$];
    bit [15:0] w_strb[$];
    int w_beat;
    request_t b_queue[$];
    bit b_shown;
    request_t r_queue[4][$];
    int r_beat[4];
    int r_current;
    bit r_shown;
    int r_hold_ids;
    longint r_hold_until;
    int r_hold_from;
    bit r_interleave;
    int ar_count_id[4];
    int most_open_id[4];
    int read_log;
    int aw_count;
    int ar_count;
    int bursts_written;
    int beats_read;
    int shape_errors;
    int resets_mid_write;

    function new(virtual gsn_axi_if vif, int seed);
      this.vif = vif;
      rng = new(seed);
      bresp_error = -1;
      rresp_error = -1;
      r_current = -1;
      idle();
    endfunction

    function void idle();
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.bvalid = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
      vif.arready = 1'b0;
      vif.rvalid = 1'b0;
      vif.rid = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 1'b0;
    endfunction

    function void reset();
      if (w_beat != 0 || aw_queue.size() > 0 || w_data.size() > 0) begin
        resets_mid_write++;
        gsn_log::note($sformatf("reset with %0d write bursts and %0d write beats open, beat %0d of a burst",
                                aw_queue.size(), w_data.size(), w_beat));
      end
      if (reads_open() > 0)
        gsn_log::note($sformatf("reset with reads open by ARID 1, 2, 3: %0d, %0d, %0d", r_queue[1].size(),
                                r_queue[2].size(), r_queue[3].size()));
      aw_queue.delete();
      w_data.delete();
      w_strb.delete();
      b_queue.delete();
      foreach (r_queue[id]) begin
        r_queue[id].delete();
        r_beat[id] = 0;
      end
      w_beat = 0;
      r_current = -1;
      b_shown = 1'b0;
      r_shown = 1'b0;
    endfunction

    function void shape(string text);
      shape_errors++;
      if (shape_errors <= MISMATCH_REPORTS) gsn_log::error({"AXI: ", text});
      else gsn_log::errors++;
    endfunction

    function bit [127:0] read_beat(bit [31:0] addr);
      bit [127:0] data;
      for (int lane = 0; lane < 4; lane++) begin
        bit [31:0] word_addr = addr + 4 * lane;
        data[32*lane+:32] = mem.exists(word_addr) ? mem[word_addr] : 32'h0;
      end
      return data;
    endfunction

    function void drive(longint now, bit rst_n);
      if (!rst_n) begin
        idle();
        return;
      end
      vif.awready = rng.percent(aw_pct);
      vif.wready = w_data.size() < 16 && rng.percent(w_pct);
      vif.arready = rng.percent(ar_pct);

      // write response
      if (!b_shown && b_queue.size() > 0 && b_queue[0].due <= now) b_shown = 1'b1;
      vif.bvalid = b_shown;
      vif.bid = b_shown ? b_queue[0].id : 4'(rng.next());
      vif.bresp = b_shown ? b_queue[0].resp : 2'(rng.next());

      // read data, with random gaps between beats
      // Draws are made only while a read is due, which keeps the write side's random
      // sequence of a case without reads as it was.
      if (!r_shown) begin
        int pick = pick_read(now);
        if (pick >= 0 && !rng.percent(r_gap_pct)) begin
          r_current = pick;
          r_shown = 1'b1;
        end
      end
      vif.rvalid = r_shown;
      if (r_shown) begin
        request_t head = r_queue[r_current][0];
        vif.rid = head.id;
        vif.rdata = read_beat(head.addr + 16 * r_beat[r_current]);
        vif.rresp = head.resp;
        vif.rlast = r_beat[r_current] == 3;
      end else begin
        vif.rid = 4'(rng.next());
        vif.rdata = {rng.next(), rng.next(), rng.next(), rng.next()};
        vif.rresp = 2'(rng.next());
        vif.rlast = 1'(rng.next());
      end
    endfunction

    // Bursts of one ID return in order, and IDs are picked at random among the due
    // ones. Without interleaving a started burst goes on to its last beat.
    function int pick_read(longint now);
      int ready[$];
      if (!r_interleave && r_current >= 0 && r_beat[r_current] != 0) return r_current;
      for (int id = 1; id < 4; id++)
        if (r_queue[id].size() > 0 && r_queue[id][0].due <= now) ready.push_back(id);
      if (ready.size() == 0) return -1;
      if (ready.size() == 1) return ready[0];
      return ready[rng.below(ready.size())];
    endfunction

    function int reads_open();
      int open = 0;
      foreach (r_queue[id]) open += r_queue[id].size();
      return open;
    endfunction

    function void sample(longint now, bit rst_n);
      if (!rst_n) return;

      if (vif.awvalid && vif.awready) begin
        request_t request;
        if (vif.awid != 0 || vif.awlen != 3 || vif.awsize != 4 || vif.awburst != 1 || vif.awlock != 0 ||
            vif.awcache != 4'b0011 || vif.awprot != 0 || vif.awqos != 0 || vif.awaddr[5:0] != 0)
          shape($sformatf("write burst addr %08h id %0d len %0d size %0d burst %0d lock %0d cache %0d prot %0d qos %0d",
                          vif.awaddr, vif.awid, vif.awlen, vif.awsize, vif.awburst, vif.awlock, vif.awcache,
                          vif.awprot, vif.awqos));
        request.id = vif.awid;
        request.addr = vif.awaddr;
        request.resp = aw_count == bresp_error ? 2'b10 : 2'b00;
        request.due = 0;
        aw_queue.push_back(request);
        aw_count++;
      end

      if (vif.wvalid && vif.wready) begin
        bit gap = 1'b0;
        if (vif.wlast != (w_beat == 3)) shape($sformatf("wlast %0d on beat %0d of a burst", vif.wlast, w_beat));
        for (int lane = 0; lane < 4; lane++) begin
          bit [3:0] nibble = vif.wstrb[4*lane+:4];
          if (nibble != 4'h0 && nibble != 4'hF) shape($sformatf("wstrb %04h splits a word", vif.wstrb));
          if (nibble == 4'h0) gap = 1'b1;
          else if (gap) shape($sformatf("wstrb %04h sets a word after a clear one", vif.wstrb));
        end
        if (w_beat > 0 && w_strb.size() > 0 && w_strb[w_strb.size()-1][15:12] == 4'h0 && vif.wstrb != 0)
          shape($sformatf("wstrb %04h sets words after the row ended", vif.wstrb));
        w_data.push_back(vif.wdata);
        w_strb.push_back(vif.wstrb);
        w_beat = (w_beat + 1) % 4;
      end

      if (vif.bvalid && vif.bready) begin
        void'(b_queue.pop_front());
        b_shown = 1'b0;
      end

      if (vif.arvalid && vif.arready) begin
        request_t request;
        int id;
        if (vif.arid < 1 || vif.arid > 3 || vif.arlen != 3 || vif.arsize != 4 || vif.arburst != 1 ||
            vif.arlock != 0 || vif.arcache != 4'b0011 || vif.arprot != 0 || vif.arqos != 0 ||
            vif.araddr[5:0] != 0)
          shape($sformatf("read burst addr %08h id %0d len %0d size %0d burst %0d lock %0d cache %0d prot %0d qos %0d",
                          vif.araddr, vif.arid, vif.arlen, vif.arsize, vif.arburst, vif.arlock, vif.arcache,
                          vif.arprot, vif.arqos));
        request.id = vif.arid;
        request.addr = vif.araddr;
        request.resp = ar_count == rresp_error ? 2'b10 : 2'b00;
        request.due = now + longint'(rd_latency);
        // A burst with a bad ARID is never answered; its shape error is reported above.
        id = (vif.arid >= 1 && vif.arid <= 3) ? int'(vif.arid) : 0;
        if (r_hold_ids[id] && ar_count_id[id] >= r_hold_from && request.due < r_hold_until)
          request.due = r_hold_until;
        r_queue[id].push_back(request);
        ar_count++;
        ar_count_id[id]++;
        if (r_queue[id].size() > most_open_id[id]) most_open_id[id] = r_queue[id].size();
        if (read_log != 0) $fdisplay(read_log, "A %0d %0d", now, id);
        if (reads_open() > 16) shape($sformatf("%0d reads outstanding", reads_open()));
      end

      if (vif.rvalid && vif.rready) begin
        beats_read++;
        r_shown = 1'b0;
        r_beat[r_current]++;
        if (r_beat[r_current] == 4) begin
          if (read_log != 0) $fdisplay(read_log, "R %0d %0d", now, r_current);
          void'(r_queue[r_current].pop_front());
          r_beat[r_current] = 0;
          r_current = -1;
        end
      end

      // A burst lands once its address and all four beats are in.
      while (aw_queue.size() > 0 && w_data.size() >= 4) begin
        request_t request = aw_queue.pop_front();
        for (int beat = 0; beat < 4; beat++) begin
          bit [127:0] data = w_data.pop_front();
          bit [15:0] strb = w_strb.pop_front();
          for (int lane = 0; lane < 4; lane++)
            if (strb[4*lane+:4] == 4'hF) begin
              bit [31:0] word_addr = request.addr + 16 * beat + 4 * lane;
              mem[word_addr] = data[32*lane+:32];
              written[word_addr] = 1'b1;
            end
        end
        request.due = now + 1 + longint'(rng.below(6));
        b_queue.push_back(request);
        bursts_written++;
      end
    endfunction

    function bit busy();
      return aw_queue.size() > 0 || w_data.size() > 0 || b_queue.size() > 0 || reads_open() > 0;
    endfunction
  endclass

  // APB4 master running apb.txt
  class gsn_apb_master;
    typedef enum {
      FETCH,
      SETUP,
      ACCESS,
      GAP,
      WAITING,
      WAIT_FRAME,
      WAIT_IRQ,
      RESETTING,
      DONE
    } state_e;

    virtual gsn_apb_if vif;
    virtual gsn_ctl_if ctl;
    gsn_rng rng;
    gsn_scoreboard board;
    gsn_tracker tracker;
    gsn_op_t ops[$];
    int index;
    gsn_op_t op;
    state_e state;
    longint wake_at;
    bit rst_n;
    bit [1:0] irq_enable;
    int accesses;
    longint lag_expected;
    longint lag_slack;
    longint drops_expected;
    int resets;

    function new(virtual gsn_apb_if vif, virtual gsn_ctl_if ctl, gsn_scoreboard board, gsn_tracker tracker,
                 int seed);
      this.vif = vif;
      this.ctl = ctl;
      this.board = board;
      this.tracker = tracker;
      rng = new(seed);
      state = FETCH;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.paddr = '0;
      vif.pwrite = 1'b0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    function void add(gsn_op_t op);
      ops.push_back(op);
    endfunction

    function string describe(gsn_op_t op);
      string where = $sformatf("%s:%0d", op.status ? "expected_status.txt" : "apb.txt", op.line);
      if (op.kind == OP_WRITE) return $sformatf("%s W %03h %08h strb %h", where, op.addr, op.data, op.strb);
      return $sformatf("%s R %03h", where, op.addr);
    endfunction

    function bit satisfied(gsn_op_t op);
      if (op.kind == OP_WAITFRAME) return board.frames_done >= op.count;
      return op.count != 0 ? ctl.irq_error : ctl.irq_done;
    endfunction

    // Pins for cycle now; the first cycle after a reset already carries the next access.
    function void drive(longint now);
      if (now < 0) begin
        rst_n = 1'b0;
        idle_pins();
        return;
      end
      if (state == RESETTING && now >= wake_at) state = FETCH;
      while (state == FETCH) begin
        if (index >= ops.size()) begin
          state = DONE;
          break;
        end
        op = ops[index];
        index++;
        case (op.kind)
          OP_WRITE, OP_READ, OP_READ_LAG, OP_READ_DROPS, OP_READ_DROP_FLAG, OP_READ_AT_LEAST: state = SETUP;
          OP_WAIT:
          if (op.count > 0) begin
            state = WAITING;
            wake_at = now + longint'(op.count);
          end
          OP_WAITFRAME: if (!satisfied(op)) state = WAIT_FRAME;
          OP_WAITIRQ: if (!satisfied(op)) state = WAIT_IRQ;
          OP_RESET:
          if (op.count > 0) begin
            state = RESETTING;
            wake_at = now + longint'(op.count);
            resets++;
            irq_enable = 2'b00;
          end
          default: ;
        endcase
      end
      rst_n = state != RESETTING;
      ctl.rst_n = rst_n;

      case (state)
        SETUP: begin
          vif.psel = 1'b1;
          vif.penable = 1'b0;
          vif.paddr = op.addr;
          vif.pwrite = op.kind == OP_WRITE;
          vif.pwdata = op.kind == OP_WRITE ? op.data : rng.next();
          vif.pstrb = op.kind == OP_WRITE ? op.strb : 4'h0;
          vif.pprot = 3'(rng.next());
        end
        ACCESS: vif.penable = 1'b1;
        default: idle_pins();
      endcase
    endfunction

    function void idle_pins();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.paddr = 12'(rng.next());
      vif.pwrite = 1'(rng.next());
      vif.pwdata = rng.next();
      vif.pstrb = 4'(rng.next());
      vif.pprot = 3'(rng.next());
    endfunction

    function void sample(longint now);
      case (state)
        SETUP: state = ACCESS;
        ACCESS:
        if (vif.pready) begin
          complete(now);
          state = GAP;
        end
        GAP: state = FETCH;
        WAITING: if (now + 1 >= wake_at) state = FETCH;
        WAIT_FRAME, WAIT_IRQ: if (satisfied(op)) state = FETCH;
        default: ;
      endcase
    endfunction

    function void complete(longint now);
      bit write = op.kind == OP_WRITE;
      bit error_expected = op.expect_error || !reg_mapped(op.addr) || (write && reg_read_only(op.addr));
      bit [11:0] word = {op.addr[11:2], 2'b00};
      accesses++;
      if (vif.pslverr !== error_expected)
        gsn_log::error($sformatf("%s: pslverr %0d, expected %0d", describe(op), vif.pslverr, error_expected));
      if (write) begin
        if (!error_expected && word == 12'h010 && op.strb[0]) tracker.ctrl_write(op.data);
        if (!error_expected && word == 12'h064 && op.strb[0]) irq_enable = op.data[1:0];
        if (!error_expected && word == 12'h078) tracker.max_lag = 0;
        return;
      end
      case (op.kind)
        OP_READ: begin
          bit [31:0] expect_data = error_expected ? 32'h0 : op.data;
          bit [31:0] mask = error_expected ? 32'hFFFF_FFFF : op.mask;
          if ((vif.prdata & mask) !== (expect_data & mask)) begin
            gsn_log::error($sformatf("%s: read %08h, expected %08h under mask %08h", describe(op), vif.prdata,
                                     expect_data, mask));
          end
          if (word == 12'h060 && !error_expected &&
              ({ctl.irq_error, ctl.irq_done} !== (vif.prdata[1:0] & irq_enable)))
            gsn_log::error($sformatf("irq_error %0d irq_done %0d with IRQ_STATUS %0h and IRQ_ENABLE %0h",
                                     ctl.irq_error, ctl.irq_done, vif.prdata[1:0], irq_enable));
        end
        OP_READ_LAG: begin
          longint difference = longint'(vif.prdata) - lag_expected;
          if (difference > lag_slack || -difference > lag_slack)
            gsn_log::error($sformatf("MAX_ROW_LAG reads %0d, the largest measured lag is %0d", vif.prdata,
                                     lag_expected));
          else gsn_log::note($sformatf("MAX_ROW_LAG reads %0d, the largest measured lag is %0d", vif.prdata,
                                       lag_expected));
        end
        OP_READ_DROPS:
        if (longint'(vif.prdata) != drops_expected)
          gsn_log::error($sformatf("MAP_DROPS reads %0d, %0d map words were not written", vif.prdata,
                                   drops_expected));
        else gsn_log::note($sformatf("MAP_DROPS reads %0d, as counted in memory", vif.prdata));
        OP_READ_AT_LEAST:
        if (error_expected || vif.prdata < op.data)
          gsn_log::error($sformatf("%s: read %0d, at least %0d expected", describe(op), vif.prdata, op.data));
        else gsn_log::note($sformatf("%s: read %0d, at least %0d expected", describe(op), vif.prdata, op.data));
        OP_READ_DROP_FLAG:
        if (vif.prdata[12] != (drops_expected > 0))
          gsn_log::error($sformatf("ERROR_STATUS %04h with %0d map words dropped", vif.prdata[15:0], drops_expected));
        default: ;
      endcase
    endfunction
  endclass

  // Everything of one run
  class gsn_env;
    gsn_case run_case;
    virtual gsn_ctl_if ctl;
    gsn_tracker tracker;
    gsn_axis_source left;
    gsn_axis_source right;
    gsn_axis_sink sink;
    gsn_scoreboard board;
    gsn_axi_memory memory;
    gsn_apb_master apb;
    longint now;
    longint timeout;
    longint progress;
    bit last_rst_n;
    bit finished;
    bit final_ops_added;
    int width;
    int height;

    function new(string dir, string name, int build_width, int build_height, int build_disp, int seed,
                 virtual gsn_ctl_if ctl, virtual gsn_axis_if left_if, virtual gsn_axis_if right_if,
                 virtual gsn_axis_if out_if, virtual gsn_axi_if axi_if, virtual gsn_apb_if apb_if);
      int axi_seed, out_seed;
      this.ctl = ctl;
      ctl.rst_n = 1'b0;
      run_case = new(dir, name);
      run_case.load(build_width, build_height, build_disp);
      width = run_case.get("width");
      height = run_case.get("height");
      if (run_case.get("pixel_gap") < 1) gsn_log::error("case.cfg: pixel_gap must be 1 or more");
      if (width != build_width || height != build_height || run_case.get("num_disp") != build_disp)
        gsn_log::error($sformatf("case is %0dx%0d D=%0d, the build %0dx%0d D=%0d", width, height,
                                 run_case.get("num_disp"), build_width, build_height, build_disp));
      width = build_width;
      height = build_height;
      if (!$value$plusargs("progress=%d", progress)) progress = 0;
      axi_seed = run_case.get("axi_seed") + 7919 * seed;
      out_seed = run_case.get("out_ready_seed") + 7919 * seed;

      tracker = new(width, height, build_disp);
      tracker.reach = run_case.reach;
      gsn_rect_check::expected = run_case.rect_expected;
      gsn_rect_check::width = width;
      gsn_rect_check::height = height;
      gsn_rect_check::tracker = tracker;
      gsn_event_check::tracker = tracker;
      gsn_event_check::enabled = run_case.get("check_events") != 0 || run_case.get("check_pace") != 0;
      tracker.reset();
      left = new(left_if, "left eye", 0, tracker, 11 + seed);
      right = new(right_if, "right eye", 1, tracker, 13 + seed);
      left.configure(run_case.left_items, run_case.get("pixel_gap"), run_case.get("line_blank"),
                     run_case.get("frame_blank"), 0, run_case.get("check_tready") != 0);
      right.configure(run_case.right_items, run_case.get("pixel_gap"), run_case.get("line_blank"),
                      run_case.get("frame_blank"), run_case.get("right_skew"), run_case.get("check_tready") != 0);
      sink = new(out_if, run_case.get("out_ready_pct"), out_seed);
      sink.hold_start = longint'(run_case.get("out_hold_start"));
      sink.hold_cycles = longint'(run_case.get("out_hold_cycles"));
      board = new(run_case.expected, tracker, width, height, run_case.path("observed_out.txt"));
      if (run_case.get("check_hold") != 0 || run_case.get("check_pace") != 0)
        gsn_hold_log::open(run_case.path("holds.txt"));

      memory = new(axi_if, axi_seed);
      memory.aw_pct = run_case.get("axi_wr_ready_pct");
      memory.w_pct = run_case.get("axi_wr_ready_pct");
      memory.ar_pct = run_case.get("axi_ar_ready_pct");
      memory.r_gap_pct = run_case.get("axi_r_gap_pct");
      memory.rd_latency = run_case.get("axi_rd_latency");
      memory.bresp_error = run_case.get("axi_bresp_error");
      memory.rresp_error = run_case.get("axi_rresp_error");
      memory.r_hold_ids = run_case.get("axi_rd_hold_ids");
      memory.r_hold_until = longint'(run_case.get("axi_rd_hold_until"));
      memory.r_hold_from = run_case.get("axi_rd_hold_from");
      memory.r_interleave = run_case.get("axi_r_interleave") != 0;
      if (run_case.get("axi_read_log") != 0) memory.read_log = $fopen(run_case.path("reads.txt"), "w");
      memory.mem = run_case.memory_init;

      apb = new(apb_if, ctl, board, tracker, axi_seed + 1);
      foreach (run_case.ops[k]) apb.add(run_case.ops[k]);

      timeout = longint'(run_case.get("timeout_cycles"));
      if (timeout <= 0) timeout = 5_000_000;
      now = -10;
      gsn_log::note($sformatf("case %s: %0dx%0d, %0d+%0d beats, %0d APB operations, %0d words expected%s",
                              name, width, height, run_case.left_items.size(), run_case.right_items.size(),
                              run_case.ops.size(), run_case.expected.size(),
                              run_case.has_map ? $sformatf(", %0d map words", run_case.expected_map.size()) : ""));
    endfunction

    // Inputs for cycle now, at the falling edge before it
    function void drive();
      bit rst_n;
      apb.drive(now);
      rst_n = apb.rst_n;
      if (now >= 0 && last_rst_n && !rst_n) begin
        memory.reset();
        board.reset();
        tracker.reset();
        gsn_rect_check::reset();
      end
      if (now >= 0 && !last_rst_n && rst_n) begin
        left.reset_ended(now);
        right.reset_ended(now);
      end
      left.drive(now);
      right.drive(now);
      sink.drive(now);
      memory.drive(now, rst_n);
      last_rst_n = rst_n;
    endfunction

    // Transfers of cycle now, at its rising edge
    function void sample();
      gsn_seen_t item;
      bit rst_n = now >= 0 && apb.rst_n;
      gsn_log::cycle = now;
      if (now >= 0) begin
        left.sample(now, rst_n);
        right.sample(now, rst_n);
        tracker.tick(now);
        sink.sample(now, rst_n);
        while (sink.seen.try_get(item) > 0) board.check(item);
        memory.sample(now, rst_n);
        apb.sample(now);
        if (apb.state == gsn_apb_master::DONE) finish_script();
        if (progress > 0 && now > 0 && now % progress == 0)
          gsn_log::note($sformatf("progress: %0d words out, %0d wrong", board.observed, board.mismatches));
        if (now >= timeout) begin
          gsn_log::error($sformatf("watchdog: %0d cycles", timeout));
          finish();
        end
      end
      now++;
    endfunction

    // After the script: the status reads, then the checks that need a read
    function void finish_script();
      if (final_ops_added) begin
        finish();
        return;
      end
      final_ops_added = 1'b1;
      foreach (run_case.status_ops[k]) apb.add(run_case.status_ops[k]);
      if (run_case.get("check_lag") != 0) begin
        gsn_op_t op = '0;
        op.kind = OP_READ_LAG;
        op.addr = 12'h078;
        apb.lag_expected = tracker.max_lag;
        apb.lag_slack = longint'(run_case.get("lag_register_slack"));
        apb.add(op);
      end
      if (run_case.get("map_drops_expected") != 0) begin
        gsn_op_t op = '0;
        apb.drops_expected = longint'(map_missing(1'b0));
        if (apb.drops_expected == 0) gsn_log::error("no map word was dropped");
        op.kind = OP_READ_DROPS;
        op.addr = 12'h088;
        apb.add(op);
        op.kind = OP_READ_DROP_FLAG;
        op.addr = 12'h068;
        apb.add(op);
      end
      apb.state = gsn_apb_master::FETCH;
    endfunction

    // Expected map words never written; with report set, every difference is an error
    function int map_missing(bit report);
      int missing = 0, wrong = 0, stray = 0, reports = 0;
      bit drops = run_case.get("map_drops_expected") != 0;
      foreach (run_case.expected_map[addr])
        if (!memory.written.exists(addr)) begin
          missing++;
          if (report && !drops) map_error(reports, $sformatf("map word %08h never written, expected %s", addr,
                                                               word_fields(run_case.expected_map[addr])));
        end else if (memory.mem[addr] != run_case.expected_map[addr]) begin
          wrong++;
          if (report) map_error(reports, $sformatf("map word %08h: %s, expected %s", addr,
                                                   word_fields(memory.mem[addr]),
                                                   word_fields(run_case.expected_map[addr])));
        end
      foreach (run_case.partial_map[addr])
        if (memory.written.exists(addr) && memory.mem[addr] != run_case.partial_map[addr]) begin
          wrong++;
          if (report) map_error(reports, $sformatf("map word %08h of a cut frame: %s, expected %s", addr,
                                                   word_fields(memory.mem[addr]),
                                                   word_fields(run_case.partial_map[addr])));
        end
      foreach (memory.written[addr])
        if (!run_case.expected_map.exists(addr) && !run_case.partial_map.exists(addr)) begin
          stray++;
          if (report) map_error(reports, $sformatf("map write to %08h (%08h) where no word is expected", addr,
                                                   memory.mem[addr]));
        end
      if (report)
        gsn_log::note($sformatf("map: %0d bursts written, %0d words expected, %0d missing, %0d wrong, %0d stray; %0d read bursts",
                                memory.bursts_written, run_case.expected_map.size(), missing, wrong, stray,
                                memory.ar_count));
      return missing;
    endfunction

    function void map_error(ref int reports, input string text);
      reports++;
      if (reports <= MISMATCH_REPORTS) gsn_log::error(text);
      else gsn_log::errors++;
    endfunction

    function void finish();
      if (finished) return;
      finished = 1'b1;
      if (!left.done()) gsn_log::error($sformatf("left eye: %0d of %0d beats sent", left.index, left.items.size()));
      if (!right.done()) gsn_log::error($sformatf("right eye: %0d of %0d beats sent", right.index, right.items.size()));
      if (apb.state != gsn_apb_master::DONE) gsn_log::error($sformatf("APB script stopped at operation %0d", apb.index));
      board.finish();
      gsn_rect_check::finish();
      gsn_event_check::finish();
      gsn_hold_log::finish();
      if (memory.busy())
        gsn_log::error($sformatf("AXI: %0d write bursts, %0d write beats, %0d responses and %0d reads still open",
                                 memory.aw_queue.size(), memory.w_data.size(), memory.b_queue.size(),
                                 memory.reads_open()));
      void'(map_missing(1'b1));
      if (run_case.get("expect_input_stall") != 0 && (left.refusals == 0 || right.refusals == 0))
        gsn_log::error("an eye was never held back, so input backpressure went untested");
      gsn_log::note($sformatf("reads by ARID 1, 2, 3: %0d, %0d, %0d bursts, at most %0d, %0d, %0d outstanding",
                              memory.ar_count_id[1], memory.ar_count_id[2], memory.ar_count_id[3],
                              memory.most_open_id[1], memory.most_open_id[2], memory.most_open_id[3]));
      if (memory.ar_count < run_case.get("min_read_bursts"))
        gsn_log::error($sformatf("%0d read bursts, at least %0d expected", memory.ar_count,
                                 run_case.get("min_read_bursts")));
      if (run_case.get("reset_cuts_frame") != 0 && (apb.resets == 0 || board.cut_frames != apb.resets ||
                                                    memory.resets_mid_write != apb.resets))
        gsn_log::error($sformatf("%0d resets cut %0d output frames and %0d write bursts, each must cut one of each",
                                 apb.resets, board.cut_frames, memory.resets_mid_write));
      tracker.report(run_case.path("lag.txt"), run_case.get("check_lag") != 0, run_case.get("check_lag_limit") != 0,
                     run_case.get("check_lag_step") != 0);
      tracker.times(run_case.path("row_times.txt"));
      tracker.first_times(run_case.path("first_times.txt"));
      gsn_log::note($sformatf("inputs: left %0d beats, %0d refused; right %0d beats, %0d refused; %0d APB accesses",
                              left.transfers, left.refusals, right.transfers, right.refusals, apb.accesses));
      if (gsn_log::errors == 0) $display("TB PASS %s", run_case.name);
      else $display("TB FAIL %s %0d errors", run_case.name, gsn_log::errors);
    endfunction
  endclass

endpackage
