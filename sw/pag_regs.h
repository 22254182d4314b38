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
#define PAG_VERSION_MAJOR(v)      (((v) >> PAG_VERSION_MAJOR_SHIFT) & 0xFFFFu)
#define PAG_VERSION_MAJOR_VALUE   2u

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
#define PAG_VERSION_RESET         0x00020003u  /* LATENT=1, RAD_HARD=1 */

/* a lower limit can restart the block in legal operation */
#define PAG_WDOG_LIMIT_MIN        1200u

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
#define PAG_ROI_WIDTH(v)          ((v) & 0x1FFu)
#define PAG_ROI_HEIGHT(v)         (((v) >> 16) & 0x1FFu)
#define PAG_RC_PAIR(low, high)    (((unsigned)(high) << 16) | (unsigned)(low))
#define PAG_RC_LOW(v)             ((v) & 0xFFFu)
#define PAG_RC_HIGH(v)            (((v) >> 16) & 0xFFFu)
#define PAG_CODING_E(v)           ((v) & 0x3u)

/* reset values, shared by the active copies; SH_CODING reads 0 when LATENT=0 */
#define PAG_SH_ROI_RESET          0x01000100u
#define PAG_SH_CODING_RESET       0x00000001u
#define PAG_SH_RC_T12_RESET       0x05000400u
#define PAG_SH_RC_T34_RESET       0x068005C0u
#define PAG_SH_RC_T56_RESET       0x07800700u
#define PAG_SH_RC_T7_RESET        0x000007D0u

/* ---------------------------------------------------------------------------
 * Weight sets
 * ------------------------------------------------------------------------- */
#define PAG_SH_W_SHIFT(n)         (0x100u + 4u * (unsigned)(n))
#define PAG_SH_W_SET_ID           0x12Cu
#define PAG_SH_W_CRC              0x130u
#define PAG_SH_W_NORM_LIMITS      0x134u
#define PAG_ACT_W_SHIFT(n)        (0x140u + 4u * (unsigned)(n))
#define PAG_ACT_W_SET_ID          0x16Cu
#define PAG_ACT_W_CRC             0x170u
#define PAG_ACT_W_NORM_LIMITS     0x174u
#define PAG_SH_W1(j)              (0x0800u + 4u * (unsigned)(j))
#define PAG_ACT_W1(j)             (0x1000u + 4u * (unsigned)(j))
#define PAG_SH_W2(j)              (0x1800u + 4u * (unsigned)(j))
#define PAG_ACT_W2(j)             (0x1A00u + 4u * (unsigned)(j))

#define PAG_W1_WORDS              512u
#define PAG_W2_WORDS              128u
#define PAG_W_SHIFT_WORDS         11u
#define PAG_SET_WORDS             653u

/* bank indices of the words after W1 and W2, in CRC order */
#define PAG_W_SHIFT_INDEX(n)      (640u + (unsigned)(n))
#define PAG_W_SET_ID_INDEX        651u
#define PAG_W_NORM_LIMITS_INDEX   652u

/* word of W1[j][p] (hidden unit j, pixel p), byte p % 4 */
#define PAG_W1_WORD(j, p)         (16u * (unsigned)(j) + (unsigned)(p) / 4u)
/* word of W2[k][j] (latent k, hidden unit j), byte j % 4 */
#define PAG_W2_WORD(k, j)         (8u * (unsigned)(k) + (unsigned)(j) / 4u)

/* shift list: s1 of unit j, s2 of latent k, s3 of unit j, then t */
#define PAG_SHIFT_S1(j)           ((unsigned)(j))
#define PAG_SHIFT_S2(k)           (32u + (unsigned)(k))
#define PAG_SHIFT_S3(j)           (48u + (unsigned)(j))
#define PAG_SHIFT_T               80u
#define PAG_NUM_SHIFTS            81u
#define PAG_W_SHIFT_WORD(q)       ((unsigned)(q) / 8u)
#define PAG_W_SHIFT(word, q)      (((word) >> (4u * ((unsigned)(q) % 8u))) & 0xFu)
#define PAG_W_SET_ID_MASK         0xFFu

