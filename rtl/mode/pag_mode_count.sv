// ============================================================================
// pag_mode_count.sv : exact RAW and INTRA bit counts per block
// ============================================================================

module pag_mode_count
  import pag_pkg::*;
  import pag_mode_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  line_tag_t                      tag_i,
    input  value_line_t                    raw_i,
    input  value_line_t                    intra_i,
    output logic                           done_o,
    output logic        [BLOCK_BITS_W-1:0] raw_bits_o,
    output logic        [BLOCK_BITS_W-1:0] intra_bits_o,
    output logic                           skip_ok_o,
    output logic        [     BLK_DIM-1:0] zeroed_o,
    output logic                           ded_o,
    output logic                           poison_o
);

  typedef logic [PAIR_LEN_W-1:0] pair_len_t;
  typedef logic [LINE_BITS_W-1:0] line_bits_t;
  typedef logic [BLOCK_BITS_W-1:0] block_bits_t;

  // ==========================================================================
  // Pair lengths
  // ==========================================================================
  line_tag_t                      tag_s1;
  pair_len_t [PAIRS_PER_LINE-1:0] raw_len_s1;
  pair_len_t [PAIRS_PER_LINE-1:0] intra_len_s1;
  pair_len_t [PAIRS_PER_LINE-1:0] raw_len_d;
  pair_len_t [PAIRS_PER_LINE-1:0] intra_len_d;

  always_comb begin
    for (int p = 0; p < PAIRS_PER_LINE; p++) begin
      raw_len_d[p]   = pair_len(value_t'(raw_i[2*p]), value_t'(raw_i[2*p+1]));
      intra_len_d[p] = pair_len(value_t'(intra_i[2*p]), value_t'(intra_i[2*p+1]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1 <= '0;
    end else begin
      tag_s1 <= tag_i;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_i.valid) begin
      raw_len_s1   <= raw_len_d;
      intra_len_s1 <= intra_len_d;
    end
  end

  // ==========================================================================
  // Line sums
  // ==========================================================================
  line_tag_t  tag_s2;
  line_bits_t raw_line_s2;
  line_bits_t intra_line_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s2 <= '0;
    end else begin
      tag_s2 <= tag_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s1.valid) begin
      raw_line_s2 <= line_bits_t'(raw_len_s1[0]) + line_bits_t'(raw_len_s1[1])
                   + line_bits_t'(raw_len_s1[2]) + line_bits_t'(raw_len_s1[3]);
      intra_line_s2 <= line_bits_t'(intra_len_s1[0]) + line_bits_t'(intra_len_s1[1])
                     + line_bits_t'(intra_len_s1[2]) + line_bits_t'(intra_len_s1[3]);
    end
  end

  // ==========================================================================
  // Block accumulation
  // ==========================================================================
  logic                      done_s3;
  block_bits_t               raw_bits_s3;
  block_bits_t               intra_bits_s3;
  logic                      skip_ok_s3;
  logic        [BLK_DIM-1:0] zeroed_s3;
  logic                      ded_s3;
  logic                      poison_s3;
  logic                      first_line;

  assign first_line = (tag_s2.line == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s3 <= 1'b0;
    end else begin
      done_s3 <= tag_s2.valid && (tag_s2.line == LINE_IDX_W'(BLK_DIM - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s2.valid) begin
      if (first_line) begin
        raw_bits_s3   <= block_bits_t'(raw_line_s2);
        intra_bits_s3 <= block_bits_t'(intra_line_s2);
        skip_ok_s3    <= tag_s2.skip_ok;
        zeroed_s3     <= BLK_DIM'(tag_s2.zeroed);
        ded_s3        <= tag_s2.ded;
        poison_s3     <= tag_s2.poison;  // valid with line 0 only
      end else begin
        raw_bits_s3            <= raw_bits_s3 + block_bits_t'(raw_line_s2);
        intra_bits_s3          <= intra_bits_s3 + block_bits_t'(intra_line_s2);
        skip_ok_s3             <= skip_ok_s3 && tag_s2.skip_ok;
        zeroed_s3[tag_s2.line] <= tag_s2.zeroed;
        ded_s3                 <= ded_s3 || tag_s2.ded;
      end
    end
  end

  assign done_o       = done_s3;
  assign raw_bits_o   = raw_bits_s3;
  assign intra_bits_o = intra_bits_s3;
  assign skip_ok_o    = skip_ok_s3;
  assign zeroed_o     = zeroed_s3;
  assign ded_o        = ded_s3;
  assign poison_o     = poison_s3;

endmodule
