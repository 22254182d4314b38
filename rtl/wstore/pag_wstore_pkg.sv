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
  localparam int BANK_WORDS = W1_WORDS + W2_WORDS + SHIFT_WORDS + 1;  // 652
  localparam int BANK_INDEX_W = $clog2(BANK_WORDS);
  localparam int INDEX_W2 = W1_WORDS;
  localparam int INDEX_SHIFT = W1_WORDS + W2_WORDS;
  localparam int INDEX_T = INDEX_SHIFT + SHIFT_WORDS - 1;
  localparam int INDEX_SET_ID = INDEX_SHIFT + SHIFT_WORDS;
  localparam int STRB_W = APB_DATA_W / 8;

  // shift list positions, section 12.5
  localparam int SHIFT_S1 = 0;
  localparam int SHIFT_S2 = NUM_HIDDEN;
  localparam int SHIFT_S3 = NUM_HIDDEN + NUM_LATENTS;

  // --------------------------------------------------------------------------
  // Bank storage
  // --------------------------------------------------------------------------
  // Words below INDEX_T are held whole. SH_W_SHIFT[10] keeps t alone and
  // SET_ID its low byte, and each of the two counts as one byte.
  localparam int FULL_WORDS = INDEX_T;  // 650
  localparam int FULL_W = FULL_WORDS * APB_DATA_W;
  localparam int T_LSB = FULL_W;
  localparam int SET_ID_LSB = T_LSB + SHIFT_W;
  localparam int STORE_W = SET_ID_LSB + SET_ID_W;  // 20,812
  localparam int STORE_BYTES = FULL_WORDS * STRB_W + 2;  // 2,602
  localparam int BYTE_T = FULL_WORDS * STRB_W;
  localparam int BYTE_SET_ID = BYTE_T + 1;

  localparam logic [STORE_W-1:0] DEFAULT_STORE = {
    pag_weights_pkg::DEFAULT_SET_ID,
    pag_weights_pkg::DEFAULT_SHIFT_WORDS[SHIFT_WORDS-1][SHIFT_W-1:0],
    pag_weights_pkg::DEFAULT_SHIFT_WORDS[SHIFT_WORDS-2:0],
    pag_weights_pkg::DEFAULT_W2,
    pag_weights_pkg::DEFAULT_W1
  };

  typedef logic [BANK_WORDS-1:0][APB_DATA_W-1:0] bank_words_t;

  // every word of a bank as software reads it
  function automatic bank_words_t store_words(input logic [STORE_W-1:0] store);
    bank_words_t words;
    words[FULL_WORDS-1:0] = store[FULL_W-1:0];
    words[INDEX_T]        = APB_DATA_W'(store[T_LSB+:SHIFT_W]);
    words[INDEX_SET_ID]   = APB_DATA_W'(store[SET_ID_LSB+:SET_ID_W]);
    return words;
  endfunction

  localparam bank_words_t DEFAULT_WORDS = store_words(DEFAULT_STORE);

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
  } bus_req_t;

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
    bank_words_t words;
    logic [31:0] crc;
    words = store_words(DEFAULT_STORE);
    crc   = 32'hFFFF_FFFF;
    for (int word = 0; word < BANK_WORDS; word++) begin
      crc = crc_step_word(crc, words[word]);
    end
    return ~crc;
  endfunction

endpackage
