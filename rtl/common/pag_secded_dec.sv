// ============================================================================
// pag_secded_dec.sv : Hsiao SECDED checker and corrector
// ============================================================================

module pag_secded_dec #(
    parameter  int DATA_W  = 80,
    localparam int CHECK_W = pag_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               sec_o,
    output logic               ded_o
);

  typedef logic [DATA_W-1:0][CHECK_W-1:0] matrix_t;

  function automatic matrix_t build_matrix();
    matrix_t matrix;
    int      column;
    column = 0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      column = pag_secded_pkg::next_column(CHECK_W, column);
      matrix[bit_index] = CHECK_W'(unsigned'(column));
    end
    return matrix;
  endfunction

  localparam matrix_t Columns = build_matrix();

  logic [CHECK_W-1:0] check_calc;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;

  // Syndrome
  pag_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(check_calc)
  );

  assign syndrome = check_calc ^ check_i;

  // Data correction
  always_comb begin
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome == Columns[bit_index]);
    end
  end

  assign data_o = data_i ^ flip;

  // Odd syndromes that match no column come from three or more errors, so
  // they are reported as uncorrectable and the data is passed unchanged.
  // a one-hot syndrome is a flipped check bit
  assign sec_o  = (|flip) || ((syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0));
  assign ded_o  = (|syndrome) && !sec_o;

endmodule
