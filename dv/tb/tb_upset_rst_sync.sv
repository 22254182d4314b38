// ============================================================================
// tb_upset_rst_sync.sv : upset injector for the reset synchronizer chains
// ============================================================================

module tb_upset_rst_sync #(
    parameter int STAGES   = 2,
    parameter bit RAD_HARD = 1'b1
) ();

  import tb_upset_pkg::*;

  if (RAD_HARD) begin : g_site
    int site;

    initial site = register_site($sformatf("%m"), SITE_CHAIN, STAGES, 3, 1);

    always @(strike) begin
      if (strike_site == site) begin
        case (strike_copy)
          0: pag_rst_sync.g_tmr.chain0_q[strike_bit] = ~pag_rst_sync.g_tmr.chain0_q[strike_bit];
          1: pag_rst_sync.g_tmr.chain1_q[strike_bit] = ~pag_rst_sync.g_tmr.chain1_q[strike_bit];
          default: pag_rst_sync.g_tmr.chain2_q[strike_bit] = ~pag_rst_sync.g_tmr.chain2_q[strike_bit];
        endcase
        strikes++;
      end
    end
  end

endmodule