/* latent-norm limits word, 0 turns the flag off */
#define PAG_NORM_LIMITS(block, frame) (((unsigned)(frame) << 16) | (unsigned)(block))
#define PAG_NORM_BLOCK_LIMIT(v)   ((v) & 0xFFFu)
#define PAG_NORM_FRAME_LIMIT(v)   (((v) >> 16) & 0x7FFu)
#define PAG_NORM_LIMITS_MASK      0x07FF0FFFu

/* limits for the default set on the beamline workload at E = 1 */
#define PAG_NORM_BLOCK_LIMIT_RECOMMENDED 800u
#define PAG_NORM_FRAME_LIMIT_RECOMMENDED 16u

/* reset values of both banks, the default set */
#define PAG_W_SHIFT_RESET(n)      ((n) < 4 ? 0x99999999u : (n) == 10 ? 0x00000009u : 0u)
#define PAG_W_SET_ID_RESET        0x00000000u
#define PAG_W_NORM_LIMITS_RESET   0x00000000u
#define PAG_W_CRC_RESET           0x777778F5u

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
#define PAG_IRQ_NORM_FLAG         (1u << 7)
#define PAG_IRQ_ALL               0xFFu
#define PAG_IRQ_MASK_RESET        0x00000007u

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
#define PAG_CNT_SLICE_PARITY         30
#define PAG_CNT_NORM_FLAGGED_FRAMES  31
#define PAG_NUM_COUNTERS             32

/* ---------------------------------------------------------------------------
 * Latent-norm snapshot
 * ------------------------------------------------------------------------- */
/* a read of NORM_SNAP_COUNT latches the other two words */
#define PAG_NORM_SNAP_COUNT       0x190u
#define PAG_NORM_SNAP_SUM         0x194u
#define PAG_NORM_SNAP_FRAME       0x198u

#define PAG_NORM_SNAP_C(v)        ((v) & 0x7FFu)
#define PAG_NORM_SNAP_FLAG        (1u << 16)
#define PAG_NORM_SNAP_VALID       (1u << 31)
#define PAG_NORM_SNAP_S(v)        ((v) & 0x3FFFFFu)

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

/* row of codes 0x01 to 0x03, beats of 0x02, index of 0x03 */
#define PAG_LOG_ROW(detail)       ((detail) & 0xFFu)
#define PAG_LOG_BEATS(detail)     (((detail) >> 8) & 0xFFFFu)
#define PAG_LOG_INDEX(detail)     (((detail) >> 8) & 0xFFu)

/* rows completed and closing event of code 0x04 */
#define PAG_LOG_ROWS_DONE(detail) ((detail) & 0x1FFu)
#define PAG_LOG_CLOSE(detail)     (((detail) >> 9) & 0x7u)
#define PAG_LOG_CLOSE_HEADER      1u
#define PAG_LOG_CLOSE_IDLE        2u
#define PAG_LOG_CLOSE_TRAILER     3u

/* buffer address of code 0x09, watchdog start of code 0x0B */
#define PAG_LOG_OB_ADDRESS(detail) ((detail) & 0x7FFu)
#define PAG_LOG_BY_WATCHDOG       (1u << 0)

/* block of codes 0x07, 0x08, 0x0D and 0x0E, line mask of 0x07 and 0x0D,
 * slice sides of 0x0E */
#define PAG_LOG_BLOCK_ROW(detail) ((detail) & 0x1Fu)
#define PAG_LOG_BLOCK_COL(detail) (((detail) >> 5) & 0x1Fu)
#define PAG_LOG_LINES(detail)     (((detail) >> 10) & 0xFFu)
#define PAG_LOG_SLICE_ENC         (1u << 10)
#define PAG_LOG_SLICE_DEC         (1u << 11)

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
#define PAG_LOG_SLICE_PARITY      0x0Eu

/* ---------------------------------------------------------------------------
 * End-of-frame word of the coded stream
 * ------------------------------------------------------------------------- */
#define PAG_EOF_TAG(w)            (((w) >> 24) & 0xFFu)
#define PAG_EOF_TAG_VALUE         0xE0u
#define PAG_EOF_NOT_MEASURED      (1u << 19)
#define PAG_EOF_NORM_FLAG         (1u << 18)
#define PAG_EOF_ABORTED           (1u << 17)
#define PAG_EOF_TRUNCATED         (1u << 16)
#define PAG_EOF_FRAME(w)          ((w) & 0xFFFFu)

#endif /* PAG_REGS_H */
