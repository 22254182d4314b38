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

  typedef struct packed {
    logic                    fired;
    logic                    expire;
    logic [WDOG_LIMIT_W-1:0] count;
  } wdog_state_t;

  localparam int StateW = $bits(wdog_state_t);

  logic                          waiting;
  logic                          counting;
  logic        [2:0]             state_en;
  logic        [2:0][StateW-1:0] state_d;
  logic        [2:0][StateW-1:0] state_copy;
  wdog_state_t                   state_q;

  // Input waiting with nothing admitted. A cycle of output backpressure
  // holds the count, so that a link that pauses every few cycles cannot
  // clear it, and a held link cannot add to it.
  assign waiting  = s_axis_tvalid && !s_axis_tready && !seq_mon_admit && (wstore_wdog_limit != '0);
  assign counting = waiting && m_axis_tready;

  // Next state of each copy from that copy's own feedback vote. Expiry
  // compares with >= so that a limit lowered below the running count expires
  // on the next counted cycle rather than after a wrap. A stall expires
  // once: the count stops and the fired flag holds until the stall ends.
  for (genvar copy = 0; copy < 3; copy++) begin : g_next
    wdog_state_t                    current;
    wdog_state_t                    next;
    logic        [WDOG_LIMIT_W-1:0] count_next;

    assign current       = wdog_state_t'(state_copy[copy]);
    assign count_next    = current.count + 1'b1;
    assign next.expire   = counting && !current.fired && (count_next >= wstore_wdog_limit);
    assign next.fired    = waiting && (current.fired || next.expire);
    assign next.count    = (waiting && !next.fired) ? (counting ? count_next : current.count) : '0;
    assign state_d[copy] = next;

    // the expiry lasts one cycle and is never read back
    logic unused_expire;
    assign unused_expire = current.expire;
  end

  assign state_en = '1;

  // Count, expiry and fired flag, rewritten every cycle
  pag_tmr_loop #(
      .WIDTH      (StateW),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_state (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (state_en),
      .d_i    (state_d),
      .state_o(state_copy),
      .q_o    (state_q),
      .err_o  (wdog_tmr_error)
  );

  assign wdog_expire = state_q.expire;

  // only the expiry leaves the watchdog
  logic unused_state;
  assign unused_state = ^{state_q.fired, state_q.count};

endmodule
