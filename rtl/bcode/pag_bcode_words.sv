// ============================================================================
// pag_bcode_words.sv : header words, value words and pair codes
// ============================================================================

module pag_bcode_words
  import pag_pkg::*;
  import pag_bcode_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  beat_t                      walk_words_beat,
    input  value_line_t                fifo_words_line,
    input  logic                       fifo_words_uncorrectable,
    input  frame_desc_t [NUM_TAGS-1:0] seq_core_desc,
    output pairs_t                     words_concat_pairs
);

  // ==========================================================================
  // Stage 1: header, run and mode words
  // ==========================================================================
  beat_t                         beat;
  frame_desc_t                   desc;
  logic        [     WORD_W-1:0] slice_word;
  logic        [     WORD_W-1:0] end_word;
  logic        [     HEAD_W-1:0] frame_words;
  logic        [      RUN_W-1:0] run_minus_one;
  logic        [    2*RUN_W-1:0] run_length_word;
  logic        [   UB_LEN_W-1:0] run_length_len;
  logic        [MODE_WORD_W-1:0] mode_ub;
  logic        [   UB_LEN_W-1:0] mode_len;
  logic        [MASK_WORD_W-1:0] mask_ub;
  logic        [   UB_LEN_W-1:0] mask_len;
  value_line_t                   bounded_line;
  words_t                        words_d;
  words_t                        words_q;

  assign beat = walk_words_beat;
  assign desc = seq_core_desc[beat.tag];

  assign frame_words = {
    FRAME_HDR_TAG,
    desc.hdr.set_id,
    desc.hdr.cfg.e,
    2'b00,
    desc.causes,
    8'h00,
    desc.frame_number,
    desc.timestamp[TIMESTAMP_W-1:16],
    desc.timestamp[15:0],
    desc.hdr.cfg.roi_w_blocks,
    desc.hdr.cfg.roi_h_blocks,
    4'h0
  };

  assign slice_word = {
    SLICE_HDR_TAG,
    desc.frame_number[3:0],
    beat.brow,
    beat.level,
    beat.level != '0,
    beat.missing,
    beat.owed,
    beat.bad_rows != '0,
    4'h0,
    beat.bad_rows
  };

  assign end_word = {
    FRAME_END_TAG,
    4'h0,
    beat.norm_unmeasured,
    beat.norm_flag,
    beat.aborted,
    beat.truncated,
    desc.frame_number[15:0]
  };

  assign run_minus_one = beat.run - RUN_W'(1);
  assign run_length_word = (2 * RUN_W)'(ub_word(K_W'(run_minus_one)));
  assign run_length_len = ub_len(K_W'(run_minus_one));
  assign mode_ub = MODE_WORD_W'(ub_word(K_W'(beat.mode)));
  assign mode_len = ub_len(K_W'(beat.mode));
  assign mask_ub = MASK_WORD_W'(ub_word(K_W'(beat.subst_lines)));
  assign mask_len = ub_len(K_W'(beat.subst_lines));

  // An uncorrectable line is bounded to its mode's range, because a flipped
  // sign bit would give a value that no receiver sized for the stream takes.
  always_comb begin
    bounded_line = fifo_words_line;
    if (fifo_words_uncorrectable) begin
      for (int c = 0; c < LINE_PIX; c++) begin
        bounded_line[c] = bound_value(value_t'(fifo_words_line[c]), beat.latent);
      end
    end
  end

  always_comb begin
    words_d       = '0;
    words_d.valid = beat.valid;

    unique case (beat.head)
      HEAD_FRAME: begin
        words_d.head     = frame_words;
        words_d.head_len = HEAD_LEN_W'(HEAD_W);
      end
      HEAD_SLICE: begin
        words_d.head     = HEAD_W'(slice_word);
        words_d.head_len = HEAD_LEN_W'(WORD_W);
      end
      HEAD_END: begin
        words_d.head     = HEAD_W'(end_word);
        words_d.head_len = HEAD_LEN_W'(WORD_W);
      end
      default: begin
        words_d.head     = '0;
        words_d.head_len = '0;
      end
    endcase

    // skip run: mode 2, then the run length minus 1
    if (beat.run != '0) begin
      words_d.run = (RUN_WORD_W'(SKIP_MODE_WORD) << run_length_len) | RUN_WORD_W'(run_length_word);
      words_d.run_len = SMALL_LEN_W'(4) + SMALL_LEN_W'(run_length_len);
    end

    // mode word, and the line mask of a substituted block
    if (beat.mode_word) begin
      if (beat.mode == MODE_SUBST) begin
        words_d.mode_mask     = (MODE_MASK_W'(mode_ub) << mask_len) | MODE_MASK_W'(mask_ub);
        words_d.mode_mask_len = SMALL_LEN_W'(mode_len) + SMALL_LEN_W'(mask_len);
      end else begin
        words_d.mode_mask     = MODE_MASK_W'(mode_ub);
        words_d.mode_mask_len = SMALL_LEN_W'(mode_len);
      end
    end

    words_d.values        = beat.values;
    words_d.latent        = beat.latent;
    words_d.line          = beat.values ? bounded_line : '0;
    words_d.ctl.align     = (beat.head != HEAD_NONE);
    words_d.ctl.pad       = beat.pad || (beat.head == HEAD_END);
    words_d.ctl.hdr_start = (beat.head == HEAD_SLICE) || (beat.head == HEAD_FRAME);
    words_d.ctl.frame_end = (beat.head == HEAD_END);
    words_d.ctl.flagged   = (beat.head == HEAD_END) && beat.norm_flag;
    words_d.ctl.tag       = beat.tag;
    words_d.ctl.missing   = (beat.head == HEAD_SLICE) && beat.missing;
    words_d.ctl.degraded  = (beat.head == HEAD_SLICE) && (beat.level != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (advance) begin
      words_q <= words_d;
    end
  end

  // ==========================================================================
  // Stage 2: prefix, value words and pair ranks
  // ==========================================================================
  parts_t parts_d;
  parts_t parts_q;

  always_comb begin
    value_t           a;
    value_t           b;
    logic   [    5:0] rank;
    logic   [K_W-1:0] a_index;
    logic   [K_W-1:0] b_index;

    parts_d = '0;
    parts_d.valid = words_q.valid;
    parts_d.ctl = words_q.ctl;
    parts_d.prefix     = (PREFIX_W'(words_q.head) << (PREFIX_LEN_W'(words_q.run_len)
                                                     + PREFIX_LEN_W'(words_q.mode_mask_len)))
                       | (PREFIX_W'(words_q.run) << words_q.mode_mask_len)
                       | PREFIX_W'(words_q.mode_mask);
    parts_d.prefix_len = words_q.head_len
                       + PREFIX_LEN_W'(words_q.run_len)
                       + PREFIX_LEN_W'(words_q.mode_mask_len);

    for (int j = 0; j < PAIRS_PER_LINE; j++) begin
      a       = value_t'(words_q.line[2*j]);
      b       = value_t'(words_q.line[2*j+1]);
      rank    = pair_rank(a, b);
      a_index = zigzag(a);
      b_index = zigzag(b);
      if (words_q.values) begin
        parts_d.pair[j].escape    = !words_q.latent && (rank == 6'(PAIR_ESCAPE));
        parts_d.pair[j].split     = words_q.latent || (rank == 6'(PAIR_ESCAPE));
        parts_d.pair[j].rank_word = RANK_WORD_W'(ub_word(K_W'(rank)));
        parts_d.pair[j].rank_len  = ub_len(K_W'(rank));
        parts_d.pair[j].a_word    = VALUE_WORD_W'(ub_word(a_index));
        parts_d.pair[j].a_len     = ub_len(a_index);
        parts_d.pair[j].b_word    = VALUE_WORD_W'(ub_word(b_index));
        parts_d.pair[j].b_len     = ub_len(b_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parts_q <= '0;
    end else if (advance) begin
      parts_q <= parts_d;
    end
  end

  // ==========================================================================
  // Stage 3: pair codes
  // ==========================================================================
  pairs_t pairs_d;

  always_comb begin
    pair_parts_t                  part;
    logic        [PAIR_LEN_W-1:0] ab_len;

    pairs_d            = '0;
    pairs_d.valid      = parts_q.valid;
    pairs_d.ctl        = parts_q.ctl;
    pairs_d.prefix     = parts_q.prefix;
    pairs_d.prefix_len = parts_q.prefix_len;

    for (int j = 0; j < PAIRS_PER_LINE; j++) begin
      part   = parts_q.pair[j];
      ab_len = PAIR_LEN_W'(part.a_len) + PAIR_LEN_W'(part.b_len);
      if (part.split) begin
        pairs_d.pair[j] = (PAIR_W'(part.escape ? ESCAPE_WORD : '0) << ab_len)
                        | (PAIR_W'(part.a_word) << part.b_len)
                        | PAIR_W'(part.b_word);
        pairs_d.pair_len[j] = ab_len + (part.escape ? PAIR_LEN_W'(ESCAPE_LEN) : '0);
      end else begin
        pairs_d.pair[j]     = PAIR_W'(part.rank_word);
        pairs_d.pair_len[j] = PAIR_LEN_W'(part.rank_len);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_concat_pairs <= '0;
    end else if (advance) begin
      words_concat_pairs <= pairs_d;
    end
  end

  // Descriptor fields the coder does not need
  logic unused_desc;
  assign unused_desc = ^{desc.hdr.cfg.rc_thresh, desc.hdr.bank, desc.frame_number[31:16]};

endmodule
