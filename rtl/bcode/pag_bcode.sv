// ============================================================================
// pag_bcode.sv : B-Code coder and bit packer
// ============================================================================

module pag_bcode
  import pag_pkg::*;
  import pag_bcode_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [         2:0] rst_tmr_n,
    // sequencer
    input  rec_t                       seq_core_rec,
    input  frame_desc_t [NUM_TAGS-1:0] seq_core_desc,
    output logic                       bcode_seq_credit,
    output logic                       bcode_seq_frame_done,
    output logic        [   TAG_W-1:0] bcode_seq_frame_done_tag,
    output owe_req_t                   bcode_seq_owe,
    output logic                       bcode_seq_drained,
    output logic                       bcode_seq_idle,
    // symbols from the mode decision
    input  logic                       mode_bcode_hdr_valid,
    input  sym_hdr_t                   mode_bcode_hdr,
    input  logic                       mode_bcode_line_valid,
    input  value_line_t                mode_bcode_line,
    // output buffer
    output ob_wr_t                     bcode_link_wr,
    input  logic        [   OCC_W-1:0] link_bcode_space,
    // monitor
    output bcode_evt_t                 bcode_mon_evt,
    output log_req_t                   bcode_mon_log
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  logic                             advance;
  logic                             pack_accept;
  logic                             fifo_walk_empty;
  sym_hdr_t                         fifo_walk_hdr;
  logic                             walk_fifo_pop;
  logic                             walk_fifo_read;
  logic        [    LINE_IDX_W-1:0] walk_fifo_line;
  value_line_t                      fifo_words_line;
  logic                             fifo_line_corrected;
  logic                             fifo_line_uncorrectable;
  logic                             fifo_refused;
  logic        [         PTR_W-1:0] fifo_used;
  logic        [       COUNT_W-1:0] fifo_outstanding;
  logic                             fifo_quiet;
  logic                             fifo_tmr_error;
  beat_t                            walk_words_beat;
  logic        [         RUN_W-1:0] walk_run;
  logic                             walk_tmr_error;
  pairs_t                           words_concat_pairs;
  seg_t                             concat_pack_seg;
  logic                             pack_frame_flagged;
  logic                             pack_missing_slice;
  logic                             pack_degraded_slice;
  logic                             pack_tmr_error;
  logic        [        FILL_W-1:0] pack_fill;
  logic        [   OUT_COUNT_W-1:0] pack_words_out;
  logic        [        FILL_W-1:0] pack_pad_before;
  logic        [        FILL_W-1:0] pack_pad_after;
  logic        [ACC_WORD_IDX_W-1:0] pack_end_ahead;
  logic                             pack_end_pending;
  logic                             pack_done_busy;

  // The whole coder pipeline holds while the packer refuses a segment
  assign advance = pack_accept || !concat_pack_seg.valid;

  // ==========================================================================
  // Input FIFO
  // ==========================================================================
  pag_bcode_fifo #(
      .RAD_HARD(RAD_HARD)
  ) u_fifo (
      .clk                    (clk),
      .rst_tmr_n              (rst_tmr_n),
      .seq_admit              (seq_core_rec.valid),
      .bcode_seq_credit       (bcode_seq_credit),
      .mode_bcode_hdr_valid   (mode_bcode_hdr_valid),
      .mode_bcode_hdr         (mode_bcode_hdr),
      .mode_bcode_line_valid  (mode_bcode_line_valid),
      .mode_bcode_line        (mode_bcode_line),
      .fifo_walk_empty        (fifo_walk_empty),
      .fifo_walk_hdr          (fifo_walk_hdr),
      .walk_fifo_pop          (walk_fifo_pop),
      .walk_fifo_read         (walk_fifo_read),
      .walk_fifo_line         (walk_fifo_line),
      .fifo_words_line        (fifo_words_line),
      .fifo_line_corrected    (fifo_line_corrected),
      .fifo_line_uncorrectable(fifo_line_uncorrectable),
      .fifo_refused           (fifo_refused),
      .fifo_used              (fifo_used),
      .fifo_outstanding       (fifo_outstanding),
      .fifo_quiet             (fifo_quiet),
      .fifo_tmr_error         (fifo_tmr_error)
  );

  // ==========================================================================
  // Coder pipeline
  // ==========================================================================
  pag_bcode_walk #(
      .RAD_HARD(RAD_HARD)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_tmr_n      (rst_tmr_n),
      .advance        (advance),
      .fifo_walk_empty(fifo_walk_empty),
      .fifo_walk_hdr  (fifo_walk_hdr),
      .walk_fifo_pop  (walk_fifo_pop),
      .walk_fifo_read (walk_fifo_read),
      .walk_fifo_line (walk_fifo_line),
      .walk_words_beat(walk_words_beat),
      .walk_run       (walk_run),
      .walk_tmr_error (walk_tmr_error)
  );

  pag_bcode_words u_words (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .advance                 (advance),
      .walk_words_beat         (walk_words_beat),
      .fifo_words_line         (fifo_words_line),
      .fifo_words_uncorrectable(fifo_line_uncorrectable),
      .seq_core_desc           (seq_core_desc),
      .words_concat_pairs      (words_concat_pairs)
  );

  pag_bcode_concat u_concat (
      .clk               (clk),
      .rst_n             (rst_n),
      .advance           (advance),
      .words_concat_pairs(words_concat_pairs),
      .concat_pack_seg   (concat_pack_seg)
  );

  pag_bcode_pack #(
      .RAD_HARD(RAD_HARD)
  ) u_pack (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_tmr_n               (rst_tmr_n),
      .concat_pack_seg         (concat_pack_seg),
      .pack_accept             (pack_accept),
      .bcode_link_wr           (bcode_link_wr),
      .link_bcode_space        (link_bcode_space),
      .bcode_seq_frame_done    (bcode_seq_frame_done),
      .bcode_seq_frame_done_tag(bcode_seq_frame_done_tag),
      .pack_frame_flagged      (pack_frame_flagged),
      .pack_missing_slice      (pack_missing_slice),
      .pack_degraded_slice     (pack_degraded_slice),
      .pack_tmr_error          (pack_tmr_error),
      .pack_fill               (pack_fill),
      .pack_words_out          (pack_words_out),
      .pack_pad_before         (pack_pad_before),
      .pack_pad_after          (pack_pad_after),
      .pack_end_ahead          (pack_end_ahead),
      .pack_end_pending        (pack_end_pending),
      .pack_done_busy          (pack_done_busy)
  );

  // ==========================================================================
  // FIFO read errors
  // ==========================================================================
  // The check flags belong to the read of the cycle before. A block with an
  // uncorrectable line is reported once, after its last value line, so that
  // the sequencer owes its row a refresh and the log holds the failed lines.
  logic                  check_valid_q;
  logic                  check_last_q;
  logic [  BCOORD_W-1:0] check_brow_q;
  logic [  BCOORD_W-1:0] check_bcol_q;
  logic [LINE_IDX_W-1:0] check_line_q;
  logic [   BLK_DIM-1:0] failed_lines_q;
  logic [   BLK_DIM-1:0] failed_lines;
  logic                  line_corrected;
  logic                  line_uncorrectable;
  logic                  block_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= walk_fifo_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_last_q <= 1'b0;
      check_brow_q <= '0;
      check_bcol_q <= '0;
      check_line_q <= '0;
    end else if (walk_fifo_read) begin
      check_last_q <= walk_fifo_pop;
      check_brow_q <= fifo_walk_hdr.brow;
      check_bcol_q <= fifo_walk_hdr.bcol;
      check_line_q <= walk_fifo_line;
    end
  end

  assign line_corrected     = check_valid_q && fifo_line_corrected;
  assign line_uncorrectable = check_valid_q && fifo_line_uncorrectable;
  assign failed_lines       = failed_lines_q | (BLK_DIM'(line_uncorrectable) << check_line_q);
  assign block_failed       = check_valid_q && check_last_q && (failed_lines != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_lines_q <= '0;
    end else if (check_valid_q) begin
      failed_lines_q <= check_last_q ? '0 : failed_lines;
    end
  end

  // A refused record is reported as a coder FIFO error with no failed
  // line. Records are a slot apart, so one waiting report is enough, and it
  // yields to a report or count of a failed line in the same cycle. The
  // report is held triplicated, since a flip of the pending bit alone would
  // count, log and owe a refusal that never happened.
  typedef struct packed {
    logic                pending;
    logic [BCOORD_W-1:0] brow;
    logic [BCOORD_W-1:0] bcol;
  } refused_t;

  refused_t refused_q;
  refused_t refused_d;
  logic     refused_report;
  logic     refused_tmr_error;

  assign refused_report = refused_q.pending && !block_failed && !line_uncorrectable;
  assign refused_d = fifo_refused ?
      '{pending: 1'b1, brow: mode_bcode_hdr.brow, bcol: mode_bcode_hdr.bcol}
      : '{pending: 1'b0, brow: refused_q.brow, bcol: refused_q.bcol};

  pag_tmr_reg #(
      .WIDTH      ($bits(refused_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_refused_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (fifo_refused || refused_report),
      .d_i    (refused_d),
      .q_o    (refused_q),
      .err_o  (refused_tmr_error)
  );

  // Drained when no record is between admission and push, the FIFO is empty
  // by its pointers and no line or refusal is waiting for its report, so
  // that a report on any earlier record has already been made. The credit
  // count is left out, because an upset can leave it wrong for as long as
  // records keep coming.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcode_seq_drained <= 1'b0;
    end else begin
      bcode_seq_drained <= fifo_quiet && fifo_walk_empty && !check_valid_q && !refused_q.pending;
    end
  end

  // ==========================================================================
  // Idle
  // ==========================================================================
  // A beat reaches the packer TailDepth advancing cycles after the walker
  // issues it, since every stage after the walker moves on the same advance.
  // The coder is idle when it is drained, no beat has been issued for that
  // many advances, and no frame end is pending or on its way to the
  // sequencer.
  localparam int TailW = 3;
  localparam logic [TailW-1:0] TailDepth = TailW'(7);

  logic             walk_issue;
  logic [TailW-1:0] tail_q;
  logic [TailW-1:0] tail_d;
  logic             tail_tmr_error;

  assign walk_issue = advance && !fifo_walk_empty;
  assign tail_d     = walk_issue ? '0 : tail_q + TailW'(1);

  pag_tmr_reg #(
      .WIDTH      (TailW),
      .RESET_VALUE(TailDepth),
      .RAD_HARD   (RAD_HARD)
  ) u_tail_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (walk_issue || (advance && (tail_q != TailDepth))),
      .d_i    (tail_d),
      .q_o    (tail_q),
      .err_o  (tail_tmr_error)
  );

  assign bcode_seq_idle = fifo_quiet && fifo_walk_empty && (tail_q == TailDepth)
      && !pack_end_pending && !pack_done_busy;

  // ==========================================================================
  // Events
  // ==========================================================================
  logic tmr_error_q;
  logic cf_corrected_q;
  logic cf_uncorrectable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_error_q        <= 1'b0;
      cf_corrected_q     <= 1'b0;
      cf_uncorrectable_q <= 1'b0;
      bcode_mon_log      <= '0;
      bcode_seq_owe      <= '0;
    end else begin
      tmr_error_q        <= fifo_tmr_error || walk_tmr_error || pack_tmr_error || tail_tmr_error
          || refused_tmr_error;
      cf_corrected_q <= line_corrected;
      cf_uncorrectable_q <= line_uncorrectable || refused_report;
      if (block_failed) begin
        bcode_mon_log <= '{
            valid: 1'b1,
            code: LOG_CF_UNCORR,
            detail: 24'({failed_lines, check_bcol_q, check_brow_q})
        };
        bcode_seq_owe <= '{valid: 1'b1, brow: check_brow_q};
      end else begin
        bcode_mon_log <= '{
            valid: refused_report,
            code: LOG_CF_UNCORR,
            detail: 24'({BLK_DIM'(0), refused_q.bcol, refused_q.brow})
        };
        bcode_seq_owe <= '{valid: refused_report, brow: refused_q.brow};
      end
    end
  end

  assign bcode_mon_evt.frame_out        = bcode_seq_frame_done;
  assign bcode_mon_evt.frame_flagged    = pack_frame_flagged;
  assign bcode_mon_evt.missing_slice    = pack_missing_slice;
  assign bcode_mon_evt.degraded_slice   = pack_degraded_slice;
  assign bcode_mon_evt.cf_corrected     = cf_corrected_q;
  assign bcode_mon_evt.cf_uncorrectable = cf_uncorrectable_q;
  assign bcode_mon_evt.tmr_error        = tmr_error_q;

  // ==========================================================================
  // Unused
  // ==========================================================================
  // Only the admission strobe of a record is needed here, the rest is for
  // the checker
  logic unused_rec;
  assign unused_rec = ^{seq_core_rec[$bits(
      rec_t
  )-2:0], fifo_used, fifo_outstanding, walk_run, pack_fill, pack_words_out, pack_pad_before,
      pack_pad_after, pack_end_ahead, pack_end_pending};

endmodule
