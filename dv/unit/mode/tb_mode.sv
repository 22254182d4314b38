// ============================================================================
// tb_mode.sv : pag_mode unit test against a block model
// ============================================================================

module tb_mode;

  import pag_pkg::*;
  import pag_mode_pkg::RING_PTR_W;

  parameter bit LATENT = 1'b0;
  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_mode";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 200_000;
  localparam int Pixels = BLOCK_PIX;
  localparam int MaxIndex = IDX_MAX;
  localparam int Latents = NUM_LATENTS;
  localparam int LatentMin = -128;
  localparam int LatentMax = 127;

  // ==========================================================================
  // Model types
  // ==========================================================================
  typedef struct {
    int x[Pixels];
    int refv[Pixels];
    bit zeroed[BLK_DIM];
    bit ded[BLK_DIM];
    bit poison;
    // what the decoder model returns for the block
    bit latent_valid;
    bit latent_ok;
    bit enc_error;
    bit dec_error;
    int latent[Latents];
    int latent_rec[Pixels];
    // weight bank in error at step 5 (RAD_HARD=0 weight parity)
    bit bank_error;
  } block_in_t;

  typedef struct {
    mode_e mode;
    int    values[Pixels];
    int    rec[Pixels];
    int    raw_bits;
    int    intra_bits;
    int    latent_bits;
    bit    skip_ok;
    bit    forced;
    logic [BLK_DIM-1:0] subst;
  } block_out_t;

  typedef struct packed {
    logic  bs_valid;
    line_t cur;
    logic  zeroed;
    logic  rs_valid;
    line_t ref_pix;
    logic  ded;
    logic  poison;
  } line_drive_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    frame_cfg_t       cfg;
  } desc_drive_t;

  // descriptor fields held from a frame's start record until it retires
  typedef struct packed {
    logic                   bank;
    frame_causes_t          causes;
    logic [FRAME_NUM_W-1:0] frame_number;
  } held_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    held_t            held;
  } held_drive_t;

  // expected line to the MAC arrays; abort blocks present no line data
  typedef struct packed {
    logic         data_known;
    latent_line_t line;
  } latent_exp_t;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                          clk;
  logic                          rst_n;
  logic           [         2:0] rst_tmr_n;
  rec_t                          seq_core_rec;
  frame_desc_t    [NUM_TAGS-1:0] seq_core_desc;
  logic                          blockscan_mode_line_valid;
  line_t                         blockscan_mode_line;
  logic                          blockscan_mode_line_zeroed;
  logic                          refstore_mode_line_valid;
  line_t                         refstore_mode_line;
  logic                          refstore_mode_ded;
  logic                          refstore_mode_poison;
  logic           [   OCC_W-1:0] link_mode_occupancy;
  latent_line_t                  mode_latent_line;
  latent_result_t                dec_mode_result;
  latent_rec_t                   dec_mode_rec;
  logic           [         1:0] wstore_mode_bank_error;
  norm_limits_t   [         1:0] wstore_mode_norm_limits;
  wb_t                           mode_refstore_wb;
  logic                          mode_bcode_hdr_valid;
  sym_hdr_t                      mode_bcode_hdr;
  logic                          mode_bcode_line_valid;
  value_line_t                   mode_bcode_line;
  mode_evt_t                     mode_mon_evt;
  log_req_t                      mode_mon_log;
  norm_snap_t                    mode_wstore_norm_snap;

  pag_mode #(
      .LATENT  (LATENT),
      .RAD_HARD(RAD_HARD)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rst_tmr_n                 (rst_tmr_n),
      .seq_core_rec              (seq_core_rec),
      .seq_core_desc             (seq_core_desc),
      .blockscan_mode_line_valid (blockscan_mode_line_valid),
      .blockscan_mode_line       (blockscan_mode_line),
      .blockscan_mode_line_zeroed(blockscan_mode_line_zeroed),
      .refstore_mode_line_valid  (refstore_mode_line_valid),
      .refstore_mode_line        (refstore_mode_line),
      .refstore_mode_ded         (refstore_mode_ded),
      .refstore_mode_poison      (refstore_mode_poison),
      .link_mode_occupancy       (link_mode_occupancy),
      .mode_latent_line          (mode_latent_line),
      .dec_mode_result           (dec_mode_result),
      .dec_mode_rec              (dec_mode_rec),
      .wstore_mode_bank_error    (wstore_mode_bank_error),
      .wstore_mode_norm_limits   (wstore_mode_norm_limits),
      .mode_refstore_wb          (mode_refstore_wb),
      .mode_bcode_hdr_valid      (mode_bcode_hdr_valid),
      .mode_bcode_hdr            (mode_bcode_hdr),
      .mode_bcode_line_valid     (mode_bcode_line_valid),
      .mode_bcode_line           (mode_bcode_line),
      .mode_mon_evt              (mode_mon_evt),
      .mode_mon_log              (mode_mon_log),
      .mode_wstore_norm_snap     (mode_wstore_norm_snap)
  );

  bind pag_mode pag_mode_assert #(.LATENT(LATENT)) u_assert (.*);

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  // ==========================================================================
  // Stream model
  // ==========================================================================
  // pair table of the specification, rank r holds (PairA[r], PairB[r])
  localparam int PairA[50] = '{
      0,
      0,
      0,
      1,
      -1,
      1,
      1,
      -1,
      -1,
      0,
      0,
      2,
      -2,
      1,
      1,
      2,
      2,
      -2,
      -2,
      -1,
      -1,
      99,
      0,
      0,
      3,
      -3,
      2,
      2,
      -2,
      -2,
      1,
      1,
      3,
      3,
      -3,
      -3,
      -1,
      -1,
      2,
      2,
      3,
      3,
      -3,
      -3,
      -2,
      -2,
      3,
      3,
      -3,
      -3
  };
  localparam int PairB[50] = '{
      0,
      -1,
      1,
      0,
      0,
      -1,
      1,
      -1,
      1,
      -2,
      2,
      0,
      0,
      -2,
      2,
      -1,
      1,
      -1,
      1,
      -2,
      2,
      99,
      -3,
      3,
      0,
      0,
      -2,
      2,
      -2,
      2,
      -3,
      3,
      -1,
      1,
      -1,
      1,
      -3,
      3,
      -3,
      3,
      -2,
      2,
      -2,
      2,
      -3,
      3,
      -3,
      3,
      -3,
      3
  };

  function automatic int model_ub_len(input int k);
    int n;
    int v;
    n = 0;
    v = k + 2;
    while (v > 1) begin
      v = v / 2;
      n++;
    end
    return 2 * n;
  endfunction

  function automatic int model_sb_len(input int v);
    return model_ub_len((v >= 0) ? 2 * v : -2 * v - 1);
  endfunction

  function automatic int model_pair_len(input int a, input int b);
    /* verilator no_inline_task */
    for (int r = 0; r < 50; r++) begin
      if (r != PAIR_ESCAPE && PairA[r] == a && PairB[r] == b) return model_ub_len(r);
    end
    return model_ub_len(PAIR_ESCAPE) + model_sb_len(a) + model_sb_len(b);
  endfunction

  function automatic int model_quant(input int v, input int level);
    if (level == 0) return v;
    return (v + (1 << (level - 1))) >>> level;
  endfunction

  function automatic int model_bound(input int level, input int e);
    int step;
    if (level == 0) return e;
    step = 1 << (level - 1);
    return (e > step) ? e : step;
  endfunction

  function automatic int model_level(input int occupancy, input frame_cfg_t cfg);
    int level;
    level = 0;
    for (int k = 0; k < NUM_THRESH; k++) begin
      if (occupancy >= int'(cfg.rc_thresh[k])) level++;
    end
    return level;
  endfunction

  function automatic block_out_t model_block(input block_in_t blk, input int level, input int e,
                                             input bit abort_skip, input bit owed,
                                             input logic [BLK_DIM-1:0] bad_rows);
    /* verilator no_inline_task */
    block_out_t out;
    int         x          [Pixels];
    int         d          [Pixels];
    int         raw        [Pixels];
    int         y          [Pixels];
    int         intra      [Pixels];
    int         bound;
    bit         any_zeroed;
    bit         any_ded;

    bound       = model_bound(level, e);
    out.skip_ok = 1'b1;
    any_zeroed  = 1'b0;
    any_ded     = 1'b0;
    out.subst   = '0;
    for (int r = 0; r < BLK_DIM; r++) begin
      any_zeroed   = any_zeroed | blk.zeroed[r];
      any_ded      = any_ded | blk.ded[r];
      out.subst[r] = blk.zeroed[r];
    end

    for (int i = 0; i < Pixels; i++) begin
      x[i]   = blk.zeroed[i/8] ? 0 : blk.x[i];
      d[i]   = x[i] - blk.refv[i];
      raw[i] = model_quant(d[i], level);
      y[i]   = model_quant(x[i], level);
      if (d[i] > bound || d[i] < -bound) out.skip_ok = 1'b0;
    end
    for (int i = 0; i < Pixels; i++) begin
      if (i == 0) intra[i] = y[0];
      else if (i % 8 == 0) intra[i] = y[i] - y[i-8];
      else intra[i] = y[i] - y[i-1];
    end

    out.raw_bits   = 2;
    out.intra_bits = 2;
    for (int j = 0; j < Pixels / 2; j++) begin
      out.raw_bits += model_pair_len(raw[2*j], raw[2*j+1]);
      out.intra_bits += model_pair_len(intra[2*j], intra[2*j+1]);
    end

    out.forced = owed || (bad_rows != '0) || any_zeroed || any_ded || blk.poison;
    if (abort_skip) out.mode = MODE_SKIP;
    else if (out.forced) out.mode = any_zeroed ? MODE_SUBST : MODE_INTRA;
    else if (out.skip_ok) out.mode = MODE_SKIP;
    else if (128 * out.intra_bits <= 134 * out.raw_bits) out.mode = MODE_INTRA;
    else out.mode = MODE_RAW;
    if (abort_skip) out.forced = 1'b0;
    if (out.mode != MODE_SUBST) out.subst = '0;

    // step 5, only where the comparison of step 4 was made
    out.latent_bits = 4;
    for (int k = 0; k < Latents; k++) out.latent_bits += model_sb_len(blk.latent[k]);
    if (LATENT && blk.latent_valid && blk.latent_ok && !blk.bank_error && !blk.enc_error
        && !blk.dec_error && !abort_skip && !out.forced && !out.skip_ok) begin
      if (out.latent_bits < ((out.mode == MODE_INTRA) ? out.intra_bits : out.raw_bits)) begin
        out.mode = MODE_LATENT;
      end
    end

    for (int i = 0; i < Pixels; i++) begin
      int sum;
      case (out.mode)
        MODE_RAW: begin
          out.values[i] = raw[i];
          sum = blk.refv[i] + raw[i] * (1 << level);
          out.rec[i] = (sum < 0) ? 0 : (sum > MaxIndex) ? MaxIndex : sum;
        end
        MODE_INTRA, MODE_SUBST: begin
          out.values[i] = intra[i];
          sum = y[i] * (1 << level);
          out.rec[i] = (sum > MaxIndex) ? MaxIndex : sum;
        end
        MODE_LATENT: begin
          out.values[i] = (i < Latents) ? blk.latent[i] : 0;
          out.rec[i]    = blk.latent_rec[i];
        end
        default: begin
          out.values[i] = 0;
          out.rec[i]    = blk.refv[i];
        end
      endcase
    end
    return out;
  endfunction

  // ==========================================================================
  // Schedules and expectations, keyed by cycle
  // ==========================================================================
  rec_t                       rec_sched            [int];
  desc_drive_t                desc_sched           [int];
  logic           [OCC_W-1:0] occ_sched            [int];
  line_drive_t                line_sched           [int];
  sym_hdr_t                   exp_hdr              [int];
  value_line_t                exp_line             [int];
  wb_t                        exp_wb               [int];
  mode_evt_t                  exp_evt              [int];
  log_req_t                   exp_log              [int];
  latent_exp_t                exp_latent           [int];
  latent_result_t             result_sched         [int];
  latent_rec_t                dec_rec_sched        [int];
  logic           [      1:0] bank_error_sched     [int];
  held_drive_t                held_sched           [int];
  norm_limits_t   [      1:0] limits_sched         [int];
  norm_snap_t                 exp_snap             [int];

  int                         next_cycle;
  int                         slice_level;
  int                         errors;
  int                         checked_hdrs;
  int                         checked_lines;
  int                         checked_wbs;
  int                         checked_latent_lines;
  int                         latent_extremes;
  int                         slice_error_blocks;
  int                         slice_error_refused;
  int                         mode_count           [5];
  int                         tie_count;
  int                         intra_step_count;
  int                         raw_step_count;

  function automatic int urand_range(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic frame_cfg_t default_cfg(input int e);
    frame_cfg_t cfg;
    cfg.roi_w_blocks = BCOUNT_W'(32);
    cfg.roi_h_blocks = BCOUNT_W'(32);
    cfg.e            = E_W'(e);
    for (int k = 0; k < NUM_THRESH; k++) begin
      cfg.rc_thresh[k] = THRESH_W'(100 * (k + 1));
    end
    return cfg;
  endfunction

  // occupancy that reaches exactly `level` of the default thresholds
  function automatic int occupancy_for(input int level);
    if (level == 0) return urand_range(0, 99);
    return 100 * level + ((level == NUM_THRESH) ? urand_range(
        0, OB_DEPTH - 700
    ) : urand_range(
        0, 99
    ));
  endfunction

  // slot start for the next record, at least a slot after the last one
  function automatic int take_slot(input int extra);
    int a;
    a          = next_cycle + extra;
    next_cycle = a + SLOT_CYCLES;
    return a;
  endfunction

  // ==========================================================================
  // Frames and the latent-norm model
  // ==========================================================================
  // Records come in frames, a start record, the frame's blocks and missing
  // slices, then its end record, each frame with the next tag. The model
  // follows the statistics record by record, in issue order.
  typedef enum int {
    EXCLUDE_NONE,
    EXCLUDE_FRESH,
    EXCLUDE_ABORT,
    EXCLUDE_BAD_ROWS,
    EXCLUDE_ZEROED,
    EXCLUDE_DED,
    EXCLUDE_POISON,
    EXCLUDE_ENC_PARITY,
    EXCLUDE_DEC_PARITY,
    EXCLUDE_BANK_ERROR,
    EXCLUDE_COUNT
  } exclude_e;

  bit                       frame_open;
  logic         [TAG_W-1:0] frame_tag;
  held_t                    frame_held;
  norm_limits_t [      1:0] model_limits;
  bit                       model_measured;
  int                       model_count;
  int                       model_total;
  int                       cause_percent;  // frames with cause bit 8, 9 or 10
  int                       fresh_choice;  // ecc_ignore of the next blocks, -1 at random
  bit                       bank_error_next;  // the next block's bank in error at step 5
  int                       checked_snaps;
  int                       norm_measured_frames;
  int                       norm_flagged_frames;
  int                       norm_unmeasured_frames;
  int                       norm_measured_blocks;

  function automatic int model_norm(input block_in_t blk);
    int n;
    n = 0;
    for (int k = 0; k < Latents; k++) n += (blk.latent[k] < 0) ? -blk.latent[k] : blk.latent[k];
    return n;
  endfunction

  function automatic void model_clear();
    model_measured = 1'b0;
    model_count    = 0;
    model_total    = 0;
  endfunction

  function automatic held_t random_held(input int bank);
    held_t held;
    held.bank         = (bank < 0) ? 1'($urandom) : 1'(bank);
    held.causes       = '0;
    held.causes.gap   = 1'($urandom);
    held.frame_number = $urandom;
    if (urand_range(0, 99) < cause_percent) begin
      case (urand_range(
          0, 2
      ))
        0: held.causes.reset = 1'b1;
        1: held.causes.restart = 1'b1;
        default: held.causes.roi_change = 1'b1;
      endcase
    end
    return held;
  endfunction

  // one control record of the frame in flight
  task automatic put_control(input rec_kind_e kind, input int extra, output int a);
    rec_t     rec;
    sym_hdr_t hdr;

    a                 = take_slot(extra);
    rec               = rec_t'($bits(rec_t)'({$urandom, $urandom}));
    rec.valid         = 1'b1;
    rec.kind          = kind;
    rec.tag           = frame_tag;
    rec_sched[a]      = rec;
    desc_sched[a]     = '{tag: rec.tag, cfg: default_cfg(urand_range(0, 3))};

    hdr               = '0;
    hdr.kind          = kind;
    hdr.mode          = MODE_SKIP;
    hdr.tag           = rec.tag;
    hdr.brow          = rec.brow;
    hdr.bcol          = rec.bcol;
    hdr.first         = rec.first;
    hdr.last          = rec.last;
    hdr.owed          = rec.owed;
    hdr.bad_rows      = rec.bad_rows;
    hdr.truncated     = rec.truncated;
    hdr.aborted       = rec.aborted;
    exp_hdr[a+LAT_WB] = hdr;
    exp_evt[a+LAT_WB] = '0;
  endtask

  // The next frame's descriptor fields take effect with its start record,
  // which is at least four frames after the last use of its tag.
  task automatic open_frame(input held_t held, input int extra);
    int a;
    if (frame_open) close_frame(0);
    frame_tag  = frame_tag + 1'b1;
    frame_held = held;
    put_control(REC_FRAME_START, extra, a);
    held_sched[a] = '{tag: frame_tag, held: held};
    model_clear();
    frame_open = 1'b1;
  endtask

  task automatic close_frame(input int extra);
    int           a;
    bit           unmeasured;
    bit           flag;
    norm_limits_t limits;
    norm_snap_t   snap;

    if (!frame_open) open_frame(random_held(-1), 0);
    put_control(REC_FRAME_END, extra, a);
    limits = model_limits[frame_held.bank];
    unmeasured = !LATENT || frame_held.causes.reset || frame_held.causes.restart
        || frame_held.causes.roi_change || !model_measured || (limits.frame_limit == '0);
    flag = !unmeasured && (model_count >= int'(limits.frame_limit));
    exp_hdr[a+LAT_WB].norm_flag = flag;
    exp_hdr[a+LAT_WB].norm_unmeasured = unmeasured;
    if (!unmeasured) begin
      snap.valid         = 1'b1;
      snap.count         = NORM_COUNT_W'(model_count);
      snap.flag          = flag;
      snap.sum           = NORM_SUM_W'(model_total);
      snap.frame_number  = frame_held.frame_number;
      exp_snap[a+LAT_WB] = snap;
      norm_measured_frames++;
      if (flag) norm_flagged_frames++;
    end else begin
      norm_unmeasured_frames++;
    end
    model_clear();
    frame_open = 1'b0;
  endtask

  task automatic add_control(input rec_kind_e kind, input int extra);
    int a;
    case (kind)
      REC_FRAME_START: open_frame(random_held(-1), extra);
      REC_FRAME_END:   close_frame(extra);
      default: begin
        if (!frame_open) open_frame(random_held(-1), 0);
        put_control(kind, extra, a);
      end
    endcase
  endtask

  // New limits for both banks, after the last end record has been judged
  // (A+41) and before the next record
  task automatic set_limits(input norm_limits_t bank0, input norm_limits_t bank1);
    if (frame_open) close_frame(0);
    model_limits[0]                        = bank0;
    model_limits[1]                        = bank1;
    limits_sched[next_cycle+LAT_LATENT_OK] = model_limits;
    next_cycle                             = next_cycle + LAT_WB;
  endtask

  // one block record; `occupancy` is used only when `first` is set
  task automatic add_block(input block_in_t blk, input frame_cfg_t cfg, input int occupancy,
                           input bit first, input bit last, input bit owed,
                           input logic [BLK_DIM-1:0] bad_rows, input bit abort_skip,
                           input int extra);
    rec_t        rec;
    sym_hdr_t    hdr;
    wb_t         wb;
    mode_evt_t   evt;
    line_drive_t drive;
    block_out_t  out;
    latent_exp_t latent_exp;
    log_req_t    log;
    int          a;
    logic        bank;
    bit          slice_error;
    bit          measured;

    if (!frame_open) open_frame(random_held(-1), 0);
    a              = take_slot(extra);
    rec            = rec_t'($bits(rec_t)'({$urandom, $urandom}));
    rec.valid      = 1'b1;
    rec.kind       = REC_BLOCK;
    rec.tag        = frame_tag;
    rec.first      = first;
    rec.last       = last;
    rec.owed       = owed;
    rec.bad_rows   = bad_rows;
    rec.abort_skip = abort_skip;
    rec.ecc_ignore = (fresh_choice < 0) ? (urand_range(0, 3) == 0) : 1'(fresh_choice);
    rec_sched[a]   = rec;
    bank           = frame_held.bank;
    desc_sched[a]  = '{tag: rec.tag, cfg: cfg};
    if (first) begin
      occ_sched[a] = OCC_W'(occupancy);
      slice_level  = model_level(occupancy, cfg);
    end

    // lines, not presented for an abort block
    if (!abort_skip) begin
      for (int r = 0; r < BLK_DIM; r++) begin
        drive.bs_valid = 1'b1;
        drive.rs_valid = 1'b1;
        drive.zeroed   = blk.zeroed[r];
        drive.ded      = blk.ded[r];
        drive.poison   = (r == 0) ? blk.poison : 1'($urandom);
        for (int c = 0; c < LINE_PIX; c++) begin
          drive.cur[c]     = IDX_W'(blk.x[8*r+c]);
          drive.ref_pix[c] = IDX_W'(blk.refv[8*r+c]);
        end
        line_sched[a+LAT_READ+r] = drive;
      end
    end

    // Step 5 samples the bank error in cycle A+40 alone. Every other cycle
    // drives a random value, so a read in another cycle shows.
    bank_error_sched[a+LAT_LATENT_OK+1] = bank_error_test ? 2'($urandom) : 2'b00;
    if (bank_error_next) bank_error_sched[a+LAT_LATENT_OK+1][bank] = 1'b1;
    blk.bank_error = bank_error_sched[a+LAT_LATENT_OK+1][bank];
    out = model_block(blk, slice_level, int'(cfg.e), abort_skip, owed, bad_rows);
    if (blk.bank_error && out.mode != MODE_LATENT) begin
      blk.bank_error = 1'b0;
      if (model_block(
              blk, slice_level, int'(cfg.e), abort_skip, owed, bad_rows
          ).mode == MODE_LATENT) begin
        bank_error_refused++;
      end
      blk.bank_error = 1'b1;
    end else if (bank_error_test && out.mode == MODE_LATENT) begin
      bank_error_allowed++;
    end

    // the same for a slice parity error, which also reports the block
    slice_error = LATENT && blk.latent_valid && (blk.enc_error || blk.dec_error);
    if (slice_error) begin
      block_in_t clean;
      clean           = blk;
      clean.enc_error = 1'b0;
      clean.dec_error = 1'b0;
      slice_error_blocks++;
      if (model_block(
              clean, slice_level, int'(cfg.e), abort_skip, owed, bad_rows
          ).mode == MODE_LATENT) begin
        slice_error_refused++;
      end
    end
    mode_count[int'(out.mode)]++;

    // the line to the MAC arrays, every line of every block record
    if (LATENT) begin
      for (int r = 0; r < BLK_DIM; r++) begin
        latent_exp            = '0;
        latent_exp.data_known = !abort_skip;
        latent_exp.line.valid = 1'b1;
        latent_exp.line.line  = LINE_IDX_W'(r);
        latent_exp.line.bank  = bank;
        latent_exp.line.bound = BOUND_W'(model_bound(slice_level, int'(cfg.e)));
        if (!abort_skip) begin
          for (int c = 0; c < LINE_PIX; c++) begin
            int x;
            x                          = blk.zeroed[r] ? 0 : blk.x[8*r+c];
            latent_exp.line.diff[c]    = RES_W'(x - blk.refv[8*r+c]);
            latent_exp.line.cur[c]     = IDX_W'(x);
            latent_exp.line.ref_pix[c] = IDX_W'(blk.refv[8*r+c]);
          end
        end
        exp_latent[a+LAT_ENC_IN+r] = latent_exp;
      end
    end

    // decoder model: block result and reconstructed lines
    if (blk.latent_valid) begin
      latent_result_t result;
      result.valid     = 1'b1;
      result.ok        = blk.latent_ok;
      result.enc_error = blk.enc_error;
      result.dec_error = blk.dec_error;
      for (int k = 0; k < Latents; k++) result.latent[k] = LATENT_W'(blk.latent[k]);
      result_sched[a+LAT_LATENT_OK] = result;
      for (int r = 0; r < BLK_DIM; r++) begin
        latent_rec_t rec_line;
        rec_line.valid = 1'b1;
        rec_line.line  = LINE_IDX_W'(r);
        for (int c = 0; c < LINE_PIX; c++) rec_line.pix[c] = IDX_W'(blk.latent_rec[8*r+c]);
        dec_rec_sched[a+LAT_LATENT_REC+r] = rec_line;
      end
    end
    if (out.mode == MODE_LATENT) begin
      for (int k = 0; k < Latents; k++) begin
        if (blk.latent[k] == LatentMin || blk.latent[k] == LatentMax) latent_extremes++;
      end
    end

    hdr                    = '0;
    hdr.kind               = REC_BLOCK;
    hdr.mode               = out.mode;
    hdr.tag                = rec.tag;
    hdr.brow               = rec.brow;
    hdr.bcol               = rec.bcol;
    hdr.first              = first;
    hdr.last               = last;
    hdr.level              = LEVEL_W'(slice_level);
    hdr.owed               = owed;
    hdr.bad_rows           = bad_rows;
    hdr.subst_lines        = out.subst;
    hdr.truncated          = rec.truncated;
    hdr.aborted            = rec.aborted;
    exp_hdr[a+LAT_WB]      = hdr;

    evt                    = '0;
    evt.forced_intra_block = out.forced;
    evt.substituted_block  = (out.mode == MODE_SUBST);
    evt.slice_parity       = slice_error;
    exp_evt[a+LAT_WB]      = evt;

    // log code 0x0E with block row, column and the sides in error
    if (slice_error) begin
      log               = '0;
      log.valid         = 1'b1;
      log.code          = 8'h0E;
      log.detail[4:0]   = rec.brow;
      log.detail[9:5]   = rec.bcol;
      log.detail[10]    = blk.enc_error;
      log.detail[11]    = blk.dec_error;
      exp_log[a+LAT_WB] = log;
    end

    for (int r = 0; r < BLK_DIM; r++) begin
      value_line_t values;
      for (int c = 0; c < LINE_PIX; c++) begin
        values[c] = RES_W'(out.values[8*r+c]);
      end
      exp_line[a+LAT_WB+r] = values;
      if (!abort_skip) begin
        wb.valid = 1'b1;
        wb.brow  = rec.brow;
        wb.bcol  = rec.bcol;
        wb.line  = LINE_IDX_W'(r);
        wb.intra = (out.mode == MODE_INTRA) || (out.mode == MODE_SUBST);
        for (int c = 0; c < LINE_PIX; c++) begin
          wb.pix[c] = IDX_W'(out.rec[8*r+c]);
        end
        exp_wb[a+LAT_WB+r] = wb;
      end
    end

    // latent norm, from the rules of the specification
    measured = LATENT && blk.latent_valid && !rec.ecc_ignore && !abort_skip && (bad_rows == '0)
        && !blk.poison && !blk.enc_error && !blk.dec_error && !blk.bank_error;
    for (int r = 0; r < BLK_DIM; r++) measured = measured && !blk.zeroed[r] && !blk.ded[r];
    if (measured) begin
      int n;
      n = model_norm(blk);
      model_measured = 1'b1;
      model_total += n;
      if (n > int'(model_limits[bank].block_limit)) model_count++;
      norm_measured_blocks++;
    end
  endtask

  // ==========================================================================
  // Block builders
  // ==========================================================================
  function automatic block_in_t clean_block();
    block_in_t blk;
    for (int i = 0; i < Pixels; i++) begin
      blk.x[i]    = 0;
      blk.refv[i] = 0;
    end
    for (int r = 0; r < BLK_DIM; r++) begin
      blk.zeroed[r] = 1'b0;
      blk.ded[r]    = 1'b0;
    end
    blk.poison       = 1'b0;
    blk.latent_valid = 1'b1;
    blk.latent_ok    = 1'b0;
    blk.enc_error    = 1'b0;
    blk.dec_error    = 1'b0;
    for (int k = 0; k < Latents; k++) blk.latent[k] = 0;
    for (int i = 0; i < Pixels; i++) blk.latent_rec[i] = urand_range(0, MaxIndex);
    return blk;
  endfunction

  // Latents whose words total `bits` with the mode word, from 36 to 260
  function automatic void set_latents(inout block_in_t blk, input int bits, input bit ok);
    /* verilator no_inline_task */
    int remaining;
    if (bits < 4 + 2 * Latents || bits > 4 + 16 * Latents || bits % 2 != 0) begin
      $fatal(1, "%s: LATENT bit count %0d not reachable", Name, bits);
    end
    remaining = bits - 4;
    for (int k = 0; k < Latents; k++) begin
      int left;
      int low;
      int high;
      int length;
      int value;
      left   = Latents - 1 - k;
      low    = remaining - 16 * left;
      high   = remaining - 2 * left;
      low    = (low < 2) ? 2 : low;
      high   = (high > 16) ? 16 : high;
      length = 2 * urand_range(low / 2, high / 2);
      do value = urand_range(LatentMin, LatentMax); while (model_sb_len(value) != length);
      blk.latent[k] = value;
      remaining -= length;
    end
    if (remaining != 0) $fatal(1, "%s: LATENT bit target missed by %0d", Name, remaining);
    blk.latent_valid = 1'b1;
    blk.latent_ok    = ok;
  endfunction

  // a decoder result of any size, valid for half the blocks, and now and
  // then with a slice parity error on either side
  function automatic void random_latents(inout block_in_t blk);
    set_latents(blk, 2 * urand_range(18, 130), 1'($urandom));
    if (urand_range(0, 15) == 0) begin
      blk.enc_error = 1'($urandom);
      blk.dec_error = !blk.enc_error || 1'($urandom);
    end
  endfunction

  // residuals within +-bound (plus `over` at one pixel) around a random index
  function automatic block_in_t bound_block(input int bound, input int over);
    /* verilator no_inline_task */
    block_in_t blk;
    int        edge_pixel;
    blk = clean_block();
    edge_pixel = urand_range(0, Pixels - 1);
    for (int i = 0; i < Pixels; i++) begin
      int d;
      blk.x[i] = urand_range(100, 660);
      d = urand_range(-bound, bound);
      if (i == edge_pixel) d = ($urandom % 2 == 1) ? bound + over : -(bound + over);
      blk.refv[i] = blk.x[i] - d;
    end
    random_latents(blk);
    return blk;
  endfunction

  function automatic block_in_t random_block(input int kind);
    /* verilator no_inline_task */
    block_in_t blk;
    int        base;
    int        spread;
    blk    = clean_block();
    base   = urand_range(0, MaxIndex);
    spread = urand_range(0, 6);
    for (int i = 0; i < Pixels; i++) begin
      case (kind)
        0: begin  // background noise around a flat reference
          blk.refv[i] = base;
          blk.x[i]    = base + urand_range(-spread, spread);
        end
        1: begin  // low counts
          blk.refv[i] = urand_range(0, 4);
          blk.x[i]    = urand_range(0, 4);
        end
        2: begin  // anything
          blk.refv[i] = urand_range(0, MaxIndex);
          blk.x[i]    = urand_range(0, MaxIndex);
        end
        3: begin  // smooth picture over an unrelated reference
          blk.refv[i] = urand_range(0, MaxIndex);
          blk.x[i]    = base + (i % 8) * spread - (i / 8);
        end
        4: begin  // index range ends
          blk.refv[i] = ($urandom % 2 == 1) ? MaxIndex - urand_range(0, 3) : urand_range(0, 3);
          blk.x[i]    = ($urandom % 2 == 1) ? MaxIndex - urand_range(0, 3) : urand_range(0, 3);
        end
        default: begin  // unchanged with a few hits
          blk.refv[i] = urand_range(0, MaxIndex);
          blk.x[i]    = blk.refv[i];
          if (urand_range(0, 15) == 0) blk.x[i] = urand_range(0, MaxIndex);
        end
      endcase
      if (blk.x[i] < 0) blk.x[i] = 0;
      if (blk.x[i] > MaxIndex) blk.x[i] = MaxIndex;
    end
    random_latents(blk);
    return blk;
  endfunction

  // Pairs for a target total of pair lengths, greedy over a palette with one
  // pair per even length 2 to 10. The palette keeps every value on one side
  // of zero, so INTRA indices stay small and RAW references stay in range.
  function automatic void fill_pairs(input int target, input int palette_a[5],
                                     input int palette_b[5], output int values[Pixels]);
    /* verilator no_inline_task */
    int remaining;
    remaining = target;
    for (int j = 0; j < Pixels / 2; j++) begin
      int left;
      int pick;
      left = Pixels / 2 - 1 - j;
      pick = 0;
      for (int p = 4; p >= 0; p--) begin
        if (pick == 0 && remaining - 2 * (p + 1) >= 2 * left) pick = p + 1;
      end
      if (pick == 0) $fatal(1, "%s: pair target %0d not reachable", Name, target);
      values[2*j]   = palette_a[pick-1];
      values[2*j+1] = palette_b[pick-1];
      remaining -= 2 * pick;
    end
    if (remaining != 0) $fatal(1, "%s: pair target missed by %0d", Name, remaining);
  endfunction

  // level-0 block whose INTRA and RAW counts are exactly the given bits
  function automatic block_in_t bits_block(input int intra_bits, input int raw_bits);
    /* verilator no_inline_task */
    block_in_t blk;
    int        intra  [Pixels];
    int        raw    [Pixels];
    int        intra_a[     5];
    int        intra_b[     5];
    int        raw_a  [     5];
    int        raw_b  [     5];
    intra_a = '{0, 1, 1, 2, 3};
    intra_b = '{0, 0, 1, 1, 1};
    raw_a   = '{0, -1, -1, -2, -3};
    raw_b   = '{-1, 0, -1, -1, -1};
    blk     = clean_block();
    fill_pairs(intra_bits - 2, intra_a, intra_b, intra);
    fill_pairs(raw_bits - 2, raw_a, raw_b, raw);
    for (int i = 0; i < Pixels; i++) begin
      if (i == 0) blk.x[i] = intra[0];
      else if (i % 8 == 0) blk.x[i] = blk.x[i-8] + intra[i];
      else blk.x[i] = blk.x[i-1] + intra[i];
      blk.refv[i] = blk.x[i] - raw[i];
    end
    return blk;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_control();
    add_control(REC_FRAME_START, 0);
    add_control(REC_MISSING, 0);
    add_control(REC_FRAME_END, 3);
  endtask

  // SKIP exactly at the slice bound and one above, at every level and E
  task automatic test_bounds();
    for (int level = 0; level <= NUM_THRESH; level++) begin
      for (int e = 0; e < 4; e++) begin
        for (int over = 0; over < 2; over++) begin
          add_block(bound_block(model_bound(level, e), over), default_cfg(e), occupancy_for(level),
                    1'b1, 1'b1, 1'b0, '0, 1'b0, 0);
        end
      end
    end
  endtask

  // levels from thresholds in any order, held for the rest of the slice
  task automatic test_levels();
    for (int s = 0; s < 40; s++) begin
      frame_cfg_t cfg;
      int         occupancy;
      int         blocks;
      cfg = default_cfg(urand_range(0, 3));
      for (int k = 0; k < NUM_THRESH; k++) begin
        cfg.rc_thresh[k] = THRESH_W'(urand_range(0, 2100));
      end
      if (s % 4 == 1) cfg.rc_thresh[urand_range(0, NUM_THRESH-1)] = THRESH_W'(4095);
      case (s % 5)
        0: occupancy = 0;
        1: occupancy = OB_DEPTH;
        2: occupancy = int'(cfg.rc_thresh[urand_range(0, NUM_THRESH-1)]);
        default: occupancy = urand_range(0, OB_DEPTH);
      endcase
      if (occupancy > OB_DEPTH) occupancy = OB_DEPTH;
      blocks = urand_range(1, 4);
      for (int b = 0; b < blocks; b++) begin
        add_block(random_block(urand_range(0, 5)), cfg, occupancy, b == 0, b == blocks - 1, 1'b0,
                  '0, 1'b0, urand_range(0, 2));
      end
    end
  endtask

  // INTRA against RAW at and next to the 128/134 tie. Every pair length is
  // even, so bit counts are even and the nearest counts to a tie are two bits
  // away. (90, 86) and (178, 170) give the smallest gap there is, 4, in
  // 128 x INTRA - 134 x RAW, one on each side.
  task automatic test_ties();
    int cases[12][2];
    cases = '{
        '{134, 128},
        '{268, 256},
        '{270, 256},
        '{90, 86},
        '{178, 170},
        '{136, 128},
        '{132, 128},
        '{134, 126},
        '{134, 130},
        '{66, 66},
        '{70, 66},
        '{266, 256}
    };
    for (int n = 0; n < 12; n++) begin
      block_in_t  blk;
      block_out_t out;
      int         intra_scaled;
      int         raw_scaled;
      blk = bits_block(cases[n][0], cases[n][1]);
      blk.latent_ok = 1'b0;
      out = model_block(blk, 0, 0, 1'b0, 1'b0, '0);
      if (out.intra_bits != cases[n][0] || out.raw_bits != cases[n][1] || out.skip_ok) begin
        $fatal(1, "%s: tie block %0d built with INTRA %0d RAW %0d", Name, n, out.intra_bits,
               out.raw_bits);
      end
      intra_scaled = 128 * out.intra_bits;
      raw_scaled   = 134 * out.raw_bits;
      if (intra_scaled == raw_scaled) tie_count++;
      if (intra_scaled < raw_scaled && intra_scaled + 256 > raw_scaled) intra_step_count++;
      if (intra_scaled > raw_scaled && intra_scaled - 256 <= raw_scaled) raw_step_count++;
      add_block(blk, default_cfg(0), 0, 1'b1, 1'b1, 1'b0, '0, 1'b0, 0);
    end
  endtask

  // every forcing cause alone, on blocks that would be SKIP or RAW otherwise
  task automatic test_forced();
    for (int n = 0; n < 64; n++) begin
      block_in_t               blk;
      logic      [BLK_DIM-1:0] bad_rows;
      bit                      owed;
      blk      = (n % 2 == 1) ? random_block(5) : bound_block(0, 0);
      bad_rows = '0;
      owed     = 1'b0;
      case ((n / 2) % 6)
        0: owed = 1'b1;
        1: bad_rows[urand_range(0, BLK_DIM-1)] = 1'b1;
        2: blk.zeroed[urand_range(0, BLK_DIM-1)] = 1'b1;
        3: blk.ded[urand_range(0, BLK_DIM-1)] = 1'b1;
        4: blk.poison = 1'b1;
        default: begin
          for (int r = 0; r < BLK_DIM; r++) blk.zeroed[r] = 1'($urandom);
          blk.ded[urand_range(0, BLK_DIM-1)] = 1'($urandom);
          owed = 1'($urandom);
        end
      endcase
      add_block(blk, default_cfg(urand_range(0, 3)), occupancy_for(urand_range(0, 7)), 1'b1, 1'b1,
                owed, bad_rows, 1'b0, 0);
    end
  endtask

  // blocks closing an aborted frame, also with forcing causes
  task automatic test_abort();
    for (int n = 0; n < 12; n++) begin
      block_in_t blk;
      blk = random_block(urand_range(0, 5));
      if (n % 3 == 1) blk.zeroed[urand_range(0, BLK_DIM-1)] = 1'b1;
      if (n % 3 == 2) blk.poison = 1'b1;
      add_block(blk, default_cfg(1), occupancy_for(urand_range(0, 7)), n % 4 == 0, n % 4 == 3,
                n % 2 == 1, '0, 1'b1, 0);
    end
  endtask

  // slices back to back with control records between them
  task automatic test_random(input int slices);
    for (int s = 0; s < slices; s++) begin
      frame_cfg_t cfg;
      int         blocks;
      int         occupancy;
      cfg = default_cfg(urand_range(0, 3));
      if (urand_range(0, 3) == 0) begin
        for (int k = 0; k < NUM_THRESH; k++) cfg.rc_thresh[k] = THRESH_W'(urand_range(0, 2048));
      end
      occupancy = (urand_range(0, 2) == 0) ? urand_range(0, OB_DEPTH) : urand_range(0, 120);
      blocks    = urand_range(1, 8);
      if (urand_range(0, 5) == 0) add_control(rec_kind_e'(urand_range(1, 3)), urand_range(0, 1));
      for (int b = 0; b < blocks; b++) begin
        block_in_t               blk;
        logic      [BLK_DIM-1:0] bad_rows;
        blk      = random_block(urand_range(0, 5));
        bad_rows = (urand_range(0, 15) == 0) ? BLK_DIM'($urandom) : '0;
        if (urand_range(0, 20) == 0) blk.zeroed[urand_range(0, BLK_DIM-1)] = 1'b1;
        if (urand_range(0, 20) == 0) blk.ded[urand_range(0, BLK_DIM-1)] = 1'b1;
        if (urand_range(0, 20) == 0) blk.poison = 1'b1;
        add_block(blk, cfg, occupancy, b == 0, b == blocks - 1, urand_range(0, 9) == 0, bad_rows,
                  urand_range(0, 30) == 0, (urand_range(0, 3) == 0) ? urand_range(1, 4) : 0);
      end
    end
  endtask

  // LATENT against the winner of step 4 at equal bits, one step (two bits)
  // below and one above, for INTRA and RAW winners of 66 to 256 bits
  task automatic test_latent_step5();
    int cases[6][3];
    // INTRA bits, RAW bits, winner
    cases = '{
        '{90, 86, MODE_INTRA},
        '{66, 66, MODE_INTRA},
        '{134, 128, MODE_INTRA},
        '{178, 170, MODE_RAW},
        '{270, 256, MODE_RAW},
        '{136, 128, MODE_RAW}
    };
    for (int n = 0; n < 6; n++) begin
      for (int delta = -2; delta <= 2; delta += 2) begin
        block_in_t  blk;
        block_out_t out;
        int         winner_bits;
        mode_e      expected;
        blk = bits_block(cases[n][0], cases[n][1]);
        winner_bits = (cases[n][2] == MODE_INTRA) ? cases[n][0] : cases[n][1];
        set_latents(blk, winner_bits + delta, 1'b1);
        out = model_block(blk, 0, 0, 1'b0, 1'b0, '0);
        expected = (LATENT && delta < 0) ? MODE_LATENT : mode_e'(cases[n][2]);
        if (out.mode != expected || out.latent_bits != winner_bits + delta) begin
          $fatal(1, "%s: step 5 block %0d/%0d built as %s with %0d LATENT bits", Name, n, delta,
                 out.mode.name(), out.latent_bits);
        end
        add_block(blk, default_cfg(0), 0, 1'b1, 1'b1, 1'b0, '0, 1'b0, 0);
      end
    end
  endtask

  // a small LATENT that pag_dec rejects, or no result at all, never wins
  task automatic test_latent_invalid();
    for (int n = 0; n < 16; n++) begin
      block_in_t blk;
      blk = random_block(2);
      set_latents(blk, 2 * urand_range(18, 20), 1'b0);
      if (n % 2 == 1) begin
        blk.latent_valid = 1'b0;
        blk.latent_ok    = 1'b1;
      end
      add_block(blk, default_cfg(urand_range(0, 3)), occupancy_for(0), 1'b1, 1'b1, 1'b0, '0, 1'b0,
                0);
    end
  endtask

  // the smallest valid LATENT against forced, SKIP and abort blocks
  task automatic test_latent_never();
    for (int n = 0; n < 40; n++) begin
      block_in_t               blk;
      logic      [BLK_DIM-1:0] bad_rows;
      bit                      owed;
      bit                      abort_skip;
      int                      e;
      e          = urand_range(0, 3);
      blk        = (n % 8 == 5) ? bound_block(e, 0) : random_block(2);
      bad_rows   = '0;
      owed       = 1'b0;
      abort_skip = 1'b0;
      case (n % 8)
        0: owed = 1'b1;
        1: bad_rows[urand_range(0, BLK_DIM-1)] = 1'b1;
        2: blk.zeroed[urand_range(0, BLK_DIM-1)] = 1'b1;
        3: blk.ded[urand_range(0, BLK_DIM-1)] = 1'b1;
        4: blk.poison = 1'b1;
        5: ;  // SKIP within the bound
        6: abort_skip = 1'b1;
        default: begin
          abort_skip = 1'b1;
          owed       = 1'b1;
        end
      endcase
      set_latents(blk, 4 + 2 * Latents, 1'b1);
      add_block(blk, default_cfg(e), occupancy_for(0), 1'b1, 1'b1, owed, bad_rows, abort_skip, 0);
    end
  endtask

  // A slice parity error on either side vetoes a LATENT that would win, and
  // blocks that end SKIP, INTRA or abort SKIP report it as well.
  task automatic test_latent_slice_error();
    for (int n = 0; n < 48; n++) begin
      block_in_t blk;
      bit        owed;
      bit        abort_skip;
      int        e;
      e   = urand_range(0, 3);
      blk = (n % 8 == 6) ? bound_block(e, 0) : random_block(2);
      set_latents(blk, 2 * urand_range(18, 24), 1'b1);
      blk.enc_error = (n % 3 != 1);
      blk.dec_error = (n % 3 != 0);
      owed          = 1'b0;
      abort_skip    = 1'b0;
      case (n % 8)
        4: owed = 1'b1;
        5: abort_skip = 1'b1;
        7: blk.latent_ok = 1'b0;
        default: ;
      endcase
      add_block(blk, default_cfg(e), occupancy_for(0), 1'b1, 1'b1, owed, '0, abort_skip,
                urand_range(0, 1));
    end
  endtask

  // LATENT from a bank in error is refused at step 5, from the other bank not
  bit bank_error_test;
  int bank_error_refused;
  int bank_error_allowed;

  task automatic test_latent_bank_error();
    bank_error_test = 1'b1;
    for (int n = 0; n < 64; n++) begin
      block_in_t blk;
      if (n % 8 == 0) add_control(REC_FRAME_START, 0);
      blk = random_block(2);
      set_latents(blk, 2 * urand_range(18, 24), 1'b1);
      add_block(blk, default_cfg(urand_range(0, 3)), occupancy_for(0), 1'b1, 1'b1, 1'b0, '0, 1'b0,
                urand_range(0, 1));
    end
    bank_error_test = 1'b0;
  endtask

  // latents at both ends of the INT8 range in both coder lines
  task automatic test_latent_extremes();
    for (int n = 0; n < 8; n++) begin
      block_in_t blk;
      blk = random_block(2);
      set_latents(blk, 2 * urand_range(18, 60), 1'b1);
      for (int k = 0; k < Latents; k++) begin
        if (n == 0 || k % 8 == 0 || k % 8 == 7 || urand_range(0, 3) == 0) begin
          blk.latent[k] = ((k + n) % 2 == 0) ? LatentMin : LatentMax;
        end
      end
      add_block(blk, default_cfg(urand_range(0, 3)), occupancy_for(0), 1'b1, 1'b1, 1'b0, '0, 1'b0,
                0);
    end
  endtask

  // Latents with a given norm, signs at random, -128 only for a magnitude
  // of 128
  function automatic void set_norm(inout block_in_t blk, input int n);
    /* verilator no_inline_task */
    int remaining;
    remaining = n;
    for (int k = 0; k < Latents; k++) begin
      int left;
      int low;
      int high;
      int magnitude;
      left          = Latents - 1 - k;
      low           = remaining - 128 * left;
      low           = (low < 0) ? 0 : low;
      high          = (remaining < 128) ? remaining : 128;
      magnitude     = urand_range(low, high);
      blk.latent[k] = (magnitude == 128 || $urandom % 2 == 1) ? -magnitude : magnitude;
      remaining -= magnitude;
    end
    blk.latent_valid = 1'b1;
    blk.latent_ok    = 1'($urandom);
    blk.enc_error    = 1'b0;
    blk.dec_error    = 1'b0;
  endfunction

  // one block of its own slice, left out by one cause at most
  task automatic norm_add(input block_in_t blk, input exclude_e exclude, input int extra);
    logic [BLK_DIM-1:0] bad_rows;
    bit                 abort_skip;
    bad_rows        = '0;
    abort_skip      = 1'b0;
    fresh_choice    = (exclude == EXCLUDE_FRESH);
    bank_error_next = (exclude == EXCLUDE_BANK_ERROR);
    case (exclude)
      EXCLUDE_ABORT:      abort_skip = 1'b1;
      EXCLUDE_BAD_ROWS:   bad_rows[urand_range(0, BLK_DIM-1)] = 1'b1;
      EXCLUDE_ZEROED:     blk.zeroed[urand_range(0, BLK_DIM-1)] = 1'b1;
      EXCLUDE_DED:        blk.ded[urand_range(0, BLK_DIM-1)] = 1'b1;
      EXCLUDE_POISON:     blk.poison = 1'b1;
      EXCLUDE_ENC_PARITY: blk.enc_error = 1'b1;
      EXCLUDE_DEC_PARITY: blk.dec_error = 1'b1;
      default:            ;
    endcase
    add_block(blk, default_cfg(urand_range(0, 3)), occupancy_for(urand_range(0, NUM_THRESH)), 1'b1,
              1'b1, 1'b0, bad_rows, abort_skip, extra);
    fresh_choice    = -1;
    bank_error_next = 1'b0;
  endtask

  task automatic norm_block(input int n, input exclude_e exclude, input int extra);
    block_in_t blk;
    blk = random_block(urand_range(0, 5));
    set_norm(blk, n);
    norm_add(blk, exclude, extra);
  endtask

  function automatic norm_limits_t limits_of(input int frame_limit, input int block_limit);
    return '{frame_limit: NORM_COUNT_W'(frame_limit), block_limit: NORM_W'(block_limit)};
  endfunction

  int lost_end_starts[$];
  int lost_start_from[$];
  int lost_start_to  [$];

  // Flag and statistics against the rules: norms at and one above the block
  // limit, C at and one below the frame limit, every exclusion, the causes,
  // a frame limit of 0, extreme latents, limits changed between frames and
  // a full frame of outlying blocks
  task automatic test_norm();
    held_t held;

    cause_percent = 0;
    set_limits(limits_of(2, 300), limits_of(0, 5));
    for (int outlying = 0; outlying <= 2; outlying++) begin
      open_frame(random_held(0), 0);
      norm_block(300, EXCLUDE_NONE, 0);
      for (int b = 0; b < outlying; b++) norm_block(301, EXCLUDE_NONE, 0);
      norm_block(0, EXCLUDE_NONE, 0);
      close_frame(0);
    end

    // an excluded outlying block beside a measured one, then a frame of
    // excluded blocks only
    set_limits(limits_of(1, 300), limits_of(0, 5));
    for (int e = EXCLUDE_FRESH; e < EXCLUDE_COUNT; e++) begin
      open_frame(random_held(0), 0);
      if (e % 2 == 1) norm_block(urand_range(0, 300), EXCLUDE_NONE, 0);
      norm_block(urand_range(301, 2048), exclude_e'(e), 0);
      if (e % 2 == 0) norm_block(urand_range(0, 300), EXCLUDE_NONE, 0);
      close_frame(0);
      open_frame(random_held(0), 0);
      for (int b = 0; b < 3; b++) norm_block(urand_range(301, 2048), exclude_e'(e), 0);
      close_frame(0);
    end

    // A frame end lost ahead of pag_mode, as by an upset: the next frame's
    // statistics start from zero, and the order checker flags the start.
    open_frame(random_held(0), 0);
    for (int b = 0; b < 4; b++) norm_block(2048, EXCLUDE_NONE, 0);
    frame_open = 1'b0;
    lost_end_starts.push_back(next_cycle);
    open_frame(random_held(0), 0);
    norm_block(10, EXCLUDE_NONE, 0);
    close_frame(0);

    // a frame start lost the same way
    open_frame(random_held(0), 0);
    for (int b = 0; b < 4; b++) norm_block(2048, EXCLUDE_NONE, 0);
    close_frame(0);
    frame_tag = frame_tag + 1'b1;
    frame_held = random_held(0);
    held_sched[next_cycle] = '{tag: frame_tag, held: frame_held};
    frame_open = 1'b1;
    lost_start_from.push_back(next_cycle);
    norm_block(10, EXCLUDE_NONE, 0);
    norm_block(20, EXCLUDE_NONE, 0);
    close_frame(0);
    lost_start_to.push_back(next_cycle);

    // missing slices only, and no record between start and end
    open_frame(random_held(0), 0);
    add_control(REC_MISSING, 0);
    add_control(REC_MISSING, 1);
    close_frame(0);
    open_frame(random_held(0), 0);
    close_frame(0);

    // bits 8, 9 and 10 leave an outlying frame out, bit 11 does not
    for (int c = 0; c < 4; c++) begin
      held        = random_held(0);
      held.causes = frame_causes_t'(4'b0001 << c);
      open_frame(held, 0);
      norm_block(2048, EXCLUDE_NONE, 0);
      norm_block(urand_range(301, 2047), EXCLUDE_NONE, 0);
      close_frame(0);
    end

    // frame limit 0 on bank 1
    open_frame(random_held(1), 0);
    norm_block(2048, EXCLUDE_NONE, 0);
    close_frame(0);

    // all latents -128 (2,048) and all +127 (2,032)
    set_limits(limits_of(1, 2040), limits_of(2, 2031));
    for (int bank = 0; bank < 2; bank++) begin
      open_frame(random_held(bank), 0);
      for (int b = 0; b < 2; b++) begin
        block_in_t blk;
        blk = random_block(2);
        set_norm(blk, 0);
        for (int k = 0; k < Latents; k++) blk.latent[k] = (b == 0) ? LatentMin : LatentMax;
        norm_add(blk, EXCLUDE_NONE, 0);
      end
      close_frame(0);
    end

    // random limits, changed every third frame, frames on both banks
    for (int f = 0; f < 24; f++) begin
      int blocks;
      if (f % 3 == 0) begin
        set_limits(limits_of(urand_range(0, 3), urand_range(100, 900)), limits_of(
                   urand_range(0, 3), urand_range(100, 900)));
      end
      open_frame(random_held(f % 2), urand_range(0, 1));
      blocks = urand_range(0, 6);
      for (int b = 0; b < blocks; b++) begin
        norm_block(urand_range(0, 1200), (urand_range(0, 3) == 0) ? exclude_e'(urand_range(
                   1, EXCLUDE_COUNT - 1)) : EXCLUDE_NONE, urand_range(0, 1));
      end
      close_frame(urand_range(0, 1));
    end

    // the largest statistics, C = 1,024 and S = 2,097,152
    set_limits(limits_of(1024, 2047), limits_of(1025, 0));
    for (int bank = 0; bank < 2; bank++) begin
      open_frame(random_held(bank), 0);
      for (int b = 0; b < MAX_BLOCKS * MAX_BLOCKS; b++) norm_block(2048, EXCLUDE_NONE, 0);
      close_frame(0);
    end

    cause_percent = 25;
    set_limits(limits_of(2, 400), limits_of(1, 250));
  endtask

  // Reset in mid-traffic: the records still in flight are dropped, and a
  // new frame's start record comes in the first cycle after the reset. The
  // block after it continues a slice, so it shows the reset value of the
  // slice level, and the frame's statistics start from the reset value.
  localparam int FirstRelease = 5;
  localparam int ResetCycles = 5;

  int reset_assert;
  int reset_release;
  int dropped_records;

  task automatic test_reset_in_traffic();
    int drop[$];
    for (int b = 0; b < 3; b++) begin
      add_block(random_block(b), default_cfg(1), OB_DEPTH, b == 0, 1'b0, 1'b0, '0, 1'b0, 0);
    end
    reset_assert  = next_cycle - SLOT_CYCLES + LAT_READ + 2;
    reset_release = reset_assert + ResetCycles;
    foreach (exp_hdr[c]) if (c >= reset_assert) drop.push_back(c);
    dropped_records = drop.size();
    foreach (drop[n]) exp_hdr.delete(drop[n]);
    drop.delete();
    foreach (exp_line[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) exp_line.delete(drop[n]);
    drop.delete();
    foreach (exp_wb[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) exp_wb.delete(drop[n]);
    drop.delete();
    foreach (exp_evt[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) exp_evt.delete(drop[n]);
    drop.delete();
    foreach (exp_log[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) exp_log.delete(drop[n]);
    drop.delete();
    foreach (exp_latent[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) exp_latent.delete(drop[n]);
    drop.delete();
    foreach (result_sched[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) result_sched.delete(drop[n]);
    drop.delete();
    foreach (dec_rec_sched[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) dec_rec_sched.delete(drop[n]);
    drop.delete();
    foreach (exp_snap[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) exp_snap.delete(drop[n]);
    drop.delete();
    // the line sources are reset too
    foreach (line_sched[c]) if (c >= reset_assert) drop.push_back(c);
    foreach (drop[n]) line_sched.delete(drop[n]);

    next_cycle  = reset_release;
    slice_level = 0;
    frame_open  = 1'b0;
    model_clear();
    add_block(random_block(2), default_cfg(0), OB_DEPTH, 1'b0, 1'b0, 1'b0, '0, 1'b0, 0);
    add_block(random_block(0), default_cfg(0), OB_DEPTH, 1'b0, 1'b1, 1'b0, '0, 1'b0, 0);
    test_random(10);
  endtask

  // ==========================================================================
  // Drive
  // ==========================================================================
  int                 cycle;
  int                 last_cycle;
  held_t              held_now   [NUM_TAGS];
  norm_limits_t [1:0] limits_now;

  function automatic frame_desc_t random_desc();
    frame_desc_t desc;
    desc = frame_desc_t'($bits(frame_desc_t)
                         '({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    return desc;
  endfunction

  always @(posedge clk) begin
    int             next;
    rec_t           rec;
    line_drive_t    drive;
    frame_desc_t    desc     [NUM_TAGS];
    latent_result_t result;
    latent_rec_t    rec_line;

    next = cycle + 1;
    cycle <= next;

    if (next >= FirstRelease && !(next >= reset_assert && next < reset_release)) begin
      rst_n     <= 1'b1;
      rst_tmr_n <= '1;
    end else begin
      rst_n     <= 1'b0;
      rst_tmr_n <= '0;
    end

    // Fields outside their cycle are random, so a late read shows as an error
    rec       = rec_t'($bits(rec_t)'({$urandom, $urandom}));
    rec.valid = 1'b0;
    if (rec_sched.exists(next)) rec = rec_sched[next];
    seq_core_rec <= rec;

    // bank, causes and frame number are held for the frame, the rest is
    // valid in the record's cycle only
    if (held_sched.exists(next)) held_now[held_sched[next].tag] = held_sched[next].held;
    for (int t = 0; t < NUM_TAGS; t++) begin
      desc[t]              = random_desc();
      desc[t].hdr.bank     = held_now[t].bank;
      desc[t].causes       = held_now[t].causes;
      desc[t].frame_number = held_now[t].frame_number;
    end
    if (desc_sched.exists(next)) desc[desc_sched[next].tag].hdr.cfg = desc_sched[next].cfg;
    for (int t = 0; t < NUM_TAGS; t++) seq_core_desc[t] <= desc[t];

    if (limits_sched.exists(next)) limits_now = limits_sched[next];
    wstore_mode_norm_limits <= limits_now;

    link_mode_occupancy <= occ_sched.exists(next) ? occ_sched[next] : OCC_W'($urandom % 2049);

    drive = line_drive_t
        '($bits(line_drive_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    drive.bs_valid = 1'b0;
    drive.rs_valid = 1'b0;
    if (line_sched.exists(next)) drive = line_sched[next];
    blockscan_mode_line_valid  <= drive.bs_valid;
    blockscan_mode_line        <= drive.cur;
    blockscan_mode_line_zeroed <= drive.zeroed;
    refstore_mode_line_valid   <= drive.rs_valid;
    refstore_mode_line         <= drive.ref_pix;
    refstore_mode_ded          <= drive.ded;
    refstore_mode_poison       <= drive.poison;

    result = latent_result_t
        '($bits(latent_result_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    result.valid = 1'b0;
    if (result_sched.exists(next)) result = result_sched[next];
    dec_mode_result <= result;

    rec_line = latent_rec_t'($bits(latent_rec_t)'({$urandom, $urandom, $urandom}));
    rec_line.valid = 1'b0;
    if (dec_rec_sched.exists(next)) rec_line = dec_rec_sched[next];
    dec_mode_rec <= rec_line;

    wstore_mode_bank_error <= bank_error_sched.exists(next) ? bank_error_sched[next] : 2'($urandom);
  end

  // ==========================================================================
  // Upsets
  // ==========================================================================
  // One copy of a triplicated register is flipped for a cycle in mid traffic,
  // first in the ring pointer, later in the slice level. The vote hides it,
  // so outputs stay as expected, and the monitor must report the mismatch.
  localparam int UpsetPointerCycle = 2000;
  localparam int UpsetLevelCycle = 3000;
  localparam int UpsetNormCycle = 3500;
  localparam int UpsetCompareCycle = 4000;
  localparam int UpsetWindow = 8;

  bit                                       upset_pointer_seen;
  bit                                       upset_level_seen;
  bit                                       upset_norm_seen;
  pag_mode_pkg::norm_acc_t                  upset_norm;
  logic                    [RING_PTR_W-1:0] upset_pointer;
  logic                    [   LEVEL_W-1:0] upset_level;

  initial begin
    upset_pointer_seen = 1'b0;
    upset_level_seen   = 1'b0;
    upset_norm_seen    = 1'b0;
  end

  function automatic bit in_upset_window(input int upset_cycle);
    return RAD_HARD && cycle > upset_cycle && cycle <= upset_cycle + UpsetWindow;
  endfunction

  // The threshold compare is a plain register that holds the last slice
  // start's result. A flip of it away from a slice start must not change the
  // level, which the slice keeps in its voted register.
  logic [NUM_THRESH-1:0] upset_reached;

  function automatic int quiet_compare_cycle(input int from);
    int c;
    bit busy;
    c = from;
    do begin
      busy = 1'b0;
      for (int a = c - 3; a <= c + 1; a++) busy = busy | occ_sched.exists(a);
      if (busy) c++;
    end while (busy);
    return c;
  endfunction

  initial begin
    int upset_cycle;
    wait (rst_n);
    upset_cycle = quiet_compare_cycle(UpsetCompareCycle);
    wait (cycle == upset_cycle);
    @(negedge clk);
    upset_reached = ~u_dut.u_level.reached_s2;
    force u_dut.u_level.reached_s2 = upset_reached;
    @(negedge clk);
    release u_dut.u_level.reached_s2;
  end

  if (RAD_HARD) begin : g_upset
    initial begin
      wait (rst_n && cycle == UpsetPointerCycle);
      @(negedge clk);
      upset_pointer = ~u_dut.u_ring.u_ptr.g_tmr.copy1_q;
      force u_dut.u_ring.u_ptr.g_tmr.copy1_q = upset_pointer;
      @(negedge clk);
      release u_dut.u_ring.u_ptr.g_tmr.copy1_q;

      wait (cycle == UpsetLevelCycle);
      @(negedge clk);
      upset_level = ~u_dut.u_level.u_slice_level.g_tmr.copy2_q;
      force u_dut.u_level.u_slice_level.g_tmr.copy2_q = upset_level;
      @(negedge clk);
      release u_dut.u_level.u_slice_level.g_tmr.copy2_q;
    end
  end

  // every bit of one copy of the frame statistics
  if (RAD_HARD && LATENT) begin : g_norm_upset
    initial begin
      wait (rst_n && cycle == UpsetNormCycle);
      @(negedge clk);
      upset_norm = ~u_dut.g_latent.u_norm.u_acc.g_tmr.copy0_q;
      force u_dut.g_latent.u_norm.u_acc.g_tmr.copy0_q = upset_norm;
      @(negedge clk);
      release u_dut.g_latent.u_norm.u_acc.g_tmr.copy0_q;
    end
  end

  // ==========================================================================
  // Check
  // ==========================================================================
  task automatic fail(input string what);
    errors++;
    $error("%s: cycle %0d: %s", Name, cycle, what);
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      if (mode_bcode_hdr_valid !== 1'b0 || mode_bcode_line_valid !== 1'b0
          || mode_refstore_wb.valid !== 1'b0 || mode_mon_evt !== '0
          || mode_mon_log.valid !== 1'b0 || mode_latent_line.valid !== 1'b0
          || mode_wstore_norm_snap.valid !== 1'b0) begin
        fail("outputs active in reset");
      end
    end else begin
      if (mode_bcode_hdr_valid !== exp_hdr.exists(cycle)) begin
        fail($sformatf("header valid %b, expected %b", mode_bcode_hdr_valid, exp_hdr.exists(cycle)
             ));
      end else if (mode_bcode_hdr_valid) begin
        checked_hdrs++;
        if (mode_bcode_hdr !== exp_hdr[cycle]) begin
          fail($sformatf("header %p, expected %p", mode_bcode_hdr, exp_hdr[cycle]));
        end
      end

      if (mode_bcode_line_valid !== exp_line.exists(cycle)) begin
        fail($sformatf("line valid %b, expected %b", mode_bcode_line_valid, exp_line.exists(cycle)
             ));
      end else if (mode_bcode_line_valid) begin
        checked_lines++;
        if (mode_bcode_line !== exp_line[cycle]) begin
          fail($sformatf("values %h, expected %h", mode_bcode_line, exp_line[cycle]));
        end
      end

      if (mode_refstore_wb.valid !== exp_wb.exists(cycle)) begin
        fail($sformatf(
             "write-back valid %b, expected %b", mode_refstore_wb.valid, exp_wb.exists(cycle)));
      end else if (mode_refstore_wb.valid) begin
        checked_wbs++;
        if (mode_refstore_wb !== exp_wb[cycle]) begin
          fail($sformatf("write-back %p, expected %p", mode_refstore_wb, exp_wb[cycle]));
        end
      end

      if (!LATENT) begin
        if (mode_latent_line !== '0) fail($sformatf("line to the MAC arrays %h", mode_latent_line));
      end else if (mode_latent_line.valid !== exp_latent.exists(cycle)) begin
        fail($sformatf(
             "MAC line valid %b, expected %b", mode_latent_line.valid, exp_latent.exists(cycle)));
      end else if (mode_latent_line.valid) begin
        latent_exp_t  expected;
        latent_line_t actual;
        expected = exp_latent[cycle];
        actual = mode_latent_line;
        // The W1 request names the line of the next cycle. Its other fields
        // are free while it is not valid, and a reset drops the next line.
        expected.line.next = '0;
        if (exp_latent.exists(cycle + 1)) begin
          expected.line.next.valid = 1'b1;
          expected.line.next.bank  = exp_latent[cycle+1].line.bank;
          expected.line.next.index = exp_latent[cycle+1].line.line;
        end
        if (cycle + 1 == reset_assert) begin
          actual.next = expected.line.next;
        end else if (!actual.next.valid) begin
          actual.next.bank  = expected.line.next.bank;
          actual.next.index = expected.line.next.index;
        end
        if (!expected.data_known) begin
          actual.diff    = '0;
          actual.cur     = '0;
          actual.ref_pix = '0;
        end
        checked_latent_lines++;
        if (actual !== expected.line) begin
          fail($sformatf("MAC line %p, expected %p", mode_latent_line, expected.line));
        end
      end

      begin
        mode_evt_t expected;
        expected = exp_evt.exists(cycle) ? exp_evt[cycle] : mode_evt_t'('0);
        if (in_upset_window(UpsetPointerCycle)) begin
          upset_pointer_seen = upset_pointer_seen | (mode_mon_evt.tmr_error === 1'b1);
          expected.tmr_error = mode_mon_evt.tmr_error;
        end
        if (in_upset_window(UpsetLevelCycle)) begin
          upset_level_seen   = upset_level_seen | (mode_mon_evt.tmr_error === 1'b1);
          expected.tmr_error = mode_mon_evt.tmr_error;
        end
        if (LATENT && in_upset_window(UpsetNormCycle)) begin
          upset_norm_seen    = upset_norm_seen | (mode_mon_evt.tmr_error === 1'b1);
          expected.tmr_error = mode_mon_evt.tmr_error;
        end
        if (mode_mon_evt !== expected) begin
          fail($sformatf("monitor event %b, expected %b", mode_mon_evt, expected));
        end
      end

      if (mode_mon_log.valid !== exp_log.exists(cycle)) begin
        fail($sformatf(
             "log request valid %b, expected %b", mode_mon_log.valid, exp_log.exists(cycle)));
      end else if (mode_mon_log.valid && mode_mon_log !== exp_log[cycle]) begin
        fail($sformatf("log request %p, expected %p", mode_mon_log, exp_log[cycle]));
      end

      if (!LATENT) begin
        if (mode_wstore_norm_snap !== '0) fail($sformatf("snapshot %p", mode_wstore_norm_snap));
      end else if (mode_wstore_norm_snap.valid !== exp_snap.exists(cycle)) begin
        fail($sformatf(
             "snapshot valid %b, expected %b", mode_wstore_norm_snap.valid, exp_snap.exists(cycle)
             ));
      end else if (mode_wstore_norm_snap.valid) begin
        checked_snaps++;
        if (mode_wstore_norm_snap !== exp_snap[cycle]) begin
          fail($sformatf("snapshot %p, expected %p", mode_wstore_norm_snap, exp_snap[cycle]));
        end
      end
    end
  end

  // every cover point of the bound checker must have been reached
  task automatic check_covers();
    int unsigned hits [8];
    string       names[8];
    hits = '{
        u_dut.u_assert.hits_tie_to_intra,
        u_dut.u_assert.hits_intra_by_one_step,
        u_dut.u_assert.hits_raw_by_one_step,
        u_dut.u_assert.hits_mode_skip,
        u_dut.u_assert.hits_mode_subst,
        u_dut.u_assert.hits_abort_skip,
        u_dut.u_assert.hits_level_max,
        u_dut.u_assert.hits_back_to_back
    };
    names = '{
        "tie to INTRA",
        "INTRA by one step",
        "RAW by one step",
        "SKIP",
        "substituted",
        "abort SKIP",
        "level 7",
        "back to back"
    };
    for (int n = 0; n < 8; n++) begin
      $display("%s: cover %s: %0d", Name, names[n], hits[n]);
      if (hits[n] == 0) fail($sformatf("cover point %s not reached", names[n]));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors               = 0;
    cycle                = 0;
    next_cycle           = 12;
    slice_level          = 0;
    tie_count            = 0;
    intra_step_count     = 0;
    raw_step_count       = 0;
    checked_latent_lines = 0;
    latent_extremes      = 0;
    slice_error_blocks   = 0;
    slice_error_refused  = 0;
    for (int m = 0; m < 5; m++) mode_count[m] = 0;

    frame_open             = 1'b0;
    frame_tag              = TAG_W'(NUM_TAGS - 1);
    cause_percent          = 25;
    fresh_choice           = -1;
    bank_error_next        = 1'b0;
    checked_snaps          = 0;
    norm_measured_frames   = 0;
    norm_flagged_frames    = 0;
    norm_unmeasured_frames = 0;
    norm_measured_blocks   = 0;
    model_limits[0]        = limits_of(2, 400);
    model_limits[1]        = limits_of(1, 250);
    limits_now             = model_limits;
    foreach (held_now[t]) held_now[t] = '0;
    model_clear();

    reset_assert  = 0;
    reset_release = 0;
    rst_n         = 1'b0;
    rst_tmr_n     = '0;

    test_control();
    test_bounds();
    test_levels();
    test_ties();
    test_forced();
    test_abort();
    test_control();
    test_latent_step5();
    test_latent_invalid();
    test_latent_never();
    test_latent_extremes();
    test_latent_bank_error();
    test_latent_slice_error();
    test_norm();
    test_random(150);
    test_reset_in_traffic();
    last_cycle = next_cycle + LAT_WB + BLK_DIM + 4;

    // the records after a lost frame record break the record order
    fork
      foreach (lost_end_starts[n]) begin
        wait (cycle == lost_end_starts[n] + LAT_LATENT_OK - 4);
        $assertoff(0, u_dut.u_assert.a_norm_start_after_end);
        wait (cycle == lost_end_starts[n] + LAT_LATENT_OK + 6);
        $asserton(0, u_dut.u_assert.a_norm_start_after_end);
      end
      foreach (lost_start_from[n]) begin
        wait (cycle == lost_start_from[n] + LAT_LATENT_OK - 4);
        $assertoff(0, u_dut.u_assert.a_norm_record_in_frame);
        wait (cycle == lost_start_to[n] + LAT_LATENT_OK + 6);
        $asserton(0, u_dut.u_assert.a_norm_record_in_frame);
      end
    join_none

    while (cycle < last_cycle) @(posedge clk);
    @(negedge clk);

    $display("%s: %0d headers, %0d value lines, %0d write-backs, %0d MAC lines checked", Name,
             checked_hdrs, checked_lines, checked_wbs, checked_latent_lines);
    $display("%s: reset in cycles %0d to %0d dropped %0d records in flight", Name, reset_assert,
             reset_release - 1, dropped_records);
    $display(
        "%s: modes INTRA %0d RAW %0d SKIP %0d LATENT %0d SUBST %0d, ties %0d, one step to INTRA %0d, to RAW %0d",
        Name, mode_count[MODE_INTRA], mode_count[MODE_RAW], mode_count[MODE_SKIP],
        mode_count[MODE_LATENT], mode_count[MODE_SUBST], tie_count, intra_step_count,
        raw_step_count);
    check_covers();
    $display(
        "%s: latent norm: %0d frames measured (%0d flagged), %0d not, %0d blocks measured, %0d snapshots checked",
        Name, norm_measured_frames, norm_flagged_frames, norm_unmeasured_frames,
        norm_measured_blocks, checked_snaps);
    if (LATENT) begin
      $display("%s: cover latent-norm flag: %0d, measured and not flagged: %0d", Name,
               u_dut.u_assert.hits_norm_flagged, u_dut.u_assert.hits_norm_measured);
      if (u_dut.u_assert.hits_norm_flagged == 0 || u_dut.u_assert.hits_norm_measured == 0)
        fail("latent-norm cover points not reached");
      if (checked_snaps == 0 || norm_flagged_frames == 0) fail("no latent-norm snapshot checked");
    end
    if (LATENT) begin
      $display("%s: cover LATENT: %0d, %0d extreme latents coded", Name,
               u_dut.u_assert.hits_mode_latent, latent_extremes);
      if (u_dut.u_assert.hits_mode_latent == 0) fail("cover point LATENT not reached");
      if (latent_extremes == 0) fail("no latent of -128 or +127 coded");
      $display("%s: bank in error at step 5: %0d LATENT refused, %0d taken from the other bank",
               Name, bank_error_refused, bank_error_allowed);
      if (bank_error_refused < 10 || bank_error_allowed < 10)
        fail("LATENT refusal for a bank in error not reached");
      $display("%s: slice parity errors in %0d blocks, %0d LATENT refused, %0d reports", Name,
               slice_error_blocks, slice_error_refused, u_dut.u_assert.hits_slice_parity);
      if (slice_error_refused < 10 || u_dut.u_assert.hits_slice_parity == 0)
        fail("LATENT refusal for a slice parity error not reached");
    end
    if (RAD_HARD && !upset_pointer_seen) fail("ring pointer upset not reported");
    if (RAD_HARD && !upset_level_seen) fail("slice level upset not reported");
    if (RAD_HARD && LATENT && !upset_norm_seen) fail("latent-norm statistics upset not reported");
    if (errors == 0 && checked_hdrs > 0) begin
      $display("PASS %s", Name);
    end else begin
      $display("FAIL %s", Name);
      $error("%s: %0d errors", Name, errors);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "%s: watchdog expired", Name);
  end

endmodule
