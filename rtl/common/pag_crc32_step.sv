// ============================================================================
// pag_crc32_step.sv : Parallel reflected CRC-32 update
// ============================================================================

module pag_crc32_step #(
    parameter int BYTES = 4
) (
    input  logic [       31:0] crc_i,
    input  logic [8*BYTES-1:0] data_i,
    output logic [       31:0] crc_o
);

  localparam int DataWidth = 8 * BYTES;
  localparam logic [31:0] PolyReflected = 32'hEDB8_8320;

  // Bit-serial recurrence, data bit 0 first
  always_comb begin
    crc_o = crc_i;
    for (int bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (crc_o[0] ^ data_i[bit_index]) begin
        crc_o = (crc_o >> 1) ^ PolyReflected;
      end else begin
        crc_o = crc_o >> 1;
      end
    end
  end

endmodule
