/* ============================================================================
 * pag_regs.h : Pagosa-AE register map
 * ============================================================================ */

#ifndef PAG_REGS_H
#define PAG_REGS_H

/* ---------------------------------------------------------------------------
 * Identification and control
 * ------------------------------------------------------------------------- */
#define PAG_ID                    0x000u
#define PAG_VERSION               0x004u
#define PAG_CTRL                  0x008u
#define PAG_COMMAND               0x00Cu
#define PAG_STATUS                0x010u
#define PAG_BANK_COUNT            0x014u
#define PAG_IDLE_TIMEOUT          0x018u
#define PAG_FLUSH_TIMEOUT         0x01Cu
#define PAG_WDOG_LIMIT            0x020u

#define PAG_ID_VALUE              0x50414145u
#define PAG_VERSION_LATENT        (1u << 0)
#define PAG_VERSION_RAD_HARD      (1u << 1)
#define PAG_VERSION_MAJOR_SHIFT   16

#define PAG_CTRL_WDOG_RESTART_EN  (1u << 0)
#define PAG_COMMAND_RESTART       (1u << 0)
#define PAG_COMMAND_SWAP          (1u << 1)

#define PAG_STATUS_ACTIVE_BANK    (1u << 0)
#define PAG_STATUS_FRAME_OPEN     (1u << 1)
#define PAG_STATUS_RESTART_BUSY   (1u << 2)
#define PAG_STATUS_SWAP_PENDING   (1u << 3)
#define PAG_STATUS_BANK0_ERROR    (1u << 4)
#define PAG_STATUS_BANK1_ERROR    (1u << 5)
#define PAG_STATUS_OCCUPANCY(v)   (((v) >> 16) & 0xFFFu)

#define PAG_BANK_COUNT_BANK0(v)   ((v) & 0xFu)
#define PAG_BANK_COUNT_BANK1(v)   (((v) >> 8) & 0xFu)

#define PAG_IDLE_TIMEOUT_MASK     0x00FFFFFFu
#define PAG_FLUSH_TIMEOUT_MASK    0x0000FFFFu
#define PAG_WDOG_LIMIT_MASK       0x00FFFFFFu

/* reset values; the watchdog restart is armed from reset */
#define PAG_CTRL_RESET            PAG_CTRL_WDOG_RESTART_EN
#define PAG_IDLE_TIMEOUT_RESET    0x00004000u
#define PAG_FLUSH_TIMEOUT_RESET   0x00000800u
#define PAG_WDOG_LIMIT_RESET      0x00010000u

/* a lower limit can restart the block in legal operation */
#define PAG_WDOG_LIMIT_MIN        700u

/* ---------------------------------------------------------------------------
 * Frame configuration, shadow and active
 * ------------------------------------------------------------------------- */
#define PAG_SH_ROI                0x040u
#define PAG_SH_CODING             0x044u
#define PAG_SH_RC_T12             0x048u
#define PAG_SH_RC_T34             0x04Cu
#define PAG_SH_RC_T56             0x050u
#define PAG_SH_RC_T7              0x054u
#define PAG_ACT_ROI               0x060u
#define PAG_ACT_CODING            0x064u
#define PAG_ACT_RC_T12            0x068u
#define PAG_ACT_RC_T34            0x06Cu
#define PAG_ACT_RC_T56            0x070u
#define PAG_ACT_RC_T7             0x074u

#define PAG_ROI(width, height)    (((unsigned)(height) << 16) | (unsigned)(width))
#define PAG_RC_PAIR(low, high)    (((unsigned)(high) << 16) | (unsigned)(low))
#define PAG_CODING_E(v)           ((v) & 0x3u)

/* ---------------------------------------------------------------------------
 * Weight sets
 * ------------------------------------------------------------------------- */
#define PAG_SH_W_SHIFT0           0x100u
#define PAG_SH_W_SHIFT1           0x104u
#define PAG_SH_W_DEC_SHIFT        0x108u
#define PAG_SH_W_SET_ID           0x10Cu
#define PAG_SH_W_CRC              0x110u
#define PAG_ACT_W_SHIFT0          0x120u
#define PAG_ACT_W_SHIFT1          0x124u
#define PAG_ACT_W_DEC_SHIFT       0x128u
#define PAG_ACT_W_SET_ID          0x12Cu
#define PAG_ACT_W_CRC             0x130u
#define PAG_SH_WEIGHT(j)          (0x400u + 4u * (unsigned)(j))
#define PAG_ACT_WEIGHT(j)         (0x800u + 4u * (unsigned)(j))
#define PAG_WEIGHT_WORDS          256u

/* word j holds weights 4(j % 16) .. 4(j % 16) + 3 of latent j / 16 */
#define PAG_WEIGHT_WORD(k, i)     (16u * (unsigned)(k) + (unsigned)(i) / 4u)

/* shift of latent k in SHIFT0 (k < 8) or SHIFT1 (k >= 8) */
#define PAG_W_SHIFT(word, k)      (((word) >> (4u * ((unsigned)(k) % 8u))) & 0xFu)
#define PAG_W_DEC_SHIFT_MASK      0xFu
#define PAG_W_SET_ID_MASK         0xFFu

