// ============================================================================
// pag_enc_assert.sv : line, slice request and latent pair checks
// ============================================================================

module pag_enc_assert
  import pag_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input latent_line_t  mode_enc_line,
    input wslice_req_t   enc_wstore_l1_req,
    input enc_l1_slice_t wstore_enc_l1_slice,
    input wslice_req_t   enc_wstore_l2_req,
    input enc_l2_slice_t wstore_enc_l2_slice,
    input latent_pair_t  enc_dec_pair
);

  localparam int L2ReqDelay = LAT_HIDDEN - 2 - LAT_ENC_IN;
  localparam int PairDelay = LAT_LATENTS - LAT_ENC_IN;
  localparam int L2ErrorDelay = LAT_LATENTS - LAT_HIDDEN;
  localparam logic [LINE_IDX_W-1:0] LastLine = LINE_IDX_W'(BLK_DIM - 1);
  localparam logic [LINE_IDX_W-1:0] LastPair = LINE_IDX_W'(NUM_PAIRS - 1);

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
  logic                          line_first;
  logic                          line_more;
  logic                          more_q;
  logic         [LINE_IDX_W-1:0] next_line_q;
  logic                          bank_q;
  logic         [   BOUND_W-1:0] bound_q;
  logic         [ PairDelay-1:0] first_hist_q;
  logic         [ PairDelay-1:0] bank_hist_q;
  wslice_req_t                   l1_req_q;
  wslice_req_t                   l2_req_q;
  latent_pair_t                  pair_q;
  wslice_req_t                   pair_ahead_q;
  logic                          l1_read_q;
  logic         [LINE_IDX_W-1:0] l1_line_q;
  logic                          l2_read_q;
  logic                          l1_read_bad;
  logic                          l2_read_bad;

  assign line_first  = mode_enc_line.valid && (mode_enc_line.line == '0);
  assign line_more   = mode_enc_line.valid && (mode_enc_line.line != LastLine);
  assign l1_read_bad = l1_read_q && enc_l1_slice_bad(wstore_enc_l1_slice);
  assign l2_read_bad = l2_read_q && enc_l2_slice_bad(wstore_enc_l2_slice);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q       <= 1'b0;
      next_line_q  <= '0;
      bank_q       <= 1'b0;
      bound_q      <= '0;
      first_hist_q <= '0;
      bank_hist_q  <= '0;
      l1_req_q     <= '0;
      l2_req_q     <= '0;
      pair_q       <= '0;
      pair_ahead_q <= '0;
      l1_read_q    <= 1'b0;
      l1_line_q    <= '0;
      l2_read_q    <= 1'b0;
    end else begin
      more_q       <= line_more;
      next_line_q  <= mode_enc_line.line + LINE_IDX_W'(1);
      bank_q       <= mode_enc_line.bank;
      bound_q      <= mode_enc_line.bound;
      first_hist_q <= {first_hist_q[PairDelay-2:0], line_first};
      bank_hist_q  <= {bank_hist_q[PairDelay-2:0], mode_enc_line.bank};
      l1_req_q     <= enc_wstore_l1_req;
      l2_req_q     <= enc_wstore_l2_req;
      pair_q       <= enc_dec_pair;
      pair_ahead_q <= enc_dec_pair.next;
      l1_read_q    <= l1_req_q.valid;
      l1_line_q    <= l1_req_q.index;
      l2_read_q    <= l2_req_q.valid;
    end
  end

  logic unused_data;
  assign unused_data = ^{
    mode_enc_line.diff,
    mode_enc_line.cur,
    mode_enc_line.ref_pix,
    pair_q.next,
    pair_q.latent,
    enc_dec_pair.latent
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
  // Layer 1 requests, one cycle ahead of the line
  // ==========================================================================
  a_l1_req_valid :
  assert property (l1_req_q.valid == mode_enc_line.valid);

  a_l1_req_fields :
  assert property (mode_enc_line.valid
                   |-> (l1_req_q.index == mode_enc_line.line)
                       && (l1_req_q.bank == mode_enc_line.bank));

  a_l1_req_is_next :
  assert property (enc_wstore_l1_req == mode_enc_line.next);

  // ==========================================================================
  // Layer 2 requests
  // ==========================================================================
  a_l2_req_time :
  assert property (line_first
                   |-> ##L2ReqDelay enc_wstore_l2_req.valid && (enc_wstore_l2_req.index == '0));

  a_l2_req_source :
  assert property (enc_wstore_l2_req.valid && (enc_wstore_l2_req.index == '0)
                   |-> first_hist_q[L2ReqDelay-1]
                       && (enc_wstore_l2_req.bank == bank_hist_q[L2ReqDelay-1]));

  a_l2_req_run :
  assert property (l2_req_q.valid && (l2_req_q.index != LastPair)
                   |-> enc_wstore_l2_req.valid
                       && (enc_wstore_l2_req.index == l2_req_q.index + LINE_IDX_W'(1))
                       && (enc_wstore_l2_req.bank == l2_req_q.bank));

  a_l2_req_follows :
  assert property (enc_wstore_l2_req.valid && (enc_wstore_l2_req.index != '0)
                   |-> l2_req_q.valid
                       && (enc_wstore_l2_req.index == l2_req_q.index + LINE_IDX_W'(1)));

  // ==========================================================================
  // Latent pairs
  // ==========================================================================
  a_pair_time :
  assert property (line_first |-> ##PairDelay enc_dec_pair.valid && (enc_dec_pair.pair == '0));

  a_pair_source :
  assert property (enc_dec_pair.valid && (enc_dec_pair.pair == '0)
                   |-> first_hist_q[PairDelay-1]
                       && (enc_dec_pair.bank == bank_hist_q[PairDelay-1]));

  a_pair_run :
  assert property (pair_q.valid && (pair_q.pair != LastPair)
                   |-> enc_dec_pair.valid
                       && (enc_dec_pair.pair == pair_q.pair + LINE_IDX_W'(1))
                       && (enc_dec_pair.bank == pair_q.bank));

  a_pair_follows :
  assert property (enc_dec_pair.valid && (enc_dec_pair.pair != '0)
                   |-> pair_q.valid && (enc_dec_pair.pair == pair_q.pair + LINE_IDX_W'(1)));

  a_pair_next_valid :
  assert property (pair_ahead_q.valid == enc_dec_pair.valid);

  a_pair_next_fields :
  assert property (enc_dec_pair.valid
                   |-> (pair_ahead_q.index == enc_dec_pair.pair)
                       && (pair_ahead_q.bank == enc_dec_pair.bank));

  a_pair_error_held :
  assert property (pair_q.valid && (pair_q.pair != LastPair) && pair_q.slice_error
                   |-> enc_dec_pair.slice_error);

  // ==========================================================================
  // Slice parity
  // ==========================================================================
  // A bad layer-1 slice of line r flags the block from its pair 0 on.
  for (genvar r = 0; r < BLK_DIM; r++) begin : g_l1_error
    a_l1_slice_error :
    assert property (l1_read_bad && (l1_line_q == LINE_IDX_W'(r))
                     |-> ##(PairDelay - 1 - r) enc_dec_pair.valid && enc_dec_pair.slice_error);
  end

  a_l2_slice_error :
  assert property (l2_read_bad |-> ##L2ErrorDelay enc_dec_pair.valid && enc_dec_pair.slice_error);

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_back_to_back :
  cover property (line_first ##SLOT_CYCLES line_first);

  c_pair_error :
  cover property (enc_dec_pair.valid && enc_dec_pair.slice_error);

endmodule
