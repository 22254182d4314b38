// ============================================================================
// pag_pkg.sv : shared widths, types and constants
// ============================================================================

package pag_pkg;

  // verilog_format: off
  // --------------------------------------------------------------------------
  // Picture and block geometry
  // --------------------------------------------------------------------------
  localparam int PIX_W          = 12;  // pixel after saturation
  localparam int CONT_W         = 16;  // input container
  localparam int IDX_W          = 10;  // companded index
  localparam int IDX_MAX        = 767;
  localparam int RES_W          = 11;  // signed residual or stream value
  localparam int LINE_PIX       = 8;
  localparam int LINE_W         = LINE_PIX * IDX_W;  // 80
  localparam int BLK_DIM        = 8;
  localparam int MAX_BLOCKS     = 32;  // per row and per column
  localparam int BCOORD_W       = 5;
  localparam int BCOUNT_W       = 6;   // 1 to 32 blocks
  localparam int ROW_W          = 8;   // 0 to 255
  localparam int LINE_IDX_W     = 3;

  // --------------------------------------------------------------------------
  // Input stream
  // --------------------------------------------------------------------------
  localparam int S_DATA_W       = 128;
  localparam int S_USER_W       = 2;
  localparam int FRAME_NUM_W    = 32;
  localparam int TIMESTAMP_W    = 48;

  typedef enum logic [S_USER_W-1:0] {
    BEAT_DATA    = 2'd0,
    BEAT_HEADER  = 2'd1,
    BEAT_ROW_END = 2'd2,
    BEAT_TRAILER = 2'd3
  } beat_kind_e;

  // --------------------------------------------------------------------------
  // Frames in flight
  // --------------------------------------------------------------------------
  localparam int NUM_TAGS       = 4;
  localparam int TAG_W          = 2;
  localparam int NUM_HALVES     = 2;
  localparam int SLICE_QUEUE    = 8;

  // --------------------------------------------------------------------------
  // Coding
  // --------------------------------------------------------------------------
  localparam int E_W            = 2;
  localparam int LEVEL_W        = 3;
  localparam int NUM_THRESH     = 7;
  localparam int THRESH_W       = 12;
  localparam int NUM_LATENTS    = 16;
  localparam int NUM_HIDDEN     = 32;
  localparam int NUM_PAIRS      = NUM_LATENTS / 2;  // latent pairs, one per cycle
  localparam int HIDDEN_W       = 8;   // unsigned hidden value, 0 to 255
  localparam int WEIGHT_W       = 8;
  localparam int SHIFT_W        = 4;
  localparam int SET_ID_W       = 8;
  localparam int BLOCK_PIX      = 64;
  localparam int PAIR_ESCAPE    = 21;

  typedef enum logic [2:0] {
    MODE_INTRA  = 3'd0,
    MODE_RAW    = 3'd1,
    MODE_SKIP   = 3'd2,
    MODE_LATENT = 3'd3,
    MODE_SUBST  = 3'd4
  } mode_e;

  // --------------------------------------------------------------------------
  // Block-slot pipeline
  // --------------------------------------------------------------------------
  // Admission in cycle A. Line r of the block is read from the SRAMs in cycle
  // A+1+r and reaches pag_mode in cycle A+LAT_READ+r. The write-back request
  // of line r and the coder push of line r are made in cycle A+LAT_WB+r, and
  // the refstore writes its SRAM one cycle later. Read and write cycles of a
  // line differ by LAT_WB, an odd number, so the two never meet in one bank.
  localparam int SLOT_CYCLES    = 8;
  localparam int LAT_READ       = 3;
  localparam int LAT_WB         = 43;
  localparam int SRAM_RD_OFFSET = 1;
  localparam int SRAM_WR_OFFSET = LAT_WB + 1;
  localparam int HAZARD_SLOTS   = LAT_WB / SLOT_CYCLES;  // earlier slots checked for the same block
  localparam int CODER_FIFO     = 10;  // credit, records in the pipeline (7) plus margin
  localparam int CODER_SLOTS    = 16;  // record slots of the coder FIFO
  localparam int DRAIN_ROWS     = CODER_FIFO;  // fewer block rows drain the coder before the next frame
  localparam int DRAIN_QUIET    = LAT_WB + 1;  // cycles without admission, pipeline to coder empty

  // --------------------------------------------------------------------------
  // LATENT path
  // --------------------------------------------------------------------------
  // Line r of a block reaches pag_enc and pag_dec in cycle A+LAT_ENC_IN+r,
  // and pag_enc requests its weight slice in that cycle. The encoder's hidden
  // values are registered in cycle A+LAT_HIDDEN. Latent pair m leaves pag_enc
  // for pag_dec in cycle A+LAT_LATENTS+m, the decoder's hidden values are
  // registered in cycle A+LAT_DEC_HIDDEN, and pag_dec returns the block result
  // in cycle A+LAT_LATENT_OK and reconstructed line r in cycle
  // A+LAT_LATENT_REC+r, each valid for one cycle.
  localparam int LAT_ENC_IN     = 4;
  localparam int LAT_HIDDEN     = 15;
  localparam int LAT_LATENTS    = 18;
  localparam int LAT_DEC_HIDDEN = 28;
  localparam int LAT_LATENT_OK  = 39;
  localparam int LAT_LATENT_REC = LAT_WB - 2;
  localparam int LATENT_W       = 8;
  localparam int BOUND_W        = 7;   // slice bound, at most 64
  localparam int NORM_W         = 12;  // block norm, 0 to 2,048
  localparam int NORM_COUNT_W   = 11;  // outlying blocks of a frame, 0 to 1,024
  localparam int NORM_SUM_W     = 22;  // norm sum of a frame, 0 to 2,097,152

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  localparam int WORD_W         = 32;
  localparam int OB_DEPTH       = 2048;
  localparam int OB_ADDR_W      = 11;
  localparam int OCC_W          = 12;  // 0 to 2048
  localparam int OB_WR_PORTS    = 4;
  localparam int PACKET_WORDS   = 256;
  localparam int PAYLOAD_WORDS  = 253;
  localparam logic [15:0] PACKET_SYNC    = 16'h1ACF;
  localparam logic [31:0] IDLE_WORD      = 32'hD5D5_D5D5;
  localparam logic [7:0]  FRAME_HDR_TAG  = 8'hF5;
  localparam logic [7:0]  FRAME_END_TAG  = 8'hE0;
  localparam logic [3:0]  SLICE_HDR_TAG  = 4'hC;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  localparam int APB_ADDR_W     = 13;
  localparam int APB_DATA_W     = 32;
  localparam logic [31:0] BLOCK_ID       = 32'h5041_4145;
  localparam logic [15:0] BLOCK_VERSION  = 16'h0002;
  localparam int IDLE_TIMEOUT_W = 24;
  localparam int FLUSH_TIMEOUT_W = 16;
  localparam int WDOG_LIMIT_W   = 24;
  localparam int BANK_COUNT_W   = 4;

  localparam int NUM_COUNTERS   = 32;
  localparam int COUNTER_W      = 32;
  localparam int LOG_ENTRIES    = 16;

  // counter indices
  localparam int CNT_ROW_CRC_ERRORS      = 0;
  localparam int CNT_ROW_LENGTH_ERRORS   = 1;
  localparam int CNT_ROW_INDEX_ERRORS    = 2;
  localparam int CNT_MISSING_ROWS        = 3;
  localparam int CNT_FRAME_GAPS          = 4;
  localparam int CNT_TRUNCATED_FRAMES    = 5;
  localparam int CNT_TRAILER_MISMATCHES  = 6;
  localparam int CNT_DROPPED_BEATS       = 7;
  localparam int CNT_SATURATED_PIXELS    = 8;
  localparam int CNT_FRAMES_IN           = 9;
  localparam int CNT_FRAMES_OUT          = 10;
  localparam int CNT_MISSING_SLICES      = 11;
  localparam int CNT_DEGRADED_SLICES     = 12;
  localparam int CNT_FORCED_INTRA_BLOCKS = 13;
  localparam int CNT_SUBSTITUTED_BLOCKS  = 14;
  localparam int CNT_LB_CORRECTED        = 15;
  localparam int CNT_LB_UNCORRECTABLE    = 16;
  localparam int CNT_REF_CORRECTED       = 17;
  localparam int CNT_REF_UNCORRECTABLE   = 18;
  localparam int CNT_OB_CORRECTED        = 19;
  localparam int CNT_OB_UNCORRECTABLE    = 20;
  localparam int CNT_TMR_CORRECTIONS     = 21;
  localparam int CNT_PACKETS             = 22;
  localparam int CNT_IDLE_WORDS          = 23;
  localparam int CNT_IN_STALL_CYCLES     = 24;
  localparam int CNT_OUT_STALL_CYCLES    = 25;
  localparam int CNT_RESTARTS            = 26;
  localparam int CNT_WATCHDOG_EXPIRIES   = 27;
  localparam int CNT_CF_CORRECTED        = 28;
  localparam int CNT_CF_UNCORRECTABLE    = 29;
  localparam int CNT_SLICE_PARITY        = 30;
  localparam int CNT_NORM_FLAGGED_FRAMES = 31;

  // error log codes
  localparam logic [7:0] LOG_ROW_CRC          = 8'h01;
  localparam logic [7:0] LOG_ROW_LENGTH       = 8'h02;
  localparam logic [7:0] LOG_ROW_INDEX        = 8'h03;
  localparam logic [7:0] LOG_TRUNCATED        = 8'h04;
  localparam logic [7:0] LOG_FRAME_GAP        = 8'h05;
  localparam logic [7:0] LOG_TRAILER_MISMATCH = 8'h06;
  localparam logic [7:0] LOG_LB_UNCORR        = 8'h07;
  localparam logic [7:0] LOG_REF_UNCORR       = 8'h08;
  localparam logic [7:0] LOG_OB_UNCORR        = 8'h09;
  localparam logic [7:0] LOG_WATCHDOG         = 8'h0A;
  localparam logic [7:0] LOG_RESTART          = 8'h0B;
  localparam logic [7:0] LOG_REG_PARITY       = 8'h0C;
  localparam logic [7:0] LOG_CF_UNCORR        = 8'h0D;
  localparam logic [7:0] LOG_SLICE_PARITY     = 8'h0E;

  // truncation causes in the log detail
  localparam logic [2:0] TRUNC_HEADER  = 3'd1;
  localparam logic [2:0] TRUNC_IDLE    = 3'd2;
  localparam logic [2:0] TRUNC_TRAILER = 3'd3;

  // IRQ_STATUS bits
  localparam int IRQ_INPUT_ERROR       = 0;
  localparam int IRQ_MEM_UNCORRECTABLE = 1;
  localparam int IRQ_WATCHDOG          = 2;
  localparam int IRQ_DEGRADED          = 3;
  localparam int IRQ_LOG_OVERFLOW      = 4;
  localparam int IRQ_RESTART_DONE      = 5;
  localparam int IRQ_SEU_CORRECTED     = 6;
  localparam int IRQ_NORM_FLAG         = 7;
  localparam int IRQ_W                 = 8;

  // register addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID               = 13'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION          = 13'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL             = 13'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMAND          = 13'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS           = 13'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_BANK_COUNT       = 13'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_IDLE_TIMEOUT     = 13'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_FLUSH_TIMEOUT    = 13'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_LIMIT       = 13'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_SH_ROI           = 13'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_SH_CODING        = 13'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_SH_RC_T12        = 13'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_SH_RC_T34        = 13'h004C;
  localparam logic [APB_ADDR_W-1:0] REG_SH_RC_T56        = 13'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_SH_RC_T7         = 13'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_ROI          = 13'h0060;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_CODING       = 13'h0064;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_RC_T12       = 13'h0068;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_RC_T34       = 13'h006C;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_RC_T56       = 13'h0070;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_RC_T7        = 13'h0074;
  localparam logic [APB_ADDR_W-1:0] REG_SH_W_SHIFT_BASE  = 13'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_SH_W_SET_ID      = 13'h012C;
  localparam logic [APB_ADDR_W-1:0] REG_SH_W_CRC         = 13'h0130;
  localparam logic [APB_ADDR_W-1:0] REG_SH_W_NORM_LIMITS = 13'h0134;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_W_SHIFT_BASE = 13'h0140;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_W_SET_ID     = 13'h016C;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_W_CRC        = 13'h0170;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_W_NORM_LIMITS = 13'h0174;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS       = 13'h0180;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK         = 13'h0184;
  localparam logic [APB_ADDR_W-1:0] REG_NORM_SNAP_COUNT  = 13'h0190;
  localparam logic [APB_ADDR_W-1:0] REG_NORM_SNAP_SUM    = 13'h0194;
  localparam logic [APB_ADDR_W-1:0] REG_NORM_SNAP_FRAME  = 13'h0198;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE     = 13'h0200;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_CLEAR    = 13'h0280;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_BASE         = 13'h0300;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS       = 13'h0380;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_CLEAR        = 13'h0384;
  localparam logic [APB_ADDR_W-1:0] REG_SH_W1_BASE       = 13'h0800;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_W1_BASE      = 13'h1000;
  localparam logic [APB_ADDR_W-1:0] REG_SH_W2_BASE       = 13'h1800;
  localparam logic [APB_ADDR_W-1:0] REG_ACT_W2_BASE      = 13'h1A00;

  // reset values
  localparam logic [23:0] IDLE_TIMEOUT_RESET  = 24'h00_4000;
  localparam logic [15:0] FLUSH_TIMEOUT_RESET = 16'h0800;
  localparam logic [23:0] WDOG_LIMIT_RESET    = 24'h01_0000;
  localparam logic [E_W-1:0] E_RESET          = 2'd1;
  localparam logic [NUM_THRESH-1:0][THRESH_W-1:0] RC_THRESH_RESET = {
    12'd2000, 12'd1920, 12'd1792, 12'd1664, 12'd1472, 12'd1280, 12'd1024
  };
  localparam logic [SHIFT_W-1:0] SHIFT_RESET  = 4'd9;
  localparam logic [IRQ_W-1:0] IRQ_MASK_RESET = 8'h07;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  // settings captured per frame; also the shadow and active sets
  typedef struct packed {
    logic [BCOUNT_W-1:0]                    roi_w_blocks;  // 1 to 32
    logic [BCOUNT_W-1:0]                    roi_h_blocks;  // 1 to 32
    logic [E_W-1:0]                         e;
    logic [NUM_THRESH-1:0][THRESH_W-1:0]    rc_thresh;     // [0] is T1
  } frame_cfg_t;

  // latent-norm limits of a weight bank, its NORM_LIMITS word
  typedef struct packed {
    logic [NORM_COUNT_W-1:0] frame_limit;  // flagged at C >= limit, 0 turns the flag off
    logic [NORM_W-1:0]       block_limit;  // outlying at n > limit
  } norm_limits_t;

  // what a header accepted in this cycle captures
  typedef struct packed {
    frame_cfg_t            cfg;
    logic                  bank;
    logic [SET_ID_W-1:0]   set_id;
  } hdr_cfg_t;

  typedef struct packed {
    logic [IDLE_TIMEOUT_W-1:0]  idle_timeout;
    logic [FLUSH_TIMEOUT_W-1:0] flush_timeout;
    logic [WDOG_LIMIT_W-1:0]    wdog_limit;
    logic                       wdog_restart_en;
  } misc_cfg_t;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Weight slices, pag_wstore to pag_enc and pag_dec
  // --------------------------------------------------------------------------
  // A MAC unit names a bank and an index in cycle X-1 and reads the slice from
  // the store's register in cycle X+1. The store registers the decoded select
  // in cycle X-1 and the slice in cycle X, which keeps the request ports off
  // the bank multiplexers. The index is a block line r on the two W1 ports
  // and a latent pair m on the two W2 ports. Each parity bit is the even
  // parity of the bits it covers, so a good field XORs to 0 with it.
  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [LINE_IDX_W-1:0] index;
  } wslice_req_t;

  // W1 columns of block line r: weight[j][c] = W1[j][8r + c]
  typedef struct packed {
    logic [NUM_HIDDEN-1:0][LINE_PIX-1:0][WEIGHT_W-1:0] weight;
    logic [NUM_HIDDEN-1:0]                             parity;  // [j] over weight[j]
  } w1_slice_t;

  // W2 rows of latent pair m: weight[i][j] = W2[2m + i][j]
  typedef struct packed {
    logic [1:0][NUM_HIDDEN-1:0][WEIGHT_W-1:0] weight;
    logic [1:0][NUM_HIDDEN/8-1:0]             parity;  // [i][g] over weight[i][8g+7:8g]
  } w2_slice_t;

  // encoder layer 1: W1 columns of a line and every s1
  typedef struct packed {
    w1_slice_t                          w1;
    logic [NUM_HIDDEN-1:0][SHIFT_W-1:0] shift;         // s1[j]
    logic [NUM_HIDDEN-1:0]              shift_parity;  // [j] over shift[j]
  } enc_l1_slice_t;

  // encoder layer 2: W2 rows of a pair and their s2
  typedef struct packed {
    w2_slice_t               w2;
    logic [1:0][SHIFT_W-1:0] shift;         // s2[2m + i]
    logic [1:0]              shift_parity;  // [i] over shift[i]
  } enc_l2_slice_t;

  // decoder layer 1: W2 rows of a pair and every s3
  typedef struct packed {
    w2_slice_t                          w2;
    logic [NUM_HIDDEN-1:0][SHIFT_W-1:0] shift;         // s3[j]
    logic [NUM_HIDDEN-1:0]              shift_parity;  // [j] over shift[j]
  } dec_l1_slice_t;

  // decoder layer 2: W1 columns of a line and t
  typedef struct packed {
    w1_slice_t          w1;
    logic [SHIFT_W-1:0] shift;         // t
    logic               shift_parity;  // over shift
  } dec_l2_slice_t;

  // slice parity checks, 1 where a field does not XOR to 0 with its bit
  function automatic logic w1_slice_bad(input w1_slice_t slice);
    logic bad;
    bad = 1'b0;
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      bad |= ^{slice.weight[j], slice.parity[j]};
    end
    return bad;
  endfunction

  function automatic logic w2_slice_bad(input w2_slice_t slice);
    logic bad;
    bad = 1'b0;
    for (int i = 0; i < 2; i++) begin
      for (int g = 0; g < NUM_HIDDEN / 8; g++) begin
        bad |= ^{slice.weight[i][8*g+:8], slice.parity[i][g]};
      end
    end
    return bad;
  endfunction

  function automatic logic enc_l1_slice_bad(input enc_l1_slice_t slice);
    logic bad;
    bad = w1_slice_bad(slice.w1);
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      bad |= ^{slice.shift[j], slice.shift_parity[j]};
    end
    return bad;
  endfunction

  function automatic logic enc_l2_slice_bad(input enc_l2_slice_t slice);
    logic bad;
    bad = w2_slice_bad(slice.w2);
    for (int i = 0; i < 2; i++) begin
      bad |= ^{slice.shift[i], slice.shift_parity[i]};
    end
    return bad;
  endfunction

  function automatic logic dec_l1_slice_bad(input dec_l1_slice_t slice);
    logic bad;
    bad = w2_slice_bad(slice.w2);
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      bad |= ^{slice.shift[j], slice.shift_parity[j]};
    end
    return bad;
  endfunction

  function automatic logic dec_l2_slice_bad(input dec_l2_slice_t slice);
    return w1_slice_bad(slice.w1) | (^{slice.shift, slice.shift_parity});
  endfunction

  // rounding constant 2^(s-1) of a right shift by s, 0 for s = 0
  function automatic logic [2**SHIFT_W-2:0] round_half(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : (2 ** SHIFT_W - 1)'(1) << (shift - SHIFT_W'(1));
  endfunction

  // verilog_format: off
  // --------------------------------------------------------------------------
  // Frame descriptor
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic gap;
    logic roi_change;
    logic restart;
    logic reset;
  } frame_causes_t;

  typedef struct packed {
    hdr_cfg_t               hdr;
    logic [FRAME_NUM_W-1:0] frame_number;
    logic [TIMESTAMP_W-1:0] timestamp;
    frame_causes_t          causes;
  } frame_desc_t;

  // --------------------------------------------------------------------------
  // Slice queue, pag_ingest to pag_seq
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    EVT_FRAME_START = 2'd0,
    EVT_SLICE       = 2'd1,
    EVT_FRAME_END   = 2'd2
  } slice_evt_kind_e;

  typedef struct packed {
    slice_evt_kind_e       kind;
    logic [TAG_W-1:0]      tag;
    logic [BCOORD_W-1:0]   slice;      // EVT_SLICE
    logic                  present;    // EVT_SLICE, 0 for a missing slice
    logic                  half;       // EVT_SLICE, present only
    logic [BLK_DIM-1:0]    bad_rows;   // EVT_SLICE, present only
    logic                  truncated;  // EVT_FRAME_END
  } slice_evt_t;

  // --------------------------------------------------------------------------
  // In-flight record, issued by pag_seq at admission
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    REC_BLOCK       = 2'd0,
    REC_FRAME_START = 2'd1,
    REC_MISSING     = 2'd2,
    REC_FRAME_END   = 2'd3
  } rec_kind_e;

  typedef struct packed {
    logic                  valid;
    rec_kind_e             kind;
    logic [TAG_W-1:0]      tag;
    logic [BCOORD_W-1:0]   brow;        // slice index
    logic [BCOORD_W-1:0]   bcol;
    logic                  half;        // line-buffer half
    logic                  first;       // first block of its slice
    logic                  last;        // last block of its slice
    logic                  owed;        // row owes INTRA
    logic [BLK_DIM-1:0]    bad_rows;    // slice bad-row mask
    logic                  ecc_ignore;  // row fresh, or abort block
    logic                  abort_skip;  // closes an aborted frame
    logic                  truncated;   // REC_FRAME_END
    logic                  aborted;     // REC_FRAME_END
  } rec_t;

  // --------------------------------------------------------------------------
  // Core lines
  // --------------------------------------------------------------------------
  typedef logic [LINE_PIX-1:0][IDX_W-1:0] line_t;
  typedef logic signed [RES_W-1:0]        value_t;
  typedef logic [LINE_PIX-1:0][RES_W-1:0] value_line_t;

  // reconstruction write-back, pag_mode to pag_refstore
  typedef struct packed {
    logic                  valid;
    logic [BCOORD_W-1:0]   brow;
    logic [BCOORD_W-1:0]   bcol;
    logic [LINE_IDX_W-1:0] line;
    line_t                 pix;
    logic                  intra;  // INTRA or substituted INTRA, clears poison
  } wb_t;

  // --------------------------------------------------------------------------
  // LATENT path, pag_mode to pag_enc and pag_dec and back
  // --------------------------------------------------------------------------
  typedef logic [NUM_LATENTS-1:0][LATENT_W-1:0] latent_vec_t;  // signed, [k]

  // one block line, every line of every block record
  typedef struct packed {
    wslice_req_t           next;   // the line of the next cycle, for the W1 request
    logic                  valid;
    logic [LINE_IDX_W-1:0] line;
    logic                  bank;   // weight bank of the block's frame
    logic [BOUND_W-1:0]    bound;  // slice bound of the block
    value_line_t           diff;   // d = x - ref, signed
    line_t                 cur;    // x, zero on a zero-filled line
    line_t                 ref_pix;
  } latent_line_t;

  // latent pair m of one block, pag_enc to pag_dec, in cycle A+LAT_LATENTS+m
  typedef struct packed {
    wslice_req_t                      next;         // the pair of the next cycle, for the W2 request
    logic                             valid;
    logic [LINE_IDX_W-1:0]            pair;         // m, latents 2m and 2m+1
    logic                             bank;
    logic                             slice_error;  // encoder slice parity error in this block so far
    logic [1:0][LATENT_W-1:0]         latent;       // [i] = z[2m + i], signed
  } latent_pair_t;

  // block result, pag_dec to pag_mode
  typedef struct packed {
    logic        valid;
    logic        ok;           // reconstruction within the bound at every pixel
    logic        enc_error;    // parity error on an encoder slice of the block
    logic        dec_error;    // parity error on a decoder slice of the block
    latent_vec_t latent;
  } latent_result_t;

  // reconstructed line, pag_dec to pag_mode
  typedef struct packed {
    logic                  valid;
    logic [LINE_IDX_W-1:0] line;
    line_t                 pix;
  } latent_rec_t;

  // --------------------------------------------------------------------------
  // Coder input, pag_mode to pag_bcode
  // --------------------------------------------------------------------------
  // One header per record in cycle A+LAT_WB, then eight lines of values in
  // cycles A+LAT_WB+r for block records. LATENT puts latent 8r+j in line r,
  // value j, for r = 0 and 1.
  typedef struct packed {
    rec_kind_e             kind;
    mode_e                 mode;
    logic [TAG_W-1:0]      tag;
    logic [BCOORD_W-1:0]   brow;
    logic [BCOORD_W-1:0]   bcol;
    logic                  first;
    logic                  last;
    logic [LEVEL_W-1:0]    level;
    logic                  owed;
    logic [BLK_DIM-1:0]    bad_rows;
    logic [BLK_DIM-1:0]    subst_lines;
    logic                  truncated;
    logic                  aborted;
    logic                  norm_flag;        // REC_FRAME_END, end-of-frame bit 18
    logic                  norm_unmeasured;  // REC_FRAME_END, end-of-frame bit 19
  } sym_hdr_t;

  // latent-norm statistics of a measured frame, pag_mode to pag_wstore
  typedef struct packed {
    logic                    valid;  // one cycle, with the end record's coder push
    logic [NORM_COUNT_W-1:0] count;  // C
    logic                    flag;
    logic [NORM_SUM_W-1:0]   sum;    // S
    logic [FRAME_NUM_W-1:0]  frame_number;
  } norm_snap_t;

  // --------------------------------------------------------------------------
  // Output-buffer write, pag_bcode to pag_link
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]                          count;     // 0 to 4 words, word 0 first
    logic [OB_WR_PORTS-1:0][WORD_W-1:0]  word;
    logic [OB_WR_PORTS-1:0]              hdr_start; // word starts a frame or slice header
  } ob_wr_t;

  // --------------------------------------------------------------------------
  // Register access forwarded from pag_wstore to pag_mon
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;   // APB access phase, one cycle
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } reg_req_t;

  // --------------------------------------------------------------------------
  // Monitor events
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic [7:0] code;
    logic [23:0] detail;
  } log_req_t;

  typedef struct packed {
    logic       row_crc_error;
    logic       row_length_error;
    logic       row_index_error;
    logic [3:0] missing_rows;
    logic       frame_gap;
    logic       truncated;
    logic       trailer_mismatch;
    logic       dropped_beat;
    logic [3:0] saturated_pixels;
    logic       frame_in;
    logic       in_stall;
    logic       tmr_error;
  } ingest_evt_t;

  typedef struct packed {
    logic lb_corrected;
    logic lb_uncorrectable;
    logic tmr_error;
  } blockscan_evt_t;

  typedef struct packed {
    logic ref_corrected;
    logic ref_uncorrectable;
    logic tmr_error;
  } refstore_evt_t;

  typedef struct packed {
    logic forced_intra_block;
    logic substituted_block;
    logic slice_parity;        // block with a weight slice parity error
    logic tmr_error;
  } mode_evt_t;

  typedef struct packed {
    logic frame_out;
    logic frame_flagged;  // end-of-frame word with the latent-norm flag
    logic missing_slice;
    logic degraded_slice;
    logic cf_corrected;
    logic cf_uncorrectable;
    logic tmr_error;
  } bcode_evt_t;

  // block row owing an INTRA refresh after a coder FIFO read error
  typedef struct packed {
    logic                valid;
    logic [BCOORD_W-1:0] brow;
  } owe_req_t;

  typedef struct packed {
    logic ob_corrected;
    logic ob_uncorrectable;
    logic packet;
    logic idle_word;
    logic out_stall;
    logic tmr_error;
  } link_evt_t;

  typedef struct packed {
    logic restart_done;
    logic tmr_error;
  } seq_evt_t;

  typedef struct packed {
    logic tmr_error;
  } wstore_evt_t;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Memory protection
  // --------------------------------------------------------------------------
  // SECDED check bits (smallest r with 2^(r-1) >= k + r), or one parity bit
  function automatic int ecc_check_w(input int data_w, input bit rad_hard);
    if (!rad_hard) return 1;
    for (int r = 2; r < 16; r++) begin
      if ((1 << (r - 1)) >= data_w + r) return r;
    end
    return 16;
  endfunction

  // --------------------------------------------------------------------------
  // Stream helpers shared by the coder and the mode decision
  // --------------------------------------------------------------------------
  // length of the unsigned B-Code word of k: 2 * floor(log2(k + 2))
  function automatic logic [4:0] ub_len(input logic [11:0] k);
    logic [12:0] k2;
    logic [ 4:0] len;
    k2  = {1'b0, k} + 13'd2;
    len = '0;
    for (int b = 12; b >= 1; b--) begin
      if (k2[b] && len == '0) len = 5'(2 * b);
    end
    return len;
  endfunction

  // signed value to the unsigned index of its B-Code word
  function automatic logic [11:0] zigzag(input value_t v);
    logic signed [12:0] v13;
    v13 = 13'(v);
    return v[RES_W-1] ? 12'(-(v13 * 2) - 13'sd1) : 12'(v13 * 2);
  endfunction

  function automatic logic [4:0] sb_len(input value_t v);
    return ub_len(zigzag(v));
  endfunction

  // pair rank for values in -3 to +3, PAIR_ESCAPE outside
  function automatic logic [5:0] pair_rank(input value_t a, input value_t b);
    logic [5:0] rank;
    if (a > 11'sd3 || a < -11'sd3 || b > 11'sd3 || b < -11'sd3) return 6'(PAIR_ESCAPE);
    // verilog_format: off
    unique case ({a[2:0], b[2:0]})
      {3'd0, 3'd0}: rank = 6'd0;
      {3'd0, 3'd7}: rank = 6'd1;
      {3'd0, 3'd1}: rank = 6'd2;
      {3'd1, 3'd0}: rank = 6'd3;
      {3'd7, 3'd0}: rank = 6'd4;
      {3'd1, 3'd7}: rank = 6'd5;
      {3'd1, 3'd1}: rank = 6'd6;
      {3'd7, 3'd7}: rank = 6'd7;
      {3'd7, 3'd1}: rank = 6'd8;
      {3'd0, 3'd6}: rank = 6'd9;
      {3'd0, 3'd2}: rank = 6'd10;
      {3'd2, 3'd0}: rank = 6'd11;
      {3'd6, 3'd0}: rank = 6'd12;
      {3'd1, 3'd6}: rank = 6'd13;
      {3'd1, 3'd2}: rank = 6'd14;
      {3'd2, 3'd7}: rank = 6'd15;
      {3'd2, 3'd1}: rank = 6'd16;
      {3'd6, 3'd7}: rank = 6'd17;
      {3'd6, 3'd1}: rank = 6'd18;
      {3'd7, 3'd6}: rank = 6'd19;
      {3'd7, 3'd2}: rank = 6'd20;
      {3'd0, 3'd5}: rank = 6'd22;
      {3'd0, 3'd3}: rank = 6'd23;
      {3'd3, 3'd0}: rank = 6'd24;
      {3'd5, 3'd0}: rank = 6'd25;
      {3'd2, 3'd6}: rank = 6'd26;
      {3'd2, 3'd2}: rank = 6'd27;
      {3'd6, 3'd6}: rank = 6'd28;
      {3'd6, 3'd2}: rank = 6'd29;
      {3'd1, 3'd5}: rank = 6'd30;
      {3'd1, 3'd3}: rank = 6'd31;
      {3'd3, 3'd7}: rank = 6'd32;
      {3'd3, 3'd1}: rank = 6'd33;
      {3'd5, 3'd7}: rank = 6'd34;
      {3'd5, 3'd1}: rank = 6'd35;
      {3'd7, 3'd5}: rank = 6'd36;
      {3'd7, 3'd3}: rank = 6'd37;
      {3'd2, 3'd5}: rank = 6'd38;
      {3'd2, 3'd3}: rank = 6'd39;
      {3'd3, 3'd6}: rank = 6'd40;
      {3'd3, 3'd2}: rank = 6'd41;
      {3'd5, 3'd6}: rank = 6'd42;
      {3'd5, 3'd2}: rank = 6'd43;
      {3'd6, 3'd5}: rank = 6'd44;
      {3'd6, 3'd3}: rank = 6'd45;
      {3'd3, 3'd5}: rank = 6'd46;
      {3'd3, 3'd3}: rank = 6'd47;
      {3'd5, 3'd5}: rank = 6'd48;
      {3'd5, 3'd3}: rank = 6'd49;
      default:      rank = 6'(PAIR_ESCAPE);
    endcase
    // verilog_format: on
    return rank;
  endfunction

  // coded length of one pair
  function automatic logic [6:0] pair_len(input value_t a, input value_t b);
    logic [5:0] rank;
    rank = pair_rank(a, b);
    if (rank == 6'(PAIR_ESCAPE))
      return 7'(ub_len(12'(PAIR_ESCAPE))) + 7'(sb_len(a)) + 7'(sb_len(b));
    return 7'(ub_len(12'(rank)));
  endfunction

endpackage
