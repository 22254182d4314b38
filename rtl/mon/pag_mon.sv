// ============================================================================
// pag_mon.sv : counters, error log, watchdog and alarm
// ============================================================================

module pag_mon
  import pag_pkg::*;
  import pag_mon_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [            2:0] rst_tmr_n,
    // register access
    input  logic                             psel,
    input  logic                             pwrite,
    input  logic           [ APB_ADDR_W-1:0] paddr,
    input  reg_req_t                         wstore_mon_req,
    output logic           [ APB_DATA_W-1:0] mon_wstore_rdata,
    output logic                             mon_wstore_err,
    input  misc_cfg_t                        wstore_mon_misc_cfg,
    // progress
    input  logic                             s_axis_tvalid,
    input  logic                             s_axis_tready,
    input  logic                             m_axis_tready,
    input  logic                             seq_mon_admit,
    output logic                             mon_seq_wdog_restart,
    // events
    input  logic           [FRAME_NUM_W-1:0] ingest_mon_frame_number,
    input  ingest_evt_t                      ingest_mon_evt,
    input  blockscan_evt_t                   blockscan_mon_evt,
    input  refstore_evt_t                    refstore_mon_evt,
    input  mode_evt_t                        mode_mon_evt,
    input  bcode_evt_t                       bcode_mon_evt,
    input  link_evt_t                        link_mon_evt,
    input  seq_evt_t                         seq_mon_evt,
    input  wstore_evt_t                      wstore_mon_evt,
    input  log_req_t                         ingest_mon_log,
    input  log_req_t                         blockscan_mon_log,
    input  log_req_t                         refstore_mon_log,
    input  log_req_t                         link_mon_log,
    input  log_req_t                         seq_mon_log,
    input  log_req_t                         bcode_mon_log,
    input  log_req_t                         mode_mon_log,
    // alarm
    output logic                             irq
);

  localparam int AddrTop = APB_ADDR_W - 1;

  // register decode
  mon_sel_t                                         setup_sel;
  logic        [COUNTER_INDEX_W-1:0]                setup_counter_index;
  logic                                             setup_listed;
  logic                                             setup_read_only;
  logic        [     APB_DATA_W-1:0]                setup_rdata;
  logic                                             setup_err;
  logic        [     APB_DATA_W-1:0]                rdata_q;
  logic                                             err_q;
  logic                                             write;
  logic        [          IRQ_W-1:0]                write_mask;
  logic        [          IRQ_W-1:0]                write_ones;
  logic                                             sel_irq_status;
  logic                                             sel_irq_mask;
  logic                                             sel_counter_clear;
  logic                                             sel_log_clear;

  // register actions
  logic                                             counter_clear;
  logic                                             log_clear;
  logic                                             irq_mask_write;

  // counters
  logic        [   NUM_COUNTERS-1:0][    INC_W-1:0] counter_inc;
  logic        [      COUNTER_W-1:0]                counter_next;

  // error log
  log_req_t    [    LOG_SOURCES-1:0]                log_req;
  logic        [     APB_DATA_W-1:0]                log_next_rdata;
  log_status_t                                      log_next_status;
  logic                                             log_overflow_event;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  logic        [    LOG_ENTRIES-1:0]                log_entry_we;
  logic        [   NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_value;
  logic        [     APB_DATA_W-1:0]                log_rdata;
  log_status_t                                      log_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             log_tmr_error;

  // watchdog
  logic                                             wdog_expire;
  logic                                             wdog_tmr_error;

  // alarm
  logic        [          IRQ_W-1:0]                irq_set;
  logic        [          IRQ_W-1:0]                irq_w1c;
  logic        [          IRQ_W-1:0]                irq_status_q;
  logic        [          IRQ_W-1:0]                irq_status_d;
  logic                                             irq_status_en;
  logic        [          IRQ_W-1:0]                irq_mask_q;
  logic        [          IRQ_W-1:0]                irq_mask_d;
  logic        [                1:0]                irq_reg_err;
  logic                                             irq_q;

  // upsets
  logic                                             own_tmr_error_q;
  logic                                             any_tmr_error;

  // ==========================================================================
  // Register decode
  // ==========================================================================
  // paddr[1:0] is ignored, so decode compares word addresses
  assign write = wstore_mon_req.valid && wstore_mon_req.write;

  // Byte strobes, every writable bit lies in byte 0
  always_comb begin
    for (int i = 0; i < IRQ_W; i++) begin
      write_mask[i] = wstore_mon_req.strb[i/8];
    end
  end

  assign write_ones = wstore_mon_req.wdata[IRQ_W-1:0] & write_mask;

  // Writes act in the access phase, and no writable register refuses one
  assign sel_irq_status = (wstore_mon_req.addr[AddrTop:2] == REG_IRQ_STATUS[AddrTop:2]);
  assign sel_irq_mask = (wstore_mon_req.addr[AddrTop:2] == REG_IRQ_MASK[AddrTop:2]);
  assign sel_counter_clear = (wstore_mon_req.addr[AddrTop:2] == REG_COUNTER_CLEAR[AddrTop:2]);
  assign sel_log_clear = (wstore_mon_req.addr[AddrTop:2] == REG_LOG_CLEAR[AddrTop:2]);

  // Write actions
  assign counter_clear = write && sel_counter_clear && write_ones[0];
  assign log_clear = write && sel_log_clear && write_ones[0];
  assign irq_mask_write = write && sel_irq_mask;
  assign irq_w1c = (write && sel_irq_status) ? write_ones : '0;

  // Reads decode the setup-phase address. COUNTER[n] at 0x200 + 4n and LOG
  // word at 0x300 + 8n + 4w fill 128-byte windows. The index is compared at
  // 32 bits, because 32 counters fill the window and NUM_COUNTERS does not
  // fit the index width.
  assign setup_sel.irq_status = (paddr[AddrTop:2] == REG_IRQ_STATUS[AddrTop:2]);
  assign setup_sel.irq_mask = (paddr[AddrTop:2] == REG_IRQ_MASK[AddrTop:2]);
  assign setup_sel.counter_clear = (paddr[AddrTop:2] == REG_COUNTER_CLEAR[AddrTop:2]);
  assign setup_sel.log_status = (paddr[AddrTop:2] == REG_LOG_STATUS[AddrTop:2]);
  assign setup_sel.log_clear = (paddr[AddrTop:2] == REG_LOG_CLEAR[AddrTop:2]);

  assign setup_counter_index = paddr[2+:COUNTER_INDEX_W];
  assign setup_sel.counter       = (paddr[AddrTop:7] == REG_COUNTER_BASE[AddrTop:7]) &&
                                   (int'(setup_counter_index) < NUM_COUNTERS);
  assign setup_sel.log = (paddr[AddrTop:7] == REG_LOG_BASE[AddrTop:7]);

  // ==========================================================================
  // Read register
  // ==========================================================================
  // APB holds paddr and pwrite from the setup phase into the access phase. In
  // every cycle with psel high the register loads the word that the address
  // selects, as the state will be after the coming edge, so that the access
  // phase returns the state of its own cycle from a flop. A transfer waiting
  // for the port to open reloads in every cycle it waits.
  assign setup_listed = (setup_sel != '0);
  assign setup_read_only = setup_sel.counter || setup_sel.log || setup_sel.log_status;
  assign setup_err = !setup_listed || (pwrite && setup_read_only);

  always_comb begin
    setup_rdata = '0;
    if (setup_sel.irq_status) begin
      setup_rdata = APB_DATA_W'(irq_status_d);
    end
    if (setup_sel.irq_mask) begin
      setup_rdata = APB_DATA_W'(irq_mask_d);
    end
    if (setup_sel.counter) begin
      setup_rdata = counter_next;
    end
    if (setup_sel.log) begin
      setup_rdata = log_next_rdata;
    end
    if (setup_sel.log_status) begin
      setup_rdata = {23'd0, log_next_status.overflow, 3'd0, log_next_status.count};
    end
  end

  // A plain flop, like the read source in pag_wstore: it is reloaded in every
  // setup phase, so an upset spoils one transfer at most.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else if (psel) begin
      rdata_q <= setup_rdata;
      err_q   <= setup_err;
    end
  end

  assign mon_wstore_rdata = rdata_q;
  assign mon_wstore_err   = err_q;

  // ==========================================================================
  // Upsets
  // ==========================================================================
  // Own voter mismatches are registered like every other unit's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_tmr_error_q <= 1'b0;
    end else begin
      own_tmr_error_q <= (|irq_reg_err) || log_tmr_error || wdog_tmr_error;
    end
  end

  assign any_tmr_error = ingest_mon_evt.tmr_error || blockscan_mon_evt.tmr_error ||
                         refstore_mon_evt.tmr_error || mode_mon_evt.tmr_error ||
                         bcode_mon_evt.tmr_error || link_mon_evt.tmr_error ||
                         seq_mon_evt.tmr_error || wstore_mon_evt.tmr_error || own_tmr_error_q;

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_comb begin
    counter_inc                          = '0;
    counter_inc[CNT_ROW_CRC_ERRORS]      = INC_W'(ingest_mon_evt.row_crc_error);
    counter_inc[CNT_ROW_LENGTH_ERRORS]   = INC_W'(ingest_mon_evt.row_length_error);
    counter_inc[CNT_ROW_INDEX_ERRORS]    = INC_W'(ingest_mon_evt.row_index_error);
    counter_inc[CNT_MISSING_ROWS]        = INC_W'(ingest_mon_evt.missing_rows);
    counter_inc[CNT_FRAME_GAPS]          = INC_W'(ingest_mon_evt.frame_gap);
    counter_inc[CNT_TRUNCATED_FRAMES]    = INC_W'(ingest_mon_evt.truncated);
    counter_inc[CNT_TRAILER_MISMATCHES]  = INC_W'(ingest_mon_evt.trailer_mismatch);
    counter_inc[CNT_DROPPED_BEATS]       = INC_W'(ingest_mon_evt.dropped_beat);
    counter_inc[CNT_SATURATED_PIXELS]    = INC_W'(ingest_mon_evt.saturated_pixels);
    counter_inc[CNT_FRAMES_IN]           = INC_W'(ingest_mon_evt.frame_in);
    counter_inc[CNT_FRAMES_OUT]          = INC_W'(bcode_mon_evt.frame_out);
    counter_inc[CNT_MISSING_SLICES]      = INC_W'(bcode_mon_evt.missing_slice);
    counter_inc[CNT_DEGRADED_SLICES]     = INC_W'(bcode_mon_evt.degraded_slice);
    counter_inc[CNT_FORCED_INTRA_BLOCKS] = INC_W'(mode_mon_evt.forced_intra_block);
    counter_inc[CNT_SUBSTITUTED_BLOCKS]  = INC_W'(mode_mon_evt.substituted_block);
    counter_inc[CNT_LB_CORRECTED]        = INC_W'(blockscan_mon_evt.lb_corrected);
    counter_inc[CNT_LB_UNCORRECTABLE]    = INC_W'(blockscan_mon_evt.lb_uncorrectable);
    counter_inc[CNT_REF_CORRECTED]       = INC_W'(refstore_mon_evt.ref_corrected);
    counter_inc[CNT_REF_UNCORRECTABLE]   = INC_W'(refstore_mon_evt.ref_uncorrectable);
    counter_inc[CNT_OB_CORRECTED]        = INC_W'(link_mon_evt.ob_corrected);
    counter_inc[CNT_OB_UNCORRECTABLE]    = INC_W'(link_mon_evt.ob_uncorrectable);
    counter_inc[CNT_TMR_CORRECTIONS]     = INC_W'(any_tmr_error);
    counter_inc[CNT_PACKETS]             = INC_W'(link_mon_evt.packet);
    counter_inc[CNT_IDLE_WORDS]          = INC_W'(link_mon_evt.idle_word);
    counter_inc[CNT_IN_STALL_CYCLES]     = INC_W'(ingest_mon_evt.in_stall);
    counter_inc[CNT_OUT_STALL_CYCLES]    = INC_W'(link_mon_evt.out_stall);
    counter_inc[CNT_RESTARTS]            = INC_W'(seq_mon_evt.restart_done);
    counter_inc[CNT_WATCHDOG_EXPIRIES]   = INC_W'(wdog_expire);
    counter_inc[CNT_CF_CORRECTED]        = INC_W'(bcode_mon_evt.cf_corrected);
    counter_inc[CNT_CF_UNCORRECTABLE]    = INC_W'(bcode_mon_evt.cf_uncorrectable);
    counter_inc[CNT_SLICE_PARITY]        = INC_W'(mode_mon_evt.slice_parity);
    counter_inc[CNT_NORM_FLAGGED_FRAMES] = INC_W'(bcode_mon_evt.frame_flagged);
  end

  pag_mon_counters u_counters (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_counters_clear(counter_clear),
      .evt_counters_inc   (counter_inc),
      .regs_counters_index(setup_counter_index),
      .counters_regs_next (counter_next),
      .counters_regs_value(counter_value)
  );

  // ==========================================================================
  // Error log
  // ==========================================================================
  always_comb begin
    log_req = '0;
    log_req[LOG_SRC_INGEST] = ingest_mon_log;
    log_req[LOG_SRC_BLOCKSCAN] = blockscan_mon_log;
    log_req[LOG_SRC_REFSTORE] = refstore_mon_log;
    log_req[LOG_SRC_LINK] = link_mon_log;
    log_req[LOG_SRC_SEQ] = seq_mon_log;
    log_req[LOG_SRC_BCODE] = bcode_mon_log;
    log_req[LOG_SRC_MODE] = mode_mon_log;
    log_req[LOG_SRC_WATCHDOG] = '{valid: wdog_expire, code: LOG_WATCHDOG, detail: '0};
    log_req[LOG_SRC_PARITY] = '{
        valid: !RAD_HARD && any_tmr_error,
        code: LOG_REG_PARITY,
        detail: '0
    };
  end

  pag_mon_log #(
      .RAD_HARD(RAD_HARD)
  ) u_log (
      .clk                    (clk),
      .rst_tmr_n              (rst_tmr_n),
      .src_log_req            (log_req),
      .ingest_log_frame_number(ingest_mon_frame_number),
      .regs_log_clear         (log_clear),
      .regs_log_next_entry    (paddr[3+:LOG_INDEX_W]),
      .regs_log_next_word     (paddr[2]),
      .log_regs_next_rdata    (log_next_rdata),
      .log_regs_next_status   (log_next_status),
      .regs_log_entry         (wstore_mon_req.addr[3+:LOG_INDEX_W]),
      .regs_log_word          (wstore_mon_req.addr[2]),
      .log_regs_rdata         (log_rdata),
      .log_regs_status        (log_status),
      .log_irq_overflow       (log_overflow_event),
      .log_entry_we           (log_entry_we),
      .log_tmr_error          (log_tmr_error)
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  pag_mon_wdog #(
      .RAD_HARD(RAD_HARD)
  ) u_wdog (
      .clk              (clk),
      .rst_tmr_n        (rst_tmr_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .m_axis_tready    (m_axis_tready),
      .seq_mon_admit    (seq_mon_admit),
      .wstore_wdog_limit(wstore_mon_misc_cfg.wdog_limit),
      .wdog_expire      (wdog_expire),
      .wdog_tmr_error   (wdog_tmr_error)
  );

  assign mon_seq_wdog_restart = wdog_expire && wstore_mon_misc_cfg.wdog_restart_en;

  // ==========================================================================
  // Alarm
  // ==========================================================================
  // Register parity errors of RAD_HARD=0 builds count as uncorrectable, voter
  // mismatches of RAD_HARD=1 builds as corrected.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_INPUT_ERROR]       = ingest_mon_evt.row_crc_error || ingest_mon_evt.row_length_error ||
                                     ingest_mon_evt.row_index_error || ingest_mon_evt.truncated ||
                                     ingest_mon_evt.frame_gap || ingest_mon_evt.trailer_mismatch;
    irq_set[IRQ_MEM_UNCORRECTABLE] = blockscan_mon_evt.lb_uncorrectable ||
                                     refstore_mon_evt.ref_uncorrectable ||
                                     link_mon_evt.ob_uncorrectable ||
                                     bcode_mon_evt.cf_uncorrectable || (!RAD_HARD && any_tmr_error);
    irq_set[IRQ_WATCHDOG] = wdog_expire;
    irq_set[IRQ_DEGRADED] = bcode_mon_evt.degraded_slice;
    irq_set[IRQ_LOG_OVERFLOW] = log_overflow_event;
    irq_set[IRQ_RESTART_DONE] = seq_mon_evt.restart_done;
    irq_set[IRQ_SEU_CORRECTED]     = blockscan_mon_evt.lb_corrected ||
                                     refstore_mon_evt.ref_corrected ||
                                     link_mon_evt.ob_corrected || bcode_mon_evt.cf_corrected ||
                                     mode_mon_evt.slice_parity || (RAD_HARD && any_tmr_error);
    irq_set[IRQ_NORM_FLAG] = bcode_mon_evt.frame_flagged;
  end

  // A cause of the same cycle overrides the W1C of its bit
  assign irq_status_d  = (irq_status_q & ~irq_w1c) | irq_set;
  assign irq_status_en = (irq_set != '0) || (irq_w1c != '0);

  pag_tmr_reg #(
      .WIDTH      (IRQ_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_irq_status (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (irq_status_en),
      .d_i    (irq_status_d),
      .q_o    (irq_status_q),
      .err_o  (irq_reg_err[0])
  );

  assign irq_mask_d = irq_mask_write ? ((irq_mask_q & ~write_mask) | write_ones) : irq_mask_q;

  pag_tmr_reg #(
      .WIDTH      (IRQ_W),
      .RESET_VALUE(IRQ_MASK_RESET),
      .RAD_HARD   (RAD_HARD)
  ) u_irq_mask (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (irq_mask_write),
      .d_i    (irq_mask_d),
      .q_o    (irq_mask_q),
      .err_o  (irq_reg_err[1])
  );

  // irq is taken from the next status and mask, so it always matches the
  // IRQ_STATUS and IRQ_MASK values that software reads in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_d & irq_mask_d);
    end
  end

  assign irq = irq_q;

  // Only the watchdog settings are used here
  logic unused_misc_cfg;
  assign unused_misc_cfg = ^{wstore_mon_misc_cfg.idle_timeout, wstore_mon_misc_cfg.flush_timeout};

  // Byte address bits
  logic unused_paddr;
  assign unused_paddr = ^paddr[1:0];

endmodule
