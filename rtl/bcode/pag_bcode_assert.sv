// ============================================================================
// pag_bcode_assert.sv : coder handshake, FIFO and packer checks
// ============================================================================

// The checker reads a few fields of each record and port struct
/* verilator lint_off UNUSEDSIGNAL */
module pag_bcode_assert
  import pag_pkg::*;
  import pag_bcode_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input rec_t                            seq_core_rec,
    input logic                            bcode_seq_credit,
    input logic                            bcode_seq_frame_done,
    input logic                            mode_bcode_hdr_valid,
    input sym_hdr_t                        mode_bcode_hdr,
    input logic                            mode_bcode_line_valid,
    input ob_wr_t                          bcode_link_wr,
    input logic       [         OCC_W-1:0] link_bcode_space,
    input logic       [         PTR_W-1:0] fifo_used,
    input logic       [       COUNT_W-1:0] fifo_outstanding,
    input logic                            fifo_quiet,
    input logic                            fifo_walk_empty,
    input sym_hdr_t                        fifo_walk_hdr,
    input logic                            walk_fifo_pop,
    input logic                            walk_fifo_read,
    input logic                            fifo_line_corrected,
    input logic                            fifo_line_uncorrectable,
    input logic                            fifo_refused,
    input bcode_evt_t                      bcode_mon_evt,
    input log_req_t                        bcode_mon_log,
    input owe_req_t                        bcode_seq_owe,
    input logic       [         RUN_W-1:0] walk_run,
    input beat_t                           walk_words_beat,
    input seg_t                            concat_pack_seg,
    input logic                            pack_accept,
    input logic       [        FILL_W-1:0] pack_fill,
    input logic       [   OUT_COUNT_W-1:0] pack_words_out,
    input logic       [        FILL_W-1:0] pack_pad_before,
    input logic       [        FILL_W-1:0] pack_pad_after,
    input logic       [ACC_WORD_IDX_W-1:0] pack_end_ahead,
    input logic                            pack_end_pending
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Disable from a flop that reset sets and the first edge after release
  // clears. Read straight from rst_n, the condition is already off at the
  // release edge, where the properties still sample the last cycle of reset.
  // set from time 0, since a bench may hold rst_n low with no edge
  /* verilator lint_off PROCASSINIT */
  logic in_reset = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;
    end
  end

  localparam int BitsCountW = 40;
  localparam int WordsCountW = BitsCountW - 5;

  // first cycle after reset excluded where a registered value starts up
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Credit and input FIFO
  // ==========================================================================
  a_admit_with_credit :
  assert property (@(posedge clk) disable iff (in_reset) seq_core_rec.valid |-> bcode_seq_credit)
  else $error("record admitted without coder credit");

  a_credit_matches_count :
  assert property (@(posedge clk) disable iff (in_reset)
      started_q |-> bcode_seq_credit == (fifo_outstanding < COUNT_W'(CODER_FIFO)))
  else $error("credit differs from the outstanding count");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (in_reset) fifo_outstanding <= COUNT_W'(CODER_FIFO))
  else $error("more records outstanding than the FIFO holds");

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset)
      mode_bcode_hdr_valid |-> fifo_used < PTR_W'(CODER_FIFO))
  else $error("record pushed into a full FIFO");

  a_fifo_within_outstanding :
  assert property (@(posedge clk) disable iff (in_reset) PTR_W'(fifo_outstanding) >= fifo_used)
  else $error("FIFO holds records that were never admitted");

  // refusal keeps the FIFO at CODER_FIFO records, below its CODER_SLOTS slots
  a_fifo_used_bound :
  assert property (@(posedge clk) disable iff (in_reset) fifo_used <= PTR_W'(CODER_FIFO))
  else $error("coder FIFO holds more records than its credit");

  // the drained flag and the count rebuild rely on the push latency
  a_push_within_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) mode_bcode_hdr_valid |-> !fifo_quiet)
  else $error("record pushed after the quiet time of its admission");

  // the count is rebuilt in the first quiet cycle and holds from the next
  // verilog_format: off  (keeps each $past term whole)
  a_quiet_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && fifo_quiet && $past(fifo_quiet) |-> PTR_W'(fifo_outstanding) == fifo_used)
  else $error("outstanding count differs from the FIFO occupancy with the pipeline empty");
  // verilog_format: on

  // Write side. A record that meets a full FIFO is refused, so no header
  // and no value line is ever written over a queued record. Lines after
  // the header's cycle belong to the newest record, since records are a
  // slot apart.
  logic [SLOT_W-1:0] newest_slot;

  assign newest_slot = SLOT_W'(u_fifo.write_ptr_q) - SLOT_W'(1);

  a_fifo_never_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
      mode_bcode_hdr_valid && !fifo_refused |-> fifo_used < PTR_W'(CODER_FIFO))
  else $error("coder FIFO written while full");

  a_fifo_refused_only_full :
  assert property (@(posedge clk) disable iff (in_reset)
      fifo_refused |-> mode_bcode_hdr_valid && fifo_used >= PTR_W'(CODER_FIFO))
  else $error("coder FIFO refused a record with room");

  a_fifo_line_own_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      u_fifo.line_write |->
      (mode_bcode_hdr_valid && !fifo_refused && u_fifo.line_write_addr[LINE_ADDR_W-1-:SLOT_W]
       == SLOT_W'(u_fifo.write_ptr_q)) ||
      (!mode_bcode_hdr_valid && u_fifo.line_slot_q == newest_slot))
  else $error("coder FIFO value line written over a queued record");

  a_fifo_refused_lines_dropped :
  assert property (@(posedge clk) disable iff (in_reset)
      fifo_refused && mode_bcode_hdr.kind == REC_BLOCK |-> !u_fifo.line_write [* BLK_DIM])
  else $error("value line of a refused block written");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (in_reset) walk_fifo_pop |-> !fifo_walk_empty)
  else $error("pop from an empty FIFO");

  a_read_not_empty :
  assert property (@(posedge clk) disable iff (in_reset) walk_fifo_read |-> !fifo_walk_empty)
  else $error("line read from an empty FIFO");

  // ==========================================================================
  // Symbol input contract
  // ==========================================================================
  logic [LINE_IDX_W:0] lines_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_left_q <= '0;
    end else if (mode_bcode_hdr_valid && mode_bcode_hdr.kind == REC_BLOCK) begin
      lines_left_q <= (LINE_IDX_W + 1)'(BLK_DIM - 1);
    end else if (lines_left_q != '0) begin
      lines_left_q <= lines_left_q - 1'b1;
    end
  end

  a_block_lines :
  assert property (@(posedge clk) disable iff (in_reset)
      mode_bcode_hdr_valid && mode_bcode_hdr.kind == REC_BLOCK |-> mode_bcode_line_valid [* BLK_DIM])
  else $error("block header not followed by eight lines");

  a_no_stray_line :
  assert property (@(posedge clk) disable iff (in_reset)
      mode_bcode_line_valid |->
      (mode_bcode_hdr_valid && mode_bcode_hdr.kind == REC_BLOCK) || lines_left_q != '0)
  else $error("value line without a block header");

  a_header_spacing :
  assert property (@(posedge clk) disable iff (in_reset)
      mode_bcode_hdr_valid |=> !mode_bcode_hdr_valid [* SLOT_CYCLES - 1])
  else $error("records closer than one slot");

  a_block_mode :
  assert property (@(posedge clk) disable iff (in_reset)
      mode_bcode_hdr_valid && mode_bcode_hdr.kind == REC_BLOCK |->
      mode_bcode_hdr.mode inside {MODE_INTRA, MODE_RAW, MODE_SKIP, MODE_LATENT, MODE_SUBST})
  else $error("block with an undefined mode");

  // a SKIP run never outlives its slice
  a_run_closed :
  assert property (@(posedge clk) disable iff (in_reset)
      walk_fifo_pop && fifo_walk_hdr.kind != REC_BLOCK |-> walk_run == '0)
  else $error("control record inside an open SKIP run");

  a_run_closed_at_skip_start :
  assert property (@(posedge clk) disable iff (in_reset)
      walk_fifo_pop && fifo_walk_hdr.kind == REC_BLOCK && fifo_walk_hdr.first
      && fifo_walk_hdr.mode == MODE_SKIP |-> walk_run == '0)
  else $error("slice starts inside an open SKIP run");

  a_run_closed_at_block_start :
  assert property (@(posedge clk) disable iff (in_reset)
      walk_words_beat.valid && walk_words_beat.head == HEAD_SLICE && walk_words_beat.mode_word
      |-> walk_words_beat.run == '0)
  else $error("slice starts inside an open SKIP run");

  a_run_bound :
  assert property (@(posedge clk) disable iff (in_reset) walk_run <= RUN_W'(MAX_BLOCKS))
  else $error("SKIP run longer than a block row");

  // ==========================================================================
  // Segments and accumulator
  // ==========================================================================
  a_segment_length :
  assert property (@(posedge clk) disable iff (in_reset)
      concat_pack_seg.valid |-> concat_pack_seg.len <= SEG_LEN_W'(SEG_W))
  else $error("segment longer than its field");

  a_segment_clean :
  assert property (@(posedge clk) disable iff (in_reset)
      concat_pack_seg.valid |-> (concat_pack_seg.bits >> concat_pack_seg.len) == '0)
  else $error("segment has bits beyond its length");

  a_end_segment_word :
  assert property (@(posedge clk) disable iff (in_reset)
      concat_pack_seg.valid && concat_pack_seg.ctl.frame_end |-> concat_pack_seg.len == SEG_LEN_W'(WORD_W))
  else $error("end-of-frame segment not one word");

  a_fill_bound :
  assert property (@(posedge clk) disable iff (in_reset) pack_fill <= FILL_W'(ACC_W))
  else $error("accumulator overfilled");

  a_pads_short :
  assert property (@(posedge clk) disable iff (in_reset)
      pack_pad_before < FILL_W'(WORD_W) && pack_pad_after < FILL_W'(WORD_W))
  else $error("padding of a word or more");

  // A segment is refused only while the held words fill the ports, the link
  // is short of space, or an end-of-frame word is still waiting.
  a_refuse_only_when_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      concat_pack_seg.valid && !pack_accept && !(concat_pack_seg.ctl.frame_end && pack_end_pending)
      |-> pack_words_out == OUT_COUNT_W'(OB_WR_PORTS)
          || FILL_W'(pack_words_out) < (pack_fill >> 5))
  else $error("segment refused with the ports idle");

  a_end_tracked :
  assert property (@(posedge clk) disable iff (in_reset)
      pack_end_pending |-> pack_end_ahead != '0 && pack_end_ahead <= ACC_WORD_IDX_W'(ACC_WORDS))
  else $error("end-of-frame word position lost");

  // ==========================================================================
  // Output-buffer writes
  // ==========================================================================
  a_write_count :
  assert property (@(posedge clk) disable iff (in_reset) bcode_link_wr.count <= 3'(OB_WR_PORTS))
  else $error("more than four words written");

  // The space register already counts every earlier write and read, so it
  // is the free room for the write on the port now.
  a_write_space :
  assert property (@(posedge clk) disable iff (in_reset)
      OCC_W'(bcode_link_wr.count) <= link_bcode_space)
  else $error("write beyond the output-buffer space");

  for (genvar port = 0; port < OB_WR_PORTS; port++) begin : g_port
    a_header_flag_written :
    assert property (@(posedge clk) disable iff (in_reset)
        bcode_link_wr.hdr_start[port] |-> bcode_link_wr.count > 3'(port))
    else $error("header flag on a word not written");
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (in_reset) bcode_seq_frame_done |=> !bcode_seq_frame_done)
  else $error("frame retirement longer than one cycle");

  a_flagged_with_done :
  assert property (@(posedge clk) disable iff (in_reset)
      bcode_mon_evt.frame_flagged |-> bcode_seq_frame_done)
  else $error("flagged frame event without a frame retirement");

  // ==========================================================================
  // Packer conservation
  // ==========================================================================
  // Every bit accepted, pads included, is either held in the accumulator or
  // has left in a written word, so no word is dropped or duplicated.
  logic [ BitsCountW-1:0] bits_in_q;
  logic [WordsCountW-1:0] words_out_q;
  logic [ BitsCountW-1:0] bits_accounted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_in_q   <= '0;
      words_out_q <= '0;
    end else begin
      if (pack_accept) begin
        bits_in_q <= bits_in_q + BitsCountW'(concat_pack_seg.len)
                   + BitsCountW'(pack_pad_before) + BitsCountW'(pack_pad_after);
      end
      words_out_q <= words_out_q + WordsCountW'(bcode_link_wr.count);
    end
  end

  assign bits_accounted = {words_out_q + WordsCountW'(bcode_link_wr.count), 5'b0}
                        + BitsCountW'(pack_fill);

  a_pack_conserves :
  assert property (@(posedge clk) disable iff (in_reset) bits_in_q == bits_accounted)
  else $error("packer dropped or duplicated bits");

  // Same invariant as an immediate assertion for the formal flow. It is
  // gated by rst_n as well, because started_q and the counters are not yet
  // reset at the first edge of a run that starts in reset.
  always @(posedge clk) begin
    if (rst_n && started_q) begin
      a_pack_conserves_now : assert (bits_in_q == bits_accounted);
    end
  end

  // ==========================================================================
  // Packer placement and order
  // ==========================================================================
  // Twins of the place and leave proofs, for every bit at once. Places are
  // counted from the top of the accumulator, which words leave from.
  logic [    ACC_W-1:0] acc;
  logic [  PLACE_W-1:0] leave_bits;
  logic                 placed_q;
  logic [  PLACE_W-1:0] placed_end_q;
  logic [SEG_LEN_W-1:0] placed_len_q;
  logic [    SEG_W-1:0] placed_bits_q;
  logic [    ACC_W-1:0] acc_prev_q;
  logic [  PLACE_W-1:0] kept_bits_q;
  logic [  PLACE_W-1:0] leave_bits_q;
  logic [    ACC_W-1:0] placed_field;
  logic [    ACC_W-1:0] kept_change;

  assign acc        = u_pack.acc_q;
  assign leave_bits = PLACE_W'(pack_words_out) << 5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q      <= 1'b0;
      placed_end_q  <= '0;
      placed_len_q  <= '0;
      placed_bits_q <= '0;
      acc_prev_q    <= '0;
      kept_bits_q   <= '0;
      leave_bits_q  <= '0;
    end else begin
      // verilog_format: off  (keeps the columns around the wrapped sum)
      placed_q      <= pack_accept;
      placed_end_q  <= PLACE_W'(pack_fill) - leave_bits + PLACE_W'(pack_pad_before)
                     + PLACE_W'(concat_pack_seg.len);
      placed_len_q  <= concat_pack_seg.len;
      placed_bits_q <= concat_pack_seg.bits;
      acc_prev_q    <= acc;
      kept_bits_q   <= PLACE_W'(pack_fill) - leave_bits;
      leave_bits_q  <= leave_bits;
      // verilog_format: on
    end
  end

  assign placed_field = (acc >> (PLACE_W'(ACC_W) - placed_end_q))
                      & ((ACC_W'(1) << placed_len_q) - ACC_W'(1));
  assign kept_change = (acc ^ (acc_prev_q << leave_bits_q)) >> (PLACE_W'(ACC_W) - kept_bits_q);

  a_acc_clean :
  assert property (@(posedge clk) disable iff (in_reset) (acc << pack_fill) == '0)
  else $error("accumulator holds bits below its fill");

  a_pack_place :
  assert property (@(posedge clk) disable iff (in_reset)
      placed_q |-> placed_field == ACC_W'(placed_bits_q))
  else $error("accepted segment not at its place in the accumulator");

  a_pack_hold :
  assert property (@(posedge clk) disable iff (in_reset) started_q |-> kept_change == '0)
  else $error("held bits moved or changed in the accumulator");

  for (genvar port = 0; port < OB_WR_PORTS; port++) begin : g_leave
    a_pack_leave :
    assert property (@(posedge clk) disable iff (in_reset)
        bcode_link_wr.count > 3'(port) |->
        bcode_link_wr.word[port] == acc_prev_q[ACC_W-1-port*WORD_W-:WORD_W])
    else $error("written word %0d differs from the accumulator", port);
  end

  // ==========================================================================
  // Packer progress with a ready link
  // ==========================================================================
  // Twins of the progress proof. While the output buffer has 12 free words
  // in this and the previous cycle, a segment is refused for at most 2
  // cycles in a row, a complete word leaves the accumulator at most 2
  // cycles after it is complete, and a frame retires at most 4 cycles after
  // its end-of-frame segment is accepted. Losing the room restarts the count.
  localparam int RoomMin = 3 * OB_WR_PORTS;
  localparam int RefuseMax = 2;
  localparam int WordWaitMax = 2;
  localparam int RetireMax = 4;
  localparam int AgeW = 4;

  logic                      room_q;
  logic                      room;
  logic [ACC_WORD_IDX_W-1:0] held_words;
  logic [          AgeW-1:0] refused_age_q;
  logic [          AgeW-1:0] word_age_q    [ACC_WORDS];
  logic                      end_accept;
  logic [               2:0] open_q;
  logic                      retiring_q;
  logic [               2:0] ahead_q;
  logic [          AgeW-1:0] retire_age_q;

  assign room       = room_q && (link_bcode_space >= OCC_W'(RoomMin));
  assign held_words = ACC_WORD_IDX_W'(pack_fill >> 5);
  assign end_accept = pack_accept && concat_pack_seg.ctl.frame_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q        <= 1'b0;
      refused_age_q <= '0;
      open_q        <= '0;
      retiring_q    <= 1'b0;
      ahead_q       <= '0;
      retire_age_q  <= '0;
      for (int word = 0; word < ACC_WORDS; word++) begin
        word_age_q[word] <= '0;
      end
    end else begin
      room_q <= (link_bcode_space >= OCC_W'(RoomMin));

      if (room && concat_pack_seg.valid && !pack_accept) begin
        refused_age_q <= refused_age_q + AgeW'(1);
      end else begin
        refused_age_q <= '0;
      end

      // words move up by the words leaving, and newly complete words start at 0
      for (int word = 0; word < ACC_WORDS; word++) begin
        if (room && ((word + int'(pack_words_out)) < int'(held_words))) begin
          word_age_q[word] <= word_age_q[word+int'(pack_words_out)] + AgeW'(1);
        end else begin
          word_age_q[word] <= '0;
        end
      end

      // frames retire in order, so those accepted ahead are counted down
      open_q <= open_q + 3'(end_accept) - 3'(bcode_seq_frame_done);
      if (!retiring_q) begin
        if (room && end_accept) begin
          retiring_q   <= 1'b1;
          ahead_q      <= open_q - 3'(bcode_seq_frame_done);
          retire_age_q <= AgeW'(1);
        end
      end else if (!room || (bcode_seq_frame_done && (ahead_q == '0))) begin
        retiring_q   <= 1'b0;
        retire_age_q <= '0;
      end else begin
        ahead_q      <= ahead_q - 3'(bcode_seq_frame_done);
        retire_age_q <= retire_age_q + AgeW'(1);
      end
    end
  end

  a_refuse_bound :
  assert property (@(posedge clk) disable iff (in_reset) refused_age_q <= AgeW'(RefuseMax))
  else $error("segment refused for more than %0d cycles with room", RefuseMax);

  for (genvar word = 0; word < ACC_WORDS; word++) begin : g_word_wait
    a_word_bound :
    assert property (@(posedge clk) disable iff (in_reset) word_age_q[word] <= AgeW'(WordWaitMax))
    else $error("complete word held for more than %0d cycles with room", WordWaitMax);
  end

  a_retire_bound :
  assert property (@(posedge clk) disable iff (in_reset)
      !retiring_q || (retire_age_q <= AgeW'(RetireMax)))
  else $error("frame not retired %0d cycles after its end with room", RetireMax);

  // Contract that the progress proof assumes of the coder
  a_end_segment_padded :
  assert property (@(posedge clk) disable iff (in_reset)
      concat_pack_seg.valid && concat_pack_seg.ctl.frame_end |->
      concat_pack_seg.ctl.align && concat_pack_seg.ctl.pad && (concat_pack_seg.len != '0))
  else $error("end-of-frame segment not a padded word");

  // ==========================================================================
  // FIFO read errors
  // ==========================================================================
  a_report_with_owe :
  assert property (@(posedge clk) disable iff (in_reset) bcode_seq_owe.valid == bcode_mon_log.valid)
  else $error("coder FIFO report without its owed row");

  a_report_fields :
  assert property (@(posedge clk) disable iff (in_reset)
      bcode_mon_log.valid |-> bcode_mon_log.code == LOG_CF_UNCORR &&
                              bcode_mon_log.detail[BCOORD_W-1:0] == bcode_seq_owe.brow)
  else $error("coder FIFO report and owed row differ");

  // verilog_format: off  (keeps each $past term whole)
  a_report_after_last_line :
  assert property (@(posedge clk) disable iff (in_reset)
      bcode_seq_owe.valid && (bcode_mon_log.detail[2*BCOORD_W+:BLK_DIM] != '0)
      |-> $past(walk_fifo_read && walk_fifo_pop, 2))
  else $error("coder FIFO report not two cycles after a block's last line");
  // verilog_format: on

  a_check_flags_apart :
  assert property (@(posedge clk) disable iff (in_reset)
      !(bcode_mon_evt.cf_corrected && bcode_mon_evt.cf_uncorrectable))
  else $error("coder FIFO word both corrected and uncorrectable");

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_refused :
  cover property (@(posedge clk) disable iff (in_reset) concat_pack_seg.valid && !pack_accept);
  c_four_words :
  cover property (@(posedge clk) disable iff (in_reset) bcode_link_wr.count == 3'(OB_WR_PORTS));
  c_fifo_full :
  cover property (@(posedge clk) disable iff (in_reset) fifo_used == PTR_W'(CODER_FIFO));
  c_no_credit :
  cover property (@(posedge clk) disable iff (in_reset) !bcode_seq_credit);
  c_line_corrected :
  cover property (@(posedge clk) disable iff (in_reset) fifo_line_corrected);
  c_line_uncorrectable :
  cover property (@(posedge clk) disable iff (in_reset) fifo_line_uncorrectable);

endmodule
