// ============================================================================
// pag_secded_enc.sv : Hsiao SECDED check-bit generator
// ============================================================================

module pag_secded_enc #(
    parameter  int DATA_W  = 80,
    localparam int CHECK_W = pag_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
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

  always_comb begin
    check_o = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (data_i[bit_index]) begin
        check_o ^= Columns[bit_index];
      end
    end
  end

endmodule
