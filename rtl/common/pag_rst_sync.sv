// ============================================================================
// pag_rst_sync.sv : Reset synchronizer, optionally triplicated
// ============================================================================

module pag_rst_sync #(
    parameter bit RAD_HARD = 1'b1,
    parameter int STAGES   = 2
) (
    input  logic       clk,
    input  logic       rst_n_i,
    output logic [2:0] rst_copy_n_o,
    output logic       rst_n_o
);

  if (STAGES < 2) begin : g_stages_check
    $fatal(1, "pag_rst_sync needs STAGES of 2 or more");
  end

  if (RAD_HARD) begin : g_tmr

    // The three chains see the same inputs, so keep stops synthesis from
    // merging them into one.
    (* keep = "true" *)logic [STAGES-1:0] chain0_q;
    (* keep = "true" *)logic [STAGES-1:0] chain1_q;
    (* keep = "true" *)logic [STAGES-1:0] chain2_q;

    // The last stage of each chain loads the majority of the three stages
    // before it, so the copies release at the same edge even when the first
    // stages resolve a rising rst_n_i differently. Each chain has a voter of
    // its own, kept as a module, so that a transient in one voter reaches one
    // copy only. The vote stands in front of the last stage and takes one
    // majority gate from the settling time of the stage before it.
    logic [       2:0] release_vote;
    logic [       2:0] release_mismatch;
    logic              unused_release_mismatch;

    (* keep_hierarchy = "true" *)
    pag_tmr_vote #(
        .WIDTH(1)
    ) u_release0 (
        .a_i       (chain0_q[STAGES-2]),
        .b_i       (chain1_q[STAGES-2]),
        .c_i       (chain2_q[STAGES-2]),
        .y_o       (release_vote[0]),
        .mismatch_o(release_mismatch[0])
    );

    (* keep_hierarchy = "true" *)
    pag_tmr_vote #(
        .WIDTH(1)
    ) u_release1 (
        .a_i       (chain0_q[STAGES-2]),
        .b_i       (chain1_q[STAGES-2]),
        .c_i       (chain2_q[STAGES-2]),
        .y_o       (release_vote[1]),
        .mismatch_o(release_mismatch[1])
    );

    (* keep_hierarchy = "true" *)
    pag_tmr_vote #(
        .WIDTH(1)
    ) u_release2 (
        .a_i       (chain0_q[STAGES-2]),
        .b_i       (chain1_q[STAGES-2]),
        .c_i       (chain2_q[STAGES-2]),
        .y_o       (release_vote[2]),
        .mismatch_o(release_mismatch[2])
    );

    assign unused_release_mismatch = ^release_mismatch;

    // Synchronizer chains, the earlier stages shifting and the last loading
    // its vote
    always_ff @(posedge clk or negedge rst_n_i) begin
      if (!rst_n_i) begin
        chain0_q <= '0;
      end else begin
        chain0_q <= {release_vote[0], (STAGES - 1)'({chain0_q[STAGES-2:0], 1'b1})};
      end
    end

    always_ff @(posedge clk or negedge rst_n_i) begin
      if (!rst_n_i) begin
        chain1_q <= '0;
      end else begin
        chain1_q <= {release_vote[1], (STAGES - 1)'({chain1_q[STAGES-2:0], 1'b1})};
      end
    end

    always_ff @(posedge clk or negedge rst_n_i) begin
      if (!rst_n_i) begin
        chain2_q <= '0;
      end else begin
        chain2_q <= {release_vote[2], (STAGES - 1)'({chain2_q[STAGES-2:0], 1'b1})};
      end
    end

    assign rst_copy_n_o = {chain2_q[STAGES-1], chain1_q[STAGES-1], chain0_q[STAGES-1]};

    // Majority is monotone, so the voted reset cannot glitch when the three
    // chains release together or when one chain alone drops.
    assign rst_n_o = (rst_copy_n_o[0] & rst_copy_n_o[1])
                   | (rst_copy_n_o[1] & rst_copy_n_o[2])
                   | (rst_copy_n_o[0] & rst_copy_n_o[2]);

  end else begin : g_single

    logic [STAGES-1:0] chain0_q;

    // Synchronizer chain
    always_ff @(posedge clk or negedge rst_n_i) begin
      if (!rst_n_i) begin
        chain0_q <= '0;
      end else begin
        chain0_q <= {chain0_q[STAGES-2:0], 1'b1};
      end
    end

    assign rst_copy_n_o = {3{chain0_q[STAGES-1]}};
    assign rst_n_o      = chain0_q[STAGES-1];

  end

endmodule
