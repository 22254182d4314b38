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

    // Synchronizer chains
    always_ff @(posedge clk or negedge rst_n_i) begin
      if (!rst_n_i) begin
        chain0_q <= '0;
      end else begin
        chain0_q <= {chain0_q[STAGES-2:0], 1'b1};
      end
    end

    always_ff @(posedge clk or negedge rst_n_i) begin
      if (!rst_n_i) begin
        chain1_q <= '0;
      end else begin
        chain1_q <= {chain1_q[STAGES-2:0], 1'b1};
      end
    end

    always_ff @(posedge clk or negedge rst_n_i) begin
      if (!rst_n_i) begin
        chain2_q <= '0;
      end else begin
        chain2_q <= {chain2_q[STAGES-2:0], 1'b1};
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
