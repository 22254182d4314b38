// ============================================================================
// pag_bcode_pack.sv : bit accumulator and output-buffer writes
// ============================================================================

module pag_bcode_pack
  import pag_pkg::*;
  import pag_bcode_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic   [               2:0] rst_tmr_n,
    // segment in
    input  seg_t                        concat_pack_seg,
    output logic                        pack_accept,
    // output buffer
    output ob_wr_t                      bcode_link_wr,
    input  logic   [         OCC_W-1:0] link_bcode_space,
    // frame retirement and events
    output logic                        bcode_seq_frame_done,
    output logic   [         TAG_W-1:0] bcode_seq_frame_done_tag,
    output logic                        pack_frame_flagged,
    output logic                        pack_missing_slice,
    output logic                        pack_degraded_slice,
    output logic                        pack_tmr_error,
    // state for the checker
    output logic   [        FILL_W-1:0] pack_fill,
    output logic   [   OUT_COUNT_W-1:0] pack_words_out,
    output logic   [        FILL_W-1:0] pack_pad_before,
    output logic   [        FILL_W-1:0] pack_pad_after,
    output logic   [ACC_WORD_IDX_W-1:0] pack_end_ahead,
    output logic                        pack_end_pending,
    output logic                        pack_done_busy
);

  localparam int WordBits = $clog2(WORD_W);

  function automatic logic [PLACE_W-1:0] round_up(input logic [PLACE_W-1:0] bits);
    logic [PLACE_W-1:0] rounded;
    rounded = bits + PLACE_W'(WORD_W - 1);
    rounded[WordBits-1:0] = '0;
    return rounded;
  endfunction

  seg_t seg;
  assign seg = concat_pack_seg;

  // ==========================================================================
  // Words out this cycle
  // ==========================================================================
  // The write limit is registered a cycle ahead to keep the link's space
  // register out of the stall path. Packetizer reads only add room, so the
  // next space is at least this space less the write on the port and the
  // write leaving now. The limit lags the true room by one cycle of reads
  // and never exceeds it.
  //
  // Each copy of the limit and of the write count is computed from its own
  // feedback vote, because a wrong limit loaded into every copy would write
  // past the output buffer's space. The accumulator shifts by the count from
  // the output voter, and the link takes the count from the count's voter.
  logic [        FILL_W-1:0]                  fill_q;
  logic [ACC_WORD_IDX_W-1:0]                  held_words;
  logic [   OUT_COUNT_W-1:0]                  limit_q;
  logic [               2:0][OUT_COUNT_W-1:0] limit_state;
  logic [               2:0][OUT_COUNT_W-1:0] limit_d;
  logic                                       limit_tmr_error;
  logic [   OUT_COUNT_W-1:0]                  count_q;
  logic [               2:0][OUT_COUNT_W-1:0] count_state;
  logic [               2:0][OUT_COUNT_W-1:0] count_d;
  logic                                       count_tmr_error;
  logic [   OUT_COUNT_W-1:0]                  out_count;

  assign held_words = ACC_WORD_IDX_W'(fill_q >> WordBits);

  function automatic logic [OUT_COUNT_W-1:0] words_out(input logic [OUT_COUNT_W-1:0] limit,
                                                       input logic [ACC_WORD_IDX_W-1:0] held);
    logic [OUT_COUNT_W-1:0] count;
    count = OUT_COUNT_W'(OB_WR_PORTS);
    if (limit < count) begin
      count = limit;
    end
    if (held < ACC_WORD_IDX_W'(count)) begin
      count = OUT_COUNT_W'(held);
    end
    return count;
  endfunction

  assign out_count = words_out(limit_q, held_words);

  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      logic [OCC_W-1:0] committed;
      logic [OCC_W-1:0] room_next;
      count_d[copy] = words_out(limit_state[copy], held_words);
      committed = OCC_W'(count_state[copy]) + OCC_W'(count_d[copy]);
      room_next = (link_bcode_space > committed) ? link_bcode_space - committed : '0;
      limit_d[copy] = (room_next < OCC_W'(OB_WR_PORTS)) ? OUT_COUNT_W'(room_next)
                                                        : OUT_COUNT_W'(OB_WR_PORTS);
    end
  end

  pag_tmr_loop #(
      .WIDTH      (OUT_COUNT_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_limit_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (3'b111),
      .d_i    (limit_d),
      .state_o(limit_state),
      .q_o    (limit_q),
      .err_o  (limit_tmr_error)
  );

  pag_tmr_loop #(
      .WIDTH      (OUT_COUNT_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_count_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (3'b111),
      .d_i    (count_d),
      .state_o(count_state),
      .q_o    (count_q),
      .err_o  (count_tmr_error)
  );

  // ==========================================================================
  // Segment placement
  // ==========================================================================
  logic [         ACC_W-1:0] acc_q;
  logic [         ACC_W-1:0] acc_d;
  logic [     ACC_WORDS-1:0] hdr_flags_q;
  logic [     ACC_WORDS-1:0] hdr_flags_d;
  logic [        FILL_W-1:0] fill_d;
  logic [        FILL_W-1:0] fill_mid;
  logic [       PLACE_W-1:0] fill_start;
  logic [       PLACE_W-1:0] fill_end;
  logic [       PLACE_W-1:0] fill_padded;
  logic [     SEG_LEN_W-1:0] seg_len;
  logic                      end_pending_q;
  logic                      fits;
  logic [ACC_WORD_IDX_W-1:0] start_word;
  logic [ACC_WORD_IDX_W-1:0] padded_words;

  // Headers already arrive on a word boundary. Aligning them again here lets
  // the stream recover at the next header after an upset in the fill count.
  // The lengths below differ from the coder's only after an upset in its
  // single-copy stages. An end-of-frame segment is always one word and is
  // padded, so that the word is complete once taken, and any other length
  // is cut to the segment field, so that the segment still fits.
  always_comb begin
    seg_len = seg.len;
    if (seg.ctl.frame_end) begin
      seg_len = SEG_LEN_W'(WORD_W);
    end else if (seg.len > SEG_LEN_W'(SEG_W)) begin
      seg_len = SEG_LEN_W'(SEG_W);
    end
  end

  assign fill_mid     = fill_q - (FILL_W'(out_count) << WordBits);
  assign fill_start   = seg.ctl.align ? round_up(PLACE_W'(fill_mid)) : PLACE_W'(fill_mid);
  assign fill_end     = fill_start + PLACE_W'(seg_len);
  assign fill_padded  = (seg.ctl.pad || seg.ctl.frame_end) ? round_up(fill_end) : fill_end;
  assign start_word   = ACC_WORD_IDX_W'(fill_start >> WordBits);
  assign padded_words = ACC_WORD_IDX_W'(fill_padded >> WordBits);

  // one end-of-frame word is tracked at a time
  assign fits         = (fill_end <= PLACE_W'(ACC_W)) && !(seg.ctl.frame_end && end_pending_q);
  assign pack_accept  = seg.valid && fits;

  always_comb begin
    acc_d       = acc_q << (FILL_W'(out_count) << WordBits);
    hdr_flags_d = hdr_flags_q >> out_count;
    fill_d      = fill_mid;
    if (pack_accept) begin
      acc_d  = acc_d | (ACC_W'(seg.bits) << (PLACE_W'(ACC_W) - fill_end));
      fill_d = FILL_W'(fill_padded);
      if (seg.ctl.hdr_start) begin
        hdr_flags_d[start_word] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q       <= '0;
      fill_q      <= '0;
      hdr_flags_q <= '0;
    end else begin
      acc_q       <= acc_d;
      fill_q      <= fill_d;
      hdr_flags_q <= hdr_flags_d;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  ob_wr_t wr_d;
  ob_wr_t wr_q;

  // the count goes out through its own register above
  always_comb begin
    wr_d = '0;
    for (int port = 0; port < OB_WR_PORTS; port++) begin
      wr_d.word[port]      = acc_q[ACC_W-1-port*WORD_W-:WORD_W];
      wr_d.hdr_start[port] = hdr_flags_q[port] && (OUT_COUNT_W'(port) < out_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
    end else begin
      wr_q <= wr_d;
    end
  end

  always_comb begin
    bcode_link_wr       = wr_q;
    bcode_link_wr.count = count_q;
  end

  // ==========================================================================
  // End-of-frame word tracking
  // ==========================================================================
  // Words up to the padded end of the end-of-frame segment, counted from the
  // top of the accumulator. The frame retires in the cycle after the write,
  // and the pulse to it is triplicated, because the sequencer frees the
  // frame's tag on this pulse alone. The end also leaves with the last held
  // word, so that an upset in the fill count never leaves it waiting for the
  // next frame's bits, which a restart would hold back for good.
  logic [ACC_WORD_IDX_W-1:0] end_ahead_q;
  logic [ACC_WORD_IDX_W-1:0] end_ahead_d;
  logic [         TAG_W-1:0] end_tag_q;
  logic [         TAG_W-1:0] end_tag_d;
  logic                      end_flagged_q;
  logic                      end_flagged_d;
  logic                      end_pending_d;
  logic                      end_out;
  logic                      end_written_q;
  logic [         TAG_W-1:0] end_written_tag_q;
  logic                      written_flagged_q;
  logic [               1:0] flags_d;
  logic [               1:0] flags_q;
  logic                      done_q;
  logic [         TAG_W-1:0] done_tag_q;
  logic                      done_flagged_q;
  logic                      end_tmr_error;
  logic                      done_en;
  logic                      done_tmr_error;

  assign end_out = end_pending_q && ((ACC_WORD_IDX_W'(out_count) >= end_ahead_q)
                                  || (ACC_WORD_IDX_W'(out_count) == held_words));

  always_comb begin
    end_pending_d = end_pending_q;
    end_ahead_d   = end_ahead_q;
    end_tag_d     = end_tag_q;
    end_flagged_d = end_flagged_q;
    if (pack_accept && seg.ctl.frame_end) begin
      end_pending_d = 1'b1;
      end_ahead_d   = padded_words;
      end_tag_d     = seg.ctl.tag;
      end_flagged_d = seg.ctl.flagged;
    end else if (end_out) begin
      end_pending_d = 1'b0;
      end_ahead_d   = '0;
    end else if (end_pending_q) begin
      end_ahead_d = end_ahead_q - ACC_WORD_IDX_W'(out_count);
    end
  end

  pag_tmr_reg #(
      .WIDTH      (2 + ACC_WORD_IDX_W + TAG_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_end_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (end_pending_q || pack_accept),
      .d_i    ({end_pending_d, end_ahead_d, end_tag_d, end_flagged_d}),
      .q_o    ({end_pending_q, end_ahead_q, end_tag_q, end_flagged_q}),
      .err_o  (end_tmr_error)
  );

  assign done_en = end_out || end_written_q || done_q;
  assign flags_d = {end_flagged_q, written_flagged_q};
  assign {written_flagged_q, done_flagged_q} = flags_q;

  pag_tmr_reg #(
      .WIDTH      (4 + 2 * TAG_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_done_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (done_en),
      .d_i    ({flags_d, end_out, end_tag_q, end_written_q, end_written_tag_q}),
      .q_o    ({flags_q, end_written_q, end_written_tag_q, done_q, done_tag_q}),
      .err_o  (done_tmr_error)
  );

  assign pack_tmr_error = end_tmr_error || limit_tmr_error || count_tmr_error || done_tmr_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_missing_slice  <= 1'b0;
      pack_degraded_slice <= 1'b0;
    end else begin
      pack_missing_slice  <= pack_accept && seg.ctl.missing;
      pack_degraded_slice <= pack_accept && seg.ctl.degraded;
    end
  end

  assign bcode_seq_frame_done     = done_q;
  assign bcode_seq_frame_done_tag = done_tag_q;
  assign pack_frame_flagged       = done_q && done_flagged_q;

  // ==========================================================================
  // Checker view
  // ==========================================================================
  assign pack_fill                = fill_q;
  assign pack_words_out           = out_count;
  assign pack_pad_before          = pack_accept ? FILL_W'(fill_start - PLACE_W'(fill_mid)) : '0;
  assign pack_pad_after           = pack_accept ? FILL_W'(fill_padded - fill_end) : '0;
  assign pack_end_ahead           = end_ahead_q;
  assign pack_end_pending         = end_pending_q;
  assign pack_done_busy           = end_written_q || done_q;

endmodule
