// ============================================================================
// pag_mode_assert.sv : schedule and decision checks for pag_mode
// ============================================================================

module pag_mode_assert
  import pag_pkg::*;
  import pag_mode_pkg::*;
#(
    parameter bit LATENT = 1'b1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic           [     SLOT_SPAN:1] slot_q,
    input rec_t                              seq_core_rec,
    input frame_desc_t    [    NUM_TAGS-1:0] seq_core_desc,
    input logic           [             1:0] wstore_mode_bank_error,
    input logic                              blockscan_mode_line_valid,
    input logic                              refstore_mode_line_valid,
    input logic                              line_valid_s3,
    input latent_line_t                      mode_latent_line,
    input latent_result_t                    dec_mode_result,
    input latent_rec_t                       dec_mode_rec,
    input slot_ctx_t                         ctx_s3,
    input slot_ctx_t                         ctx_s35,
    input norm_acc_t                         norm_state,
    input logic                              count_done,
    input logic           [BLOCK_BITS_W-1:0] count_raw_pairs,
    input logic           [BLOCK_BITS_W-1:0] count_intra_pairs,
    input logic                              ring_valid_out,
    input wb_t                               mode_refstore_wb,
    input logic                              mode_bcode_hdr_valid,
    input sym_hdr_t                          mode_bcode_hdr,
    input logic                              mode_bcode_line_valid,
    input value_line_t                       mode_bcode_line,
    input mode_evt_t                         mode_mon_evt,
    input log_req_t                          mode_mon_log,
    input norm_snap_t                        mode_wstore_norm_snap
);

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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // ==========================================================================
  // Helpers
  // ==========================================================================
  logic                rec_block;
  logic                rec_abort;
  logic  [BLK_DIM-1:0] block_hdr_hist_q;
  mode_e               mode_held_q;
  mode_e               line_mode;
  logic  [LEVEL_W-1:0] slice_level_q;

  assign rec_block = seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK);
  assign rec_abort = rec_block && seq_core_rec.abort_skip;

  // mode of the block whose lines are leaving
  assign line_mode = mode_bcode_hdr_valid ? mode_bcode_hdr.mode : mode_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_hdr_hist_q <= '0;
      mode_held_q      <= MODE_SKIP;
      slice_level_q    <= '0;
    end else begin
      block_hdr_hist_q <= {
        block_hdr_hist_q[BLK_DIM-2:0], mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK)
      };
      if (mode_bcode_hdr_valid) begin
        mode_held_q <= mode_bcode_hdr.mode;
      end
      if (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK)) begin
        slice_level_q <= mode_bcode_hdr.level;
      end
    end
  end

  // weighted costs of the block whose counts are complete
  logic [SCALED_W-1:0] intra_scaled;
  logic [SCALED_W-1:0] intra_scaled_next;
  logic [SCALED_W-1:0] intra_scaled_prev;
  logic [SCALED_W-1:0] raw_scaled;
  logic                tie;
  logic                intra_by_one_step;
  logic                raw_by_one_step;

  assign intra_scaled = SCALED_W'(INTRA_WEIGHT) * SCALED_W'(count_intra_pairs + MODE_WORD_BITS);
  assign intra_scaled_next = intra_scaled + SCALED_W'(INTRA_WEIGHT * 2);
  assign intra_scaled_prev = intra_scaled - SCALED_W'(INTRA_WEIGHT * 2);
  assign raw_scaled = SCALED_W'(RAW_WEIGHT) * SCALED_W'(count_raw_pairs + MODE_WORD_BITS);
  assign tie = count_done && (intra_scaled == raw_scaled);
  // Pair lengths are even, so two bits of INTRA is the smallest step
  assign intra_by_one_step = count_done && (intra_scaled < raw_scaled)
                          && (intra_scaled_next > raw_scaled);
  assign raw_by_one_step   = count_done && (intra_scaled > raw_scaled)
                          && (intra_scaled_prev <= raw_scaled);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  a_record_spacing :
  assert property (seq_core_rec.valid |=> !seq_core_rec.valid [* SLOT_CYCLES - 1]);

  a_blockscan_line_in_slot :
  assert property (blockscan_mode_line_valid |-> line_valid_s3);

  a_refstore_line_in_slot :
  assert property (refstore_mode_line_valid |-> line_valid_s3);

  a_lines_present :
  assert property (line_valid_s3 && !ctx_s3.abort_skip
                   |-> blockscan_mode_line_valid && refstore_mode_line_valid);

  // ==========================================================================
  // Internal schedule
  // ==========================================================================
  a_count_done_time :
  assert property (rec_block |-> ##16 count_done);

  a_count_done_source :
  assert property (count_done |-> $past(rec_block, 16));

  a_ring_delay :
  assert property (line_valid_s3 |-> ##RING_DEPTH ring_valid_out);

  a_ring_source :
  assert property (ring_valid_out |-> $past(line_valid_s3, RING_DEPTH));

  // ==========================================================================
  // Header
  // ==========================================================================
  a_hdr_every_record :
  assert property (seq_core_rec.valid |-> ##LAT_WB mode_bcode_hdr_valid);

  a_hdr_source :
  assert property (mode_bcode_hdr_valid |-> $past(seq_core_rec.valid, LAT_WB));

  a_hdr_fields :
  assert property (seq_core_rec.valid |-> ##LAT_WB mode_bcode_hdr.kind == $past(
      seq_core_rec.kind, LAT_WB
  ) && mode_bcode_hdr.tag == $past(
      seq_core_rec.tag, LAT_WB
  ) && mode_bcode_hdr.brow == $past(
      seq_core_rec.brow, LAT_WB
  ) && mode_bcode_hdr.owed == $past(
      seq_core_rec.owed, LAT_WB
  ) && mode_bcode_hdr.truncated == $past(
      seq_core_rec.truncated, LAT_WB
  ) && mode_bcode_hdr.aborted == $past(
      seq_core_rec.aborted, LAT_WB
  ));

  a_mode_legal :
  assert property (mode_bcode_hdr_valid
                   |-> mode_bcode_hdr.mode
                       inside {MODE_INTRA, MODE_RAW, MODE_SKIP, MODE_LATENT, MODE_SUBST});

  a_subst_mask :
  assert property (mode_bcode_hdr_valid
                   |-> (mode_bcode_hdr.mode == MODE_SUBST) == (mode_bcode_hdr.subst_lines != '0));

  a_control_level :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.kind != REC_BLOCK)
                   |-> (mode_bcode_hdr.level == '0) && (mode_bcode_hdr.mode == MODE_SKIP));

  a_slice_level_held :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK)
                   && !mode_bcode_hdr.first |-> mode_bcode_hdr.level == slice_level_q);

  a_abort_skip :
  assert property (rec_abort |-> ##LAT_WB (mode_bcode_hdr.mode == MODE_SKIP)
                   ##0 !mode_refstore_wb.valid [* BLK_DIM]);

  a_forced_slice :
  assert property (rec_block && !seq_core_rec.abort_skip
                   && (seq_core_rec.owed || (seq_core_rec.bad_rows != '0))
                   |-> ##LAT_WB mode_bcode_hdr.mode inside {MODE_INTRA, MODE_SUBST});

  // ==========================================================================
  // Lines
  // ==========================================================================
  a_block_lines :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK)
                   |-> mode_bcode_line_valid [* BLK_DIM]);

  a_lines_follow_block :
  assert property (mode_bcode_line_valid
                   |-> (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK))
                       || (block_hdr_hist_q[BLK_DIM-2:0] != '0));

  a_skip_lines_zero :
  assert property (mode_bcode_line_valid && (line_mode == MODE_SKIP) |-> mode_bcode_line == '0);

  a_wb_with_line :
  assert property (mode_refstore_wb.valid |-> mode_bcode_line_valid);

  a_wb_starts_with_block :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK)
                   && (mode_bcode_hdr.mode != MODE_SKIP)
                   |-> mode_refstore_wb.valid && (mode_refstore_wb.line == '0));

  a_wb_line_order :
  assert property (mode_refstore_wb.valid && (mode_refstore_wb.line != LINE_IDX_W'(BLK_DIM - 1))
                   |=> mode_refstore_wb.valid
                       && (mode_refstore_wb.line == $past(
      mode_refstore_wb.line
  ) + 1'b1));

  a_wb_intra_flag :
  assert property (mode_refstore_wb.valid
                   |-> mode_refstore_wb.intra == (line_mode inside {MODE_INTRA, MODE_SUBST}));

  a_wb_in_range :
  assert property (mode_refstore_wb.valid
                   |-> (mode_refstore_wb.pix[0] <= IDX_W'(IDX_MAX))
                       && (mode_refstore_wb.pix[1] <= IDX_W'(IDX_MAX))
                       && (mode_refstore_wb.pix[2] <= IDX_W'(IDX_MAX))
                       && (mode_refstore_wb.pix[3] <= IDX_W'(IDX_MAX))
                       && (mode_refstore_wb.pix[4] <= IDX_W'(IDX_MAX))
                       && (mode_refstore_wb.pix[5] <= IDX_W'(IDX_MAX))
                       && (mode_refstore_wb.pix[6] <= IDX_W'(IDX_MAX))
                       && (mode_refstore_wb.pix[7] <= IDX_W'(IDX_MAX)));

  // ==========================================================================
  // LATENT path
  // ==========================================================================
  // Both builds pass these: the LATENT=0 build ties the results to zero, so
  // no LATENT block may appear there.
  localparam int ResultToHeader = LAT_WB - LAT_LATENT_OK;
  localparam int RecToWb = LAT_WB - LAT_LATENT_REC;

  a_latent_line_in_slot :
  assert property (mode_latent_line.valid |-> $past(line_valid_s3));

  a_latent_line_order :
  assert property (mode_latent_line.valid && (mode_latent_line.line != LINE_IDX_W'(BLK_DIM - 1))
                   |=> mode_latent_line.valid && (mode_latent_line.line == $past(
      mode_latent_line.line
  ) + 1'b1));

  a_latent_needs_result :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.mode == MODE_LATENT) |-> $past(
      dec_mode_result.valid && dec_mode_result.ok, ResultToHeader
  ));

  a_latent_not_forced :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.mode == MODE_LATENT)
                   |-> !mode_mon_evt.forced_intra_block && !mode_bcode_hdr.owed
                       && (mode_bcode_hdr.bad_rows == '0));

  a_latent_rec_line :
  assert property (mode_refstore_wb.valid && (line_mode == MODE_LATENT) |-> $past(
      dec_mode_rec.valid, RecToWb
  ) && ($past(
      dec_mode_rec.line, RecToWb
  ) == mode_refstore_wb.line));

  // A block is refused LATENT when its frame's weight bank is in error in
  // cycle A+40 (RAD_HARD=0). The bank is taken at admission, and the error
  // seen in A+40 is checked at the header push.
  localparam int Step5 = LAT_LATENT_OK + 1;
  logic [Step5-1:0] step5_bank_q;
  logic             step5_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step5_bank_q <= '0;
    end else begin
      step5_bank_q <= {step5_bank_q[Step5-2:0], seq_core_desc[seq_core_rec.tag].hdr.bank};
    end
  end

  assign step5_error = wstore_mode_bank_error[step5_bank_q[Step5-1]];

  a_latent_bank_clean :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.mode == MODE_LATENT) |-> !$past(
      step5_error, LAT_WB - Step5
  ));

  // a block whose result had a slice parity error is never LATENT
  logic result_slice_error;

  assign result_slice_error = dec_mode_result.valid
                           && (dec_mode_result.enc_error || dec_mode_result.dec_error);

  a_latent_slice_clean :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.mode == MODE_LATENT) |-> !$past(
      result_slice_error, ResultToHeader
  ));

  a_latent_lines_zero :
  assert property (mode_bcode_line_valid && (line_mode == MODE_LATENT) && !mode_bcode_hdr_valid
                   && !block_hdr_hist_q[0] |-> mode_bcode_line == '0);

  // ==========================================================================
  // Monitor events
  // ==========================================================================
  a_forced_event :
  assert property (mode_mon_evt.forced_intra_block
                   |-> mode_bcode_hdr_valid
                       && (mode_bcode_hdr.mode inside {MODE_INTRA, MODE_SUBST}));

  a_substituted_event :
  assert property (mode_mon_evt.substituted_block
                   == (mode_bcode_hdr_valid && (mode_bcode_hdr.mode == MODE_SUBST)));

  a_substituted_is_forced :
  assert property (mode_mon_evt.substituted_block |-> mode_mon_evt.forced_intra_block);

  // Once per block with a slice parity error, whatever its mode. The
  // LATENT=0 build reads no result, so only a report without one is wrong.
  a_slice_parity_source :
  assert property (mode_mon_evt.slice_parity
                   |-> mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK) && $past(
      result_slice_error, ResultToHeader
  ));

  if (LATENT) begin : g_latent
    a_slice_parity_event :
    assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK) && $past(
        result_slice_error, ResultToHeader
    ) |-> mode_mon_evt.slice_parity);
  end

  a_slice_parity_log :
  assert property (mode_mon_log.valid == mode_mon_evt.slice_parity);

  a_slice_parity_detail :
  assert property (mode_mon_log.valid
                   |-> (mode_mon_log.code == LOG_SLICE_PARITY)
                       && (mode_mon_log.detail[4:0] == mode_bcode_hdr.brow)
                       && (mode_mon_log.detail[9:5] == mode_bcode_hdr.bcol)
                       && (mode_mon_log.detail[10] == $past(
      dec_mode_result.enc_error, ResultToHeader
  )) && (mode_mon_log.detail[11] == $past(
      dec_mode_result.dec_error, ResultToHeader
  )) && (mode_mon_log.detail[23:12] == '0));

  // ==========================================================================
  // Latent norm
  // ==========================================================================
  // One pair of accumulators serves every frame, so at the decision stage
  // (A+40) every frame's records pass in order, from its start record to its
  // end record, and no record of the next frame comes in between.
  localparam int NormStage = LAT_LATENT_OK + 1;

  logic             norm_stage;
  logic             frame_open_q;
  logic [TAG_W-1:0] frame_tag_q;
  logic             frame_counted_q;

  assign norm_stage = slot_q[NormStage];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q    <= 1'b0;
      frame_tag_q     <= '0;
      frame_counted_q <= 1'b0;
    end else if (norm_stage) begin
      unique case (ctx_s35.hdr.kind)
        REC_FRAME_START: begin
          frame_open_q    <= 1'b1;
          frame_tag_q     <= ctx_s35.hdr.tag;
          frame_counted_q <= 1'b0;
        end
        REC_FRAME_END: begin
          frame_open_q <= 1'b0;
        end
        REC_BLOCK: begin
          frame_counted_q <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  a_norm_start_after_end :
  assert property (norm_stage && (ctx_s35.hdr.kind == REC_FRAME_START) |-> !frame_open_q);

  a_norm_record_in_frame :
  assert property (norm_stage && (ctx_s35.hdr.kind != REC_FRAME_START)
                   |-> frame_open_q && (ctx_s35.hdr.tag == frame_tag_q));

  a_norm_first_block_clear :
  assert property (norm_stage && (ctx_s35.hdr.kind == REC_BLOCK) && !frame_counted_q
                   |-> norm_state == '0);

  a_norm_bits_end_only :
  assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.kind != REC_FRAME_END)
                   |-> !mode_bcode_hdr.norm_flag && !mode_bcode_hdr.norm_unmeasured);

  a_norm_flag_measured :
  assert property (mode_bcode_hdr_valid && mode_bcode_hdr.norm_flag
                   |-> !mode_bcode_hdr.norm_unmeasured);

  if (LATENT) begin : g_norm
    a_norm_snap_with_end :
    assert property (mode_wstore_norm_snap.valid
                     == (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_FRAME_END)
                         && !mode_bcode_hdr.norm_unmeasured));

    a_norm_snap_flag :
    assert property (mode_wstore_norm_snap.valid
                     |-> mode_wstore_norm_snap.flag == mode_bcode_hdr.norm_flag);
  end else begin : g_no_norm
    a_norm_off :
    assert property (mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_FRAME_END)
                     |-> mode_bcode_hdr.norm_unmeasured && !mode_bcode_hdr.norm_flag);

    a_norm_no_snap :
    assert property (mode_wstore_norm_snap == '0);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Conditions are built from plain history registers so that hit counts can
  // be kept beside the cover statements for testbenches that require them.
  localparam int CountToHeader = LAT_WB - 16;

  logic [CountToHeader-1:0] tie_hist_q;
  logic [CountToHeader-1:0] intra_step_hist_q;
  logic [CountToHeader-1:0] raw_step_hist_q;
  logic [       LAT_WB-1:0] abort_hist_q;
  logic [  SLOT_CYCLES-1:0] block_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tie_hist_q        <= '0;
      intra_step_hist_q <= '0;
      raw_step_hist_q   <= '0;
      abort_hist_q      <= '0;
      block_hist_q      <= '0;
    end else begin
      tie_hist_q        <= {tie_hist_q[CountToHeader-2:0], tie};
      intra_step_hist_q <= {intra_step_hist_q[CountToHeader-2:0], intra_by_one_step};
      raw_step_hist_q   <= {raw_step_hist_q[CountToHeader-2:0], raw_by_one_step};
      abort_hist_q      <= {abort_hist_q[LAT_WB-2:0], rec_abort};
      block_hist_q      <= {block_hist_q[SLOT_CYCLES-2:0], rec_block};
    end
  end

  logic cov_tie_to_intra;
  logic cov_intra_by_one_step;
  logic cov_raw_by_one_step;
  logic cov_mode_skip;
  logic cov_mode_subst;
  logic cov_abort_skip;
  logic cov_level_max;
  logic cov_back_to_back;
  logic cov_mode_latent;
  logic cov_slice_parity;
  logic cov_norm_flagged;
  logic cov_norm_measured;

  assign cov_tie_to_intra      = mode_bcode_hdr_valid && tie_hist_q[CountToHeader-1]
                              && (mode_bcode_hdr.mode == MODE_INTRA);
  assign cov_intra_by_one_step = mode_bcode_hdr_valid && intra_step_hist_q[CountToHeader-1]
                              && (mode_bcode_hdr.mode == MODE_INTRA);
  assign cov_raw_by_one_step   = mode_bcode_hdr_valid && raw_step_hist_q[CountToHeader-1]
                              && (mode_bcode_hdr.mode == MODE_RAW);
  assign cov_mode_skip         = mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK)
                              && (mode_bcode_hdr.mode == MODE_SKIP) && !abort_hist_q[LAT_WB-1];
  assign cov_mode_subst = mode_bcode_hdr_valid && (mode_bcode_hdr.mode == MODE_SUBST);
  assign cov_abort_skip = mode_bcode_hdr_valid && abort_hist_q[LAT_WB-1];
  assign cov_level_max = mode_bcode_hdr_valid && (mode_bcode_hdr.level == LEVEL_W'(NUM_THRESH));
  assign cov_back_to_back = rec_block && block_hist_q[SLOT_CYCLES-1];
  assign cov_mode_latent = mode_bcode_hdr_valid && (mode_bcode_hdr.mode == MODE_LATENT);
  assign cov_slice_parity = mode_mon_evt.slice_parity;
  assign cov_norm_flagged = mode_bcode_hdr_valid && mode_bcode_hdr.norm_flag;
  assign cov_norm_measured = mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_FRAME_END)
                          && !mode_bcode_hdr.norm_unmeasured && !mode_bcode_hdr.norm_flag;

  c_tie_to_intra :
  cover property (cov_tie_to_intra);
  c_intra_by_one_step :
  cover property (cov_intra_by_one_step);
  c_raw_by_one_step :
  cover property (cov_raw_by_one_step);
  c_mode_skip :
  cover property (cov_mode_skip);
  c_mode_subst :
  cover property (cov_mode_subst);
  c_abort_skip :
  cover property (cov_abort_skip);
  c_level_max :
  cover property (cov_level_max);
  c_back_to_back :
  cover property (cov_back_to_back);
  c_mode_latent :
  cover property (cov_mode_latent);
  c_slice_parity :
  cover property (cov_slice_parity);
  c_norm_flagged :
  cover property (cov_norm_flagged);
  c_norm_measured :
  cover property (cov_norm_measured);

  int unsigned hits_tie_to_intra;
  int unsigned hits_intra_by_one_step;
  int unsigned hits_raw_by_one_step;
  int unsigned hits_mode_skip;
  int unsigned hits_mode_subst;
  int unsigned hits_abort_skip;
  int unsigned hits_level_max;
  int unsigned hits_back_to_back;
  int unsigned hits_mode_latent;
  int unsigned hits_slice_parity;
  int unsigned hits_norm_flagged;
  int unsigned hits_norm_measured;

  // Counts run on through resets, so a testbench sees every hit of the run
  initial begin
    hits_tie_to_intra      = 0;
    hits_intra_by_one_step = 0;
    hits_raw_by_one_step   = 0;
    hits_mode_skip         = 0;
    hits_mode_subst        = 0;
    hits_abort_skip        = 0;
    hits_level_max         = 0;
    hits_back_to_back      = 0;
    hits_mode_latent       = 0;
    hits_slice_parity      = 0;
    hits_norm_flagged      = 0;
    hits_norm_measured     = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      hits_tie_to_intra      <= hits_tie_to_intra + cov_tie_to_intra;
      hits_intra_by_one_step <= hits_intra_by_one_step + cov_intra_by_one_step;
      hits_raw_by_one_step   <= hits_raw_by_one_step + cov_raw_by_one_step;
      hits_mode_skip         <= hits_mode_skip + cov_mode_skip;
      hits_mode_subst        <= hits_mode_subst + cov_mode_subst;
      hits_abort_skip        <= hits_abort_skip + cov_abort_skip;
      hits_level_max         <= hits_level_max + cov_level_max;
      hits_back_to_back      <= hits_back_to_back + cov_back_to_back;
      hits_mode_latent       <= hits_mode_latent + cov_mode_latent;
      hits_slice_parity      <= hits_slice_parity + cov_slice_parity;
      hits_norm_flagged      <= hits_norm_flagged + cov_norm_flagged;
      hits_norm_measured     <= hits_norm_measured + cov_norm_measured;
    end
  end

endmodule
