// ============================================================================
// bcode_pack_env.sv : bit packer conservation and order environment
// ============================================================================

module bcode_pack_env
  import pag_pkg::*;
  import pag_bcode_pkg::*;
#(
    // 0 proves conservation and the accumulator invariants, which 1 and 2
    // assume. 1 proves where an accepted bit is placed, 2 that a held bit
    // leaves in the right word and bit.
    parameter int PART = 0
) (
    input logic                 clk,
    input logic                 rst_n,
    input seg_t                 seg,
    input logic [    OCC_W-1:0] space,
    input logic                 watch_start,
    input logic [SEG_LEN_W-1:0] watch_index
);

  localparam int BitsCountW = 40;
  localparam int WordsCountW = BitsCountW - 5;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ==========================================================================
  // Segment contract
  // ==========================================================================
  // The coder's segments fit their field, carry no bits above their length
  // and are one word when they end a frame (a_segment_length,
  // a_segment_clean and a_end_segment_word in pag_bcode_assert).
  // Output-buffer space is free.
  always_comb begin
    if (seg.valid) begin
      assume (seg.len <= SEG_LEN_W'(SEG_W));
      assume ((seg.bits >> seg.len) == '0);
      if (seg.ctl.frame_end) assume (seg.len == SEG_LEN_W'(WORD_W));
    end
  end

  // ==========================================================================
  // Packer
  // ==========================================================================
  logic                        accept;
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
  logic   [         ACC_W-1:0] acc;

  pag_bcode_pack #(
      .RAD_HARD(1'b1)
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

  assign acc = u_pack.acc_q;

  // ==========================================================================
  // Accumulator invariants
  // ==========================================================================
  // The fill stays within the accumulator, and every bit below it is zero,
  // since segments are ORed in.
  logic fill_bounded;
  logic acc_clean;

  assign fill_bounded = (fill <= FILL_W'(ACC_W));
  assign acc_clean    = ((acc << fill) == '0);

  if (PART == 0) begin : g_conserve

    // ========================================================================
    // Conservation
    // ========================================================================
    // The counters and invariant of a_pack_conserves in pag_bcode_assert:
    // bits accepted, pads included, equal 32 bits per word written plus the
    // bits held in the accumulator.
    logic [ BitsCountW-1:0] bits_in_q;
    logic [WordsCountW-1:0] words_out_q;
    logic [ BitsCountW-1:0] bits_accounted;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bits_in_q   <= '0;
        words_out_q <= '0;
      end else begin
        if (accept) begin
          bits_in_q <= bits_in_q + BitsCountW'(seg.len) + BitsCountW'(pad_before)
                     + BitsCountW'(pad_after);
        end
        words_out_q <= words_out_q + WordsCountW'(wr.count);
      end
    end

    assign bits_accounted = {words_out_q + WordsCountW'(wr.count), 5'b0} + BitsCountW'(fill);

    always_comb begin
      if (rst_n) begin
        a_pack_conserves : assert (bits_in_q == bits_accounted);
        a_fill_bound : assert (fill_bounded);
        a_acc_clean : assert (acc_clean);
      end
    end

  end else begin : g_watch

    // The invariants proven by part 0
    always_comb begin
      if (rst_n) begin
        assume (fill_bounded);
        assume (acc_clean);
      end
    end

    // ========================================================================
    // One watched bit
    // ========================================================================
    // A bit's place is counted from the top of the accumulator, which words
    // leave from. Part 1 follows any one accepted bit to its place, part 2
    // any one held bit from its place to the written word. With conservation
    // this means that no word is dropped, duplicated or reordered.
    logic [PLACE_W-1:0] leave_bits;

    assign leave_bits = PLACE_W'(words_out) << 5;

    if (PART == 1) begin : g_place

      // Any bit of an accepted segment, behind the words that leave now. The
      // bit is picked by its index from the segment's last bit, which the
      // solver takes about three times faster than the index from its first.
      logic               placed_q;
      logic               placed_value_q;
      logic [PLACE_W-1:0] placed_place_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          placed_q       <= 1'b0;
          placed_value_q <= 1'b0;
          placed_place_q <= '0;
        end else begin
          placed_q <= accept && watch_start && (watch_index < seg.len);
          placed_value_q <= seg.bits[watch_index];
          placed_place_q <= PLACE_W'(fill) - leave_bits + PLACE_W'(pad_before)
                          + PLACE_W'(seg.len) - PLACE_W'(1) - PLACE_W'(watch_index);
        end
      end

      always_comb begin
        if (rst_n && placed_q) begin
          a_bit_placed :
          assert ((placed_place_q < PLACE_W'(fill))
              && (acc[ACC_W-1-int'(placed_place_q)] == placed_value_q));
        end
      end

    end else begin : g_leave

      // any bit held in the accumulator, followed until it is written
      logic               watch_q;
      logic               watch_value_q;
      logic [PLACE_W-1:0] watch_place_q;
      logic               current;
      logic               current_value;
      logic [PLACE_W-1:0] current_place;
      logic               leaving;
      logic               written_q;
      logic               written_value_q;
      logic [PLACE_W-1:0] written_place_q;

      assign current       = watch_q || (watch_start && (PLACE_W'(watch_index) < PLACE_W'(fill)));
      assign current_value = watch_q ? watch_value_q : acc[ACC_W-1-int'(watch_index)];
      assign current_place = watch_q ? watch_place_q : PLACE_W'(watch_index);
      assign leaving       = current && (current_place < leave_bits);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          watch_q         <= 1'b0;
          watch_value_q   <= 1'b0;
          watch_place_q   <= '0;
          written_q       <= 1'b0;
          written_value_q <= 1'b0;
          written_place_q <= '0;
        end else begin
          watch_q         <= current && !leaving;
          watch_value_q   <= current_value;
          watch_place_q   <= current_place - leave_bits;
          written_q       <= leaving;
          written_value_q <= current_value;
          written_place_q <= current_place;
        end
      end

      always_comb begin
        if (rst_n && watch_q) begin
          a_bit_held :
          assert ((watch_place_q < PLACE_W'(fill))
              && (acc[ACC_W-1-int'(watch_place_q)] == watch_value_q));
        end
      end

      // written one cycle after the packer lets it leave
      always_comb begin
        if (rst_n && written_q) begin
          a_bit_written :
          assert ((OUT_COUNT_W'(written_place_q >> 5) < wr.count)
              && (wr.word[written_place_q>>5][WORD_W-1-int'(written_place_q[4:0])]
                  == written_value_q));
        end
      end

    end

  end

endmodule
