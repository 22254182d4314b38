// ============================================================================
// pag_ecc_dec.sv : SRAM word check, SECDED or parity
// ============================================================================

module pag_ecc_dec #(
    parameter  int DATA_W   = 80,
    parameter  bit RAD_HARD = 1'b1,
    localparam int CHECK_W  = pag_pkg::ecc_check_w(DATA_W, RAD_HARD)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               sec_o,
    output logic               ded_o
);

  if (RAD_HARD) begin : g_secded
    pag_secded_dec #(
        .DATA_W(DATA_W)
    ) u_secded_dec (
        .data_i (data_i),
        .check_i(check_i),
        .data_o (data_o),
        .sec_o  (sec_o),
        .ded_o  (ded_o)
    );
  end else begin : g_parity
    // a parity error is reported as uncorrectable
    assign data_o = data_i;
    assign sec_o  = 1'b0;
    assign ded_o  = (^data_i) ^ check_i;
  end

endmodule
