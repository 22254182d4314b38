// ============================================================================
// pag_mon_log.sv : error log of the first sixteen errors
// ============================================================================

module pag_mon_log
  import pag_pkg::*;
  import pag_mon_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                          clk,
    input  logic        [            2:0] rst_tmr_n,
    // requests of this cycle
    input  log_req_t    [LOG_SOURCES-1:0] src_log_req,
    input  logic        [FRAME_NUM_W-1:0] ingest_log_frame_number,
    // register access
    input  logic                          regs_log_clear,
    input  logic        [LOG_INDEX_W-1:0] regs_log_next_entry,
    input  logic                          regs_log_next_word,
    output logic        [ APB_DATA_W-1:0] log_regs_next_rdata,
    output log_status_t                   log_regs_next_status,
    // current values
    input  logic        [LOG_INDEX_W-1:0] regs_log_entry,
    input  logic                          regs_log_word,
    output logic        [ APB_DATA_W-1:0] log_regs_rdata,
    output log_status_t                   log_regs_status,
    // events
    output logic                          log_irq_overflow,
    output logic        [LOG_ENTRIES-1:0] log_entry_we,
    output logic                          log_tmr_error
);

  localparam logic [LOG_COUNT_W-1:0] CountFull = LOG_COUNT_W'(LOG_ENTRIES);

  // requests in the selection tree, level 0 the leaves, unused slots idle
  log_req_t    [LOG_TREE_LEVELS:0][LOG_TREE_SLOTS-1:0] tree;
  log_req_t                                            winner;

  // state
  log_status_t                                         status_q;
  log_status_t                                         status_d;
  log_status_t                                         status_next;
  logic                                                status_en;
  logic                                                full;
  logic                                                write;
  logic        [  LOG_ENTRIES-1:0][    APB_DATA_W-1:0] entry_info_q;
  logic        [  LOG_ENTRIES-1:0][   FRAME_NUM_W-1:0] entry_frame_q;
  logic                                                entry_held;
  logic                                                next_entry_held;
  logic                                                next_entry_written;

  // Lower code of two requests, an idle request always loses
  function automatic log_req_t lower_code(input log_req_t a, input log_req_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return (b.code < a.code) ? b : a;
  endfunction

  // ==========================================================================
  // Lowest code of the cycle
  // ==========================================================================
  always_comb begin
    tree = '0;
    for (int s = 0; s < LOG_SOURCES; s++) begin
      tree[0][s] = src_log_req[s];
    end
    for (int l = 0; l < LOG_TREE_LEVELS; l++) begin
      for (int i = 0; i < (LOG_TREE_SLOTS >> (l + 1)); i++) begin
        tree[l+1][i] = lower_code(tree[l][2*i], tree[l][2*i+1]);
      end
    end
    winner = tree[LOG_TREE_LEVELS][0];
  end

  // ==========================================================================
  // Entry count and overflow
  // ==========================================================================
  // A clear wins over an error of the same cycle, which is then neither
  // logged nor taken as an overflow.
  assign full      = (status_q.count >= CountFull);
  assign write     = winner.valid && !regs_log_clear && !full;
  assign status_en = regs_log_clear || winner.valid;

  always_comb begin
    status_d = status_q;
    if (regs_log_clear) begin
      status_d = '0;
    end else if (full) begin
      status_d.overflow = 1'b1;
    end else begin
      status_d.count = status_q.count + 1'b1;
    end
  end

  pag_tmr_reg #(
      .WIDTH      ($bits(log_status_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_status (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (status_en),
      .d_i    (status_d),
      .q_o    (status_q),
      .err_o  (log_tmr_error)
  );

  assign log_irq_overflow = winner.valid && !regs_log_clear && full;
  assign log_regs_status  = status_q;

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Entries hold diagnostic data only and have no reset. A read past the
  // entry count returns 0, so an entry is never seen before it is written.
  always_comb begin
    for (int n = 0; n < LOG_ENTRIES; n++) begin
      log_entry_we[n] = write && (status_q.count == LOG_COUNT_W'(n));
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < LOG_ENTRIES; n++) begin
      if (log_entry_we[n]) begin
        entry_info_q[n]  <= {winner.code, winner.detail};
        entry_frame_q[n] <= ingest_log_frame_number;
      end
    end
  end

  // Current values
  assign entry_held = ({1'b0, regs_log_entry} < status_q.count);

  always_comb begin
    log_regs_rdata = '0;
    if (entry_held) begin
      log_regs_rdata = regs_log_word ? entry_frame_q[regs_log_entry] : entry_info_q[regs_log_entry];
    end
  end

  // ==========================================================================
  // Next-value read
  // ==========================================================================
  // The values that status and entries take at the coming edge, for the read
  // register loaded in the setup phase. The stored entry is selected before
  // the request of the cycle is merged, so the selection tree meets only the
  // last multiplexer.
  assign status_next          = status_en ? status_d : status_q;
  assign log_regs_next_status = status_next;

  assign next_entry_held      = ({1'b0, regs_log_next_entry} < status_next.count);
  assign next_entry_written   = write && (status_q.count == {1'b0, regs_log_next_entry});

  always_comb begin
    log_regs_next_rdata = '0;
    if (next_entry_held) begin
      if (next_entry_written) begin
        log_regs_next_rdata = regs_log_next_word ? ingest_log_frame_number :
                                                   {winner.code, winner.detail};
      end else begin
        log_regs_next_rdata = regs_log_next_word ? entry_frame_q[regs_log_next_entry] :
                                                   entry_info_q[regs_log_next_entry];
      end
    end
  end

endmodule
