// ============================================================================
// pag_wstore_pkg.sv : register store widths and default set CRC
// ============================================================================

package pag_wstore_pkg;

  import pag_pkg::*;

  // --------------------------------------------------------------------------
  // Weight-bank words, in register and CRC order
  // --------------------------------------------------------------------------
  localparam int WEIGHT_WORDS = NUM_LATENTS * BLOCK_PIX * WEIGHT_W / APB_DATA_W;  // 256
  localparam int BANK_WORDS = WEIGHT_WORDS + 4;
  localparam int BANK_INDEX_W = $clog2(BANK_WORDS);
  localparam int INDEX_SHIFT0 = WEIGHT_WORDS;
  localparam int INDEX_SHIFT1 = WEIGHT_WORDS + 1;
  localparam int INDEX_DEC_SHIFT = WEIGHT_WORDS + 2;
  localparam int INDEX_SET_ID = WEIGHT_WORDS + 3;
  localparam int STRB_W = APB_DATA_W / 8;

  localparam logic [WEIGHT_WORDS-1:0][APB_DATA_W-1:0] DEFAULT_WORDS =
      pag_weights_pkg::DEFAULT_WEIGHT;
  localparam logic [APB_DATA_W-1:0] DEFAULT_SHIFT_WORD = {8{SHIFT_RESET}};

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
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int word = 0; word < WEIGHT_WORDS; word++) begin
      crc = crc_step_word(crc, DEFAULT_WORDS[word]);
    end
    crc = crc_step_word(crc, DEFAULT_SHIFT_WORD);
    crc = crc_step_word(crc, DEFAULT_SHIFT_WORD);
    crc = crc_step_word(crc, 32'(SHIFT_RESET));
    crc = crc_step_word(crc, 32'h0000_0000);
    return ~crc;
  endfunction

endpackage
