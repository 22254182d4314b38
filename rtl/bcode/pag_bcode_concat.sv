// ============================================================================
// pag_bcode_concat.sv : joins the codes of one beat into a segment
// ============================================================================

module pag_bcode_concat
  import pag_pkg::*;
  import pag_bcode_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   advance,
    input  pairs_t words_concat_pairs,
    output seg_t   concat_pack_seg
);

  localparam int HalfW = 2 * PAIR_W;
  localparam int HalfLenW = PAIR_LEN_W + 1;

  // ==========================================================================
  // Stage 4: the four pair codes of the line
  // ==========================================================================
  pairs_t                pairs;
  logic   [   HalfW-1:0] front_half;
  logic   [   HalfW-1:0] back_half;
  logic   [HalfLenW-1:0] front_len;
  logic   [HalfLenW-1:0] back_len;
  body_t                 body_d;
  body_t                 body_q;

  assign pairs      = words_concat_pairs;
  assign front_half = (HalfW'(pairs.pair[0]) << pairs.pair_len[1]) | HalfW'(pairs.pair[1]);
  assign back_half  = (HalfW'(pairs.pair[2]) << pairs.pair_len[3]) | HalfW'(pairs.pair[3]);
  assign front_len  = HalfLenW'(pairs.pair_len[0]) + HalfLenW'(pairs.pair_len[1]);
  assign back_len   = HalfLenW'(pairs.pair_len[2]) + HalfLenW'(pairs.pair_len[3]);

  always_comb begin
    body_d            = '0;
    body_d.valid      = pairs.valid;
    body_d.ctl        = pairs.ctl;
    body_d.prefix     = pairs.prefix;
    body_d.prefix_len = pairs.prefix_len;
    body_d.body       = (BODY_W'(front_half) << back_len) | BODY_W'(back_half);
    body_d.body_len   = BODY_LEN_W'(front_len) + BODY_LEN_W'(back_len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_q <= '0;
    end else if (advance) begin
      body_q <= body_d;
    end
  end

  // ==========================================================================
  // Stage 5: prefix ahead of the line
  // ==========================================================================
  seg_t seg_d;

  always_comb begin
    seg_d       = '0;
    seg_d.valid = body_q.valid;
    seg_d.ctl   = body_q.ctl;
    seg_d.bits  = (SEG_W'(body_q.prefix) << body_q.body_len) | SEG_W'(body_q.body);
    seg_d.len   = SEG_LEN_W'(body_q.prefix_len) + SEG_LEN_W'(body_q.body_len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      concat_pack_seg <= '0;
    end else if (advance) begin
      concat_pack_seg <= seg_d;
    end
  end

endmodule
