// ============================================================================
// pag_bcode_walk.sv : record walker, one beat per cycle
// ============================================================================

module pag_bcode_walk
  import pag_pkg::*;
  import pag_bcode_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [           2:0] rst_tmr_n,
    input  logic                      advance,
    // record at the FIFO head
    input  logic                      fifo_walk_empty,
    input  sym_hdr_t                  fifo_walk_hdr,
    output logic                      walk_fifo_pop,
    output logic                      walk_fifo_read,
    output logic     [LINE_IDX_W-1:0] walk_fifo_line,
    // beat to the word stage
    output beat_t                     walk_words_beat,
    // state for the checker
    output logic     [     RUN_W-1:0] walk_run,
    output logic                      walk_tmr_error
);

  // ==========================================================================
  // Beat position and skip run
  // ==========================================================================
  logic [LINE_IDX_W-1:0] beat_index_q;
  logic [LINE_IDX_W-1:0] beat_index_d;
  logic [     RUN_W-1:0] run_q;
  logic [     RUN_W-1:0] run_d;
  logic                  issue;

  assign issue = advance && !fifo_walk_empty;

  pag_tmr_reg #(
      .WIDTH      (LINE_IDX_W + RUN_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_state_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (issue),
      .d_i    ({beat_index_d, run_d}),
      .q_o    ({beat_index_q, run_q}),
      .err_o  (walk_tmr_error)
  );

  // ==========================================================================
  // Beats of the head record
  // ==========================================================================
  sym_hdr_t                  hdr;
  logic                      is_block;
  logic                      is_skip;
  logic                      has_values;
  logic     [LINE_IDX_W-1:0] final_beat;
  logic                      final_beat_now;
  logic                      first_beat;
  logic     [     RUN_W-1:0] run_next;
  beat_t                     beat;

  assign hdr            = fifo_walk_hdr;
  assign is_block       = (hdr.kind == REC_BLOCK);
  assign is_skip        = is_block && (hdr.mode == MODE_SKIP);
  assign has_values     = is_block && !is_skip;
  assign first_beat     = (beat_index_q == '0);
  assign final_beat_now = (beat_index_q == final_beat);
  assign run_next       = run_q + RUN_W'(1);

  // SKIP takes one beat, LATENT two lines, INTRA, RAW and substituted eight
  always_comb begin
    final_beat = '0;
    if (has_values) begin
      final_beat = (hdr.mode == MODE_LATENT) ? LINE_IDX_W'(1) : LINE_IDX_W'(BLK_DIM - 1);
    end
  end

  always_comb begin
    beat             = '0;
    beat.valid       = 1'b1;
    beat.tag         = hdr.tag;
    beat.brow        = hdr.brow;
    beat.level       = hdr.level;
    beat.owed        = hdr.owed;
    beat.bad_rows    = hdr.bad_rows;
    beat.truncated   = hdr.truncated;
    beat.aborted     = hdr.aborted;
    beat.mode        = hdr.mode;
    beat.subst_lines = hdr.subst_lines;
    beat.values      = has_values;
    beat.latent      = has_values && (hdr.mode == MODE_LATENT);
    run_d            = run_q;

    unique case (hdr.kind)
      REC_FRAME_START: begin
        beat.head = HEAD_FRAME;
        run_d     = '0;
      end
      REC_MISSING: begin
        beat.head     = HEAD_SLICE;
        beat.missing  = 1'b1;
        beat.level    = '0;
        beat.bad_rows = '0;
        run_d         = '0;
      end
      REC_FRAME_END: begin
        beat.head            = HEAD_END;
        beat.norm_flag       = hdr.norm_flag;
        beat.norm_unmeasured = hdr.norm_unmeasured;
        run_d                = '0;
      end
      default: begin
        beat.head = (first_beat && hdr.first) ? HEAD_SLICE : HEAD_NONE;
        beat.pad  = final_beat_now && hdr.last;
        if (is_skip) begin
          // the run grows, and is closed by the slice's last block
          run_d = hdr.last ? '0 : run_next;
          if (hdr.last) begin
            beat.run = run_next;
          end
        end else if (first_beat) begin
          // a block of another mode closes the run ahead of its mode word
          beat.run       = run_q;
          beat.mode_word = 1'b1;
          run_d          = '0;
        end
      end
    endcase
  end

  assign beat_index_d = final_beat_now ? '0 : beat_index_q + LINE_IDX_W'(1);
  assign walk_fifo_pop = issue && final_beat_now;
  assign walk_fifo_read = issue && has_values;
  assign walk_fifo_line = beat_index_q;
  assign walk_run = run_q;

  // ==========================================================================
  // Beat register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_words_beat <= '0;
    end else if (advance) begin
      walk_words_beat <= issue ? beat : '0;
    end
  end

  // Header fields the coder does not need
  logic unused_hdr;
  assign unused_hdr = ^{hdr.bcol};

endmodule
