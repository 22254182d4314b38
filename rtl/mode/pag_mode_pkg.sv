// ============================================================================
// pag_mode_pkg.sv : mode decision widths and slot context
// ============================================================================

package pag_mode_pkg;

  import pag_pkg::*;

  // --------------------------------------------------------------------------
  // Bit counts
  // --------------------------------------------------------------------------
  localparam int PAIRS_PER_LINE = LINE_PIX / 2;
  localparam int PAIR_LEN_W = 7;  // pair_len, at most 48
  localparam int LINE_BITS_W = 9;  // four pairs, at most 192
  localparam int BLOCK_BITS_W = 11;  // mode word and 32 pairs, at most 1,538
  localparam int SCALED_W = 18;  // 134 x 1,538
  localparam int MODE_WORD_BITS = 2;  // ub_len of mode 0 (INTRA) and 1 (RAW)
  localparam int LATENT_MODE_BITS = 4;  // ub_len of mode 3
  localparam int INTRA_WEIGHT = 128;
  localparam int RAW_WEIGHT = 134;

  // --------------------------------------------------------------------------
  // Slot schedule, in cycles after the record (cycle A)
  // --------------------------------------------------------------------------
  // Stages of pag_mode_values, then one reconstruction and one output stage
  // after it. The line ring spans the rest of the read to write-back latency,
  // so line r leaves it in cycle A+38+r.
  localparam int VALUES_STAGES = 3;
  localparam int RING_DEPTH = LAT_WB - LAT_READ - VALUES_STAGES - 2;
  localparam int RING_PTR_W = $clog2(RING_DEPTH);
  localparam int SLOT_SPAN = LAT_WB - 1;  // last cycle the record chain runs

  // --------------------------------------------------------------------------
  // Context of one record on its way to the coder
  // --------------------------------------------------------------------------
  typedef struct packed {
    sym_hdr_t hdr;         // mode and subst_lines set by the decision
    logic     abort_skip;  // SKIP without write-back
    logic     forced;      // coded INTRA by a forcing cause
    logic     norm_skip;   // block left out of the latent norm before step 5
  } slot_ctx_t;

  // --------------------------------------------------------------------------
  // Latent-norm statistics of the frame in flight
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                    measured;  // a block of the frame was measured
    logic [NORM_COUNT_W-1:0] count;     // C, outlying blocks
    logic [NORM_SUM_W-1:0]   total;     // S, sum of the norms
  } norm_acc_t;

  // --------------------------------------------------------------------------
  // Per-line tags of the counting pass
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic [LINE_IDX_W-1:0] line;
    logic                  skip_ok;  // every |d| of the line within the bound
    logic                  zeroed;   // line-buffer read error, line zero-filled
    logic                  ded;      // reference word uncorrectable
    logic                  poison;   // poison bit of the block, read with line 0
  } line_tag_t;

endpackage
