// ============================================================================
// pag_dec_assert.sv : pair, slice, result and reconstruction timing checks
// ============================================================================

module pag_dec_assert
  import pag_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input latent_line_t   mode_dec_line,
    input latent_pair_t   enc_dec_pair,
    input wslice_req_t    dec_wstore_l1_req,
    input dec_l1_slice_t  wstore_dec_l1_slice,
    input wslice_req_t    dec_wstore_l2_req,
    input dec_l2_slice_t  wstore_dec_l2_slice,
    input latent_result_t dec_mode_result,
    input latent_rec_t    dec_mode_rec,
    input logic           held_valid,
    input logic           valid_l3
);

  localparam int PairDelay = LAT_LATENTS - LAT_ENC_IN;
  localparam int ResultDelay = LAT_LATENT_OK - LAT_ENC_IN;
  localparam int RecDelay = LAT_LATENT_REC - LAT_ENC_IN;
  localparam int RequestDelay = LAT_DEC_HIDDEN - 2 - LAT_LATENTS;
  localparam int PairResultDelay = LAT_LATENT_OK - LAT_LATENTS;
  localparam int RecAfterResult = LAT_LATENT_REC - LAT_LATENT_OK;
  localparam logic [LINE_IDX_W-1:0] LastPair = LINE_IDX_W'(NUM_PAIRS - 1);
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
  logic line_first;
  logic pair_first;
  logic pair_slice_error;
  logic l1_parity_error;
  logic l2_parity_error;
  logic l1_error;
  logic l2_error;

  assign line_first = mode_dec_line.valid && (mode_dec_line.line == '0);
  assign pair_first = enc_dec_pair.valid && (enc_dec_pair.pair == '0);

  // slice parity, recomputed in each cycle that reads a slice
  assign l1_parity_error = dec_l1_slice_bad(wstore_dec_l1_slice);
  assign l2_parity_error = dec_l2_slice_bad(wstore_dec_l2_slice);

  // histories, [k] from k + 1 cycles ago
  logic                                                            line_more_q;
  logic        [     LINE_IDX_W-1:0]                               line_next_q;
  logic                                                            pair_more_q;
  logic        [     LINE_IDX_W-1:0]                               pair_next_q;
  logic                                                            pair_bank_q;
  logic                                                            request_more_q;
  logic        [     LINE_IDX_W-1:0]                               request_next_q;
  logic                                                            request_bank_q;
  logic                                                            rec_more_q;
  logic        [     LINE_IDX_W-1:0]                               rec_next_q;
  logic        [    ResultDelay-1:0]                               first_hist_q;
  logic        [       RecDelay-1:0]                               valid_hist_q;
  logic        [       RecDelay-1:0][LINE_IDX_W-1:0]               line_hist_q;
  logic        [PairResultDelay-1:0]                               pair_first_hist_q;
  logic        [PairResultDelay-1:0]                               pair_bank_hist_q;
  logic        [PairResultDelay-1:0]                               slice_error_hist_q;
  logic        [PairResultDelay-1:0][           1:0][LATENT_W-1:0] latent_hist_q;
  logic        [PairResultDelay-1:0]                               l1_error_hist_q;
  logic        [PairResultDelay-1:0]                               l2_error_hist_q;
  wslice_req_t                                                     l1_request_q;
  logic                                                            l2_request_q;
  logic                                                            l1_read_q;
  logic                                                            l2_read_q;
  latent_vec_t                                                     expect_latent;
  logic                                                            expect_enc_error;
  logic                                                            expect_dec_error;

  assign pair_slice_error = enc_dec_pair.valid && enc_dec_pair.slice_error;
  assign l1_error         = l1_read_q && l1_parity_error;
  assign l2_error         = l2_read_q && l2_parity_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_more_q        <= 1'b0;
      line_next_q        <= '0;
      pair_more_q        <= 1'b0;
      pair_next_q        <= '0;
      pair_bank_q        <= 1'b0;
      request_more_q     <= 1'b0;
      request_next_q     <= '0;
      request_bank_q     <= 1'b0;
      rec_more_q         <= 1'b0;
      rec_next_q         <= '0;
      first_hist_q       <= '0;
      valid_hist_q       <= '0;
      line_hist_q        <= '0;
      pair_first_hist_q  <= '0;
      pair_bank_hist_q   <= '0;
      slice_error_hist_q <= '0;
      latent_hist_q      <= '0;
      l1_error_hist_q    <= '0;
      l2_error_hist_q    <= '0;
      l1_request_q       <= '0;
      l2_request_q       <= 1'b0;
      l1_read_q          <= 1'b0;
      l2_read_q          <= 1'b0;
    end else begin
      line_more_q        <= mode_dec_line.valid && (mode_dec_line.line != LastLine);
      line_next_q        <= mode_dec_line.line + LINE_IDX_W'(1);
      pair_more_q        <= enc_dec_pair.valid && (enc_dec_pair.pair != LastPair);
      pair_next_q        <= enc_dec_pair.pair + LINE_IDX_W'(1);
      pair_bank_q        <= enc_dec_pair.bank;
      request_more_q     <= dec_wstore_l2_req.valid && (dec_wstore_l2_req.index != LastLine);
      request_next_q     <= dec_wstore_l2_req.index + LINE_IDX_W'(1);
      request_bank_q     <= dec_wstore_l2_req.bank;
      rec_more_q         <= dec_mode_rec.valid && (dec_mode_rec.line != LastLine);
      rec_next_q         <= dec_mode_rec.line + LINE_IDX_W'(1);
      first_hist_q       <= {first_hist_q[ResultDelay-2:0], line_first};
      valid_hist_q       <= {valid_hist_q[RecDelay-2:0], mode_dec_line.valid};
      line_hist_q        <= {line_hist_q[RecDelay-2:0], mode_dec_line.line};
      pair_first_hist_q  <= {pair_first_hist_q[PairResultDelay-2:0], pair_first};
      pair_bank_hist_q   <= {pair_bank_hist_q[PairResultDelay-2:0], enc_dec_pair.bank};
      slice_error_hist_q <= {slice_error_hist_q[PairResultDelay-2:0], pair_slice_error};
      latent_hist_q      <= {latent_hist_q[PairResultDelay-2:0], enc_dec_pair.latent};
      l1_error_hist_q    <= {l1_error_hist_q[PairResultDelay-2:0], l1_error};
      l2_error_hist_q    <= {l2_error_hist_q[PairResultDelay-2:0], l2_error};
      l1_request_q       <= dec_wstore_l1_req;
      l2_request_q       <= dec_wstore_l2_req.valid;
      l1_read_q          <= l1_request_q.valid;
      l2_read_q          <= l2_request_q;
    end
  end

  // Pair m arrives PairResultDelay - m cycles before the result, its slice is
  // read one cycle later, and line r's slice LAT_LATENT_OK - LAT_DEC_HIDDEN - r
  // cycles before the result.
  always_comb begin
    expect_enc_error = 1'b0;
    expect_dec_error = 1'b0;
    for (int m = 0; m < NUM_PAIRS; m++) begin
      expect_latent[2*m]   = latent_hist_q[PairResultDelay-1-m][0];
      expect_latent[2*m+1] = latent_hist_q[PairResultDelay-1-m][1];
      expect_enc_error |= slice_error_hist_q[PairResultDelay-1-m];
      expect_dec_error |= l1_error_hist_q[PairResultDelay-2-m];
    end
    for (int r = 0; r < BLK_DIM; r++) begin
      expect_dec_error |= l2_error_hist_q[LAT_LATENT_OK-LAT_DEC_HIDDEN-1-r];
    end
  end

  logic unused_data;
  assign unused_data = ^{
    mode_dec_line.next,
    mode_dec_line.bank,
    mode_dec_line.bound,
    mode_dec_line.diff,
    mode_dec_line.cur,
    mode_dec_line.ref_pix,
    dec_mode_rec.pix,
    first_hist_q,
    pair_first_hist_q,
    pair_bank_hist_q,
    slice_error_hist_q,
    latent_hist_q,
    l1_error_hist_q,
    l2_error_hist_q
  };

  // ==========================================================================
  // Inputs
  // ==========================================================================
  a_line_follows :
  assert property (mode_dec_line.valid && (mode_dec_line.line != '0)
                   |-> line_more_q && (mode_dec_line.line == line_next_q));

  a_block_spacing :
  assert property (line_first |=> !line_first [* SLOT_CYCLES - 1]);

  a_pair_time :
  assert property (line_first |-> ##PairDelay pair_first);

  a_pair_source :
  assert property (pair_first |-> first_hist_q[PairDelay-1]);

  a_pair_follows :
  assert property (enc_dec_pair.valid && (enc_dec_pair.pair != '0)
                   |-> pair_more_q && (enc_dec_pair.pair == pair_next_q)
                       && (enc_dec_pair.bank == pair_bank_q));

  // ==========================================================================
  // Slice requests
  // ==========================================================================
  // each request one cycle ahead of its pair or line
  a_l1_request_valid :
  assert property (l1_request_q.valid == enc_dec_pair.valid);

  a_l1_request_slice :
  assert property (enc_dec_pair.valid
                   |-> (l1_request_q.bank == enc_dec_pair.bank)
                       && (l1_request_q.index == enc_dec_pair.pair));

  a_l1_request_is_next :
  assert property (dec_wstore_l1_req == enc_dec_pair.next);

  a_l2_request_time :
  assert property (pair_first |-> ##RequestDelay
                   dec_wstore_l2_req.valid && (dec_wstore_l2_req.index == '0));

  a_l2_request_source :
  assert property (dec_wstore_l2_req.valid && (dec_wstore_l2_req.index == '0)
                   |-> pair_first_hist_q[RequestDelay-1]
                       && (dec_wstore_l2_req.bank == pair_bank_hist_q[RequestDelay-1]));

  a_l2_request_follows :
  assert property (dec_wstore_l2_req.valid && (dec_wstore_l2_req.index != '0)
                   |-> request_more_q && (dec_wstore_l2_req.index == request_next_q)
                       && (dec_wstore_l2_req.bank == request_bank_q));

  a_l2_request_lines :
  assert property (request_more_q |-> dec_wstore_l2_req.valid);

  // ==========================================================================
  // Block result
  // ==========================================================================
  a_result_time :
  assert property (line_first |-> ##ResultDelay dec_mode_result.valid);

  a_result_after_pair :
  assert property (pair_first |-> ##PairResultDelay dec_mode_result.valid);

  a_result_source :
  assert property (dec_mode_result.valid
                   |-> first_hist_q[ResultDelay-1] && pair_first_hist_q[PairResultDelay-1]);

  // Compared with === because a fresh row's latents come from reference
  // words that may never have been written, and they must still pass
  // through unchanged, unknown bits included.
  a_result_latents :
  assert property (dec_mode_result.valid |-> (dec_mode_result.latent === expect_latent));

  a_result_enc_error :
  assert property (dec_mode_result.valid |-> (dec_mode_result.enc_error == expect_enc_error));

  a_result_dec_error :
  assert property (dec_mode_result.valid |-> (dec_mode_result.dec_error == expect_dec_error));

  // ==========================================================================
  // Reconstructed lines
  // ==========================================================================
  // Each held line meets its own sums in the reconstruction stage
  a_held_aligned :
  assert property (held_valid == valid_l3);

  a_rec_time :
  assert property (mode_dec_line.valid |-> ##RecDelay dec_mode_rec.valid);

  a_rec_source :
  assert property (dec_mode_rec.valid
                   |-> valid_hist_q[RecDelay-1] && (dec_mode_rec.line == line_hist_q[RecDelay-1]));

  a_rec_after_result :
  assert property (dec_mode_result.valid |-> ##RecAfterResult
                   dec_mode_rec.valid && (dec_mode_rec.line == '0));

  a_rec_follows :
  assert property (dec_mode_rec.valid && (dec_mode_rec.line != '0)
                   |-> rec_more_q && (dec_mode_rec.line == rec_next_q));

  a_rec_lines :
  assert property (rec_more_q |-> dec_mode_rec.valid);

  c_result_ok :
  cover property (dec_mode_result.valid && dec_mode_result.ok);

  c_result_not_ok :
  cover property (dec_mode_result.valid && !dec_mode_result.ok);

  c_result_enc_error :
  cover property (dec_mode_result.valid && dec_mode_result.enc_error);

  c_result_dec_error :
  cover property (dec_mode_result.valid && dec_mode_result.dec_error);

  c_back_to_back :
  cover property (pair_first ##SLOT_CYCLES pair_first);

endmodule
