// ============================================================================
// pag_enc_assert.sv : line and latent timing checks
// ============================================================================

module pag_enc_assert
  import pag_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input latent_line_t mode_enc_line,
    input latent_set_t  enc_dec_set
);

  localparam int SetDelay = LAT_LATENTS - LAT_ENC_IN;
  localparam logic [LINE_IDX_W-1:0] LastLine = LINE_IDX_W'(BLK_DIM - 1);

  // Disable from a flop that reset sets and the first edge after release
  // clears. Read straight from rst_n, the condition is already off at the
  // release edge, where the properties still sample the last cycle of reset.
  // set from time 0, since a bench may hold rst_n low with no edge
  /* verilator lint_off PROCASSINIT */
  logic in_reset = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // ==========================================================================
  // Helpers
  // ==========================================================================
  logic                  line_first;
  logic                  line_more;
  logic                  more_q;
  logic [LINE_IDX_W-1:0] next_line_q;
  logic                  bank_q;
  logic [   BOUND_W-1:0] bound_q;
  logic [  SetDelay-1:0] first_hist_q;
  logic [  SetDelay-1:0] bank_hist_q;

  assign line_first = mode_enc_line.valid && (mode_enc_line.line == '0);
  assign line_more  = mode_enc_line.valid && (mode_enc_line.line != LastLine);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q       <= 1'b0;
      next_line_q  <= '0;
      bank_q       <= 1'b0;
      bound_q      <= '0;
      first_hist_q <= '0;
      bank_hist_q  <= '0;
    end else begin
      more_q       <= line_more;
      next_line_q  <= mode_enc_line.line + LINE_IDX_W'(1);
      bank_q       <= mode_enc_line.bank;
      bound_q      <= mode_enc_line.bound;
      first_hist_q <= {first_hist_q[SetDelay-2:0], line_first};
      bank_hist_q  <= {bank_hist_q[SetDelay-2:0], mode_enc_line.bank};
    end
  end

  logic unused_data;
  assign unused_data = ^{
    mode_enc_line.diff,
    mode_enc_line.cur,
    mode_enc_line.ref_pix,
    enc_dec_set.latent
  };

  // ==========================================================================
  // Lines
  // ==========================================================================
  a_lines_consecutive :
  assert property (more_q |-> mode_enc_line.valid && (mode_enc_line.line == next_line_q));

  a_line_follows :
  assert property (mode_enc_line.valid && (mode_enc_line.line != '0)
                   |-> more_q && (mode_enc_line.line == next_line_q));

  a_block_spacing :
  assert property (line_first |=> !line_first [* SLOT_CYCLES - 1]);

  a_block_constant :
  assert property (mode_enc_line.valid && (mode_enc_line.line != '0)
                   |-> (mode_enc_line.bank == bank_q) && (mode_enc_line.bound == bound_q));

  // ==========================================================================
  // Latents
  // ==========================================================================
  a_set_time :
  assert property (line_first |-> ##SetDelay enc_dec_set.valid);

  a_set_source :
  assert property (enc_dec_set.valid |-> first_hist_q[SetDelay-1]);

  a_set_bank :
  assert property (enc_dec_set.valid |-> (enc_dec_set.bank == bank_hist_q[SetDelay-1]));

  c_back_to_back :
  cover property (line_first ##SLOT_CYCLES line_first);

endmodule
