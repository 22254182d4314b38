// ============================================================================
// tb_cover.sv : test-plan cover points of the top-level testbench
// ============================================================================

module tb_cover
  import pag_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) ();

  timeunit 1ps;
  timeprecision 1ps;

  // ==========================================================================
  // Taps
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [ 1:0] s_axis_tuser;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic        pready;
  logic        pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic [31:0] s_axis_word0;

  assign clk           = tb_top.clk;
  assign rst_n         = tb_top.rst_n;
  assign s_axis_tvalid = tb_top.s_axis_tvalid;
  assign s_axis_tready = tb_top.s_axis_tready;
  assign s_axis_tuser  = tb_top.s_axis_tuser;
  assign m_axis_tvalid = tb_top.m_axis_tvalid;
  assign m_axis_tready = tb_top.m_axis_tready;
  assign psel          = tb_top.psel;
  assign penable       = tb_top.penable;
  assign pwrite        = tb_top.pwrite;
  assign pready        = tb_top.pready;
  assign pslverr       = tb_top.pslverr;
  assign paddr         = tb_top.paddr;
  assign pwdata        = tb_top.pwdata;
  assign pstrb         = tb_top.pstrb;
  assign prdata        = tb_top.prdata;
  assign s_axis_word0  = tb_top.s_axis_tdata[31:0];

  // Forcing causes as the cover points count them. A block is counted once
  // for every cause it holds.
  typedef enum int {
    CAUSE_NONE       = 0,
    CAUSE_REFRESH    = 1,
    CAUSE_BAD_ROW    = 2,
    CAUSE_LB_ERROR   = 3,
    CAUSE_REF_DED    = 4,
    CAUSE_POISON     = 5,
    CAUSE_RESET      = 6,
    CAUSE_RESTART    = 7,
    CAUSE_ROI_CHANGE = 8
  } cause_e;

  // ROI classes of the ROI change sequence
  typedef enum int {
    ROI_ONE_BLOCK = 0,
    ROI_FULL      = 1,
    ROI_NONSQUARE = 2,
    ROI_OTHER     = 3
  } roi_class_e;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  // Block mode against forcing cause. The simulator ignores binsof, so the
  // cross is one coverpoint on 8 x cause + mode, with every pair named and
  // the impossible ones declared illegal or ignored.
  covergroup cp_mode_cause with function sample (int pair);
    option.per_instance = 1;
    pair_cp: coverpoint pair {
      bins none_intra       = {8 * CAUSE_NONE + MODE_INTRA};
      bins none_raw         = {8 * CAUSE_NONE + MODE_RAW};
      bins none_skip        = {8 * CAUSE_NONE + MODE_SKIP};
      bins none_latent      = {8 * CAUSE_NONE + MODE_LATENT};
      bins refresh_intra    = {8 * CAUSE_REFRESH + MODE_INTRA};
      bins bad_row_intra    = {8 * CAUSE_BAD_ROW + MODE_INTRA};
      bins lb_error_subst   = {8 * CAUSE_LB_ERROR + MODE_SUBST};
      bins ref_ded_intra    = {8 * CAUSE_REF_DED + MODE_INTRA};
      bins poison_intra     = {8 * CAUSE_POISON + MODE_INTRA};
      bins reset_intra      = {8 * CAUSE_RESET + MODE_INTRA};
      bins restart_intra    = {8 * CAUSE_RESTART + MODE_INTRA};
      bins roi_change_intra = {8 * CAUSE_ROI_CHANGE + MODE_INTRA};

      // Substitution follows a zero-filled line, which is itself a cause
      illegal_bins none_subst = {8 * CAUSE_NONE + MODE_SUBST};

      // A zero-filled line always makes the forced block substituted INTRA
      illegal_bins lb_error_intra = {8 * CAUSE_LB_ERROR + MODE_INTRA};

      // Rule 2 of the decision comes before SKIP, RAW and LATENT. Blocks
      // that close an aborted frame (rule 1) are not sampled.
      illegal_bins forced_skip = {8 * CAUSE_REFRESH + MODE_SKIP, 8 * CAUSE_BAD_ROW + MODE_SKIP,
                                  8 * CAUSE_LB_ERROR + MODE_SKIP, 8 * CAUSE_REF_DED + MODE_SKIP,
                                  8 * CAUSE_POISON + MODE_SKIP, 8 * CAUSE_RESET + MODE_SKIP,
                                  8 * CAUSE_RESTART + MODE_SKIP, 8 * CAUSE_ROI_CHANGE + MODE_SKIP};
      illegal_bins forced_raw = {8 * CAUSE_REFRESH + MODE_RAW, 8 * CAUSE_BAD_ROW + MODE_RAW,
                                 8 * CAUSE_LB_ERROR + MODE_RAW, 8 * CAUSE_REF_DED + MODE_RAW,
                                 8 * CAUSE_POISON + MODE_RAW, 8 * CAUSE_RESET + MODE_RAW,
                                 8 * CAUSE_RESTART + MODE_RAW, 8 * CAUSE_ROI_CHANGE + MODE_RAW};
      illegal_bins forced_latent = {8 * CAUSE_REFRESH + MODE_LATENT, 8 * CAUSE_BAD_ROW + MODE_LATENT,
                                    8 * CAUSE_LB_ERROR + MODE_LATENT, 8 * CAUSE_REF_DED + MODE_LATENT,
                                    8 * CAUSE_POISON + MODE_LATENT, 8 * CAUSE_RESET + MODE_LATENT,
                                    8 * CAUSE_RESTART + MODE_LATENT,
                                    8 * CAUSE_ROI_CHANGE + MODE_LATENT};

      // Substituted INTRA under another cause needs a line-buffer error in
      // the same block, which lb_error_subst counts already
      ignore_bins other_subst = {8 * CAUSE_REFRESH + MODE_SUBST, 8 * CAUSE_BAD_ROW + MODE_SUBST,
                                 8 * CAUSE_REF_DED + MODE_SUBST, 8 * CAUSE_POISON + MODE_SUBST,
                                 8 * CAUSE_RESET + MODE_SUBST, 8 * CAUSE_RESTART + MODE_SUBST,
                                 8 * CAUSE_ROI_CHANGE + MODE_SUBST};
    }
  endgroup

  // Rate-control level of each slice, and the level of the slice before
  // when it differs
  covergroup cp_rate_level with function sample (int level, int previous, bit changed);
    option.per_instance = 1;
    reached_cp: coverpoint level {bins level[] = {[0 : 7]};}
    left_cp: coverpoint previous iff (changed) {bins level[] = {[0 : 7]};}
  endgroup

  // Codes of the log requests, before the log picks one per cycle
  covergroup cp_log_code with function sample (int code);
    option.per_instance = 1;
    code_cp: coverpoint code {
      bins row_crc          = {LOG_ROW_CRC};
      bins row_length       = {LOG_ROW_LENGTH};
      bins row_index        = {LOG_ROW_INDEX};
      bins truncated        = {LOG_TRUNCATED};
      bins frame_gap        = {LOG_FRAME_GAP};
      bins trailer_mismatch = {LOG_TRAILER_MISMATCH};
      bins lb_uncorrectable = {LOG_LB_UNCORR};
      bins ref_uncorrectable = {LOG_REF_UNCORR};
      bins ob_uncorrectable = {LOG_OB_UNCORR};
      bins watchdog         = {LOG_WATCHDOG};
      bins restart          = {LOG_RESTART};
      bins register_parity  = {LOG_REG_PARITY};
      bins cf_uncorrectable = {LOG_CF_UNCORR};
      bins slice_parity     = {LOG_SLICE_PARITY};
    }
  endgroup

  // IRQ_STATUS bits set by their causes
  localparam int NORM_FLAG_IRQ_BIT = 7;

  covergroup cp_irq_bit with function sample (int irq_bit);
    option.per_instance = 1;
    bit_cp: coverpoint irq_bit {
      bins input_error       = {IRQ_INPUT_ERROR};
      bins mem_uncorrectable = {IRQ_MEM_UNCORRECTABLE};
      bins watchdog          = {IRQ_WATCHDOG};
      bins degraded          = {IRQ_DEGRADED};
      bins log_overflow      = {IRQ_LOG_OVERFLOW};
      bins restart_done      = {IRQ_RESTART_DONE};
      bins seu_corrected     = {IRQ_SEU_CORRECTED};
      bins norm_flag         = {NORM_FLAG_IRQ_BIT};
    }
  endgroup

  // ROI of a frame against that of the frame before, at every ROI change
  covergroup cp_roi_change with function sample (int transition);
    option.per_instance = 1;
    transition_cp: coverpoint transition {
      bins one_block_to_full      = {4 * ROI_ONE_BLOCK + ROI_FULL};
      bins one_block_to_nonsquare = {4 * ROI_ONE_BLOCK + ROI_NONSQUARE};
      bins full_to_one_block      = {4 * ROI_FULL + ROI_ONE_BLOCK};
      bins full_to_nonsquare      = {4 * ROI_FULL + ROI_NONSQUARE};
      bins nonsquare_to_one_block = {4 * ROI_NONSQUARE + ROI_ONE_BLOCK};
      bins nonsquare_to_full      = {4 * ROI_NONSQUARE + ROI_FULL};

      // other square sizes, and one non-square size to another
      ignore_bins other = {[4 * ROI_OTHER : 4 * ROI_OTHER + 3], 4 * ROI_ONE_BLOCK + ROI_OTHER,
                           4 * ROI_FULL + ROI_OTHER, 4 * ROI_NONSQUARE + ROI_OTHER,
                           4 * ROI_NONSQUARE + ROI_NONSQUARE};
    }
  endgroup

  // E of the frame of every LATENT block
  covergroup cp_latent_e with function sample (int e);
    option.per_instance = 1;
    e_cp: coverpoint e {bins e[] = {[0 : 3]};}
  endgroup

  // Hidden values clamped by the encoder and the decoder, rebuilt from the
  // ports of the MAC arrays
  localparam int CLAMP_ENC_LOW  = 0;
  localparam int CLAMP_ENC_HIGH = 1;
  localparam int CLAMP_DEC_LOW  = 2;
  localparam int CLAMP_DEC_HIGH = 3;

  covergroup cp_hidden_clamp with function sample (int clamp);
    option.per_instance = 1;
    clamp_cp: coverpoint clamp {
      bins encoder_at_0   = {CLAMP_ENC_LOW};
      bins encoder_at_255 = {CLAMP_ENC_HIGH};
      bins decoder_at_0   = {CLAMP_DEC_LOW};
      bins decoder_at_255 = {CLAMP_DEC_HIGH};
    }
  endgroup

  // Weight slice port whose first request of a block names another bank
  // than the port's request before it
  covergroup cp_slice_bank_change with function sample (int port);
    option.per_instance = 1;
    port_cp: coverpoint port {
      bins encoder_layer_1 = {0};
      bins encoder_layer_2 = {1};
      bins decoder_layer_1 = {2};
      bins decoder_layer_2 = {3};
    }
  endgroup

  // Latent-norm outcome of every frame that the model has ended
  localparam int NORM_NOT_MEASURED = 0;
  localparam int NORM_CLEAR        = 1;
  localparam int NORM_FLAGGED      = 2;

  covergroup cp_norm_frame with function sample (int outcome);
    option.per_instance = 1;
    outcome_cp: coverpoint outcome {
      bins not_measured = {NORM_NOT_MEASURED};
      bins clear        = {NORM_CLEAR};
      bins flagged      = {NORM_FLAGGED};
    }
  endgroup

  // Block norm, rebuilt from the latent pairs at the port of pag_dec,
  // against NORM_BLOCK_LIMIT of the block's bank, with the bank's frame
  // limit above 0
  localparam int NORM_AT_LIMIT  = 0;
  localparam int NORM_ONE_ABOVE = 1;

  covergroup cp_norm_block_limit with function sample (int relation);
    option.per_instance = 1;
    relation_cp: coverpoint relation {
      bins at_limit  = {NORM_AT_LIMIT};
      bins one_above = {NORM_ONE_ABOVE};
    }
  endgroup

  // Exclusions of a block from the statistics of a frame that is judged:
  // no frame cause 8, 9 or 10 and a frame limit above 0 in its bank
  localparam int EXCL_SUBSTITUTED = 0;
  localparam int EXCL_FRESH       = 1;
  localparam int EXCL_REFERENCE   = 2;
  localparam int EXCL_SLICE       = 3;
  localparam int EXCL_BANK        = 4;
  localparam int EXCL_FILLER      = 5;

  covergroup cp_norm_exclusion with function sample (int exclusion);
    option.per_instance = 1;
    exclusion_cp: coverpoint exclusion {
      bins substituted_line        = {EXCL_SUBSTITUTED};
      bins fresh_row               = {EXCL_FRESH};
      bins uncorrectable_reference = {EXCL_REFERENCE};
      bins slice_parity            = {EXCL_SLICE};
      bins bank_in_error           = {EXCL_BANK};
      bins filler_block            = {EXCL_FILLER};
    }
  endgroup

  cp_mode_cause cg_mode_cause = new();
  cp_rate_level cg_rate_level = new();
  cp_log_code   cg_log_code   = new();
  cp_irq_bit    cg_irq_bit    = new();
  cp_roi_change cg_roi_change = new();
  cp_latent_e   cg_latent_e   = new();
  cp_hidden_clamp      cg_hidden_clamp      = new();
  cp_slice_bank_change cg_slice_bank_change = new();
  cp_norm_frame        cg_norm_frame        = new();
  cp_norm_block_limit  cg_norm_block_limit  = new();
  cp_norm_exclusion    cg_norm_exclusion    = new();

  // samples by value, for the report
  int tally_pair[72];
  int tally_reached[8];
  int tally_left[8];
  int tally_log[16];
  int tally_irq[IRQ_W];
  int tally_roi[16];
  int tally_e[4];
  int tally_clamp[4];
  int tally_bank_change[4];
  int tally_norm_frame[3];
  int tally_norm_block[2];
  int tally_norm_exclusion[6];

  // ==========================================================================
  // Event pulses
  // ==========================================================================
  // Each pulse is set for one cycle by the sampling process below and
  // counted by a cover property of the same name.
  bit ev_ref_double_skip;
  bit ev_swap_last_cycle;
  bit ev_swap_last_cycle_upset;
  bit ev_noise_intra_backpressure;
  bit ev_crc_then_missing_trailer;
  bit ev_reset_mid_frame;
  bit ev_reset_first_access;
  bit ev_latent_rejected_bound;
  bit ev_latent_rejected_cost;
  bit ev_latent_veto;
  bit ev_norm_latch_held;

  cp_ref_double_skip :          cover property (@(posedge clk) ev_ref_double_skip);
  cp_swap_last_cycle :          cover property (@(posedge clk) ev_swap_last_cycle);
  cp_swap_last_cycle_upset :    cover property (@(posedge clk) ev_swap_last_cycle_upset);
  cp_noise_intra_backpressure : cover property (@(posedge clk) ev_noise_intra_backpressure);
  cp_crc_then_missing_trailer : cover property (@(posedge clk) ev_crc_then_missing_trailer);
  cp_reset_mid_frame :          cover property (@(posedge clk) ev_reset_mid_frame);
  cp_reset_first_access :       cover property (@(posedge clk) ev_reset_first_access);
  cp_latent_rejected_bound :    cover property (@(posedge clk) ev_latent_rejected_bound);
  cp_latent_rejected_cost :     cover property (@(posedge clk) ev_latent_rejected_cost);
  cp_latent_veto :              cover property (@(posedge clk) ev_latent_veto);
  cp_norm_latch_held :          cover property (@(posedge clk) ev_norm_latch_held);

  int count_ref_double_skip = 0;
  int count_swap_last_cycle = 0;
  int count_swap_last_cycle_upset = 0;
  int count_noise_intra_backpressure = 0;
  int count_crc_then_missing_trailer = 0;
  int count_reset_mid_frame = 0;
  int count_reset_first_access = 0;
  int count_latent_rejected_bound = 0;
  int count_latent_rejected_cost = 0;
  int count_latent_veto = 0;
  int count_norm_latch_held = 0;

  // ==========================================================================
  // Sampling
  // ==========================================================================
  // Causes of each counted block, from the decision's capture to its coder
  // header. Records leave pag_mode in order.
  typedef struct {
    int  brow;
    int  bcol;
    bit  owed;
    bit  bad_row;
    bit  lb_error;
    bit  ref_ded;
    bit  poison;
    bit  abort_skip;
    bit [1:0] bank_error;
  } block_causes_t;

  block_causes_t pending[$];

  // LATENT results of the blocks, in order, met by their coder headers
  typedef struct {
    bit ok;
    bit slice_error;
  } latent_note_t;

  latent_note_t  latent_results[$];
  int            order_errors = 0;

  // Injected upsets may strike the decision pipeline, where the illegal
  // pairs of the mode cross then stand for no fault of the design. The
  // upset tests therefore sample no modes.
  bit            modes_checked = 1'b0;
  bit            sample_modes = 1'b1;

  // ROI of the last frame header, and the class of an ROI
  bit            roi_known = 1'b0;
  int            roi_width = 0;
  int            roi_height = 0;

  function automatic roi_class_e roi_class(input int width, input int height);
    if (width == 8 && height == 8) return ROI_ONE_BLOCK;
    if (width == 256 && height == 256) return ROI_FULL;
    if (width != height) return ROI_NONSQUARE;
    return ROI_OTHER;
  endfunction

  // slice levels
  bit            level_known = 1'b0;
  int            last_level = 0;

  // reference double error against the SKIP bound, over the lines of a block
  bit            block_ded = 1'b0;
  bit            block_skip_rest = 1'b1;
  bit            skip_but_ded[$];

  // first frame after reset, held backpressure and input stall
  bit            reset_frame_open = 1'b0;
  int            reset_frame_tag = 0;
  bit            reset_frame_other_mode = 1'b0;
  int            hold_run = 0;
  bit            held_with_stall = 1'b0;

  // bad row CRC in the open input frame
  bit            crc_in_frame = 1'b0;
  bit            input_open = 1'b0;
  bit            dut_open_q = 1'b0;

  // swap requests in a trailer's cycle, waiting for a voter mismatch
  int            swap_upset_window = 0;

  // rst_n under traffic and the edges after its release
  bit            traffic_q = 1'b0;
  bit            reset_under_traffic = 1'b0;
  int            edges_open = 0;

  // ==========================================================================
  // Latent-norm state
  // ==========================================================================
  // The banks, their limits and the bank of each frame follow the APB writes
  // and headers as section 12.5 of the specification gives them: bank 0 is
  // active after reset, a swap request is taken by the first header
  // accepted in a later cycle, and a shadow write refused with pslverr
  // changes nothing.
  localparam bit [31:0] NORM_LIMITS_FIELDS = 32'h07FF_0FFF;
  localparam bit [11:0] REG_SH_W_NORM_LIMITS = 12'h134;
  localparam bit [11:0] REG_NORM_SNAP_COUNT  = 12'h190;
  localparam bit [11:0] REG_NORM_SNAP_SUM    = 12'h194;
  localparam bit [11:0] REG_NORM_SNAP_FRAME  = 12'h198;
  localparam bit [11:0] REG_STATUS_WORD      = 12'h010;

  bit          active_bank = 1'b0;
  bit          swap_pending = 1'b0;
  bit   [31:0] bank_limits[2];
  bit   [ 1:0] bank_error_seen = '0;
  bit          frame_bank[int unsigned];
  bit   [31:0] frame_limits[int unsigned];
  logic [31:0] fresh_rows = '0;
  bit          fresh_frame_known = 1'b0;
  int unsigned fresh_frame_number = 0;

  // frames that the model has ended, in stream order
  int          norm_next = 0;
  int unsigned ended_number[$];
  int          ended_measured[$];

  // snapshot latched by the last NORM_SNAP_COUNT read
  bit          latch_valid = 1'b0;
  bit          latch_known = 1'b0;
  int unsigned latch_number = 0;

  function automatic bit frame_judged(input frame_desc_t desc);
    if (LATENT == 1'b0 || !frame_limits.exists(desc.frame_number)) return 1'b0;
    if (frame_limits[desc.frame_number][26:16] == '0) return 1'b0;
    return !desc.causes.reset && !desc.causes.restart && !desc.causes.roi_change;
  endfunction

  // A measured frame after the latched one in stream order has ended, so
  // its snapshot was published after the latch
  function automatic bit later_frame_published(input int unsigned number);
    int index;
    index = -1;
    foreach (ended_number[i]) if (ended_number[i] == number) index = i;
    if (index < 0) return 1'b0;
    for (int i = index + 1; i < ended_number.size(); i++) if (ended_measured[i] == 1) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    bit apb_done;
    bit header_beat;
    bit took_swap;

    count_norm_latch_held += int'(ev_norm_latch_held);
    ev_norm_latch_held = 1'b0;
    if (!rst_n) begin
      active_bank     = 1'b0;
      swap_pending    = 1'b0;
      bank_limits[0]  = '0;
      bank_limits[1]  = '0;
      bank_error_seen = '0;
      frame_bank.delete();
      frame_limits.delete();
      fresh_rows        = '0;
      fresh_frame_known = 1'b0;
      norm_next = 0;
      ended_number.delete();
      ended_measured.delete();
      latch_valid = 1'b0;
      latch_known = 1'b0;
    end else begin
      // headers and swaps
      apb_done    = psel === 1'b1 && penable === 1'b1 && pready === 1'b1;
      header_beat = s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd1;
      took_swap   = 1'b0;
      if (header_beat) begin
        if (swap_pending) begin
          active_bank  = !active_bank;
          swap_pending = 1'b0;
          took_swap    = 1'b1;
        end
        frame_bank[s_axis_word0]   = active_bank;
        frame_limits[s_axis_word0] = bank_limits[active_bank];
      end

      // APB writes that change the banks, and reads of STATUS and the snapshot
      if (apb_done && pwrite === 1'b1 && pslverr !== 1'b1) begin
        if (tb_top.paddr[12:2] == {1'b0, REG_COMMAND[11:2]} && pstrb[0] && pwdata[1] && !took_swap)
          swap_pending = 1'b1;
        if (LATENT && tb_top.paddr[12:2] == {1'b0, REG_SH_W_NORM_LIMITS[11:2]}) begin
          for (int b = 0; b < 4; b++) if (pstrb[b]) bank_limits[!active_bank][8*b+:8] = pwdata[8*b+:8];
          bank_limits[!active_bank] &= NORM_LIMITS_FIELDS;
        end
        if (tb_top.paddr >= 13'h0100 && tb_top.paddr < 13'h0140
            || tb_top.paddr >= 13'h0800 && tb_top.paddr < 13'h1000
            || tb_top.paddr >= 13'h1800 && tb_top.paddr < 13'h1A00)
          bank_error_seen[!active_bank] = 1'b0;
      end
      if (apb_done && pwrite !== 1'b1 && pslverr !== 1'b1) begin
        if (tb_top.paddr[12:2] == {1'b0, REG_STATUS_WORD[11:2]}) bank_error_seen = prdata[5:4];
        if (tb_top.paddr[12:2] == {1'b0, REG_NORM_SNAP_COUNT[11:2]}) begin
          latch_valid = prdata[31];
          latch_known = 1'b0;
        end
        if (tb_top.paddr[12:2] == {1'b0, REG_NORM_SNAP_FRAME[11:2]} && latch_valid) begin
          latch_known  = 1'b1;
          latch_number = prdata;
          if (later_frame_published(latch_number)) ev_norm_latch_held = 1'b1;
        end
        if (tb_top.paddr[12:2] == {1'b0, REG_NORM_SNAP_SUM[11:2]} && latch_known
            && later_frame_published(latch_number))
          ev_norm_latch_held = 1'b1;
      end

      // frames ended in the model; a frame that never ends is passed over
      // once the next one has
      for (int tries = 0; tries < 2; tries++) begin
        int measured;
        int flag;
        int count;
        int sum;
        int unused[6];
        int unsigned number;
        if (pag_model_dpi::pm_frame_norm(norm_next, measured, flag, count, sum) == -1) begin
          if (pag_model_dpi::pm_frame_norm(norm_next + 1, measured, flag, count, sum) == -1) break;
          ended_number.push_back(32'hFFFF_FFFF);
          ended_measured.push_back(-1);
          norm_next++;
          continue;
        end
        void'(pag_model_dpi::pm_frame_note(norm_next, unused[0], unused[1], unused[2], unused[3], unused[4],
                                           unused[5]));
        number = unused[0];
        ended_number.push_back(number);
        ended_measured.push_back(measured);
        if (measured == 0) begin
          cg_norm_frame.sample(NORM_NOT_MEASURED);
          tally_norm_frame[NORM_NOT_MEASURED]++;
        end else if (measured == 1 && flag == 1) begin
          cg_norm_frame.sample(NORM_FLAGGED);
          tally_norm_frame[NORM_FLAGGED]++;
        end else if (measured == 1) begin
          cg_norm_frame.sample(NORM_CLEAR);
          tally_norm_frame[NORM_CLEAR]++;
        end
        norm_next++;
      end
    end
  end

  always @(negedge rst_n) begin
    reset_under_traffic = traffic_q;
    if (traffic_q) ev_reset_mid_frame = 1'b1;
  end

  always @(posedge clk) begin
    bit swap_write;
    bit trailer_beat;

    if (!modes_checked) begin
      sample_modes  = tb_top.base_name.substr(0, 5) != "upset_";
      modes_checked = 1'b1;
    end

    count_ref_double_skip          += int'(ev_ref_double_skip);
    count_swap_last_cycle          += int'(ev_swap_last_cycle);
    count_swap_last_cycle_upset    += int'(ev_swap_last_cycle_upset);
    count_noise_intra_backpressure += int'(ev_noise_intra_backpressure);
    count_crc_then_missing_trailer += int'(ev_crc_then_missing_trailer);
    count_reset_mid_frame          += int'(ev_reset_mid_frame);
    count_reset_first_access       += int'(ev_reset_first_access);

    ev_ref_double_skip          = 1'b0;
    ev_swap_last_cycle          = 1'b0;
    ev_swap_last_cycle_upset    = 1'b0;
    ev_noise_intra_backpressure = 1'b0;
    ev_crc_then_missing_trailer = 1'b0;
    ev_reset_first_access       = 1'b0;
    ev_reset_mid_frame          = 1'b0;

    // reset and the first open cycle, edge 4 of section 10.1
    traffic_q = rst_n && tb_top.u_dut.ingest_wstore_frame_open === 1'b1 && s_axis_tvalid === 1'b1;
    if (!rst_n) begin
      edges_open = 0;
    end else if (edges_open < 8) begin
      edges_open++;
      if (edges_open == 4 && reset_under_traffic && s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1
          && psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && m_axis_tvalid === 1'b1
          && m_axis_tready === 1'b1)
        ev_reset_first_access = 1'b1;
    end

    count_latent_rejected_bound += int'(ev_latent_rejected_bound);
    count_latent_rejected_cost  += int'(ev_latent_rejected_cost);
    ev_latent_rejected_bound = 1'b0;
    ev_latent_rejected_cost  = 1'b0;

    if (!rst_n) begin
      pending.delete();
      latent_results.delete();
      roi_known        = 1'b0;
      level_known      = 1'b0;
      block_ded        = 1'b0;
      block_skip_rest  = 1'b1;
      skip_but_ded.delete();
      reset_frame_open = 1'b0;
      hold_run         = 0;
      held_with_stall  = 1'b0;
      crc_in_frame     = 1'b0;
      input_open       = 1'b0;
      dut_open_q       = 1'b0;
      swap_upset_window = 0;
    end else begin
      // --------------------------------------------------------------------
      // Frame headers: ROI changes and the first frame after reset
      // --------------------------------------------------------------------
      if (tb_top.u_dut.ingest_seq_desc_valid === 1'b1) begin
        frame_desc_t desc;
        int          width;
        int          height;
        desc   = tb_top.u_dut.ingest_seq_desc;
        width  = 8 * int'(desc.hdr.cfg.roi_w_blocks);
        height = 8 * int'(desc.hdr.cfg.roi_h_blocks);
        if (roi_known && (width != roi_width || height != roi_height))
        begin
          int transition;
          transition = 4 * int'(roi_class(roi_width, roi_height)) + int'(roi_class(width, height));
          cg_roi_change.sample(transition);
          tally_roi[transition]++;
        end
        roi_known  = 1'b1;
        roi_width  = width;
        roi_height = height;
        if (desc.causes.reset) begin
          reset_frame_open       = 1'b1;
          reset_frame_tag        = int'(tb_top.u_dut.ingest_seq_desc_tag);
          reset_frame_other_mode = 1'b0;
          hold_run               = 0;
          held_with_stall        = 1'b0;
        end
      end

      // held backpressure with the input stalled behind it
      if (m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1) hold_run++;
      else hold_run = 0;
      if (reset_frame_open && hold_run >= PACKET_WORDS && s_axis_tvalid === 1'b1
          && s_axis_tready !== 1'b1)
        held_with_stall = 1'b1;

      // --------------------------------------------------------------------
      // Decision capture
      // --------------------------------------------------------------------
      if (tb_top.u_dut.u_mode.tag_s6.valid === 1'b1) begin
        if (tb_top.u_dut.u_mode.tag_s6.line == '0) begin
          block_ded       = 1'b0;
          block_skip_rest = 1'b1;
        end
        if (tb_top.u_dut.u_mode.tag_s6.ded) block_ded = 1'b1;
        else if (!tb_top.u_dut.u_mode.tag_s6.skip_ok) block_skip_rest = 1'b0;
        if (tb_top.u_dut.u_mode.tag_s6.line == LINE_IDX_W'(BLK_DIM - 1))
          skip_but_ded.push_back(block_ded && block_skip_rest);
      end

      if (tb_top.u_dut.u_mode.count_done === 1'b1) begin
        block_causes_t c;
        bit            would_skip;
        c.brow       = int'(tb_top.u_dut.u_mode.ctx_s11.hdr.brow);
        c.bcol       = int'(tb_top.u_dut.u_mode.ctx_s11.hdr.bcol);
        c.owed       = tb_top.u_dut.u_mode.ctx_s11.hdr.owed;
        c.bad_row    = tb_top.u_dut.u_mode.ctx_s11.hdr.bad_rows != '0;
        c.lb_error   = tb_top.u_dut.u_mode.count_zeroed != '0;
        c.ref_ded    = tb_top.u_dut.u_mode.count_ded;
        c.poison     = tb_top.u_dut.u_mode.count_poison;
        c.abort_skip = tb_top.u_dut.u_mode.ctx_s11.abort_skip;
        c.bank_error = bank_error_seen;
        pending.push_back(c);

        // every line without the double error within the SKIP bound
        if (skip_but_ded.size() > 0) would_skip = skip_but_ded.pop_front();
        else would_skip = 1'b0;
        if (c.ref_ded && would_skip && !c.owed && !c.bad_row && !c.lb_error
            && !c.abort_skip)
          ev_ref_double_skip = 1'b1;
      end

      // --------------------------------------------------------------------
      // Coder headers: mode against cause, levels, LATENT
      // --------------------------------------------------------------------
      if (tb_top.u_dut.mode_bcode_hdr_valid === 1'b1) begin
        sym_hdr_t      h;
        frame_desc_t   desc;
        h    = tb_top.u_dut.mode_bcode_hdr;
        desc = tb_top.u_dut.seq_core_desc[h.tag];

        if (h.kind == REC_BLOCK) begin
          block_causes_t c;
          int            mode;
          int            causes[$];
          bit            result_known;
          latent_note_t  result;

          // fresh rows, set by the first block of a frame with cause 8, 9
          // or 10 and cleared by the last block of the row's slice
          if ((desc.causes.reset || desc.causes.restart || desc.causes.roi_change)
              && !(fresh_frame_known && fresh_frame_number == desc.frame_number)) begin
            fresh_rows         = '1;
            fresh_frame_known  = 1'b1;
            fresh_frame_number = desc.frame_number;
          end

          mode = int'(h.mode);
          causes.delete();
          result_known = latent_results.size() > 0;
          if (result_known) result = latent_results.pop_front();
          if (!sample_modes) begin
            pending.delete();
          end else if (pending.size() == 0) begin
            order_errors++;
          end else begin
            c = pending.pop_front();
            if (c.brow != int'(h.brow) || c.bcol != int'(h.bcol)) order_errors++;

            // step 5 reached by a block that is neither forced nor SKIP
            if (result_known && !c.owed && !c.bad_row && !c.lb_error && !c.ref_ded && !c.poison
                && !c.abort_skip && h.mode != MODE_SKIP && !result.slice_error) begin
              if (!result.ok) ev_latent_rejected_bound = 1'b1;
              else if (h.mode != MODE_LATENT) ev_latent_rejected_cost = 1'b1;
            end
            if (frame_judged(desc)) begin
              int exclusions[$];
              bit fresh;
              fresh = fresh_rows[h.brow];
              if (c.bad_row || c.lb_error) exclusions.push_back(EXCL_SUBSTITUTED);
              if (fresh) exclusions.push_back(EXCL_FRESH);
              if (c.ref_ded || c.poison) exclusions.push_back(EXCL_REFERENCE);
              if (result_known && result.slice_error) exclusions.push_back(EXCL_SLICE);
              // only a block that reaches step 5 meets the bank's error state
              if (c.bank_error[frame_bank[desc.frame_number]] && !c.owed && !c.bad_row && !c.lb_error
                  && !c.ref_ded && !c.poison && !c.abort_skip && h.mode inside {MODE_RAW, MODE_INTRA})
                exclusions.push_back(EXCL_BANK);
              if (c.abort_skip) exclusions.push_back(EXCL_FILLER);
              foreach (exclusions[i]) begin
                cg_norm_exclusion.sample(exclusions[i]);
                tally_norm_exclusion[exclusions[i]]++;
              end
            end
            if (!c.abort_skip) begin
              if (c.owed) begin
                if (desc.causes.reset) causes.push_back(CAUSE_RESET);
                if (desc.causes.restart) causes.push_back(CAUSE_RESTART);
                if (desc.causes.roi_change) causes.push_back(CAUSE_ROI_CHANGE);
                if (!desc.causes.reset && !desc.causes.restart && !desc.causes.roi_change)
                  causes.push_back(CAUSE_REFRESH);
              end
              if (c.bad_row) causes.push_back(CAUSE_BAD_ROW);
              if (c.lb_error) causes.push_back(CAUSE_LB_ERROR);
              if (c.ref_ded) causes.push_back(CAUSE_REF_DED);
              if (c.poison) causes.push_back(CAUSE_POISON);
              if (causes.size() == 0) causes.push_back(CAUSE_NONE);
              foreach (causes[i]) begin
                if ($test$plusargs("cover_debug"))
                  $display("cover debug: block (%0d, %0d) tag %0d mode %0d cause %0d causes %b owed %b", h.brow, h.bcol, h.tag, mode, causes[i], desc.causes, c.owed);
                cg_mode_cause.sample(8 * causes[i] + mode);
                tally_pair[8*causes[i]+mode]++;
              end
            end
          end

          if (int'(h.bcol) == int'(desc.hdr.cfg.roi_w_blocks) - 1) fresh_rows[h.brow] = 1'b0;

          if (h.mode == MODE_LATENT) begin
            cg_latent_e.sample(int'(desc.hdr.cfg.e));
            tally_e[desc.hdr.cfg.e]++;
          end

          if (h.first) begin
            cg_rate_level.sample(int'(h.level), last_level, level_known && int'(h.level) != last_level);
            tally_reached[h.level]++;
            if (level_known && int'(h.level) != last_level) tally_left[last_level]++;
            level_known = 1'b1;
            last_level  = int'(h.level);
          end

          if (reset_frame_open && int'(h.tag) == reset_frame_tag && h.mode != MODE_INTRA)
            reset_frame_other_mode = 1'b1;
        end

        if (h.kind == REC_FRAME_END && reset_frame_open && int'(h.tag) == reset_frame_tag) begin
          if (held_with_stall && !reset_frame_other_mode && !h.aborted)
            ev_noise_intra_backpressure = 1'b1;
          reset_frame_open = 1'b0;
        end
      end

      // --------------------------------------------------------------------
      // Input faults: a bad row CRC, then the frame closed without trailer
      // --------------------------------------------------------------------
      // A frame is closed without its trailer by the next header or by the
      // idle timeout, with all its rows present or not.
      if (tb_top.u_dut.ingest_mon_evt.row_crc_error === 1'b1) crc_in_frame = 1'b1;
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd1) begin
        if (input_open && crc_in_frame) ev_crc_then_missing_trailer = 1'b1;
        input_open   = 1'b1;
        crc_in_frame = 1'b0;
      end else if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd3) begin
        input_open   = 1'b0;
        crc_in_frame = 1'b0;
      end else if (input_open && dut_open_q && tb_top.u_dut.ingest_wstore_frame_open !== 1'b1) begin
        if (crc_in_frame) ev_crc_then_missing_trailer = 1'b1;
        input_open   = 1'b0;
        crc_in_frame = 1'b0;
      end
      dut_open_q = tb_top.u_dut.ingest_wstore_frame_open === 1'b1;

      // --------------------------------------------------------------------
      // Log requests and alarm causes
      // --------------------------------------------------------------------
      for (int s = 0; s < pag_mon_pkg::LOG_SOURCES; s++) begin
        if (tb_top.u_dut.u_mon.log_req[s].valid === 1'b1)
        begin
          cg_log_code.sample(int'(tb_top.u_dut.u_mon.log_req[s].code));
          tally_log[tb_top.u_dut.u_mon.log_req[s].code[3:0]]++;
        end
      end
      for (int b = 0; b < IRQ_W; b++) begin
        if (tb_top.u_dut.u_mon.irq_set[b] === 1'b1) begin
          cg_irq_bit.sample(b);
          tally_irq[b]++;
        end
      end

      // --------------------------------------------------------------------
      // Weight-set swap in a frame's last cycle
      // --------------------------------------------------------------------
      swap_write = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1
                && pslverr !== 1'b1 && paddr[11:2] == REG_COMMAND[11:2] && pstrb[0] && pwdata[1];
      trailer_beat = s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd3;
      if (swap_write && trailer_beat) begin
        ev_swap_last_cycle = 1'b1;
        swap_upset_window  = 8;
      end else if (swap_upset_window > 0) begin
        if (tb_top.u_dut.wstore_mon_evt.tmr_error === 1'b1) begin
          ev_swap_last_cycle_upset = 1'b1;
          swap_upset_window = 0;
        end else begin
          swap_upset_window--;
        end
      end
    end
  end

  // ==========================================================================
  // LATENT rejections (step 5 of the decision)
  // ==========================================================================
  // The block results are taken at the port of pag_dec and met by the coder
  // headers above, which come in the same order.
  if (LATENT) begin : g_latent
    always @(posedge clk) begin
      if (rst_n && tb_top.u_dut.dec_mode_result.valid === 1'b1) begin
        latent_note_t note;
        note.ok          = tb_top.u_dut.dec_mode_result.ok === 1'b1;
        note.slice_error = tb_top.u_dut.dec_mode_result.enc_error !== 1'b0
                        || tb_top.u_dut.dec_mode_result.dec_error !== 1'b0;
        latent_results.push_back(note);
      end
    end

    // ------------------------------------------------------------------------
    // Slice parity veto, at the block result
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
      count_latent_veto += int'(ev_latent_veto);
      ev_latent_veto = rst_n && tb_top.u_dut.dec_mode_result.valid === 1'b1
                    && (tb_top.u_dut.dec_mode_result.enc_error === 1'b1
                        || tb_top.u_dut.dec_mode_result.dec_error === 1'b1);
    end

    // ------------------------------------------------------------------------
    // Hidden clamps and bank changes, at the ports of the MAC arrays
    // ------------------------------------------------------------------------
    // A slice is read two cycles after its request, and the line or latent
    // pair that it meets arrives in the cycle between. The request is held
    // for two cycles and the line or pair for one, so that all three meet in
    // the cycle that reads the slice. Each block's hidden sums are rebuilt
    // from the slices it reads, and each clamp is counted once per block and
    // layer.
    wslice_req_t   request_q     [2][4];  // [1] from two cycles before
    value_line_t   enc_diff_q;
    logic [LINE_IDX_W-1:0] enc_line_q;
    logic [LINE_IDX_W-1:0] dec_pair_q;
    logic [1:0][LATENT_W-1:0] dec_latent_q;
    longint        enc_sum       [NUM_HIDDEN];
    longint        dec_sum       [NUM_HIDDEN];
    bit            bank_known    [4];
    bit            last_bank     [4];
    int            norm_block_sum;
    int            slice_reads = 0;
    int            slice_align_errors = 0;

    function automatic longint round_shift(input longint a, input int s);
      return (s == 0) ? a : ((a + (longint'(1) << (s - 1))) >>> s);
    endfunction

    always @(posedge clk) begin
      wslice_req_t requests[4];
      requests[0] = tb_top.u_dut.g_latent.u_enc.enc_wstore_l1_req;
      requests[1] = tb_top.u_dut.g_latent.u_enc.enc_wstore_l2_req;
      requests[2] = tb_top.u_dut.g_latent.u_dec.dec_wstore_l1_req;
      requests[3] = tb_top.u_dut.g_latent.u_dec.dec_wstore_l2_req;
      if (!rst_n) begin
        foreach (request_q[d, p]) request_q[d][p] = '0;
        foreach (bank_known[p]) bank_known[p] = 1'b0;
      end else begin
        // the line and pair held must be those that the requests named
        slice_reads += int'(request_q[1][0].valid === 1'b1) + int'(request_q[1][2].valid === 1'b1);
        if (request_q[1][0].valid === 1'b1 && enc_line_q !== request_q[1][0].index) slice_align_errors++;
        if (request_q[1][2].valid === 1'b1 && dec_pair_q !== request_q[1][2].index) slice_align_errors++;

        // encoder layer 1, line r against its W1 columns
        if (request_q[1][0].valid === 1'b1) begin
          enc_l1_slice_t slice;
          bit            low;
          bit            high;
          slice = tb_top.u_dut.g_latent.u_enc.wstore_enc_l1_slice;
          low   = 1'b0;
          high  = 1'b0;
          for (int j = 0; j < NUM_HIDDEN; j++) begin
            if (request_q[1][0].index == '0) enc_sum[j] = 0;
            for (int c = 0; c < LINE_PIX; c++)
              enc_sum[j] += longint'($signed(slice.w1.weight[j][c])) * longint'($signed(enc_diff_q[c]));
            if (request_q[1][0].index == LINE_IDX_W'(BLK_DIM - 1)) begin
              longint h;
              h = round_shift(enc_sum[j], int'(slice.shift[j]));
              if (h < 0) low = 1'b1;
              if (h > 255) high = 1'b1;
            end
          end
          if (low) begin
            cg_hidden_clamp.sample(CLAMP_ENC_LOW);
            tally_clamp[CLAMP_ENC_LOW]++;
          end
          if (high) begin
            cg_hidden_clamp.sample(CLAMP_ENC_HIGH);
            tally_clamp[CLAMP_ENC_HIGH]++;
          end
        end

        // decoder layer 1, pair m against its W2 rows
        if (request_q[1][2].valid === 1'b1) begin
          dec_l1_slice_t slice;
          bit            low;
          bit            high;
          slice = tb_top.u_dut.g_latent.u_dec.wstore_dec_l1_slice;
          low   = 1'b0;
          high  = 1'b0;
          for (int j = 0; j < NUM_HIDDEN; j++) begin
            if (request_q[1][2].index == '0) dec_sum[j] = 0;
            for (int i = 0; i < 2; i++)
              dec_sum[j] += longint'($signed(slice.w2.weight[i][j])) * longint'($signed(dec_latent_q[i]));
            if (request_q[1][2].index == LINE_IDX_W'(NUM_PAIRS - 1)) begin
              longint g;
              g = round_shift(dec_sum[j], int'(slice.shift[j]));
              if (g < 0) low = 1'b1;
              if (g > 255) high = 1'b1;
            end
          end
          if (low) begin
            cg_hidden_clamp.sample(CLAMP_DEC_LOW);
            tally_clamp[CLAMP_DEC_LOW]++;
          end
          if (high) begin
            cg_hidden_clamp.sample(CLAMP_DEC_HIGH);
            tally_clamp[CLAMP_DEC_HIGH]++;
          end

          // block norm, the sum of abs(z) over the block's latent pairs
          if (request_q[1][2].index == '0) norm_block_sum = 0;
          for (int i = 0; i < 2; i++) begin
            int z;
            z = int'($signed(dec_latent_q[i]));
            norm_block_sum += (z < 0) ? -z : z;
          end
          if (request_q[1][2].index == LINE_IDX_W'(NUM_PAIRS - 1)
              && bank_limits[request_q[1][2].bank][26:16] != '0) begin
            if (norm_block_sum == int'(bank_limits[request_q[1][2].bank][11:0])) begin
              cg_norm_block_limit.sample(NORM_AT_LIMIT);
              tally_norm_block[NORM_AT_LIMIT]++;
            end else if (norm_block_sum == int'(bank_limits[request_q[1][2].bank][11:0]) + 1) begin
              cg_norm_block_limit.sample(NORM_ONE_ABOVE);
              tally_norm_block[NORM_ONE_ABOVE]++;
            end
          end
        end

        // bank of each port's first request of a block
        for (int p = 0; p < 4; p++) begin
          if (requests[p].valid !== 1'b1) continue;
          if (requests[p].index == '0 && bank_known[p] && requests[p].bank != last_bank[p]) begin
            cg_slice_bank_change.sample(p);
            tally_bank_change[p]++;
          end
          bank_known[p] = 1'b1;
          last_bank[p]  = requests[p].bank;
        end

        request_q[1] = request_q[0];
        foreach (requests[p]) request_q[0][p] = requests[p];
        enc_diff_q   = tb_top.u_dut.g_latent.u_enc.mode_enc_line.diff;
        enc_line_q   = tb_top.u_dut.g_latent.u_enc.mode_enc_line.line;
        dec_latent_q = tb_top.u_dut.g_latent.u_dec.enc_dec_pair.latent;
        dec_pair_q   = tb_top.u_dut.g_latent.u_dec.enc_dec_pair.pair;
      end
    end

    final begin
      if ($test$plusargs("cover_report"))
        $display("cover slice reads %0d, met another line or pair %0d", slice_reads, slice_align_errors);
      if (slice_align_errors != 0)
        $error("cover: %0d slice reads met a line or latent pair other than the one requested", slice_align_errors);
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================
  // The cover properties are counted here as well, so that a simulator
  // without a coverage database can print them.
  final begin
    if (order_errors != 0)
      $error("cover: %0d coder headers did not match a captured decision", order_errors);
    if ($test$plusargs("cover_report")) begin
      $display("cover cp_mode_cause %0.1f %%", cg_mode_cause.get_coverage());
      $display("cover cp_rate_level %0.1f %%", cg_rate_level.get_coverage());
      $display("cover cp_log_code %0.1f %%", cg_log_code.get_coverage());
      $display("cover cp_irq_bit %0.1f %%", cg_irq_bit.get_coverage());
      $display("cover cp_roi_change %0.1f %%", cg_roi_change.get_coverage());
      $display("cover cp_latent_e %0.1f %%", cg_latent_e.get_coverage());
      $display("cover cp_mode_cause pairs %p", tally_pair);
      $display("cover cp_rate_level reached %p left %p", tally_reached, tally_left);
      $display("cover cp_log_code codes %p", tally_log);
      $display("cover cp_irq_bit bits %p", tally_irq);
      $display("cover cp_roi_change transitions %p", tally_roi);
      $display("cover cp_latent_e e %p", tally_e);
      $display("cover cp_ref_double_skip %0d", count_ref_double_skip);
      $display("cover cp_swap_last_cycle %0d", count_swap_last_cycle);
      $display("cover cp_swap_last_cycle_upset %0d", count_swap_last_cycle_upset);
      $display("cover cp_noise_intra_backpressure %0d", count_noise_intra_backpressure);
      $display("cover cp_crc_then_missing_trailer %0d", count_crc_then_missing_trailer);
      $display("cover cp_reset_mid_frame %0d", count_reset_mid_frame);
      $display("cover cp_reset_first_access %0d", count_reset_first_access);
      $display("cover cp_latent_rejected_bound %0d", count_latent_rejected_bound);
      $display("cover cp_latent_rejected_cost %0d", count_latent_rejected_cost);
      $display("cover cp_latent_veto %0d", count_latent_veto);
      $display("cover cp_hidden_clamp %0.1f %%", cg_hidden_clamp.get_coverage());
      $display("cover cp_hidden_clamp clamps %p", tally_clamp);
      $display("cover cp_slice_bank_change %0.1f %%", cg_slice_bank_change.get_coverage());
      $display("cover cp_slice_bank_change ports %p", tally_bank_change);
      $display("cover cp_norm_frame outcomes %p", tally_norm_frame);
      $display("cover cp_norm_block_limit relations %p", tally_norm_block);
      $display("cover cp_norm_exclusion exclusions %p", tally_norm_exclusion);
      $display("cover cp_norm_latch_held %0d", count_norm_latch_held);
    end
  end

endmodule

bind tb_top tb_cover #(
    .LATENT  (LATENT),
    .RAD_HARD(RAD_HARD)
) u_cover ();
