// ============================================================================
// bcode_progress_env.sv : packer progress environment with a ready link
// ============================================================================

module bcode_progress_env
  import pag_pkg::*;
  import pag_bcode_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input logic                 clk,
    input logic                 rst_n,
    input seg_t                 seg,
    input logic [    OCC_W-1:0] space,
    input logic                 watch_start,
    input logic [  PLACE_W-1:0] watch_place
);

  // Cycles a segment may be refused, a complete word may wait in the
  // accumulator before its write, and an end-of-frame segment may wait for
  // its frame retirement
  localparam int RefuseMax = 2;
  localparam int WordWaitMax = 2;
  localparam int RetireMax = 4;
  localparam int AgeW = 4;
  localparam int RoomMin = 3 * OB_WR_PORTS;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Segments fit their field (a_segment_length), an end-of-frame segment
  // is a whole padded word or more (a_end_segment_padded), and a refused
  // segment is held, since the coder pipeline stalls. The link is ready
  // and keeps the output buffer at least 12 words from full, which covers
  // the write on the port, the words leaving and one more cycle of them.
  logic seg_held_q;
  seg_t seg_q;
  logic accept;

  always_ff @(posedge clk) begin
    seg_held_q <= rst_n && seg.valid && !accept;
    seg_q      <= seg;
  end

  always_comb begin
    if (seg.valid) assume (seg.len <= SEG_LEN_W'(SEG_W));
    if (seg.valid && seg.ctl.frame_end) begin
      assume (seg.ctl.align && seg.ctl.pad && (seg.len != '0));
    end
    if (seg_held_q) assume (seg == seg_q);
    assume (space >= OCC_W'(RoomMin));
    assume (space <= OCC_W'(OB_DEPTH));
  end

  // ==========================================================================
  // Packer
  // ==========================================================================
  ob_wr_t                      wr;
  logic                        frame_done;
  logic   [         TAG_W-1:0] frame_done_tag;
  logic                        missing_slice;
  logic                        degraded_slice;
  logic                        tmr_error;
  logic   [        FILL_W-1:0] fill;
  logic   [   OUT_COUNT_W-1:0] words_out;
  logic   [        FILL_W-1:0] pad_before;
  logic   [        FILL_W-1:0] pad_after;
  logic   [ACC_WORD_IDX_W-1:0] end_ahead;
  logic                        end_pending;
  logic                        done_busy;

  pag_bcode_pack #(
      .RAD_HARD(RAD_HARD)
  ) u_pack (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_tmr_n               ({3{rst_n}}),
      .concat_pack_seg         (seg),
      .pack_accept             (accept),
      .bcode_link_wr           (wr),
      .link_bcode_space        (space),
      .bcode_seq_frame_done    (frame_done),
      .bcode_seq_frame_done_tag(frame_done_tag),
      .pack_missing_slice      (missing_slice),
      .pack_degraded_slice     (degraded_slice),
      .pack_tmr_error          (tmr_error),
      .pack_fill               (fill),
      .pack_words_out          (words_out),
      .pack_pad_before         (pad_before),
      .pack_pad_after          (pad_after),
      .pack_end_ahead          (end_ahead),
      .pack_end_pending        (end_pending),
      .pack_done_busy          (done_busy)
  );

  // The fill bound proven by bcode_pack.sby
  always_comb begin
    if (rst_n) assume (fill <= FILL_W'(ACC_W));
  end

  // ==========================================================================
  // Segment acceptance
  // ==========================================================================
  logic [AgeW-1:0] refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !seg.valid || accept) refused_q <= '0;
    else refused_q <= refused_q + AgeW'(1);
  end

  // ==========================================================================
  // One complete word to its write
  // ==========================================================================
  // Any place in a complete word of the accumulator, followed as words
  // leave above it until the word is written one cycle after it leaves.
  logic [PLACE_W-1:0] leave_bits;
  logic               watch_q;
  logic [PLACE_W-1:0] place_q;
  logic [   AgeW-1:0] word_age_q;
  logic               current;
  logic [PLACE_W-1:0] current_place;
  logic               leaving;

  assign leave_bits    = PLACE_W'(words_out) << 5;
  assign current       = watch_q || (watch_start && (watch_place < (PLACE_W'(fill) & ~PLACE_W'(31))));
  assign current_place = watch_q ? place_q : watch_place;
  assign leaving       = current && (current_place < leave_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q    <= 1'b0;
      place_q    <= '0;
      word_age_q <= '0;
    end else begin
      watch_q    <= current && !leaving;
      place_q    <= current_place - leave_bits;
      word_age_q <= (current && !leaving) ? (watch_q ? word_age_q + AgeW'(1) : AgeW'(1)) : '0;
    end
  end

  // ==========================================================================
  // End-of-frame segment to frame retirement
  // ==========================================================================
  // Any one frame is followed. Frames retire in order, so the frames
  // accepted ahead of it are counted down first.
  logic [     2:0] open_q;
  logic            end_accept;
  logic            retiring_q;
  logic [     2:0] ahead_q;
  logic [AgeW-1:0] retire_age_q;

  assign end_accept = accept && seg.ctl.frame_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= '0;
      retiring_q   <= 1'b0;
      ahead_q      <= '0;
      retire_age_q <= '0;
    end else begin
      open_q <= open_q + 3'(end_accept) - 3'(frame_done);
      if (!retiring_q) begin
        if (end_accept && watch_start) begin
          retiring_q   <= 1'b1;
          ahead_q      <= open_q - 3'(frame_done);
          retire_age_q <= AgeW'(1);
        end
      end else if (frame_done && (ahead_q == '0)) begin
        retiring_q   <= 1'b0;
        retire_age_q <= '0;
      end else begin
        ahead_q      <= ahead_q - 3'(frame_done);
        retire_age_q <= retire_age_q + AgeW'(1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_refuse_bound : assert (refused_q <= AgeW'(RefuseMax));
      a_word_bound : assert (word_age_q <= AgeW'(WordWaitMax));
      a_retire_bound : assert (!retiring_q || (retire_age_q <= AgeW'(RetireMax)));
    end
  end

endmodule
