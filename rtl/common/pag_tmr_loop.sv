// ============================================================================
// pag_tmr_loop.sv : Triplicated register with per-copy next state
// ============================================================================

module pag_tmr_loop #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit               RAD_HARD    = 1'b1
) (
    input  logic                        clk,
    input  logic [      2:0]            rst_n_i,
    input  logic [      2:0]            en_i,
    input  logic [      2:0][WIDTH-1:0] d_i,
    output logic [      2:0][WIDTH-1:0] state_o,
    output logic [WIDTH-1:0]            q_o,
    output logic                        err_o
);

  // Copy c loads d_i[c] under en_i[c], and the caller computes both from
  // state_o[c] alone. A transient in one copy's voter or next-state logic
  // then reaches that copy only, which the next vote repairs.

  if (RAD_HARD) begin : g_tmr

    (* keep = "true" *)logic [WIDTH-1:0] copy0_q;
    (* keep = "true" *)logic [WIDTH-1:0] copy1_q;
    (* keep = "true" *)logic [WIDTH-1:0] copy2_q;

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
    assign state_o = {feedback2, feedback1, feedback0};

    // Copies
    always_ff @(posedge clk or negedge rst_n_i[0]) begin
      if (!rst_n_i[0]) begin
        copy0_q <= RESET_VALUE;
      end else begin
        copy0_q <= en_i[0] ? d_i[0] : feedback0;
      end
    end

    always_ff @(posedge clk or negedge rst_n_i[1]) begin
      if (!rst_n_i[1]) begin
        copy1_q <= RESET_VALUE;
      end else begin
        copy1_q <= en_i[1] ? d_i[1] : feedback1;
      end
    end

    always_ff @(posedge clk or negedge rst_n_i[2]) begin
      if (!rst_n_i[2]) begin
        copy2_q <= RESET_VALUE;
      end else begin
        copy2_q <= en_i[2] ? d_i[2] : feedback2;
      end
    end

  end else begin : g_parity

    logic [WIDTH-1:0] copy0_q;
    logic             parity_q;
    logic             parity_bad;
    logic             reported_q;

    // Single copy with even parity, loaded from copy 0's next state
    always_ff @(posedge clk or negedge rst_n_i[0]) begin
      if (!rst_n_i[0]) begin
        copy0_q  <= RESET_VALUE;
        parity_q <= ^RESET_VALUE;
      end else if (en_i[0]) begin
        copy0_q  <= d_i[0];
        parity_q <= ^d_i[0];
      end
    end

    assign parity_bad = ^{copy0_q, parity_q};

    // Report a flip once, as pag_tmr_reg does
    always_ff @(posedge clk or negedge rst_n_i[0]) begin
      if (!rst_n_i[0]) begin
        reported_q <= 1'b0;
      end else begin
        reported_q <= parity_bad && !en_i[0];
      end
    end

    assign state_o = {3{copy0_q}};
    assign q_o     = copy0_q;
    assign err_o   = parity_bad && !reported_q;

    // Copies 1 and 2 have no flops in this build
    logic unused_copies;
    assign unused_copies = ^{rst_n_i[2:1], en_i[2:1], d_i[2:1]};

  end

endmodule
