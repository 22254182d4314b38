// ============================================================================
// pag_link_pkg.sv : output link widths and types
// ============================================================================

package pag_link_pkg;

  import pag_pkg::*;

  // --------------------------------------------------------------------------
  // Packet layout
  // --------------------------------------------------------------------------
  localparam int WORD_INDEX_W = 8;  // 0 to 255 within a packet
  localparam int PAYLOAD_LEN_W = 8;  // 0 to 253 payload words
  localparam int WORD_SYNC = 0;
  localparam int WORD_INFO = 1;
  localparam int WORD_PAYLOAD = 2;
  localparam int WORD_CRC = PACKET_WORDS - 1;
  localparam logic [15:0] NO_HEADER_OFFSET = 16'hFFFF;

  // --------------------------------------------------------------------------
  // Output buffer
  // --------------------------------------------------------------------------
  localparam int NUM_BANKS = OB_WR_PORTS;
  localparam int BANK_SEL_W = $clog2(NUM_BANKS);
  localparam int BANK_DEPTH = OB_DEPTH / NUM_BANKS;
  localparam int BANK_ADDR_W = OB_ADDR_W - BANK_SEL_W;

  // Complete packets that are waiting for the packetizer all lie unread in
  // the output buffer, so at most OB_DEPTH / PAYLOAD_WORDS (8) are held.
  localparam int RING_DEPTH = 8;
  localparam int RING_PTR_W = $clog2(RING_DEPTH);

  // Packet word FIFO in front of the output register
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);

  // first header of a packet, or none
  typedef struct packed {
    logic                     none;
    logic [PAYLOAD_LEN_W-1:0] index;
  } hdr_offset_t;

  // packet word made by the generator
  typedef enum logic [1:0] {
    KIND_FIXED   = 2'd0,  // sync, info or zero padding
    KIND_PAYLOAD = 2'd1,  // output-buffer word
    KIND_CRC     = 2'd2
  } word_kind_e;

  // packet being generated
  typedef struct packed {
    logic                     busy;
    logic [WORD_INDEX_W-1:0]  index;
    logic [PAYLOAD_LEN_W-1:0] length;
    hdr_offset_t              hdr;
  } gen_state_t;

  typedef struct packed {
    logic              last;
    logic [WORD_W-1:0] data;
  } fifo_entry_t;

endpackage
