// ============================================================================
// pag_model_regs.c : software register header seen by the testbench
// ============================================================================

#include <string.h>

#include "../../sw/pag_regs.h"
#include "pag_model.h"

typedef struct {
  const char* name;
  long long   value;
} header_value;

// Function-like macros are taken at both ends of their range.
static const header_value header_values[] = {
  // identification and control
  {"ID",                      PAG_ID},
  {"VERSION",                 PAG_VERSION},
  {"CTRL",                    PAG_CTRL},
  {"COMMAND",                 PAG_COMMAND},
  {"STATUS",                  PAG_STATUS},
  {"BANK_COUNT",              PAG_BANK_COUNT},
  {"IDLE_TIMEOUT",            PAG_IDLE_TIMEOUT},
  {"FLUSH_TIMEOUT",           PAG_FLUSH_TIMEOUT},
  {"WDOG_LIMIT",              PAG_WDOG_LIMIT},
  {"ID_VALUE",                PAG_ID_VALUE},
  {"VERSION_LATENT",          PAG_VERSION_LATENT},
  {"VERSION_RAD_HARD",        PAG_VERSION_RAD_HARD},
  {"VERSION_MAJOR_SHIFT",     PAG_VERSION_MAJOR_SHIFT},
  {"CTRL_WDOG_RESTART_EN",    PAG_CTRL_WDOG_RESTART_EN},
  {"COMMAND_RESTART",         PAG_COMMAND_RESTART},
  {"COMMAND_SWAP",            PAG_COMMAND_SWAP},
  {"STATUS_ACTIVE_BANK",      PAG_STATUS_ACTIVE_BANK},
  {"STATUS_FRAME_OPEN",       PAG_STATUS_FRAME_OPEN},
  {"STATUS_RESTART_BUSY",     PAG_STATUS_RESTART_BUSY},
  {"STATUS_SWAP_PENDING",     PAG_STATUS_SWAP_PENDING},
  {"STATUS_BANK0_ERROR",      PAG_STATUS_BANK0_ERROR},
  {"STATUS_BANK1_ERROR",      PAG_STATUS_BANK1_ERROR},
  {"STATUS_OCCUPANCY",        PAG_STATUS_OCCUPANCY(0xFFFFFFFFu)},
  {"BANK_COUNT_BANK0",        PAG_BANK_COUNT_BANK0(0xFFFFFFFFu)},
  {"BANK_COUNT_BANK1",        PAG_BANK_COUNT_BANK1(0xFFFFFFFFu)},
  {"IDLE_TIMEOUT_MASK",       PAG_IDLE_TIMEOUT_MASK},
  {"FLUSH_TIMEOUT_MASK",      PAG_FLUSH_TIMEOUT_MASK},
  {"WDOG_LIMIT_MASK",         PAG_WDOG_LIMIT_MASK},
  {"CTRL_RESET",              PAG_CTRL_RESET},
  {"IDLE_TIMEOUT_RESET",      PAG_IDLE_TIMEOUT_RESET},
  {"FLUSH_TIMEOUT_RESET",     PAG_FLUSH_TIMEOUT_RESET},
  {"WDOG_LIMIT_RESET",        PAG_WDOG_LIMIT_RESET},
  {"WDOG_LIMIT_MIN",          PAG_WDOG_LIMIT_MIN},

  // frame configuration
  {"SH_ROI",                  PAG_SH_ROI},
  {"SH_CODING",               PAG_SH_CODING},
  {"SH_RC_T12",               PAG_SH_RC_T12},
  {"SH_RC_T34",               PAG_SH_RC_T34},
  {"SH_RC_T56",               PAG_SH_RC_T56},
  {"SH_RC_T7",                PAG_SH_RC_T7},
  {"ACT_ROI",                 PAG_ACT_ROI},
  {"ACT_CODING",              PAG_ACT_CODING},
  {"ACT_RC_T12",              PAG_ACT_RC_T12},
  {"ACT_RC_T34",              PAG_ACT_RC_T34},
  {"ACT_RC_T56",              PAG_ACT_RC_T56},
  {"ACT_RC_T7",               PAG_ACT_RC_T7},
  {"ROI(24,16)",              PAG_ROI(24, 16)},
  {"RC_PAIR(1024,1280)",      PAG_RC_PAIR(1024, 1280)},
  {"CODING_E",                PAG_CODING_E(0xFFFFFFFFu)},

  // weight sets
  {"SH_W_SHIFT0",             PAG_SH_W_SHIFT0},
  {"SH_W_SHIFT1",             PAG_SH_W_SHIFT1},
  {"SH_W_DEC_SHIFT",          PAG_SH_W_DEC_SHIFT},
  {"SH_W_SET_ID",             PAG_SH_W_SET_ID},
  {"SH_W_CRC",                PAG_SH_W_CRC},
  {"ACT_W_SHIFT0",            PAG_ACT_W_SHIFT0},
  {"ACT_W_SHIFT1",            PAG_ACT_W_SHIFT1},
  {"ACT_W_DEC_SHIFT",         PAG_ACT_W_DEC_SHIFT},
  {"ACT_W_SET_ID",            PAG_ACT_W_SET_ID},
  {"ACT_W_CRC",               PAG_ACT_W_CRC},
  {"SH_WEIGHT(0)",            PAG_SH_WEIGHT(0)},
  {"SH_WEIGHT(255)",          PAG_SH_WEIGHT(255)},
  {"ACT_WEIGHT(0)",           PAG_ACT_WEIGHT(0)},
  {"ACT_WEIGHT(255)",         PAG_ACT_WEIGHT(255)},
  {"WEIGHT_WORDS",            PAG_WEIGHT_WORDS},
  {"WEIGHT_WORD(0,0)",        PAG_WEIGHT_WORD(0, 0)},
  {"WEIGHT_WORD(15,63)",      PAG_WEIGHT_WORD(15, 63)},
  {"W_SHIFT(0x87654321,2)",   PAG_W_SHIFT(0x87654321u, 2)},
  {"W_SHIFT(0x87654321,15)",  PAG_W_SHIFT(0x87654321u, 15)},
  {"W_DEC_SHIFT_MASK",        PAG_W_DEC_SHIFT_MASK},
  {"W_SET_ID_MASK",           PAG_W_SET_ID_MASK},

  // alarm
  {"IRQ_STATUS",              PAG_IRQ_STATUS},
  {"IRQ_MASK",                PAG_IRQ_MASK},
  {"IRQ_INPUT_ERROR",         PAG_IRQ_INPUT_ERROR},
  {"IRQ_MEM_UNCORRECTABLE",   PAG_IRQ_MEM_UNCORRECTABLE},
  {"IRQ_WATCHDOG",            PAG_IRQ_WATCHDOG},
  {"IRQ_DEGRADED",            PAG_IRQ_DEGRADED},
  {"IRQ_LOG_OVERFLOW",        PAG_IRQ_LOG_OVERFLOW},
  {"IRQ_RESTART_DONE",        PAG_IRQ_RESTART_DONE},
  {"IRQ_SEU_CORRECTED",       PAG_IRQ_SEU_CORRECTED},

  // counters
  {"COUNTER(0)",              PAG_COUNTER(0)},
  {"COUNTER(29)",             PAG_COUNTER(29)},
  {"COUNTER_CLEAR",           PAG_COUNTER_CLEAR},
  {"COUNTER_CLEAR_ALL",       PAG_COUNTER_CLEAR_ALL},
  {"CNT_ROW_CRC_ERRORS",      PAG_CNT_ROW_CRC_ERRORS},
  {"CNT_ROW_LENGTH_ERRORS",   PAG_CNT_ROW_LENGTH_ERRORS},
  {"CNT_ROW_INDEX_ERRORS",    PAG_CNT_ROW_INDEX_ERRORS},
  {"CNT_MISSING_ROWS",        PAG_CNT_MISSING_ROWS},
  {"CNT_FRAME_GAPS",          PAG_CNT_FRAME_GAPS},
  {"CNT_TRUNCATED_FRAMES",    PAG_CNT_TRUNCATED_FRAMES},
  {"CNT_TRAILER_MISMATCHES",  PAG_CNT_TRAILER_MISMATCHES},
  {"CNT_DROPPED_BEATS",       PAG_CNT_DROPPED_BEATS},
  {"CNT_SATURATED_PIXELS",    PAG_CNT_SATURATED_PIXELS},
  {"CNT_FRAMES_IN",           PAG_CNT_FRAMES_IN},
  {"CNT_FRAMES_OUT",          PAG_CNT_FRAMES_OUT},
  {"CNT_MISSING_SLICES",      PAG_CNT_MISSING_SLICES},
  {"CNT_DEGRADED_SLICES",     PAG_CNT_DEGRADED_SLICES},
  {"CNT_FORCED_INTRA_BLOCKS", PAG_CNT_FORCED_INTRA_BLOCKS},
  {"CNT_SUBSTITUTED_BLOCKS",  PAG_CNT_SUBSTITUTED_BLOCKS},
  {"CNT_LB_CORRECTED",        PAG_CNT_LB_CORRECTED},
  {"CNT_LB_UNCORRECTABLE",    PAG_CNT_LB_UNCORRECTABLE},
  {"CNT_REF_CORRECTED",       PAG_CNT_REF_CORRECTED},
  {"CNT_REF_UNCORRECTABLE",   PAG_CNT_REF_UNCORRECTABLE},
  {"CNT_OB_CORRECTED",        PAG_CNT_OB_CORRECTED},
  {"CNT_OB_UNCORRECTABLE",    PAG_CNT_OB_UNCORRECTABLE},
  {"CNT_TMR_CORRECTIONS",     PAG_CNT_TMR_CORRECTIONS},
  {"CNT_PACKETS",             PAG_CNT_PACKETS},
  {"CNT_IDLE_WORDS",          PAG_CNT_IDLE_WORDS},
  {"CNT_IN_STALL_CYCLES",     PAG_CNT_IN_STALL_CYCLES},
  {"CNT_OUT_STALL_CYCLES",    PAG_CNT_OUT_STALL_CYCLES},
  {"CNT_RESTARTS",            PAG_CNT_RESTARTS},
  {"CNT_WATCHDOG_EXPIRIES",   PAG_CNT_WATCHDOG_EXPIRIES},
  {"CNT_CF_CORRECTED",        PAG_CNT_CF_CORRECTED},
  {"CNT_CF_UNCORRECTABLE",    PAG_CNT_CF_UNCORRECTABLE},
  {"NUM_COUNTERS",            PAG_NUM_COUNTERS},

  // error log
  {"LOG_WORD0(0)",            PAG_LOG_WORD0(0)},
  {"LOG_WORD0(15)",           PAG_LOG_WORD0(15)},
  {"LOG_WORD1(0)",            PAG_LOG_WORD1(0)},
  {"LOG_WORD1(15)",           PAG_LOG_WORD1(15)},
  {"LOG_STATUS",              PAG_LOG_STATUS},
  {"LOG_CLEAR",               PAG_LOG_CLEAR},
  {"LOG_ENTRIES",             PAG_LOG_ENTRIES},
  {"LOG_CODE",                PAG_LOG_CODE(0xFFFFFFFFu)},
  {"LOG_DETAIL",              PAG_LOG_DETAIL(0xFFFFFFFFu)},
  {"LOG_COUNT",               PAG_LOG_COUNT(0xFFFFFFFFu)},
  {"LOG_OVERFLOW",            PAG_LOG_OVERFLOW},
  {"LOG_ROW_CRC",             PAG_LOG_ROW_CRC},
  {"LOG_ROW_LENGTH",          PAG_LOG_ROW_LENGTH},
  {"LOG_ROW_INDEX",           PAG_LOG_ROW_INDEX},
  {"LOG_TRUNCATED",           PAG_LOG_TRUNCATED},
  {"LOG_FRAME_GAP",           PAG_LOG_FRAME_GAP},
  {"LOG_TRAILER_MISMATCH",    PAG_LOG_TRAILER_MISMATCH},
  {"LOG_LB_UNCORRECTABLE",    PAG_LOG_LB_UNCORRECTABLE},
  {"LOG_REF_UNCORRECTABLE",   PAG_LOG_REF_UNCORRECTABLE},
  {"LOG_OB_UNCORRECTABLE",    PAG_LOG_OB_UNCORRECTABLE},
  {"LOG_WATCHDOG",            PAG_LOG_WATCHDOG},
  {"LOG_RESTART",             PAG_LOG_RESTART},
  {"LOG_REG_PARITY",          PAG_LOG_REG_PARITY},
  {"LOG_CF_UNCORRECTABLE",    PAG_LOG_CF_UNCORRECTABLE},
  {"LOG_BLOCK_ROW",           PAG_LOG_BLOCK_ROW(0xFFFFFFFFu)},
  {"LOG_BLOCK_COL",           PAG_LOG_BLOCK_COL(0xFFFFFFFFu)},
  {"LOG_LINES",               PAG_LOG_LINES(0xFFFFFFFFu)},
  {"LOG_CLEAR_ALL",           PAG_LOG_CLEAR_ALL},
};

// Value of the header symbol PAG_<name>, or -1 when the header has none.
long long pm_regs_value(const char* name) {
  for (size_t k = 0; k < sizeof header_values / sizeof header_values[0]; k++) {
    if (strcmp(header_values[k].name, name) == 0) return header_values[k].value;
  }
  return -1;
}
