// ============================================================================
// tb_upset_tmr.sv : upset injector for one triplicated register
// ============================================================================

module tb_upset_tmr #(
    parameter int WIDTH    = 1,
    parameter bit RAD_HARD = 1'b1
) ();

  import tb_upset_pkg::*;

  int site = -1;

  // The parity build has a single copy and no upset campaign
  initial if (RAD_HARD) site = register_site($sformatf("%m"), SITE_TMR, WIDTH, 3, 1);

  if (RAD_HARD) begin : g_site
    always @(strike) begin
      if (strike_site == site) begin
        logic [WIDTH-1:0] mask;
        mask = WIDTH'(1) << strike_bit;
        case (strike_copy)
          0:       pag_tmr_reg.g_tmr.copy0_q ^= mask;
          1:       pag_tmr_reg.g_tmr.copy1_q ^= mask;
          default: pag_tmr_reg.g_tmr.copy2_q ^= mask;
        endcase
        strikes++;
      end
    end
  end

endmodule
