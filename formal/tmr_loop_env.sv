// ============================================================================
// tmr_loop_env.sv : per-copy triplicated register environment
// ============================================================================

module tmr_loop_env #(
    parameter int               WIDTH       = 4,
    parameter logic [WIDTH-1:0] RESET_VALUE = 4'b0110
) (
    input logic             clk,
    input logic [      2:0] rst_n,
    input logic             load,
    input logic             step,
    input logic [WIDTH-1:0] data
);

  // ==========================================================================
  // Loaded counter
  // ==========================================================================
  // Each copy loads data or counts up to all ones from its own state, as
  // the credit count and the admission timer do.
  logic [      2:0][WIDTH-1:0] state;
  logic [      2:0][WIDTH-1:0] next;
  logic [      2:0]            enable;
  logic [WIDTH-1:0]            loop_q;
  logic                        loop_err;

  for (genvar copy = 0; copy < 3; copy++) begin : g_next
    assign enable[copy] = load || (step && (state[copy] != '1));
    assign next[copy]   = load ? data : state[copy] + WIDTH'(1);
  end

  pag_tmr_loop #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE),
      .RAD_HARD   (1'b1)
  ) u_reg (
      .clk    (clk),
      .rst_n_i(rst_n),
      .en_i   (enable),
      .d_i    (next),
      .state_o(state),
      .q_o    (loop_q),
      .err_o  (loop_err)
  );

  // ==========================================================================
  // Next state of the output
  // ==========================================================================
  // The output must take the next state computed from the output itself,
  // and copies 0 and 2 with it. In the task with the feedback voter of copy
  // 1 cut free, copy 1's next-state logic reads any value in every cycle,
  // as after a transient in that voter or in that copy's adder.
  /* verilator lint_off PROCASSINIT */
  logic             past_running_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [WIDTH-1:0] past_value_q;
  logic             running;
  logic             checked;

  assign running = &rst_n;
  assign checked = past_running_q && running;

  always_ff @(posedge clk) begin
    past_running_q <= running;
    if (load) begin
      past_value_q <= data;
    end else if (step && (loop_q != '1)) begin
      past_value_q <= loop_q + WIDTH'(1);
    end else begin
      past_value_q <= loop_q;
    end
  end

  a_loop_follow :
  assert property (@(posedge clk) !checked || (loop_q == past_value_q));

  a_loop_others :
  assert property (@(posedge clk)
    !checked || ((u_reg.g_tmr.copy0_q == past_value_q) && (u_reg.g_tmr.copy2_q == past_value_q)));

endmodule

`ifndef FREE_FEEDBACK1
bind pag_tmr_loop pag_tmr_loop_assert #(
    .WIDTH   (WIDTH),
    .RAD_HARD(RAD_HARD)
) u_assert (.*);
`endif
