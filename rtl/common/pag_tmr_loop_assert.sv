// ============================================================================
// pag_tmr_loop_assert.sv : per-copy triplicated register checker
// ============================================================================

// The checker reads the copies by upward name, so it is bound with the
// register's own parameters.
/* verilator lint_off UNUSEDSIGNAL */
module pag_tmr_loop_assert #(
    parameter int WIDTH    = 1,
    parameter bit RAD_HARD = 1'b1
) (
    input logic                        clk,
    input logic [      2:0]            rst_n_i,
    input logic [      2:0]            en_i,
    input logic [      2:0][WIDTH-1:0] d_i,
    input logic [      2:0][WIDTH-1:0] state_o,
    input logic [WIDTH-1:0]            q_o,
    input logic                        err_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  if (RAD_HARD) begin : g_copies

    logic [2:0][WIDTH-1:0] copy;
    logic [2:0][WIDTH-1:0] expected;
    logic                  copies_equal;
    logic                  running;

    assign copy[0]      = g_tmr.copy0_q;
    assign copy[1]      = g_tmr.copy1_q;
    assign copy[2]      = g_tmr.copy2_q;
    assign copies_equal = (copy[0] == copy[1]) && (copy[1] == copy[2]);
    assign running      = &rst_n_i;

    // Copy c takes its own next state, or the vote when it holds
    for (genvar index = 0; index < 3; index++) begin : g_expected
      assign expected[index] = en_i[index] ? d_i[index] : q_o;
    end

    // ========================================================================
    // Vote
    // ========================================================================
    a_vote_two_agree :
    assert property (@(posedge clk)
      ((copy[0] != copy[1]) || (q_o == copy[0])) && ((copy[1] != copy[2]) || (q_o == copy[1]))
      && ((copy[0] != copy[2]) || (q_o == copy[0])))
    else $error("tmr loop: output differs from two agreeing copies");

    a_vote_mismatch :
    assert property (@(posedge clk) err_o == !copies_equal)
    else $error("tmr loop: mismatch flag differs from the copies");

    // Each copy's next state is computed from its own feedback voter, which
    // reads the same three copies as the output voter.
    a_state_voted :
    assert property (@(posedge clk)
      (state_o[0] == q_o) && (state_o[1] == q_o) && (state_o[2] == q_o))
    else $error("tmr loop: a feedback voter differs from the output voter");

`ifndef FORMAL

    // ========================================================================
    // Next state and repair
    // ========================================================================
    // Upsets are deposited between edges, so at the next edge one copy may
    // hold a fresh one. The other two must have taken their next state.
    // verilog_format: off  (keeps each $past term whole)
    a_others_follow :
    assert property (@(posedge clk) disable iff (!running) running |=> ($countones(
        {copy[0] == $past(expected[0]), copy[1] == $past(expected[1]),
         copy[2] == $past(expected[2])}
    ) >= 2))
    else $error("tmr loop: a wrong copy reached another copy");
    // verilog_format: on

    for (genvar index = 0; index < 3; index++) begin : g_copy
      a_repair :
      assert property (@(posedge clk) disable iff (!running)
        (running && !en_i[index] && (copy[index] != q_o)) |=> (copy[index] == $past(
          q_o
      )))
      else $error("tmr loop: copy %0d not repaired", index);
    end

`endif

    // ========================================================================
    // Formal forms
    // ========================================================================
    // The previous cycle is held in registers. The start value only keeps a
    // proof from checking its first step.
    /* verilator lint_off PROCASSINIT */
    logic                        past_running_q = 1'b0;
    /* verilator lint_on PROCASSINIT */
    logic [      2:0][WIDTH-1:0] past_expected_q;
    logic [WIDTH-1:0]            past_vote;
    logic                        checked;

    always_ff @(posedge clk) begin
      past_running_q  <= running;
      past_expected_q <= expected;
    end

    assign past_vote = (past_expected_q[0] & past_expected_q[1])
        | (past_expected_q[1] & past_expected_q[2]) | (past_expected_q[0] & past_expected_q[2]);
    assign checked = past_running_q && running;

    // With at most one copy struck, the output is the vote of the next
    // states, whichever copy was struck.
    a_output_formal :
    assert property (@(posedge clk) !checked || (q_o == past_vote));

`ifdef FORMAL
    // Every copy takes its own next state. Proof only, because a simulation
    // deposits upsets between edges.
    for (genvar index = 0; index < 3; index++) begin : g_copy_formal
      a_next_formal :
      assert property (@(posedge clk) !checked || (copy[index] == past_expected_q[index]));
    end
`endif

  end else begin : g_parity

`ifndef FORMAL
    // Disabled until the first edge after release, as in the unit checkers
    // set from time 0, since a bench may hold rst_n low with no edge
    /* verilator lint_off PROCASSINIT */
    logic in_reset = 1'b1;
    /* verilator lint_on PROCASSINIT */

    always_ff @(posedge clk or negedge rst_n_i[0]) begin
      if (!rst_n_i[0]) begin
        in_reset <= 1'b1;
      end else begin
        in_reset <= 1'b0;
      end
    end

    // A parity error is reported in one cycle, not in every cycle it stays
    a_report_once :
    assert property (@(posedge clk) disable iff (in_reset) (err_o && !en_i[0]) |=> !err_o)
    else $error("tmr loop: parity error reported twice");
`endif

  end

endmodule
