// ============================================================================
// pag_dec.sv : LATENT decoder, reconstruction and bound check
// ============================================================================

module pag_dec
  import pag_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  latent_line_t         mode_dec_line,
    input  latent_set_t          enc_dec_set,
    input  wbank_t         [1:0] wstore_core_bank,
    output latent_result_t       dec_mode_result,
    output latent_rec_t          dec_mode_rec
);

  localparam int GroupLat = 8;
  localparam int NumGroups = NUM_LATENTS / GroupLat;
  localparam int ProductW = LATENT_W + WEIGHT_W;
  localparam int GroupW = ProductW + $clog2(GroupLat);
  localparam int SumW = ProductW + $clog2(NUM_LATENTS);
  localparam int ColW = $clog2(LINE_PIX);
  localparam int RecSumW = IDX_W + 2;
  localparam logic [LINE_IDX_W-1:0] LastLine = LINE_IDX_W'(BLK_DIM - 1);

  // Line r enters the multipliers' weight stage in cycle A+LAT_LATENTS+r and
  // meets its reference three stages later.
  localparam int RefStage = 3;
  localparam int LineDelay = LAT_LATENTS + RefStage - LAT_ENC_IN;
  localparam int RecDelay = LAT_LATENT_REC - (LAT_LATENTS + RefStage + 1);

  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [LATENT_W-1:0] latent_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [GroupW-1:0] group_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [RES_W-1:0] error_t;
  typedef logic signed [RecSumW-1:0] rec_sum_t;
  typedef weight_t [NUM_LATENTS-1:0][LINE_PIX-1:0] line_weight_t;  // [k][c]

  typedef struct packed {
    logic [BOUND_W-1:0] bound;
    line_t              cur;
    line_t              ref_pix;
  } held_line_t;

  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    line_t                 pix;
  } rec_line_t;

  // rounding constant 2^(t-1), 0 for t = 0
  function automatic sum_t half_step(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : sum_t'(1) <<< (shift - SHIFT_W'(1));
  endfunction

  // The clamp to 0..767 below sends every error past +1023 to 767 and every
  // error below -1024 to 0 for any 10-bit reference, so the error is
  // saturated to 11 bits first without changing a reconstructed index.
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
      .DEPTH(LineDelay)
  ) u_held (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(mode_dec_line.valid),
      .data_i (held_in),
      .valid_o(held_valid),
      .data_o (held)
  );

  // ==========================================================================
  // Line sequence
  // ==========================================================================
  // The latents start the block's eight lines in consecutive cycles
  logic                         seq_run_q;
  logic        [LINE_IDX_W-1:0] seq_line_q;
  logic                         seq_bank_q;
  latent_vec_t                  latent_q;
  logic                         seq_valid;
  logic        [LINE_IDX_W-1:0] seq_line;
  logic                         seq_bank;

  assign seq_valid = enc_dec_set.valid || seq_run_q;
  assign seq_line  = enc_dec_set.valid ? '0 : seq_line_q;
  assign seq_bank  = enc_dec_set.valid ? enc_dec_set.bank : seq_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run_q  <= 1'b0;
      seq_line_q <= '0;
      seq_bank_q <= 1'b0;
    end else begin
      if (seq_valid) begin
        seq_run_q  <= (seq_line != LastLine);
        seq_line_q <= seq_line + LINE_IDX_W'(1);
        seq_bank_q <= seq_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enc_dec_set.valid) begin
      latent_q <= enc_dec_set.latent;
    end
  end

  // ==========================================================================
  // Stage 1: the line's weights
  // ==========================================================================
  logic                          valid_s1;
  logic         [LINE_IDX_W-1:0] line_s1;
  logic         [   SHIFT_W-1:0] shift_s1;
  line_weight_t                  weight_s1;
  line_weight_t                  weight_d1;
  wbank_t                        line_bank;

  assign line_bank = wstore_core_bank[seq_bank];

  always_comb begin
    for (int k = 0; k < NUM_LATENTS; k++) begin
      for (int c = 0; c < LINE_PIX; c++) begin
        weight_d1[k][c] = line_bank.weight[k][{seq_line, ColW'(c)}];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      line_s1  <= '0;
    end else begin
      valid_s1 <= seq_valid;
      if (seq_valid) begin
        line_s1 <= seq_line;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_valid) begin
      shift_s1  <= line_bank.dec_shift;
      weight_s1 <= weight_d1;
    end
  end

  // ==========================================================================
  // Stage 2: products, summed in groups of latents
  // ==========================================================================
  logic                                        valid_s2;
  logic        [LINE_IDX_W-1:0]                line_s2;
  logic        [   SHIFT_W-1:0]                shift_s2;
  group_t      [  LINE_PIX-1:0][NumGroups-1:0] group_s2;
  latent_vec_t                                 latent_s2;
  group_t      [  LINE_PIX-1:0][NumGroups-1:0] group_d2;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_d2[c][g] = '0;
        for (int j = 0; j < GroupLat; j++) begin
          group_d2[c][g] += GroupW'(product_t'(latent_t'(latent_q[g*GroupLat+j]))
                                    * product_t'(weight_s1[g*GroupLat+j][c]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      line_s2  <= '0;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        line_s2 <= line_s1;
      end
    end
  end

  // The next block's latents may arrive in the cycle after line 7 leaves
  // this stage, so the result takes its copy here.
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      shift_s2 <= shift_s1;
      group_s2 <= group_d2;
    end
    if (valid_s1 && (line_s1 == LastLine)) begin
      latent_s2 <= latent_q;
    end
  end

  // ==========================================================================
  // Stage 3: pixel sums with rounding
  // ==========================================================================
  logic                  valid_s3;
  logic [LINE_IDX_W-1:0] line_s3;
  logic [   SHIFT_W-1:0] shift_s3;
  sum_t [  LINE_PIX-1:0] sum_s3;
  sum_t [  LINE_PIX-1:0] sum_d3;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      sum_d3[c] = half_step(shift_s2);
      for (int g = 0; g < NumGroups; g++) begin
        sum_d3[c] += SumW'(group_s2[c][g]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      line_s3  <= '0;
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        line_s3 <= line_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      shift_s3 <= shift_s2;
      sum_s3   <= sum_d3;
    end
  end

  // ==========================================================================
  // Stage 4: reconstruction
  // ==========================================================================
  logic                   valid_s4;
  logic  [LINE_IDX_W-1:0] line_s4;
  line_t                  rec_s4;
  line_t                  cur_s4;
  logic  [   BOUND_W-1:0] bound_s4;
  line_t                  rec_d4;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      rec_d4[c] = clamp_index(
          rec_sum_t'({1'b0, held.ref_pix[c]}) + rec_sum_t'(sat_error(sum_s3[c] >>> shift_s3)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      line_s4  <= '0;
    end else begin
      valid_s4 <= valid_s3;
      if (valid_s3) begin
        line_s4 <= line_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      rec_s4   <= rec_d4;
      cur_s4   <= held.cur;
      bound_s4 <= held.bound;
    end
  end

  // ==========================================================================
  // Stage 5: bound check and block result
  // ==========================================================================
  logic                       ok_run_q;
  logic                       result_valid_q;
  logic                       result_ok_q;
  latent_vec_t                result_latent_q;
  logic        [LINE_PIX-1:0] pix_ok;
  logic                       line_ok;
  logic                       block_ok;
  logic                       block_done;
  error_t      [LINE_PIX-1:0] pix_error;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      pix_error[c] = error_t'({1'b0, rec_s4[c]}) - error_t'({1'b0, cur_s4[c]});
      pix_ok[c]    = (pix_error[c] <= error_t'({1'b0, bound_s4}))
                  && (pix_error[c] >= -error_t'({1'b0, bound_s4}));
    end
  end

  assign line_ok    = &pix_ok;
  assign block_ok   = line_ok && ((line_s4 == '0) || ok_run_q);
  assign block_done = valid_s4 && (line_s4 == LastLine);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_run_q       <= 1'b0;
      result_valid_q <= 1'b0;
      result_ok_q    <= 1'b0;
    end else begin
      if (valid_s4) begin
        ok_run_q <= block_ok;
      end
      result_valid_q <= block_done;
      if (block_done) begin
        result_ok_q <= block_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      result_latent_q <= latent_s2;
    end
  end

  assign dec_mode_result.valid  = result_valid_q;
  assign dec_mode_result.ok     = result_ok_q;
  assign dec_mode_result.latent = result_latent_q;

  // ==========================================================================
  // Reconstructed lines
  // ==========================================================================
  logic      rec_valid;
  rec_line_t rec_in;
  rec_line_t rec_out;

  assign rec_in.line = line_s4;
  assign rec_in.pix  = rec_s4;

  pag_dec_delay #(
      .WIDTH($bits(rec_line_t)),
      .DEPTH(RecDelay)
  ) u_rec (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_s4),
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
    held_valid,
    mode_dec_line.line,
    mode_dec_line.bank,
    mode_dec_line.diff,
    line_bank.shift,
    line_bank.set_id
  };

endmodule
