// ============================================================================
// tmr_env.sv : voter and triplicated register environment
// ============================================================================

module tmr_env #(
    parameter int               WIDTH       = 4,
    parameter logic [WIDTH-1:0] RESET_VALUE = 4'b0110
) (
    input logic             clk,
    input logic [WIDTH-1:0] vote_a,
    input logic [WIDTH-1:0] vote_b,
    input logic [WIDTH-1:0] vote_c,
    input logic [      2:0] rst_n,
    input logic             enable,
    input logic [WIDTH-1:0] data
);

  // ==========================================================================
  // Voter
  // ==========================================================================
  // All three inputs are free, so every case of one copy differing from the
  // two others is covered.
  logic [WIDTH-1:0] vote_y;
  logic             vote_mismatch;

  pag_tmr_vote #(
      .WIDTH(WIDTH)
  ) u_vote (
      .a_i       (vote_a),
      .b_i       (vote_b),
      .c_i       (vote_c),
      .y_o       (vote_y),
      .mismatch_o(vote_mismatch)
  );

  always_comb begin
    a_vote_two_agree :
    assert (((vote_a != vote_b) || (vote_y == vote_a))
        && ((vote_b != vote_c) || (vote_y == vote_b)) && ((vote_a != vote_c) || (vote_y == vote_a)));
    a_vote_mismatch : assert (vote_mismatch == !((vote_a == vote_b) && (vote_b == vote_c)));
  end

  // ==========================================================================
  // Register
  // ==========================================================================
  // The copies start from any value and each reset line is free, so a wrong
  // copy left by an upset or by a reset of one copy is covered at any time.
  logic [WIDTH-1:0] tmr_q;
  logic             tmr_err;

  pag_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE),
      .RAD_HARD   (1'b1)
  ) u_reg (
      .clk    (clk),
      .rst_n_i(rst_n),
      .en_i   (enable),
      .d_i    (data),
      .q_o    (tmr_q),
      .err_o  (tmr_err)
  );

`ifdef FREE_FEEDBACK1

  // ==========================================================================
  // Feedback voter of copy 1 free
  // ==========================================================================
  // The script cuts the output of this voter, so copy 1 takes any value in
  // every cycle. The output and the two other copies must not follow it.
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
    past_value_q   <= enable ? data : tmr_q;
  end

  a_free_hold_write :
  assert property (@(posedge clk) !checked || (tmr_q == past_value_q));

  a_free_others :
  assert property (@(posedge clk)
    !checked || ((u_reg.g_tmr.copy0_q == past_value_q) && (u_reg.g_tmr.copy2_q == past_value_q)));

`endif

endmodule

`ifndef FREE_FEEDBACK1
bind pag_tmr_reg pag_tmr_assert #(
    .WIDTH   (WIDTH),
    .RAD_HARD(RAD_HARD)
) u_assert (.*);
`endif
