// ============================================================================
// pag_mode_latent.sv : LATENT lines, bit count and candidates
// ============================================================================

module pag_mode_latent
  import pag_pkg::*;
  import pag_mode_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // record and slot strobes
    input  logic                              record_valid_i,
    input  logic                              record_bank_i,
    input  logic                              level_cycle_i,
    input  logic                              hand_cycle1_i,
    input  logic                              hand_cycle2_i,
    input  logic                              decision_cycle_i,
    input  logic                              hand_cycle3_i,
    input  logic                              final_cycle_i,
    // lines to the MAC arrays
    input  logic                              line_valid_i,
    input  line_t                             cur_i,
    input  line_t                             ref_i,
    input  logic                              tag_valid_i,
    input  logic           [  LINE_IDX_W-1:0] tag_line_i,
    input  logic           [     BOUND_W-1:0] bound_i,
    input  value_line_t                       diff_i,
    output latent_line_t                      mac_line_o,
    // step 5 of the decision
    input  logic           [BLOCK_BITS_W-1:0] winner_bits_i,
    input  rec_kind_e                         ctx_kind_i,
    input  mode_e                             ctx_mode_i,
    input  logic                              ctx_forced_i,
    input  latent_result_t                    dec_result_i,
    input  logic           [             1:0] bank_error_i,
    output logic                              wins_o,
    output logic           [             1:0] slice_error_o,     // [0] encoder, [1] decoder
    // coder values and reconstruction
    input  logic           [  LINE_IDX_W-1:0] out_line_i,
    input  latent_rec_t                       dec_line_i,
    output value_line_t                       values_o,
    output line_t                             pix_o
);

  // pag_enc and pag_dec take every line of every block record in cycle
  // A+4+r. pag_dec returns the block result in cycle A+39 and reconstructed
  // line r in cycle A+41+r, and step 5 of the decision is taken in A+39 and
  // A+40 so that it enters the context in the hand-on of A+41.
  localparam int Quads = NUM_LATENTS / 4;
  localparam int QuadBitsW = 7;  // four latent words, at most 64 bits

  typedef logic [BLOCK_BITS_W-1:0] block_bits_t;
  typedef logic [QuadBitsW-1:0] quad_bits_t;

  // ==========================================================================
  // Lines to the MAC arrays (cycle A+4)
  // ==========================================================================
  // weight bank of the block's frame
  logic bank_s1;
  logic bank_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s1 <= 1'b0;
      bank_s3 <= 1'b0;
    end else begin
      if (record_valid_i) begin
        bank_s1 <= record_bank_i;
      end
      if (level_cycle_i) begin
        bank_s3 <= bank_s1;
      end
    end
  end

  // lines beside the SKIP bound stage
  line_t cur_s4;
  line_t ref_s4;

  always_ff @(posedge clk) begin
    if (line_valid_i) begin
      cur_s4 <= cur_i;
      ref_s4 <= ref_i;
    end
  end

  logic bank_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s4 <= 1'b0;
    end else if (line_valid_i) begin
      bank_s4 <= bank_s3;
    end
  end

  // The W1 slice is requested a cycle ahead of its line, because the store
  // registers the decoded select before the slice. The index wraps from 7 to
  // 0, so a block right behind another starts at line 0.
  wslice_req_t next_req_s3;

  always_comb begin
    next_req_s3.valid = line_valid_i;
    next_req_s3.bank  = bank_s3;
    next_req_s3.index = tag_valid_i ? tag_line_i + LINE_IDX_W'(1) : '0;
  end

  always_comb begin
    mac_line_o.next    = next_req_s3;
    mac_line_o.valid   = tag_valid_i;
    mac_line_o.line    = tag_line_i;
    mac_line_o.bank    = bank_s4;
    mac_line_o.bound   = bound_i;
    mac_line_o.cur     = cur_s4;
    mac_line_o.ref_pix = ref_s4;
    for (int c = 0; c < LINE_PIX; c++) begin
      mac_line_o.diff[c] = diff_i[c];
    end
  end

  // ==========================================================================
  // Winner of step 4 and bank, beside the context
  // ==========================================================================
  block_bits_t winner_bits_s27;
  block_bits_t winner_bits_s35;
  logic        bank_s11;
  logic        bank_s19;
  logic        bank_s27;
  logic        bank_s35;

  always_ff @(posedge clk) begin
    if (decision_cycle_i) begin
      winner_bits_s27 <= winner_bits_i;
    end
    if (hand_cycle3_i) begin
      winner_bits_s35 <= winner_bits_s27;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s11 <= 1'b0;
      bank_s19 <= 1'b0;
      bank_s27 <= 1'b0;
      bank_s35 <= 1'b0;
    end else begin
      if (hand_cycle1_i) begin
        bank_s11 <= bank_s3;
      end
      if (hand_cycle2_i) begin
        bank_s19 <= bank_s11;
      end
      if (decision_cycle_i) begin
        bank_s27 <= bank_s19;
      end
      if (hand_cycle3_i) begin
        bank_s35 <= bank_s27;
      end
    end
  end

  // ==========================================================================
  // Latent word lengths and slice errors (cycle A+39)
  // ==========================================================================
  logic                    result_ok_s40;
  logic        [      1:0] result_error_s40;
  quad_bits_t  [Quads-1:0] quad_bits_s40;
  latent_vec_t             latents_q;
  quad_bits_t  [Quads-1:0] quad_bits_d;

  always_comb begin
    for (int q = 0; q < Quads; q++) begin
      quad_bits_d[q] = '0;
      for (int k = 4 * q; k < 4 * q + 4; k++) begin
        quad_bits_d[q] += quad_bits_t'(sb_len(value_t'(signed'(dec_result_i.latent[k]))));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_ok_s40    <= 1'b0;
      result_error_s40 <= '0;
    end else begin
      result_ok_s40       <= dec_result_i.valid && dec_result_i.ok;
      result_error_s40[0] <= dec_result_i.valid && dec_result_i.enc_error;
      result_error_s40[1] <= dec_result_i.valid && dec_result_i.dec_error;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_result_i.valid) begin
      quad_bits_s40 <= quad_bits_d;
      latents_q     <= dec_result_i.latent;
    end
  end

  // ==========================================================================
  // Step 5, strictly fewer bits than the winner of step 4 (cycle A+40)
  // ==========================================================================
  block_bits_t       latent_bits;
  logic              step4_reached;
  logic              bank_error_s40;
  logic              latent_wins_s41;
  logic        [1:0] slice_error_s41;
  logic        [1:0] slice_error_s42;

  assign latent_bits = block_bits_t'(LATENT_MODE_BITS) + block_bits_t'(quad_bits_s40[0])
                     + block_bits_t'(quad_bits_s40[1]) + block_bits_t'(quad_bits_s40[2])
                     + block_bits_t'(quad_bits_s40[3]);
  assign step4_reached = (ctx_kind_i == REC_BLOCK) && !ctx_forced_i
                      && (ctx_mode_i inside {MODE_INTRA, MODE_RAW});

  // a bank with a weight parity error in RAD_HARD=0 gives no LATENT
  assign bank_error_s40 = bank_error_i[bank_s35];

  // no LATENT after a slice parity error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latent_wins_s41 <= 1'b0;
      slice_error_s41 <= '0;
    end else begin
      latent_wins_s41 <= result_ok_s40 && (result_error_s40 == '0) && step4_reached
                      && !bank_error_s40 && (latent_bits < winner_bits_s35);
      slice_error_s41 <= result_error_s40;
    end
  end

  assign wins_o = latent_wins_s41;

  // slice errors of the block beside the final context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_error_s42 <= '0;
    end else if (final_cycle_i) begin
      slice_error_s42 <= slice_error_s41;
    end
  end

  assign slice_error_o = slice_error_s42;

  // ==========================================================================
  // Coder values and reconstruction (cycle A+42)
  // ==========================================================================
  // coder lines 0 and 1 carry the latents, the rest are zero
  always_comb begin
    values_o = '0;
    for (int c = 0; c < LINE_PIX; c++) begin
      if (out_line_i == LINE_IDX_W'(0)) begin
        values_o[c] = value_t'(signed'(latents_q[c]));
      end else if (out_line_i == LINE_IDX_W'(1)) begin
        values_o[c] = value_t'(signed'(latents_q[LINE_PIX+c]));
      end
    end
  end

  // reconstruction of line r, A+41+r
  line_t latent_rec_s42;

  always_ff @(posedge clk) begin
    if (dec_line_i.valid) begin
      latent_rec_s42 <= dec_line_i.pix;
    end
  end

  assign pix_o = latent_rec_s42;

  // the line index repeats the schedule, and the bound checker compares it
  logic unused_line;
  assign unused_line = ^{dec_line_i.line};

endmodule
