// ============================================================================
// pag_mon_pkg.sv : monitor widths and log sources
// ============================================================================

package pag_mon_pkg;

  import pag_pkg::*;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  localparam int INC_W = 4;  // events per counter per cycle, 0 to 15
  localparam int COUNTER_INDEX_W = $clog2(NUM_COUNTERS);

  // --------------------------------------------------------------------------
  // Register decode
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic irq_status;
    logic irq_mask;
    logic counter;
    logic counter_clear;
    logic log;
    logic log_status;
    logic log_clear;
  } mon_sel_t;

  // --------------------------------------------------------------------------
  // Error log
  // --------------------------------------------------------------------------
  localparam int LOG_INDEX_W = $clog2(LOG_ENTRIES);
  localparam int LOG_COUNT_W = $clog2(LOG_ENTRIES + 1);

  // requesters, the order only breaks ties between equal codes
  localparam int LOG_SRC_INGEST = 0;
  localparam int LOG_SRC_BLOCKSCAN = 1;
  localparam int LOG_SRC_REFSTORE = 2;
  localparam int LOG_SRC_LINK = 3;
  localparam int LOG_SRC_WATCHDOG = 4;
  localparam int LOG_SRC_SEQ = 5;
  localparam int LOG_SRC_PARITY = 6;
  localparam int LOG_SRC_BCODE = 7;
  localparam int LOG_SRC_MODE = 8;
  localparam int LOG_SOURCES = 9;

  // selection tree over the requesters, unused leaves idle
  localparam int LOG_TREE_LEVELS = $clog2(LOG_SOURCES);
  localparam int LOG_TREE_SLOTS = 1 << LOG_TREE_LEVELS;

  typedef struct packed {
    logic                   overflow;
    logic [LOG_COUNT_W-1:0] count;
  } log_status_t;

endpackage
