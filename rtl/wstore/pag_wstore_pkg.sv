// ============================================================================
// pag_wstore_pkg.sv : register store widths and default set CRC
// ============================================================================

package pag_wstore_pkg;

  import pag_pkg::*;

  // --------------------------------------------------------------------------
  // Weight-bank words, in bank index and CRC order
  // --------------------------------------------------------------------------
  localparam int W1_WORDS = NUM_HIDDEN * BLOCK_PIX * WEIGHT_W / APB_DATA_W;  // 512
  localparam int W2_WORDS = NUM_LATENTS * NUM_HIDDEN * WEIGHT_W / APB_DATA_W;  // 128
  localparam int NUM_SHIFTS = 2 * NUM_HIDDEN + NUM_LATENTS + 1;  // 81
  localparam int SHIFTS_PER_WORD = APB_DATA_W / SHIFT_W;
  localparam int SHIFT_WORDS = (NUM_SHIFTS + SHIFTS_PER_WORD - 1) / SHIFTS_PER_WORD;  // 11
  localparam int BANK_WORDS = W1_WORDS + W2_WORDS + SHIFT_WORDS + 2;  // 653
  localparam int BANK_INDEX_W = $clog2(BANK_WORDS);
  localparam int INDEX_W2 = W1_WORDS;
  localparam int INDEX_SHIFT = W1_WORDS + W2_WORDS;
  localparam int INDEX_T = INDEX_SHIFT + SHIFT_WORDS - 1;
  localparam int INDEX_SET_ID = INDEX_SHIFT + SHIFT_WORDS;
  localparam int INDEX_NORM_LIMITS = INDEX_SET_ID + 1;
  localparam int STRB_W = APB_DATA_W / 8;

  // shift list positions, section 12.5
  localparam int SHIFT_S1 = 0;
  localparam int SHIFT_S2 = NUM_HIDDEN;
  localparam int SHIFT_S3 = NUM_HIDDEN + NUM_LATENTS;

  // NORM_LIMITS fields
  localparam int BLOCK_LIMIT_LSB = 0;
  localparam int FRAME_LIMIT_LSB = 16;

  // --------------------------------------------------------------------------
  // Bank storage
  // --------------------------------------------------------------------------
  // A word keeps only the bits of its mask. SH_W_SHIFT[10] holds t, SET_ID
  // its low byte and NORM_LIMITS its two fields. Every byte of a mask that
  // holds a bit has its own parity bit in RAD_HARD=0 builds.
  localparam logic [APB_DATA_W-1:0] T_MASK = 32'h0000_000F;
  localparam logic [APB_DATA_W-1:0] SET_ID_MASK = 32'h0000_00FF;
  localparam logic [APB_DATA_W-1:0] NORM_LIMITS_MASK = 32'h07FF_0FFF;
  localparam int STORE_BYTES = INDEX_T * STRB_W + 6;  // 2,606

  function automatic logic [APB_DATA_W-1:0] word_mask(input int index);
    if (index == INDEX_T) return T_MASK;
    if (index == INDEX_SET_ID) return SET_ID_MASK;
    if (index == INDEX_NORM_LIMITS) return NORM_LIMITS_MASK;
    return '1;
  endfunction

  function automatic int byte_count(input logic [APB_DATA_W-1:0] mask);
    int count;
    count = 0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (mask[8*lane+:8] != '0) count++;
    end
    return count;
  endfunction

  // Bits of a mask below a position, which is where a kept bit at that
  // position lies among the kept bits
  function automatic int kept_below(input logic [APB_DATA_W-1:0] mask, input int position);
    int count;
    count = 0;
    for (int bit_index = 0; bit_index < position; bit_index++) begin
      if (mask[bit_index]) count++;
    end
    return count;
  endfunction

  // First parity byte of a word, in bank index order. Words up to t have
  // four bytes, t and SET_ID one each.
  function automatic int first_byte(input int index);
    if (index <= INDEX_T) return STRB_W * index;
    return STRB_W * INDEX_T + index - INDEX_T;
  endfunction

  // bits a word keeps, packed from bit 0 in the order of the word
  function automatic int word_width(input int index);
    if (index == INDEX_T) return SHIFT_W;
    if (index == INDEX_SET_ID) return SET_ID_W;
    if (index == INDEX_NORM_LIMITS) return NORM_COUNT_W + NORM_W;
    return APB_DATA_W;
  endfunction

  // a word as software reads it, from the bits that it keeps
  function automatic logic [APB_DATA_W-1:0] word_view(input int index,
                                                      input logic [APB_DATA_W-1:0] bits);
    logic [APB_DATA_W-1:0] view;
    if (index == INDEX_NORM_LIMITS) begin
      view = '0;
      view[BLOCK_LIMIT_LSB+:NORM_W] = bits[NORM_W-1:0];
      view[FRAME_LIMIT_LSB+:NORM_COUNT_W] = bits[NORM_W+:NORM_COUNT_W];
    end else begin
      view = bits & word_mask(index);
    end
    return view;
  endfunction

  // the bits that a word keeps, from the word
  function automatic logic [APB_DATA_W-1:0] word_bits(input int index,
                                                      input logic [APB_DATA_W-1:0] view);
    if (index == INDEX_NORM_LIMITS) begin
      return APB_DATA_W'({view[FRAME_LIMIT_LSB+:NORM_COUNT_W], view[BLOCK_LIMIT_LSB+:NORM_W]});
    end
    return view & word_mask(index);
  endfunction

  typedef logic [BANK_WORDS-1:0][APB_DATA_W-1:0] bank_words_t;

  // the default set, with its limits word at 0
  localparam bank_words_t DEFAULT_WORDS = {
    APB_DATA_W'(0),
    APB_DATA_W'(pag_weights_pkg::DEFAULT_SET_ID),
    pag_weights_pkg::DEFAULT_SHIFT_WORDS,
    pag_weights_pkg::DEFAULT_W2,
    pag_weights_pkg::DEFAULT_W1
  };

  // access type of an address
  typedef enum logic [2:0] {
    ACCESS_NONE   = 3'd0,
    ACCESS_RO     = 3'd1,
    ACCESS_RW     = 3'd2,
    ACCESS_W1S    = 3'd3,
    ACCESS_BANK   = 3'd4,  // shadow weight-bank word, locked while in use or swap pending
    ACCESS_MON    = 3'd5,
    ACCESS_SHADOW = 3'd6   // shadow configuration, locked while a swap is pending
  } access_e;

  // transfer as decoded in the setup phase
  typedef struct packed {
    logic                    write;
    logic [APB_ADDR_W-1:0]   addr;
    logic [APB_DATA_W-1:0]   wdata;
    logic [STRB_W-1:0]       strb;
    access_e                 kind;
    logic                    active_bank;  // of the active bank, else the shadow bank
    logic [BANK_INDEX_W-1:0] bank_index;
    logic                    restart;      // COMMAND write of RESTART
    logic                    swap;         // COMMAND write of SWAP
    logic                    roi_invalid;  // SH_ROI write of a refused value
  } bus_req_t;

  // --------------------------------------------------------------------------
  // Weight slices
  // --------------------------------------------------------------------------
  // A port's select is one-hot over bank and index, bit 8b + i for bank b
  // and index i
  localparam int NUM_BANKS = 2;
  localparam int SLICE_INDEXES = 2 ** LINE_IDX_W;
  localparam int SLICE_SELECTS = NUM_BANKS * SLICE_INDEXES;
  localparam int SLICE_PORTS = 4;
  localparam int PORT_ENC_L1 = 0;
  localparam int PORT_ENC_L2 = 1;
  localparam int PORT_DEC_L1 = 2;
  localparam int PORT_DEC_L2 = 3;

  // --------------------------------------------------------------------------
  // Latent-norm snapshot
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                    valid;
    logic                    flag;
    logic [NORM_COUNT_W-1:0] count;
    logic [NORM_SUM_W-1:0]   sum;
    logic [FRAME_NUM_W-1:0]  frame_number;
  } snap_live_t;

  typedef struct packed {
    logic [NORM_SUM_W-1:0]  sum;
    logic [FRAME_NUM_W-1:0] frame_number;
  } snap_latched_t;

  // --------------------------------------------------------------------------
  // CRC of the default set, the reset value of both CRC registers
  // --------------------------------------------------------------------------
  function automatic logic [31:0] crc_step_word(input logic [31:0] crc, input logic [31:0] word);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[0] ^ word[bit_index]) begin
        value = (value >> 1) ^ 32'hEDB8_8320;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] default_set_crc();
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int word = 0; word < BANK_WORDS; word++) begin
      crc = crc_step_word(crc, DEFAULT_WORDS[word] & word_mask(word));
    end
    return ~crc;
  endfunction

endpackage
