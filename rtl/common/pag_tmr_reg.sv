// ============================================================================
// pag_tmr_reg.sv : Self-correcting triplicated register
// ============================================================================

module pag_tmr_reg #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit               RAD_HARD    = 1'b1
) (
    input  logic             clk,
    input  logic [      2:0] rst_n_i,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             err_o
);

  if (RAD_HARD) begin : g_tmr

    // The copies carry keep so that synthesis never merges them, and each
    // has its own reset so that one reset upset clears a single copy.
    (* keep = "true" *)logic [WIDTH-1:0] copy0_q;
    (* keep = "true" *)logic [WIDTH-1:0] copy1_q;
    (* keep = "true" *)logic [WIDTH-1:0] copy2_q;

    // Each copy is repaired by a voter of its own, so that a transient in one
    // voter reaches one copy only. The four voters stay separate modules,
    // since synthesis would otherwise share one majority gate among them.
    logic [WIDTH-1:0] feedback0;
    logic [WIDTH-1:0] feedback1;
    logic [WIDTH-1:0] feedback2;
    logic [      2:0] feedback_mismatch;
    logic             unused_feedback_mismatch;

    // Output voter
    (* keep_hierarchy = "true" *)
    pag_tmr_vote #(
        .WIDTH(WIDTH)
    ) u_vote (
        .a_i       (copy0_q),
        .b_i       (copy1_q),
        .c_i       (copy2_q),
        .y_o       (q_o),
        .mismatch_o(err_o)
    );

    // Feedback voters
    (* keep_hierarchy = "true" *)
    pag_tmr_vote #(
        .WIDTH(WIDTH)
    ) u_feedback0 (
        .a_i       (copy0_q),
        .b_i       (copy1_q),
        .c_i       (copy2_q),
        .y_o       (feedback0),
        .mismatch_o(feedback_mismatch[0])
    );

    (* keep_hierarchy = "true" *)
    pag_tmr_vote #(
        .WIDTH(WIDTH)
    ) u_feedback1 (
        .a_i       (copy0_q),
        .b_i       (copy1_q),
        .c_i       (copy2_q),
        .y_o       (feedback1),
        .mismatch_o(feedback_mismatch[1])
    );

    (* keep_hierarchy = "true" *)
    pag_tmr_vote #(
        .WIDTH(WIDTH)
    ) u_feedback2 (
        .a_i       (copy0_q),
        .b_i       (copy1_q),
        .c_i       (copy2_q),
        .y_o       (feedback2),
        .mismatch_o(feedback_mismatch[2])
    );

    assign unused_feedback_mismatch = ^feedback_mismatch;

    // Copies, rewritten every cycle
    always_ff @(posedge clk or negedge rst_n_i[0]) begin
      if (!rst_n_i[0]) begin
        copy0_q <= RESET_VALUE;
      end else begin
        copy0_q <= en_i ? d_i : feedback0;
      end
    end

    always_ff @(posedge clk or negedge rst_n_i[1]) begin
      if (!rst_n_i[1]) begin
        copy1_q <= RESET_VALUE;
      end else begin
        copy1_q <= en_i ? d_i : feedback1;
      end
    end

    always_ff @(posedge clk or negedge rst_n_i[2]) begin
      if (!rst_n_i[2]) begin
        copy2_q <= RESET_VALUE;
      end else begin
        copy2_q <= en_i ? d_i : feedback2;
      end
    end

  end else begin : g_parity

    logic [WIDTH-1:0] copy0_q;
    logic             parity_q;
    logic             parity_bad;
    logic             reported_q;

    // Single copy with even parity
    always_ff @(posedge clk or negedge rst_n_i[0]) begin
      if (!rst_n_i[0]) begin
        copy0_q  <= RESET_VALUE;
        parity_q <= ^RESET_VALUE;
      end else if (en_i) begin
        copy0_q  <= d_i;
        parity_q <= ^d_i;
      end
    end

    assign parity_bad = ^{copy0_q, parity_q};

    // Report a flip once. Nothing repairs the copy, and a register that only
    // software writes would otherwise flag the same error in every cycle.
    always_ff @(posedge clk or negedge rst_n_i[0]) begin
      if (!rst_n_i[0]) begin
        reported_q <= 1'b0;
      end else begin
        reported_q <= parity_bad && !en_i;
      end
    end

    assign q_o   = copy0_q;
    assign err_o = parity_bad && !reported_q;

    // Copy resets 1 and 2 have no flops to reach in this build
    logic unused_reset;
    assign unused_reset = ^rst_n_i[2:1];

  end

endmodule
