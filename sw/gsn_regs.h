/* Gossan-SGM register map */

#ifndef GSN_REGS_H
#define GSN_REGS_H

#include <stdint.h>

#define GSN_ID 0x000u
#define GSN_SIZE 0x004u
#define GSN_DISP 0x008u
#define GSN_CTRL 0x010u
#define GSN_ENABLE 0x014u
#define GSN_INPUT_BITS 0x018u
#define GSN_GRID_BASE_L 0x020u
#define GSN_GRID_BASE_R 0x024u
#define GSN_MAP_BASE 0x028u
#define GSN_PREV_MAP_BASE 0x02Cu
#define GSN_P1 0x030u
#define GSN_P2 0x034u
#define GSN_EDGE_THRESHOLD 0x038u
#define GSN_SEARCH_OFFSET 0x03Cu
#define GSN_UNIQUENESS 0x040u
#define GSN_LRC_TOLERANCE 0x044u
#define GSN_TEMPORAL_BONUS 0x048u
#define GSN_TEMPORAL_LUMA_THRESHOLD 0x04Cu
#define GSN_ARM_THRESHOLD 0x050u
#define GSN_IRQ_STATUS 0x060u
#define GSN_IRQ_ENABLE 0x064u
#define GSN_ERROR_STATUS 0x068u
#define GSN_STATUS 0x070u
#define GSN_FRAME_COUNT 0x074u
#define GSN_MAX_ROW_LAG 0x078u
#define GSN_GRID_UNDERRUNS 0x07Cu
#define GSN_PREV_UNDERRUNS 0x080u
#define GSN_RUN_OVERFLOWS 0x084u
#define GSN_MAP_DROPS 0x088u

#define GSN_ID_VALUE 0x47534E01u

/* CTRL: a write with GO set commits the shadow registers */
#define GSN_CTRL_GO (1u << 0)

/* ENABLE */
#define GSN_ENABLE_RECT (1u << 0)
#define GSN_ENABLE_TEMPORAL (1u << 1)
#define GSN_ENABLE_UNIQ (1u << 2)
#define GSN_ENABLE_LRC (1u << 3)
#define GSN_ENABLE_REFINE (1u << 4)
#define GSN_ENABLE_SUBPIX (1u << 5)
#define GSN_ENABLE_MAP (1u << 6)
#define GSN_ENABLE_PATH_SHIFT 8u
#define GSN_ENABLE_PATH_MASK (0xFu << GSN_ENABLE_PATH_SHIFT)
#define GSN_PATH_LEFT (1u << 0)
#define GSN_PATH_UPLEFT (1u << 1)
#define GSN_PATH_UP (1u << 2)
#define GSN_PATH_UPRIGHT (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define GSN_IRQ_DONE (1u << 0)
#define GSN_IRQ_ERROR (1u << 1)

/* ERROR_STATUS */
#define GSN_ERR_L_SHORT_LINE (1u << 0)
#define GSN_ERR_L_LONG_LINE (1u << 1)
#define GSN_ERR_L_SHORT_FRAME (1u << 2)
#define GSN_ERR_L_LONG_FRAME (1u << 3)
#define GSN_ERR_R_SHORT_LINE (1u << 4)
#define GSN_ERR_R_LONG_LINE (1u << 5)
#define GSN_ERR_R_SHORT_FRAME (1u << 6)
#define GSN_ERR_R_LONG_FRAME (1u << 7)
#define GSN_ERR_SOF_UNPAIRED (1u << 8)
#define GSN_ERR_FRAME_SKIPPED (1u << 9)
#define GSN_ERR_AXI_READ (1u << 10)
#define GSN_ERR_AXI_WRITE (1u << 11)
#define GSN_ERR_MAP_DROP (1u << 12)
#define GSN_ERR_GRID_UNDERRUN (1u << 13)
#define GSN_ERR_PREV_UNDERRUN (1u << 14)
#define GSN_ERR_RUN_OVERFLOW (1u << 15)

/* STATUS */
#define GSN_STATUS_GO (1u << 0)
#define GSN_STATUS_BUSY (1u << 1)
#define GSN_STATUS_FRAMES_SHIFT 2u
#define GSN_STATUS_FRAMES_MASK (3u << GSN_STATUS_FRAMES_SHIFT)

/* Output and map word */
#define GSN_WORD_DISP(w) ((uint16_t)((w) & 0xFFFFu))
#define GSN_WORD_CONF(w) ((uint8_t)(((w) >> 16) & 0xFFu))
#define GSN_WORD_LUMA(w) ((uint8_t)(((w) >> 24) & 0xFFu))
#define GSN_DISP_INVALID 0xFFFFu

/* Map pitch in bytes for a frame of width w */
#define GSN_MAP_PITCH(w) ((((uint32_t)(w) * 4u) + 63u) & ~63u)

#endif
