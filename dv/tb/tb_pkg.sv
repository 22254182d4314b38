// ============================================================================
// tb_pkg.sv : testbench constants, register table and frame class
// ============================================================================

package tb_pkg;

  // --------------------------------------------------------------------------
  // Clock and link
  // --------------------------------------------------------------------------
  localparam int          CLK_HIGH_PS  = 7812;
  localparam int          CLK_LOW_PS   = 7813;  // 15.625 ns period
  localparam int unsigned IDLE_WORD    = 32'hD5D5_D5D5;
  localparam int          PACKET_WORDS = 256;
  localparam int          PACKET_BITS  = 8192;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1S,
    ACC_W1C
  } access_e;

  typedef struct {
    bit [11:0]   addr;
    string       name;
    access_e     access;
    bit [31:0]   reset;
    bit [31:0]   fields;  // bits defined by the map
  } reg_desc_t;

  localparam bit [11:0] A_ID              = 12'h000;
  localparam bit [11:0] A_VERSION         = 12'h004;
  localparam bit [11:0] A_CTRL            = 12'h008;
  localparam bit [11:0] A_COMMAND         = 12'h00C;
  localparam bit [11:0] A_STATUS          = 12'h010;
  localparam bit [11:0] A_BANK_COUNT      = 12'h014;
  localparam bit [11:0] A_IDLE_TIMEOUT    = 12'h018;
  localparam bit [11:0] A_FLUSH_TIMEOUT   = 12'h01C;
  localparam bit [11:0] A_WDOG_LIMIT      = 12'h020;
  localparam bit [11:0] A_SH_ROI          = 12'h040;
  localparam bit [11:0] A_SH_CODING       = 12'h044;
  localparam bit [11:0] A_SH_RC_T12       = 12'h048;
  localparam bit [11:0] A_SH_RC_T34       = 12'h04C;
  localparam bit [11:0] A_SH_RC_T56       = 12'h050;
  localparam bit [11:0] A_SH_RC_T7        = 12'h054;
  localparam bit [11:0] A_ACT_ROI         = 12'h060;
  localparam bit [11:0] A_ACT_CODING      = 12'h064;
  localparam bit [11:0] A_ACT_RC_T12      = 12'h068;
  localparam bit [11:0] A_ACT_RC_T34      = 12'h06C;
  localparam bit [11:0] A_ACT_RC_T56      = 12'h070;
  localparam bit [11:0] A_ACT_RC_T7       = 12'h074;
  localparam bit [11:0] A_SH_W_SHIFT0     = 12'h100;
  localparam bit [11:0] A_SH_W_SHIFT1     = 12'h104;
  localparam bit [11:0] A_SH_W_DEC_SHIFT  = 12'h108;
  localparam bit [11:0] A_SH_W_SET_ID     = 12'h10C;
  localparam bit [11:0] A_SH_W_CRC        = 12'h110;
  localparam bit [11:0] A_ACT_W_SHIFT0    = 12'h120;
  localparam bit [11:0] A_ACT_W_SHIFT1    = 12'h124;
  localparam bit [11:0] A_ACT_W_DEC_SHIFT = 12'h128;
  localparam bit [11:0] A_ACT_W_SET_ID    = 12'h12C;
  localparam bit [11:0] A_ACT_W_CRC       = 12'h130;
  localparam bit [11:0] A_IRQ_STATUS      = 12'h180;
  localparam bit [11:0] A_IRQ_MASK        = 12'h184;
  localparam bit [11:0] A_COUNTER         = 12'h200;
  localparam bit [11:0] A_COUNTER_CLEAR   = 12'h280;
  localparam bit [11:0] A_LOG             = 12'h300;
  localparam bit [11:0] A_LOG_STATUS      = 12'h380;
  localparam bit [11:0] A_LOG_CLEAR       = 12'h384;
  localparam bit [11:0] A_SH_WEIGHT       = 12'h400;
  localparam bit [11:0] A_ACT_WEIGHT      = 12'h800;

  localparam int NUM_COUNTERS = 30;
  localparam int LOG_ENTRIES  = 16;
  localparam int WEIGHT_WORDS = 256;

  // counters
  localparam int C_ROW_CRC_ERRORS      = 0;
  localparam int C_ROW_LENGTH_ERRORS   = 1;
  localparam int C_ROW_INDEX_ERRORS    = 2;
  localparam int C_MISSING_ROWS        = 3;
  localparam int C_FRAME_GAPS          = 4;
  localparam int C_TRUNCATED_FRAMES    = 5;
  localparam int C_TRAILER_MISMATCHES  = 6;
  localparam int C_DROPPED_BEATS       = 7;
  localparam int C_SATURATED_PIXELS    = 8;
  localparam int C_FRAMES_IN           = 9;
  localparam int C_FRAMES_OUT          = 10;
  localparam int C_MISSING_SLICES      = 11;
  localparam int C_DEGRADED_SLICES     = 12;
  localparam int C_FORCED_INTRA_BLOCKS = 13;
  localparam int C_SUBSTITUTED_BLOCKS  = 14;
  localparam int C_LB_CORRECTED        = 15;
  localparam int C_LB_UNCORRECTABLE    = 16;
  localparam int C_REF_CORRECTED       = 17;
  localparam int C_REF_UNCORRECTABLE   = 18;
  localparam int C_OB_CORRECTED        = 19;
  localparam int C_OB_UNCORRECTABLE    = 20;
  localparam int C_TMR_CORRECTIONS     = 21;
  localparam int C_PACKETS             = 22;
  localparam int C_IDLE_WORDS          = 23;
  localparam int C_IN_STALL_CYCLES     = 24;
  localparam int C_OUT_STALL_CYCLES    = 25;
  localparam int C_RESTARTS            = 26;
  localparam int C_WATCHDOG_EXPIRIES   = 27;
  localparam int C_CF_CORRECTED        = 28;
  localparam int C_CF_UNCORRECTABLE    = 29;

  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
    "ROW_CRC_ERRORS", "ROW_LENGTH_ERRORS", "ROW_INDEX_ERRORS", "MISSING_ROWS",
    "FRAME_GAPS", "TRUNCATED_FRAMES", "TRAILER_MISMATCHES", "DROPPED_BEATS",
    "SATURATED_PIXELS", "FRAMES_IN", "FRAMES_OUT", "MISSING_SLICES",
    "DEGRADED_SLICES", "FORCED_INTRA_BLOCKS", "SUBSTITUTED_BLOCKS", "LB_CORRECTED",
    "LB_UNCORRECTABLE", "REF_CORRECTED", "REF_UNCORRECTABLE", "OB_CORRECTED",
    "OB_UNCORRECTABLE", "TMR_CORRECTIONS", "PACKETS", "IDLE_WORDS",
    "IN_STALL_CYCLES", "OUT_STALL_CYCLES", "RESTARTS", "WATCHDOG_EXPIRIES",
    "CF_CORRECTED", "CF_UNCORRECTABLE"
  };

  // IRQ_STATUS bits
  localparam int IRQ_INPUT_ERROR       = 0;
  localparam int IRQ_MEM_UNCORRECTABLE = 1;
  localparam int IRQ_WATCHDOG          = 2;
  localparam int IRQ_DEGRADED          = 3;
  localparam int IRQ_LOG_OVERFLOW      = 4;
  localparam int IRQ_RESTART_DONE      = 5;
  localparam int IRQ_SEU_CORRECTED     = 6;

  // log codes
  localparam int LOG_ROW_CRC          = 8'h01;
  localparam int LOG_ROW_LENGTH       = 8'h02;
  localparam int LOG_ROW_INDEX        = 8'h03;
  localparam int LOG_TRUNCATED        = 8'h04;
  localparam int LOG_FRAME_GAP        = 8'h05;
  localparam int LOG_TRAILER_MISMATCH = 8'h06;
  localparam int LOG_LB_UNCORR        = 8'h07;
  localparam int LOG_REF_UNCORR       = 8'h08;
  localparam int LOG_OB_UNCORR        = 8'h09;
  localparam int LOG_WATCHDOG         = 8'h0A;
  localparam int LOG_RESTART          = 8'h0B;
  localparam int LOG_REG_PARITY       = 8'h0C;
  localparam int LOG_CF_UNCORR        = 8'h0D;

  localparam int TRUNC_HEADER  = 1;
  localparam int TRUNC_IDLE    = 2;
  localparam int TRUNC_TRAILER = 3;

  // Register table of the specification, without the arrays
  function automatic void register_table(input bit latent, input bit rad_hard,
                                         ref reg_desc_t table_out[$]);
    bit [31:0] version;
    bit [31:0] coding;
    version = 32'h0001_0000 | (32'(rad_hard) << 1) | 32'(latent);
    coding  = latent ? 32'h1 : 32'h0;
    table_out.delete();
    table_out.push_back('{A_ID,              "ID",              ACC_RO,  32'h5041_4145, 32'hFFFF_FFFF});
    table_out.push_back('{A_VERSION,         "VERSION",         ACC_RO,  version,       32'hFFFF_0003});
    table_out.push_back('{A_CTRL,            "CTRL",            ACC_RW,  32'h0000_0001, 32'h0000_0001});
    table_out.push_back('{A_COMMAND,         "COMMAND",         ACC_W1S, 32'h0,         32'h0000_0003});
    table_out.push_back('{A_STATUS,          "STATUS",          ACC_RO,  32'h0,         32'h0FFF_000F});
    table_out.push_back('{A_BANK_COUNT,      "BANK_COUNT",      ACC_RO,  32'h0,         32'h0000_0F0F});
    table_out.push_back('{A_IDLE_TIMEOUT,    "IDLE_TIMEOUT",    ACC_RW,  32'h0000_4000, 32'h00FF_FFFF});
    table_out.push_back('{A_FLUSH_TIMEOUT,   "FLUSH_TIMEOUT",   ACC_RW,  32'h0000_0800, 32'h0000_FFFF});
    table_out.push_back('{A_WDOG_LIMIT,      "WDOG_LIMIT",      ACC_RW,  32'h0001_0000, 32'h00FF_FFFF});
    table_out.push_back('{A_SH_ROI,          "SH_ROI",          ACC_RW,  32'h0100_0100, 32'h01FF_01FF});
    table_out.push_back('{A_SH_CODING,       "SH_CODING",       ACC_RW,  coding,        32'h0000_0003});
    table_out.push_back('{A_SH_RC_T12,       "SH_RC_T12",       ACC_RW,  32'h0500_0400, 32'h0FFF_0FFF});
    table_out.push_back('{A_SH_RC_T34,       "SH_RC_T34",       ACC_RW,  32'h0680_05C0, 32'h0FFF_0FFF});
    table_out.push_back('{A_SH_RC_T56,       "SH_RC_T56",       ACC_RW,  32'h0780_0700, 32'h0FFF_0FFF});
    table_out.push_back('{A_SH_RC_T7,        "SH_RC_T7",        ACC_RW,  32'h0000_07D0, 32'h0000_0FFF});
    table_out.push_back('{A_ACT_ROI,         "ACT_ROI",         ACC_RO,  32'h0100_0100, 32'h01FF_01FF});
    table_out.push_back('{A_ACT_CODING,      "ACT_CODING",      ACC_RO,  coding,        32'h0000_0003});
    table_out.push_back('{A_ACT_RC_T12,      "ACT_RC_T12",      ACC_RO,  32'h0500_0400, 32'h0FFF_0FFF});
    table_out.push_back('{A_ACT_RC_T34,      "ACT_RC_T34",      ACC_RO,  32'h0680_05C0, 32'h0FFF_0FFF});
    table_out.push_back('{A_ACT_RC_T56,      "ACT_RC_T56",      ACC_RO,  32'h0780_0700, 32'h0FFF_0FFF});
    table_out.push_back('{A_ACT_RC_T7,       "ACT_RC_T7",       ACC_RO,  32'h0000_07D0, 32'h0000_0FFF});
    table_out.push_back('{A_SH_W_SHIFT0,     "SH_W_SHIFT0",     ACC_RW,  32'h9999_9999, 32'hFFFF_FFFF});
    table_out.push_back('{A_SH_W_SHIFT1,     "SH_W_SHIFT1",     ACC_RW,  32'h9999_9999, 32'hFFFF_FFFF});
    table_out.push_back('{A_SH_W_DEC_SHIFT,  "SH_W_DEC_SHIFT",  ACC_RW,  32'h0000_0009, 32'h0000_000F});
    table_out.push_back('{A_SH_W_SET_ID,     "SH_W_SET_ID",     ACC_RW,  32'h0,         32'h0000_00FF});
    table_out.push_back('{A_ACT_W_SHIFT0,    "ACT_W_SHIFT0",    ACC_RO,  32'h9999_9999, 32'hFFFF_FFFF});
    table_out.push_back('{A_ACT_W_SHIFT1,    "ACT_W_SHIFT1",    ACC_RO,  32'h9999_9999, 32'hFFFF_FFFF});
    table_out.push_back('{A_ACT_W_DEC_SHIFT, "ACT_W_DEC_SHIFT", ACC_RO,  32'h0000_0009, 32'h0000_000F});
    table_out.push_back('{A_ACT_W_SET_ID,    "ACT_W_SET_ID",    ACC_RO,  32'h0,         32'h0000_00FF});
    table_out.push_back('{A_IRQ_STATUS,      "IRQ_STATUS",      ACC_W1C, 32'h0,         32'h0000_007F});
    table_out.push_back('{A_IRQ_MASK,        "IRQ_MASK",        ACC_RW,  32'h0000_0007, 32'h0000_007F});
    table_out.push_back('{A_COUNTER_CLEAR,   "COUNTER_CLEAR",   ACC_W1S, 32'h0,         32'h0000_0001});
    table_out.push_back('{A_LOG_STATUS,      "LOG_STATUS",      ACC_RO,  32'h0,         32'h0000_011F});
    table_out.push_back('{A_LOG_CLEAR,       "LOG_CLEAR",       ACC_W1S, 32'h0,         32'h0000_0001});
  endfunction

  // Mapped addresses, word aligned
  function automatic bit is_mapped(input bit [11:0] addr);
    bit [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word inside {A_ID, A_VERSION, A_CTRL, A_COMMAND, A_STATUS, A_BANK_COUNT,
                     A_IDLE_TIMEOUT, A_FLUSH_TIMEOUT, A_WDOG_LIMIT}) return 1;
    if (word >= A_SH_ROI && word <= A_SH_RC_T7) return 1;
    if (word >= A_ACT_ROI && word <= A_ACT_RC_T7) return 1;
    if (word >= A_SH_W_SHIFT0 && word <= A_SH_W_CRC) return 1;
    if (word >= A_ACT_W_SHIFT0 && word <= A_ACT_W_CRC) return 1;
    if (word inside {A_IRQ_STATUS, A_IRQ_MASK, A_COUNTER_CLEAR, A_LOG_STATUS, A_LOG_CLEAR}) return 1;
    if (word >= A_COUNTER && word < A_COUNTER + 12'(4 * NUM_COUNTERS)) return 1;
    if (word >= A_LOG && word < A_LOG + 12'(8 * LOG_ENTRIES)) return 1;
    if (word >= A_SH_WEIGHT) return 1;
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // CRC-32, IEEE 802.3
  // --------------------------------------------------------------------------
  function automatic bit [31:0] crc32_table_entry(input int n);
    bit [31:0] c;
    c = 32'(n);
    for (int k = 0; k < 8; k++) begin
      c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return c;
  endfunction

  class crc32_c;
    bit [31:0] table_value[256];

    function new();
      for (int n = 0; n < 256; n++) table_value[n] = crc32_table_entry(n);
    endfunction

    function bit [31:0] add_byte(input bit [31:0] crc, input bit [7:0] value);
      return (crc >> 8) ^ table_value[crc[7:0] ^ value];
    endfunction

    // running value, least significant byte first
    function bit [31:0] add_word(input bit [31:0] crc, input bit [31:0] word);
      bit [31:0] c;
      c = crc;
      for (int b = 0; b < 4; b++) c = add_byte(c, word[8*b+:8]);
      return c;
    endfunction

    function bit [31:0] add_beat(input bit [31:0] crc, input bit [127:0] beat);
      bit [31:0] c;
      c = crc;
      for (int b = 0; b < 16; b++) c = add_byte(c, beat[8*b+:8]);
      return c;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Compander
  // --------------------------------------------------------------------------
  function automatic int compand(input int container);
    int p;
    p = (container > 4095) ? 4095 : container;
    if (p < 256) return p;
    if (p < 512) return 256 + (p - 256) / 2;
    if (p < 1024) return 384 + (p - 512) / 4;
    if (p < 2048) return 512 + (p - 1024) / 8;
    return 640 + (p - 2048) / 16;
  endfunction

  // --------------------------------------------------------------------------
  // Default weight bank
  // --------------------------------------------------------------------------
  // Luminance intra scan of the reference document, Figure 9.1: the scan
  // position of the function with vertical frequency v (row) and horizontal
  // frequency u (column)
  localparam int LUMA_INTRA_SCAN[8][8] = '{
    '{ 0,  2,  6, 12, 20, 28, 36, 44},
    '{ 1,  5, 11, 19, 27, 35, 43, 51},
    '{ 3,  7, 13, 21, 29, 37, 45, 52},
    '{ 4, 10, 18, 26, 34, 42, 50, 57},
    '{ 8, 14, 22, 30, 38, 46, 53, 58},
    '{ 9, 17, 25, 33, 41, 49, 56, 61},
    '{15, 23, 31, 39, 47, 54, 59, 62},
    '{16, 24, 32, 40, 48, 55, 60, 63}
  };

  function automatic int default_weight(input int k, input int i);
    real pi;
    real cu;
    real cv;
    real f;
    real scaled;
    int  r;
    int  c;
    int  v;
    int  u;
    for (int row = 0; row < 8; row++) begin
      for (int column = 0; column < 8; column++) begin
        if (LUMA_INTRA_SCAN[row][column] == k) begin
          v = row;
          u = column;
        end
      end
    end
    pi     = 3.14159265358979323846;
    r      = i / 8;
    c      = i % 8;
    cu     = (u == 0) ? $sqrt(1.0 / 8.0) : 0.5;
    cv     = (v == 0) ? $sqrt(1.0 / 8.0) : 0.5;
    f      = cu * cv * $cos((2.0 * c + 1.0) * u * pi / 16.0)
                     * $cos((2.0 * r + 1.0) * v * pi / 16.0);
    scaled = 512.0 * f;
    if (scaled >= 0.0) return int'($floor(scaled + 0.5));
    return -int'($floor(-scaled + 0.5));
  endfunction

  // SH_WEIGHT word j: latent j / 16, weights 4(j mod 16) to 4(j mod 16) + 3
  function automatic bit [31:0] default_weight_word(input int j);
    bit [31:0] word;
    int        k;
    int        base;
    k    = j / 16;
    base = 4 * (j % 16);
    for (int m = 0; m < 4; m++) word[8*m+:8] = 8'(default_weight(k, base + m));
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Link sink ready policies
  // --------------------------------------------------------------------------
  typedef enum int {
    READY_ALWAYS,
    READY_HOLD,     // low
    READY_RANDOM,   // high with ready_percent
    READY_BURSTS    // random stretches, low for up to burst_low cycles
  } ready_e;

  // --------------------------------------------------------------------------
  // Frame description for the readout source
  // --------------------------------------------------------------------------
  typedef enum int {
    CONTENT_WORKLOAD,  // model generator, kind and seed below
    CONTENT_FLAT,      // every container flat_value
    CONTENT_ZERO
  } content_e;

  typedef enum int {
    ROW_OK,
    ROW_BAD_CRC,
    ROW_SHORT,
    ROW_LONG,
    ROW_WRONG_INDEX
  } row_fault_e;

  class frame_c;
    content_e content        = CONTENT_WORKLOAD;
    int       kind           = 0;
    int       seed           = 1;
    int       index          = 0;
    int       flat_value     = 0;
    int       width          = 256;
    int       height         = 256;
    int       number         = 0;
    longint   timestamp      = 0;
    int       rows           = 256;  // complete rows sent
    int       partial_beats  = 0;    // data beats of the next row, no row end
    int       extra_rows     = 0;    // rows sent after ROI-height rows
    bit       trailer        = 1;
    int       trailer_number = 0;
    int       gap_percent    = 0;    // chance of an idle cycle before a beat
    row_fault_e row_fault[int];
    int       pixel_override[int];   // y * 256 + x to container

    function new(input int width_value, input int height_value, input int number_value);
      width          = width_value;
      height         = height_value;
      number         = number_value;
      rows           = height_value;
      trailer_number = number_value;
      timestamp      = 64'h0000_1234_0000_0000 + longint'(number_value) * 8450;
    endfunction

    function row_fault_e fault(input int row);
      return row_fault.exists(row) ? row_fault[row] : ROW_OK;
    endfunction

    function int data_beats(input int row);
      case (fault(row))
        ROW_SHORT: return width / 8 - 1;
        ROW_LONG:  return width / 8 + 1;
        default:   return width / 8;
      endcase
    endfunction

    function int pixels();
      return width * height;
    endfunction
  endclass

endpackage
