// ============================================================================
// pag_enc.sv : LATENT encoder, hidden layer and latent pairs
// ============================================================================

module pag_enc
  import pag_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  latent_line_t  mode_enc_line,
    output wslice_req_t   enc_wstore_l1_req,
    input  enc_l1_slice_t wstore_enc_l1_slice,
    output wslice_req_t   enc_wstore_l2_req,
    input  enc_l2_slice_t wstore_enc_l2_slice,
    output latent_pair_t  enc_dec_pair
);

  localparam int GroupSize = 8;
  localparam int NumGroups = NUM_HIDDEN / GroupSize;
  localparam int L1ProductW = RES_W + WEIGHT_W;
  localparam int L1GroupW = L1ProductW + $clog2(LINE_PIX);
  localparam int L1AccW = L1ProductW + $clog2(BLOCK_PIX);
  localparam int L2ProductW = HIDDEN_W + 1 + WEIGHT_W;
  localparam int L2GroupW = L2ProductW + $clog2(GroupSize);
  localparam int L2SumW = L2GroupW + $clog2(NumGroups) + 1;
  localparam logic [LINE_IDX_W-1:0] LastLine = LINE_IDX_W'(BLK_DIM - 1);
  localparam logic [LINE_IDX_W-1:0] LastPair = LINE_IDX_W'(NUM_PAIRS - 1);

  typedef logic signed [RES_W-1:0] diff_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [L1ProductW-1:0] l1_product_t;
  typedef logic signed [L1GroupW-1:0] l1_group_t;
  typedef logic signed [L1AccW-1:0] l1_acc_t;
  typedef logic signed [L2ProductW-1:0] l2_product_t;
  typedef logic signed [L2GroupW-1:0] l2_group_t;
  typedef logic signed [L2SumW-1:0] l2_sum_t;
  typedef logic [HIDDEN_W-1:0] hidden_t;
  typedef logic signed [LATENT_W-1:0] latent_t;
  typedef logic [NUM_HIDDEN-1:0][SHIFT_W-1:0] l1_shift_vec_t;

  function automatic hidden_t clamp_hidden(input l1_acc_t value);
    if (value < 0) begin
      return '0;
    end else if (value > l1_acc_t'(255)) begin
      return hidden_t'(255);
    end else begin
      return hidden_t'(value);
    end
  endfunction

  function automatic latent_t sat_latent(input l2_sum_t value);
    if (value > l2_sum_t'(127)) begin
      return latent_t'(127);
    end else if (value < -l2_sum_t'(128)) begin
      return latent_t'(-128);
    end else begin
      return latent_t'(value);
    end
  endfunction

  // ==========================================================================
  // Layer 1 request
  // ==========================================================================
  // formed by the mode decision a cycle ahead of the line
  assign enc_wstore_l1_req = mode_enc_line.next;

  // ==========================================================================
  // Layer 1 stage 1: residuals beside the line's slice
  // ==========================================================================
  logic                   l1_valid_s1;
  logic  [LINE_IDX_W-1:0] l1_line_s1;
  logic                   l1_bank_s1;
  diff_t [  LINE_PIX-1:0] l1_diff_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_s1 <= 1'b0;
      l1_line_s1  <= '0;
      l1_bank_s1  <= 1'b0;
    end else begin
      l1_valid_s1 <= mode_enc_line.valid;
      if (mode_enc_line.valid) begin
        l1_line_s1 <= mode_enc_line.line;
        l1_bank_s1 <= mode_enc_line.bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mode_enc_line.valid) begin
      l1_diff_s1 <= mode_enc_line.diff;
    end
  end

  // ==========================================================================
  // Layer 1 stage 2: products of 32 units by 8 pixels, summed per unit
  // ==========================================================================
  logic                                         l1_valid_s2;
  logic          [LINE_IDX_W-1:0]               l1_line_s2;
  logic                                         l1_error_s2;
  l1_group_t     [NUM_HIDDEN-1:0]               l1_group_s2;
  l1_shift_vec_t                                l1_shift_s2;
  l1_group_t     [NUM_HIDDEN-1:0]               l1_group_d2;
  weight_t       [NUM_HIDDEN-1:0][LINE_PIX-1:0] l1_weight_s1;
  logic                                         l1_first_s1;

  assign l1_first_s1  = l1_valid_s1 && (l1_line_s1 == '0);
  assign l1_weight_s1 = wstore_enc_l1_slice.w1.weight;

  always_comb begin
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      l1_group_d2[j] = '0;
      for (int c = 0; c < LINE_PIX; c++) begin
        l1_group_d2[j] += L1GroupW'(l1_product_t'(l1_diff_s1[c])
                                    * l1_product_t'(l1_weight_s1[j][c]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_s2 <= 1'b0;
      l1_line_s2  <= '0;
      l1_error_s2 <= 1'b0;
    end else begin
      l1_valid_s2 <= l1_valid_s1;
      if (l1_valid_s1) begin
        l1_line_s2  <= l1_line_s1;
        l1_error_s2 <= enc_l1_slice_bad(wstore_enc_l1_slice);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid_s1) begin
      l1_group_s2 <= l1_group_d2;
    end
    if (l1_first_s1) begin
      l1_shift_s2 <= wstore_enc_l1_slice.shift;
    end
  end

  // ==========================================================================
  // Layer 1 stage 3: block accumulators
  // ==========================================================================
  // The shifts of the line 0 slice serve the whole block. l1_shift_s2 is
  // reloaded by the next block's line 0 in the cycle that this block's last
  // accumulator is read, so the final shift takes the copy in l1_shift_s3.
  logic                           l1_valid_s3;
  logic          [LINE_IDX_W-1:0] l1_line_s3;
  logic                           l1_error_s3;
  l1_acc_t       [NUM_HIDDEN-1:0] l1_acc_s3;
  l1_shift_vec_t                  l1_shift_s3;
  l1_acc_t       [NUM_HIDDEN-1:0] l1_acc_d3;
  logic                           l1_first_s2;

  assign l1_first_s2 = l1_valid_s2 && (l1_line_s2 == '0);

  always_comb begin
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      l1_acc_d3[j] = ((l1_line_s2 == '0) ? l1_acc_t'(round_half(l1_shift_s2[j])) : l1_acc_s3[j]) +
          L1AccW'(l1_group_s2[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_s3 <= 1'b0;
      l1_line_s3  <= '0;
      l1_error_s3 <= 1'b0;
    end else begin
      l1_valid_s3 <= l1_valid_s2;
      if (l1_valid_s2) begin
        l1_line_s3  <= l1_line_s2;
        l1_error_s3 <= ((l1_line_s2 == '0) ? 1'b0 : l1_error_s3) | l1_error_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid_s2) begin
      l1_acc_s3 <= l1_acc_d3;
    end
    if (l1_first_s2) begin
      l1_shift_s3 <= l1_shift_s2;
    end
  end

  // ==========================================================================
  // Hidden values: shift and clamp
  // ==========================================================================
  logic                     hidden_error_q;
  hidden_t [NUM_HIDDEN-1:0] hidden_q;
  hidden_t [NUM_HIDDEN-1:0] hidden_d;
  logic                     block_done;

  assign block_done = l1_valid_s3 && (l1_line_s3 == LastLine);

  always_comb begin
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      hidden_d[j] = clamp_hidden(l1_acc_s3[j] >>> l1_shift_s3[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hidden_error_q <= 1'b0;
    end else if (block_done) begin
      hidden_error_q <= l1_error_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      hidden_q <= hidden_d;
    end
  end

  // ==========================================================================
  // Layer 2 requests, one pair per cycle
  // ==========================================================================
  // The store registers the decoded select a cycle before it loads the slice,
  // so the request runs one cycle ahead of the load. Pair 0 goes out as the
  // last line leaves stage 1, and its slice arrives with the hidden values.
  wslice_req_t l2_req_q;
  wslice_req_t l2_load_q;
  logic        l1_last_s1;

  assign l1_last_s1 = l1_valid_s1 && (l1_line_s1 == LastLine);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_req_q <= '0;
    end else if (l1_last_s1) begin
      l2_req_q.valid <= 1'b1;
      l2_req_q.bank  <= l1_bank_s1;
      l2_req_q.index <= '0;
    end else if (l2_req_q.valid && (l2_req_q.index != LastPair)) begin
      l2_req_q.index <= l2_req_q.index + LINE_IDX_W'(1);
    end else begin
      l2_req_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_load_q <= '0;
    end else begin
      l2_load_q.valid <= l2_req_q.valid;
      if (l2_req_q.valid) begin
        l2_load_q.bank  <= l2_req_q.bank;
        l2_load_q.index <= l2_req_q.index;
      end
    end
  end

  assign enc_wstore_l2_req = l2_req_q;

  // ==========================================================================
  // Layer 2 stage 1: 64 products, summed in groups of 8
  // ==========================================================================
  logic                                       l2_valid_s1;
  logic      [LINE_IDX_W-1:0]                 l2_pair_s1;
  logic                                       l2_bank_s1;
  logic                                       l2_valid_s2;
  logic      [LINE_IDX_W-1:0]                 l2_pair_s2;
  logic                                       l2_bank_s2;
  logic                                       l2_error_s2;
  l2_group_t [           1:0][ NumGroups-1:0] l2_group_s2;
  logic      [           1:0][   SHIFT_W-1:0] l2_shift_s2;
  l2_group_t [           1:0][ NumGroups-1:0] l2_group_d2;
  logic                                       l2_slice_error;
  logic                                       l2_error_d2;
  weight_t   [           1:0][NUM_HIDDEN-1:0] l2_weight_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid_s1 <= 1'b0;
      l2_pair_s1  <= '0;
      l2_bank_s1  <= 1'b0;
    end else begin
      l2_valid_s1 <= l2_load_q.valid;
      if (l2_load_q.valid) begin
        l2_pair_s1 <= l2_load_q.index;
        l2_bank_s1 <= l2_load_q.bank;
      end
    end
  end

  assign l2_weight_s1 = wstore_enc_l2_slice.w2.weight;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int g = 0; g < NumGroups; g++) begin
        l2_group_d2[i][g] = '0;
        for (int u = 0; u < GroupSize; u++) begin
          l2_group_d2[i][g] += L2GroupW'(l2_product_t'($signed({1'b0, hidden_q[g*GroupSize+u]})) *
                                         l2_product_t'(l2_weight_s1[i][g*GroupSize+u]));
        end
      end
    end
  end

  assign l2_slice_error = enc_l2_slice_bad(wstore_enc_l2_slice);
  assign l2_error_d2 = ((l2_pair_s1 == '0) ? hidden_error_q : l2_error_s2) | l2_slice_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid_s2 <= 1'b0;
      l2_pair_s2  <= '0;
      l2_bank_s2  <= 1'b0;
      l2_error_s2 <= 1'b0;
    end else begin
      l2_valid_s2 <= l2_valid_s1;
      if (l2_valid_s1) begin
        l2_pair_s2  <= l2_pair_s1;
        l2_bank_s2  <= l2_bank_s1;
        l2_error_s2 <= l2_error_d2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l2_valid_s1) begin
      l2_group_s2 <= l2_group_d2;
      l2_shift_s2 <= wstore_enc_l2_slice.shift;
    end
  end

  // ==========================================================================
  // Layer 2 stage 2: group sum and rounding constant
  // ==========================================================================
  logic                                  l2_valid_s3;
  logic    [LINE_IDX_W-1:0]              l2_pair_s3;
  logic                                  l2_bank_s3;
  logic                                  l2_error_s3;
  l2_sum_t [           1:0]              l2_sum_s3;
  logic    [           1:0][SHIFT_W-1:0] l2_shift_s3;
  l2_sum_t [           1:0]              l2_sum_d3;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      l2_sum_d3[i] = l2_sum_t'(round_half(l2_shift_s2[i]));
      for (int g = 0; g < NumGroups; g++) begin
        l2_sum_d3[i] += L2SumW'(l2_group_s2[i][g]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid_s3 <= 1'b0;
      l2_pair_s3  <= '0;
      l2_bank_s3  <= 1'b0;
      l2_error_s3 <= 1'b0;
    end else begin
      l2_valid_s3 <= l2_valid_s2;
      if (l2_valid_s2) begin
        l2_pair_s3  <= l2_pair_s2;
        l2_bank_s3  <= l2_bank_s2;
        l2_error_s3 <= l2_error_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l2_valid_s2) begin
      l2_sum_s3   <= l2_sum_d3;
      l2_shift_s3 <= l2_shift_s2;
    end
  end

  // ==========================================================================
  // Layer 2 stage 3: shift and saturation, latent pair out
  // ==========================================================================
  logic                                pair_valid_q;
  logic [LINE_IDX_W-1:0]               pair_index_q;
  logic                                pair_bank_q;
  logic                                pair_error_q;
  logic [           1:0][LATENT_W-1:0] pair_latent_q;
  logic [           1:0][LATENT_W-1:0] pair_latent_d;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      pair_latent_d[i] = sat_latent(l2_sum_s3[i] >>> l2_shift_s3[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
      pair_index_q <= '0;
      pair_bank_q  <= 1'b0;
      pair_error_q <= 1'b0;
    end else begin
      pair_valid_q <= l2_valid_s3;
      if (l2_valid_s3) begin
        pair_index_q <= l2_pair_s3;
        pair_bank_q  <= l2_bank_s3;
        pair_error_q <= l2_error_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l2_valid_s3) begin
      pair_latent_q <= pair_latent_d;
    end
  end

  // The decoder requests the W2 slice of a pair from this, one cycle before
  // the pair itself, because the store registers the select before the slice.
  assign enc_dec_pair.next.valid  = l2_valid_s3;
  assign enc_dec_pair.next.bank   = l2_bank_s3;
  assign enc_dec_pair.next.index  = l2_pair_s3;
  assign enc_dec_pair.valid       = pair_valid_q;
  assign enc_dec_pair.pair        = pair_index_q;
  assign enc_dec_pair.bank        = pair_bank_q;
  assign enc_dec_pair.slice_error = pair_error_q;
  assign enc_dec_pair.latent      = pair_latent_q;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{mode_enc_line.bound, mode_enc_line.cur, mode_enc_line.ref_pix};

endmodule
