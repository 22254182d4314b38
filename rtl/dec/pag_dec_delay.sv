// ============================================================================
// pag_dec_delay.sv : fixed delay of a valid-qualified word
// ============================================================================

module pag_dec_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             valid_i,
    input  logic [WIDTH-1:0] data_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o
);

  logic [DEPTH-1:0]            valid_q;
  logic [DEPTH-1:0][WIDTH-1:0] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= DEPTH'({valid_q, valid_i});
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      data_q[0] <= data_i;
    end
    for (int s = 1; s < DEPTH; s++) begin
      if (valid_q[s-1]) begin
        data_q[s] <= data_q[s-1];
      end
    end
  end

  assign valid_o = valid_q[DEPTH-1];
  assign data_o  = data_q[DEPTH-1];

endmodule
