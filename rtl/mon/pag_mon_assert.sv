// ============================================================================
// pag_mon_assert.sv : monitor counter, log and alarm checks
// ============================================================================

module pag_mon_assert
  import pag_pkg::*;
  import pag_mon_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input reg_req_t                                      wstore_mon_req,
    input logic        [  APB_DATA_W-1:0]                mon_wstore_rdata,
    input logic                                          mon_wstore_err,
    input misc_cfg_t                                     wstore_mon_misc_cfg,
    input logic                                          mon_seq_wdog_restart,
    input logic                                          irq,
    input logic                                          counter_clear,
    input logic        [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_value,
    input logic                                          log_clear,
    input log_status_t                                   log_status,
    input logic        [  APB_DATA_W-1:0]                log_rdata,
    input logic        [ LOG_ENTRIES-1:0]                log_entry_we,
    input logic        [       IRQ_W-1:0]                irq_status_q,
    input logic        [       IRQ_W-1:0]                irq_mask_q,
    input logic                                          wdog_expire,
    input logic                                          s_axis_tvalid,
    input logic                                          s_axis_tready,
    input logic                                          m_axis_tready,
    input logic                                          seq_mon_admit,
    input mode_evt_t                                     mode_mon_evt,
    input bcode_evt_t                                    bcode_mon_evt,
    input log_req_t    [ LOG_SOURCES-1:0]                log_req
);

  // Disable from a flop that reset sets and the first edge after release
  // clears. Read straight from rst_n, the condition is already off at the
  // release edge, where the properties still sample the last cycle of reset.
  // set from time 0, since a bench may hold rst_n low with no edge
  /* verilator lint_off PROCASSINIT */
  logic in_reset = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
    a_counter_never_decreases :
    assert property (@(posedge clk) disable iff (in_reset)
      !counter_clear |=> counter_value[n] >= $past(
        counter_value[n]
    ));
  end

  a_clear_leaves_zero :
  assert property (@(posedge clk) disable iff (in_reset) counter_clear |=> counter_value == '0);

  // ==========================================================================
  // Error log
  // ==========================================================================
  a_one_log_write :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(log_entry_we));

  a_log_count_range :
  assert property (@(posedge clk) disable iff (in_reset)
    log_status.count <= LOG_COUNT_W'(LOG_ENTRIES));

  a_overflow_only_when_full :
  assert property (@(posedge clk) disable iff (in_reset)
    log_status.overflow |-> log_status.count == LOG_COUNT_W'(LOG_ENTRIES));

  a_log_never_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
    log_entry_we != '0 |-> log_status.count < LOG_COUNT_W'(LOG_ENTRIES))
  else $error("mon: error log written while full");

  a_log_write_at_count :
  assert property (@(posedge clk) disable iff (in_reset)
    log_entry_we != '0 |-> log_entry_we == (LOG_ENTRIES'(1) << log_status.count[LOG_INDEX_W-1:0]) &&
                           !log_clear);

  // every requester reaches the log
  logic any_log_request;

  always_comb begin
    any_log_request = 1'b0;
    for (int s = 0; s < LOG_SOURCES; s++) begin
      any_log_request = any_log_request || log_req[s].valid;
    end
  end

  a_log_takes_request :
  assert property (@(posedge clk) disable iff (in_reset)
    any_log_request && !log_clear && (log_status.count < LOG_COUNT_W'(LOG_ENTRIES))
    |-> log_entry_we != '0);

  a_log_clear_empties :
  assert property (@(posedge clk) disable iff (in_reset) log_clear |=> log_status == '0);

  // ==========================================================================
  // Alarm and watchdog
  // ==========================================================================
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (in_reset) irq == |(irq_status_q & irq_mask_q));

  a_restart_when_enabled :
  assert property (@(posedge clk) disable iff (in_reset)
    mon_seq_wdog_restart |-> wdog_expire && wstore_mon_misc_cfg.wdog_restart_en);

  // an expiry follows a counted cycle, never one held by the link
  a_expiry_after_counted_cycle :
  assert property (@(posedge clk) disable iff (in_reset) wdog_expire |-> $past(
      s_axis_tvalid && !s_axis_tready && m_axis_tready && !seq_mon_admit
  ));

  a_slice_parity_sets_status :
  assert property (@(posedge clk) disable iff (in_reset)
    mode_mon_evt.slice_parity |=> irq_status_q[IRQ_SEU_CORRECTED]);

  a_norm_flag_sets_status :
  assert property (@(posedge clk) disable iff (in_reset)
    bcode_mon_evt.frame_flagged |=> irq_status_q[IRQ_NORM_FLAG]);

  a_expiry_sets_status :
  assert property (@(posedge clk) disable iff (in_reset) wdog_expire |=> irq_status_q[IRQ_WATCHDOG]);

  // ==========================================================================
  // Register port
  // ==========================================================================
  // The word and error registered in the setup phase are those of the
  // state in the access phase
  localparam int AddrTop = APB_ADDR_W - 1;

  logic [APB_DATA_W-1:0] current_rdata;
  logic                  current_err;

  always_comb begin
    logic [AddrTop:2] word;
    logic             read_only;
    word          = wstore_mon_req.addr[AddrTop:2];
    current_rdata = '0;
    current_err   = 1'b0;
    read_only     = 1'b0;
    if (word == REG_IRQ_STATUS[AddrTop:2]) begin
      current_rdata = APB_DATA_W'(irq_status_q);
    end else if (word == REG_IRQ_MASK[AddrTop:2]) begin
      current_rdata = APB_DATA_W'(irq_mask_q);
    end else if (word[AddrTop:7] == REG_COUNTER_BASE[AddrTop:7]) begin
      current_rdata = counter_value[word[2+:COUNTER_INDEX_W]];
      read_only     = 1'b1;
    end else if (word[AddrTop:7] == REG_LOG_BASE[AddrTop:7]) begin
      current_rdata = log_rdata;
      read_only     = 1'b1;
    end else if (word == REG_LOG_STATUS[AddrTop:2]) begin
      current_rdata = {23'd0, log_status.overflow, 3'd0, log_status.count};
      read_only     = 1'b1;
    end else if (word != REG_COUNTER_CLEAR[AddrTop:2] && word != REG_LOG_CLEAR[AddrTop:2]) begin
      current_err = 1'b1;
    end
    if (wstore_mon_req.write && read_only) begin
      current_err = 1'b1;
    end
  end

  a_read_word_is_current :
  assert property (@(posedge clk) disable iff (in_reset)
    wstore_mon_req.valid && !wstore_mon_req.write |-> mon_wstore_rdata == current_rdata)
  else $error("mon: registered read word differs from the state of the access phase");

  a_error_is_current :
  assert property (@(posedge clk) disable iff (in_reset)
    wstore_mon_req.valid |-> mon_wstore_err == current_err);

  a_refused_read_is_zero :
  assert property (@(posedge clk) disable iff (in_reset)
    wstore_mon_req.valid && !wstore_mon_req.write && mon_wstore_err |-> mon_wstore_rdata == '0);

endmodule
