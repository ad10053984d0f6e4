// Gossan-SGM shared widths, fields and constants

`ifndef GSN_DEFS_VH
`define GSN_DEFS_VH

// Build size
`ifndef GSN_IMG_WIDTH
`define GSN_IMG_WIDTH 1920
`endif
`ifndef GSN_IMG_HEIGHT
`define GSN_IMG_HEIGHT 1200
`endif
`ifndef GSN_NUM_DISP
`define GSN_NUM_DISP 128
`endif

// Datapath widths
`define GSN_IN_W 16
`define GSN_LUMA_W 12
`define GSN_LUMA8_W 8
`define GSN_COL_W 12
`define GSN_ROW_W 12
`define GSN_SIG_W 62
`define GSN_COST_W 6
`define GSN_COST_MAX 62
`define GSN_PATH_W 8
`define GSN_SUM_W 10
`define GSN_SUM_MAX 1023
`define GSN_DISP_W 16
`define GSN_DISP_INVALID 16'hFFFF
`define GSN_FRAC_W 5
`define GSN_CONF_W 8
`define GSN_OFFSET_W 12
`define GSN_WORD_W 32
`define GSN_TAG_W 1
`define GSN_TIME_W 32
`define GSN_EDGE_W 4

// Edge flag and path bits
`define GSN_PATH_LEFT 0
`define GSN_PATH_UPLEFT 1
`define GSN_PATH_UP 2
`define GSN_PATH_UPRIGHT 3

// Output and map word fields
`define GSN_WORD_DISP 15:0
`define GSN_WORD_CONF 23:16
`define GSN_WORD_LUMA 31:24

// Schedule constants
`define GSN_SKEW 8
`define GSN_CACHE_ROWS 64
`define GSN_SPAN_ROWS 63
`define GSN_LOOK_ROWS 12
`define GSN_PACE_MARGIN 1344
`define GSN_OUT_BUFFER_ROWS 4
// The pacer looks ahead min(GSN_PACE_AHEAD_MAX, width) rows
`define GSN_PACE_AHEAD_MAX 320
`define GSN_LAG_STEP 64
`define GSN_SOF_WINDOW 1024
`define GSN_GRID_STEP 32
`define GSN_P2_MAX 193

// Lag target constant. It is capped one lag step inside four line periods of
// the sensors' fastest line (2W + 128), so that 12P + PACE_CONST stays within
// 16P at small sizes. At full size the cap does not bind.
`define GSN_PACE_LINE_BLANK 128
`define GSN_PACE_NEED(width, disp) (7 * (width) + 4 * (disp) + `GSN_PACE_MARGIN)
`define GSN_PACE_CAP(width) (8 * (width) + 4 * `GSN_PACE_LINE_BLANK - `GSN_LAG_STEP)
`define GSN_PACE_CONST(width, disp) \
    ((`GSN_PACE_NEED(width, disp) < `GSN_PACE_CAP(width)) ? `GSN_PACE_NEED(width, disp) : \
    `GSN_PACE_CAP(width))

// Data-ready floor of a row past the source row of its cone. The census takes
// a pair only once its newest row is complete, and the pair then takes 4W. The
// margin over 4W + 4D covers the rest of the pipeline up to the pacer, and is
// calibrated on the pacing tests.
`define GSN_PACE_FLOOR_MARGIN 384
`define GSN_PACE_FLOOR(width, disp) (4 * (width) + 4 * (disp) + `GSN_PACE_FLOOR_MARGIN)

// P is the shortest of a frame's first min(4, H - 1) line periods
`define GSN_PERIOD_LINES 4
`define GSN_PERIOD_ROWS(height) \
    (((height) > `GSN_PERIOD_LINES) ? `GSN_PERIOD_LINES : (height) - 1)

// Wrap-around order of two counters of one width: a comes before b when
// a - b, taken modulo 2^width, has its top bit set
`define GSN_WRAP_BEFORE(a, b, width) (|(((a) - (b)) >> ((width) - 1)))

