// ============================================================================
// pag_mode.sv : mode decision, rate control and reconstruction
// ============================================================================

module pag_mode
  import pag_pkg::*;
  import pag_mode_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic           [         2:0] rst_tmr_n,
    // records and descriptors
    input  rec_t                          seq_core_rec,
    input  frame_desc_t    [NUM_TAGS-1:0] seq_core_desc,
    // block lines
    input  logic                          blockscan_mode_line_valid,
    input  line_t                         blockscan_mode_line,
    input  logic                          blockscan_mode_line_zeroed,
    input  logic                          refstore_mode_line_valid,
    input  line_t                         refstore_mode_line,
    input  logic                          refstore_mode_ded,
    input  logic                          refstore_mode_poison,
    // rate control
    input  logic           [   OCC_W-1:0] link_mode_occupancy,
    // LATENT path
    output latent_line_t                  mode_latent_line,
    input  latent_result_t                dec_mode_result,
    input  latent_rec_t                   dec_mode_rec,
    input  logic           [         1:0] wstore_mode_bank_error,
    input  norm_limits_t   [         1:0] wstore_mode_norm_limits,
    // reconstruction
    output wb_t                           mode_refstore_wb,
    // coder
    output logic                          mode_bcode_hdr_valid,
    output sym_hdr_t                      mode_bcode_hdr,
    output logic                          mode_bcode_line_valid,
    output value_line_t                   mode_bcode_line,
    // monitor
    output mode_evt_t                     mode_mon_evt,
    output log_req_t                      mode_mon_log,
    // latent-norm snapshot
    output norm_snap_t                    mode_wstore_norm_snap
);

  // slot cycles, counted from the record (cycle A)
  localparam int LevelCycle = 2;
  localparam int LineFirst = LAT_READ;
  localparam int LineLast = LAT_READ + BLK_DIM - 1;
  localparam int HandCycle1 = LevelCycle + SLOT_CYCLES;
  localparam int HandCycle2 = HandCycle1 + SLOT_CYCLES;
  localparam int DecisionCycle = HandCycle2 + SLOT_CYCLES;
  localparam int HandCycle3 = DecisionCycle + SLOT_CYCLES;
  localparam int FinalCycle = LAT_WB - 2;
  localparam int HeaderCycle = LAT_WB - 1;

  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    logic [LEVEL_W-1:0]    level;
    line_t                 cur;
    line_t                 ref_pix;
  } ring_word_t;

  typedef logic signed [RES_W-1:0] diff_t;
  typedef logic signed [RES_W+1:0] wide_t;

  // slice bound: E at level 0, max(E, 2^(L-1)) above
  function automatic logic [BOUND_W-1:0] slice_bound(input logic [LEVEL_W-1:0] level,
                                                     input logic [E_W-1:0] e);
    logic [BOUND_W-1:0] step;
    if (level == '0) return BOUND_W'(e);
    step = BOUND_W'(1) << (level - LEVEL_W'(1));
    return (BOUND_W'(e) > step) ? BOUND_W'(e) : step;
  endfunction

  // ==========================================================================
  // Record capture (cycle A)
  // ==========================================================================
  logic               rec_block;
  logic [SLOT_SPAN:1] slot_q;  // bit k: a record started k cycles ago
  logic [ LineLast:1] block_q;  // the same for block records
  rec_t               rec_s1;
  logic [    E_W-1:0] e_s1;

  assign rec_block = seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q  <= '0;
      block_q <= '0;
    end else begin
      slot_q  <= {slot_q[SLOT_SPAN-1:1], seq_core_rec.valid};
      block_q <= {block_q[LineLast-1:1], rec_block};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_s1 <= '0;
      e_s1   <= '0;
    end else if (seq_core_rec.valid) begin
      rec_s1 <= seq_core_rec;
      e_s1   <= seq_core_desc[seq_core_rec.tag].hdr.cfg.e;
    end
  end

  // ==========================================================================
  // Slice level (cycles A to A+2)
  // ==========================================================================
  logic [LEVEL_W-1:0] level_a2;
  logic               level_err;

  pag_mode_level #(
      .RAD_HARD(RAD_HARD)
  ) u_level (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_tmr_n    (rst_tmr_n),
      .slice_start_i(rec_block && seq_core_rec.first),
      .occupancy_i  (link_mode_occupancy),
      .thresh_i     (seq_core_desc[seq_core_rec.tag].hdr.cfg.rc_thresh),
      .level_o      (level_a2),
      .err_o        (level_err)
  );

  // ==========================================================================
  // Record context chain
  // ==========================================================================
  // Records are at least a slot apart, so each context register is read for
  // at most the eight cycles after it loads and hands on before it is reused.
  // The decision is ready from cycle A+20. The LATENT comparison, taken in
  // cycles A+39 and A+40, enters in the last hand-on in cycle A+41, and so
  // does the latent-norm judgement of an end record.
  slot_ctx_t                    ctx_d3;
  slot_ctx_t                    ctx_s3;
  slot_ctx_t                    ctx_s11;
  slot_ctx_t                    ctx_d19;
  slot_ctx_t                    ctx_s19;
  slot_ctx_t                    ctx_d27;
  slot_ctx_t                    ctx_s27;
  slot_ctx_t                    ctx_s35;
  slot_ctx_t                    ctx_d42;
  slot_ctx_t                    ctx_s42;
  logic      [         E_W-1:0] e_s3;
  mode_e                        decide_mode;
  logic      [     BLK_DIM-1:0] decide_subst_lines;
  logic                         decide_forced;
  logic      [BLOCK_BITS_W-1:0] decide_bits;
  logic                         latent_wins;
  logic                         count_norm_skip_s17;
  logic                         norm_flag;
  logic                         norm_unmeasured;

  always_comb begin
    ctx_d3               = '0;
    ctx_d3.hdr.kind      = rec_s1.kind;
    ctx_d3.hdr.mode      = MODE_SKIP;
    ctx_d3.hdr.tag       = rec_s1.tag;
    ctx_d3.hdr.brow      = rec_s1.brow;
    ctx_d3.hdr.bcol      = rec_s1.bcol;
    ctx_d3.hdr.first     = rec_s1.first;
    ctx_d3.hdr.last      = rec_s1.last;
    ctx_d3.hdr.owed      = rec_s1.owed;
    ctx_d3.hdr.bad_rows  = rec_s1.bad_rows;
    ctx_d3.hdr.truncated = rec_s1.truncated;
    ctx_d3.hdr.aborted   = rec_s1.aborted;
    if (rec_s1.kind == REC_BLOCK) begin
      ctx_d3.hdr.level  = level_a2;
      ctx_d3.abort_skip = rec_s1.abort_skip;
      ctx_d3.norm_skip  = rec_s1.ecc_ignore || rec_s1.abort_skip || (rec_s1.bad_rows != '0);
    end
  end

  // reference and line-buffer causes of the counting pass
  always_comb begin
    ctx_d19 = ctx_s11;
    if (ctx_s11.hdr.kind == REC_BLOCK) begin
      ctx_d19.norm_skip = ctx_s11.norm_skip || count_norm_skip_s17;
    end
  end

  always_comb begin
    ctx_d27 = ctx_s19;
    if (ctx_s19.hdr.kind == REC_BLOCK) begin
      ctx_d27.hdr.mode        = decide_mode;
      ctx_d27.hdr.subst_lines = decide_subst_lines;
      ctx_d27.forced          = decide_forced;
    end
  end

  always_comb begin
    ctx_d42 = ctx_s35;
    if (latent_wins) begin
      ctx_d42.hdr.mode = MODE_LATENT;
    end
    if (ctx_s35.hdr.kind == REC_FRAME_END) begin
      ctx_d42.hdr.norm_flag       = norm_flag;
      ctx_d42.hdr.norm_unmeasured = norm_unmeasured;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_s3  <= '0;
      e_s3    <= '0;
      ctx_s11 <= '0;
      ctx_s19 <= '0;
      ctx_s27 <= '0;
      ctx_s35 <= '0;
      ctx_s42 <= '0;
    end else begin
      if (slot_q[LevelCycle]) begin
        ctx_s3 <= ctx_d3;
        e_s3   <= e_s1;
      end
      if (slot_q[HandCycle1]) begin
        ctx_s11 <= ctx_s3;
      end
      if (slot_q[HandCycle2]) begin
        ctx_s19 <= ctx_d19;
      end
      if (slot_q[DecisionCycle]) begin
        ctx_s27 <= ctx_d27;
      end
      if (slot_q[HandCycle3]) begin
        ctx_s35 <= ctx_s27;
      end
      if (slot_q[FinalCycle]) begin
        ctx_s42 <= ctx_d42;
      end
    end
  end

  // ==========================================================================
  // Counting pass: line input (cycles A+3 to A+10)
  // ==========================================================================
  logic                       line_valid_s3;
  logic      [LINE_IDX_W-1:0] line_index_s3;
  line_t                      cur_s3;
  line_tag_t                  tag_s3;

  assign line_valid_s3 = |block_q[LineLast:LineFirst];

  always_comb begin
    line_index_s3 = '0;
    for (int r = 0; r < BLK_DIM; r++) begin
      if (block_q[LineFirst+r]) line_index_s3 = LINE_IDX_W'(r);
    end
  end

  // A line flagged zero-filled is coded as zeros whatever data came with it
  assign cur_s3 = blockscan_mode_line_zeroed ? line_t'('0) : blockscan_mode_line;

  always_comb begin
    tag_s3        = '0;
    tag_s3.valid  = line_valid_s3;
    tag_s3.line   = line_index_s3;
    tag_s3.zeroed = line_valid_s3 && blockscan_mode_line_zeroed;
    tag_s3.ded    = line_valid_s3 && refstore_mode_ded;
    tag_s3.poison = line_valid_s3 && refstore_mode_poison;
  end

  // ==========================================================================
  // Counting pass: SKIP bound
  // ==========================================================================
  line_tag_t                tag_s4;
  line_tag_t                tag_d5;
  line_tag_t                tag_s5;
  line_tag_t                tag_s6;
  diff_t     [LINE_PIX-1:0] diff_s4;
  logic      [ BOUND_W-1:0] bound_s4;
  logic      [LINE_PIX-1:0] within_s4;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      within_s4[c] = (diff_s4[c] <= diff_t'({1'b0, bound_s4}))
                  && (diff_s4[c] >= -diff_t'({1'b0, bound_s4}));
    end
    tag_d5         = tag_s4;
    tag_d5.skip_ok = &within_s4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s4 <= '0;
      tag_s5 <= '0;
      tag_s6 <= '0;
    end else begin
      tag_s4 <= tag_s3;
      tag_s5 <= tag_d5;
      tag_s6 <= tag_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid_s3) begin
      for (int c = 0; c < LINE_PIX; c++) begin
        diff_s4[c] <= diff_t'({1'b0, cur_s3[c]}) - diff_t'({1'b0, refstore_mode_line[c]});
      end
      bound_s4 <= slice_bound(ctx_s3.hdr.level, e_s3);
    end
  end

  // ==========================================================================
  // Counting pass: values and bit counts
  // ==========================================================================
  value_line_t                    count_raw_s6;
  value_line_t                    count_intra_s6;
  logic                           count_valid_s6;
  logic        [  LINE_IDX_W-1:0] count_line_s6;
  logic        [     LEVEL_W-1:0] count_level_s6;
  line_t                          count_quant_s6;
  line_t                          count_ref_s6;
  logic                           count_done;
  logic        [BLOCK_BITS_W-1:0] count_raw_pairs;
  logic        [BLOCK_BITS_W-1:0] count_intra_pairs;
  logic                           count_skip_ok;
  logic        [     BLK_DIM-1:0] count_zeroed;
  logic                           count_ded;
  logic                           count_poison;

  pag_mode_values u_count_values (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(line_valid_s3),
      .line_i (line_index_s3),
      .level_i(ctx_s3.hdr.level),
      .cur_i  (cur_s3),
      .ref_i  (refstore_mode_line),
      .valid_o(count_valid_s6),
      .line_o (count_line_s6),
      .level_o(count_level_s6),
      .raw_o  (count_raw_s6),
      .intra_o(count_intra_s6),
      .quant_o(count_quant_s6),
      .ref_o  (count_ref_s6)
  );

  pag_mode_count u_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .tag_i       (tag_s6),
      .raw_i       (count_raw_s6),
      .intra_i     (count_intra_s6),
      .done_o      (count_done),
      .raw_bits_o  (count_raw_pairs),
      .intra_bits_o(count_intra_pairs),
      .skip_ok_o   (count_skip_ok),
      .zeroed_o    (count_zeroed),
      .ded_o       (count_ded),
      .poison_o    (count_poison)
  );

  // The counts change with the next block's first line, so the causes that
  // leave the block out of the latent norm are kept for the hand-on of A+18.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_norm_skip_s17 <= 1'b0;
    end else if (count_done) begin
      count_norm_skip_s17 <= count_ded || count_poison || (count_zeroed != '0);
    end
  end

  // ==========================================================================
  // Decision (cycles A+16 to A+19)
  // ==========================================================================
  pag_mode_decide #(
      .LATENT(LATENT)
  ) u_decide (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture_i    (count_done),
      .raw_pairs_i  (count_raw_pairs),
      .intra_pairs_i(count_intra_pairs),
      .skip_ok_i    (count_skip_ok),
      .zeroed_i     (count_zeroed),
      .ded_i        (count_ded),
      .poison_i     (count_poison),
      .abort_skip_i (ctx_s11.abort_skip),
      .owed_i       (ctx_s11.hdr.owed),
      .bad_rows_i   (ctx_s11.hdr.bad_rows),
      .mode_o       (decide_mode),
      .subst_lines_o(decide_subst_lines),
      .forced_o     (decide_forced),
      .bits_o       (decide_bits)
  );

  // ==========================================================================
  // Write-back pass: line ring (cycles A+3 to A+38)
  // ==========================================================================
  // The decision needs every line of the block, so lines are kept as indices
  // and coded a second time on their way out. This stores 166 bits a line
  // where keeping every candidate would store over 400.
  ring_word_t ring_in;
  ring_word_t ring_out;
  logic       ring_valid_out;
  logic       ring_err;

  always_comb begin
    ring_in.line    = line_index_s3;
    ring_in.level   = ctx_s3.hdr.level;
    ring_in.cur     = cur_s3;
    ring_in.ref_pix = refstore_mode_line;
  end

  pag_mode_ring #(
      .WIDTH   ($bits(ring_word_t)),
      .RAD_HARD(RAD_HARD)
  ) u_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_tmr_n(rst_tmr_n),
      .valid_i  (line_valid_s3),
      .data_i   (ring_in),
      .valid_o  (ring_valid_out),
      .data_o   (ring_out),
      .err_o    (ring_err)
  );

  // ==========================================================================
  // Write-back pass: values (cycles A+38 to A+41)
  // ==========================================================================
  logic                         out_valid_s41;
  logic        [LINE_IDX_W-1:0] out_line_s41;
  logic        [   LEVEL_W-1:0] out_level_s41;
  value_line_t                  out_raw_s41;
  value_line_t                  out_intra_s41;
  line_t                        out_quant_s41;
  line_t                        out_ref_s41;

  pag_mode_values u_out_values (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(ring_valid_out),
      .line_i (ring_out.line),
      .level_i(ring_out.level),
      .cur_i  (ring_out.cur),
      .ref_i  (ring_out.ref_pix),
      .valid_o(out_valid_s41),
      .line_o (out_line_s41),
      .level_o(out_level_s41),
      .raw_o  (out_raw_s41),
      .intra_o(out_intra_s41),
      .quant_o(out_quant_s41),
      .ref_o  (out_ref_s41)
  );

  // ==========================================================================
  // Write-back pass: reconstruction candidates (cycle A+41)
  // ==========================================================================
  logic                         out_valid_s42;
  logic        [LINE_IDX_W-1:0] out_line_s42;
  value_line_t                  out_raw_s42;
  value_line_t                  out_intra_s42;
  line_t                        out_ref_s42;
  line_t                        out_rec_raw_s42;
  line_t                        out_rec_intra_s42;
  line_t                        rec_raw_d42;
  line_t                        rec_intra_d42;

  always_comb begin
    for (int c = 0; c < LINE_PIX; c++) begin
      wide_t raw_sum;
      wide_t intra_rec;
      raw_sum = wide_t'({1'b0, out_ref_s41[c]})
              + (wide_t'(signed'(out_raw_s41[c])) <<< out_level_s41);
      if (raw_sum < 0) begin
        rec_raw_d42[c] = '0;
      end else if (raw_sum > wide_t'(IDX_MAX)) begin
        rec_raw_d42[c] = IDX_W'(IDX_MAX);
      end else begin
        rec_raw_d42[c] = IDX_W'(raw_sum);
      end
      intra_rec = wide_t'({1'b0, out_quant_s41[c]}) << out_level_s41;
      rec_intra_d42[c] = (intra_rec > wide_t'(IDX_MAX)) ? IDX_W'(IDX_MAX) : IDX_W'(intra_rec);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s42 <= 1'b0;
      out_line_s42  <= '0;
    end else begin
      out_valid_s42 <= out_valid_s41;
      if (out_valid_s41) begin
        out_line_s42 <= out_line_s41;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_s41) begin
      out_raw_s42       <= out_raw_s41;
      out_intra_s42     <= out_intra_s41;
      out_ref_s42       <= out_ref_s41;
      out_rec_raw_s42   <= rec_raw_d42;
      out_rec_intra_s42 <= rec_intra_d42;
    end
  end

  // LATENT candidates and the block's slice errors, from the LATENT path below
  value_line_t        latent_values_s42;
  line_t              latent_rec_s42;
  logic        [ 1:0] slice_error_s42;  // [0] encoder, [1] decoder

  // ==========================================================================
  // Outputs (cycle A+42, seen from A+43)
  // ==========================================================================
  mode_e              out_mode;
  logic               out_intra;
  value_line_t        out_values;
  line_t              out_pix;
  logic               slice_report;
  logic        [23:0] slice_detail;
  logic               norm_err;

  assign out_mode = ctx_s42.hdr.mode;
  assign out_intra = (out_mode == MODE_INTRA) || (out_mode == MODE_SUBST);

  // one report per block, at its header push
  assign slice_report = slot_q[HeaderCycle] && (ctx_s42.hdr.kind == REC_BLOCK)
                     && (slice_error_s42 != '0);
  assign slice_detail = {
    12'd0, slice_error_s42[1], slice_error_s42[0], ctx_s42.hdr.bcol, ctx_s42.hdr.brow
  };

  always_comb begin
    case (out_mode)
      MODE_RAW: begin
        out_values = out_raw_s42;
        out_pix    = out_rec_raw_s42;
      end
      MODE_INTRA, MODE_SUBST: begin
        out_values = out_intra_s42;
        out_pix    = out_rec_intra_s42;
      end
      MODE_LATENT: begin
        out_values = latent_values_s42;
        out_pix    = latent_rec_s42;
      end
      default: begin
        out_values = '0;
        out_pix    = out_ref_s42;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_bcode_hdr_valid  <= 1'b0;
      mode_bcode_hdr        <= '0;
      mode_bcode_line_valid <= 1'b0;
      mode_bcode_line       <= '0;
      mode_refstore_wb      <= '0;
      mode_mon_evt          <= '0;
      mode_mon_log          <= '0;
    end else begin
      mode_bcode_hdr_valid <= slot_q[HeaderCycle];
      if (slot_q[HeaderCycle]) begin
        mode_bcode_hdr <= ctx_s42.hdr;
      end

      mode_bcode_line_valid <= out_valid_s42;
      if (out_valid_s42) begin
        mode_bcode_line <= out_values;
      end

      mode_refstore_wb.valid <= out_valid_s42 && !ctx_s42.abort_skip;
      if (out_valid_s42) begin
        mode_refstore_wb.brow  <= ctx_s42.hdr.brow;
        mode_refstore_wb.bcol  <= ctx_s42.hdr.bcol;
        mode_refstore_wb.line  <= out_line_s42;
        mode_refstore_wb.pix   <= out_pix;
        mode_refstore_wb.intra <= out_intra;
      end

      mode_mon_evt.forced_intra_block <= slot_q[HeaderCycle] && ctx_s42.forced;
      mode_mon_evt.substituted_block  <= slot_q[HeaderCycle] && (ctx_s42.hdr.kind == REC_BLOCK)
                                      && (out_mode == MODE_SUBST);
      mode_mon_evt.slice_parity <= slice_report;
      mode_mon_evt.tmr_error <= level_err || ring_err || norm_err;

      mode_mon_log.valid <= slice_report;
      if (slice_report) begin
        mode_mon_log.code   <= LOG_SLICE_PARITY;
        mode_mon_log.detail <= slice_detail;
      end
    end
  end

  // ==========================================================================
  // LATENT path and latent norm
  // ==========================================================================
  norm_acc_t norm_state;

  if (LATENT) begin : g_latent
    pag_mode_latent u_latent (
        .clk             (clk),
        .rst_n           (rst_n),
        .record_valid_i  (seq_core_rec.valid),
        .record_bank_i   (seq_core_desc[seq_core_rec.tag].hdr.bank),
        .level_cycle_i   (slot_q[LevelCycle]),
        .hand_cycle1_i   (slot_q[HandCycle1]),
        .hand_cycle2_i   (slot_q[HandCycle2]),
        .decision_cycle_i(slot_q[DecisionCycle]),
        .hand_cycle3_i   (slot_q[HandCycle3]),
        .final_cycle_i   (slot_q[FinalCycle]),
        .line_valid_i    (line_valid_s3),
        .cur_i           (cur_s3),
        .ref_i           (refstore_mode_line),
        .tag_valid_i     (tag_s4.valid),
        .tag_line_i      (tag_s4.line),
        .bound_i         (bound_s4),
        .diff_i          (diff_s4),
        .mac_line_o      (mode_latent_line),
        .winner_bits_i   (decide_bits),
        .ctx_kind_i      (ctx_s35.hdr.kind),
        .ctx_mode_i      (ctx_s35.hdr.mode),
        .ctx_forced_i    (ctx_s35.forced),
        .dec_result_i    (dec_mode_result),
        .bank_error_i    (wstore_mode_bank_error),
        .wins_o          (latent_wins),
        .slice_error_o   (slice_error_s42),
        .out_line_i      (out_line_s42),
        .dec_line_i      (dec_mode_rec),
        .values_o        (latent_values_s42),
        .pix_o           (latent_rec_s42)
    );

    pag_mode_norm #(
        .RAD_HARD(RAD_HARD)
    ) u_norm (
        .clk           (clk),
        .rst_n         (rst_n),
        .rst_tmr_n     (rst_tmr_n),
        .desc_i        (seq_core_desc),
        .limits_i      (wstore_mode_norm_limits),
        .ctx_i         (ctx_s35),
        .result_cycle_i(slot_q[LAT_LATENT_OK]),
        .result_i      (dec_mode_result),
        .bank_error_i  (wstore_mode_bank_error),
        .flag_o        (norm_flag),
        .unmeasured_o  (norm_unmeasured),
        .header_ctx_i  (ctx_s42),
        .header_cycle_i(slot_q[HeaderCycle]),
        .snap_o        (mode_wstore_norm_snap),
        .state_o       (norm_state),
        .err_o         (norm_err)
    );
  end else begin : g_no_latent
    assign mode_latent_line      = '0;
    assign latent_wins           = 1'b0;
    assign latent_values_s42     = '0;
    assign latent_rec_s42        = '0;
    assign slice_error_s42       = '0;

    // no latents, so every frame is not measured
    assign norm_flag             = 1'b0;
    assign norm_unmeasured       = 1'b1;
    assign mode_wstore_norm_snap = '0;
    assign norm_state            = '0;
    assign norm_err              = 1'b0;

    logic unused_latent;
    assign unused_latent = ^{dec_mode_result, dec_mode_rec, decide_bits, wstore_mode_bank_error,
                             wstore_mode_norm_limits, ctx_s42.norm_skip};
  end

  // ==========================================================================
  // Unused inputs and taps
  // ==========================================================================
  // The line valids repeat the slot schedule and are checked against it by
  // the bound checker. The counting pass needs no reconstruction.
  logic unused_inputs;
  logic unused_taps;

  always_comb begin
    unused_inputs = blockscan_mode_line_valid ^ refstore_mode_line_valid ^ rec_s1.valid
                  ^ rec_s1.half;
    for (int t = 0; t < NUM_TAGS; t++) begin
      unused_inputs ^= ^{seq_core_desc[t].hdr.cfg.roi_w_blocks, seq_core_desc[t].hdr.cfg.roi_h_blocks,
                         seq_core_desc[t].hdr.bank, seq_core_desc[t].hdr.set_id,
                         seq_core_desc[t].frame_number, seq_core_desc[t].timestamp,
                         seq_core_desc[t].causes};
    end
  end

  assign unused_taps = ^{count_valid_s6, count_line_s6, count_level_s6, count_quant_s6,
                         count_ref_s6, norm_state};

endmodule
