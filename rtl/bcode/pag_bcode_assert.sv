// ============================================================================
// pag_bcode_assert.sv : coder handshake, FIFO and packer checks
// ============================================================================

// The checker reads a few fields of each record and port struct
/* verilator lint_off UNUSEDSIGNAL */
module pag_bcode_assert
  import pag_pkg::*;
  import pag_bcode_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input rec_t                          seq_core_rec,
    input logic                          bcode_seq_credit,
    input logic                          bcode_seq_frame_done,
    input logic                          mode_bcode_hdr_valid,
    input sym_hdr_t                      mode_bcode_hdr,
    input logic                          mode_bcode_line_valid,
    input ob_wr_t                        bcode_link_wr,
    input logic     [         OCC_W-1:0] link_bcode_space,
    input logic     [         PTR_W-1:0] fifo_used,
    input logic     [       COUNT_W-1:0] fifo_outstanding,
    input logic                          fifo_quiet,
    input logic                          fifo_walk_empty,
    input sym_hdr_t                      fifo_walk_hdr,
    input logic                          walk_fifo_pop,
    input logic                          walk_fifo_read,
    input logic                          fifo_line_corrected,
    input logic                          fifo_line_uncorrectable,
    input bcode_evt_t                    bcode_mon_evt,
    input log_req_t                      bcode_mon_log,
    input owe_req_t                      bcode_seq_owe,
    input logic     [         RUN_W-1:0] walk_run,
    input beat_t                         walk_words_beat,
    input seg_t                          concat_pack_seg,
    input logic                          pack_accept,
    input logic     [        FILL_W-1:0] pack_fill,
    input logic     [   OUT_COUNT_W-1:0] pack_words_out,
    input logic     [        FILL_W-1:0] pack_pad_before,
    input logic     [        FILL_W-1:0] pack_pad_after,
    input logic     [ACC_WORD_IDX_W-1:0] pack_end_ahead,
    input logic                          pack_end_pending
);
  /* verilator lint_on UNUSEDSIGNAL */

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
  assert property (@(posedge clk) disable iff (!rst_n) seq_core_rec.valid |-> bcode_seq_credit)
  else $error("record admitted without coder credit");

  a_credit_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> bcode_seq_credit == (fifo_outstanding < COUNT_W'(CODER_FIFO)))
  else $error("credit differs from the outstanding count");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_outstanding <= COUNT_W'(CODER_FIFO))
  else $error("more records outstanding than the FIFO holds");

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_bcode_hdr_valid |-> fifo_used < PTR_W'(CODER_FIFO))
  else $error("record pushed into a full FIFO");

  a_fifo_within_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) PTR_W'(fifo_outstanding) >= fifo_used)
  else $error("FIFO holds records that were never admitted");

  // the drained flag and the count rebuild rely on the push latency
  a_push_within_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) mode_bcode_hdr_valid |-> !fifo_quiet)
  else $error("record pushed after the quiet time of its admission");

  // the count is rebuilt in the first quiet cycle and holds from the next
  a_quiet_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && fifo_quiet && $past(fifo_quiet) |-> PTR_W'(fifo_outstanding) == fifo_used)
  else $error("outstanding count differs from the FIFO occupancy with the pipeline empty");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fifo_pop |-> !fifo_walk_empty)
  else $error("pop from an empty FIFO");

  a_read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fifo_read |-> !fifo_walk_empty)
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
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_bcode_hdr_valid && mode_bcode_hdr.kind == REC_BLOCK |-> mode_bcode_line_valid [* BLK_DIM])
  else $error("block header not followed by eight lines");

  a_no_stray_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_bcode_line_valid |->
      (mode_bcode_hdr_valid && mode_bcode_hdr.kind == REC_BLOCK) || lines_left_q != '0)
  else $error("value line without a block header");

  a_header_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_bcode_hdr_valid |=> !mode_bcode_hdr_valid [* SLOT_CYCLES - 1])
  else $error("records closer than one slot");

  a_block_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_bcode_hdr_valid && mode_bcode_hdr.kind == REC_BLOCK |->
      mode_bcode_hdr.mode inside {MODE_INTRA, MODE_RAW, MODE_SKIP, MODE_LATENT, MODE_SUBST})
  else $error("block with an undefined mode");

  // a SKIP run never outlives its slice
  a_run_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_fifo_pop && fifo_walk_hdr.kind != REC_BLOCK |-> walk_run == '0)
  else $error("control record inside an open SKIP run");

  a_run_closed_at_skip_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_fifo_pop && fifo_walk_hdr.kind == REC_BLOCK && fifo_walk_hdr.first
      && fifo_walk_hdr.mode == MODE_SKIP |-> walk_run == '0)
  else $error("slice starts inside an open SKIP run");

  a_run_closed_at_block_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_words_beat.valid && walk_words_beat.head == HEAD_SLICE && walk_words_beat.mode_word
      |-> walk_words_beat.run == '0)
  else $error("slice starts inside an open SKIP run");

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) walk_run <= RUN_W'(MAX_BLOCKS))
  else $error("SKIP run longer than a block row");

  // ==========================================================================
  // Segments and accumulator
  // ==========================================================================
  a_segment_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      concat_pack_seg.valid |-> concat_pack_seg.len <= SEG_LEN_W'(SEG_W))
  else $error("segment longer than its field");

  a_segment_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      concat_pack_seg.valid |-> (concat_pack_seg.bits >> concat_pack_seg.len) == '0)
  else $error("segment has bits beyond its length");

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pack_fill <= FILL_W'(ACC_W))
  else $error("accumulator overfilled");

  a_pads_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_pad_before < FILL_W'(WORD_W) && pack_pad_after < FILL_W'(WORD_W))
  else $error("padding of a word or more");

  // A segment is refused only while the held words fill the ports, the link
  // is short of space, or an end-of-frame word is still waiting.
  a_refuse_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      concat_pack_seg.valid && !pack_accept && !(concat_pack_seg.ctl.frame_end && pack_end_pending)
      |-> pack_words_out == OUT_COUNT_W'(OB_WR_PORTS)
          || FILL_W'(pack_words_out) < (pack_fill >> 5))
  else $error("segment refused with the ports idle");

  a_end_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_end_pending |-> pack_end_ahead != '0 && pack_end_ahead <= ACC_WORD_IDX_W'(ACC_WORDS))
  else $error("end-of-frame word position lost");

  // ==========================================================================
  // Output-buffer writes
  // ==========================================================================
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) bcode_link_wr.count <= 3'(OB_WR_PORTS))
  else $error("more than four words written");

  // The space register already counts every earlier write and read, so it
  // is the free room for the write on the port now.
  a_write_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      OCC_W'(bcode_link_wr.count) <= link_bcode_space)
  else $error("write beyond the output-buffer space");

  for (genvar port = 0; port < OB_WR_PORTS; port++) begin : g_port
    a_header_flag_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        bcode_link_wr.hdr_start[port] |-> bcode_link_wr.count > 3'(port))
    else $error("header flag on a word not written");
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bcode_seq_frame_done |=> !bcode_seq_frame_done)
  else $error("frame retirement longer than one cycle");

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
  assert property (@(posedge clk) disable iff (!rst_n) bits_in_q == bits_accounted)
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
  // FIFO read errors
  // ==========================================================================
  a_report_with_owe :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcode_seq_owe.valid == bcode_mon_log.valid)
  else $error("coder FIFO report without its owed row");

  a_report_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcode_mon_log.valid |-> bcode_mon_log.code == LOG_CF_UNCORR &&
                              bcode_mon_log.detail[BCOORD_W-1:0] == bcode_seq_owe.brow)
  else $error("coder FIFO report and owed row differ");

  a_report_after_last_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcode_seq_owe.valid |-> $past(walk_fifo_read && walk_fifo_pop, 2))
  else $error("coder FIFO report not two cycles after a block's last line");

  a_check_flags_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bcode_mon_evt.cf_corrected && bcode_mon_evt.cf_uncorrectable))
  else $error("coder FIFO word both corrected and uncorrectable");

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) concat_pack_seg.valid && !pack_accept);
  c_four_words :
  cover property (@(posedge clk) disable iff (!rst_n) bcode_link_wr.count == 3'(OB_WR_PORTS));
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_used == PTR_W'(CODER_FIFO));
  c_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) !bcode_seq_credit);
  c_line_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_line_corrected);
  c_line_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_line_uncorrectable);

endmodule
