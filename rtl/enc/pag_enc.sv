// ============================================================================
// pag_enc.sv : LATENT encoder, sixteen latents per block
// ============================================================================

module pag_enc
  import pag_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  latent_line_t       mode_enc_line,
    input  wbank_t       [1:0] wstore_core_bank,
    output latent_set_t        enc_dec_set
);

  localparam int GroupPix = 4;
  localparam int NumGroups = LINE_PIX / GroupPix;
  localparam int ProductW = RES_W + WEIGHT_W;
  localparam int GroupW = ProductW + $clog2(GroupPix);
  localparam int AccW = ProductW + $clog2(BLOCK_PIX);
  localparam int ColW = $clog2(LINE_PIX);
  localparam logic [LINE_IDX_W-1:0] LastLine = LINE_IDX_W'(BLK_DIM - 1);

  typedef logic signed [RES_W-1:0] diff_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [GroupW-1:0] group_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [LATENT_W-1:0] latent_t;
  typedef weight_t [NUM_LATENTS-1:0][LINE_PIX-1:0] line_weight_t;  // [k][c]
  typedef logic [NUM_LATENTS-1:0][SHIFT_W-1:0] shift_vec_t;

  // rounding constant 2^(s-1), 0 for s = 0
  function automatic acc_t half_step(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : acc_t'(1) <<< (shift - SHIFT_W'(1));
  endfunction

  function automatic latent_t sat_latent(input acc_t value);
    if (value > acc_t'(127)) begin
      return latent_t'(127);
    end else if (value < -acc_t'(128)) begin
      return latent_t'(-128);
    end else begin
      return latent_t'(value);
    end
  endfunction

  // ==========================================================================
  // Stage 1: residuals and the line's weights
  // ==========================================================================
  logic                          valid_s1;
  logic         [LINE_IDX_W-1:0] line_s1;
  logic                          bank_s1;
  diff_t        [  LINE_PIX-1:0] diff_s1;
  line_weight_t                  weight_s1;
  shift_vec_t                    shift_s1;
  line_weight_t                  weight_d1;
  wbank_t                        line_bank;
  logic                          first_in;

  assign line_bank = wstore_core_bank[mode_enc_line.bank];
  assign first_in  = mode_enc_line.valid && (mode_enc_line.line == '0);

  always_comb begin
    for (int k = 0; k < NUM_LATENTS; k++) begin
      for (int c = 0; c < LINE_PIX; c++) begin
        weight_d1[k][c] = line_bank.weight[k][{mode_enc_line.line, ColW'(c)}];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      line_s1  <= '0;
      bank_s1  <= 1'b0;
    end else begin
      valid_s1 <= mode_enc_line.valid;
      if (mode_enc_line.valid) begin
        line_s1 <= mode_enc_line.line;
        bank_s1 <= mode_enc_line.bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mode_enc_line.valid) begin
      diff_s1   <= mode_enc_line.diff;
      weight_s1 <= weight_d1;
    end
    if (first_in) begin
      shift_s1 <= line_bank.shift;
    end
  end

  // ==========================================================================
  // Stage 2: products, summed in groups of pixels
  // ==========================================================================
  logic                                    valid_s2;
  logic   [ LINE_IDX_W-1:0]                line_s2;
  logic                                    bank_s2;
  group_t [NUM_LATENTS-1:0][NumGroups-1:0] group_s2;
  group_t [NUM_LATENTS-1:0][NumGroups-1:0] group_d2;

  always_comb begin
    for (int k = 0; k < NUM_LATENTS; k++) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_d2[k][g] = '0;
        for (int p = 0; p < GroupPix; p++) begin
          group_d2[k][g] += GroupW'(product_t'(diff_s1[g*GroupPix+p])
                                    * product_t'(weight_s1[k][g*GroupPix+p]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      line_s2  <= '0;
      bank_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        line_s2 <= line_s1;
        bank_s2 <= bank_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      group_s2 <= group_d2;
    end
  end

  // ==========================================================================
  // Stage 3: block accumulation
  // ==========================================================================
  // The accumulator starts from the rounding constant, so the last stage only
  // shifts. shift_s1 still holds this block's shifts when line 0 gets here,
  // because the next block's line 0 is at least eight cycles behind.
  logic                         valid_s3;
  logic       [ LINE_IDX_W-1:0] line_s3;
  logic                         bank_s3;
  acc_t       [NUM_LATENTS-1:0] acc_s3;
  shift_vec_t                   shift_s3;
  acc_t       [NUM_LATENTS-1:0] acc_d3;

  always_comb begin
    for (int k = 0; k < NUM_LATENTS; k++) begin
      acc_d3[k] = (line_s2 == '0) ? half_step(shift_s1[k]) : acc_s3[k];
      for (int g = 0; g < NumGroups; g++) begin
        acc_d3[k] += AccW'(group_s2[k][g]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      line_s3  <= '0;
      bank_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        line_s3 <= line_s2;
        bank_s3 <= bank_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      acc_s3 <= acc_d3;
    end
    if (valid_s2 && (line_s2 == '0)) begin
      shift_s3 <= shift_s1;
    end
  end

  // ==========================================================================
  // Stage 4: shift and saturation
  // ==========================================================================
  logic        set_valid_q;
  logic        set_bank_q;
  latent_vec_t set_latent_q;
  latent_vec_t set_latent_d;
  logic        block_done;

  assign block_done = valid_s3 && (line_s3 == LastLine);

  always_comb begin
    for (int k = 0; k < NUM_LATENTS; k++) begin
      set_latent_d[k] = sat_latent(acc_s3[k] >>> shift_s3[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_q <= 1'b0;
      set_bank_q  <= 1'b0;
    end else begin
      set_valid_q <= block_done;
      if (block_done) begin
        set_bank_q <= bank_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      set_latent_q <= set_latent_d;
    end
  end

  assign enc_dec_set.valid  = set_valid_q;
  assign enc_dec_set.bank   = set_bank_q;
  assign enc_dec_set.latent = set_latent_q;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{
    mode_enc_line.bound,
    mode_enc_line.cur,
    mode_enc_line.ref_pix,
    line_bank.dec_shift,
    line_bank.set_id
  };

endmodule
