// ============================================================================
// tb_upset_tmr_loop.sv : upset injector for one per-copy register
// ============================================================================

module tb_upset_tmr_loop #(
    parameter int WIDTH    = 1,
    parameter bit RAD_HARD = 1'b1
) ();

  import tb_upset_pkg::*;

  int site = -1;

  initial if (RAD_HARD) site = register_site($sformatf("%m"), SITE_TMR, WIDTH, 3, 1);

  if (RAD_HARD) begin : g_site
    always @(strike) begin
      if (strike_site == site) begin
        logic [WIDTH-1:0] mask;
        mask = WIDTH'(1) << strike_bit;
        case (strike_copy)
          0:       pag_tmr_loop.g_tmr.copy0_q ^= mask;
          1:       pag_tmr_loop.g_tmr.copy1_q ^= mask;
          default: pag_tmr_loop.g_tmr.copy2_q ^= mask;
        endcase
        strikes++;
      end
    end
  end

endmodule
