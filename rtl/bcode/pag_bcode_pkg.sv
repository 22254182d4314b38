// ============================================================================
// pag_bcode_pkg.sv : coder widths, pipeline records and word builder
// ============================================================================

package pag_bcode_pkg;

  import pag_pkg::*;

  // verilog_format: off
  // --------------------------------------------------------------------------
  // Input FIFO
  // --------------------------------------------------------------------------
  localparam int SLOT_W         = $clog2(CODER_SLOTS);
  localparam int PTR_W          = SLOT_W + 1;              // slot and wrap bit
  localparam int COUNT_W        = $clog2(CODER_FIFO + 1);
  localparam int QUIET_W        = $clog2(DRAIN_QUIET + 1);
  localparam int LINE_ADDR_W    = SLOT_W + LINE_IDX_W;
  localparam int LINE_DEPTH     = CODER_SLOTS * BLK_DIM;
  localparam int LINE_DATA_W    = LINE_PIX * RES_W;        // 88

  // --------------------------------------------------------------------------
  // Code words
  // --------------------------------------------------------------------------
  localparam int K_W            = 12;                      // unsigned word index
  localparam int UB_WORD_W      = 2 * K_W;
  localparam int UB_LEN_W       = 5;
  localparam int RUN_W          = BCOUNT_W;                // 1 to 32 blocks
  localparam int PAIRS_PER_LINE = LINE_PIX / 2;

  // a signed value of RES_W bits maps to an index below 2^RES_W
  localparam int VALUE_WORD_W   = 2 * RES_W;               // 22
  localparam int RANK_WORD_W    = 12;
  localparam int ESCAPE_LEN     = 8;
  localparam logic [ESCAPE_LEN-1:0] ESCAPE_WORD = 8'b1011_1101;  // rank 21
  localparam int PAIR_W         = ESCAPE_LEN + 2 * VALUE_WORD_W;  // 52
  localparam int PAIR_LEN_W     = 6;
  localparam int BODY_W         = PAIRS_PER_LINE * PAIR_W;        // 208
  localparam int BODY_LEN_W     = 8;

  // header words, skip run word, mode word and substitution mask
  localparam int FRAME_HDR_WORDS = 4;
  localparam int HEAD_W         = FRAME_HDR_WORDS * WORD_W;      // 128
  localparam int HEAD_LEN_W     = 8;
  localparam logic [3:0] SKIP_MODE_WORD = 4'b1000;               // ub(2)
  localparam int RUN_WORD_W     = 4 + 2 * RUN_W;                 // 16
  localparam int MODE_WORD_W    = 6;                             // ub(7)
  localparam int MASK_WORD_W    = 2 * BLK_DIM;                   // 16
  localparam int MODE_MASK_W    = MODE_WORD_W + MASK_WORD_W;     // 22
  localparam int SMALL_LEN_W    = 5;

  // what may precede the values of one line: slice header, run, mode, mask
  localparam int LEAD_W         = WORD_W + RUN_WORD_W + MODE_MASK_W;  // 70
  localparam int PREFIX_W       = (HEAD_W > LEAD_W) ? HEAD_W : LEAD_W;
  localparam int PREFIX_LEN_W   = 8;
  localparam int SEG_W          = (HEAD_W > LEAD_W + BODY_W) ? HEAD_W : LEAD_W + BODY_W;  // 278
  localparam int SEG_LEN_W      = $clog2(SEG_W + 1);

  // --------------------------------------------------------------------------
  // Bit accumulator
  // --------------------------------------------------------------------------
  // A segment is refused only while the words already held fill the output
  // ports, so SEG_W plus one partial word is enough.
  localparam int ACC_WORDS      = (SEG_W + 2 * WORD_W - 1) / WORD_W;  // 10
  localparam int ACC_W          = ACC_WORDS * WORD_W;                 // 320
  localparam int FILL_W         = $clog2(ACC_W + 1);
  localparam int PLACE_W        = $clog2(ACC_W + WORD_W + SEG_W);     // fill plus a segment
  localparam int ACC_WORD_IDX_W = $clog2(ACC_WORDS + 1);
  localparam int OUT_COUNT_W    = 3;

  // --------------------------------------------------------------------------
  // Value bounds
  // --------------------------------------------------------------------------
  localparam value_t VALUE_MAX  = value_t'(IDX_MAX);
  localparam value_t VALUE_MIN  = -value_t'(IDX_MAX);
  localparam value_t LATENT_MAX = value_t'((1 << (LATENT_W - 1)) - 1);
  localparam value_t LATENT_MIN = -value_t'(1 << (LATENT_W - 1));
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Pipeline records
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    HEAD_NONE  = 2'd0,
    HEAD_SLICE = 2'd1,
    HEAD_FRAME = 2'd2,
    HEAD_END   = 2'd3
  } head_e;

  // one beat of a record, issued by the walker
  typedef struct packed {
    logic                valid;
    head_e               head;
    logic [TAG_W-1:0]    tag;
    logic [BCOORD_W-1:0] brow;
    logic [LEVEL_W-1:0]  level;
    logic                missing;
    logic                owed;
    logic [BLK_DIM-1:0]  bad_rows;
    logic                truncated;
    logic                aborted;
    logic                norm_flag;
    logic                norm_unmeasured;
    logic [RUN_W-1:0]    run;              // skip run closed here, 0 for none
    logic                mode_word;
    mode_e               mode;
    logic [BLK_DIM-1:0]  subst_lines;
    logic                values;           // a value line follows
    logic                latent;           // single signed words, no pairs
    logic                pad;              // pad to the word boundary after
  } beat_t;

  // segment handling, carried to the packer
  typedef struct packed {
    logic             align;      // start on a word boundary
    logic             pad;
    logic             hdr_start;
    logic             frame_end;
    logic             flagged;    // end-of-frame word with the latent-norm flag
    logic [TAG_W-1:0] tag;
    logic             missing;
    logic             degraded;
  } seg_ctl_t;

  typedef struct packed {
    logic                   valid;
    logic [HEAD_W-1:0]      head;
    logic [HEAD_LEN_W-1:0]  head_len;
    logic [RUN_WORD_W-1:0]  run;
    logic [SMALL_LEN_W-1:0] run_len;
    logic [MODE_MASK_W-1:0] mode_mask;
    logic [SMALL_LEN_W-1:0] mode_mask_len;
    logic                   values;
    logic                   latent;
    value_line_t            line;
    seg_ctl_t               ctl;
  } words_t;

  // code words of one line before the pairs are joined
  typedef struct packed {
    logic                    split;      // escape or latent, a and b words
    logic                    escape;
    logic [RANK_WORD_W-1:0]  rank_word;
    logic [UB_LEN_W-1:0]     rank_len;
    logic [VALUE_WORD_W-1:0] a_word;
    logic [UB_LEN_W-1:0]     a_len;
    logic [VALUE_WORD_W-1:0] b_word;
    logic [UB_LEN_W-1:0]     b_len;
  } pair_parts_t;

  typedef struct packed {
    logic                             valid;
    logic [PREFIX_W-1:0]              prefix;
    logic [PREFIX_LEN_W-1:0]          prefix_len;
    pair_parts_t [PAIRS_PER_LINE-1:0] pair;
    seg_ctl_t                         ctl;
  } parts_t;

  typedef struct packed {
    logic                                      valid;
    logic [PREFIX_W-1:0]                       prefix;
    logic [PREFIX_LEN_W-1:0]                   prefix_len;
    logic [PAIRS_PER_LINE-1:0][PAIR_W-1:0]     pair;
    logic [PAIRS_PER_LINE-1:0][PAIR_LEN_W-1:0] pair_len;
    seg_ctl_t                                  ctl;
  } pairs_t;

  typedef struct packed {
    logic                    valid;
    logic [PREFIX_W-1:0]     prefix;
    logic [PREFIX_LEN_W-1:0] prefix_len;
    logic [BODY_W-1:0]       body;
    logic [BODY_LEN_W-1:0]   body_len;
    seg_ctl_t                ctl;
  } body_t;

  // right-aligned bits of one segment, first bit at bit len-1
  typedef struct packed {
    logic                 valid;
    logic [SEG_W-1:0]     bits;
    logic [SEG_LEN_W-1:0] len;
    seg_ctl_t             ctl;
  } seg_t;

  // --------------------------------------------------------------------------
  // Unsigned B-Code word of k, right-aligned
  // --------------------------------------------------------------------------
  // Pair i from the right holds information bit i of k + 2 and, left of it,
  // a continuation bit that is 1 for every pair but the last (i = 0).
  function automatic logic [UB_WORD_W-1:0] ub_word(input logic [K_W-1:0] k);
    logic [        K_W:0] k2;
    logic [ UB_LEN_W-1:0] len;
    logic [UB_WORD_W-1:0] word;
    k2   = {1'b0, k} + (K_W + 1)'(2);
    len  = ub_len(k);
    word = '0;
    for (int i = 0; i < K_W; i++) begin
      if (UB_LEN_W'(2 * i) < len) begin
        word[2*i]   = k2[i];
        word[2*i+1] = (i != 0);
      end
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Value clamped to the range of its mode
  // --------------------------------------------------------------------------
  function automatic value_t bound_value(input value_t value, input logic latent);
    value_t low;
    value_t high;
    low  = latent ? LATENT_MIN : VALUE_MIN;
    high = latent ? LATENT_MAX : VALUE_MAX;
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

endpackage
