// ============================================================================
// pag_tmr_assert.sv : triplicated register checker
// ============================================================================

// The checker reads the copies by upward name, so it is bound with the
// register's own parameters.
/* verilator lint_off UNUSEDSIGNAL */
module pag_tmr_assert #(
    parameter int WIDTH    = 1,
    parameter bit RAD_HARD = 1'b1
) (
    input logic             clk,
    input logic [      2:0] rst_n_i,
    input logic             en_i,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_o,
    input logic             err_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  if (RAD_HARD) begin : g_copies

    logic [2:0][WIDTH-1:0] copy;
    logic                  copies_equal;
    logic                  running;

    assign copy[0]      = g_tmr.copy0_q;
    assign copy[1]      = g_tmr.copy1_q;
    assign copy[2]      = g_tmr.copy2_q;
    assign copies_equal = (copy[0] == copy[1]) && (copy[1] == copy[2]);
    assign running      = &rst_n_i;

    // ========================================================================
    // Vote
    // ========================================================================
    a_vote_two_agree :
    assert property (@(posedge clk)
      ((copy[0] != copy[1]) || (q_o == copy[0])) && ((copy[1] != copy[2]) || (q_o == copy[1]))
      && ((copy[0] != copy[2]) || (q_o == copy[0])))
    else $error("tmr: output differs from two agreeing copies");

    a_vote_mismatch :
    assert property (@(posedge clk) err_o == !copies_equal)
    else $error("tmr: mismatch flag differs from the copies");

    // The formal flow reads no implication, only the forms further down
`ifndef FORMAL

    // ========================================================================
    // Hold, write and repair
    // ========================================================================
    // Upsets are deposited between edges, so the copies sampled at the next
    // edge may hold a fresh one. These properties stay true under one new
    // upset per cycle. The antecedent samples the resets as well, because
    // disable iff sees a reset released at the starting edge as already off.
    a_hold :
    assert property (@(posedge clk) disable iff (!running) (running && !en_i) |=> (q_o == $past(
        q_o
    )))
    else $error("tmr: held value lost");

    a_write :
    assert property (@(posedge clk) disable iff (!running) (running && en_i) |=> (q_o == $past(
        d_i
    )))
    else $error("tmr: written value lost");

    // Each copy has its own feedback voter, so one wrong copy leaves the two
    // others untouched and is itself rewritten at the next edge.
    a_converge :
    assert property (@(posedge clk) disable iff (!running) (running && !en_i && ($countones(
        {copy[0] != q_o, copy[1] != q_o, copy[2] != q_o}
    ) == 1)) |=> copies_equal)
    else $error("tmr: copies differ one edge after a single wrong copy");

    // Twin of the feedback proof, which cuts one copy's feedback voter free.
    // A wrong copy, whether left by an upset or by its own voter, must not
    // reach the two others, so at least two copies take the held or written
    // value at every edge.
    // verilog_format: off  (keeps each $past term whole)
    a_others_follow :
    assert property (@(posedge clk) disable iff (!running) running |=> ($countones(
        {copy[0] == $past(en_i ? d_i : q_o), copy[1] == $past(en_i ? d_i : q_o),
         copy[2] == $past(en_i ? d_i : q_o)}
    ) >= 2))
    else $error("tmr: a wrong copy reached another copy");
    // verilog_format: on

    for (genvar index = 0; index < 3; index++) begin : g_copy
      a_repair :
      assert property (@(posedge clk) disable iff (!running)
        (running && !en_i && (copy[index] != q_o)) |=> (copy[index] == $past(
          q_o
      )))
      else $error("tmr: copy %0d not repaired", index);
    end

`endif

    // ========================================================================
    // Formal forms
    // ========================================================================
    // The properties above as single clocked expressions, with the previous
    // cycle held in registers. The start value only keeps a proof from
    // checking its first step. In simulation the register follows reset.
    /* verilator lint_off PROCASSINIT */
    logic             past_running_q = 1'b0;
    /* verilator lint_on PROCASSINIT */
    logic             past_en_q;
    logic [      2:0] past_wrong_q;
    logic [WIDTH-1:0] past_value_q;
    logic             checked;

    always_ff @(posedge clk) begin
      past_running_q <= running;
      past_en_q      <= en_i;
      past_value_q   <= en_i ? d_i : q_o;
      for (int index = 0; index < 3; index++) begin
        past_wrong_q[index] <= (copy[index] != q_o);
      end
    end

    assign checked = past_running_q && running;

    a_hold_write_formal :
    assert property (@(posedge clk) !checked || (q_o == past_value_q));

    for (genvar index = 0; index < 3; index++) begin : g_copy_formal
      a_repair_formal :
      assert property (@(posedge clk)
        !(checked && !past_en_q && past_wrong_q[index]) || (copy[index] == past_value_q));
    end

`ifdef FORMAL
    // Every copy equal one edge later. Proof only, because a simulation
    // deposits upsets between edges.
    a_converge_formal :
    assert property (@(posedge clk) !checked || (copies_equal && (copy[0] == past_value_q)));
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
    assert property (@(posedge clk) disable iff (in_reset) (err_o && !en_i) |=> !err_o)
    else $error("tmr: parity error reported twice");
`endif

  end

endmodule
