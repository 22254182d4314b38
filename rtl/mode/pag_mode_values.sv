// ============================================================================
// pag_mode_values.sv : RAW and INTRA values of one block line
// ============================================================================

module pag_mode_values
  import pag_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         valid_i,
    input  logic        [LINE_IDX_W-1:0] line_i,
    input  logic        [   LEVEL_W-1:0] level_i,
    input  line_t                        cur_i,
    input  line_t                        ref_i,
    output logic                         valid_o,
    output logic        [LINE_IDX_W-1:0] line_o,
    output logic        [   LEVEL_W-1:0] level_o,
    output value_line_t                  raw_o,
    output value_line_t                  intra_o,
    output line_t                        quant_o,
    output line_t                        ref_o
);

  localparam int RoundW = RES_W + 1;

  typedef logic signed [RES_W-1:0] diff_t;
  typedef logic signed [RoundW-1:0] round_t;
  typedef logic [RES_W-1:0] cur_round_t;

  // rounding constant 2^(L-1), 0 at level 0
  function automatic logic [IDX_W-1:0] half_step(input logic [LEVEL_W-1:0] level);
    return (level == '0) ? '0 : IDX_W'(1) << (level - LEVEL_W'(1));
  endfunction

  // ==========================================================================
  // Stage 1: residual and rounded index
  // ==========================================================================
  logic                        valid_s1;
  logic       [LINE_IDX_W-1:0] line_s1;
  logic       [   LEVEL_W-1:0] level_s1;
  diff_t      [  LINE_PIX-1:0] diff_s1;
  cur_round_t [  LINE_PIX-1:0] cur_round_s1;
  line_t                       ref_s1;
  diff_t      [  LINE_PIX-1:0] diff_d1;
  cur_round_t [  LINE_PIX-1:0] cur_round_d1;
  logic       [     IDX_W-1:0] half_in;

  assign half_in = half_step(level_i);

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      diff_d1[c]      = diff_t'({1'b0, cur_i[c]}) - diff_t'({1'b0, ref_i[c]});
      cur_round_d1[c] = cur_round_t'(cur_i[c]) + cur_round_t'(half_in);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      line_s1  <= '0;
      level_s1 <= '0;
    end else begin
      valid_s1 <= valid_i;
      if (valid_i) begin
        line_s1  <= line_i;
        level_s1 <= level_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      diff_s1      <= diff_d1;
      cur_round_s1 <= cur_round_d1;
      ref_s1       <= ref_i;
    end
  end

  // ==========================================================================
  // Stage 2: rounded residual and quantized index
  // ==========================================================================
  logic                    valid_s2;
  logic   [LINE_IDX_W-1:0] line_s2;
  logic   [   LEVEL_W-1:0] level_s2;
  round_t [  LINE_PIX-1:0] diff_round_s2;
  line_t                   quant_s2;
  line_t                   ref_s2;
  round_t [  LINE_PIX-1:0] diff_round_d2;
  line_t                   quant_d2;
  logic   [     IDX_W-1:0] half_s1;

  assign half_s1 = half_step(level_s1);

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      diff_round_d2[c] = round_t'(diff_s1[c]) + round_t'({1'b0, half_s1});
      quant_d2[c]      = IDX_W'(cur_round_s1[c] >> level_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      line_s2  <= '0;
      level_s2 <= '0;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        line_s2  <= line_s1;
        level_s2 <= level_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      diff_round_s2 <= diff_round_d2;
      quant_s2      <= quant_d2;
      ref_s2        <= ref_s1;
    end
  end

  // ==========================================================================
  // Stage 3: RAW values and INTRA prediction
  // ==========================================================================
  logic                         valid_s3;
  logic        [LINE_IDX_W-1:0] line_s3;
  logic        [   LEVEL_W-1:0] level_s3;
  value_line_t                  raw_s3;
  value_line_t                  intra_s3;
  line_t                        quant_s3;
  line_t                        ref_s3;
  value_line_t                  raw_d3;
  value_line_t                  intra_d3;
  logic        [     IDX_W-1:0] quant_above_q;

  // Lines of a block arrive in consecutive cycles, so the first pixel of the
  // previous line is the one that passed this stage a cycle earlier.
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      quant_above_q <= quant_s2[0];
    end
  end

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      raw_d3[c] = RES_W'(diff_round_s2[c] >>> level_s2);
    end
    if (line_s2 == '0) begin
      intra_d3[0] = RES_W'(quant_s2[0]);
    end else begin
      intra_d3[0] = RES_W'(quant_s2[0]) - RES_W'(quant_above_q);
    end
    for (int c = 1; c < LINE_PIX; c++) begin
      intra_d3[c] = RES_W'(quant_s2[c]) - RES_W'(quant_s2[c-1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      line_s3  <= '0;
      level_s3 <= '0;
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        line_s3  <= line_s2;
        level_s3 <= level_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      raw_s3   <= raw_d3;
      intra_s3 <= intra_d3;
      quant_s3 <= quant_s2;
      ref_s3   <= ref_s2;
    end
  end

  assign valid_o = valid_s3;
  assign line_o  = line_s3;
  assign level_o = level_s3;
  assign raw_o   = raw_s3;
  assign intra_o = intra_s3;
  assign quant_o = quant_s3;
  assign ref_o   = ref_s3;

endmodule
