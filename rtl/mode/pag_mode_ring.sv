// ============================================================================
// pag_mode_ring.sv : fixed-delay line store between count and write-back
// ============================================================================

module pag_mode_ring
  import pag_pkg::*;
  import pag_mode_pkg::*;
#(
    parameter int WIDTH    = 1,
    parameter bit RAD_HARD = 1'b1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [      2:0] rst_tmr_n,
    input  logic             valid_i,
    input  logic [WIDTH-1:0] data_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o,
    output logic             err_o
);

  // An entry is read and rewritten at the same pointer, so a word leaves
  // exactly RING_DEPTH cycles after it was written.
  logic [RING_DEPTH-1:0]                 valid_q;
  logic [RING_DEPTH-1:0][     WIDTH-1:0] data_q;
  logic [RING_PTR_W-1:0]                 ptr_q;
  logic [           2:0][RING_PTR_W-1:0] ptr_copy;
  logic [           2:0][RING_PTR_W-1:0] ptr_next;

  // ==========================================================================
  // Pointer
  // ==========================================================================
  // The pointer moves in every cycle. Each copy steps from its own feedback
  // voter, so that a transient in one step reaches one copy only.
  for (genvar copy = 0; copy < 3; copy++) begin : g_step
    assign ptr_next[copy] = (ptr_copy[copy] >= RING_PTR_W'(RING_DEPTH - 1)) ? '0
        : ptr_copy[copy] + RING_PTR_W'(1);
  end

  pag_tmr_loop #(
      .WIDTH      (RING_PTR_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (3'b111),
      .d_i    (ptr_next),
      .state_o(ptr_copy),
      .q_o    (ptr_q),
      .err_o  (err_o)
  );

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Selects compare the pointer with every index, so a pointer upset past
  // the last entry reads nothing and writes nothing.
  logic [RING_DEPTH-1:0] select;

  always_comb begin
    for (int i = 0; i < RING_DEPTH; i++) begin
      select[i] = (ptr_q == RING_PTR_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < RING_DEPTH; i++) begin
        if (select[i]) valid_q[i] <= valid_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (select[i] && valid_i) data_q[i] <= data_i;
    end
  end

  always_comb begin
    valid_o = 1'b0;
    data_o  = '0;
    for (int i = 0; i < RING_DEPTH; i++) begin
      valid_o = valid_o | (select[i] & valid_q[i]);
      data_o  = data_o | ({WIDTH{select[i]}} & data_q[i]);
    end
  end

endmodule