// Active bank fields, one vector per bank
`define GSN_CFG_RECT_EN 0
`define GSN_CFG_TEMPORAL_EN 1
`define GSN_CFG_UNIQ_EN 2
`define GSN_CFG_LRC_EN 3
`define GSN_CFG_REFINE_EN 4
`define GSN_CFG_SUBPIX_EN 5
`define GSN_CFG_MAP_EN 6
`define GSN_CFG_PATH_EN 10:7
`define GSN_CFG_INPUT_BITS 14:11
`define GSN_CFG_P1 22:15
`define GSN_CFG_P2 30:23
`define GSN_CFG_EDGE_THR 42:31
`define GSN_CFG_OFFSET 54:43
`define GSN_CFG_UNIQUENESS 62:55
`define GSN_CFG_LRC_TOL 66:63
`define GSN_CFG_TEMPORAL_BONUS 72:67
`define GSN_CFG_TEMPORAL_LUMA_THR 80:73
`define GSN_CFG_ARM_THR 88:81
`define GSN_CFG_GRID_BASE_L 120:89
`define GSN_CFG_GRID_BASE_R 152:121
`define GSN_CFG_MAP_BASE 184:153
`define GSN_CFG_PREV_MAP_BASE 216:185
`define GSN_CFG_W 217

// Register offsets
`define GSN_REG_ID 12'h000
`define GSN_REG_SIZE 12'h004
`define GSN_REG_DISP 12'h008
`define GSN_REG_CTRL 12'h010
`define GSN_REG_ENABLE 12'h014
`define GSN_REG_INPUT_BITS 12'h018
`define GSN_REG_GRID_BASE_L 12'h020
`define GSN_REG_GRID_BASE_R 12'h024
`define GSN_REG_MAP_BASE 12'h028
`define GSN_REG_PREV_MAP_BASE 12'h02C
`define GSN_REG_P1 12'h030
`define GSN_REG_P2 12'h034
`define GSN_REG_EDGE_THRESHOLD 12'h038
`define GSN_REG_SEARCH_OFFSET 12'h03C
`define GSN_REG_UNIQUENESS 12'h040
`define GSN_REG_LRC_TOLERANCE 12'h044
`define GSN_REG_TEMPORAL_BONUS 12'h048
`define GSN_REG_TEMPORAL_LUMA_THRESHOLD 12'h04C
`define GSN_REG_ARM_THRESHOLD 12'h050
`define GSN_REG_IRQ_STATUS 12'h060
`define GSN_REG_IRQ_ENABLE 12'h064
`define GSN_REG_ERROR_STATUS 12'h068
`define GSN_REG_STATUS 12'h070
`define GSN_REG_FRAME_COUNT 12'h074
`define GSN_REG_MAX_ROW_LAG 12'h078
`define GSN_REG_GRID_UNDERRUNS 12'h07C
`define GSN_REG_PREV_UNDERRUNS 12'h080
`define GSN_REG_RUN_OVERFLOWS 12'h084
`define GSN_REG_MAP_DROPS 12'h088

`define GSN_ID_VALUE 32'h4753_4E01

// Error status bits
`define GSN_ERR_L_SHORT_LINE 0
`define GSN_ERR_L_LONG_LINE 1
`define GSN_ERR_L_SHORT_FRAME 2
`define GSN_ERR_L_LONG_FRAME 3
`define GSN_ERR_R_SHORT_LINE 4
`define GSN_ERR_R_LONG_LINE 5
`define GSN_ERR_R_SHORT_FRAME 6
`define GSN_ERR_R_LONG_FRAME 7
`define GSN_ERR_SOF_UNPAIRED 8
`define GSN_ERR_FRAME_SKIPPED 9
`define GSN_ERR_AXI_READ 10
`define GSN_ERR_AXI_WRITE 11
`define GSN_ERR_MAP_DROP 12
`define GSN_ERR_GRID_UNDERRUN 13
`define GSN_ERR_PREV_UNDERRUN 14
`define GSN_ERR_RUN_OVERFLOW 15
`define GSN_ERR_W 16

// AXI4 master
`define GSN_AXI_ADDR_W 32
`define GSN_AXI_DATA_W 128
`define GSN_AXI_STRB_W 16
`define GSN_AXI_ID_W 4
`define GSN_AXI_ID_MAP 4'd0
`define GSN_AXI_ID_GRID_L 4'd1
`define GSN_AXI_ID_GRID_R 4'd2
`define GSN_AXI_ID_PREV 4'd3
`define GSN_AXI_BURST_BEATS 4
`define GSN_AXI_MAX_READS 16
`define GSN_AXI_GRID_READS 3
`define GSN_AXI_GRID_EYE_READS 2
`define GSN_AXI_PREV_READS 13

// Read clients of gsn_dma, one bit each in the client vectors
`define GSN_RD_CLIENTS 3
`define GSN_RD_GRID_L 0
`define GSN_RD_GRID_R 1
`define GSN_RD_PREV 2
`define GSN_RD_BEAT_W 2

// APB4
`define GSN_APB_ADDR_W 12

`endif
