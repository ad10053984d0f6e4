// APB4 register file, committed set and the two active banks
//
// Software writes shadow registers at any time. A CTRL write with GO set copies
// the whole shadow set into the committed set in one cycle, and an accepted
// frame loads the committed set, clamped, into the active bank named by its tag.
// Status bits are W1C with events winning over the clear, and counters saturate.

`include "gsn_defs.vh"

module gsn_regs #(
    parameter IMG_WIDTH  = `GSN_IMG_WIDTH,
    parameter IMG_HEIGHT = `GSN_IMG_HEIGHT,
    parameter NUM_DISP   = `GSN_NUM_DISP
) (
    input clk,
    input rst_n,

    input                            s_apb_psel,
    input                            s_apb_penable,
    input      [`GSN_APB_ADDR_W-1:0] s_apb_paddr,
    input                            s_apb_pwrite,
    input      [               31:0] s_apb_pwdata,
    input      [                3:0] s_apb_pstrb,
    input      [                2:0] s_apb_pprot,
    output reg [               31:0] s_apb_prdata,
    output                           s_apb_pready,
    output reg                       s_apb_pslverr,

    output                  go,
    output [`GSN_CFG_W-1:0] cfg_bank0,
    output [`GSN_CFG_W-1:0] cfg_bank1,

    input                  frame_accept,
    input                  accept_tag,
    input                  frame_done,
    input [           1:0] frames_in_flight,
    input [`GSN_ERR_W-1:0] err_event,
    input                  cnt_grid_underrun,
    input                  cnt_prev_underrun,
    input                  cnt_run_overflow,
    input                  cnt_map_drop,
    input                  row_lag_valid,
    input [          31:0] row_lag,

    output irq_done,
    output irq_error
);

  localparam [11:0] OFFSET_MAX = 12'd4095 - NUM_DISP[11:0];
  localparam [7:0] P2_MAX = `GSN_P2_MAX;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;


  // Reset values
  localparam [11:0] ENABLE_RESET = 12'hF3C;
  localparam [11:0] ENABLE_MASK = 12'hF7F;
  localparam [3:0] INPUT_BITS_RESET = 4'd8;
  localparam [7:0] P1_RESET = 8'd10;
  localparam [7:0] P2_RESET = 8'd120;
  localparam [11:0] EDGE_RESET = 12'd256;
  localparam [7:0] UNIQ_RESET = 8'd16;
  localparam [3:0] LRC_TOL_RESET = 4'd1;
  localparam [5:0] BONUS_RESET = 6'd8;
  localparam [7:0] LUMA_THR_RESET = 8'd4;
  localparam [7:0] ARM_THR_RESET = 8'd20;

  // Access decode
  wire access = s_apb_psel & s_apb_penable & rst_n;
  wire wr = access & s_apb_pwrite;
  wire [`GSN_APB_ADDR_W-1:0] index = {s_apb_paddr[`GSN_APB_ADDR_W-1:2], 2'b00};
  wire [31:0] byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  assign s_apb_pready = rst_n;

  // Shadow registers
  reg [11:0] enable_reg;
  reg [3:0] input_bits_reg;
  reg [31:6] grid_base_l_reg;
  reg [31:6] grid_base_r_reg;
  reg [31:6] map_base_reg;
  reg [31:6] prev_map_base_reg;
  reg [7:0] p1_reg;
  reg [7:0] p2_reg;
  reg [11:0] edge_reg;
  reg [11:0] offset_reg;
  reg [7:0] uniq_reg;
  reg [3:0] lrc_tol_reg;
  reg [5:0] bonus_reg;
  reg [7:0] luma_thr_reg;
  reg [7:0] arm_thr_reg;

  reg go_reg;
  reg [`GSN_CFG_W-1:0] committed_reg;
  reg [`GSN_CFG_W-1:0] bank0_reg;
  reg [`GSN_CFG_W-1:0] bank1_reg;

  reg [1:0] irq_status_reg;
  reg [1:0] irq_enable_reg;
  reg [`GSN_ERR_W-1:0] error_status_reg;

  reg [31:0] frame_count_reg;
  reg [31:0] max_lag_reg;
  reg [31:0] grid_underruns_reg;
  reg [31:0] prev_underruns_reg;
  reg [31:0] run_overflows_reg;
  reg [31:0] map_drops_reg;

  function [31:0] count_next;
    input [31:0] value;
    input event_in;
    input clear;
    begin
      if (clear) count_next = 32'd0;
      else if (event_in && value != COUNT_MAX) count_next = value + 32'd1;
      else count_next = value;
    end
  endfunction

  // Shadow set as a bank vector
  reg [`GSN_CFG_W-1:0] shadow_cfg;
  always @(*) begin
    shadow_cfg = {`GSN_CFG_W{1'b0}};
    shadow_cfg[`GSN_CFG_RECT_EN] = enable_reg[0];
    shadow_cfg[`GSN_CFG_TEMPORAL_EN] = enable_reg[1];
    shadow_cfg[`GSN_CFG_UNIQ_EN] = enable_reg[2];
    shadow_cfg[`GSN_CFG_LRC_EN] = enable_reg[3];
    shadow_cfg[`GSN_CFG_REFINE_EN] = enable_reg[4];
    shadow_cfg[`GSN_CFG_SUBPIX_EN] = enable_reg[5];
    shadow_cfg[`GSN_CFG_MAP_EN] = enable_reg[6];
    shadow_cfg[`GSN_CFG_PATH_EN] = enable_reg[11:8];
    shadow_cfg[`GSN_CFG_INPUT_BITS] = input_bits_reg;
    shadow_cfg[`GSN_CFG_P1] = p1_reg;
    shadow_cfg[`GSN_CFG_P2] = p2_reg;
    shadow_cfg[`GSN_CFG_EDGE_THR] = edge_reg;
    shadow_cfg[`GSN_CFG_OFFSET] = offset_reg;
    shadow_cfg[`GSN_CFG_UNIQUENESS] = uniq_reg;
    shadow_cfg[`GSN_CFG_LRC_TOL] = lrc_tol_reg;
    shadow_cfg[`GSN_CFG_TEMPORAL_BONUS] = bonus_reg;
    shadow_cfg[`GSN_CFG_TEMPORAL_LUMA_THR] = luma_thr_reg;
    shadow_cfg[`GSN_CFG_ARM_THR] = arm_thr_reg;
    shadow_cfg[`GSN_CFG_GRID_BASE_L] = {grid_base_l_reg, 6'd0};
    shadow_cfg[`GSN_CFG_GRID_BASE_R] = {grid_base_r_reg, 6'd0};
    shadow_cfg[`GSN_CFG_MAP_BASE] = {map_base_reg, 6'd0};
    shadow_cfg[`GSN_CFG_PREV_MAP_BASE] = {prev_map_base_reg, 6'd0};
  end

  // Clamps at bank load
  reg [`GSN_CFG_W-1:0] clamped_cfg;
  reg [3:0] committed_bits;
  reg [7:0] committed_p1;
  reg [7:0] committed_p2;
  reg [7:0] clamped_p2;
  reg [11:0] committed_offset;
  always @(*) begin
    clamped_cfg = committed_reg;
    committed_bits = committed_reg[`GSN_CFG_INPUT_BITS];
    committed_p1 = committed_reg[`GSN_CFG_P1];
    committed_p2 = committed_reg[`GSN_CFG_P2];
    committed_offset = committed_reg[`GSN_CFG_OFFSET];

    if (committed_bits < 4'd8) clamped_cfg[`GSN_CFG_INPUT_BITS] = 4'd8;
    else if (committed_bits > 4'd12) clamped_cfg[`GSN_CFG_INPUT_BITS] = 4'd12;

    clamped_p2 = (committed_p2 > P2_MAX) ? P2_MAX : committed_p2;
    clamped_cfg[`GSN_CFG_P2] = clamped_p2;
    clamped_cfg[`GSN_CFG_P1] = (committed_p1 > clamped_p2) ? clamped_p2 : committed_p1;

    if (committed_offset > OFFSET_MAX) clamped_cfg[`GSN_CFG_OFFSET] = OFFSET_MAX;
  end

  // Shadow register writes
  reg  [31:0] read_value;
  wire [31:0] write_value = (read_value & ~byte_mask) | (s_apb_pwdata & byte_mask);

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= ENABLE_RESET;
      input_bits_reg <= INPUT_BITS_RESET;
      grid_base_l_reg <= 26'd0;
      grid_base_r_reg <= 26'd0;
      map_base_reg <= 26'd0;
      prev_map_base_reg <= 26'd0;
      p1_reg <= P1_RESET;
      p2_reg <= P2_RESET;
      edge_reg <= EDGE_RESET;
      offset_reg <= 12'd0;
      uniq_reg <= UNIQ_RESET;
      lrc_tol_reg <= LRC_TOL_RESET;
      bonus_reg <= BONUS_RESET;
      luma_thr_reg <= LUMA_THR_RESET;
      arm_thr_reg <= ARM_THR_RESET;
      irq_enable_reg <= 2'd0;
    end else if (wr) begin
      case (index)
        `GSN_REG_ENABLE: enable_reg <= write_value[11:0] & ENABLE_MASK;
        `GSN_REG_INPUT_BITS: input_bits_reg <= write_value[3:0];
        `GSN_REG_GRID_BASE_L: grid_base_l_reg <= write_value[31:6];
        `GSN_REG_GRID_BASE_R: grid_base_r_reg <= write_value[31:6];
        `GSN_REG_MAP_BASE: map_base_reg <= write_value[31:6];
        `GSN_REG_PREV_MAP_BASE: prev_map_base_reg <= write_value[31:6];
        `GSN_REG_P1: p1_reg <= write_value[7:0];
        `GSN_REG_P2: p2_reg <= write_value[7:0];
        `GSN_REG_EDGE_THRESHOLD: edge_reg <= write_value[11:0];
        `GSN_REG_SEARCH_OFFSET: offset_reg <= write_value[11:0];
        `GSN_REG_UNIQUENESS: uniq_reg <= write_value[7:0];
        `GSN_REG_LRC_TOLERANCE: lrc_tol_reg <= write_value[3:0];
        `GSN_REG_TEMPORAL_BONUS: bonus_reg <= write_value[5:0];
        `GSN_REG_TEMPORAL_LUMA_THRESHOLD: luma_thr_reg <= write_value[7:0];
        `GSN_REG_ARM_THRESHOLD: arm_thr_reg <= write_value[7:0];
        `GSN_REG_IRQ_ENABLE: irq_enable_reg <= write_value[1:0];
        default: ;
      endcase
    end
  end

  // GO, commit and bank loads
  wire ctrl_write = wr && index == `GSN_REG_CTRL && s_apb_pstrb[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      go_reg <= 1'b0;
      committed_reg <= {`GSN_CFG_W{1'b0}};
      bank0_reg <= {`GSN_CFG_W{1'b0}};
      bank1_reg <= {`GSN_CFG_W{1'b0}};
    end else begin
      if (ctrl_write) begin
        go_reg <= s_apb_pwdata[0];
        if (s_apb_pwdata[0]) committed_reg <= shadow_cfg;
      end

      // The bank takes the set committed before this cycle's write
      if (frame_accept && !accept_tag) bank0_reg <= clamped_cfg;
      if (frame_accept && accept_tag) bank1_reg <= clamped_cfg;
    end
  end

  assign go = go_reg;
  assign cfg_bank0 = bank0_reg;
  assign cfg_bank1 = bank1_reg;

  // Status, interrupts and counters
  wire irq_status_clear = wr && index == `GSN_REG_IRQ_STATUS && s_apb_pstrb[0];
  wire error_clear_lo = wr && index == `GSN_REG_ERROR_STATUS && s_apb_pstrb[0];
  wire error_clear_hi = wr && index == `GSN_REG_ERROR_STATUS && s_apb_pstrb[1];
  wire [`GSN_ERR_W-1:0] error_clear = {
    {8{error_clear_hi}} & s_apb_pwdata[15:8], {8{error_clear_lo}} & s_apb_pwdata[7:0]
  };
  wire [1:0] irq_clear = {2{irq_status_clear}} & s_apb_pwdata[1:0];
  wire any_error = |err_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg   <= 2'd0;
      error_status_reg <= {`GSN_ERR_W{1'b0}};
    end else begin
      irq_status_reg   <= (irq_status_reg & ~irq_clear) | {any_error, frame_done};
      error_status_reg <= (error_status_reg & ~error_clear) | err_event;
    end
  end

  assign irq_done  = irq_status_reg[0] & irq_enable_reg[0];
  assign irq_error = irq_status_reg[1] & irq_enable_reg[1];

  wire clear_frame_count = wr && index == `GSN_REG_FRAME_COUNT;
  wire clear_max_lag = wr && index == `GSN_REG_MAX_ROW_LAG;
  wire clear_grid = wr && index == `GSN_REG_GRID_UNDERRUNS;
  wire clear_prev = wr && index == `GSN_REG_PREV_UNDERRUNS;
  wire clear_run = wr && index == `GSN_REG_RUN_OVERFLOWS;
  wire clear_drops = wr && index == `GSN_REG_MAP_DROPS;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_count_reg <= 32'd0;
      max_lag_reg <= 32'd0;
      grid_underruns_reg <= 32'd0;
      prev_underruns_reg <= 32'd0;
      run_overflows_reg <= 32'd0;
      map_drops_reg <= 32'd0;
    end else begin
      frame_count_reg <= count_next(frame_count_reg, frame_done, clear_frame_count);
      grid_underruns_reg <= count_next(grid_underruns_reg, cnt_grid_underrun, clear_grid);
      prev_underruns_reg <= count_next(prev_underruns_reg, cnt_prev_underrun, clear_prev);
      run_overflows_reg <= count_next(run_overflows_reg, cnt_run_overflow, clear_run);
      map_drops_reg <= count_next(map_drops_reg, cnt_map_drop, clear_drops);
      if (clear_max_lag) max_lag_reg <= 32'd0;
      else if (row_lag_valid && row_lag > max_lag_reg) max_lag_reg <= row_lag;
    end
  end

  // Read mux and errors
  reg mapped;
  reg read_only;
  always @(*) begin
    read_value = 32'd0;
    mapped = 1'b1;
    read_only = 1'b0;
    case (index)
      `GSN_REG_ID: begin
        read_value = `GSN_ID_VALUE;
        read_only  = 1'b1;
      end
      `GSN_REG_SIZE: begin
        read_value = {4'd0, IMG_HEIGHT[11:0], 4'd0, IMG_WIDTH[11:0]};
        read_only  = 1'b1;
      end
      `GSN_REG_DISP: begin
        read_value = {23'd0, NUM_DISP[8:0]};
        read_only  = 1'b1;
      end
      `GSN_REG_CTRL: read_value = {31'd0, go_reg};
      `GSN_REG_ENABLE: read_value = {20'd0, enable_reg};
      `GSN_REG_INPUT_BITS: read_value = {28'd0, input_bits_reg};
      `GSN_REG_GRID_BASE_L: read_value = {grid_base_l_reg, 6'd0};
      `GSN_REG_GRID_BASE_R: read_value = {grid_base_r_reg, 6'd0};
      `GSN_REG_MAP_BASE: read_value = {map_base_reg, 6'd0};
      `GSN_REG_PREV_MAP_BASE: read_value = {prev_map_base_reg, 6'd0};
      `GSN_REG_P1: read_value = {24'd0, p1_reg};
      `GSN_REG_P2: read_value = {24'd0, p2_reg};
      `GSN_REG_EDGE_THRESHOLD: read_value = {20'd0, edge_reg};
      `GSN_REG_SEARCH_OFFSET: read_value = {20'd0, offset_reg};
      `GSN_REG_UNIQUENESS: read_value = {24'd0, uniq_reg};
      `GSN_REG_LRC_TOLERANCE: read_value = {28'd0, lrc_tol_reg};
      `GSN_REG_TEMPORAL_BONUS: read_value = {26'd0, bonus_reg};
      `GSN_REG_TEMPORAL_LUMA_THRESHOLD: read_value = {24'd0, luma_thr_reg};
      `GSN_REG_ARM_THRESHOLD: read_value = {24'd0, arm_thr_reg};
      `GSN_REG_IRQ_STATUS: read_value = {30'd0, irq_status_reg};
      `GSN_REG_IRQ_ENABLE: read_value = {30'd0, irq_enable_reg};
      `GSN_REG_ERROR_STATUS: read_value = {16'd0, error_status_reg};
      `GSN_REG_STATUS: begin
        read_value = {28'd0, frames_in_flight, frames_in_flight != 2'd0, go_reg};
        read_only  = 1'b1;
      end
      `GSN_REG_FRAME_COUNT: read_value = frame_count_reg;
      `GSN_REG_MAX_ROW_LAG: read_value = max_lag_reg;
      `GSN_REG_GRID_UNDERRUNS: read_value = grid_underruns_reg;
      `GSN_REG_PREV_UNDERRUNS: read_value = prev_underruns_reg;
      `GSN_REG_RUN_OVERFLOWS: read_value = run_overflows_reg;
      `GSN_REG_MAP_DROPS: read_value = map_drops_reg;
      default: mapped = 1'b0;
    endcase

  end

  always @(*) begin
    s_apb_pslverr = access && (!mapped || (s_apb_pwrite && read_only));
    s_apb_prdata  = (access && mapped && !s_apb_pwrite) ? read_value : 32'd0;
  end

  wire unused_ok = &{1'b0, s_apb_pprot, s_apb_pwdata[31:16], s_apb_paddr[1:0]};

endmodule
