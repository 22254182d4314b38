// ============================================================================
// pag_mode_decide.sv : block mode from bit counts and forcing causes
// ============================================================================

module pag_mode_decide
  import pag_pkg::*;
  import pag_mode_pkg::*;
#(
    parameter bit LATENT = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     capture_i,
    input  logic  [BLOCK_BITS_W-1:0] raw_pairs_i,
    input  logic  [BLOCK_BITS_W-1:0] intra_pairs_i,
    input  logic                     skip_ok_i,
    input  logic  [     BLK_DIM-1:0] zeroed_i,
    input  logic                     ded_i,
    input  logic                     poison_i,
    input  logic                     abort_skip_i,
    input  logic                     owed_i,
    input  logic  [     BLK_DIM-1:0] bad_rows_i,
    output mode_e                    mode_o,
    output logic  [     BLK_DIM-1:0] subst_lines_o,
    output logic                     forced_o,
    output logic  [BLOCK_BITS_W-1:0] bits_o
);

  typedef logic [BLOCK_BITS_W-1:0] block_bits_t;
  typedef logic [SCALED_W-1:0] scaled_t;

  // ==========================================================================
  // Stage 1: block totals and forcing causes
  // ==========================================================================
  logic                      capture_s1;
  block_bits_t               raw_bits_s1;
  block_bits_t               intra_bits_s1;
  logic                      skip_ok_s1;
  logic        [BLK_DIM-1:0] zeroed_s1;
  logic                      forced_s1;
  logic                      abort_skip_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_s1 <= 1'b0;
    end else begin
      capture_s1 <= capture_i;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_i) begin
      raw_bits_s1   <= raw_pairs_i + block_bits_t'(MODE_WORD_BITS);
      intra_bits_s1 <= intra_pairs_i + block_bits_t'(MODE_WORD_BITS);
      skip_ok_s1    <= skip_ok_i;
      zeroed_s1     <= zeroed_i;
      forced_s1     <= owed_i || (bad_rows_i != '0) || (zeroed_i != '0) || ded_i || poison_i;
      abort_skip_s1 <= abort_skip_i;
    end
  end

  // ==========================================================================
  // Stage 2: weighted costs
  // ==========================================================================
  // Both weights have at most three bits set, so these are shifts and adds
  logic                  capture_s2;
  scaled_t               raw_scaled_s2;
  scaled_t               intra_scaled_s2;
  logic                  skip_ok_s2;
  logic    [BLK_DIM-1:0] zeroed_s2;
  logic                  forced_s2;
  logic                  abort_skip_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_s2 <= 1'b0;
    end else begin
      capture_s2 <= capture_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_s1) begin
      raw_scaled_s2   <= scaled_t'(raw_bits_s1) * scaled_t'(RAW_WEIGHT);
      intra_scaled_s2 <= scaled_t'(intra_bits_s1) * scaled_t'(INTRA_WEIGHT);
      skip_ok_s2      <= skip_ok_s1;
      zeroed_s2       <= zeroed_s1;
      forced_s2       <= forced_s1;
      abort_skip_s2   <= abort_skip_s1;
    end
  end

  // ==========================================================================
  // Stage 3: INTRA against RAW, ties to INTRA
  // ==========================================================================
  logic               capture_s3;
  logic               intra_wins_s3;
  logic               skip_ok_s3;
  logic [BLK_DIM-1:0] zeroed_s3;
  logic               forced_s3;
  logic               abort_skip_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_s3 <= 1'b0;
    end else begin
      capture_s3 <= capture_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_s2) begin
      intra_wins_s3 <= (intra_scaled_s2 <= raw_scaled_s2);
      skip_ok_s3    <= skip_ok_s2;
      zeroed_s3     <= zeroed_s2;
      forced_s3     <= forced_s2;
      abort_skip_s3 <= abort_skip_s2;
    end
  end

  // ==========================================================================
  // Stage 4: mode
  // ==========================================================================
  mode_e               mode_s4;
  logic  [BLK_DIM-1:0] subst_lines_s4;
  logic                forced_s4;
  mode_e               mode_d;

  always_comb begin
    if (abort_skip_s3) begin
      mode_d = MODE_SKIP;
    end else if (forced_s3) begin
      mode_d = (zeroed_s3 != '0) ? MODE_SUBST : MODE_INTRA;
    end else if (skip_ok_s3) begin
      mode_d = MODE_SKIP;
    end else if (intra_wins_s3) begin
      mode_d = MODE_INTRA;
    end else begin
      mode_d = MODE_RAW;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_s4        <= MODE_SKIP;
      subst_lines_s4 <= '0;
      forced_s4      <= 1'b0;
    end else if (capture_s3) begin
      mode_s4        <= mode_d;
      subst_lines_s4 <= (mode_d == MODE_SUBST) ? zeroed_s3 : '0;
      forced_s4      <= forced_s3 && !abort_skip_s3;
    end
  end

  assign mode_o        = mode_s4;
  assign subst_lines_o = subst_lines_s4;
  assign forced_o      = forced_s4;

  // ==========================================================================
  // Winner's bit count, for the LATENT comparison
  // ==========================================================================
  if (LATENT) begin : g_bits
    block_bits_t raw_bits_s2;
    block_bits_t intra_bits_s2;
    block_bits_t raw_bits_s3;
    block_bits_t intra_bits_s3;
    block_bits_t bits_s4;

    always_ff @(posedge clk) begin
      if (capture_s1) begin
        raw_bits_s2   <= raw_bits_s1;
        intra_bits_s2 <= intra_bits_s1;
      end
      if (capture_s2) begin
        raw_bits_s3   <= raw_bits_s2;
        intra_bits_s3 <= intra_bits_s2;
      end
      if (capture_s3) begin
        bits_s4 <= intra_wins_s3 ? intra_bits_s3 : raw_bits_s3;
      end
    end

    assign bits_o = bits_s4;
  end else begin : g_no_bits
    assign bits_o = '0;
  end

endmodule
