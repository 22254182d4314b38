// ============================================================================
// pag_dec.sv : LATENT decoder, reconstruction and bound check
// ============================================================================

module pag_dec
  import pag_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  latent_line_t   mode_dec_line,
    input  latent_pair_t   enc_dec_pair,
    output wslice_req_t    dec_wstore_l1_req,
    input  dec_l1_slice_t  wstore_dec_l1_slice,
    output wslice_req_t    dec_wstore_l2_req,
    input  dec_l2_slice_t  wstore_dec_l2_slice,
    output latent_result_t dec_mode_result,
    output latent_rec_t    dec_mode_rec
);

  localparam int GroupUnits = 4;
  localparam int NumGroups = NUM_HIDDEN / GroupUnits;

  // layer 1, INT8 x INT8
  localparam int Product1W = LATENT_W + WEIGHT_W;
  localparam int AccW = Product1W + $clog2(NUM_LATENTS);

  // layer 2, unsigned 8-bit x INT8 with one spare bit, which also holds the
  // rounding constant in the full sum
  localparam int Product2W = HIDDEN_W + 1 + WEIGHT_W;
  localparam int GroupW = Product2W + $clog2(GroupUnits);
  localparam int SumW = GroupW + $clog2(NumGroups);
  localparam int RecSumW = IDX_W + 2;

  localparam logic [LINE_IDX_W-1:0] LastPair = LINE_IDX_W'(NUM_PAIRS - 1);
  localparam logic [LINE_IDX_W-1:0] LastLine = LINE_IDX_W'(BLK_DIM - 1);

  // Line r is registered with its reconstruction in cycle
  // A+LAT_DEC_HIDDEN+RecStage+r, so its held line must be out of the delay one
  // cycle earlier.
  localparam int RecStage = 3;
  localparam int HeldDelay = LAT_DEC_HIDDEN + RecStage - 1 - LAT_ENC_IN;
  localparam int RecDelay = LAT_LATENT_REC - (LAT_DEC_HIDDEN + RecStage);

  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [LATENT_W-1:0] latent_t;
  typedef logic signed [Product1W-1:0] product1_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [Product2W-1:0] product2_t;
  typedef logic signed [GroupW-1:0] group_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [RES_W-1:0] error_t;
  typedef logic signed [RecSumW-1:0] rec_sum_t;
  typedef logic [HIDDEN_W-1:0] hidden_t;
  typedef logic [NUM_PAIRS-1:0][1:0][LATENT_W-1:0] pair_vec_t;  // [m][i]

  typedef struct packed {
    logic [BOUND_W-1:0] bound;
    line_t              cur;
    line_t              ref_pix;
  } held_line_t;

  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    line_t                 pix;
  } rec_line_t;

  function automatic hidden_t clamp_hidden(input acc_t value);
    if (value < 0) begin
      return '0;
    end else if (value > acc_t'(2 ** HIDDEN_W - 1)) begin
      return '1;
    end else begin
      return HIDDEN_W'(value);
    end
  endfunction

  // The clamp to 0..767 below sends every error past +1023 to 767 and every
  // error below -1024 to 0 for any 10-bit reference, so saturating the error
  // to 11 bits first changes no reconstructed index.
  function automatic error_t sat_error(input sum_t value);
    if (value > sum_t'(1023)) begin
      return error_t'(1023);
    end else if (value < -sum_t'(1024)) begin
      return error_t'(-1024);
    end else begin
      return error_t'(value);
    end
  endfunction

  function automatic logic [IDX_W-1:0] clamp_index(input rec_sum_t value);
    if (value < 0) begin
      return '0;
    end else if (value > rec_sum_t'(IDX_MAX)) begin
      return IDX_W'(IDX_MAX);
    end else begin
      return IDX_W'(value);
    end
  endfunction

  // ==========================================================================
  // Held lines
  // ==========================================================================
  logic       held_valid;
  held_line_t held_in;
  held_line_t held;

  assign held_in.bound   = mode_dec_line.bound;
  assign held_in.cur     = mode_dec_line.cur;
  assign held_in.ref_pix = mode_dec_line.ref_pix;

  pag_dec_delay #(
      .WIDTH($bits(held_line_t)),
      .DEPTH(HeldDelay)
  ) u_held (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(mode_dec_line.valid),
      .data_i (held_in),
      .valid_o(held_valid),
      .data_o (held)
  );

  // ==========================================================================
  // Layer 1 slice request
  // ==========================================================================
  // formed by the encoder a cycle ahead of the pair
  assign dec_wstore_l1_req = enc_dec_pair.next;

  // ==========================================================================
  // Pair stage 1: the pair beside its slice
  // ==========================================================================
  logic                                valid_p1;
  logic [LINE_IDX_W-1:0]               pair_p1;
  logic                                enc_error_p1;
  logic [           1:0][LATENT_W-1:0] latent_p1;
  logic                                first_p1;
  logic                                parity_error_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1     <= 1'b0;
      pair_p1      <= '0;
      enc_error_p1 <= 1'b0;
    end else begin
      valid_p1 <= enc_dec_pair.valid;
      if (enc_dec_pair.valid) begin
        pair_p1      <= enc_dec_pair.pair;
        enc_error_p1 <= enc_dec_pair.slice_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enc_dec_pair.valid) begin
      latent_p1 <= enc_dec_pair.latent;
    end
  end

  assign first_p1        = valid_p1 && (pair_p1 == '0);
  assign parity_error_p1 = dec_l1_slice_bad(wstore_dec_l1_slice);

  // ==========================================================================
  // Pair stage 2: hidden accumulators
  // ==========================================================================
  acc_t      [NUM_HIDDEN-1:0]              acc_p2;
  logic      [NUM_HIDDEN-1:0][SHIFT_W-1:0] shift_p2;
  pair_vec_t                               latent_p2;
  logic                                    enc_error_p2;
  logic                                    dec_error_p2;
  acc_t      [NUM_HIDDEN-1:0]              acc_d2;

  // The block's first pair reloads every accumulator with its rounding
  // constant, so a block needs no clearing cycle. The shifts of that same
  // slice are kept for the final shift, so rounding and shift always agree,
  // and the copies in the later slices are only parity-checked.
  always_comb begin
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      acc_d2[j] = first_p1 ? acc_t'(round_half(wstore_dec_l1_slice.shift[j])) : acc_p2[j];
      for (int i = 0; i < 2; i++) begin
        acc_d2[j] += AccW'(product1_t'(latent_t'(latent_p1[i]))
                           * product1_t'(weight_t'(wstore_dec_l1_slice.w2.weight[i][j])));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_error_p2 <= 1'b0;
      dec_error_p2 <= 1'b0;
    end else begin
      if (valid_p1) begin
        enc_error_p2 <= enc_error_p1 || (!first_p1 && enc_error_p2);
        dec_error_p2 <= parity_error_p1 || (!first_p1 && dec_error_p2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      acc_p2             <= acc_d2;
      latent_p2[pair_p1] <= latent_p1;
    end
    if (first_p1) begin
      shift_p2 <= wstore_dec_l1_slice.shift;
    end
  end

  // ==========================================================================
  // Layer 2 slice requests
  // ==========================================================================
  // The store registers the decoded select a cycle before it loads the slice,
  // so the request runs one cycle ahead of the load and starts as the last
  // pair arrives. The load copy drives the hidden values and the line stages.
  logic                  request_valid_q;
  logic [LINE_IDX_W-1:0] request_line_q;
  logic                  request_bank_q;
  logic                  load_valid_q;
  logic [LINE_IDX_W-1:0] load_line_q;
  logic                  pair_last;

  assign pair_last = enc_dec_pair.valid && (enc_dec_pair.pair == LastPair);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_line_q  <= '0;
      request_bank_q  <= 1'b0;
    end else begin
      if (pair_last) begin
        request_valid_q <= 1'b1;
        request_line_q  <= '0;
        request_bank_q  <= enc_dec_pair.bank;
      end else if (request_valid_q) begin
        request_valid_q <= (request_line_q != LastLine);
        request_line_q  <= request_line_q + LINE_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_line_q  <= '0;
    end else begin
      load_valid_q <= request_valid_q;
      if (request_valid_q) begin
        load_line_q <= request_line_q;
      end
    end
  end

  assign dec_wstore_l2_req.valid = request_valid_q;
  assign dec_wstore_l2_req.bank  = request_bank_q;
  assign dec_wstore_l2_req.index = request_line_q;

  // ==========================================================================
  // Hidden values
  // ==========================================================================
  // Registered in the cycle that line 0's slice is loaded, when the
  // accumulators hold the block's last pair.
  logic                         hidden_load;
  hidden_t     [NUM_HIDDEN-1:0] hidden_g;
  latent_vec_t                  latent_g;
  logic                         enc_error_g;
  logic                         dec_error_g;
  hidden_t     [NUM_HIDDEN-1:0] hidden_d;

  assign hidden_load = load_valid_q && (load_line_q == '0);

  always_comb begin
    for (int j = 0; j < NUM_HIDDEN; j++) begin
      hidden_d[j] = clamp_hidden(acc_p2[j] >>> shift_p2[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_error_g <= 1'b0;
      dec_error_g <= 1'b0;
    end else begin
      if (hidden_load) begin
        enc_error_g <= enc_error_p2;
        dec_error_g <= dec_error_p2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hidden_load) begin
      hidden_g <= hidden_d;
      latent_g <= latent_vec_t'(latent_p2);
    end
  end

  // ==========================================================================
  // Line stage 1: products, summed in groups of hidden units
  // ==========================================================================
  // The slice comes straight from the weight store's register, so the groups
  // are kept to four units to leave room for the wire across the top level.
  logic                                   valid_l1;
  logic   [LINE_IDX_W-1:0]                line_l1;
  logic                                   parity_error_l1;
  group_t [  LINE_PIX-1:0][NumGroups-1:0] group_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l1 <= 1'b0;
      line_l1  <= '0;
    end else begin
      valid_l1 <= load_valid_q;
      if (load_valid_q) begin
        line_l1 <= load_line_q;
      end
    end
  end

  assign parity_error_l1 = dec_l2_slice_bad(wstore_dec_l2_slice);

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_d1[c][g] = '0;
        for (int u = 0; u < GroupUnits; u++) begin
          group_d1[c][g] += GroupW'(
              product2_t'({1'b0, hidden_g[g*GroupUnits+u]})
              * product2_t'(weight_t'(wstore_dec_l2_slice.w1.weight[g*GroupUnits+u][c])));
        end
      end
    end
  end

  // ==========================================================================
  // Line stage 2: group sums registered
  // ==========================================================================
  logic                                        valid_l2;
  logic        [LINE_IDX_W-1:0]                line_l2;
  logic                                        enc_error_l2;
  logic                                        dec_error_l2;
  logic        [   SHIFT_W-1:0]                shift_l2;
  group_t      [  LINE_PIX-1:0][NumGroups-1:0] group_l2;
  latent_vec_t                                 latent_l2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l2     <= 1'b0;
      line_l2      <= '0;
      enc_error_l2 <= 1'b0;
      dec_error_l2 <= 1'b0;
    end else begin
      valid_l2 <= valid_l1;
      if (valid_l1) begin
        line_l2      <= line_l1;
        enc_error_l2 <= enc_error_g;
        dec_error_l2 <= dec_error_g || parity_error_l1;
      end
    end
  end

  // The next block's latents replace latent_g as line 7 leaves line stage 1,
  // so the result takes its copy here.
  always_ff @(posedge clk) begin
    if (valid_l1) begin
      shift_l2 <= wstore_dec_l2_slice.shift;
      group_l2 <= group_d1;
    end
    if (valid_l1 && (line_l1 == LastLine)) begin
      latent_l2 <= latent_g;
    end
  end

  // ==========================================================================
  // Line stage 3: pixel sums with rounding
  // ==========================================================================
  logic                  valid_l3;
  logic [LINE_IDX_W-1:0] line_l3;
  logic                  enc_error_l3;
  logic                  dec_error_l3;
  logic [   SHIFT_W-1:0] shift_l3;
  sum_t [  LINE_PIX-1:0] sum_l3;
  sum_t [  LINE_PIX-1:0] sum_d3;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      sum_d3[c] = sum_t'(round_half(shift_l2));
      for (int g = 0; g < NumGroups; g++) begin
        sum_d3[c] += SumW'(group_l2[c][g]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l3     <= 1'b0;
      line_l3      <= '0;
      enc_error_l3 <= 1'b0;
      dec_error_l3 <= 1'b0;
    end else begin
      valid_l3 <= valid_l2;
      if (valid_l2) begin
        line_l3      <= line_l2;
        enc_error_l3 <= enc_error_l2;
        dec_error_l3 <= dec_error_l2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l2) begin
      shift_l3 <= shift_l2;
      sum_l3   <= sum_d3;
    end
  end

  // ==========================================================================
  // Line stage 4: reconstruction
  // ==========================================================================
  logic                   valid_l4;
  logic  [LINE_IDX_W-1:0] line_l4;
  logic                   enc_error_l4;
  logic                   dec_error_l4;
  line_t                  rec_l4;
  line_t                  cur_l4;
  logic  [   BOUND_W-1:0] bound_l4;
  line_t                  rec_d4;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      rec_d4[c] = clamp_index(
          rec_sum_t'({1'b0, held.ref_pix[c]}) + rec_sum_t'(sat_error(sum_l3[c] >>> shift_l3)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l4     <= 1'b0;
      line_l4      <= '0;
      enc_error_l4 <= 1'b0;
      dec_error_l4 <= 1'b0;
    end else begin
      valid_l4 <= valid_l3;
      if (valid_l3) begin
        line_l4      <= line_l3;
        enc_error_l4 <= enc_error_l3;
        dec_error_l4 <= dec_error_l3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l3) begin
      rec_l4   <= rec_d4;
      cur_l4   <= held.cur;
      bound_l4 <= held.bound;
    end
  end

  // ==========================================================================
  // Bound check and block result
  // ==========================================================================
  logic                       ok_run_q;
  logic                       enc_error_run_q;
  logic                       dec_error_run_q;
  logic                       result_valid_q;
  logic                       result_ok_q;
  logic                       result_enc_error_q;
  logic                       result_dec_error_q;
  latent_vec_t                result_latent_q;
  logic        [LINE_PIX-1:0] pix_ok;
  logic                       line_first;
  logic                       block_ok;
  logic                       block_enc_error;
  logic                       block_dec_error;
  logic                       block_done;
  error_t      [LINE_PIX-1:0] pix_error;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      pix_error[c] = error_t'({1'b0, rec_l4[c]}) - error_t'({1'b0, cur_l4[c]});
      pix_ok[c]    = (pix_error[c] <= error_t'({1'b0, bound_l4}))
                  && (pix_error[c] >= -error_t'({1'b0, bound_l4}));
    end
  end

  assign line_first      = (line_l4 == '0);
  assign block_ok        = (&pix_ok) && (line_first || ok_run_q);
  assign block_enc_error = enc_error_l4 || (!line_first && enc_error_run_q);
  assign block_dec_error = dec_error_l4 || (!line_first && dec_error_run_q);
  assign block_done      = valid_l4 && (line_l4 == LastLine);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_run_q           <= 1'b0;
      enc_error_run_q    <= 1'b0;
      dec_error_run_q    <= 1'b0;
      result_valid_q     <= 1'b0;
      result_ok_q        <= 1'b0;
      result_enc_error_q <= 1'b0;
      result_dec_error_q <= 1'b0;
    end else begin
      if (valid_l4) begin
        ok_run_q        <= block_ok;
        enc_error_run_q <= block_enc_error;
        dec_error_run_q <= block_dec_error;
      end
      result_valid_q <= block_done;
      if (block_done) begin
        result_ok_q        <= block_ok;
        result_enc_error_q <= block_enc_error;
        result_dec_error_q <= block_dec_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      result_latent_q <= latent_l2;
    end
  end

  assign dec_mode_result.valid     = result_valid_q;
  assign dec_mode_result.ok        = result_ok_q;
  assign dec_mode_result.enc_error = result_enc_error_q;
  assign dec_mode_result.dec_error = result_dec_error_q;
  assign dec_mode_result.latent    = result_latent_q;

  // ==========================================================================
  // Reconstructed lines
  // ==========================================================================
  logic      rec_valid;
  rec_line_t rec_in;
  rec_line_t rec_out;

  assign rec_in.line = line_l4;
  assign rec_in.pix  = rec_l4;

  pag_dec_delay #(
      .WIDTH($bits(rec_line_t)),
      .DEPTH(RecDelay)
  ) u_rec (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_l4),
      .data_i (rec_in),
      .valid_o(rec_valid),
      .data_o (rec_out)
  );

  assign dec_mode_rec.valid = rec_valid;
  assign dec_mode_rec.line  = rec_out.line;
  assign dec_mode_rec.pix   = rec_out.pix;

  // ==========================================================================
  // Unused signals
  // ==========================================================================
  // held_valid is read only by the checker
  logic unused_signals;
  assign unused_signals = ^{
    held_valid, mode_dec_line.next, mode_dec_line.line, mode_dec_line.bank, mode_dec_line.diff
  };

endmodule
