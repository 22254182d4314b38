// ============================================================================
// tb_upset_tmr.sv : upset injector for one triplicated register
// ============================================================================

module tb_upset_tmr #(
    parameter int WIDTH    = 1,
    parameter bit RAD_HARD = 1'b1
) ();

  import tb_upset_pkg::*;

  // The parity build has a single copy and no upset campaign
  if (RAD_HARD) begin : g_site
    int site;

    initial site = register_site($sformatf("%m"), SITE_TMR, WIDTH, 3, 1);

    always @(strike) begin
      if (strike_site == site) begin
        case (strike_copy)
          0: pag_tmr_reg.g_tmr.copy0_q[strike_bit] = ~pag_tmr_reg.g_tmr.copy0_q[strike_bit];
          1: pag_tmr_reg.g_tmr.copy1_q[strike_bit] = ~pag_tmr_reg.g_tmr.copy1_q[strike_bit];
          default: pag_tmr_reg.g_tmr.copy2_q[strike_bit] = ~pag_tmr_reg.g_tmr.copy2_q[strike_bit];
        endcase
        strikes++;
      end
    end
  end

endmodule
