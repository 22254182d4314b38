// ============================================================================
// pag_seq_assert.sv : sequencer checker
// ============================================================================

// The checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pag_seq_assert
  import pag_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ingest_seq_desc_valid,
    input logic        [     TAG_W-1:0] ingest_seq_desc_tag,
    input logic                         ingest_seq_trunc_valid,
    input logic        [     TAG_W-1:0] ingest_seq_trunc_tag,
    input logic                         ingest_seq_evt_valid,
    input slice_evt_t                   ingest_seq_evt,
    input logic                         seq_ingest_evt_ready,
    input logic        [  NUM_TAGS-1:0] seq_ingest_tag_busy,
    input logic                         seq_ingest_hold,
    input logic                         seq_ingest_flush,
    input rec_t                         seq_core_rec,
    input logic                         bcode_seq_credit,
    input logic                         bcode_seq_drained,
    input frame_desc_t [  NUM_TAGS-1:0] seq_core_desc,
    input logic                         bcode_seq_frame_done,
    input logic        [     TAG_W-1:0] bcode_seq_frame_done_tag,
    input logic                         seq_wstore_restart_busy,
    input logic                         seq_mon_admit,
    input seq_evt_t                     seq_mon_evt,
    input log_req_t                     seq_mon_log,
    input logic        [LINE_IDX_W-1:0] phase_q,
    input logic        [  NUM_TAGS-1:0] tag_started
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

  // ==========================================================================
  // Record issue
  // ==========================================================================
  a_rec_spacing :
  assert property (@(posedge clk) disable iff (in_reset)
    seq_core_rec.valid |=> !seq_core_rec.valid [* (SLOT_CYCLES - 1)])
  else $error("seq: records closer than one slot");

  a_rec_phase :
  assert property (@(posedge clk) disable iff (in_reset) seq_core_rec.valid |-> (phase_q == '0))
  else $error("seq: record off phase 0");

  a_rec_tag_busy :
  assert property (@(posedge clk) disable iff (in_reset)
    seq_core_rec.valid |-> (seq_ingest_tag_busy[seq_core_rec.tag] && tag_started[seq_core_rec.tag]))
  else $error("seq: record for tag %0d, which holds no started frame", seq_core_rec.tag);

  a_rec_credit :
  assert property (@(posedge clk) disable iff (in_reset) seq_core_rec.valid |-> $past(
      bcode_seq_credit
  ))
  else $error("seq: record issued without coder credit");

  // a frame after one of fewer than DRAIN_ROWS block rows starts drained
  logic small_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      small_frame_q <= 1'b0;
    end else if (seq_core_rec.valid && (seq_core_rec.kind == REC_FRAME_START)) begin
      small_frame_q <= (seq_core_desc[seq_core_rec.tag].hdr.cfg.roi_h_blocks
                        < BCOUNT_W'(DRAIN_ROWS));
    end
  end

  a_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_core_rec.valid && (seq_core_rec.kind == REC_FRAME_START) && small_frame_q) |->
      $past(
      bcode_seq_drained
  ))
  else $error("seq: frame started after a small frame before the coder drained");

  a_admit :
  assert property (@(posedge clk) disable iff (in_reset) seq_mon_admit == seq_core_rec.valid)
  else $error("seq: admission pulse differs from record valid");

  a_abort_block :
  assert property (@(posedge clk) disable iff (in_reset)
    (seq_core_rec.valid && seq_core_rec.abort_skip) |->
      ((seq_core_rec.kind == REC_BLOCK) && seq_core_rec.ecc_ignore))
  else $error("seq: abort record not an ECC-ignoring block");

  // BLOCK records of the last HAZARD_SLOTS slots, entry k from k + 1 cycles ago
  localparam int HistoryDepth = HAZARD_SLOTS * SLOT_CYCLES;

  typedef struct packed {
    logic                block;
    logic [BCOORD_W-1:0] brow;
    logic [BCOORD_W-1:0] bcol;
  } issued_t;

  issued_t issued_history_q[HistoryDepth];

  // synchronous reset, so that the history holds no unknown after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 0; age < HistoryDepth; age++) begin
        issued_history_q[age] <= '0;
      end
    end else begin
      issued_history_q[0] <= '{
          seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK),
          seq_core_rec.brow,
          seq_core_rec.bcol
      };
      for (int age = 1; age < HistoryDepth; age++) begin
        issued_history_q[age] <= issued_history_q[age-1];
      end
    end
  end

  for (genvar slot = 1; slot <= HAZARD_SLOTS; slot++) begin : g_hazard
    a_hazard :
    assert property (@(posedge clk) disable iff (in_reset)
      (seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK)) |->
        !(issued_history_q[slot*SLOT_CYCLES-1].block
          && (issued_history_q[slot*SLOT_CYCLES-1].brow == seq_core_rec.brow)
          && (issued_history_q[slot*SLOT_CYCLES-1].bcol == seq_core_rec.bcol)))
    else
      $error(
          "seq: block (%0d,%0d) issued again %0d slots later",
          seq_core_rec.brow,
          seq_core_rec.bcol,
          slot
      );
  end

  // ==========================================================================
  // Tags and queue
  // ==========================================================================
  a_desc_tag_free :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_seq_desc_valid |-> !seq_ingest_tag_busy[ingest_seq_desc_tag])
  else $error("seq: descriptor written to busy tag %0d", ingest_seq_desc_tag);

  a_done_tag_busy :
  assert property (@(posedge clk) disable iff (in_reset)
    bcode_seq_frame_done |->
      (seq_ingest_tag_busy[bcode_seq_frame_done_tag] && tag_started[bcode_seq_frame_done_tag]))
  else
    $error("seq: frame done for tag %0d, which holds no started frame", bcode_seq_frame_done_tag);

  a_evt_tag_busy :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_seq_evt_valid |-> seq_ingest_tag_busy[ingest_seq_evt.tag])
  else $error("seq: slice event for tag %0d, which is not busy", ingest_seq_evt.tag);

  a_evt_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    (ingest_seq_evt_valid && !seq_ingest_evt_ready) |=>
      (ingest_seq_evt_valid && $stable(
      ingest_seq_evt
  )))
  else $error("seq: slice event changed before it was taken");

  // ==========================================================================
  // Restart
  // ==========================================================================
  a_hold_busy :
  assert property (@(posedge clk) disable iff (in_reset) seq_ingest_hold == seq_wstore_restart_busy)
  else $error("seq: hold and restart busy differ");

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
    seq_ingest_flush |-> seq_ingest_hold ##1 (!seq_ingest_flush && !seq_ingest_hold))
  else $error("seq: flush not a single cycle ending the hold");

  a_flush_done :
  assert property (@(posedge clk) disable iff (in_reset)
    (seq_mon_evt.restart_done == seq_ingest_flush) && (seq_mon_log.valid == seq_ingest_flush))
  else $error("seq: restart done or log apart from the flush");

  // Truncation by tag as the parser reported it, and its value one cycle
  // earlier, when the record register was loaded
  logic [NUM_TAGS-1:0] truncated_q;
  logic [NUM_TAGS-1:0] truncated_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      truncated_q        <= '0;
      truncated_loaded_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (ingest_seq_desc_valid && (ingest_seq_desc_tag == TAG_W'(tag))) begin
          truncated_q[tag] <= 1'b0;
        end else if (ingest_seq_trunc_valid && (ingest_seq_trunc_tag == TAG_W'(tag))) begin
          truncated_q[tag] <= 1'b1;
        end
      end
      truncated_loaded_q <= truncated_q;
    end
  end

  a_abort_truncated :
  assert property (@(posedge clk) disable iff (in_reset)
    (seq_core_rec.valid && (seq_core_rec.kind == REC_FRAME_END) && seq_core_rec.aborted) |->
      (seq_core_rec.truncated == truncated_loaded_q[seq_core_rec.tag]))
  else $error("seq: aborted end of tag %0d differs from its truncation", seq_core_rec.tag);

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (in_reset) seq_ingest_flush |-> !seq_core_rec.valid)
  else $error("seq: record issued in the flush cycle");

  a_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {
        seq_core_rec.valid,
        seq_ingest_evt_ready,
        seq_ingest_tag_busy,
        seq_ingest_hold,
        seq_ingest_flush,
        seq_wstore_restart_busy,
        seq_mon_admit,
        seq_mon_evt,
        seq_mon_log.valid
      }
  ))
  else $error("seq: unknown control output");

endmodule
