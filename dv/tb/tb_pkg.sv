// ============================================================================
// tb_pkg.sv : testbench constants, register table and frame class
// ============================================================================

// Weight-set helpers are kept as functions of their own, as in tb_top
/* verilator lint_off IMPURE */

package tb_pkg;

  // --------------------------------------------------------------------------
  // Clock and link
  // --------------------------------------------------------------------------
  localparam int          CLK_HIGH_PS  = 7812;
  localparam int          CLK_LOW_PS   = 7813;  // 15.625 ns period
  localparam int unsigned IDLE_WORD    = 32'hD5D5_D5D5;
  localparam int          PACKET_WORDS = 256;
  localparam int          PACKET_BITS  = 8192;
  localparam int          CODER_CREDIT = 10;  // records the coder grants credit for

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1S,
    ACC_W1C
  } access_e;

  typedef bit [12:0] addr_t;

  typedef struct {
    addr_t       addr;
    string       name;
    access_e     access;
    bit [31:0]   reset;
    bit [31:0]   fields;  // bits defined by the map
  } reg_desc_t;

  localparam addr_t A_ID              = 13'h0000;
  localparam addr_t A_VERSION         = 13'h0004;
  localparam addr_t A_CTRL            = 13'h0008;
  localparam addr_t A_COMMAND         = 13'h000C;
  localparam addr_t A_STATUS          = 13'h0010;
  localparam addr_t A_BANK_COUNT      = 13'h0014;
  localparam addr_t A_IDLE_TIMEOUT    = 13'h0018;
  localparam addr_t A_FLUSH_TIMEOUT   = 13'h001C;
  localparam addr_t A_WDOG_LIMIT      = 13'h0020;
  localparam addr_t A_SH_ROI          = 13'h0040;
  localparam addr_t A_SH_CODING       = 13'h0044;
  localparam addr_t A_SH_RC_T12       = 13'h0048;
  localparam addr_t A_SH_RC_T34       = 13'h004C;
  localparam addr_t A_SH_RC_T56       = 13'h0050;
  localparam addr_t A_SH_RC_T7        = 13'h0054;
  localparam addr_t A_ACT_ROI         = 13'h0060;
  localparam addr_t A_ACT_CODING      = 13'h0064;
  localparam addr_t A_ACT_RC_T12      = 13'h0068;
  localparam addr_t A_ACT_RC_T34      = 13'h006C;
  localparam addr_t A_ACT_RC_T56      = 13'h0070;
  localparam addr_t A_ACT_RC_T7       = 13'h0074;
  localparam addr_t A_SH_W_SHIFT      = 13'h0100;
  localparam addr_t A_SH_W_SET_ID     = 13'h012C;
  localparam addr_t A_SH_W_CRC        = 13'h0130;
  localparam addr_t A_SH_W_NORM_LIMITS  = 13'h0134;
  localparam addr_t A_ACT_W_SHIFT     = 13'h0140;
  localparam addr_t A_ACT_W_SET_ID    = 13'h016C;
  localparam addr_t A_ACT_W_CRC       = 13'h0170;
  localparam addr_t A_ACT_W_NORM_LIMITS = 13'h0174;
  localparam addr_t A_IRQ_STATUS      = 13'h0180;
  localparam addr_t A_IRQ_MASK        = 13'h0184;
  localparam addr_t A_NORM_SNAP_COUNT = 13'h0190;
  localparam addr_t A_NORM_SNAP_SUM   = 13'h0194;
  localparam addr_t A_NORM_SNAP_FRAME = 13'h0198;
  localparam addr_t A_COUNTER         = 13'h0200;
  localparam addr_t A_COUNTER_CLEAR   = 13'h0280;
  localparam addr_t A_LOG             = 13'h0300;
  localparam addr_t A_LOG_STATUS      = 13'h0380;
  localparam addr_t A_LOG_CLEAR       = 13'h0384;
  localparam addr_t A_SH_W1           = 13'h0800;
  localparam addr_t A_ACT_W1          = 13'h1000;
  localparam addr_t A_SH_W2           = 13'h1800;
  localparam addr_t A_ACT_W2          = 13'h1A00;

  localparam int NUM_COUNTERS = 32;
  localparam int LOG_ENTRIES  = 16;

  // weight set, in bank index order
  localparam int W1_WORDS      = 512;
  localparam int W2_WORDS      = 128;
  localparam int SHIFT_WORDS   = 11;
  localparam int SET_WORDS     = 653;
  localparam int IDX_W2        = 512;
  localparam int IDX_SHIFT     = 640;
  localparam int IDX_SET_ID    = 651;
  localparam int IDX_NORM_LIMITS = 652;
  localparam int NUM_HIDDEN    = 32;
  localparam int NUM_SHIFTS    = 81;
  localparam int SHIFT_S1      = 0;
  localparam int SHIFT_S2      = 32;
  localparam int SHIFT_S3      = 48;
  localparam int SHIFT_T       = 80;

  typedef bit [31:0] wset_t[SET_WORDS];

  // Reset shifts: s1 9, s2 and s3 0, t 9
  function automatic bit [31:0] default_shift_word(input int n);
    /* verilator no_inline_task */
    bit [31:0] word;
    word = '0;
    for (int m = 0; m < 8; m++) begin
      int q;
      q = 8 * n + m;
      if (q < SHIFT_S2 || q == SHIFT_T) word[4*m+:4] = 4'd9;
    end
    return word;
  endfunction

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
  localparam int C_SLICE_PARITY        = 30;
  localparam int C_NORM_FLAGGED_FRAMES = 31;

  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
    "ROW_CRC_ERRORS", "ROW_LENGTH_ERRORS", "ROW_INDEX_ERRORS", "MISSING_ROWS",
    "FRAME_GAPS", "TRUNCATED_FRAMES", "TRAILER_MISMATCHES", "DROPPED_BEATS",
    "SATURATED_PIXELS", "FRAMES_IN", "FRAMES_OUT", "MISSING_SLICES",
    "DEGRADED_SLICES", "FORCED_INTRA_BLOCKS", "SUBSTITUTED_BLOCKS", "LB_CORRECTED",
    "LB_UNCORRECTABLE", "REF_CORRECTED", "REF_UNCORRECTABLE", "OB_CORRECTED",
    "OB_UNCORRECTABLE", "TMR_CORRECTIONS", "PACKETS", "IDLE_WORDS",
    "IN_STALL_CYCLES", "OUT_STALL_CYCLES", "RESTARTS", "WATCHDOG_EXPIRIES",
    "CF_CORRECTED", "CF_UNCORRECTABLE", "SLICE_PARITY", "NORM_FLAGGED_FRAMES"
  };

  // IRQ_STATUS bits
  localparam int IRQ_INPUT_ERROR       = 0;
  localparam int IRQ_MEM_UNCORRECTABLE = 1;
  localparam int IRQ_WATCHDOG          = 2;
  localparam int IRQ_DEGRADED          = 3;
  localparam int IRQ_LOG_OVERFLOW      = 4;
  localparam int IRQ_RESTART_DONE      = 5;
  localparam int IRQ_SEU_CORRECTED     = 6;
  localparam int IRQ_NORM_FLAG         = 7;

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
  localparam int LOG_SLICE_PARITY     = 8'h0E;

  localparam int TRUNC_HEADER  = 1;
  localparam int TRUNC_IDLE    = 2;
  localparam int TRUNC_TRAILER = 3;

  // Register table of the specification, without the arrays
  function automatic void register_table(input bit latent, input bit rad_hard,
                                         ref reg_desc_t table_out[$]);
    /* verilator no_inline_task */
    bit [31:0] version;
    bit [31:0] coding;
    version = 32'h0002_0000 | (32'(rad_hard) << 1) | 32'(latent);
    coding  = latent ? 32'h1 : 32'h0;
    table_out.delete();
    table_out.push_back('{A_ID,              "ID",              ACC_RO,  32'h5041_4145, 32'hFFFF_FFFF});
    table_out.push_back('{A_VERSION,         "VERSION",         ACC_RO,  version,       32'hFFFF_0003});
    table_out.push_back('{A_CTRL,            "CTRL",            ACC_RW,  32'h0000_0001, 32'h0000_0001});
    table_out.push_back('{A_COMMAND,         "COMMAND",         ACC_W1S, 32'h0,         32'h0000_0003});
    table_out.push_back('{A_STATUS,          "STATUS",          ACC_RO,  32'h0,         32'h0FFF_003F});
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
    // LATENT=0 builds hold no weights, so their shift words read 0
    for (int n = 0; n < SHIFT_WORDS; n++) begin
      table_out.push_back('{A_SH_W_SHIFT + addr_t'(4 * n), $sformatf("SH_W_SHIFT(%0d)", n), ACC_RW,
                            latent ? default_shift_word(n) : 32'h0,
                            (n == SHIFT_WORDS - 1) ? 32'h0000_000F : 32'hFFFF_FFFF});
    end
    table_out.push_back('{A_SH_W_SET_ID,     "SH_W_SET_ID",     ACC_RW,  32'h0,         32'h0000_00FF});
    table_out.push_back('{A_SH_W_NORM_LIMITS, "SH_W_NORM_LIMITS", ACC_RW, 32'h0,        32'h07FF_0FFF});
    for (int n = 0; n < SHIFT_WORDS; n++) begin
      table_out.push_back('{A_ACT_W_SHIFT + addr_t'(4 * n), $sformatf("ACT_W_SHIFT(%0d)", n), ACC_RO,
                            latent ? default_shift_word(n) : 32'h0,
                            (n == SHIFT_WORDS - 1) ? 32'h0000_000F : 32'hFFFF_FFFF});
    end
    table_out.push_back('{A_ACT_W_SET_ID,    "ACT_W_SET_ID",    ACC_RO,  32'h0,         32'h0000_00FF});
    table_out.push_back('{A_ACT_W_NORM_LIMITS, "ACT_W_NORM_LIMITS", ACC_RO, 32'h0,      32'h07FF_0FFF});
    table_out.push_back('{A_IRQ_STATUS,      "IRQ_STATUS",      ACC_W1C, 32'h0,         32'h0000_00FF});
    table_out.push_back('{A_IRQ_MASK,        "IRQ_MASK",        ACC_RW,  32'h0000_0007, 32'h0000_00FF});
    table_out.push_back('{A_NORM_SNAP_COUNT, "NORM_SNAP_COUNT", ACC_RO,  32'h0,         32'h8001_07FF});
    table_out.push_back('{A_NORM_SNAP_SUM,   "NORM_SNAP_SUM",   ACC_RO,  32'h0,         32'h003F_FFFF});
    table_out.push_back('{A_NORM_SNAP_FRAME, "NORM_SNAP_FRAME", ACC_RO,  32'h0,         32'hFFFF_FFFF});
    table_out.push_back('{A_COUNTER_CLEAR,   "COUNTER_CLEAR",   ACC_W1S, 32'h0,         32'h0000_0001});
    table_out.push_back('{A_LOG_STATUS,      "LOG_STATUS",      ACC_RO,  32'h0,         32'h0000_011F});
    table_out.push_back('{A_LOG_CLEAR,       "LOG_CLEAR",       ACC_W1S, 32'h0,         32'h0000_0001});
  endfunction

  // Mapped addresses, word aligned
  function automatic bit is_mapped(input addr_t addr);
    /* verilator no_inline_task */
    addr_t word;
    word = {addr[12:2], 2'b00};
    if (word inside {A_ID, A_VERSION, A_CTRL, A_COMMAND, A_STATUS, A_BANK_COUNT,
                     A_IDLE_TIMEOUT, A_FLUSH_TIMEOUT, A_WDOG_LIMIT}) return 1;
    if (word >= A_SH_ROI && word <= A_SH_RC_T7) return 1;
    if (word >= A_ACT_ROI && word <= A_ACT_RC_T7) return 1;
    if (word >= A_SH_W_SHIFT && word <= A_SH_W_NORM_LIMITS) return 1;
    if (word >= A_ACT_W_SHIFT && word <= A_ACT_W_NORM_LIMITS) return 1;
    if (word inside {A_IRQ_STATUS, A_IRQ_MASK, A_COUNTER_CLEAR, A_LOG_STATUS, A_LOG_CLEAR}) return 1;
    if (word >= A_NORM_SNAP_COUNT && word <= A_NORM_SNAP_FRAME) return 1;
    if (word >= A_COUNTER && word < A_COUNTER + addr_t'(4 * NUM_COUNTERS)) return 1;
    if (word >= A_LOG && word < A_LOG + addr_t'(8 * LOG_ENTRIES)) return 1;
    if (word >= A_SH_W1 && word < A_ACT_W2 + addr_t'(4 * W2_WORDS)) return 1;
    return 0;
  endfunction

  // Shadow or active register of bank index n
  function automatic addr_t set_word_addr(input int n, input bit active = 1'b0);
    /* verilator no_inline_task */
    if (n < IDX_W2) return (active ? A_ACT_W1 : A_SH_W1) + addr_t'(4 * n);
    if (n < IDX_SHIFT) return (active ? A_ACT_W2 : A_SH_W2) + addr_t'(4 * (n - IDX_W2));
    if (n < IDX_SET_ID) return (active ? A_ACT_W_SHIFT : A_SH_W_SHIFT) + addr_t'(4 * (n - IDX_SHIFT));
    if (n == IDX_SET_ID) return active ? A_ACT_W_SET_ID : A_SH_W_SET_ID;
    return active ? A_ACT_W_NORM_LIMITS : A_SH_W_NORM_LIMITS;
  endfunction

  function automatic string set_word_name(input int n, input bit active = 1'b0);
    /* verilator no_inline_task */
    string bank;
    bank = active ? "ACT" : "SH";
    if (n < IDX_W2) return $sformatf("%s_W1[%0d]", bank, n);
    if (n < IDX_SHIFT) return $sformatf("%s_W2[%0d]", bank, n - IDX_W2);
    if (n < IDX_SET_ID) return $sformatf("%s_W_SHIFT[%0d]", bank, n - IDX_SHIFT);
    if (n == IDX_SET_ID) return {bank, "_W_SET_ID"};
    return {bank, "_W_NORM_LIMITS"};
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

  // --------------------------------------------------------------------------
  // Weight set words
  // --------------------------------------------------------------------------
  function automatic void set_w1(ref wset_t words, input int j, input int p, input int value);
    /* verilator no_inline_task */
    words[16 * j + p / 4][8*(p%4)+:8] = 8'(value);
  endfunction

  function automatic int get_w1(const ref wset_t words, input int j, input int p);
    /* verilator no_inline_task */
    return int'($signed(words[16 * j + p / 4][8*(p%4)+:8]));
  endfunction

  function automatic void set_w2(ref wset_t words, input int k, input int j, input int value);
    /* verilator no_inline_task */
    words[IDX_W2 + 8 * k + j / 4][8*(j%4)+:8] = 8'(value);
  endfunction

  function automatic int get_w2(const ref wset_t words, input int k, input int j);
    return int'($signed(words[IDX_W2 + 8 * k + j / 4][8*(j%4)+:8]));
  endfunction

  function automatic void set_shift(ref wset_t words, input int q, input int value);
    /* verilator no_inline_task */
    words[IDX_SHIFT + q / 8][4*(q%8)+:4] = 4'(value);
  endfunction

  function automatic int get_shift(const ref wset_t words, input int q);
    /* verilator no_inline_task */
    return int'(words[IDX_SHIFT + q / 8][4*(q%8)+:4]);
  endfunction

  // The default set is computed once, out of line, and read from a copy from
  // then on. Verilator inlines a function at each call and unrolls constant
  // loops, so computing it at every call multiplied the compiled testbench.
  function automatic void compute_default_words(output wset_t words);
    /*verilator no_inline_task*/
    real pi;
    real cu;
    real cv;
    real f;
    real scaled;
    int  v;
    int  u;
    int  weight;
    pi = 3.14159265358979323846;
    for (int n = 0; n < SET_WORDS; n++) words[n] = '0;
    for (int k = 0; k < 16; k++) begin
      v = 0;
      u = 0;
      for (int row = 0; row < 8; row++) begin
        for (int column = 0; column < 8; column++) begin
          if (LUMA_INTRA_SCAN[row][column] == k) begin
            v = row;
            u = column;
          end
        end
      end
      cu = (u == 0) ? $sqrt(1.0 / 8.0) : 0.5;
      cv = (v == 0) ? $sqrt(1.0 / 8.0) : 0.5;
      for (int i = 0; i < 64; i++) begin
        f = cu * cv * $cos((2.0 * (i % 8) + 1.0) * u * pi / 16.0)
                    * $cos((2.0 * (i / 8) + 1.0) * v * pi / 16.0);
        scaled = 512.0 * f;
        weight = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
        // W1 = [D; -D]
        words[16 * k + i / 4][8*(i%4)+:8] = 8'(weight);
        words[16 * (k + 16) + i / 4][8*(i%4)+:8] = 8'(-weight);
      end
      // W2 = [I, -I]
      words[IDX_W2 + 8 * k + k / 4][8*(k%4)+:8] = 8'(1);
      words[IDX_W2 + 8 * k + (k + 16) / 4][8*((k+16)%4)+:8] = 8'(-1);
    end
    for (int n = 0; n < SHIFT_WORDS; n++) words[IDX_SHIFT + n] = default_shift_word(n);
  endfunction

  wset_t default_words;
  bit    default_words_ready = 1'b0;

  function automatic void default_set(output wset_t words);
    /* verilator no_inline_task */
    if (!default_words_ready) begin
      compute_default_words(default_words);
      default_words_ready = 1'b1;
    end
    words = default_words;
  endfunction

  function automatic bit [31:0] default_set_word(input int n);
    if (!default_words_ready) begin
      compute_default_words(default_words);
      default_words_ready = 1'b1;
    end
    return default_words[n];
  endfunction

  // D[k][i], the release 1.0 table, which W1 holds in rows 0 to 15
  function automatic int default_weight(input int k, input int i);
    /* verilator no_inline_task */
    if (!default_words_ready) begin
      compute_default_words(default_words);
      default_words_ready = 1'b1;
    end
    return int'($signed(default_words[16 * k + i / 4][8*(i%4)+:8]));
  endfunction



  // A single-layer set (table w of 16 x 64, latent shifts s, decoder shift
  // t) carried over: W1 = [w; -w], W2 = [I, -I], s1 = [s, s], s2 = s3 = 0.
  // Every entry of w must lie in -127 to +127.
  function automatic void carried_set(input int w[16][64], input int s[16], input int t,
                                      input int set_id, output wset_t words);
    /* verilator no_inline_task */
    default_set(words);
    for (int k = 0; k < 16; k++) begin
      for (int p = 0; p < 64; p++) begin
        set_w1(words, k, p, w[k][p]);
        set_w1(words, 16 + k, p, -w[k][p]);
      end
      set_shift(words, SHIFT_S1 + k, s[k]);
      set_shift(words, SHIFT_S1 + 16 + k, s[k]);
    end
    set_shift(words, SHIFT_T, t);
    words[IDX_SET_ID] = 32'(set_id & 8'hFF);
  endfunction

  // CRC-32 of the 653 words in bank index order
  function automatic bit [31:0] set_crc(const ref wset_t words);
    /* verilator no_inline_task */
    crc32_c    crc;
    bit [31:0] value;
    crc   = new();
    value = 32'hFFFF_FFFF;
    for (int n = 0; n < SET_WORDS; n++) value = crc.add_word(value, words[n]);
    return ~value;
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
