// Unit testbench of gsn_agg, driven one cycle per line of a stimulus file
`include "gsn_defs.vh"

module tb_gsn_agg;

  parameter int NUM_DISP = 128;

  localparam int HALF = NUM_DISP / 2;
  localparam int COST_BITS = HALF * `GSN_COST_W;
  localparam int FIELDS = 21;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           pipe_en = 1'b0;
  logic [         `GSN_CFG_W-1:0] cfg_bank0;
  logic [         `GSN_CFG_W-1:0] cfg_bank1;
  logic                           s_strobe = 1'b0;
  logic                           s_slot_b = 1'b0;
  logic                           s_valid = 1'b0;
  logic [         `GSN_ROW_W-1:0] s_row = '0;
  logic [         `GSN_COL_W-1:0] s_col = '0;
  logic [         `GSN_TAG_W-1:0] s_tag = '0;
  logic                           s_first = 1'b0;
  logic                           s_last = 1'b0;
  logic                           s_last_row = 1'b0;
  logic [       `GSN_LUMA8_W-1:0] s_luma8 = '0;
  logic                           s_clamp = 1'b0;
  logic [        `GSN_EDGE_W-1:0] s_edge = '0;
  logic [          COST_BITS-1:0] s_cost_data = '0;
  logic [               HALF-1:0] s_cost_invalid = '0;
  logic                           m_strobe;
  logic                           m_slot_b;
  logic                           m_valid;
  logic [         `GSN_ROW_W-1:0] m_row;
  logic [         `GSN_COL_W-1:0] m_col;
  logic [         `GSN_TAG_W-1:0] m_tag;
  logic                           m_first;
  logic                           m_last;
  logic                           m_last_row;
  logic [       `GSN_LUMA8_W-1:0] m_luma8;
  logic                           m_clamp;
  logic [NUM_DISP*`GSN_SUM_W-1:0] m_sum;
  logic [           NUM_DISP-1:0] m_invalid;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  gsn_agg #(
      .NUM_DISP(NUM_DISP)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (pipe_en),
      .cfg_bank0     (cfg_bank0),
      .cfg_bank1     (cfg_bank1),
      .s_strobe      (s_strobe),
      .s_slot_b      (s_slot_b),
      .s_valid       (s_valid),
      .s_row         (s_row),
      .s_col         (s_col),
      .s_tag         (s_tag),
      .s_first       (s_first),
      .s_last        (s_last),
      .s_last_row    (s_last_row),
      .s_luma8       (s_luma8),
      .s_clamp       (s_clamp),
      .s_edge        (s_edge),
      .s_cost_data   (s_cost_data),
      .s_cost_invalid(s_cost_invalid),
      .m_strobe      (m_strobe),
      .m_slot_b      (m_slot_b),
      .m_valid       (m_valid),
      .m_row         (m_row),
      .m_col         (m_col),
      .m_tag         (m_tag),
      .m_first       (m_first),
      .m_last        (m_last),
      .m_last_row    (m_last_row),
      .m_luma8       (m_luma8),
      .m_clamp       (m_clamp),
      .m_sum         (m_sum),
      .m_invalid     (m_invalid)
  );

  // Bank vector from the three fields under test over a filler pattern
  function automatic logic [`GSN_CFG_W-1:0] make_bank(input logic [`GSN_CFG_W-1:0] filler,
                                                      input logic [7:0] p1, input logic [7:0] p2,
                                                      input logic [3:0] path_en);
    logic [`GSN_CFG_W-1:0] bank = filler;
    bank[`GSN_CFG_P1] = p1;
    bank[`GSN_CFG_P2] = p2;
    bank[`GSN_CFG_PATH_EN] = path_en;
    return bank;
  endfunction

  // Fault injection for the checker's own tests
  string fault;
  int    fault_cycle;

  task automatic inject(input int enabled);
    if (enabled != fault_cycle) return;
    case (fault)
      "bound": force u_dut.left_a = '1;
      "bound_upper_left": force u_dut.upper_left_a = '1;
      "bound_upper": force u_dut.upper_b = '1;
      "bound_upper_right": force u_dut.upper_right_a = '1;
      "ram_clash": force u_dut.ram_write = 1'b1;
      "ram_unwritten": force u_dut.ram_write = 1'b0;
      "ram_unread": force u_dut.ram_read = 1'b0;
      "ram_overwrite": force u_dut.ram_write_addr = '0;
      "skew_stale": force u_dut.skew_shift = 1'b0;
      "path_late": force u_dut.u_upper.load_reg = '0;
      "lost": force u_dut.valid_out_reg = 1'b0;
      "order": force u_dut.side_out_reg = '0;
      "sum": force u_dut.u_sum.sum_reg = '1;
      "hold": force u_dut.u_sum.sum_reg = '1;
      "out_cadence": force u_dut.phase_reg = '0;
      default: ;
    endcase
  endtask

  initial begin
    string stim_name;
    string out_name;
    int stim;
    int out;
    int count;
    int line;
    int enabled;
    logic [`GSN_CFG_W-1:0] filler0;
    logic [`GSN_CFG_W-1:0] filler1;
    logic pen, strobe, slot_b, valid, first, last, last_row, clamp;
    logic [11:0] row, col;
    logic [`GSN_TAG_W-1:0] tag;
    logic [7:0] luma8;
    logic [3:0] edge_flags;
    logic [7:0] p1_0, p2_0, p1_1, p2_1;
    logic [3:0] path_en_0, path_en_1;
    logic [COST_BITS-1:0] cost;
    logic [HALF-1:0] invalid;

    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "tb_gsn_agg: no +stim=FILE");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_gsn_agg: no +out=FILE");
    if (!$value$plusargs("fault=%s", fault)) fault = "";
    if (!$value$plusargs("fault_cycle=%d", fault_cycle)) fault_cycle = -1;

    stim = $fopen(stim_name, "r");
    if (stim == 0) $fatal(1, "tb_gsn_agg: cannot open %s", stim_name);
    out = $fopen(out_name, "w");
    if (out == 0) $fatal(1, "tb_gsn_agg: cannot open %s", out_name);

    count = $fscanf(stim, "filler %h %h\n", filler0, filler1);
    if (count != 2) $fatal(1, "tb_gsn_agg: %s has no filler line", stim_name);
    cfg_bank0 = filler0;
    cfg_bank1 = filler1;

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    line = 0;
    enabled = 0;
    while (!$feof(
        stim
    )) begin
      count = $fscanf(
          stim,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          pen,
          strobe,
          slot_b,
          valid,
          row,
          col,
          tag,
          first,
          last,
          last_row,
          luma8,
          clamp,
          edge_flags,
          p1_0,
          p2_0,
          path_en_0,
          p1_1,
          p2_1,
          path_en_1,
          cost,
          invalid
      );
      if (count <= 0 && $feof(stim) != 0) break;
      if (count != FIELDS)
        $fatal(1, "tb_gsn_agg: line %0d of %s has %0d fields", line, stim_name, count);
      line++;

      pipe_en = pen;
      s_strobe = strobe;
      s_slot_b = slot_b;
      s_valid = valid;
      s_row = row;
      s_col = col;
      s_tag = tag;
      s_first = first;
      s_last = last;
      s_last_row = last_row;
      s_luma8 = luma8;
      s_clamp = clamp;
      s_edge = edge_flags;
      s_cost_data = cost;
      s_cost_invalid = invalid;
      cfg_bank0 = make_bank(filler0, p1_0, p2_0, path_en_0);
      cfg_bank1 = make_bank(filler1, p1_1, p2_1, path_en_1);

      if (pen) begin
        inject(enabled);
        #0;
        if (m_strobe) begin
          $fwrite(out, "%0d %h %h %h %h %h %h %h %h %h %h %h %h\n", enabled, m_valid, m_slot_b,
                  m_row, m_col, m_tag, m_first, m_last, m_last_row, m_luma8, m_clamp, m_sum,
                  m_invalid);
        end
        enabled++;
      end

      @(negedge clk);
    end

    $fclose(stim);
    $fclose(out);
    $display("tb_gsn_agg: %0d cycles, %0d enabled", line, enabled);
    $finish;
  end

endmodule