/* ---------------------------------------------------------------------------
 * Alarm
 * ------------------------------------------------------------------------- */
#define PAG_IRQ_STATUS            0x180u
#define PAG_IRQ_MASK              0x184u

#define PAG_IRQ_INPUT_ERROR       (1u << 0)
#define PAG_IRQ_MEM_UNCORRECTABLE (1u << 1)
#define PAG_IRQ_WATCHDOG          (1u << 2)
#define PAG_IRQ_DEGRADED          (1u << 3)
#define PAG_IRQ_LOG_OVERFLOW      (1u << 4)
#define PAG_IRQ_RESTART_DONE      (1u << 5)
#define PAG_IRQ_SEU_CORRECTED     (1u << 6)

/* ---------------------------------------------------------------------------
 * Counters
 * ------------------------------------------------------------------------- */
#define PAG_COUNTER(n)            (0x200u + 4u * (unsigned)(n))
#define PAG_COUNTER_CLEAR         0x280u
#define PAG_COUNTER_CLEAR_ALL     (1u << 0)

#define PAG_CNT_ROW_CRC_ERRORS       0
#define PAG_CNT_ROW_LENGTH_ERRORS    1
#define PAG_CNT_ROW_INDEX_ERRORS     2
#define PAG_CNT_MISSING_ROWS         3
#define PAG_CNT_FRAME_GAPS           4
#define PAG_CNT_TRUNCATED_FRAMES     5
#define PAG_CNT_TRAILER_MISMATCHES   6
#define PAG_CNT_DROPPED_BEATS        7
#define PAG_CNT_SATURATED_PIXELS     8
#define PAG_CNT_FRAMES_IN            9
#define PAG_CNT_FRAMES_OUT           10
#define PAG_CNT_MISSING_SLICES       11
#define PAG_CNT_DEGRADED_SLICES      12
#define PAG_CNT_FORCED_INTRA_BLOCKS  13
#define PAG_CNT_SUBSTITUTED_BLOCKS   14
#define PAG_CNT_LB_CORRECTED         15
#define PAG_CNT_LB_UNCORRECTABLE     16
#define PAG_CNT_REF_CORRECTED        17
#define PAG_CNT_REF_UNCORRECTABLE    18
#define PAG_CNT_OB_CORRECTED         19
#define PAG_CNT_OB_UNCORRECTABLE     20
#define PAG_CNT_TMR_CORRECTIONS      21
#define PAG_CNT_PACKETS              22
#define PAG_CNT_IDLE_WORDS           23
#define PAG_CNT_IN_STALL_CYCLES      24
#define PAG_CNT_OUT_STALL_CYCLES     25
#define PAG_CNT_RESTARTS             26
#define PAG_CNT_WATCHDOG_EXPIRIES    27
#define PAG_CNT_CF_CORRECTED         28
#define PAG_CNT_CF_UNCORRECTABLE     29
#define PAG_NUM_COUNTERS             30

/* ---------------------------------------------------------------------------
 * Error log
 * ------------------------------------------------------------------------- */
#define PAG_LOG_WORD0(n)          (0x300u + 8u * (unsigned)(n))
#define PAG_LOG_WORD1(n)          (0x304u + 8u * (unsigned)(n))
#define PAG_LOG_STATUS            0x380u
#define PAG_LOG_CLEAR             0x384u
#define PAG_LOG_CLEAR_ALL         (1u << 0)
#define PAG_LOG_ENTRIES           16u

#define PAG_LOG_CODE(word0)       (((word0) >> 24) & 0xFFu)
#define PAG_LOG_DETAIL(word0)     ((word0) & 0xFFFFFFu)
#define PAG_LOG_COUNT(status)     ((status) & 0x1Fu)
#define PAG_LOG_OVERFLOW          (1u << 8)

/* block of codes 0x07, 0x08 and 0x0D, line mask of 0x07 and 0x0D */
#define PAG_LOG_BLOCK_ROW(detail) ((detail) & 0x1Fu)
#define PAG_LOG_BLOCK_COL(detail) (((detail) >> 5) & 0x1Fu)
#define PAG_LOG_LINES(detail)     (((detail) >> 10) & 0xFFu)

#define PAG_LOG_ROW_CRC           0x01u
#define PAG_LOG_ROW_LENGTH        0x02u
#define PAG_LOG_ROW_INDEX         0x03u
#define PAG_LOG_TRUNCATED         0x04u
#define PAG_LOG_FRAME_GAP         0x05u
#define PAG_LOG_TRAILER_MISMATCH  0x06u
#define PAG_LOG_LB_UNCORRECTABLE  0x07u
#define PAG_LOG_REF_UNCORRECTABLE 0x08u
#define PAG_LOG_OB_UNCORRECTABLE  0x09u
#define PAG_LOG_WATCHDOG          0x0Au
#define PAG_LOG_RESTART           0x0Bu
#define PAG_LOG_REG_PARITY        0x0Cu
#define PAG_LOG_CF_UNCORRECTABLE  0x0Du

#endif /* PAG_REGS_H */
