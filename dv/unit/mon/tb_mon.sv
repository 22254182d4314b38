// ============================================================================
// tb_mon.sv : monitor unit test
// ============================================================================

bind pag_mon pag_mon_assert u_assert (.*);

module tb_mon;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_mon";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 400_000;
  localparam int RandomCycles = 60_000;
  localparam int MaxErrors = 20;
  localparam int Counters = 32;
  localparam int LogDepth = 16;
  localparam longint CounterMax = 64'hFFFF_FFFF;

  // Register map
  localparam logic [12:0] AddrIrqStatus = 13'h180;
  localparam logic [12:0] AddrIrqMask = 13'h184;
  localparam logic [12:0] AddrCounter = 13'h200;
  localparam logic [12:0] AddrCounterClear = 13'h280;
  localparam logic [12:0] AddrLog = 13'h300;
  localparam logic [12:0] AddrLogStatus = 13'h380;
  localparam logic [12:0] AddrLogClear = 13'h384;

  // IRQ_STATUS bits
  localparam int BitInput = 0;
  localparam int BitMemory = 1;
  localparam int BitWatchdog = 2;
  localparam int BitDegraded = 3;
  localparam int BitOverflow = 4;
  localparam int BitRestart = 5;
  localparam int BitCorrected = 6;
  localparam int BitNormFlag = 7;
  localparam int IrqBits = 8;

  // IRQ_MASK at reset, and a write that reaches every IRQ bit
  typedef logic [IrqBits-1:0] irq_bits_t;
  localparam irq_bits_t MaskReset = 8'h07;
  localparam logic [31:0] IrqAll = 32'hFF;

  // Counter numbers
  localparam int CntRowCrc = 0;
  localparam int CntRowLength = 1;
  localparam int CntRowIndex = 2;
  localparam int CntMissingRows = 3;
  localparam int CntFrameGaps = 4;
  localparam int CntTruncated = 5;
  localparam int CntTrailer = 6;
  localparam int CntDropped = 7;
  localparam int CntSaturated = 8;
  localparam int CntFramesIn = 9;
  localparam int CntFramesOut = 10;
  localparam int CntMissingSlices = 11;
  localparam int CntDegraded = 12;
  localparam int CntForcedIntra = 13;
  localparam int CntSubstituted = 14;
  localparam int CntLbCorrected = 15;
  localparam int CntLbUncorrectable = 16;
  localparam int CntRefCorrected = 17;
  localparam int CntRefUncorrectable = 18;
  localparam int CntObCorrected = 19;
  localparam int CntObUncorrectable = 20;
  localparam int CntTmr = 21;
  localparam int CntPackets = 22;
  localparam int CntIdleWords = 23;
  localparam int CntInStall = 24;
  localparam int CntOutStall = 25;
  localparam int CntRestarts = 26;
  localparam int CntWatchdog = 27;
  localparam int CntCfCorrected = 28;
  localparam int CntCfUncorrectable = 29;
  localparam int CntSliceParity = 30;
  localparam int CntNormFlagged = 31;

  // Log codes raised by the monitor itself
  localparam logic [7:0] CodeWatchdog = 8'h0A;
  localparam logic [7:0] CodeParity = 8'h0C;

  // Log code of a weight slice parity error, raised by pag_mode
  localparam logic [7:0] CodeSliceParity = 8'h0E;

  typedef struct {
    logic [7:0]  code;
    logic [23:0] detail;
    logic [31:0] frame;
  } entry_t;

  // ==========================================================================
  // DUT and reset
  // ==========================================================================
  logic                             clk;
  logic                             rst_n_ext;
  logic                             rst_sync_n;
  logic           [            2:0] rst_tmr_n;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic           [ APB_ADDR_W-1:0] paddr;
  logic           [ APB_DATA_W-1:0] pwdata;
  logic           [            3:0] pstrb;
  reg_req_t                         req;
  logic           [ APB_DATA_W-1:0] mon_wstore_rdata;
  logic                             mon_wstore_err;
  misc_cfg_t                        misc_cfg;
  logic                             s_axis_tvalid;
  logic                             s_axis_tready;
  logic                             m_axis_tready;
  logic                             seq_mon_admit;
  logic                             mon_seq_wdog_restart;
  logic           [FRAME_NUM_W-1:0] frame_number;
  ingest_evt_t                      ingest_evt;
  blockscan_evt_t                   blockscan_evt;
  refstore_evt_t                    refstore_evt;
  mode_evt_t                        mode_evt;
  bcode_evt_t                       bcode_evt;
  link_evt_t                        link_evt;
  seq_evt_t                         seq_evt;
  wstore_evt_t                      wstore_evt;
  log_req_t                         ingest_log;
  log_req_t                         blockscan_log;
  log_req_t                         refstore_log;
  log_req_t                         link_log;
  log_req_t                         seq_log;
  log_req_t                         bcode_log;
  log_req_t                         mode_log;
  logic                             irq;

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

  pag_mon #(
      .RAD_HARD(RAD_HARD)
  ) u_mon (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .rst_tmr_n              (rst_tmr_n),
      .psel                   (psel),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .wstore_mon_req         (req),
      .mon_wstore_rdata       (mon_wstore_rdata),
      .mon_wstore_err         (mon_wstore_err),
      .wstore_mon_misc_cfg    (misc_cfg),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tready          (s_axis_tready),
      .m_axis_tready          (m_axis_tready),
      .seq_mon_admit          (seq_mon_admit),
      .mon_seq_wdog_restart   (mon_seq_wdog_restart),
      .ingest_mon_frame_number(frame_number),
      .ingest_mon_evt         (ingest_evt),
      .blockscan_mon_evt      (blockscan_evt),
      .refstore_mon_evt       (refstore_evt),
      .mode_mon_evt           (mode_evt),
      .bcode_mon_evt          (bcode_evt),
      .link_mon_evt           (link_evt),
      .seq_mon_evt            (seq_evt),
      .wstore_mon_evt         (wstore_evt),
      .ingest_mon_log         (ingest_log),
      .blockscan_mon_log      (blockscan_log),
      .refstore_mon_log       (refstore_log),
      .link_mon_log           (link_log),
      .seq_mon_log            (seq_log),
      .bcode_mon_log          (bcode_log),
      .mode_mon_log           (mode_log),
      .irq                    (irq)
  );

  // The bus side of pag_wstore: a transfer is taken in its setup phase and
  // reaches the monitor in the access phase, once the port has opened on
  // the first edge after reset
  logic     port_open_q;
  logic     setup_done_q;
  reg_req_t request_q;
  logic     access;
  logic     capture;

  assign access  = psel && penable && port_open_q;
  assign capture = psel && !access;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      port_open_q  <= 1'b0;
      setup_done_q <= 1'b0;
      request_q    <= '0;
    end else begin
      port_open_q  <= 1'b1;
      setup_done_q <= capture;
      if (capture) begin
        request_q <= '{valid: 1'b1, write: pwrite, addr: paddr, wdata: pwdata, strb: pstrb};
      end
    end
  end

  assign req = '{
          valid: setup_done_q && port_open_q,
          write: request_q.write,
          addr: request_q.addr,
          wdata: request_q.wdata,
          strb: request_q.strb
      };

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  int            errors;
  longint        cycle;
  bit            checks_on;
  logic   [31:0] seen_rdata;
  logic          seen_err;
  bit            first_cycle_after_reset;

  // reference model
  longint        m_count                 [Counters];
  int            m_pending               [Counters];
  irq_bits_t     m_status;
  irq_bits_t     m_mask;
  logic          m_irq;
  entry_t        m_log                   [       $];
  logic          m_overflow;
  longint        m_wdog_count;
  logic          m_wdog_expire;
  logic          m_wdog_fired;
  bit            m_cleared;

  // statistics
  int            reads_checked;
  int            saturated_seen;
  int            overflows_seen;
  int            expiries_seen;
  int            restarts_seen;
  int            read_meets_increment;
  int            clear_meets_increment;
  int            w1c_meets_cause;
  int            log_clear_meets_error;
  int            multi_log_cycles;
  int            resets_done;

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $error("%s: cycle %0d: %s", Name, cycle, message);
    end
  endfunction

  function automatic void expect_equal(input string what, input longint actual,
                                       input longint expected);
    if (actual != expected) begin
      fail($sformatf("%s is %h, expected %h", what, actual, expected));
    end
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic void model_reset();
    foreach (m_count[n]) m_count[n] = 0;
    foreach (m_pending[n]) m_pending[n] = 0;
    m_status      = '0;
    m_mask        = MaskReset;
    m_irq         = 1'b0;
    m_log         = {};
    m_overflow    = 1'b0;
    m_wdog_count  = 0;
    m_wdog_expire = 1'b0;
    m_wdog_fired  = 1'b0;
  endfunction

  function automatic bit any_tmr_error();
    return ingest_evt.tmr_error || blockscan_evt.tmr_error || refstore_evt.tmr_error ||
           mode_evt.tmr_error || bcode_evt.tmr_error || link_evt.tmr_error ||
           seq_evt.tmr_error || wstore_evt.tmr_error;
  endfunction

  // Expected read data and error of an access in the current state
  function automatic void model_access(input reg_req_t access, output logic [31:0] data,
                                       output logic err);
    int     word;
    int     index;
    entry_t entry;
    bit     read_only;
    word      = int'(access.addr[12:2]);
    data      = '0;
    err       = 1'b0;
    read_only = 1'b0;
    if (word == int'(AddrIrqStatus[12:2])) begin
      data = 32'(m_status);
    end else if (word == int'(AddrIrqMask[12:2])) begin
      data = 32'(m_mask);
    end else if (word >= int'(AddrCounter[12:2]) && word < int'(AddrCounter[12:2]) + Counters) begin
      data      = 32'(m_count[word-int'(AddrCounter[12:2])]);
      read_only = 1'b1;
    end else if (word == int'(AddrCounterClear[12:2])) begin
      data = '0;
    end else if (word >= int'(AddrLog[12:2]) && word < int'(AddrLog[12:2]) + 2 * LogDepth) begin
      index = (word - int'(AddrLog[12:2])) / 2;
      if (index < m_log.size()) begin
        entry = m_log[index];
        data  = word[0] ? entry.frame : {entry.code, entry.detail};
      end
      read_only = 1'b1;
    end else if (word == int'(AddrLogStatus[12:2])) begin
      data      = {23'd0, m_overflow, 3'd0, 5'(m_log.size())};
      read_only = 1'b1;
    end else if (word == int'(AddrLogClear[12:2])) begin
      data = '0;
    end else begin
      err = 1'b1;
    end
    if (access.write && read_only) begin
      err = 1'b1;
    end
    if (err && !access.write) begin
      data = '0;
    end
  endfunction

  // One clock edge with the inputs of this cycle
  function automatic void model_step();
    int              inc           [Counters];
    bit              tmr;
    bit              counter_clear;
    bit              log_clear;
    bit              write_ok;
    irq_bits_t       w1c;
    irq_bits_t       set;
    irq_bits_t       byte0;
    log_req_t        requests      [       $];
    log_req_t        winner;
    bit              waiting;
    logic     [31:0] unused_data;
    logic            err;

    model_access(req, unused_data, err);
    write_ok      = req.valid && req.write && !err;
    byte0         = req.strb[0] ? req.wdata[IrqBits-1:0] : '0;
    counter_clear = write_ok && req.addr[12:2] == AddrCounterClear[12:2] && byte0[0];
    log_clear     = write_ok && req.addr[12:2] == AddrLogClear[12:2] && byte0[0];
    w1c           = (write_ok && req.addr[12:2] == AddrIrqStatus[12:2]) ? byte0 : '0;
    tmr           = any_tmr_error();

    // counter increments
    foreach (inc[n]) inc[n] = 0;
    inc[CntRowCrc]           = int'(ingest_evt.row_crc_error);
    inc[CntRowLength]        = int'(ingest_evt.row_length_error);
    inc[CntRowIndex]         = int'(ingest_evt.row_index_error);
    inc[CntMissingRows]      = int'(ingest_evt.missing_rows);
    inc[CntFrameGaps]        = int'(ingest_evt.frame_gap);
    inc[CntTruncated]        = int'(ingest_evt.truncated);
    inc[CntTrailer]          = int'(ingest_evt.trailer_mismatch);
    inc[CntDropped]          = int'(ingest_evt.dropped_beat);
    inc[CntSaturated]        = int'(ingest_evt.saturated_pixels);
    inc[CntFramesIn]         = int'(ingest_evt.frame_in);
    inc[CntFramesOut]        = int'(bcode_evt.frame_out);
    inc[CntMissingSlices]    = int'(bcode_evt.missing_slice);
    inc[CntDegraded]         = int'(bcode_evt.degraded_slice);
    inc[CntForcedIntra]      = int'(mode_evt.forced_intra_block);
    inc[CntSubstituted]      = int'(mode_evt.substituted_block);
    inc[CntLbCorrected]      = int'(blockscan_evt.lb_corrected);
    inc[CntLbUncorrectable]  = int'(blockscan_evt.lb_uncorrectable);
    inc[CntRefCorrected]     = int'(refstore_evt.ref_corrected);
    inc[CntRefUncorrectable] = int'(refstore_evt.ref_uncorrectable);
    inc[CntObCorrected]      = int'(link_evt.ob_corrected);
    inc[CntObUncorrectable]  = int'(link_evt.ob_uncorrectable);
    inc[CntTmr]              = int'(tmr);
    inc[CntPackets]          = int'(link_evt.packet);
    inc[CntIdleWords]        = int'(link_evt.idle_word);
    inc[CntInStall]          = int'(ingest_evt.in_stall);
    inc[CntOutStall]         = int'(link_evt.out_stall);
    inc[CntRestarts]         = int'(seq_evt.restart_done);
    inc[CntWatchdog]         = int'(m_wdog_expire);
    inc[CntCfCorrected]      = int'(bcode_evt.cf_corrected);
    inc[CntCfUncorrectable]  = int'(bcode_evt.cf_uncorrectable);
    inc[CntSliceParity]      = int'(mode_evt.slice_parity);
    inc[CntNormFlagged]      = int'(bcode_evt.frame_flagged);

    // meeting statistics
    if (req.valid && !req.write && req.addr[12:7] == AddrCounter[12:7] &&
        int'(req.addr[6:2]) < Counters && m_pending[int'(req.addr[6:2])] != 0) begin
      read_meets_increment++;
    end
    if (counter_clear && m_pending.sum() != 0) clear_meets_increment++;
    m_cleared = counter_clear;

    // an event is added at the end of the cycle after it
    foreach (m_count[n]) begin
      if (counter_clear) begin
        m_count[n] = 0;
      end else begin
        if (m_count[n] < CounterMax && m_count[n] + m_pending[n] >= CounterMax) saturated_seen++;
        m_count[n] = (m_count[n] + m_pending[n] > CounterMax) ? CounterMax :
            m_count[n] + m_pending[n];
      end
    end
    foreach (m_pending[n]) m_pending[n] = inc[n];

    // log requests of the cycle
    if (ingest_log.valid) requests.push_back(ingest_log);
    if (blockscan_log.valid) requests.push_back(blockscan_log);
    if (refstore_log.valid) requests.push_back(refstore_log);
    if (link_log.valid) requests.push_back(link_log);
    if (seq_log.valid) requests.push_back(seq_log);
    if (bcode_log.valid) requests.push_back(bcode_log);
    if (mode_log.valid) requests.push_back(mode_log);
    if (m_wdog_expire) requests.push_back('{valid: 1'b1, code: CodeWatchdog, detail: '0});
    if (!RAD_HARD && tmr) requests.push_back('{valid: 1'b1, code: CodeParity, detail: '0});
    if (requests.size() > 1) multi_log_cycles++;

    set = '0;
    if (log_clear) begin
      if (requests.size() != 0) log_clear_meets_error++;
      m_log      = {};
      m_overflow = 1'b0;
    end else if (requests.size() != 0) begin
      winner = requests[0];
      foreach (requests[i]) begin
        if (requests[i].code < winner.code) winner = requests[i];
      end
      if (m_log.size() < LogDepth) begin
        m_log.push_back('{code: winner.code, detail: winner.detail, frame: frame_number});
      end else begin
        m_overflow       = 1'b1;
        set[BitOverflow] = 1'b1;
        overflows_seen++;
      end
    end

    // alarm
    set[BitInput] = ingest_evt.row_crc_error || ingest_evt.row_length_error ||
                    ingest_evt.row_index_error || ingest_evt.truncated || ingest_evt.frame_gap ||
                    ingest_evt.trailer_mismatch;
    set[BitMemory] = blockscan_evt.lb_uncorrectable || refstore_evt.ref_uncorrectable ||
                     link_evt.ob_uncorrectable || bcode_evt.cf_uncorrectable ||
                     (!RAD_HARD && tmr);
    set[BitWatchdog] = m_wdog_expire;
    set[BitDegraded] = bcode_evt.degraded_slice;
    set[BitRestart] = seq_evt.restart_done;
    set[BitCorrected] = blockscan_evt.lb_corrected || refstore_evt.ref_corrected ||
                        link_evt.ob_corrected || bcode_evt.cf_corrected ||
                        mode_evt.slice_parity || (RAD_HARD && tmr);
    set[BitNormFlag] = bcode_evt.frame_flagged;
    if ((w1c & set) != 0) w1c_meets_cause++;
    m_status = (m_status & ~w1c) | set;
    if (write_ok && req.addr[12:2] == AddrIrqMask[12:2]) begin
      m_mask = req.strb[0] ? req.wdata[IrqBits-1:0] : m_mask;
    end
    m_irq = |(m_status & m_mask);

    // watchdog: a waiting cycle counts with the link ready and holds the
    // count without it, and every other cycle clears it
    if (m_wdog_expire) expiries_seen++;
    waiting = s_axis_tvalid && !s_axis_tready && !seq_mon_admit && (misc_cfg.wdog_limit != 0);
    if (waiting && m_axis_tready && !m_wdog_fired &&
        m_wdog_count + 1 >= longint'(misc_cfg.wdog_limit)) begin
      m_wdog_expire = 1'b1;
      m_wdog_fired  = 1'b1;
      m_wdog_count  = 0;
    end else begin
      m_wdog_expire = 1'b0;
      m_wdog_fired  = waiting && m_wdog_fired;
      if (!waiting || m_wdog_fired) m_wdog_count = 0;
      else if (m_axis_tready) m_wdog_count++;
    end
  endfunction

  // Cycles in which the monitor's own register copy disagreed. Nothing else
  // may happen in the window that these stand for.
  function automatic void model_own_errors(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (m_count[CntTmr] < CounterMax) m_count[CntTmr]++;
      if (RAD_HARD) begin
        m_status[BitCorrected] = 1'b1;
      end else begin
        m_status[BitMemory] = 1'b1;
        if (m_log.size() < LogDepth) begin
          m_log.push_back('{code: CodeParity, detail: '0, frame: frame_number});
        end else begin
          m_overflow            = 1'b1;
          m_status[BitOverflow] = 1'b1;
        end
      end
    end
    m_irq = |(m_status & m_mask);
  endfunction

  // ==========================================================================
  // Cycle driver
  // ==========================================================================
  function automatic void check_outputs();
    logic [31:0] data;
    logic        err;
    seen_rdata = mon_wstore_rdata;
    seen_err   = mon_wstore_err;
    if (!checks_on) return;
    if (req.valid) begin
      model_access(req, data, err);
      expect_equal($sformatf("error of %s 0x%03h", req.write ? "write" : "read", req.addr),
                   longint'(mon_wstore_err), longint'(err));
      if (!req.write) begin
        expect_equal($sformatf("read of 0x%03h", req.addr), longint'(mon_wstore_rdata),
                     longint'(data));
        reads_checked++;
      end
    end
    expect_equal("irq", longint'(irq), longint'(m_irq));
    expect_equal("watchdog restart", longint'(mon_seq_wdog_restart),
                 longint'(m_wdog_expire && misc_cfg.wdog_restart_en));
    if (mon_seq_wdog_restart) restarts_seen++;
  endfunction

  // One-cycle inputs back to idle
  function automatic void clear_pulses();
    ingest_evt    = '0;
    blockscan_evt = '0;
    refstore_evt  = '0;
    mode_evt      = '0;
    bcode_evt     = '0;
    link_evt      = '0;
    seq_evt       = '0;
    wstore_evt    = '0;
    ingest_log    = '0;
    blockscan_log = '0;
    refstore_log  = '0;
    link_log      = '0;
    seq_log       = '0;
    bcode_log     = '0;
    mode_log      = '0;
  endfunction

  // Inputs are set after a rising edge, checked and taken into the model at
  // the falling edge, and taken by the design at the next rising edge. The
  // model runs in one process so that the simulators build it once.
  logic was_in_reset;

  logic access_done;

  always @(negedge clk) begin
    if (!rst_sync_n) model_reset();
    access_done = access;
    check_outputs();
    if (rst_sync_n) model_step();
    was_in_reset = !rst_sync_n;
  end

  task automatic tick();
    @(posedge clk);
    #(ClockPeriod / 8);
    cycle++;
    first_cycle_after_reset = was_in_reset && rst_sync_n;
    clear_pulses();
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================
  // Pulses that a test sets before an access are moved to its access phase
  typedef struct {
    ingest_evt_t    ingest_evt;
    blockscan_evt_t blockscan_evt;
    refstore_evt_t  refstore_evt;
    mode_evt_t      mode_evt;
    bcode_evt_t     bcode_evt;
    link_evt_t      link_evt;
    seq_evt_t       seq_evt;
    wstore_evt_t    wstore_evt;
    log_req_t       ingest_log;
    log_req_t       blockscan_log;
    log_req_t       refstore_log;
    log_req_t       link_log;
    log_req_t       seq_log;
    log_req_t       bcode_log;
    log_req_t       mode_log;
  } pulses_t;

  function automatic pulses_t take_pulses();
    pulses_t pulses;
    pulses = '{
        ingest_evt: ingest_evt,
        blockscan_evt: blockscan_evt,
        refstore_evt: refstore_evt,
        mode_evt: mode_evt,
        bcode_evt: bcode_evt,
        link_evt: link_evt,
        seq_evt: seq_evt,
        wstore_evt: wstore_evt,
        ingest_log: ingest_log,
        blockscan_log: blockscan_log,
        refstore_log: refstore_log,
        link_log: link_log,
        seq_log: seq_log,
        bcode_log: bcode_log,
        mode_log: mode_log
    };
    clear_pulses();
    return pulses;
  endfunction

  function automatic void give_pulses(input pulses_t pulses);
    ingest_evt    = pulses.ingest_evt;
    blockscan_evt = pulses.blockscan_evt;
    refstore_evt  = pulses.refstore_evt;
    mode_evt      = pulses.mode_evt;
    bcode_evt     = pulses.bcode_evt;
    link_evt      = pulses.link_evt;
    seq_evt       = pulses.seq_evt;
    wstore_evt    = pulses.wstore_evt;
    ingest_log    = pulses.ingest_log;
    blockscan_log = pulses.blockscan_log;
    refstore_log  = pulses.refstore_log;
    link_log      = pulses.link_log;
    seq_log       = pulses.seq_log;
    bcode_log     = pulses.bcode_log;
    mode_log      = pulses.mode_log;
  endfunction

  // APB phases, each one cycle. Pulses set before a call fall in its cycle.
  task automatic bus_setup(input bit write, input logic [12:0] addr, input logic [31:0] data = '0,
                           input logic [3:0] strb = 4'hF);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    tick();
  endtask

  task automatic bus_access(output logic [31:0] data, output logic err);
    penable = 1'b1;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    data    = seen_rdata;
    err     = seen_err;
  endtask

  task automatic reg_read(input logic [12:0] addr, output logic [31:0] data, output logic err);
    pulses_t pulses;
    pulses = take_pulses();
    bus_setup(1'b0, addr, $urandom(), 4'($urandom()));
    give_pulses(pulses);
    bus_access(data, err);
  endtask

  task automatic reg_write(input logic [12:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    pulses_t        pulses;
    logic    [31:0] unused_data;
    logic           err;
    pulses = take_pulses();
    bus_setup(1'b1, addr, data, strb);
    give_pulses(pulses);
    bus_access(unused_data, err);
  endtask

  // Read and compare with a value worked out by the test itself
  task automatic expect_read(input string what, input logic [12:0] addr, input logic [31:0] value);
    logic [31:0] data;
    logic        err;
    reg_read(addr, data, err);
    expect_equal({what, " read"}, longint'(data), longint'(value));
    expect_equal({what, " error"}, longint'(err), 0);
  endtask

  task automatic expect_refused(input string what, input logic [12:0] addr, input bit write);
    logic [31:0] data;
    logic        err;
    if (write) begin
      reg_write(addr, 32'hFFFF_FFFF);
      err  = seen_err;
      data = '0;
    end else begin
      reg_read(addr, data, err);
    end
    expect_equal({what, " error"}, longint'(err), 1);
    expect_equal({what, " data"}, longint'(data), 0);
  endtask

  function automatic logic [12:0] counter_addr(input int n);
    return AddrCounter + 13'(4 * n);
  endfunction

  function automatic logic [12:0] log_addr(input int n, input int word);
    return AddrLog + 13'(8 * n + 4 * word);
  endfunction

  task automatic clear_all();
    reg_write(AddrCounterClear, 32'h1);
    reg_write(AddrLogClear, 32'h1);
    reg_write(AddrIrqStatus, IrqAll);
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) tick();
  endtask

  // ==========================================================================
  // Upsets of the monitor's own registers
  // ==========================================================================
  if (RAD_HARD) begin : g_upset
    task automatic flip(input int which);
      case (which)
        0: u_mon.u_irq_mask.g_tmr.copy0_q[2] = !u_mon.u_irq_mask.g_tmr.copy0_q[2];
        1: u_mon.u_irq_status.g_tmr.copy1_q[5] = !u_mon.u_irq_status.g_tmr.copy1_q[5];
        2: u_mon.u_wdog.u_state.g_tmr.copy2_q[0] = !u_mon.u_wdog.u_state.g_tmr.copy2_q[0];
        default: u_mon.u_log.u_status.g_tmr.copy0_q[5] = !u_mon.u_log.u_status.g_tmr.copy0_q[5];
      endcase
    endtask
  end else begin : g_upset
    // parity bits only, so that the values stay as they were
    task automatic flip(input int which);
      if (which == 0) begin
        u_mon.u_irq_mask.g_parity.parity_q = !u_mon.u_irq_mask.g_parity.parity_q;
      end else begin
        u_mon.u_wdog.u_state.g_parity.parity_q = !u_mon.u_wdog.u_state.g_parity.parity_q;
      end
    endtask
  end

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  task automatic test_reset_values();
    logic [12:0] unlisted[19] = '{
        13'h17C,
        13'h188,
        13'h1FC,
        13'h288,
        13'h284,
        13'h2FC,
        13'h388,
        13'h3FC,
        13'h000,
        13'h800,
        13'h1180,
        13'h1184,
        13'h1200,
        13'h1278,
        13'h1280,
        13'h1300,
        13'h1380,
        13'h1384,
        13'h1FFC
    };
    expect_read("IRQ_STATUS after reset", AddrIrqStatus, 32'h0);
    expect_read("IRQ_MASK after reset", AddrIrqMask, 32'h7);
    for (int n = 0; n < Counters; n++) begin
      expect_read($sformatf("COUNTER[%0d] after reset", n), counter_addr(n), 32'h0);
    end
    expect_read("COUNTER_CLEAR", AddrCounterClear, 32'h0);
    expect_read("LOG_STATUS after reset", AddrLogStatus, 32'h0);
    expect_read("LOG_CLEAR", AddrLogClear, 32'h0);
    for (int n = 0; n < LogDepth; n++) begin
      expect_read($sformatf("LOG[%0d] word 0 after reset", n), log_addr(n, 0), 32'h0);
      expect_read($sformatf("LOG[%0d] word 1 after reset", n), log_addr(n, 1), 32'h0);
    end
    expect_equal("irq after reset", longint'(irq), 0);

    // paddr[1:0] is ignored
    expect_read("IRQ_MASK at 0x187", 13'h187, 32'h7);

    // unlisted addresses
    foreach (unlisted[i]) begin
      expect_refused($sformatf("read of 0x%03h", unlisted[i]), unlisted[i], 1'b0);
      expect_refused($sformatf("write of 0x%03h", unlisted[i]), unlisted[i], 1'b1);
    end

    // writes to read-only registers
    expect_refused("write of COUNTER[0]", counter_addr(0), 1'b1);
    expect_refused("write of COUNTER[27]", counter_addr(27), 1'b1);
    expect_refused("write of COUNTER[29]", counter_addr(29), 1'b1);
    expect_refused("write of COUNTER[30]", counter_addr(30), 1'b1);
    expect_refused("write of COUNTER[31]", counter_addr(31), 1'b1);
    expect_refused("write of LOG[0]", log_addr(0, 0), 1'b1);
    expect_refused("write of LOG[15] word 1", log_addr(15, 1), 1'b1);
    expect_refused("write of LOG_STATUS", AddrLogStatus, 1'b1);
    expect_read("COUNTER[0] after refused write", counter_addr(0), 32'h0);
    expect_read("LOG_STATUS after refused write", AddrLogStatus, 32'h0);
    expect_read("IRQ_MASK after refused writes", AddrIrqMask, 32'h7);
  endtask

  // Every event source reaches its own counter and no other
  task automatic test_counter_map();
    longint expected[Counters];
    clear_all();
    foreach (expected[n]) expected[n] = 0;

    for (int n = 0; n < Counters; n++) begin
      if (n == CntTmr || n == CntWatchdog) continue;
      // counter n sees n + 1 events, given as one pulse per cycle or as a count
      for (int k = 0; k <= n; k++) begin
        case (n)
          CntRowCrc:           ingest_evt.row_crc_error = 1'b1;
          CntRowLength:        ingest_evt.row_length_error = 1'b1;
          CntRowIndex:         ingest_evt.row_index_error = 1'b1;
          CntMissingRows:      ingest_evt.missing_rows = 4'd1;
          CntFrameGaps:        ingest_evt.frame_gap = 1'b1;
          CntTruncated:        ingest_evt.truncated = 1'b1;
          CntTrailer:          ingest_evt.trailer_mismatch = 1'b1;
          CntDropped:          ingest_evt.dropped_beat = 1'b1;
          CntSaturated:        ingest_evt.saturated_pixels = 4'd1;
          CntFramesIn:         ingest_evt.frame_in = 1'b1;
          CntFramesOut:        bcode_evt.frame_out = 1'b1;
          CntMissingSlices:    bcode_evt.missing_slice = 1'b1;
          CntDegraded:         bcode_evt.degraded_slice = 1'b1;
          CntForcedIntra:      mode_evt.forced_intra_block = 1'b1;
          CntSubstituted:      mode_evt.substituted_block = 1'b1;
          CntLbCorrected:      blockscan_evt.lb_corrected = 1'b1;
          CntLbUncorrectable:  blockscan_evt.lb_uncorrectable = 1'b1;
          CntRefCorrected:     refstore_evt.ref_corrected = 1'b1;
          CntRefUncorrectable: refstore_evt.ref_uncorrectable = 1'b1;
          CntObCorrected:      link_evt.ob_corrected = 1'b1;
          CntObUncorrectable:  link_evt.ob_uncorrectable = 1'b1;
          CntPackets:          link_evt.packet = 1'b1;
          CntIdleWords:        link_evt.idle_word = 1'b1;
          CntInStall:          ingest_evt.in_stall = 1'b1;
          CntOutStall:         link_evt.out_stall = 1'b1;
          CntRestarts:         seq_evt.restart_done = 1'b1;
          CntCfCorrected:      bcode_evt.cf_corrected = 1'b1;
          CntCfUncorrectable:  bcode_evt.cf_uncorrectable = 1'b1;
          CntSliceParity:      mode_evt.slice_parity = 1'b1;
          CntNormFlagged:      bcode_evt.frame_flagged = 1'b1;
          default:             ;
        endcase
        tick();
      end
      expected[n] = n + 1;
    end

    // multi-bit counts add in one cycle
    ingest_evt.missing_rows     = 4'd8;
    ingest_evt.saturated_pixels = 4'd15;
    tick();
    expected[CntMissingRows] += 8;
    expected[CntSaturated] += 15;

    // TMR_CORRECTIONS counts cycles, not units
    for (int unit = 0; unit < 8; unit++) begin
      case (unit)
        0: ingest_evt.tmr_error = 1'b1;
        1: blockscan_evt.tmr_error = 1'b1;
        2: refstore_evt.tmr_error = 1'b1;
        3: mode_evt.tmr_error = 1'b1;
        4: bcode_evt.tmr_error = 1'b1;
        5: link_evt.tmr_error = 1'b1;
        6: seq_evt.tmr_error = 1'b1;
        default: wstore_evt.tmr_error = 1'b1;
      endcase
      tick();
    end
    ingest_evt.tmr_error    = 1'b1;
    blockscan_evt.tmr_error = 1'b1;
    refstore_evt.tmr_error  = 1'b1;
    mode_evt.tmr_error      = 1'b1;
    bcode_evt.tmr_error     = 1'b1;
    link_evt.tmr_error      = 1'b1;
    seq_evt.tmr_error       = 1'b1;
    wstore_evt.tmr_error    = 1'b1;
    tick();
    expected[CntTmr] = 9;

    for (int n = 0; n < Counters; n++) begin
      expect_read($sformatf("COUNTER[%0d] after its events", n), counter_addr(n), 32'(expected[n]));
    end
  endtask

  // Counter read, clear and increment in one cycle
  task automatic test_counter_meetings();
    logic [31:0] data;
    logic        err;
    clear_all();
    ingest_evt.dropped_beat = 1'b1;
    tick();

    // an event is added in the cycle after it, and a read in the cycle of
    // an increment returns the value before it
    ingest_evt.dropped_beat = 1'b1;
    bus_setup(1'b0, counter_addr(CntDropped));
    ingest_evt.dropped_beat = 1'b1;
    bus_access(data, err);
    expect_equal("DROPPED_BEATS read with increment", longint'(data), 1);
    expect_read("DROPPED_BEATS after the last increment", counter_addr(CntDropped), 32'd3);

    // clear in the cycle of an increment leaves 0, and an event beside the
    // clear is added after it
    ingest_evt.dropped_beat = 1'b1;
    link_evt.packet         = 1'b1;
    bus_setup(1'b1, AddrCounterClear, 32'h1);
    ingest_evt.dropped_beat = 1'b1;
    bus_access(data, err);
    expect_read("DROPPED_BEATS event beside the clear", counter_addr(CntDropped), 32'd1);
    expect_read("PACKETS cleared with increment", counter_addr(CntPackets), 32'd0);

    // a clear needs bit 0 in an enabled byte
    link_evt.packet = 1'b1;
    tick();
    reg_write(AddrCounterClear, 32'h1, 4'b1110);
    reg_write(AddrCounterClear, 32'hFFFF_FFFE);
    expect_read("PACKETS after masked clears", counter_addr(CntPackets), 32'd1);
    reg_write(AddrCounterClear, 32'h0000_0001, 4'b0001);
    expect_read("PACKETS after clear", counter_addr(CntPackets), 32'd0);
  endtask

  // Saturation from a deposited value near the top
  task automatic deposit(input int n, input longint value);
    u_mon.u_counters.count_q[n] = 32'(value);
    m_count[n] = value;
  endtask

  task automatic test_saturation();
    logic [31:0] data;
    logic        err;
    clear_all();
    deposit(CntSaturated, 64'hFFFF_FFF0);
    expect_read("SATURATED_PIXELS deposited", counter_addr(CntSaturated), 32'hFFFF_FFF0);
    ingest_evt.saturated_pixels = 4'd14;
    idle_cycles(2);
    expect_read("SATURATED_PIXELS one below the top", counter_addr(CntSaturated), 32'hFFFF_FFFE);
    ingest_evt.saturated_pixels = 4'd15;
    idle_cycles(2);
    expect_read("SATURATED_PIXELS saturated", counter_addr(CntSaturated), 32'hFFFF_FFFF);
    ingest_evt.saturated_pixels = 4'd1;
    idle_cycles(2);
    expect_read("SATURATED_PIXELS stays", counter_addr(CntSaturated), 32'hFFFF_FFFF);

    // exactly to the top, then one more
    deposit(CntMissingRows, 64'hFFFF_FFF5);
    ingest_evt.missing_rows = 4'd10;
    idle_cycles(2);
    expect_read("MISSING_ROWS at the top", counter_addr(CntMissingRows), 32'hFFFF_FFFF);
    ingest_evt.missing_rows = 4'd1;
    idle_cycles(2);
    expect_read("MISSING_ROWS stays", counter_addr(CntMissingRows), 32'hFFFF_FFFF);

    deposit(CntInStall, 64'hFFFF_FFFE);
    repeat (3) begin
      ingest_evt.in_stall = 1'b1;
      tick();
    end
    expect_read("IN_STALL_CYCLES saturated", counter_addr(CntInStall), 32'hFFFF_FFFF);

    // a saturated counter clears, also in the cycle of an increment
    ingest_evt.in_stall = 1'b1;
    bus_setup(1'b1, AddrCounterClear, 32'h1);
    bus_access(data, err);
    expect_read("IN_STALL_CYCLES cleared", counter_addr(CntInStall), 32'h0);
    expect_read("SATURATED_PIXELS cleared", counter_addr(CntSaturated), 32'h0);
  endtask

  // Entry order, overflow, clear and the lowest code of a cycle
  task automatic test_log();
    entry_t expected[$];
    entry_t entry;
    clear_all();

    // sixteen errors from every requester, in order
    for (int n = 0; n < LogDepth; n++) begin
      frame_number = 32'h1000_0000 + 32'(n * 3);
      entry = '{code: 8'h01, detail: 24'($urandom()), frame: frame_number};
      case (n % 6)
        0: begin
          entry.code = 8'(1 + n % 6);
          ingest_log = '{valid: 1'b1, code: entry.code, detail: entry.detail};
        end
        1: begin
          entry.code    = 8'h07;
          blockscan_log = '{valid: 1'b1, code: entry.code, detail: entry.detail};
        end
        2: begin
          entry.code   = 8'h08;
          refstore_log = '{valid: 1'b1, code: entry.code, detail: entry.detail};
        end
        3: begin
          entry.code = 8'h09;
          link_log   = '{valid: 1'b1, code: entry.code, detail: entry.detail};
        end
        4: begin
          entry.code = 8'h0D;
          bcode_log  = '{valid: 1'b1, code: entry.code, detail: entry.detail};
        end
        default: begin
          entry.code = 8'h0B;
          seq_log    = '{valid: 1'b1, code: entry.code, detail: entry.detail};
        end
      endcase
      expected.push_back(entry);
      tick();
      if (n % 3 == 0) tick();
    end
    expect_read("LOG_STATUS full", AddrLogStatus, 32'h0000_0010);
    expect_read("IRQ_STATUS before overflow", AddrIrqStatus, 32'h0);

    // one more sets the overflow and changes no entry
    link_log = '{valid: 1'b1, code: 8'h09, detail: 24'h123456};
    tick();
    expect_read("LOG_STATUS overflow", AddrLogStatus, 32'h0000_0110);
    expect_read("IRQ_STATUS overflow", AddrIrqStatus, 32'h1 << BitOverflow);
    foreach (expected[n]) begin
      expect_read($sformatf("LOG[%0d] word 0", n), log_addr(n, 0), {
                  expected[n].code, expected[n].detail});
      expect_read($sformatf("LOG[%0d] word 1", n), log_addr(n, 1), expected[n].frame);
    end

    // clear empties the log and its overflow
    reg_write(AddrLogClear, 32'h1);
    expect_read("LOG_STATUS cleared", AddrLogStatus, 32'h0);
    expect_read("LOG[0] cleared", log_addr(0, 0), 32'h0);
    expect_read("LOG[15] word 1 cleared", log_addr(15, 1), 32'h0);

    // the lowest code wins, whoever sends it
    frame_number  = 32'hCAFE_0001;
    ingest_log    = '{valid: 1'b1, code: 8'h06, detail: 24'h000006};
    blockscan_log = '{valid: 1'b1, code: 8'h07, detail: 24'h000007};
    refstore_log  = '{valid: 1'b1, code: 8'h08, detail: 24'h000008};
    link_log      = '{valid: 1'b1, code: 8'h09, detail: 24'h000009};
    seq_log       = '{valid: 1'b1, code: 8'h0B, detail: 24'h00000B};
    bcode_log     = '{valid: 1'b1, code: 8'h0D, detail: 24'h00000D};
    mode_log      = '{valid: 1'b1, code: CodeSliceParity, detail: 24'h00000E};
    tick();
    frame_number = 32'hCAFE_0002;
    ingest_log   = '{valid: 1'b1, code: 8'h05, detail: 24'h000105};
    seq_log      = '{valid: 1'b1, code: 8'h01, detail: 24'h000201};
    link_log     = '{valid: 1'b1, code: 8'h03, detail: 24'h000303};
    tick();
    blockscan_log = '{valid: 1'b1, code: 8'h07, detail: 24'h000407};
    link_log      = '{valid: 1'b1, code: 8'h09, detail: 24'h000409};
    tick();
    refstore_log  = '{valid: 1'b1, code: 8'h02, detail: 24'h000502};
    blockscan_log = '{valid: 1'b1, code: 8'h04, detail: 24'h000604};
    tick();
    bcode_log = '{valid: 1'b1, code: 8'h0D, detail: 24'h000E4D};
    seq_log   = '{valid: 1'b1, code: 8'h0B, detail: 24'h00070B};
    tick();
    bcode_log = '{valid: 1'b1, code: 8'h0D, detail: 24'h03FFFF};
    tick();
    mode_log  = '{valid: 1'b1, code: CodeSliceParity, detail: 24'h000623};
    bcode_log = '{valid: 1'b1, code: 8'h0D, detail: 24'h00080D};
    tick();
    mode_log = '{valid: 1'b1, code: CodeSliceParity, detail: 24'h00081F};
    tick();
    mode_log   = '{valid: 1'b1, code: CodeSliceParity, detail: 24'h000C00};
    ingest_log = '{valid: 1'b1, code: 8'h01, detail: 24'h000A01};
    tick();
    expect_read("LOG_STATUS after nine cycles", AddrLogStatus, 32'h9);
    expect_read("lowest of five", log_addr(0, 0), 32'h0600_0006);
    expect_read("lowest of five, frame", log_addr(0, 1), 32'hCAFE_0001);
    expect_read("lowest from the sequencer", log_addr(1, 0), 32'h0100_0201);
    expect_read("lowest from the sequencer, frame", log_addr(1, 1), 32'hCAFE_0002);
    expect_read("lowest of two", log_addr(2, 0), 32'h0700_0407);
    expect_read("lowest from the refstore", log_addr(3, 0), 32'h0200_0502);
    expect_read("sequencer below the coder", log_addr(4, 0), 32'h0B00_070B);
    expect_read("coder alone", log_addr(5, 0), 32'h0D03_FFFF);
    expect_read("coder below the mode decision", log_addr(6, 0), 32'h0D00_080D);
    expect_read("mode decision alone", log_addr(7, 0), 32'h0E00_081F);
    expect_read("input below the mode decision", log_addr(8, 0), 32'h0100_0A01);
    expect_read("entry past the count", log_addr(9, 0), 32'h0);

    // clear in the cycle of an error: empty, error not logged
    ingest_log = '{valid: 1'b1, code: 8'h01, detail: 24'h0000AA};
    reg_write(AddrLogClear, 32'h1);
    expect_read("LOG_STATUS clear with error", AddrLogStatus, 32'h0);
    expect_read("LOG[0] clear with error", log_addr(0, 0), 32'h0);

    // the same when full, with no overflow
    reg_write(AddrIrqStatus, IrqAll);
    for (int n = 0; n < LogDepth; n++) begin
      seq_log = '{valid: 1'b1, code: 8'h0B, detail: 24'(n)};
      tick();
    end
    ingest_log = '{valid: 1'b1, code: 8'h01, detail: 24'h0000BB};
    reg_write(AddrLogClear, 32'h1);
    expect_read("LOG_STATUS clear with error when full", AddrLogStatus, 32'h0);
    expect_read("IRQ_STATUS clear with error when full", AddrIrqStatus, 32'h0);

    // a clear needs bit 0 in an enabled byte
    seq_log = '{valid: 1'b1, code: 8'h0B, detail: 24'h1};
    tick();
    reg_write(AddrLogClear, 32'h1, 4'b1110);
    reg_write(AddrLogClear, 32'h2);
    expect_read("LOG_STATUS after masked clears", AddrLogStatus, 32'h1);
  endtask

  // Every cause reaches its own IRQ_STATUS bit, and irq follows the mask
  task automatic expect_cause(input string what, input int bit_index);
    logic [31:0] data;
    logic        err;
    tick();
    expect_read({what, " status"}, AddrIrqStatus, 32'h1 << bit_index);
    expect_equal({what, " irq"}, longint'(irq), 1);
    reg_write(AddrIrqStatus, 32'h1 << bit_index);
    expect_equal({what, " irq after W1C"}, longint'(irq), 0);
    reg_read(AddrIrqStatus, data, err);
    expect_equal({what, " status after W1C"}, longint'(data), 0);
  endtask

  task automatic test_irq();
    logic [31:0] data;
    logic        err;
    clear_all();
    reg_write(AddrIrqMask, IrqAll);
    expect_read("IRQ_MASK all", AddrIrqMask, IrqAll);

    ingest_evt.row_crc_error = 1'b1;
    expect_cause("row CRC", BitInput);
    ingest_evt.row_length_error = 1'b1;
    expect_cause("row length", BitInput);
    ingest_evt.row_index_error = 1'b1;
    expect_cause("row index", BitInput);
    ingest_evt.truncated = 1'b1;
    expect_cause("truncated", BitInput);
    ingest_evt.frame_gap = 1'b1;
    expect_cause("frame gap", BitInput);
    ingest_evt.trailer_mismatch = 1'b1;
    expect_cause("trailer mismatch", BitInput);
    blockscan_evt.lb_uncorrectable = 1'b1;
    expect_cause("line buffer uncorrectable", BitMemory);
    refstore_evt.ref_uncorrectable = 1'b1;
    expect_cause("reference uncorrectable", BitMemory);
    link_evt.ob_uncorrectable = 1'b1;
    expect_cause("output buffer uncorrectable", BitMemory);
    bcode_evt.cf_uncorrectable = 1'b1;
    expect_cause("coder FIFO uncorrectable", BitMemory);
    bcode_evt.degraded_slice = 1'b1;
    expect_cause("degraded slice", BitDegraded);
    seq_evt.restart_done = 1'b1;
    expect_cause("restart done", BitRestart);
    blockscan_evt.lb_corrected = 1'b1;
    expect_cause("line buffer corrected", BitCorrected);
    refstore_evt.ref_corrected = 1'b1;
    expect_cause("reference corrected", BitCorrected);
    link_evt.ob_corrected = 1'b1;
    expect_cause("output buffer corrected", BitCorrected);
    bcode_evt.cf_corrected = 1'b1;
    expect_cause("coder FIFO corrected", BitCorrected);
    mode_evt.slice_parity = 1'b1;
    expect_cause("weight slice parity", BitCorrected);
    bcode_evt.frame_out     = 1'b1;
    bcode_evt.frame_flagged = 1'b1;
    expect_cause("latent-norm flag", BitNormFlag);
    mode_evt.tmr_error = 1'b1;
    expect_cause("voter mismatch or parity", RAD_HARD ? BitCorrected : BitMemory);
    reg_write(AddrLogClear, 32'h1);

    // events that raise no alarm
    ingest_evt.missing_rows     = 4'd3;
    ingest_evt.dropped_beat     = 1'b1;
    ingest_evt.saturated_pixels = 4'd2;
    ingest_evt.frame_in         = 1'b1;
    ingest_evt.in_stall         = 1'b1;
    bcode_evt.frame_out         = 1'b1;
    bcode_evt.missing_slice     = 1'b1;
    mode_evt.forced_intra_block = 1'b1;
    mode_evt.substituted_block  = 1'b1;
    link_evt.packet             = 1'b1;
    link_evt.idle_word          = 1'b1;
    link_evt.out_stall          = 1'b1;
    tick();
    expect_read("IRQ_STATUS after quiet events", AddrIrqStatus, 32'h0);

    // W1C in the cycle of the cause leaves the bit set
    bcode_evt.degraded_slice = 1'b1;
    reg_write(AddrIrqStatus, IrqAll);
    expect_read("W1C with cause", AddrIrqStatus, 32'h1 << BitDegraded);

    // W1C honours byte strobes
    reg_write(AddrIrqStatus, IrqAll, 4'b1110);
    expect_read("W1C without byte 0", AddrIrqStatus, 32'h1 << BitDegraded);
    reg_write(AddrIrqStatus, IrqAll, 4'b0001);
    expect_read("W1C with byte 0", AddrIrqStatus, 32'h0);

    // masked causes stay in the status and off irq
    reg_write(AddrIrqMask, 32'h0);
    seq_evt.restart_done = 1'b1;
    tick();
    expect_equal("irq with cause masked", longint'(irq), 0);
    expect_read("status with cause masked", AddrIrqStatus, 32'h1 << BitRestart);

    // irq rises with the mask write, in the cycle after it
    reg_write(AddrIrqMask, 32'h20);
    expect_equal("irq after unmasking", longint'(irq), 1);

    // mask writes honour byte strobes
    reg_write(AddrIrqMask, 32'h0, 4'b1110);
    expect_read("IRQ_MASK without byte 0", AddrIrqMask, 32'h20);
    reg_write(AddrIrqMask, 32'h0);
    expect_equal("irq after masking", longint'(irq), 0);
    reg_write(AddrIrqMask, 32'h07);
    reg_write(AddrIrqStatus, IrqAll);

    // the reset mask leaves the latent-norm flag off irq, and a flag is not
    // an error, so the log stays empty
    bcode_evt.frame_out     = 1'b1;
    bcode_evt.frame_flagged = 1'b1;
    tick();
    expect_equal("irq with the flag under the reset mask", longint'(irq), 0);
    expect_read("status with the flag under the reset mask", AddrIrqStatus, 32'h1 << BitNormFlag);
    expect_read("LOG_STATUS after a flag", AddrLogStatus, 32'h0);
    reg_write(AddrIrqStatus, IrqAll);
    reg_read(AddrIrqStatus, data, err);
    expect_equal("IRQ_STATUS at end of irq test", longint'(data), 0);
  endtask

  // Stalled cycles count up to the limit, and the link not ready holds the
  // count. Any other cycle starts again.
  task automatic stall(input bit on);
    s_axis_tvalid = on;
    s_axis_tready = !on;
    m_axis_tready = on;
    seq_mon_admit = 1'b0;
  endtask

  task automatic expect_restart_after(input string what, input int stalled_cycles, input bit pulse);
    for (int i = 1; i <= stalled_cycles; i++) begin
      tick();
      expect_equal($sformatf("%s, restart in cycle %0d", what, i), longint'(mon_seq_wdog_restart),
                   0);
    end
    tick();
    expect_equal({what, ", restart at the limit"}, longint'(mon_seq_wdog_restart), longint'(pulse));
  endtask

  task automatic test_watchdog();
    logic [31:0] data;
    logic        err;
    clear_all();
    misc_cfg.wdog_limit      = 24'd5;
    misc_cfg.wdog_restart_en = 1'b1;

    // expiry after five stalled cycles, and none more while the stall holds.
    // The restart pulse is seen in the cycle after the fifth stalled cycle.
    stall(1'b1);
    expect_restart_after("first expiry", 4, 1'b1);
    expect_restart_after("stall held", 4, 1'b0);
    expect_restart_after("stall held longer", 4, 1'b0);
    stall(1'b0);
    idle_cycles(2);
    expect_read("WATCHDOG_EXPIRIES", counter_addr(CntWatchdog), 32'd1);
    expect_read("IRQ_STATUS watchdog", AddrIrqStatus, 32'h1 << BitWatchdog);
    expect_read("LOG_STATUS one expiry", AddrLogStatus, 32'd1);
    expect_read("LOG[0] watchdog", log_addr(0, 0), {CodeWatchdog, 24'd0});
    reg_write(AddrIrqStatus, IrqAll);

    // each broken condition starts the count again, and a cycle with the
    // link not ready holds it
    for (int cause = 0; cause < 4; cause++) begin
      stall(1'b1);
      repeat (4) tick();
      case (cause)
        0: s_axis_tvalid = 1'b0;
        1: s_axis_tready = 1'b1;
        2: m_axis_tready = 1'b0;
        default: seq_mon_admit = 1'b1;
      endcase
      tick();
      stall(1'b1);
      if (cause == 2) expect_restart_after("count held by the link", 0, 1'b1);
      else expect_restart_after($sformatf("count restarted by condition %0d", cause), 4, 1'b1);
      stall(1'b0);
      tick();
    end
    tick();
    expect_read("WATCHDOG_EXPIRIES after restarts", counter_addr(CntWatchdog), 32'd5);

    // a link that pauses every other cycle cannot hide the stall, which
    // expires after five cycles with the link ready
    stall(1'b1);
    for (int i = 1; i <= 8; i++) begin
      m_axis_tready = (i % 2 == 1);
      tick();
      expect_equal($sformatf("pausing link, restart in cycle %0d", i), longint'(mon_seq_wdog_restart), 0);
    end
    m_axis_tready = 1'b1;
    tick();
    expect_equal("pausing link, restart at the limit", longint'(mon_seq_wdog_restart), 1);
    stall(1'b0);
    tick();

    // a held link adds nothing, however long it is held
    stall(1'b1);
    repeat (4) tick();
    m_axis_tready = 1'b0;
    repeat (200) begin
      tick();
      expect_equal("held link, restart", longint'(mon_seq_wdog_restart), 0);
    end
    m_axis_tready = 1'b1;
    tick();
    expect_equal("held link released, restart at the limit", longint'(mon_seq_wdog_restart), 1);
    stall(1'b0);
    tick();
    tick();
    expect_read("WATCHDOG_EXPIRIES with the link pausing", counter_addr(CntWatchdog), 32'd7);

    // no restart request when it is not enabled
    misc_cfg.wdog_restart_en = 1'b0;
    stall(1'b1);
    expect_restart_after("restart disabled", 4, 1'b0);
    stall(1'b0);
    idle_cycles(2);
    expect_read("WATCHDOG_EXPIRIES restart disabled", counter_addr(CntWatchdog), 32'd8);

    // a limit of 0 disables the watchdog
    misc_cfg.wdog_limit      = 24'd0;
    misc_cfg.wdog_restart_en = 1'b1;
    stall(1'b1);
    repeat (100) begin
      tick();
      expect_equal("restart with limit 0", longint'(mon_seq_wdog_restart), 0);
    end
    stall(1'b0);
    reg_read(counter_addr(CntWatchdog), data, err);
    expect_equal("WATCHDOG_EXPIRIES limit 0", longint'(data), 8);

    // a limit of 1 expires on the first stalled cycle, once per stall
    misc_cfg.wdog_limit = 24'd1;
    stall(1'b1);
    tick();
    expect_equal("restart with limit 1", longint'(mon_seq_wdog_restart), 1);
    repeat (3) begin
      tick();
      expect_equal("restart with limit 1, stall held", longint'(mon_seq_wdog_restart), 0);
    end
    stall(1'b0);
    tick();
    tick();
    expect_equal("restart after limit 1", longint'(mon_seq_wdog_restart), 0);
    reg_read(counter_addr(CntWatchdog), data, err);
    expect_equal("WATCHDOG_EXPIRIES limit 1", longint'(data), 8 + 1);
    misc_cfg.wdog_limit      = WDOG_LIMIT_RESET;
    misc_cfg.wdog_restart_en = 1'b1;
    reg_write(AddrIrqStatus, IrqAll);
  endtask

  // Upsets of the monitor's own registers are counted and change nothing else
  task automatic test_own_upsets();
    logic [31:0] data;
    logic        err;
    clear_all();
    if (RAD_HARD) begin
      // one wrong copy is rewritten from the vote at the next edge
      for (int which = 0; which < 4; which++) begin
        checks_on = 1'b0;
        g_upset.flip(which);
        idle_cycles(4);
        model_own_errors(1);
        checks_on = 1'b1;
        tick();
      end
      reg_read(counter_addr(CntTmr), data, err);
      expect_equal("TMR_CORRECTIONS after four upsets", longint'(data), 4);
      expect_read("IRQ_STATUS after upsets", AddrIrqStatus, 32'h1 << BitCorrected);
      expect_read("LOG_STATUS after upsets", AddrLogStatus, 32'h0);
    end else begin
      // a parity error in the mask holds until the mask is written, here in
      // the sixth cycle after the upset, and is reported once
      checks_on = 1'b0;
      g_upset.flip(0);
      idle_cycles(5);
      reg_write(AddrIrqMask, 32'(m_mask));
      idle_cycles(4);
      model_own_errors(1);
      checks_on = 1'b1;
      tick();

      // the watchdog count is written every cycle
      checks_on = 1'b0;
      g_upset.flip(1);
      idle_cycles(4);
      model_own_errors(1);
      checks_on = 1'b1;
      tick();

      reg_read(counter_addr(CntTmr), data, err);
      expect_equal("TMR_CORRECTIONS after parity errors", longint'(data), 2);
      expect_read("IRQ_STATUS after parity errors", AddrIrqStatus, 32'h1 << BitMemory);
      expect_read("LOG_STATUS after parity errors", AddrLogStatus, 32'd2);
      expect_read("LOG[1] parity", log_addr(1, 0), {CodeParity, 24'd0});
    end
  endtask

  // Reads are registered in the setup phase and return the state of the
  // access phase. Pulses set before bus_setup fall in the setup phase, and
  // those set before bus_access in the access phase.
  task automatic expect_access(input string what, input logic [31:0] value);
    logic [31:0] data;
    logic        err;
    bus_access(data, err);
    expect_equal({what, " read"}, longint'(data), longint'(value));
    expect_equal({what, " error"}, longint'(err), 0);
  endtask

  task automatic test_registered_reads();
    logic [31:0] data;
    logic        err;
    clear_all();

    // counter read in the cycle of its increment, from an event in the
    // setup phase, returns the value before it
    ingest_evt.dropped_beat = 1'b1;
    tick();
    ingest_evt.dropped_beat = 1'b1;
    bus_setup(1'b0, counter_addr(CntDropped));
    expect_access("DROPPED_BEATS in the cycle of its increment", 32'd1);
    expect_read("DROPPED_BEATS after the increment", counter_addr(CntDropped), 32'd2);

    // an event in the access phase is not yet counted
    bus_setup(1'b0, counter_addr(CntDropped));
    ingest_evt.dropped_beat = 1'b1;
    expect_access("DROPPED_BEATS with an event in the access phase", 32'd2);
    expect_read("DROPPED_BEATS after that event", counter_addr(CntDropped), 32'd3);

    // a clear and a read back to back: the increment of the clear's cycle
    // is lost, and the event of the clear's cycle is counted after it
    link_evt.packet = 1'b1;
    bus_setup(1'b1, AddrCounterClear, 32'h1);
    ingest_evt.dropped_beat = 1'b1;
    bus_access(data, err);
    bus_setup(1'b0, counter_addr(CntDropped));
    expect_access("DROPPED_BEATS right after a clear", 32'd1);
    bus_setup(1'b0, counter_addr(CntPackets));
    expect_access("PACKETS right after a clear", 32'd0);

    // IRQ_STATUS with a cause in the access phase returns the value before
    // it, and with a cause in the setup phase the bit set
    reg_write(AddrIrqStatus, IrqAll);
    bus_setup(1'b0, AddrIrqStatus);
    bcode_evt.degraded_slice = 1'b1;
    expect_access("IRQ_STATUS with a cause in the access phase", 32'h0);
    seq_evt.restart_done = 1'b1;
    bus_setup(1'b0, AddrIrqStatus);
    expect_access("IRQ_STATUS with a cause in the setup phase",
                  (32'h1 << BitDegraded) | (32'h1 << BitRestart));

    // W1C and a read back to back, and a cause in the W1C's cycle stays set
    bus_setup(1'b1, AddrIrqStatus, 32'h1 << BitDegraded);
    bus_access(data, err);
    bus_setup(1'b0, AddrIrqStatus);
    expect_access("IRQ_STATUS right after a W1C", 32'h1 << BitRestart);
    bus_setup(1'b1, AddrIrqStatus, IrqAll);
    link_evt.ob_corrected = 1'b1;
    bus_access(data, err);
    bus_setup(1'b0, AddrIrqStatus);
    expect_access("IRQ_STATUS right after a W1C with a cause", 32'h1 << BitCorrected);
    bus_setup(1'b1, AddrIrqStatus, IrqAll);
    bus_access(data, err);
    bcode_evt.degraded_slice = 1'b1;
    bus_setup(1'b0, AddrIrqStatus);
    expect_access("IRQ_STATUS with a cause right after a W1C", 32'h1 << BitDegraded);
    reg_write(AddrIrqStatus, IrqAll);

    // IRQ_MASK write and read back to back
    bus_setup(1'b1, AddrIrqMask, 32'hA5, 4'b0001);
    bus_access(data, err);
    bus_setup(1'b0, AddrIrqMask);
    expect_access("IRQ_MASK right after a write", 32'hA5);
    reg_write(AddrIrqMask, 32'h07);

    // a log entry read in the cycle it is written returns 0, and one
    // written in the setup phase is read
    reg_write(AddrLogClear, 32'h1);
    frame_number = 32'h0BAD_0001;
    bus_setup(1'b0, log_addr(0, 0));
    ingest_log = '{valid: 1'b1, code: 8'h01, detail: 24'h00ABCD};
    expect_access("LOG[0] in the cycle it is written", 32'h0);
    expect_read("LOG[0] after it is written", log_addr(0, 0), 32'h0100_ABCD);
    frame_number = 32'h0BAD_0002;
    seq_log      = '{valid: 1'b1, code: 8'h0B, detail: 24'h000123};
    bus_setup(1'b0, log_addr(1, 1));
    expect_access("LOG[1] frame written in the setup phase", 32'h0BAD_0002);
    link_log = '{valid: 1'b1, code: 8'h09, detail: 24'h000456};
    bus_setup(1'b0, log_addr(2, 0));
    expect_access("LOG[2] written in the setup phase", 32'h0900_0456);

    // LOG_STATUS with an error in the setup phase and in the access phase
    link_log = '{valid: 1'b1, code: 8'h09, detail: 24'h000789};
    bus_setup(1'b0, AddrLogStatus);
    link_log = '{valid: 1'b1, code: 8'h09, detail: 24'h00078A};
    expect_access("LOG_STATUS with errors in both phases", 32'd4);
    expect_read("LOG_STATUS after both errors", AddrLogStatus, 32'd5);

    // a log clear and a read back to back: the error of the clear's cycle
    // is not logged, and one in the read's setup phase is
    bus_setup(1'b1, AddrLogClear, 32'h1);
    ingest_log = '{valid: 1'b1, code: 8'h01, detail: 24'h0000CC};
    bus_access(data, err);
    bus_setup(1'b0, AddrLogStatus);
    expect_access("LOG_STATUS right after a clear", 32'h0);
    ingest_log = '{valid: 1'b1, code: 8'h02, detail: 24'h0000DD};
    bus_setup(1'b0, log_addr(0, 0));
    expect_access("LOG[0] written in the setup phase after a clear", 32'h0200_00DD);
    reg_write(AddrLogClear, 32'h1);
    reg_write(AddrIrqStatus, IrqAll);
  endtask

  // The first access after reset waits at the closed port, with an event in
  // the first cycle after reset, before the access phase
  task automatic test_first_access();
    logic [31:0] data;
    logic        err;

    ingest_evt.row_crc_error = 1'b1;
    first_access_after_reset(counter_addr(CntRowCrc), data, err);
    expect_equal("COUNTER[0] in the first access after reset", longint'(data), 0);
    expect_read("COUNTER[0] in the next access", counter_addr(CntRowCrc), 32'd1);

    seq_evt.restart_done = 1'b1;
    first_access_after_reset(AddrIrqStatus, data, err);
    expect_equal("IRQ_STATUS in the first access after reset", longint'(data),
                 longint'(32'h1 << BitRestart));

    first_access_after_reset(AddrIrqMask, data, err);
    expect_equal("IRQ_MASK in the first access after reset", longint'(data), 32'h7);

    frame_number = 32'h0FA5_0001;
    ingest_log   = '{valid: 1'b1, code: 8'h03, detail: 24'h00_0412};
    first_access_after_reset(log_addr(0, 0), data, err);
    expect_equal("LOG[0] in the first access after reset", longint'(data), 32'h0300_0412);
    expect_read("LOG[0] frame after reset", log_addr(0, 1), 32'h0FA5_0001);

    frame_number = 32'h0FA5_0002;
    ingest_log   = '{valid: 1'b1, code: 8'h03, detail: 24'h00_0413};
    first_access_after_reset(log_addr(0, 1), data, err);
    expect_equal("LOG[0] frame in the first access after reset", longint'(data), 32'h0FA5_0002);

    link_log = '{valid: 1'b1, code: 8'h09, detail: 24'h00_0001};
    first_access_after_reset(AddrLogStatus, data, err);
    expect_equal("LOG_STATUS in the first access after reset", longint'(data), 32'd1);
    expect_equal("LOG_STATUS error in the first access after reset", longint'(err), 0);
    clear_all();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  function automatic bit chance(input int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic logic [12:0] random_listed_addr();
    case ($urandom_range(
        7
    ))
      0: return AddrIrqStatus;
      1: return AddrIrqMask;
      2, 3: return counter_addr($urandom_range(Counters - 1));
      4, 5: return log_addr($urandom_range(LogDepth - 1), $urandom_range(1));
      6: return AddrLogStatus;
      default: return ($urandom_range(1) != 0) ? AddrCounterClear : AddrLogClear;
    endcase
  endfunction

  task automatic random_cycle(input int stall_mode, input int event_rate);
    int              pick;
    logic     [12:0] addr;
    reg_req_t        transfer;

    // events
    ingest_evt.row_crc_error       = chance(event_rate);
    ingest_evt.row_length_error    = chance(event_rate);
    ingest_evt.row_index_error     = chance(event_rate);
    ingest_evt.missing_rows        = chance(event_rate) ? 4'($urandom()) : 4'd0;
    ingest_evt.frame_gap           = chance(event_rate);
    ingest_evt.truncated           = chance(event_rate);
    ingest_evt.trailer_mismatch    = chance(event_rate);
    ingest_evt.dropped_beat        = chance(event_rate);
    ingest_evt.saturated_pixels    = chance(event_rate) ? 4'($urandom()) : 4'd0;
    ingest_evt.frame_in            = chance(event_rate);
    ingest_evt.in_stall            = chance(5 * event_rate);
    ingest_evt.tmr_error           = chance(event_rate / 10);
    blockscan_evt.lb_corrected     = chance(event_rate);
    blockscan_evt.lb_uncorrectable = chance(event_rate);
    blockscan_evt.tmr_error        = chance(event_rate / 10);
    refstore_evt.ref_corrected     = chance(event_rate);
    refstore_evt.ref_uncorrectable = chance(event_rate);
    refstore_evt.tmr_error         = chance(event_rate / 10);
    mode_evt.forced_intra_block    = chance(event_rate);
    mode_evt.substituted_block     = chance(event_rate);
    mode_evt.slice_parity          = chance(event_rate);
    mode_evt.tmr_error             = chance(event_rate / 10);
    bcode_evt.frame_out            = chance(event_rate);
    bcode_evt.frame_flagged        = bcode_evt.frame_out && chance(500);
    bcode_evt.missing_slice        = chance(event_rate);
    bcode_evt.degraded_slice       = chance(event_rate);
    bcode_evt.cf_corrected         = chance(event_rate);
    bcode_evt.cf_uncorrectable     = chance(event_rate);
    bcode_evt.tmr_error            = chance(event_rate / 10);
    link_evt.ob_corrected          = chance(event_rate);
    link_evt.ob_uncorrectable      = chance(event_rate);
    link_evt.packet                = chance(event_rate);
    link_evt.idle_word             = chance(5 * event_rate);
    link_evt.out_stall             = chance(5 * event_rate);
    link_evt.tmr_error             = chance(event_rate / 10);
    seq_evt.restart_done           = chance(event_rate);
    seq_evt.tmr_error              = chance(event_rate / 10);
    wstore_evt.tmr_error           = chance(event_rate / 10);

    // log requests, each requester with its own codes
    if (chance(event_rate))
      ingest_log = '{valid: 1'b1, code: 8'($urandom_range(6, 1)), detail: 24'($urandom())};
    if (chance(event_rate)) blockscan_log = '{valid: 1'b1, code: 8'h07, detail: 24'($urandom())};
    if (chance(event_rate)) refstore_log = '{valid: 1'b1, code: 8'h08, detail: 24'($urandom())};
    if (chance(event_rate)) link_log = '{valid: 1'b1, code: 8'h09, detail: 24'($urandom())};
    if (chance(event_rate)) seq_log = '{valid: 1'b1, code: 8'h0B, detail: 24'($urandom())};
    if (chance(event_rate)) bcode_log = '{valid: 1'b1, code: 8'h0D, detail: 24'($urandom())};
    if (chance(event_rate))
      mode_log = '{valid: 1'b1, code: CodeSliceParity, detail: 24'($urandom())};
    if (chance(20)) frame_number = frame_number + 1;

    // register access, one transfer at a time. A transfer waits while the
    // port is closed.
    if (psel && !penable) begin
      penable = 1'b1;
    end else if (psel && !access_done) begin
      penable = 1'b1;
    end else if (chance(400)) begin
      pick = $urandom_range(999);
      if (pick < 450) begin
        transfer = '{
            valid: 1'b1,
            write: 1'b0,
            addr: random_listed_addr(),
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else if (pick < 550) begin
        transfer = '{
            valid: 1'b1,
            write: 1'b0,
            addr: 13'($urandom()),
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else if (pick < 700) begin
        transfer = '{
            valid: 1'b1,
            write: 1'b1,
            addr: AddrIrqStatus,
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else if (pick < 800) begin
        transfer = '{
            valid: 1'b1,
            write: 1'b1,
            addr: AddrIrqMask,
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else if (pick < 820) begin
        transfer = '{
            valid: 1'b1,
            write: 1'b1,
            addr: AddrCounterClear,
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else if (pick < 860) begin
        transfer = '{
            valid: 1'b1,
            write: 1'b1,
            addr: AddrLogClear,
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else if (pick < 940) begin
        transfer = '{
            valid: 1'b1,
            write: 1'b1,
            addr: random_listed_addr(),
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else begin
        transfer = '{
            valid: 1'b1,
            write: 1'b1,
            addr: 13'($urandom()),
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end
      // paddr[1:0] is ignored
      addr    = transfer.addr;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = transfer.write;
      paddr   = {addr[12:2], 2'($urandom())};
      pwdata  = transfer.wdata;
      pstrb   = transfer.strb;
    end else begin
      psel    = 1'b0;
      penable = 1'b0;
    end

    // watchdog inputs
    if (stall_mode != 0) begin
      stall(!chance(15));
      seq_mon_admit = chance(5);
      // a link that pauses now and then holds the count
      if (stall_mode == 2 && chance(300)) m_axis_tready = 1'b0;
    end else begin
      if (chance(100)) s_axis_tvalid = !s_axis_tvalid;
      if (chance(100)) s_axis_tready = !s_axis_tready;
      if (chance(100)) m_axis_tready = !m_axis_tready;
      seq_mon_admit = chance(100);
    end
    tick();
  endtask

  // A read that waits at the closed port through a reset. The pulses set
  // before the call fall in the first cycle after reset, the register loads
  // in every waiting cycle, and the access completes in the next cycle.
  task automatic first_access_after_reset(input logic [12:0] addr, output logic [31:0] data,
                                          output logic err);
    pulses_t pulses;
    pulses    = take_pulses();
    rst_n_ext = 1'b0;
    psel      = 1'b1;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = addr;
    pwdata    = $urandom();
    pstrb     = 4'($urandom());
    repeat (2) tick();
    penable = 1'b1;
    repeat (2) tick();
    rst_n_ext = 1'b1;
    while (!first_cycle_after_reset) tick();
    give_pulses(pulses);
    tick();
    expect_equal("port closed in the first cycle after reset", longint'(access_done), 0);
    bus_access(data, err);
    expect_equal("first access after reset completed", longint'(access_done), 1);
  endtask

  // Reset taken in the middle of a cycle, with traffic going on
  task automatic reset_in_traffic(input int stall_mode, input int event_rate);
    logic [31:0] data;
    logic        err;
    rst_n_ext = 1'b0;
    for (int i = 0; i < 3; i++) random_cycle(stall_mode, event_rate);
    resets_done++;

    // the first access after reset, with an event in the cycle before it
    ingest_evt.row_crc_error = 1'b1;
    first_access_after_reset(counter_addr(CntRowCrc), data, err);
    expect_equal("COUNTER[0] in the first access after reset", longint'(data), 0);
    expect_read("COUNTER[0] in the next access", counter_addr(CntRowCrc), 32'd1);
    expect_read("IRQ_MASK after reset in traffic", AddrIrqMask, 32'h7);
  endtask

  task automatic test_random();
    int stall_mode;
    int event_rate;
    int limit_choice;
    int n;
    for (int i = 0; i < RandomCycles; i++) begin
      if (i % 1000 == 0) begin
        stall_mode   = $urandom_range(2);
        event_rate   = int'($urandom_range(60, 5));
        limit_choice = $urandom_range(5);
        case (limit_choice)
          0: misc_cfg.wdog_limit = 24'd0;
          1: misc_cfg.wdog_limit = 24'd1;
          2: misc_cfg.wdog_limit = 24'd3;
          3: misc_cfg.wdog_limit = 24'd7;
          default: misc_cfg.wdog_limit = 24'($urandom_range(40, 10));
        endcase
        misc_cfg.wdog_restart_en = 1'($urandom());
      end

      // counters near the top, so that saturation meets random traffic. A
      // deposit right after a clear would trip the clear check.
      if (i % 700 == 350) begin
        n = $urandom_range(Counters - 1);
        if (!m_cleared && !psel && m_count[n] < 64'hFFFF_FFF0)
          deposit(n, 64'hFFFF_FFF0 + longint'($urandom_range(14)));
      end

      if (i == RandomCycles / 3 || i == 2 * RandomCycles / 3) begin
        reset_in_traffic(stall_mode, event_rate);
      end else begin
        random_cycle(stall_mode, event_rate);
      end
    end
    stall(1'b0);
    idle_cycles(4);
    for (int k = 0; k < Counters; k++) begin
      expect_read($sformatf("COUNTER[%0d] at the end", k), counter_addr(k), 32'(m_count[k]));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "%s: watchdog expired after %0d cycles", Name, WatchdogCycles);
  end

  initial begin
    errors = 0;
    cycle = 0;
    checks_on = 1'b1;
    rst_n_ext = 1'b0;
    misc_cfg = '{
        idle_timeout: IDLE_TIMEOUT_RESET,
        flush_timeout: FLUSH_TIMEOUT_RESET,
        wdog_limit: WDOG_LIMIT_RESET,
        wdog_restart_en: 1'b1
    };
    frame_number = 32'h0000_0001;
    s_axis_tvalid = 1'b0;
    s_axis_tready = 1'b1;
    m_axis_tready = 1'b1;
    seq_mon_admit = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    clear_pulses();
    model_reset();

    repeat (3) @(posedge clk);
    #(ClockPeriod / 8);
    rst_n_ext = 1'b1;
    while (!first_cycle_after_reset) tick();

    test_reset_values();
    test_counter_map();
    test_counter_meetings();
    test_saturation();
    test_log();
    test_irq();
    test_watchdog();
    test_own_upsets();
    test_registered_reads();
    test_first_access();
    test_random();

    $display("%s: RAD_HARD=%0d, %0d cycles, %0d reads checked", Name, RAD_HARD, cycle,
             reads_checked);
    $display("%s: saturations %0d, log overflows %0d, expiries %0d, restart pulses %0d, resets %0d",
             Name, saturated_seen, overflows_seen, expiries_seen, restarts_seen, resets_done);
    $display("%s: read with increment %0d, clear with increment %0d, W1C with cause %0d", Name,
             read_meets_increment, clear_meets_increment, w1c_meets_cause);
    $display("%s: log clear with error %0d, cycles with several log requests %0d", Name,
             log_clear_meets_error, multi_log_cycles);
    if (read_meets_increment == 0 || clear_meets_increment == 0 || w1c_meets_cause == 0 ||
        log_clear_meets_error == 0 || overflows_seen == 0 || saturated_seen == 0 ||
        expiries_seen == 0 || multi_log_cycles == 0 || resets_done == 0) begin
      fail("a meeting case or feature was never reached");
    end
    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%s: %0d checks failed", Name, errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
