// ============================================================================
// tb_wstore.sv : register store unit test
// ============================================================================

bind pag_wstore pag_wstore_assert u_assert (.*);

module tb_wstore;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit LATENT = 1'b1;
  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_wstore";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 100_000;
  localparam int CrcStaleCycles = 600;
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;
  localparam logic [11:0] MonErrorAddr = 12'h27C;

  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] value;
  } reset_entry_t;

  // Reset values of section 12.2, but for the monitor's registers
  localparam logic [31:0] Version = {16'h0001, 14'b0, RAD_HARD, LATENT};
  localparam logic [31:0] Coding = LATENT ? 32'h0000_0001 : 32'h0000_0000;
  localparam reset_entry_t ResetTable[29] = '{
      '{12'h000, 32'h5041_4145},
      '{12'h004, Version},
      '{12'h008, 32'h0000_0001},
      '{12'h00C, 32'h0000_0000},
      '{12'h010, 32'h0000_0000},
      '{12'h014, 32'h0000_0000},
      '{12'h018, 32'h0000_4000},
      '{12'h01C, 32'h0000_0800},
      '{12'h020, 32'h0001_0000},
      '{12'h040, 32'h0100_0100},
      '{12'h044, Coding},
      '{12'h048, 32'h0500_0400},
      '{12'h04C, 32'h0680_05C0},
      '{12'h050, 32'h0780_0700},
      '{12'h054, 32'h0000_07D0},
      '{12'h060, 32'h0100_0100},
      '{12'h064, Coding},
      '{12'h068, 32'h0500_0400},
      '{12'h06C, 32'h0680_05C0},
      '{12'h070, 32'h0780_0700},
      '{12'h074, 32'h0000_07D0},
      '{12'h100, 32'h9999_9999},
      '{12'h104, 32'h9999_9999},
      '{12'h108, 32'h0000_0009},
      '{12'h10C, 32'h0000_0000},
      '{12'h120, 32'h9999_9999},
      '{12'h124, 32'h9999_9999},
      '{12'h128, 32'h0000_0009},
      '{12'h12C, 32'h0000_0000}
  };

  localparam logic [11:0] Unmapped[16] = '{
      12'h024,
      12'h03C,
      12'h058,
      12'h05C,
      12'h078,
      12'h0FC,
      12'h114,
      12'h134,
      12'h188,
      12'h1FC,
      12'h288,
      12'h2FC,
      12'h388,
      12'h3FC,
      12'hC00,
      12'hFFC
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

  // Every shadow range: configuration, shifts and set ID, and weight words
  localparam logic [11:0] ShadowAddr[13] = '{
      12'h040,
      12'h044,
      12'h048,
      12'h04C,
      12'h050,
      12'h054,
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h400,
      12'h600,
      12'h7FC
  };
  // SH_CODING after E = 3 is written
  localparam logic [31:0] CodingWritten = LATENT ? 32'h0000_0003 : 32'h0000_0000;

  // ==========================================================================
  // DUT and reset
  // ==========================================================================
  logic                                      clk;
  logic                                      rst_n_ext;
  logic                                      rst_sync_n;
  logic        [      2:0]                   rst_tmr_n;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic        [     11:0]                   paddr;
  logic        [     31:0]                   pwdata;
  logic        [      3:0]                   pstrb;
  logic        [     31:0]                   prdata;
  logic                                      pready;
  logic                                      pslverr;
  hdr_cfg_t                                  hdr_cfg;
  logic                                      hdr_accept;
  logic                                      frame_open;
  misc_cfg_t                                 misc_cfg;
  wbank_t      [      1:0]                   core_bank;
  logic        [      1:0][BANK_COUNT_W-1:0] bank_count;
  logic                                      seq_restart;
  logic                                      restart_busy;
  logic        [OCC_W-1:0]                   occupancy;
  reg_req_t                                  mon_req;
  logic        [     31:0]                   mon_rdata;
  logic                                      mon_err;
  wstore_evt_t                               wstore_evt;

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
      .wstore_core_bank        (core_bank),
      .wstore_mode_bank_error  (bank_error),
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
  assign mon_rdata = mon_req.valid ? {20'hC0FFE, mon_req.addr} : 32'hDEAD_BEEF;
  assign mon_err   = mon_req.valid && (mon_req.addr == MonErrorAddr);

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  int              errors;
  logic     [ 1:0] bank_error;
  hdr_cfg_t        hdr_cfg_in_access;
  int              restart_pulses;
  int              tmr_events;
  logic     [31:0] default_weight    [256];
  logic     [31:0] bank_model        [  2] [260];
  logic     [31:0] shadow_cfg        [  6];

  always @(posedge clk) begin
    if (seq_restart) restart_pulses++;
    if (wstore_evt.tmr_error) tmr_events++;
  end

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // ==========================================================================
  // Expected values, from the specification
  // ==========================================================================
  // Scan position k to (vertical, horizontal) frequency, first 16 entries
  // of the reference document's luminance intra zigzag (Figure 9.1)
  localparam int ZigzagV[16] = '{0, 1, 0, 2, 3, 1, 0, 2, 4, 5, 3, 1, 0, 2, 4, 6};
  localparam int ZigzagU[16] = '{0, 0, 1, 0, 0, 1, 2, 1, 0, 0, 1, 2, 3, 2, 1, 0};

  function automatic int dct_weight(input int k, input int i);
    real pi;
    real cv;
    real cu;
    real value;
    int  r;
    int  c;
    pi = 3.14159265358979323846;
    r = i / 8;
    c = i % 8;
    cv = (ZigzagV[k] == 0) ? $sqrt(0.5) : 1.0;
    cu = (ZigzagU[k] == 0) ? $sqrt(0.5) : 1.0;
    value = 512.0 * cv * cu / 4.0 * $cos((2 * r + 1) * ZigzagV[k] * pi / 16.0) *
        $cos((2 * c + 1) * ZigzagU[k] * pi / 16.0);
    // halves away from zero
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [31:0] word);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      crc ^= 32'(word[8*byte_index+:8]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ CrcPoly) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] set_crc(input int bank);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int word = 0; word < 260; word++) crc = crc_word(crc, bank_model[bank][word]);
    return ~crc;
  endfunction

  // Expected read of a shadow address with the given bank as shadow
  function automatic logic [31:0] shadow_expected(input logic [11:0] addr, input int bank);
    if (addr < REG_ACT_ROI) return shadow_cfg[(addr-REG_SH_ROI)/4];
    if (addr < REG_SH_W_CRC) return bank_model[bank][256+(addr-REG_SH_W_SHIFT0)/4];
    return bank_model[bank][(addr-REG_SH_WEIGHT_BASE)/4];
  endfunction

  // A value that each shadow register would take, a valid ROI included
  function automatic logic [31:0] refused_value(input logic [11:0] addr);
    return (addr == REG_SH_ROI) ? 32'h0040_0040 : (32'h0123_4567 ^ 32'(addr));
  endfunction

  task automatic model_reset();
    for (int bank = 0; bank < 2; bank++) begin
      for (int word = 0; word < 256; word++) bank_model[bank][word] = default_weight[word];
      bank_model[bank][256] = 32'h9999_9999;
      bank_model[bank][257] = 32'h9999_9999;
      bank_model[bank][258] = 32'h0000_0009;
      bank_model[bank][259] = 32'h0000_0000;
    end
  endtask

  // ==========================================================================
  // APB master
  // ==========================================================================
  // One transfer, driven on the falling edge and sampled on the rising edge
  // that completes it. A header can be accepted in its access phase.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     input bit header_in_access = 1'b0);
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
    do @(posedge clk); while (!pready);
    rdata             = prdata;
    err               = pslverr;
    hdr_cfg_in_access = hdr_cfg;
    @(negedge clk);
    psel       = 1'b0;
    penable    = 1'b0;
    hdr_accept = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] expected,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err !== expect_err)
      fail($sformatf("read %h: pslverr %b, expected %b", addr, err, expect_err));
    if (rdata !== expected) fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
  endtask

  // Header accepted in a cycle without a register access
  task automatic header();
    @(negedge clk);
    hdr_accept = 1'b1;
    @(negedge clk);
    hdr_accept = 1'b0;
  endtask

  // Upset of one copy of a weight byte of bank 0
  if (RAD_HARD) begin : g_upset
    task automatic flip();
      u_wstore.g_bank[0].u_bank.g_word[7].g_byte[2].u_byte.g_tmr.copy1_q ^= 8'h10;
    endtask
  end else begin : g_upset
    task automatic flip();
      u_wstore.g_bank[0].u_bank.g_word[7].g_byte[2].u_byte.g_parity.copy0_q ^= 8'h10;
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
    int          shadow;
    int          active;

    errors         = 0;
    restart_pulses = 0;
    tmr_events     = 0;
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

    for (int word = 0; word < 256; word++) begin
      for (int lane = 0; lane < 4; lane++) begin
        default_weight[word][8*lane+:8] = 8'(dct_weight(word / 16, 4 * (word % 16) + lane));
      end
    end
    model_reset();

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
    check_reg(REG_SH_W_CRC, set_crc(1));
    check_reg(REG_ACT_W_CRC, set_crc(0));
    for (int word = 0; word < 256; word++) begin
      check_reg(REG_SH_WEIGHT_BASE + 12'(4 * word), default_weight[word]);
      check_reg(REG_ACT_WEIGHT_BASE + 12'(4 * word), default_weight[word]);
    end
    if (misc_cfg.idle_timeout !== 24'h00_4000 || misc_cfg.flush_timeout !== 16'h0800 ||
        misc_cfg.wdog_limit !== 24'h01_0000 || misc_cfg.wdog_restart_en !== 1'b1) begin
      fail("misc configuration reset values");
    end
    if (hdr_cfg.bank !== 1'b0 || hdr_cfg.set_id !== '0 || hdr_cfg.cfg.roi_w_blocks !== 6'd32 ||
        hdr_cfg.cfg.roi_h_blocks !== 6'd32 || hdr_cfg.cfg.e !== E_W'(LATENT)) begin
      fail("header configuration after reset");
    end
    for (int word = 0; word < 256; word++) begin
      if (core_bank[0].weight[word/16][4*(word%16)+:4] !== default_weight[word] ||
          core_bank[1].weight[word/16][4*(word%16)+:4] !== default_weight[word]) begin
        fail($sformatf("core bank weight word %0d", word));
      end
    end

    // ------------------------------------------------------------------------
    // Access types
    // ------------------------------------------------------------------------
    // read-only registers refuse writes and keep their value
    foreach (ResetTable[index]) begin
      automatic logic [11:0] addr = ResetTable[index].addr;
      if (addr inside {12'h000, 12'h004, 12'h010, 12'h014, [12'h060 : 12'h074], [12'h120 : 12'h12C]}) begin
        write_reg(addr, 32'hFFFF_FFFF, 1'b1);
        check_reg(addr, ResetTable[index].value);
      end
    end
    write_reg(REG_SH_W_CRC, 32'h1234_5678, 1'b1);
    write_reg(REG_ACT_W_CRC, 32'h1234_5678, 1'b1);
    write_reg(REG_ACT_WEIGHT_BASE + 12'h010, 32'h1234_5678, 1'b1);
    check_reg(REG_ACT_WEIGHT_BASE + 12'h010, default_weight[4]);

    // unmapped addresses
    foreach (Unmapped[index]) begin
      check_reg(Unmapped[index], '0, 1'b1);
      write_reg(Unmapped[index], 32'hFFFF_FFFF, 1'b1);
    end

    // byte strobes, and paddr[1:0] ignored
    write_reg(REG_IDLE_TIMEOUT, 32'hAABB_CCDD, 1'b0, 4'b0010);
    check_reg(REG_IDLE_TIMEOUT, 32'h0000_CC00);
    write_reg(REG_IDLE_TIMEOUT + 12'h003, 32'h1122_3344, 1'b0, 4'b0101);
    check_reg(REG_IDLE_TIMEOUT + 12'h001, 32'h0022_CC44);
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

    // monitor registers are forwarded
    check_reg(REG_COUNTER_BASE, {20'hC0FFE, REG_COUNTER_BASE});
    check_reg(REG_IRQ_MASK, {20'hC0FFE, REG_IRQ_MASK});
    check_reg(REG_LOG_CLEAR, {20'hC0FFE, REG_LOG_CLEAR});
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
    write_reg(REG_SH_WEIGHT_BASE + 12'h014, 32'h0102_0304, 1'b1);
    write_reg(REG_SH_W_SHIFT0, 32'h1111_1111, 1'b1);
    write_reg(REG_SH_W_SET_ID, 32'h0000_0042, 1'b1);
    check_reg(REG_SH_WEIGHT_BASE + 12'h014, default_weight[5]);
    check_reg(REG_SH_W_SHIFT0, 32'h9999_9999);
    check_reg(REG_SH_W_SET_ID, 32'h0000_0000);
    check_reg(REG_SH_W_CRC, set_crc(1));
    bank_count[1] = 4'd0;

    // accepted with the active bank in use, byte strobes honoured
    write_reg(REG_SH_WEIGHT_BASE + 12'h014, 32'h0102_0304, 1'b0, 4'b1001);
    bank_model[1][5] = {8'h01, default_weight[5][23:8], 8'h04};
    check_reg(REG_SH_WEIGHT_BASE + 12'h014, bank_model[1][5]);
    write_reg(REG_SH_W_SHIFT1, 32'h8765_4321);
    bank_model[1][257] = 32'h8765_4321;
    write_reg(REG_SH_W_DEC_SHIFT, 32'hFFFF_FFF7);
    bank_model[1][258] = 32'h0000_0007;
    check_reg(REG_SH_W_DEC_SHIFT, 32'h0000_0007);
    write_reg(REG_SH_W_SET_ID, 32'h0000_00A5);
    bank_model[1][259] = 32'h0000_00A5;
    check_reg(REG_ACT_WEIGHT_BASE + 12'h014, default_weight[5]);
    check_reg(REG_ACT_W_SET_ID, 32'h0000_0000);

    // the CRC follows within the stated time, even under shadow reads
    for (int cycle = 0; cycle < CrcStaleCycles; cycle += 4) begin
      check_reg(REG_SH_WEIGHT_BASE + 12'(4 * (cycle % 256)), bank_model[1][cycle%256]);
    end
    check_reg(REG_SH_W_CRC, set_crc(1));
    check_reg(REG_ACT_W_CRC, set_crc(0));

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
    check_reg(REG_ACT_W_SET_ID, 32'h0000_00A5);
    check_reg(REG_ACT_W_SHIFT1, 32'h8765_4321);
    check_reg(REG_ACT_WEIGHT_BASE + 12'h014, bank_model[1][5]);
    check_reg(REG_SH_W_SET_ID, 32'h0000_0000);
    check_reg(REG_SH_WEIGHT_BASE + 12'h014, default_weight[5]);
    check_reg(REG_SH_W_CRC, set_crc(0));
    check_reg(REG_ACT_W_CRC, set_crc(1));
    header();
    check_reg(REG_STATUS, 32'h0000_0001);

    // the lock now follows bank 0, the new shadow
    bank_count[0] = 4'd1;
    write_reg(REG_SH_W_SET_ID, 32'h0000_0077, 1'b1);
    bank_count[0] = 4'd0;

    // ------------------------------------------------------------------------
    // Shadow writes while a swap is pending
    // ------------------------------------------------------------------------
    // Shadow set before the request, as written above
    write_reg(REG_SH_ROI, 32'h0010_0020);
    write_reg(REG_SH_W_SET_ID, 32'h0000_003C);
    bank_model[0][259] = 32'h0000_003C;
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

    // other registers stay writable
    write_reg(REG_IDLE_TIMEOUT, 32'h0000_1234);
    check_reg(REG_IDLE_TIMEOUT, 32'h0000_1234);

    // the CRC of the pending set is unchanged
    repeat (CrcStaleCycles) @(posedge clk);
    check_reg(REG_SH_W_CRC, set_crc(0));

    // a shadow write in the cycle a header takes the swap is refused too
    apb(1'b1, REG_SH_W_SET_ID, 32'h0000_0099, 4'hF, rdata, err, 1'b1);
    if (err !== 1'b1) fail("shadow write in the swap cycle accepted");
    if (hdr_cfg_in_access.bank !== 1'b0 || hdr_cfg_in_access.set_id !== 8'h3C ||
        hdr_cfg_in_access.cfg.roi_w_blocks !== 6'd4) begin
      fail("header taking the swap did not take the shadow set as requested");
    end
    check_reg(REG_STATUS, 32'h0000_0000);
    check_reg(REG_COMMAND, 32'h0000_0000);
    check_reg(REG_ACT_W_SET_ID, 32'h0000_003C);
    check_reg(REG_ACT_ROI, 32'h0010_0020);
    check_reg(REG_SH_W_SET_ID, 32'h0000_00A5);
    if (hdr_cfg.bank !== 1'b0 || hdr_cfg.set_id !== 8'h3C ||
        hdr_cfg.cfg.roi_w_blocks !== 6'd4) begin
      fail("header configuration after the swap");
    end

    // once taken, the new shadow accepts writes while its count is 0
    bank_count[1] = 4'd1;
    write_reg(REG_SH_W_SET_ID, 32'h0000_0099, 1'b1);
    write_reg(REG_SH_WEIGHT_BASE + 12'h3F0, 32'h0000_0000, 1'b1);
    bank_count[1] = 4'd0;
    write_reg(REG_SH_W_SET_ID, 32'h0000_0099);
    bank_model[1][259] = 32'h0000_0099;
    write_reg(REG_SH_WEIGHT_BASE + 12'h3F0, 32'hFEDC_BA98);
    bank_model[1][252] = 32'hFEDC_BA98;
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
    check_reg(REG_ACT_WEIGHT_BASE + 12'h3F0, 32'hFEDC_BA98);
    check_reg(REG_STATUS, 32'h0000_0001);
    write_reg(REG_SH_RC_T56, 32'h0555_0666);
    check_reg(REG_SH_RC_T56, 32'h0555_0666);
    check_reg(REG_ACT_RC_T56, 32'h0111_0222);
    shadow_cfg[4] = 32'h0555_0666;

    // both CRCs follow the model
    repeat (CrcStaleCycles) @(posedge clk);
    check_reg(REG_SH_W_CRC, set_crc(0));
    check_reg(REG_ACT_W_CRC, set_crc(1));

    // a request in the cycle a header takes the pending one has no effect
    write_reg(REG_COMMAND, 32'h0000_0002);
    apb(1'b1, REG_COMMAND, 32'h0000_0002, 4'hF, rdata, err, 1'b1);
    check_reg(REG_STATUS, 32'h0000_0000);
    header();
    check_reg(REG_STATUS, 32'h0000_0000);
    write_reg(REG_COMMAND, 32'h0000_0002);
    header();
    check_reg(REG_STATUS, 32'h0000_0001);

    // ------------------------------------------------------------------------
    // Upset in one copy
    // ------------------------------------------------------------------------
    tmr_events = 0;
    @(negedge clk);
    g_upset.flip();
    #1;
    if (bank_error !== 2'b00) fail("bank in error in the cycle of the flip");
    @(posedge clk);
    #1;
    if (bank_error !== (RAD_HARD ? 2'b00 : 2'b01))
      fail($sformatf("bank error %b the cycle after the flip", bank_error));
    repeat (2) @(posedge clk);
    if (tmr_events == 0) fail("upset not reported");
    if (RAD_HARD) begin
      check_reg(REG_SH_WEIGHT_BASE + 12'h01C, default_weight[7]);
      tmr_events = 0;
      repeat (3) @(posedge clk);
      if (tmr_events != 0) fail("upset not voted out");
      check_reg(REG_STATUS, 32'h0000_0001);
    end else begin
      // the bank stays in error until the flipped byte itself is written, a
      // second flip that restores its parity included
      check_reg(REG_STATUS, 32'h0000_0011);
      @(negedge clk);
      g_upset.flip();
      repeat (3) @(posedge clk);
      check_reg(REG_STATUS, 32'h0000_0011);
      write_reg(REG_SH_WEIGHT_BASE + 12'h01C, default_weight[7], 1'b0, 4'b1011);
      check_reg(REG_STATUS, 32'h0000_0011);
      if (bank_error !== 2'b01) fail("bank error cleared by a write of the other bytes");
      @(negedge clk);
      g_upset.flip();
      write_reg(REG_SH_WEIGHT_BASE + 12'h01C, default_weight[7], 1'b0, 4'b0100);
      if (bank_error !== 2'b00) fail("bank error kept after the flipped byte was written");
      check_reg(REG_STATUS, 32'h0000_0001);
      check_reg(REG_SH_WEIGHT_BASE + 12'h01C, default_weight[7]);

      // a flip in the cycle that writes the byte leaves it clean
      fork
        write_reg(REG_SH_WEIGHT_BASE + 12'h01C, default_weight[7], 1'b0, 4'b0100);
        begin
          repeat (2) @(negedge clk);
          #1 g_upset.flip();
          if (u_wstore.g_bank[0].u_bank.weight_en[7][2] !== 1'b1)
            fail("flip not in the cycle of the byte write");
        end
      join
      if (bank_error !== 2'b00) fail("bank in error after a flip in the cycle of its write");
      check_reg(REG_STATUS, 32'h0000_0001);
      check_reg(REG_SH_WEIGHT_BASE + 12'h01C, default_weight[7]);
    end

    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
