// ============================================================================
// pag_pkg.sv : shared widths, types and constants
// ============================================================================

package pag_pkg;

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
  // line differ by 31, an odd number, so the two never meet in one bank.
  localparam int SLOT_CYCLES    = 8;
  localparam int LAT_READ       = 3;
  localparam int LAT_WB         = 31;
  localparam int SRAM_RD_OFFSET = 1;
  localparam int SRAM_WR_OFFSET = LAT_WB + 1;
  localparam int HAZARD_SLOTS   = 3;   // earlier slots checked for the same block
  localparam int CODER_FIFO     = 8;   // records, pipeline (5) plus margin
  localparam int DRAIN_ROWS     = 8;   // fewer block rows drain the coder before the next frame
  localparam int DRAIN_QUIET    = LAT_WB + 1;  // cycles without admission, pipeline to coder empty

  // --------------------------------------------------------------------------
  // LATENT path
  // --------------------------------------------------------------------------
  // Line r of a block reaches pag_enc and pag_dec in cycle A+LAT_ENC_IN+r.
  // pag_enc hands the latents to pag_dec in cycle A+LAT_LATENTS, and pag_dec
  // returns the block result in cycle A+LAT_LATENT_OK and reconstructed line
  // r in cycle A+LAT_LATENT_REC+r, each valid for one cycle.
  localparam int LAT_ENC_IN     = 4;
  localparam int LAT_LATENTS    = 15;
  localparam int LAT_LATENT_OK  = 27;
  localparam int LAT_LATENT_REC = LAT_WB - 2;
  localparam int LATENT_W       = 8;
  localparam int BOUND_W        = 7;   // slice bound, at most 64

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
  localparam int APB_ADDR_W     = 12;
  localparam int APB_DATA_W     = 32;
  localparam logic [31:0] BLOCK_ID       = 32'h5041_4145;
  localparam logic [15:0] BLOCK_VERSION  = 16'h0001;
  localparam int IDLE_TIMEOUT_W = 24;
  localparam int FLUSH_TIMEOUT_W = 16;
  localparam int WDOG_LIMIT_W   = 24;
  localparam int BANK_COUNT_W   = 4;

  localparam int NUM_COUNTERS   = 30;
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
  localparam int IRQ_W                 = 7;

  // register addresses
  localparam logic [11:0] REG_ID              = 12'h000;
  localparam logic [11:0] REG_VERSION         = 12'h004;
  localparam logic [11:0] REG_CTRL            = 12'h008;
  localparam logic [11:0] REG_COMMAND         = 12'h00C;
  localparam logic [11:0] REG_STATUS          = 12'h010;
  localparam logic [11:0] REG_BANK_COUNT      = 12'h014;
  localparam logic [11:0] REG_IDLE_TIMEOUT    = 12'h018;
  localparam logic [11:0] REG_FLUSH_TIMEOUT   = 12'h01C;
  localparam logic [11:0] REG_WDOG_LIMIT      = 12'h020;
  localparam logic [11:0] REG_SH_ROI          = 12'h040;
  localparam logic [11:0] REG_SH_CODING       = 12'h044;
  localparam logic [11:0] REG_SH_RC_T12       = 12'h048;
  localparam logic [11:0] REG_SH_RC_T34       = 12'h04C;
  localparam logic [11:0] REG_SH_RC_T56       = 12'h050;
  localparam logic [11:0] REG_SH_RC_T7        = 12'h054;
  localparam logic [11:0] REG_ACT_ROI         = 12'h060;
  localparam logic [11:0] REG_ACT_CODING      = 12'h064;
  localparam logic [11:0] REG_ACT_RC_T12      = 12'h068;
  localparam logic [11:0] REG_ACT_RC_T34      = 12'h06C;
  localparam logic [11:0] REG_ACT_RC_T56      = 12'h070;
  localparam logic [11:0] REG_ACT_RC_T7       = 12'h074;
  localparam logic [11:0] REG_SH_W_SHIFT0     = 12'h100;
  localparam logic [11:0] REG_SH_W_SHIFT1     = 12'h104;
  localparam logic [11:0] REG_SH_W_DEC_SHIFT  = 12'h108;
  localparam logic [11:0] REG_SH_W_SET_ID     = 12'h10C;
  localparam logic [11:0] REG_SH_W_CRC        = 12'h110;
  localparam logic [11:0] REG_ACT_W_SHIFT0    = 12'h120;
  localparam logic [11:0] REG_ACT_W_SHIFT1    = 12'h124;
  localparam logic [11:0] REG_ACT_W_DEC_SHIFT = 12'h128;
  localparam logic [11:0] REG_ACT_W_SET_ID    = 12'h12C;
  localparam logic [11:0] REG_ACT_W_CRC       = 12'h130;
  localparam logic [11:0] REG_IRQ_STATUS      = 12'h180;
  localparam logic [11:0] REG_IRQ_MASK        = 12'h184;
  localparam logic [11:0] REG_COUNTER_BASE    = 12'h200;
  localparam logic [11:0] REG_COUNTER_CLEAR   = 12'h280;
  localparam logic [11:0] REG_LOG_BASE        = 12'h300;
  localparam logic [11:0] REG_LOG_STATUS      = 12'h380;
  localparam logic [11:0] REG_LOG_CLEAR       = 12'h384;
  localparam logic [11:0] REG_SH_WEIGHT_BASE  = 12'h400;
  localparam logic [11:0] REG_ACT_WEIGHT_BASE = 12'h800;

  // reset values
  localparam logic [23:0] IDLE_TIMEOUT_RESET  = 24'h00_4000;
  localparam logic [15:0] FLUSH_TIMEOUT_RESET = 16'h0800;
  localparam logic [23:0] WDOG_LIMIT_RESET    = 24'h01_0000;
  localparam logic [E_W-1:0] E_RESET          = 2'd1;
  localparam logic [NUM_THRESH-1:0][THRESH_W-1:0] RC_THRESH_RESET = {
    12'd2000, 12'd1920, 12'd1792, 12'd1664, 12'd1472, 12'd1280, 12'd1024
  };
  localparam logic [SHIFT_W-1:0] SHIFT_RESET  = 4'd9;
  localparam logic [IRQ_W-1:0] IRQ_MASK_RESET = 7'h07;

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

  typedef struct packed {
    logic [NUM_LATENTS-1:0][BLOCK_PIX-1:0][WEIGHT_W-1:0] weight;  // [k][i]
    logic [NUM_LATENTS-1:0][SHIFT_W-1:0]                 shift;
    logic [SHIFT_W-1:0]                                  dec_shift;
    logic [SET_ID_W-1:0]                                 set_id;
  } wbank_t;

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
    logic                  valid;
    logic [LINE_IDX_W-1:0] line;
    logic                  bank;   // weight bank of the block's frame
    logic [BOUND_W-1:0]    bound;  // slice bound of the block
    value_line_t           diff;   // d = x - ref, signed
    line_t                 cur;    // x, zero on a zero-filled line
    line_t                 ref_pix;
  } latent_line_t;

  // latents of one block, pag_enc to pag_dec
  typedef struct packed {
    logic        valid;
    logic        bank;
    latent_vec_t latent;
  } latent_set_t;

  // block result, pag_dec to pag_mode
  typedef struct packed {
    logic        valid;
    logic        ok;      // reconstruction within the bound at every pixel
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
  } sym_hdr_t;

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
    logic tmr_error;
  } mode_evt_t;

  typedef struct packed {
    logic frame_out;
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
    logic [4:0]  len;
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
    return rank;
  endfunction

  // coded length of one pair
  function automatic logic [6:0] pair_len(input value_t a, input value_t b);
    logic [5:0] rank;
    rank = pair_rank(a, b);
    if (rank == 6'(PAIR_ESCAPE)) return 7'(ub_len(12'(PAIR_ESCAPE))) + 7'(sb_len(a)) + 7'(sb_len(b));
    return 7'(ub_len(12'(rank)));
  endfunction

endpackage
