// ============================================================================
// pag_ecc_enc.sv : SRAM word protection, SECDED or parity
// ============================================================================

module pag_ecc_enc #(
    parameter  int DATA_W   = 80,
    parameter  bit RAD_HARD = 1'b1,
    localparam int CHECK_W  = pag_pkg::ecc_check_w(DATA_W, RAD_HARD)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);

  if (RAD_HARD) begin : g_secded
    pag_secded_enc #(
        .DATA_W(DATA_W)
    ) u_secded_enc (
        .data_i (data_i),
        .check_o(check_o)
    );
  end else begin : g_parity
    assign check_o = ^data_i;
  end

endmodule
