// ============================================================================
// pag_mon_wdog.sv : progress watchdog
// ============================================================================

module pag_mon_wdog
  import pag_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                    clk,
    input  logic [             2:0] rst_tmr_n,
    // progress
    input  logic                    s_axis_tvalid,
    input  logic                    s_axis_tready,
    input  logic                    m_axis_tready,
    input  logic                    seq_mon_admit,
    input  logic [WDOG_LIMIT_W-1:0] wstore_wdog_limit,
    // expiry, one cycle after the count reaches the limit
    output logic                    wdog_expire,
    output logic                    wdog_tmr_error
);

  logic                    stalled;
  logic [WDOG_LIMIT_W-1:0] count_q;
  logic [WDOG_LIMIT_W-1:0] count_next;
  logic [WDOG_LIMIT_W-1:0] count_d;
  logic                    expire_d;
  logic                    fired_q;
  logic                    fired_d;
  logic [             2:0] state_err;

  // Stalled cycle: input waiting, link accepting, core admitting nothing
  assign stalled = s_axis_tvalid && !s_axis_tready && m_axis_tready && !seq_mon_admit &&
                   (wstore_wdog_limit != '0);

  // Expiry compares with >= so that a limit lowered below the running count
  // expires on the next stalled cycle rather than after a wrap. A stall
  // expires once: the count stops and the fired flag holds until the stall
  // ends, so a held stall makes one log entry and one restart.
  assign count_next = count_q + 1'b1;
  assign expire_d = stalled && !fired_q && (count_next >= wstore_wdog_limit);
  assign fired_d = stalled && (fired_q || expire_d);
  assign count_d = (stalled && !fired_d) ? count_next : '0;

  // Count and expiry, both rewritten every cycle
  pag_tmr_reg #(
      .WIDTH      (WDOG_LIMIT_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_count (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (count_d),
      .q_o    (count_q),
      .err_o  (state_err[0])
  );

  pag_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .RAD_HARD   (RAD_HARD)
  ) u_expire (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (expire_d),
      .q_o    (wdog_expire),
      .err_o  (state_err[1])
  );

  pag_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .RAD_HARD   (RAD_HARD)
  ) u_fired (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (fired_d),
      .q_o    (fired_q),
      .err_o  (state_err[2])
  );

  assign wdog_tmr_error = |state_err;

endmodule
