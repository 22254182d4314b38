// ============================================================================
// tb_wstore.sv : register store unit test
// ============================================================================

bind pag_wstore pag_wstore_assert #(
    .LATENT  (LATENT),
    .RAD_HARD(RAD_HARD)
) u_assert (.*);

module tb_wstore;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit LATENT = 1'b1;
  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_wstore";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 600_000;
  localparam int CrcBoundCycles = 1400;
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;
  localparam logic [31:0] DefaultCrc = 32'h7777_78F5;
  localparam logic [12:0] MonErrorAddr = 13'h0304;
  localparam int BankWords = 653;
  localparam int W2Index = 512;
  localparam int ShiftIndex = 640;
  localparam int SetIdIndex = 651;
  localparam int LimitsIndex = 652;
  localparam logic [31:0] LimitsMask = 32'h07FF_0FFF;
  localparam int SnapReads = 300;

  typedef struct packed {
    logic [12:0] addr;
    logic [31:0] value;
  } reset_entry_t;

  // Reset values of section 12.2, but for the monitor's registers and the
  // weight words, which the bank model holds
  localparam logic [31:0] Version = {16'h0002, 14'b0, RAD_HARD, LATENT};
  localparam logic [31:0] Coding = LATENT ? 32'h0000_0001 : 32'h0000_0000;
  localparam reset_entry_t ResetTable[24] = '{
      '{13'h000, 32'h5041_4145},
      '{13'h004, Version},
      '{13'h008, 32'h0000_0001},
      '{13'h00C, 32'h0000_0000},
      '{13'h010, 32'h0000_0000},
      '{13'h014, 32'h0000_0000},
      '{13'h018, 32'h0000_4000},
      '{13'h01C, 32'h0000_0800},
      '{13'h020, 32'h0001_0000},
      '{13'h040, 32'h0100_0100},
      '{13'h044, Coding},
      '{13'h048, 32'h0500_0400},
      '{13'h04C, 32'h0680_05C0},
      '{13'h050, 32'h0780_0700},
      '{13'h054, 32'h0000_07D0},
      '{13'h060, 32'h0100_0100},
      '{13'h064, Coding},
      '{13'h068, 32'h0500_0400},
      '{13'h06C, 32'h0680_05C0},
      '{13'h070, 32'h0780_0700},
      '{13'h074, 32'h0000_07D0},
      '{13'h190, 32'h0000_0000},
      '{13'h194, 32'h0000_0000},
      '{13'h198, 32'h0000_0000}
  };

  // Section 12.5: SH_W_SHIFT[0..3], [4..9] and [10] after reset
  localparam logic [31:0] ShiftReset[11] = '{
      32'h9999_9999,
      32'h9999_9999,
      32'h9999_9999,
      32'h9999_9999,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0009
  };

  // holes of the map, the old weight window 0x400 to 0x7FF included
  localparam logic [12:0] Unmapped[25] = '{
      13'h0024,
      13'h003C,
      13'h0058,
      13'h005C,
      13'h0078,
      13'h00FC,
      13'h0138,
      13'h013C,
      13'h0178,
      13'h017C,
      13'h0188,
      13'h018C,
      13'h019C,
      13'h01FC,
      13'h0284,
      13'h02FC,
      13'h0388,
      13'h03FC,
      13'h0400,
      13'h0404,
      13'h0600,
      13'h07FC,
      13'h1C00,
      13'h1E04,
      13'h1FFC
  };

  localparam logic [31:0] BadRoi[7] = '{
      32'h0100_0000,
      32'h0000_0100,
      32'h0100_0108,
      32'h0108_0100,
      32'h0100_0064,
      32'h0044_0100,
      32'h01FF_01FF
  };

  // Every shadow range: configuration, shifts, set ID and limits, W1 and
  // W2 words
  localparam logic [12:0] ShadowAddr[17] = '{
      13'h0040,
      13'h0044,
      13'h0048,
      13'h004C,
      13'h0050,
      13'h0054,
      13'h0100,
      13'h0114,
      13'h0128,
      13'h012C,
      13'h0134,
      13'h0800,
      13'h0C00,
      13'h0FFC,
      13'h1800,
      13'h1904,
      13'h19FC
  };
  // SH_CODING after E = 3 is written
  localparam logic [31:0] CodingWritten = LATENT ? 32'h0000_0003 : 32'h0000_0000;

  // ==========================================================================
  // DUT and reset
  // ==========================================================================
  logic                                        clk;
  logic                                        rst_n_ext;
  logic                                        rst_sync_n;
  logic          [      2:0]                   rst_tmr_n;
  logic                                        psel;
  logic                                        penable;
  logic                                        pwrite;
  logic          [     12:0]                   paddr;
  logic          [     31:0]                   pwdata;
  logic          [      3:0]                   pstrb;
  logic          [     31:0]                   prdata;
  logic                                        pready;
  logic                                        pslverr;
  hdr_cfg_t                                    hdr_cfg;
  logic                                        hdr_accept;
  logic                                        frame_open;
  misc_cfg_t                                   misc_cfg;
  logic          [      1:0]                   bank_error;
  norm_limits_t  [      1:0]                   norm_limits;
  norm_snap_t                                  norm_snap;
  logic          [      1:0][BANK_COUNT_W-1:0] bank_count;
  logic                                        seq_restart;
  logic                                        restart_busy;
  logic          [OCC_W-1:0]                   occupancy;
  reg_req_t                                    mon_req;
  logic          [     31:0]                   mon_rdata;
  logic                                        mon_err;
  wstore_evt_t                                 wstore_evt;
  wslice_req_t                                 enc_l1_req;
  wslice_req_t                                 enc_l2_req;
  wslice_req_t                                 dec_l1_req;
  wslice_req_t                                 dec_l2_req;
  enc_l1_slice_t                               enc_l1_slice;
  enc_l2_slice_t                               enc_l2_slice;
  dec_l1_slice_t                               dec_l1_slice;
  dec_l2_slice_t                               dec_l2_slice;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  pag_rst_sync #(
      .RAD_HARD(RAD_HARD)
  ) u_rst_sync (
      .clk         (clk),
      .rst_n_i     (rst_n_ext),
      .rst_copy_n_o(rst_tmr_n),
      .rst_n_o     (rst_sync_n)
  );

  pag_wstore #(
      .LATENT  (LATENT),
      .RAD_HARD(RAD_HARD)
  ) u_wstore (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .rst_tmr_n               (rst_tmr_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (3'b000),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .wstore_ingest_hdr_cfg   (hdr_cfg),
      .ingest_wstore_hdr_accept(hdr_accept),
      .ingest_wstore_frame_open(frame_open),
      .wstore_misc_cfg         (misc_cfg),
      .wstore_mode_bank_error  (bank_error),
      .wstore_mode_norm_limits (norm_limits),
      .mode_wstore_norm_snap   (norm_snap),
      .enc_wstore_l1_req       (enc_l1_req),
      .wstore_enc_l1_slice     (enc_l1_slice),
      .enc_wstore_l2_req       (enc_l2_req),
      .wstore_enc_l2_slice     (enc_l2_slice),
      .dec_wstore_l1_req       (dec_l1_req),
      .wstore_dec_l1_slice     (dec_l1_slice),
      .dec_wstore_l2_req       (dec_l2_req),
      .wstore_dec_l2_slice     (dec_l2_slice),
      .seq_wstore_bank_count   (bank_count),
      .wstore_seq_restart      (seq_restart),
      .seq_wstore_restart_busy (restart_busy),
      .link_wstore_occupancy   (occupancy),
      .wstore_mon_req          (mon_req),
      .mon_wstore_rdata        (mon_rdata),
      .mon_wstore_err          (mon_err),
      .wstore_mon_evt          (wstore_evt)
  );

  // Monitor stand-in: answers with its address, refuses one address
  assign mon_rdata = mon_req.valid ? {19'h7FFFF, mon_req.addr} : 32'hDEAD_BEEF;
  assign mon_err   = mon_req.valid && (mon_req.addr == MonErrorAddr);

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  int              errors;
  hdr_cfg_t        hdr_cfg_in_access;
  int              restart_pulses;
  int              tmr_events;
  logic     [31:0] default_word      [BankWords];
  logic     [31:0] bank_model        [        2] [BankWords];
  logic     [31:0] shadow_cfg        [        6];
  int              slice_checks;
  int              cycle_count = 0;
  int              crc_worst = 0;

  always @(posedge clk) begin
    if (seq_restart) restart_pulses++;
    if (wstore_evt.tmr_error) tmr_events++;
    cycle_count++;
  end

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // ==========================================================================
  // Snapshot model, section 12.7
  // ==========================================================================
  // The live snapshot follows every publish. A read of NORM_SNAP_COUNT
  // returns the live snapshot of the cycle before its completing edge and
  // latches its sum and frame number, which NORM_SNAP_SUM and
  // NORM_SNAP_FRAME return until the next such read.
  typedef struct {
    bit          valid;
    bit          flag;
    int unsigned count;
    int unsigned sum;
    logic [31:0] frame_number;
  } snapshot_t;

  snapshot_t snap_live;
  snapshot_t snap_in_access;
  snapshot_t snap_latched;
  int        snap_published;

  always @(posedge clk) begin
    if (norm_snap.valid === 1'b1) begin
      snap_live <= '{1'b1, norm_snap.flag, norm_snap.count, norm_snap.sum, norm_snap.frame_number};
      snap_published <= snap_published + 1;
    end
  end

  function automatic logic [31:0] snap_count_word(input snapshot_t snapshot);
    return LATENT ? {snapshot.valid, 14'b0, snapshot.flag, 5'b0, 11'(snapshot.count)} : '0;
  endfunction

  function automatic logic [31:0] snap_sum_word(input snapshot_t snapshot);
    return LATENT ? 32'(snapshot.sum) : '0;
  endfunction

  function automatic logic [31:0] snap_frame_word(input snapshot_t snapshot);
    return LATENT ? snapshot.frame_number : '0;
  endfunction

  // A snapshot within the ranges of section 7.4
  function automatic norm_snap_t random_snap(input logic [31:0] frame_number);
    norm_snap_t snapshot;
    snapshot.valid        = 1'b1;
    snapshot.count        = 11'($urandom_range(0, 1024));
    snapshot.flag         = 1'($urandom);
    snapshot.sum          = 22'($urandom_range(0, 2_097_152));
    snapshot.frame_number = frame_number;
    return snapshot;
  endfunction

  // One publish, held for one cycle
  task automatic publish(input norm_snap_t snapshot);
    @(negedge clk);
    norm_snap = snapshot;
    @(negedge clk);
    norm_snap = '0;
  endtask

  // ==========================================================================
  // Expected values, from the specification
  // ==========================================================================
  // Scan position k to (vertical, horizontal) frequency, first 16 entries
  // of the reference document's luminance intra zigzag (Figure 9.1)
  localparam int ZigzagV[16] = '{0, 1, 0, 2, 3, 1, 0, 2, 4, 5, 3, 1, 0, 2, 4, 6};
  localparam int ZigzagU[16] = '{0, 0, 1, 0, 0, 1, 2, 1, 0, 0, 1, 2, 3, 2, 1, 0};

  // D[k][p], section 6.2
  function automatic int dct_weight(input int k, input int p);
    real pi;
    real cv;
    real cu;
    real value;
    int  r;
    int  c;
    pi = 3.14159265358979323846;
    r = p / 8;
    c = p % 8;
    cv = (ZigzagV[k] == 0) ? $sqrt(0.5) : 1.0;
    cu = (ZigzagU[k] == 0) ? $sqrt(0.5) : 1.0;
    value = 512.0 * cv * cu / 4.0 * $cos((2 * r + 1) * ZigzagV[k] * pi / 16.0) *
        $cos((2 * c + 1) * ZigzagU[k] * pi / 16.0);
    // halves away from zero
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  // default W1 = [D; -D] and W2 = [I, -I]
  function automatic logic [7:0] default_w1(input int unit, input int p);
    return (unit < 16) ? 8'(dct_weight(unit, p)) : 8'(-dct_weight(unit - 16, p));
  endfunction

  function automatic logic [7:0] default_w2(input int latent, input int unit);
    if (unit == latent) return 8'sd1;
    if (unit == latent + 16) return -8'sd1;
    return 8'd0;
  endfunction

  // Weights of the model by section 12.5
  function automatic logic [7:0] w1_of(input int bank, input int unit, input int p);
    return bank_model[bank][16*unit+p/4][8*(p%4)+:8];
  endfunction

  function automatic logic [7:0] w2_of(input int bank, input int latent, input int unit);
    return bank_model[bank][W2Index+8*latent+unit/4][8*(unit%4)+:8];
  endfunction

  function automatic logic [3:0] shift_of(input int bank, input int q);
    return bank_model[bank][ShiftIndex+q/8][4*(q%8)+:4];
  endfunction

  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [31:0] word);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      crc ^= 32'(word[8*byte_index+:8]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ CrcPoly) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] model_crc(input int bank);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int word = 0; word < BankWords; word++) crc = crc_word(crc, bank_model[bank][word]);
    return ~crc;
  endfunction

  // SH_W_CRC and ACT_W_CRC read 0 in LATENT=0 builds
  function automatic logic [31:0] set_crc(input int bank);
    return LATENT ? model_crc(bank) : '0;
  endfunction

  // Register address of bank word index, in the shadow or the active window
  function automatic logic [12:0] word_addr(input int index, input bit active);
    if (index == LimitsIndex) return active ? REG_ACT_W_NORM_LIMITS : REG_SH_W_NORM_LIMITS;
    if (index < W2Index) return (active ? REG_ACT_W1_BASE : REG_SH_W1_BASE) + 13'(4 * index);
    if (index < ShiftIndex)
      return (active ? REG_ACT_W2_BASE : REG_SH_W2_BASE) + 13'(4 * (index - W2Index));
    return (active ? REG_ACT_W_SHIFT_BASE : REG_SH_W_SHIFT_BASE) + 13'(4 * (index - ShiftIndex));
  endfunction

  // Expected read of a shadow address with the given bank as shadow
  function automatic logic [31:0] shadow_expected(input logic [12:0] addr, input int bank);
    if (addr == REG_SH_W_NORM_LIMITS) return bank_model[bank][LimitsIndex];
    if (addr < REG_ACT_ROI) return shadow_cfg[(addr-REG_SH_ROI)/4];
    if (addr < REG_SH_W_CRC) return bank_model[bank][ShiftIndex+(addr-REG_SH_W_SHIFT_BASE)/4];
    if (addr < REG_ACT_W1_BASE) return bank_model[bank][(addr-REG_SH_W1_BASE)/4];
    return bank_model[bank][W2Index+(addr-REG_SH_W2_BASE)/4];
  endfunction

  // A value that each shadow register would take, a valid ROI included
  function automatic logic [31:0] refused_value(input logic [12:0] addr);
    return (addr == REG_SH_ROI) ? 32'h0040_0040 : (32'h0123_4567 ^ 32'(addr));
  endfunction

  // Word as the bank keeps it: bits 31:4 of SH_W_SHIFT[10], 31:8 of SET_ID
  // and 31:27 and 15:12 of NORM_LIMITS read 0, and unstrobed bytes keep
  // their value. LATENT=0 builds keep the set ID alone.
  function automatic logic [31:0] merged_word(input int index, input logic [31:0] old,
                                              input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] word;
    if (!LATENT && index != SetIdIndex) return '0;
    for (int lane = 0; lane < 4; lane++)
    word[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    if (index == ShiftIndex + 10) word &= 32'h0000_000F;
    if (index == SetIdIndex) word &= 32'h0000_00FF;
    if (index == LimitsIndex) word &= LimitsMask;
    return word;
  endfunction

  task automatic model_reset();
    for (int index = 0; index < BankWords; index++) begin
      bank_model[0][index] = default_word[index];
      bank_model[1][index] = default_word[index];
    end
  endtask

  // Limits of both banks at the mode port, by physical bank
  task automatic check_limits(input string where);
    for (int bank = 0; bank < 2; bank++) begin
      if (norm_limits[bank].block_limit !== bank_model[bank][LimitsIndex][11:0] ||
          norm_limits[bank].frame_limit !== bank_model[bank][LimitsIndex][26:16]) begin
        fail($sformatf("%s: bank %0d limits %h, expected block %h frame %h", where, bank,
                       norm_limits[bank], bank_model[bank][LimitsIndex][11:0],
                       bank_model[bank][LimitsIndex][26:16]));
      end
    end
  endtask

  // ==========================================================================
  // APB master
  // ==========================================================================
  // One transfer, driven on the falling edge and sampled on the rising edge
  // that completes it. A header and a snapshot publish can fall in its
  // access phase.
  task automatic apb(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     input bit header_in_access = 1'b0, input norm_snap_t snap_in_phase = '0);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    penable    = 1'b1;
    hdr_accept = header_in_access;
    if (snap_in_phase.valid) norm_snap = snap_in_phase;
    do @(posedge clk); while (!pready);
    rdata             = prdata;
    err               = pslverr;
    hdr_cfg_in_access = hdr_cfg;
    snap_in_access    = snap_live;
    if (!write && !err && addr[12:2] == REG_NORM_SNAP_COUNT[12:2]) snap_latched = snap_live;
    @(negedge clk);
    psel       = 1'b0;
    penable    = 1'b0;
    hdr_accept = 1'b0;
    if (snap_in_phase.valid) norm_snap = '0;
  endtask

  task automatic write_reg(input logic [12:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic check_reg(input logic [12:0] addr, input logic [31:0] expected,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err !== expect_err)
      fail($sformatf("read %h: pslverr %b, expected %b", addr, err, expect_err));
    if (rdata !== expected) fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
  endtask

  // Accepted write of a shadow bank word, kept in the model
  task automatic write_word(input int bank, input int index, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    write_reg(word_addr(index, 1'b0), data, 1'b0, strb);
    bank_model[bank][index] = merged_word(index, bank_model[bank][index], data, strb);
  endtask

  // Every word of both windows against the model
  task automatic check_banks(input int shadow);
    for (int index = 0; index < BankWords; index++) begin
      check_reg(word_addr(index, 1'b0), bank_model[shadow][index]);
      check_reg(word_addr(index, 1'b1), bank_model[1-shadow][index]);
    end
    check_limits("bank check");
  endtask

  // The three snapshot registers in the order software reads them, each
  // against the model at its read
  task automatic check_snapshot(input string where);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, REG_NORM_SNAP_COUNT, '0, '0, rdata, err);
    if (err !== 1'b0 || rdata !== snap_count_word(snap_in_access))
      fail($sformatf("%s: NORM_SNAP_COUNT %h (pslverr %b), expected %h", where, rdata, err,
                     snap_count_word(snap_in_access)));
    check_reg(REG_NORM_SNAP_SUM, snap_sum_word(snap_latched));
    check_reg(REG_NORM_SNAP_FRAME, snap_frame_word(snap_latched));
  endtask

  // Header accepted in a cycle without a register access
  task automatic header();
    @(negedge clk);
    hdr_accept = 1'b1;
    @(negedge clk);
    hdr_accept = 1'b0;
  endtask

  // Number of cycles until the CRC register shows the model's CRC, read
  // back to back from the cycle after the last write
  task automatic crc_settles(input logic [12:0] addr, input int bank, output int cycles);
    logic [31:0] rdata;
    logic        err;
    int          start;
    start  = cycle_count;
    cycles = -1;
    while (cycle_count - start <= CrcBoundCycles + 8) begin
      apb(1'b0, addr, '0, '0, rdata, err);
      if (rdata === set_crc(bank)) begin
        cycles = cycle_count - start;
        break;
      end
    end
    if (cycles < 0 || cycles > CrcBoundCycles)
      fail($sformatf("CRC at %h not settled within %0d cycles", addr, CrcBoundCycles));
    else if (cycles > crc_worst) crc_worst = cycles;
  endtask

  // ==========================================================================
  // Weight slices
  // ==========================================================================
  function automatic w1_slice_t expected_w1(input int bank, input int line);
    w1_slice_t slice;
    for (int unit = 0; unit < 32; unit++) begin
      for (int column = 0; column < 8; column++) begin
        slice.weight[unit][column] = w1_of(bank, unit, 8 * line + column);
      end
      slice.parity[unit] = ^slice.weight[unit];
    end
    return slice;
  endfunction

  function automatic w2_slice_t expected_w2(input int bank, input int pair);
    w2_slice_t slice;
    for (int row = 0; row < 2; row++) begin
      for (int unit = 0; unit < 32; unit++)
      slice.weight[row][unit] = w2_of(bank, 2 * pair + row, unit);
      for (int group = 0; group < 4; group++)
      slice.parity[row][group] = ^slice.weight[row][8*group+:8];
    end
    return slice;
  endfunction

  function automatic enc_l1_slice_t expected_enc_l1(input int bank, input int line);
    enc_l1_slice_t slice;
    slice.w1 = expected_w1(bank, line);
    for (int unit = 0; unit < 32; unit++) begin
      slice.shift[unit]        = shift_of(bank, unit);
      slice.shift_parity[unit] = ^slice.shift[unit];
    end
    return slice;
  endfunction

  function automatic enc_l2_slice_t expected_enc_l2(input int bank, input int pair);
    enc_l2_slice_t slice;
    slice.w2 = expected_w2(bank, pair);
    for (int row = 0; row < 2; row++) begin
      slice.shift[row]        = shift_of(bank, 32 + 2 * pair + row);
      slice.shift_parity[row] = ^slice.shift[row];
    end
    return slice;
  endfunction

  function automatic dec_l1_slice_t expected_dec_l1(input int bank, input int pair);
    dec_l1_slice_t slice;
    slice.w2 = expected_w2(bank, pair);
    for (int unit = 0; unit < 32; unit++) begin
      slice.shift[unit]        = shift_of(bank, 48 + unit);
      slice.shift_parity[unit] = ^slice.shift[unit];
    end
    return slice;
  endfunction

  function automatic dec_l2_slice_t expected_dec_l2(input int bank, input int line);
    dec_l2_slice_t slice;
    slice.w1           = expected_w1(bank, line);
    slice.shift        = shift_of(bank, 80);
    slice.shift_parity = ^slice.shift;
    return slice;
  endfunction

  // A MAC unit names bank and index in cycle X-1 and reads the slice in
  // cycle X+1. Round 0 requests every index on every port in eight
  // consecutive cycles, as a MAC layer does, round 1 every other cycle with
  // the fields of the idle cycles scrambled. Each port has its own bank and
  // index order, and every slice is checked in each cycle from the second
  // after its request until the next one replaces it.
  task automatic check_slices(input int first_bank);
    localparam int Cycles = 20;
    bit valid[4][Cycles];
    int bank [4][Cycles];
    int index[4][Cycles];
    int shown[4];
    for (int round = 0; round < 2; round++) begin
      for (int port = 0; port < 4; port++) begin
        shown[port] = -1;
        for (int cycle = 0; cycle < Cycles; cycle++) begin
          int step;
          step = (round == 0) ? cycle : cycle / 2;
          valid[port][cycle] = (step < 8) && (round == 0 || cycle % 2 == 0);
          bank[port][cycle] = (first_bank + port + round + (valid[port][cycle] ? 0 : 1)) % 2;
          index[port][cycle] = (port % 2) ? (7 - step % 8) : ((step * 3 + port + round) % 8);
          if (!valid[port][cycle]) index[port][cycle] = (index[port][cycle] + 5) % 8;
        end
      end
      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        // the request of two cycles ago is now shown
        if (cycle >= 2) begin
          for (int port = 0; port < 4; port++) begin
            if (valid[port][cycle-2]) shown[port] = cycle - 2;
          end
        end
        if (!LATENT) begin
          if (enc_l1_slice !== '0 || enc_l2_slice !== '0 || dec_l1_slice !== '0 ||
              dec_l2_slice !== '0) begin
            fail("slice output not 0 in a LATENT=0 build");
          end
        end else begin
          if (shown[0] >= 0 && enc_l1_slice !== expected_enc_l1(
                  bank[0][shown[0]], index[0][shown[0]]
              ))
            fail($sformatf("encoder layer 1 slice, bank %0d line %0d, cycle %0d of round %0d",
                           bank[0][shown[0]], index[0][shown[0]], cycle, round));
          if (shown[1] >= 0 && enc_l2_slice !== expected_enc_l2(
                  bank[1][shown[1]], index[1][shown[1]]
              ))
            fail($sformatf("encoder layer 2 slice, bank %0d pair %0d, cycle %0d of round %0d",
                           bank[1][shown[1]], index[1][shown[1]], cycle, round));
          if (shown[2] >= 0 && dec_l1_slice !== expected_dec_l1(
                  bank[2][shown[2]], index[2][shown[2]]
              ))
            fail($sformatf("decoder layer 1 slice, bank %0d pair %0d, cycle %0d of round %0d",
                           bank[2][shown[2]], index[2][shown[2]], cycle, round));
          if (shown[3] >= 0 && dec_l2_slice !== expected_dec_l2(
                  bank[3][shown[3]], index[3][shown[3]]
              ))
            fail($sformatf("decoder layer 2 slice, bank %0d line %0d, cycle %0d of round %0d",
                           bank[3][shown[3]], index[3][shown[3]], cycle, round));
          if (shown[0] >= 0) slice_checks++;
        end
        enc_l1_req = '{valid: valid[0][cycle], bank: bank[0][cycle], index: 3'(index[0][cycle])};
        enc_l2_req = '{valid: valid[1][cycle], bank: bank[1][cycle], index: 3'(index[1][cycle])};
        dec_l1_req = '{valid: valid[2][cycle], bank: bank[2][cycle], index: 3'(index[2][cycle])};
        dec_l2_req = '{valid: valid[3][cycle], bank: bank[3][cycle], index: 3'(index[3][cycle])};
      end
    end
  endtask

  // ==========================================================================
  // Upsets
  // ==========================================================================
  // Bits of bank 0 that the tests flip, as word and bit of the word as
  // software reads it. NORM_LIMITS keeps bit 25 in its bit 21.
  localparam int FlipWord = 7;
  localparam int FlipWordBit = 20;
  localparam int FlipOtherWord = 600;
  localparam int FlipTBit = 1;
  localparam int FlipSetIdBit = 3;
  localparam int FlipLimitsLow = 9;
  localparam int FlipLimitsHigh = 25;

  if (LATENT && RAD_HARD) begin : g_upset
    task automatic flip_word(input int index, input int position);
      case (index)
        FlipWord: u_wstore.g_bank[0].u_bank.g_tmr.g_word[FlipWord].u_word.g_tmr.copy1_q[position] ^= 1'b1;
        FlipOtherWord:
        u_wstore.g_bank[0].u_bank.g_tmr.g_word[FlipOtherWord].u_word.g_tmr.copy1_q[position] ^= 1'b1;
        ShiftIndex + 10:
        u_wstore.g_bank[0].u_bank.g_tmr.g_word[ShiftIndex+10].u_word.g_tmr.copy1_q[position] ^= 1'b1;
        SetIdIndex:
        u_wstore.g_bank[0].u_bank.g_tmr.g_word[SetIdIndex].u_word.g_tmr.copy1_q[position] ^= 1'b1;
        LimitsIndex: begin
          u_wstore.g_bank[0].u_bank.g_tmr.g_word[LimitsIndex].u_word.g_tmr.copy1_q[
              (position>=16)?position-4 : position] ^= 1'b1;
        end
        default: fail($sformatf("no flip site in word %0d", index));
      endcase
    endtask
    function automatic logic byte_written(input int index);
      return u_wstore.g_bank[0].u_bank.word_en[index];
    endfunction
    task automatic flip_select(input int position);
      u_wstore.g_slices.g_select[0].u_select.g_tmr.copy1_q[position] ^= 1'b1;
    endtask
    task automatic flip_snap(input bit latched, input int position);
      if (latched) u_wstore.g_snap.u_snap.u_latched.g_tmr.copy1_q[position] ^= 1'b1;
      else u_wstore.g_snap.u_snap.u_live.g_tmr.copy1_q[position] ^= 1'b1;
    endtask
  end else if (LATENT) begin : g_upset
    task automatic flip_word(input int index, input int position);
      case (index)
        FlipWord: u_wstore.g_bank[0].u_bank.g_parity.g_word[FlipWord].copy0_q[position] ^= 1'b1;
        FlipOtherWord:
        u_wstore.g_bank[0].u_bank.g_parity.g_word[FlipOtherWord].copy0_q[position] ^= 1'b1;
        ShiftIndex + 10:
        u_wstore.g_bank[0].u_bank.g_parity.g_word[ShiftIndex+10].copy0_q[position] ^= 1'b1;
        SetIdIndex: u_wstore.g_bank[0].u_bank.g_parity.g_word[SetIdIndex].copy0_q[position] ^= 1'b1;
        LimitsIndex: begin
          u_wstore.g_bank[0].u_bank.g_parity.g_word[LimitsIndex].copy0_q[
              (position>=16)?position-4 : position] ^= 1'b1;
        end
        default: fail($sformatf("no flip site in word %0d", index));
      endcase
    endtask
    function automatic logic byte_written(input int index);
      return u_wstore.g_bank[0].u_bank.word_en[index];
    endfunction
    task automatic flip_select(input int position);
      u_wstore.g_slices.g_select[0].u_select.g_parity.copy0_q[position] ^= 1'b1;
    endtask
    task automatic flip_snap(input bit latched, input int position);
      if (latched) u_wstore.g_snap.u_snap.u_latched.g_parity.copy0_q[position] ^= 1'b1;
      else u_wstore.g_snap.u_snap.u_live.g_parity.copy0_q[position] ^= 1'b1;
    endtask
  end else if (RAD_HARD) begin : g_upset
    // the set ID is the only word of a LATENT=0 bank
    task automatic flip_word(input int index, input int position);
      if (index == SetIdIndex)
        u_wstore.g_bank[0].u_bank.g_tmr.g_word[SetIdIndex].u_word.g_tmr.copy1_q[position] ^= 1'b1;
      else fail($sformatf("no word %0d in a LATENT=0 bank", index));
    endtask
    // LATENT=0 builds have no weight words, select or snapshot registers
    function automatic logic byte_written(input int index);
      errors++;
      $error("no word %0d in a LATENT=0 bank", index);
      return 1'b0;
    endfunction
    task automatic flip_select(input int position);
      fail($sformatf("no slice select in a LATENT=0 build, bit %0d", position));
    endtask
    task automatic flip_snap(input bit latched, input int position);
      fail($sformatf("no snapshot registers in a LATENT=0 build, %b bit %0d", latched, position));
    endtask
  end else begin : g_upset
    task automatic flip_word(input int index, input int position);
      if (index == SetIdIndex)
        u_wstore.g_bank[0].u_bank.g_parity.g_word[SetIdIndex].copy0_q[position] ^= 1'b1;
      else fail($sformatf("no word %0d in a LATENT=0 bank", index));
    endtask
    // LATENT=0 builds have no weight words, select or snapshot registers
    function automatic logic byte_written(input int index);
      errors++;
      $error("no word %0d in a LATENT=0 bank", index);
      return 1'b0;
    endfunction
    task automatic flip_select(input int position);
      fail($sformatf("no slice select in a LATENT=0 build, bit %0d", position));
    endtask
    task automatic flip_snap(input bit latched, input int position);
      fail($sformatf("no snapshot registers in a LATENT=0 build, %b bit %0d", latched, position));
    endtask
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    logic [31:0] rdata;
    logic        err;
    int          cycles;
    logic [31:0] frame_number;
    norm_snap_t  snapshot;

    errors         = 0;
    restart_pulses = 0;
    tmr_events     = 0;
    slice_checks   = 0;
    snap_published = 0;
    snap_live      = '{0, 0, 0, 0, '0};
    snap_latched   = '{0, 0, 0, 0, '0};
    snap_in_access = '{0, 0, 0, 0, '0};
    rst_n_ext      = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    hdr_accept     = 1'b0;
    frame_open     = 1'b0;
    bank_count     = '0;
    restart_busy   = 1'b0;
    occupancy      = '0;
    norm_snap      = '0;
    enc_l1_req     = '0;
    enc_l2_req     = '0;
    dec_l1_req     = '0;
    dec_l2_req     = '0;

    // Default set of section 6.2 in the word layout of section 12.5, limits
    // 0. LATENT=0 banks hold the set ID alone and read 0 elsewhere.
    for (int index = 0; index < W2Index; index++) begin
      for (int lane = 0; lane < 4; lane++) begin
        default_word[index][8*lane+:8] = default_w1(index / 16, 4 * (index % 16) + lane);
      end
    end
    for (int index = W2Index; index < ShiftIndex; index++) begin
      for (int lane = 0; lane < 4; lane++) begin
        default_word[index][8*lane+:8] =
            default_w2((index - W2Index) / 8, 4 * ((index - W2Index) % 8) + lane);
      end
    end
    for (int n = 0; n < 11; n++) default_word[ShiftIndex+n] = ShiftReset[n];
    default_word[SetIdIndex]  = 32'h0000_0000;
    default_word[LimitsIndex] = 32'h0000_0000;
    model_reset();
    if (model_crc(0) !== DefaultCrc) begin
      fail($sformatf("model CRC of the default set %h, section 12.5 gives %h", model_crc(0),
                     DefaultCrc));
    end
    if (!LATENT) begin
      foreach (default_word[index]) default_word[index] = '0;
      model_reset();
    end

    // ------------------------------------------------------------------------
    // Reset: a read waiting in reset completes at edge 4
    // ------------------------------------------------------------------------
    repeat (3) @(negedge clk);
    psel  = 1'b1;
    paddr = REG_ID;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    rst_n_ext = 1'b1;
    for (int edge_number = 1; edge_number <= 4; edge_number++) begin
      @(posedge clk);
      if (edge_number < 4 && pready !== 1'b0) begin
        fail($sformatf("pready high before edge %0d", edge_number));
      end
      if (edge_number == 4) begin
        if (pready !== 1'b1) fail("pready low after edge 3");
        if (prdata !== BLOCK_ID || pslverr !== 1'b0) fail($sformatf("first read %h", prdata));
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    // ------------------------------------------------------------------------
    // Reset values
    // ------------------------------------------------------------------------
    foreach (ResetTable[index]) check_reg(ResetTable[index].addr, ResetTable[index].value);
    check_reg(REG_SH_W_SET_ID, 32'h0000_0000);
    check_reg(REG_ACT_W_SET_ID, 32'h0000_0000);
    check_reg(REG_SH_W_NORM_LIMITS, 32'h0000_0000);
    check_reg(REG_ACT_W_NORM_LIMITS, 32'h0000_0000);
    check_reg(REG_SH_W_CRC, LATENT ? DefaultCrc : 32'h0000_0000);
    check_reg(REG_ACT_W_CRC, LATENT ? DefaultCrc : 32'h0000_0000);
    check_banks(1);
    if (misc_cfg.idle_timeout !== 24'h00_4000 || misc_cfg.flush_timeout !== 16'h0800 ||
        misc_cfg.wdog_limit !== 24'h01_0000 || misc_cfg.wdog_restart_en !== 1'b1) begin
      fail("misc configuration reset values");
    end
    if (hdr_cfg.bank !== 1'b0 || hdr_cfg.set_id !== '0 || hdr_cfg.cfg.roi_w_blocks !== 6'd32 ||
        hdr_cfg.cfg.roi_h_blocks !== 6'd32 || hdr_cfg.cfg.e !== E_W'(LATENT)) begin
      fail("header configuration after reset");
    end

    // slices of the default set, both banks, every index
    check_slices(0);
    check_slices(1);

    // ------------------------------------------------------------------------
    // Access types
    // ------------------------------------------------------------------------
    // read-only registers refuse writes and keep their value
    foreach (ResetTable[index]) begin
      automatic logic [12:0] addr = ResetTable[index].addr;
      if (addr inside {13'h000, 13'h004, 13'h010, 13'h014, [13'h060 : 13'h074],
                       [13'h190 : 13'h198]}) begin
        write_reg(addr, 32'hFFFF_FFFF, 1'b1);
        check_reg(addr, ResetTable[index].value);
      end
    end
    write_reg(REG_SH_W_CRC, 32'h1234_5678, 1'b1);
    write_reg(REG_ACT_W_CRC, 32'h1234_5678, 1'b1);
    foreach (ShiftReset[n]) begin
      write_reg(REG_ACT_W_SHIFT_BASE + 13'(4 * n), 32'h1234_5678, 1'b1);
      check_reg(REG_ACT_W_SHIFT_BASE + 13'(4 * n), default_word[ShiftIndex+n]);
    end
    write_reg(REG_ACT_W_SET_ID, 32'h0000_0012, 1'b1);
    check_reg(REG_ACT_W_SET_ID, 32'h0000_0000);
    write_reg(REG_ACT_W_NORM_LIMITS, 32'h0123_0456, 1'b1);
    check_reg(REG_ACT_W_NORM_LIMITS, 32'h0000_0000);
    write_reg(REG_ACT_W1_BASE + 13'h010, 32'h1234_5678, 1'b1);
    write_reg(REG_ACT_W1_BASE + 13'h7FC, 32'h1234_5678, 1'b1);
    write_reg(REG_ACT_W2_BASE, 32'h1234_5678, 1'b1);
    write_reg(REG_ACT_W2_BASE + 13'h1FC, 32'h1234_5678, 1'b1);
    check_reg(REG_ACT_W1_BASE + 13'h010, default_word[4]);
    check_reg(REG_ACT_W1_BASE + 13'h7FC, default_word[511]);
    check_reg(REG_ACT_W2_BASE, default_word[W2Index]);
    check_reg(REG_ACT_W2_BASE + 13'h1FC, default_word[ShiftIndex-1]);
    check_limits("after refused writes");

    // unmapped addresses, paddr[1:0] ignored
    foreach (Unmapped[index]) begin
      check_reg(Unmapped[index], '0, 1'b1);
      check_reg(Unmapped[index] + 13'h003, '0, 1'b1);
      write_reg(Unmapped[index], 32'hFFFF_FFFF, 1'b1);
    end
    check_reg(REG_SH_W1_BASE, default_word[0]);
    check_reg(REG_SH_W2_BASE, default_word[W2Index]);

    // byte strobes, and paddr[1:0] ignored
    write_reg(REG_IDLE_TIMEOUT, 32'hAABB_CCDD, 1'b0, 4'b0010);
    check_reg(REG_IDLE_TIMEOUT, 32'h0000_CC00);
    write_reg(REG_IDLE_TIMEOUT + 13'h003, 32'h1122_3344, 1'b0, 4'b0101);
    check_reg(REG_IDLE_TIMEOUT + 13'h001, 32'h0022_CC44);
    write_reg(REG_FLUSH_TIMEOUT, 32'hFFFF_0040);
    write_reg(REG_WDOG_LIMIT, 32'hFF12_3456);
    write_reg(REG_CTRL, 32'hFFFF_FFFE);
    check_reg(REG_CTRL, 32'h0000_0000);
    check_reg(REG_FLUSH_TIMEOUT, 32'h0000_0040);
    check_reg(REG_WDOG_LIMIT, 32'h0012_3456);
    if (misc_cfg.idle_timeout !== 24'h22_CC44 || misc_cfg.flush_timeout !== 16'h0040 ||
        misc_cfg.wdog_limit !== 24'h12_3456 || misc_cfg.wdog_restart_en !== 1'b0) begin
      fail("misc configuration after writes");
    end
    write_reg(REG_CTRL, 32'hFFFF_FFFF);
    check_reg(REG_CTRL, 32'h0000_0001);
    if (misc_cfg.wdog_restart_en !== 1'b1) fail("CTRL.WDOG_RESTART_EN after a write of 1");

    // SH_ROI checks the merged value
    foreach (BadRoi[index]) write_reg(REG_SH_ROI, BadRoi[index], 1'b1);
    write_reg(REG_SH_ROI, 32'h0000_0003, 1'b1, 4'b0001);
    check_reg(REG_SH_ROI, 32'h0100_0100);
    write_reg(REG_SH_ROI, 32'hFE80_FE40);
    check_reg(REG_SH_ROI, 32'h0080_0040);
    write_reg(REG_SH_ROI, 32'h0000_0008, 1'b0, 4'b0001);
    check_reg(REG_SH_ROI, 32'h0080_0008);
    write_reg(REG_SH_CODING, 32'h0000_0003);
    check_reg(REG_SH_CODING, LATENT ? 32'h0000_0003 : 32'h0000_0000);
    write_reg(REG_SH_RC_T12, 32'hFFFF_FFFF);
    check_reg(REG_SH_RC_T12, 32'h0FFF_0FFF);
    write_reg(REG_SH_RC_T34, 32'hF123_FABC);
    check_reg(REG_SH_RC_T34, 32'h0123_0ABC);
    write_reg(REG_SH_RC_T7, 32'h1234_5678);
    check_reg(REG_SH_RC_T7, 32'h0000_0678);
    check_reg(REG_ACT_ROI, 32'h0100_0100);

    // monitor registers are forwarded with the 13-bit address
    check_reg(REG_COUNTER_BASE, {19'h7FFFF, REG_COUNTER_BASE});
    check_reg(REG_COUNTER_BASE + 13'(4 * CNT_SLICE_PARITY), {
              19'h7FFFF, REG_COUNTER_BASE + 13'(4 * CNT_SLICE_PARITY)});
    check_reg(REG_COUNTER_BASE + 13'h07C, {19'h7FFFF, REG_COUNTER_BASE + 13'h07C});
    check_reg(REG_IRQ_STATUS, {19'h7FFFF, REG_IRQ_STATUS});
    check_reg(REG_IRQ_MASK, {19'h7FFFF, REG_IRQ_MASK});
    check_reg(REG_LOG_BASE + 13'h07C, {19'h7FFFF, REG_LOG_BASE + 13'h07C});
    check_reg(REG_LOG_STATUS, {19'h7FFFF, REG_LOG_STATUS});
    check_reg(REG_LOG_CLEAR, {19'h7FFFF, REG_LOG_CLEAR});
    check_reg(MonErrorAddr, '0, 1'b1);
    write_reg(REG_COUNTER_CLEAR, 32'h0000_0001);
    write_reg(MonErrorAddr, 32'h0000_0001, 1'b1);

    // status inputs
    frame_open    = 1'b1;
    restart_busy  = 1'b1;
    occupancy     = 12'd2048;
    bank_count[0] = 4'd5;
    bank_count[1] = 4'd0;
    check_reg(REG_STATUS, 32'h0800_0006);
    check_reg(REG_BANK_COUNT, 32'h0000_0005);
    check_reg(REG_COMMAND, 32'h0000_0001);
    frame_open   = 1'b0;
    restart_busy = 1'b0;
    occupancy    = '0;

    // restart command, one pulse per write
    write_reg(REG_COMMAND, 32'h0000_0001, 1'b0, 4'b1110);
    write_reg(REG_COMMAND, 32'h0000_0001);
    repeat (2) @(posedge clk);
    if (restart_pulses != 1) fail($sformatf("%0d restart pulses", restart_pulses));

    // ------------------------------------------------------------------------
    // Shadow bank lock
    // ------------------------------------------------------------------------
    bank_count[1] = 4'd2;
    write_reg(REG_SH_W1_BASE + 13'h014, 32'h0102_0304, 1'b1);
    write_reg(REG_SH_W2_BASE + 13'h014, 32'h0102_0304, 1'b1);
    write_reg(REG_SH_W_SHIFT_BASE, 32'h1111_1111, 1'b1);
    write_reg(REG_SH_W_SHIFT_BASE + 13'h028, 32'h0000_0001, 1'b1);
    write_reg(REG_SH_W_SET_ID, 32'h0000_0042, 1'b1);
    write_reg(REG_SH_W_NORM_LIMITS, 32'h0005_0100, 1'b1);
    check_reg(REG_SH_W1_BASE + 13'h014, default_word[5]);
    check_reg(REG_SH_W2_BASE + 13'h014, default_word[W2Index+5]);
    check_reg(REG_SH_W_SHIFT_BASE, default_word[ShiftIndex]);
    check_reg(REG_SH_W_SHIFT_BASE + 13'h028, default_word[ShiftIndex+10]);
    check_reg(REG_SH_W_SET_ID, 32'h0000_0000);
    check_reg(REG_SH_W_NORM_LIMITS, 32'h0000_0000);
    check_reg(REG_SH_W_CRC, set_crc(1));
    check_limits("after writes refused by the lock");
    bank_count[1] = 4'd0;

    // accepted with the active bank in use, byte strobes honoured
    bank_count[0] = 4'd3;
    write_word(1, 5, 32'h0102_0304, 4'b1001);
    check_reg(REG_SH_W1_BASE + 13'h014, bank_model[1][5]);
    write_word(1, W2Index + 17, 32'h7F80_01FF);
    write_word(1, ShiftIndex + 1, 32'h8765_4321);
    write_word(1, ShiftIndex + 5, 32'h0FED_CBA9, 4'b0110);
    write_word(1, ShiftIndex + 10, 32'hFFFF_FFF7);
    check_reg(REG_SH_W_SHIFT_BASE + 13'h028, LATENT ? 32'h0000_0007 : 32'h0000_0000);
    write_word(1, SetIdIndex, 32'hFFFF_FFA5);
    check_reg(REG_SH_W_SET_ID, 32'h0000_00A5);
    write_word(1, LimitsIndex, 32'hFFFF_FFFF);
    check_reg(REG_SH_W_NORM_LIMITS, LATENT ? 32'h07FF_0FFF : 32'h0000_0000);
    check_limits("limits word all ones");
    write_word(1, LimitsIndex, 32'h0000_0000, 4'b0101);
    check_reg(REG_SH_W_NORM_LIMITS, LATENT ? 32'h0700_0F00 : 32'h0000_0000);
    write_word(1, LimitsIndex, 32'hA5C3_7E81, 4'b1010);
    check_reg(REG_SH_W_NORM_LIMITS, LATENT ? 32'h0500_0E00 : 32'h0000_0000);
    write_word(1, LimitsIndex, 32'h0000_0000, 4'b0000);
    check_reg(REG_SH_W_NORM_LIMITS, LATENT ? 32'h0500_0E00 : 32'h0000_0000);
    write_word(1, LimitsIndex, 32'hF2A4_B123);
    check_reg(REG_SH_W_NORM_LIMITS, LATENT ? 32'h02A4_0123 : 32'h0000_0000);
    check_limits("limits word written");
    check_reg(REG_ACT_W1_BASE + 13'h014, default_word[5]);
    check_reg(REG_ACT_W_SET_ID, 32'h0000_0000);
    check_reg(REG_ACT_W_NORM_LIMITS, 32'h0000_0000);
    bank_count[0] = 4'd0;

    // the CRC follows within the stated time
    crc_settles(REG_SH_W_CRC, 1, cycles);
    check_reg(REG_ACT_W_CRC, set_crc(0));

    // slices of the written set
    check_slices(1);

    // ------------------------------------------------------------------------
    // Swap at a header
    // ------------------------------------------------------------------------
    header();
    check_reg(REG_STATUS, 32'h0000_0000);
    if (hdr_cfg.bank !== 1'b0 || hdr_cfg.set_id !== 8'h00 || hdr_cfg.cfg.roi_w_blocks !== 6'd32) begin
      fail("header without a request does not use the active set");
    end

    // a request in the cycle of a header is taken by a later header
    apb(1'b1, REG_COMMAND, 32'h0000_0002, 4'hF, rdata, err, 1'b1);
    if (hdr_cfg_in_access.bank !== 1'b0 || hdr_cfg_in_access.cfg.roi_w_blocks !== 6'd32) begin
      fail("header in the cycle of the request did not use the old set");
    end
    if (hdr_cfg.bank !== 1'b1 || hdr_cfg.set_id !== 8'hA5) begin
      fail("shadow set not offered after the request");
    end
    check_reg(REG_STATUS, 32'h0000_0008);
    check_reg(REG_COMMAND, 32'h0000_0002);
    check_reg(REG_ACT_ROI, 32'h0100_0100);
    if (hdr_cfg.cfg.roi_w_blocks !== 6'd1 || hdr_cfg.cfg.roi_h_blocks !== 6'd16 ||
        hdr_cfg.cfg.rc_thresh[0] !== 12'hFFF || hdr_cfg.cfg.rc_thresh[6] !== 12'h678 ||
        hdr_cfg.cfg.e !== (LATENT ? 2'd3 : 2'd0)) begin
      fail("header configuration with a swap pending");
    end

    // a second request has no further effect; the header takes the swap
    write_reg(REG_COMMAND, 32'h0000_0002);
    header();
    check_reg(REG_STATUS, 32'h0000_0001);
    check_reg(REG_ACT_ROI, 32'h0080_0008);
    check_reg(REG_ACT_CODING, LATENT ? 32'h0000_0003 : 32'h0000_0000);
    check_reg(REG_ACT_RC_T12, 32'h0FFF_0FFF);
    check_reg(REG_ACT_RC_T34, 32'h0123_0ABC);
    check_reg(REG_ACT_RC_T7, 32'h0000_0678);
    check_reg(REG_SH_W_CRC, set_crc(0));
    check_reg(REG_ACT_W_CRC, set_crc(1));
    check_reg(REG_ACT_W_NORM_LIMITS, LATENT ? 32'h02A4_0123 : 32'h0000_0000);
    check_reg(REG_SH_W_NORM_LIMITS, 32'h0000_0000);
    check_banks(0);
    header();
    check_reg(REG_STATUS, 32'h0000_0001);

    // the lock now follows bank 0, the new shadow
    bank_count[0] = 4'd1;
    write_reg(REG_SH_W_SET_ID, 32'h0000_0077, 1'b1);
    write_reg(REG_SH_W2_BASE + 13'h1FC, 32'h0000_0077, 1'b1);
    write_reg(REG_SH_W_NORM_LIMITS, 32'h0000_0077, 1'b1);
    check_reg(REG_SH_W_NORM_LIMITS, 32'h0000_0000);
    bank_count[0] = 4'd0;

    // ------------------------------------------------------------------------
    // Shadow writes while a swap is pending
    // ------------------------------------------------------------------------
    // Shadow set before the request, as written above
    write_reg(REG_SH_ROI, 32'h0010_0020);
    write_word(0, SetIdIndex, 32'h0000_003C);
    write_word(0, LimitsIndex, 32'h0400_0800);
    for (int index = 0; index < 24; index++) begin
      write_word(0, (index * 29 + 11) % SetIdIndex, 32'h9E37_79B9 * (index + 1));
    end
    shadow_cfg = '{
        32'h0010_0020,
        CodingWritten,
        32'h0FFF_0FFF,
        32'h0123_0ABC,
        32'h0780_0700,
        32'h0000_0678
    };
    write_reg(REG_COMMAND, 32'h0000_0002);
    check_reg(REG_COMMAND, 32'h0000_0002);

    // refused on every shadow range, with nothing changed
    foreach (ShadowAddr[index]) begin
      write_reg(ShadowAddr[index], refused_value(ShadowAddr[index]), 1'b1);
      write_reg(ShadowAddr[index], refused_value(ShadowAddr[index]), 1'b1, 4'b0001);
    end
    foreach (ShadowAddr[index]) begin
      check_reg(ShadowAddr[index], shadow_expected(ShadowAddr[index], 0));
    end
    check_reg(REG_STATUS, 32'h0000_0009);
    if (hdr_cfg.bank !== 1'b0 || hdr_cfg.set_id !== 8'h3C || hdr_cfg.cfg.roi_w_blocks !== 6'd4 ||
        hdr_cfg.cfg.roi_h_blocks !== 6'd2 || hdr_cfg.cfg.rc_thresh[4] !== 12'h700) begin
      fail("header configuration changed by a refused shadow write");
    end
    check_limits("after writes refused by a pending swap");

    // other registers stay writable
    write_reg(REG_IDLE_TIMEOUT, 32'h0000_1234);
    check_reg(REG_IDLE_TIMEOUT, 32'h0000_1234);

    // the CRC of the pending set follows its writes
    crc_settles(REG_SH_W_CRC, 0, cycles);

    // a shadow write in the cycle a header takes the swap is refused too
    apb(1'b1, REG_SH_W_NORM_LIMITS, 32'h0000_0099, 4'hF, rdata, err, 1'b1);
    if (err !== 1'b1) fail("limits write in the swap cycle accepted");
    if (hdr_cfg_in_access.bank !== 1'b0 || hdr_cfg_in_access.set_id !== 8'h3C ||
        hdr_cfg_in_access.cfg.roi_w_blocks !== 6'd4) begin
      fail("header taking the swap did not take the shadow set as requested");
    end
    check_reg(REG_STATUS, 32'h0000_0000);
    check_reg(REG_COMMAND, 32'h0000_0000);
    check_reg(REG_ACT_W_SET_ID, 32'h0000_003C);
    check_reg(REG_ACT_W_NORM_LIMITS, LATENT ? 32'h0400_0800 : 32'h0000_0000);
    check_reg(REG_ACT_ROI, 32'h0010_0020);
    check_reg(REG_SH_W_SET_ID, 32'h0000_00A5);
    check_reg(REG_SH_W_NORM_LIMITS, LATENT ? 32'h02A4_0123 : 32'h0000_0000);
    if (hdr_cfg.bank !== 1'b0 || hdr_cfg.set_id !== 8'h3C ||
        hdr_cfg.cfg.roi_w_blocks !== 6'd4) begin
      fail("header configuration after the swap");
    end
    check_limits("after the second swap");
    check_slices(0);

    // once taken, the new shadow accepts writes while its count is 0
    bank_count[1] = 4'd1;
    write_reg(REG_SH_W_SET_ID, 32'h0000_0099, 1'b1);
    write_reg(REG_SH_W1_BASE + 13'h3F0, 32'h0000_0000, 1'b1);
    bank_count[1] = 4'd0;
    write_word(1, SetIdIndex, 32'h0000_0099);
    write_word(1, 252, 32'hFEDC_BA98);
    write_word(1, ShiftIndex + 7, 32'h3C5A_6E01);
    write_word(1, LimitsIndex, 32'h0001_0001);
    write_reg(REG_SH_RC_T56, 32'h0111_0222);
    shadow_cfg[4] = 32'h0111_0222;
    foreach (ShadowAddr[index]) begin
      check_reg(ShadowAddr[index], shadow_expected(ShadowAddr[index], 1));
    end

    // the same for the shadow configuration
    write_reg(REG_COMMAND, 32'h0000_0002);
    apb(1'b1, REG_SH_RC_T56, 32'h0333_0444, 4'hF, rdata, err, 1'b1);
    if (err !== 1'b1) fail("threshold write in the swap cycle accepted");
    if (hdr_cfg_in_access.cfg.rc_thresh[4] !== 12'h222 ||
        hdr_cfg_in_access.cfg.rc_thresh[5] !== 12'h111 || hdr_cfg_in_access.bank !== 1'b1 ||
        hdr_cfg_in_access.set_id !== 8'h99) begin
      fail("header taking the swap did not take the thresholds as requested");
    end
    check_reg(REG_ACT_RC_T56, 32'h0111_0222);
    check_reg(REG_SH_RC_T56, 32'h0111_0222);
    check_reg(REG_ACT_W_SET_ID, 32'h0000_0099);
    check_reg(REG_ACT_W1_BASE + 13'h3F0, LATENT ? 32'hFEDC_BA98 : 32'h0000_0000);
    check_reg(REG_ACT_W_NORM_LIMITS, LATENT ? 32'h0001_0001 : 32'h0000_0000);
    check_reg(REG_STATUS, 32'h0000_0001);
    write_reg(REG_SH_RC_T56, 32'h0555_0666);
    check_reg(REG_SH_RC_T56, 32'h0555_0666);
    check_reg(REG_ACT_RC_T56, 32'h0111_0222);
    shadow_cfg[4] = 32'h0555_0666;

    // both CRCs and both banks follow the model
    crc_settles(REG_ACT_W_CRC, 1, cycles);
    check_reg(REG_SH_W_CRC, set_crc(0));
    check_banks(0);
    check_slices(0);

    // a request in the cycle a header takes the pending one has no effect
    write_reg(REG_COMMAND, 32'h0000_0002);
    apb(1'b1, REG_COMMAND, 32'h0000_0002, 4'hF, rdata, err, 1'b1);
    check_reg(REG_STATUS, 32'h0000_0000);
    header();
    check_reg(REG_STATUS, 32'h0000_0000);
    write_reg(REG_COMMAND, 32'h0000_0002);
    header();
    check_reg(REG_STATUS, 32'h0000_0001);
    check_limits("after the last swap");

    // ------------------------------------------------------------------------
    // Latent-norm snapshot
    // ------------------------------------------------------------------------
    // A read of NORM_SNAP_SUM or NORM_SNAP_FRAME latches nothing, and before
    // the first read of NORM_SNAP_COUNT both read 0
    publish(random_snap(32'h0000_1001));
    check_reg(REG_NORM_SNAP_SUM, 32'h0000_0000);
    check_reg(REG_NORM_SNAP_FRAME, 32'h0000_0000);
    check_snapshot("first snapshot");
    if (LATENT && snap_in_access.frame_number !== 32'h0000_1001)
      fail("first snapshot not the one published");

    // the latched words hold while later snapshots are published
    publish(random_snap(32'h0000_1002));
    publish(random_snap(32'h0000_1003));
    check_reg(REG_NORM_SNAP_SUM, snap_sum_word(snap_latched));
    check_reg(REG_NORM_SNAP_FRAME, snap_frame_word(snap_latched));
    check_snapshot("third snapshot");
    if (LATENT && snap_latched.frame_number !== 32'h0000_1003)
      fail("read of NORM_SNAP_COUNT did not latch the latest snapshot");

    // a publish in the cycle of the read: the read returns and latches the
    // earlier snapshot, the new one is read next
    publish(random_snap(32'h0000_1004));
    frame_number = 32'hFFFF_FFFF;
    apb(1'b0, REG_NORM_SNAP_COUNT, '0, '0, rdata, err, 1'b0, random_snap(frame_number));
    if (LATENT && snap_in_access.frame_number !== 32'h0000_1004)
      fail("the model did not take the earlier snapshot in the cycle of a publish");
    if (err !== 1'b0 || rdata !== snap_count_word(snap_in_access))
      fail($sformatf("NORM_SNAP_COUNT read with a publish: %h, expected %h", rdata,
                     snap_count_word(snap_in_access)));
    check_reg(REG_NORM_SNAP_SUM, snap_sum_word(snap_latched));
    check_reg(REG_NORM_SNAP_FRAME, snap_frame_word(snap_latched));
    check_snapshot("snapshot published in the cycle of a read");
    if (LATENT && snap_latched.frame_number !== frame_number)
      fail("snapshot published in the cycle of the read not read next");

    // writes are refused and latch nothing
    publish(random_snap(32'h0000_1005));
    write_reg(REG_NORM_SNAP_COUNT, 32'hFFFF_FFFF, 1'b1);
    write_reg(REG_NORM_SNAP_SUM, 32'hFFFF_FFFF, 1'b1);
    write_reg(REG_NORM_SNAP_FRAME, 32'hFFFF_FFFF, 1'b1);
    check_reg(REG_NORM_SNAP_SUM, snap_sum_word(snap_latched));
    check_reg(REG_NORM_SNAP_FRAME, snap_frame_word(snap_latched));
    check_snapshot("after refused writes");

    // the extremes of each field
    snapshot = '{
        valid: 1'b1,
        flag: 1'b1,
        count: 11'd1024,
        sum: 22'd2_097_152,
        frame_number: 32'hFFFF_FFFE
    };
    publish(snapshot);
    check_snapshot("largest values");
    snapshot = '{valid: 1'b1, flag: 1'b0, count: 11'd0, sum: 22'd0, frame_number: 32'h0};
    publish(snapshot);
    check_snapshot("smallest values");

    // Snapshots published at random while software reads the three words
    // back to back, as at a small ROI. Every set read must come from one
    // snapshot, the one latched by its NORM_SNAP_COUNT read.
    fork
      begin : publisher
        logic [31:0] number;
        number = 32'h0002_0000;
        forever begin
          repeat ($urandom_range(1, 9)) @(negedge clk);
          norm_snap = random_snap(number);
          number++;
          @(negedge clk);
          norm_snap = '0;
        end
      end
      begin
        for (int read = 0; read < SnapReads; read++) check_snapshot("snapshot under traffic");
      end
    join_any
    disable fork;
    norm_snap = '0;
    if (LATENT && snap_published < SnapReads)
      fail($sformatf("%0d snapshots published under traffic", snap_published));

    // ------------------------------------------------------------------------
    // Upset in one copy
    // ------------------------------------------------------------------------
    tmr_events = 0;
    if (LATENT) begin
      @(negedge clk);
      g_upset.flip_word(FlipWord, FlipWordBit);
      #1;
      if (bank_error !== 2'b00) fail("bank in error in the cycle of the flip");
      @(posedge clk);
      #1;
      if (bank_error !== (RAD_HARD ? 2'b00 : 2'b01))
        fail($sformatf("bank error %b the cycle after the flip", bank_error));
      repeat (2) @(posedge clk);
      if (tmr_events == 0) fail("upset not reported");
    end
    if (LATENT && RAD_HARD) begin
      check_reg(REG_SH_W1_BASE + 13'h01C, bank_model[0][FlipWord]);
      tmr_events = 0;
      repeat (3) @(posedge clk);
      if (tmr_events != 0) fail("upset not voted out");
      check_reg(REG_STATUS, 32'h0000_0001);
      for (int site = 0; site < 5; site++) begin
        tmr_events = 0;
        case (site)
          0: g_upset.flip_word(ShiftIndex + 10, FlipTBit);
          1: g_upset.flip_word(SetIdIndex, FlipSetIdBit);
          2: g_upset.flip_word(FlipOtherWord, FlipWordBit);
          3: g_upset.flip_word(LimitsIndex, FlipLimitsLow);
          default: g_upset.flip_word(LimitsIndex, FlipLimitsHigh);
        endcase
        repeat (3) @(posedge clk);
        if (tmr_events != 1) fail($sformatf("%0d events for one upset at site %0d", tmr_events, site));
        check_limits("limits with one copy flipped");
      end
      check_banks(0);
      check_slices(0);
    end else if (LATENT) begin
      // the bank stays in error until the flipped byte itself is written, a
      // second flip that restores its parity included
      check_reg(REG_STATUS, 32'h0000_0011);
      @(negedge clk);
      g_upset.flip_word(FlipWord, FlipWordBit);
      repeat (3) @(posedge clk);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W1_BASE + 13'h01C, bank_model[0][FlipWord], 1'b0, 4'b1011);
      check_reg(REG_STATUS, 32'h0000_0011);
      if (bank_error !== 2'b01) fail("bank error cleared by a write of the other bytes");
      @(negedge clk);
      g_upset.flip_word(FlipWord, FlipWordBit);
      write_reg(REG_SH_W1_BASE + 13'h01C, bank_model[0][FlipWord], 1'b0, 4'b0100);
      if (bank_error !== 2'b00) fail("bank error kept after the flipped byte was written");
      check_reg(REG_STATUS, 32'h0000_0001);
      check_reg(REG_SH_W1_BASE + 13'h01C, bank_model[0][FlipWord]);

      // a flip in the cycle that writes the byte leaves it clean
      fork
        write_reg(REG_SH_W1_BASE + 13'h01C, bank_model[0][FlipWord], 1'b0, 4'b0100);
        begin
          repeat (2) @(negedge clk);
          #1 g_upset.flip_word(FlipWord, FlipWordBit);
          if (g_upset.byte_written(FlipWord) !== 1'b1)
            fail("flip not in the cycle of the byte write");
        end
      join
      if (bank_error !== 2'b00) fail("bank in error after a flip in the cycle of its write");
      check_reg(REG_STATUS, 32'h0000_0001);
      check_reg(REG_SH_W1_BASE + 13'h01C, bank_model[0][FlipWord]);

      // t and the set ID are one byte each, cleared by a write with strobe 0
      tmr_events = 0;
      @(negedge clk);
      g_upset.flip_word(ShiftIndex + 10, FlipTBit);
      repeat (2) @(posedge clk);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W_SHIFT_BASE + 13'h028, bank_model[0][ShiftIndex+10], 1'b0, 4'b1110);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W_SHIFT_BASE + 13'h028, bank_model[0][ShiftIndex+10], 1'b0, 4'b0001);
      check_reg(REG_STATUS, 32'h0000_0001);
      @(negedge clk);
      g_upset.flip_word(SetIdIndex, FlipSetIdBit);
      repeat (2) @(posedge clk);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W_SET_ID, bank_model[0][SetIdIndex], 1'b0, 4'b0001);
      check_reg(REG_STATUS, 32'h0000_0001);

      // NORM_LIMITS is four bytes: bits 11:8 are cleared by strobe 1 alone,
      // bits 26:24 by strobe 3 alone
      @(negedge clk);
      g_upset.flip_word(LimitsIndex, FlipLimitsLow);
      repeat (2) @(posedge clk);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W_NORM_LIMITS, bank_model[0][LimitsIndex], 1'b0, 4'b1101);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W_NORM_LIMITS, bank_model[0][LimitsIndex], 1'b0, 4'b0010);
      check_reg(REG_STATUS, 32'h0000_0001);
      @(negedge clk);
      g_upset.flip_word(LimitsIndex, FlipLimitsHigh);
      repeat (2) @(posedge clk);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W_NORM_LIMITS, bank_model[0][LimitsIndex], 1'b0, 4'b0111);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_W_NORM_LIMITS, bank_model[0][LimitsIndex], 1'b0, 4'b1000);
      check_reg(REG_STATUS, 32'h0000_0001);
      if (tmr_events != 4) fail($sformatf("%0d parity reports for four flips", tmr_events));
      check_banks(0);
    end else begin
      // a LATENT=0 bank keeps its set ID alone, with its own parity
      @(negedge clk);
      g_upset.flip_word(SetIdIndex, FlipSetIdBit);
      repeat (3) @(posedge clk);
      if (tmr_events != 1) fail($sformatf("%0d reports for one set ID upset", tmr_events));
      if (RAD_HARD) begin
        check_reg(REG_STATUS, 32'h0000_0001);
        check_reg(REG_SH_W_SET_ID, bank_model[0][SetIdIndex]);
      end else begin
        check_reg(REG_STATUS, 32'h0000_0011);
        if (bank_error !== 2'b01) fail("set ID flip did not put the bank in error");
        write_reg(REG_SH_W_SET_ID, bank_model[0][SetIdIndex], 1'b0, 4'b1110);
        check_reg(REG_STATUS, 32'h0000_0011);
        write_reg(REG_SH_W_SET_ID, bank_model[0][SetIdIndex], 1'b0, 4'b0001);
        check_reg(REG_STATUS, 32'h0000_0001);
      end
      check_reg(REG_SH_W_SET_ID, bank_model[0][SetIdIndex]);
      check_banks(0);
    end

    // the slice select and the snapshot registers report their upsets too
    if (LATENT) begin
      check_slices(1);
      tmr_events = 0;
      @(negedge clk);
      // one copy of the select of encoder layer 1, or the bit that the last
      // request set, which leaves it selecting nothing
      for (int position = 0; position < 16; position++) begin
        if (RAD_HARD ? (position == 9) : (u_wstore.slice_select_q[0][position] === 1'b1)) begin
          g_upset.flip_select(position);
        end
      end
      repeat (3) @(posedge clk);
      if (tmr_events != 1) fail($sformatf("%0d reports for one select upset", tmr_events));
      check_slices(0);

      tmr_events = 0;
      publish(random_snap(32'h0003_0000));
      check_snapshot("before the snapshot upsets");
      @(negedge clk);
      g_upset.flip_snap(1'b0, 40);
      repeat (3) @(posedge clk);
      @(negedge clk);
      g_upset.flip_snap(1'b1, 3);
      repeat (3) @(posedge clk);
      if (tmr_events != 2) fail($sformatf("%0d reports for two snapshot upsets", tmr_events));
      if (RAD_HARD) begin
        check_snapshot("snapshot upsets voted out");
      end else begin
        // a new publish and a read of NORM_SNAP_COUNT rewrite both
        publish(random_snap(32'h0003_0001));
        check_snapshot("snapshot rewritten after its upsets");
      end
    end

    if (LATENT && slice_checks == 0) fail("no slice checked");
    $display("%s: CRC settled at most %0d cycles after the last write", Name, crc_worst);
    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
