// ============================================================================
// pag_dec_assert.sv : line, result and reconstruction timing checks
// ============================================================================

module pag_dec_assert
  import pag_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input latent_line_t   mode_dec_line,
    input latent_set_t    enc_dec_set,
    input latent_result_t dec_mode_result,
    input latent_rec_t    dec_mode_rec,
    input logic           held_valid,
    input logic           valid_s3
);

  localparam int SetDelay = LAT_LATENTS - LAT_ENC_IN;
  localparam int ResultDelay = LAT_LATENT_OK - LAT_ENC_IN;
  localparam int RecDelay = LAT_LATENT_REC - LAT_ENC_IN;
  localparam int LatentDelay = LAT_LATENT_OK - LAT_LATENTS;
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
  logic                                          line_first;
  logic                                          more_q;
  logic        [ LINE_IDX_W-1:0]                 next_line_q;
  logic        [ResultDelay-1:0]                 first_hist_q;
  logic        [   RecDelay-1:0]                 valid_hist_q;
  logic        [   RecDelay-1:0][LINE_IDX_W-1:0] line_hist_q;
  latent_vec_t [LatentDelay-1:0]                 latent_hist_q;

  assign line_first = mode_dec_line.valid && (mode_dec_line.line == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q        <= 1'b0;
      next_line_q   <= '0;
      first_hist_q  <= '0;
      valid_hist_q  <= '0;
      line_hist_q   <= '0;
      latent_hist_q <= '0;
    end else begin
      more_q        <= mode_dec_line.valid && (mode_dec_line.line != LastLine);
      next_line_q   <= mode_dec_line.line + LINE_IDX_W'(1);
      first_hist_q  <= {first_hist_q[ResultDelay-2:0], line_first};
      valid_hist_q  <= {valid_hist_q[RecDelay-2:0], mode_dec_line.valid};
      line_hist_q   <= {line_hist_q[RecDelay-2:0], mode_dec_line.line};
      latent_hist_q <= {latent_hist_q[LatentDelay-2:0], enc_dec_set.latent};
    end
  end

  logic unused_data;
  assign unused_data = ^{
    mode_dec_line.bank,
    mode_dec_line.bound,
    mode_dec_line.diff,
    mode_dec_line.cur,
    mode_dec_line.ref_pix,
    enc_dec_set.bank,
    dec_mode_result.ok,
    dec_mode_rec.pix
  };

  // ==========================================================================
  // Inputs
  // ==========================================================================
  a_line_follows :
  assert property (mode_dec_line.valid && (mode_dec_line.line != '0)
                   |-> more_q && (mode_dec_line.line == next_line_q));

  a_block_spacing :
  assert property (line_first |=> !line_first [* SLOT_CYCLES - 1]);

  a_set_time :
  assert property (line_first |-> ##SetDelay enc_dec_set.valid);

  a_set_source :
  assert property (enc_dec_set.valid |-> first_hist_q[SetDelay-1]);

  // Each held line meets its own sums in the reconstruction stage
  a_held_aligned :
  assert property (held_valid == valid_s3);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  a_result_time :
  assert property (line_first |-> ##ResultDelay dec_mode_result.valid);

  a_result_source :
  assert property (dec_mode_result.valid |-> first_hist_q[ResultDelay-1]);

  // Compared with === because a fresh row's latents come from reference
  // words that may never have been written, and they must still pass
  // through unchanged, unknown bits included.
  a_result_latents :
  assert property (dec_mode_result.valid
                   |-> (dec_mode_result.latent === latent_hist_q[LatentDelay-1]));

  a_rec_time :
  assert property (mode_dec_line.valid |-> ##RecDelay dec_mode_rec.valid);

  a_rec_source :
  assert property (dec_mode_rec.valid
                   |-> valid_hist_q[RecDelay-1] && (dec_mode_rec.line == line_hist_q[RecDelay-1]));

  c_result_ok :
  cover property (dec_mode_result.valid && dec_mode_result.ok);

  c_result_not_ok :
  cover property (dec_mode_result.valid && !dec_mode_result.ok);

endmodule
