// ============================================================================
// tb_tests_monitor.svh : error containment, watchdog and monitor
// ============================================================================

// ----------------------------------------------------------------------------
// Coder FIFO upsets
// ----------------------------------------------------------------------------
// The watcher serves its targets in order. A target is the first block of
// its frame and slice, at or right of its column, that is not SKIP. Line
// CF_UPSET_LINE of it is upset in the coder FIFO RAM at the falling edge
// after the line is written, before the coder can read it, and the model is
// told of the block. Line 1 holds values 8 to 15 in every mode with values,
// latents included. The first bit is the sign of value 9, so an
// uncorrectable line always carries a value outside its mode's range.
localparam int CF_UPSET_LINE = 1;
localparam int CF_FIRST_BIT  = 21;
localparam int CF_SECOND_BIT = 40;

typedef struct {
  int frame_number;
  int slice;
  int first_col;
} cf_target_t;

cf_target_t cf_targets[$];
int         cf_mode        = -1;    // mode the target must have, -1 any but SKIP
int         cf_flips       = 0;
bit         cf_tracking    = 1'b0;
int         cf_line        = 0;
int         cf_pending     = -1;
cf_target_t cf_current;
int         cf_hit_slices[$];
int         cf_hit_cols[$];

task automatic cf_arm(input int frame_number, input int slice, input int first_col, input int flips);
  /* verilator no_inline_task */
  cf_target_t target;
  target.frame_number = frame_number;
  target.slice        = slice;
  target.first_col    = first_col;
  cf_flips            = flips;
  cf_targets.push_back(target);
endtask

function automatic bit cf_header_matches(input cf_target_t target);
  return u_dut.mode_bcode_hdr.kind == pag_pkg::REC_BLOCK && u_dut.mode_bcode_hdr.mode != pag_pkg::MODE_SKIP &&
         (cf_mode < 0 || int'(u_dut.mode_bcode_hdr.mode) == cf_mode) &&
         int'(u_dut.mode_bcode_hdr.brow) == target.slice &&
         int'(u_dut.mode_bcode_hdr.bcol) >= target.first_col &&
         int'(u_dut.seq_core_desc[u_dut.mode_bcode_hdr.tag].frame_number) == target.frame_number;
endfunction

always @(posedge clk) begin
  if (cf_targets.size() > 0 && u_dut.mode_bcode_hdr_valid === 1'b1) begin
    cf_tracking = 1'b0;
    if (cf_header_matches(cf_targets[0])) begin
      cf_current  = cf_targets.pop_front();
      cf_tracking = 1'b1;
      cf_line     = 0;
      cf_hit_slices.push_back(cf_current.slice);
      cf_hit_cols.push_back(int'(u_dut.mode_bcode_hdr.bcol));
      if (cf_flips >= 2 || !RAD_HARD)
        pm_note_cf_ded(cf_current.frame_number, cf_current.slice, int'(u_dut.mode_bcode_hdr.bcol));
    end
  end
  if (cf_tracking && u_dut.mode_bcode_line_valid === 1'b1) begin
    if (cf_line == CF_UPSET_LINE) begin
      cf_pending  = int'(u_dut.u_bcode.u_fifo.u_line_ram.waddr_i);
      cf_tracking = 1'b0;
    end
    cf_line++;
  end
end

always @(negedge clk) begin
  if (cf_pending >= 0) begin
    u_dut.u_bcode.u_fifo.u_line_ram.mem[cf_pending][CF_FIRST_BIT] =
        ~u_dut.u_bcode.u_fifo.u_line_ram.mem[cf_pending][CF_FIRST_BIT];
    if (cf_flips >= 2)
      u_dut.u_bcode.u_fifo.u_line_ram.mem[cf_pending][CF_SECOND_BIT] =
          ~u_dut.u_bcode.u_fifo.u_line_ram.mem[cf_pending][CF_SECOND_BIT];
    $display("coder FIFO word %0d upset in %0d bits: frame %0d slice %0d block %0d line %0d", cf_pending,
             cf_flips, cf_current.frame_number, cf_current.slice, cf_hit_cols[$], CF_UPSET_LINE);
    cf_pending = -1;
  end
end

// Frame 0 runs clean, frame 1 carries the upsets and drains alone, so the
// log names it, and frames 2 and 3 follow.
task automatic cf_upset_run(input int flips, input int targets, output int unsigned words[$]);
  setup(64, 64);
  u_sink.recorded.delete();
  u_sink.record = 1'b1;
  cf_targets.delete();
  cf_hit_slices.delete();
  cf_hit_cols.delete();
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  drain(1);
  if (targets > 0) cf_arm(1, 3, 2, flips);
  if (targets > 1) cf_arm(1, 5, 7, flips);
  if (targets > 2) cf_arm(1, 7, 7, flips);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 1, 64, 64));
  drain(2);
  check_value("coder FIFO upsets made", cf_hit_cols.size(), targets);
  cf_targets.delete();
  send_workload(PM_WL_BEAMLINE, 2, 2, 64, 64);
  drain(4);
  report_stats();
  check_clean_run(4);
  u_sink.record = 1'b0;
  words = u_sink.recorded;
endtask

// ----------------------------------------------------------------------------
// err_cf_double
// ----------------------------------------------------------------------------
// Uncorrectable: two bits under SECDED, one under parity, in a block of
// slice 3, in the last block of slice 5 and in the last block of frame 1.
// Only those blocks may differ in the stream, and slices 3, 5 and 7 of
// frame 2 owe their INTRA refresh, after which the model knows every pixel
// again.
task automatic test_err_cf_double();
  int unsigned words[$];
  cf_upset_run(RAD_HARD ? 2 : 1, 3, words);
  check_value("decoder pixels unknown after the refresh", model_stat(PM_STAT_UNKNOWN_PIXELS), 0);
  counter_check(C_CF_UNCORRECTABLE, 3);
  counter_check(C_CF_CORRECTED, 0);
  error_counters_zero();
  // forced: frame 0 all, the refresh row of each frame, rows 3, 5 and 7
  // again in frame 2
  counter_check(C_FORCED_INTRA_BLOCKS, 64 + 3 * 8 + 3 * 8);
  log_count_check(3);
  foreach (cf_hit_cols[n]) begin
    log_check(n, LOG_CF_UNCORR, cf_hit_slices[n] | (cf_hit_cols[n] << 5) | ((1 << CF_UPSET_LINE) << 10), 1);
  end
  irq_status_check(7'h02);
  check(irq === 1'b1, "irq low with IRQ_STATUS.MEM_UNCORRECTABLE set and enabled");
  reg_write(A_IRQ_MASK, 32'h7D);
  wait_cycles(2);
  check(irq === 1'b0, "irq high with IRQ_STATUS.MEM_UNCORRECTABLE masked");
  reg_write(A_IRQ_MASK, 32'h02);
  wait_cycles(2);
  check(irq === 1'b1, "irq low with IRQ_STATUS.MEM_UNCORRECTABLE enabled alone");
endtask

// ----------------------------------------------------------------------------
// err_cf_single
// ----------------------------------------------------------------------------
// The same stimulus twice from reset, the second time with one bit of the
// line upset. The packets of both runs must be identical.
task automatic test_err_cf_single();
  int unsigned clean[$];
  int unsigned upset[$];
  if (!RAD_HARD) begin
    fail("single-bit correction needs the RAD_HARD=1 build");
    return;
  end
  cf_upset_run(1, 0, clean);
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches in the run without upsets", pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end
  counter_check(C_CF_CORRECTED, 0);

  cf_upset_run(1, 1, upset);
  counter_check(C_CF_CORRECTED, 1);
  counter_check(C_CF_UNCORRECTABLE, 0);
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h40);
  check(irq === 1'b0, "irq high with only IRQ_STATUS.SEU_CORRECTED set, which the reset mask leaves out");
  reg_write(A_IRQ_MASK, 32'h40);
  wait_cycles(2);
  check(irq === 1'b1, "irq low with IRQ_STATUS.SEU_CORRECTED set and enabled");
  check(clean.size() > 0, "no packet words were recorded");
  check_value("packet words with the upset against without", upset.size(), clean.size());
  foreach (clean[i]) begin
    if (i >= upset.size()) break;
    if (upset[i] != clean[i]) begin
      fail($sformatf("packet word %0d is %08h with the upset, %08h without", i, upset[i], clean[i]));
      break;
    end
  end
endtask

// ----------------------------------------------------------------------------
// Coder FIFO report under backlog
// ----------------------------------------------------------------------------
// Counts the records issued by the sequencer after a watched block and
// before the coder's refresh report for the block's row. The specification
// allows at most ten.
int     owe_frame        = -1;
int     owe_brow         = 0;
int     owe_bcol         = 0;
bit     owe_counting     = 1'b0;
int     owe_records      = -1;
longint owe_report_cycle = -1;

task automatic owe_watch(input int frame_number, input int brow, input int bcol);
  /* verilator no_inline_task */
  owe_brow         = brow;
  owe_bcol         = bcol;
  owe_counting     = 1'b0;
  owe_records      = -1;
  owe_report_cycle = -1;
  owe_frame        = frame_number;
endtask

always @(posedge clk) begin
  if (owe_frame >= 0 && owe_report_cycle < 0) begin
    if (owe_counting && u_dut.bcode_seq_owe.valid === 1'b1 && int'(u_dut.bcode_seq_owe.brow) == owe_brow) begin
      owe_report_cycle = cycle;
      owe_counting     = 1'b0;
    end
    if (u_dut.seq_core_rec.valid === 1'b1) begin
      if (owe_counting) begin
        owe_records++;
      end else if (owe_records < 0 && u_dut.seq_core_rec.kind == pag_pkg::REC_BLOCK &&
                   int'(u_dut.seq_core_rec.brow) == owe_brow && int'(u_dut.seq_core_rec.bcol) == owe_bcol &&
                   int'(u_dut.seq_core_desc[u_dut.seq_core_rec.tag].frame_number) == owe_frame) begin
        owe_counting = 1'b1;
        owe_records  = 0;
      end
    end
  end
end

// Rate control off, so that a full output buffer leaves every slice at
// level 0
task automatic setup_no_rate_control(input int width, input int height);
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  reg_write(A_SH_RC_T12, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T34, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T56, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T7, 32'h0000_0FFF);
  set_roi(width, height);
endtask

// Noise frames behind a held link until the input stalls, so the output
// buffer and the coder FIFO are full. The link then runs at 30 percent,
// which keeps the coder slower than the sequencer. The failing block is in
// a frame not yet accepted at the stall, moved on by one while the next
// frame's refresh row would be the failing row anyway.
task automatic cf_backlog_run(input int width, input int height, input int slice, input int col,
                              input int frames, output int target);
  int hb;
  int still;
  hb = height / 8;
  setup_no_rate_control(width, height);
  cf_targets.delete();
  cf_hit_slices.delete();
  cf_hit_cols.delete();
  cf_mode     = -1;
  owe_frame   = -1;
  u_sink.mode = READY_HOLD;
  fork
    send_workload(PM_WL_NOISE, 0, frames, width, height);
  join_none
  still = 0;
  while (still < 200 && headers_accepted < frames) begin
    next_cycle();
    if (s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1) still++;
    else still = 0;
  end
  target = int'(headers_accepted) + 2;
  if (hb > 1 && (target + 1) % hb == slice) target++;
  check(still >= 200, $sformatf("the input did not stall behind the held link in %0d frames", frames));
  check(target < frames - 2, $sformatf("failing frame %0d leaves too few of %0d frames", target, frames));
  $display("input stalled after %0d headers, failing block in frame %0d slice %0d column %0d",
           headers_accepted, target, slice, col);
  cf_arm(target, slice, col, RAD_HARD ? 2 : 1);
  owe_watch(target, slice, col);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 30;
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(frames);
  report_stats();
  check_clean_run(frames);
  check_value("coder FIFO upsets made", cf_hit_cols.size(), 1);
  check_value("coder FIFO upset column", cf_hit_cols.size() > 0 ? cf_hit_cols[0] : -1, col);
  check_value("decoder pixels unknown after the refresh", model_stat(PM_STAT_UNKNOWN_PIXELS), 0);
  check_value("degraded slices", model_stat(PM_STAT_DEGRADED), 0);
  $display("records issued after the failing block before its report: %0d, report at cycle %0d", owe_records,
           owe_report_cycle);
  check(owe_report_cycle >= 0, "no refresh report for the failing block's row");
  check(owe_records <= CODER_CREDIT,
        $sformatf("%0d records issued between the failing block and its report, at most %0d allowed", owe_records,
                  CODER_CREDIT));
  counter_check(C_CF_UNCORRECTABLE, 1);
  counter_check(C_CF_CORRECTED, 0);
  error_counters_zero();

  // the entry's frame number is the last header accepted, which the backlog
  // leaves open
  log_count_check(1);
  begin
    bit [31:0] word0;
    reg_read(A_LOG, word0);
    check_value("log entry 0 word 0", word0,
                (LOG_CF_UNCORR << 24) | slice | (col << 5) | ((1 << CF_UPSET_LINE) << 10));
  end
  irq_status_check(7'h02);
endtask

// ----------------------------------------------------------------------------
// err_cf_double_bound
// ----------------------------------------------------------------------------
// ROI of one block column and ten block rows, the smallest whose frames
// start without waiting for the coder to drain (section 8.3), so the
// refresh in the next frame rests on the credit bound alone. Eleven records
// follow a block there before its row comes again: the rest of its frame,
// the end record, the next header and the rows above it. The coder FIFO is
// held full, so nine records wait behind the failing block when the coder
// reaches it and the report comes as late as the credit allows. The model
// expects the owed flag on the row in the next frame.
task automatic test_err_cf_double_bound();
  int target;
  cf_backlog_run(8, 80, 3, 0, 40, target);
  check(owe_records >= CODER_CREDIT - 1,
        $sformatf("%0d records issued after the failing block before its report, so the coder FIFO was not full",
                  owe_records));
  // forced: frame 0 all, each refresh row, row 3 of the next frame
  counter_check(C_FORCED_INTRA_BLOCKS, 10 + 39 + 1);
endtask

// ----------------------------------------------------------------------------
// err_cf_double_small_roi
// ----------------------------------------------------------------------------
// The same backlog on ROIs of fewer than ten block rows, where the row
// must still be refreshed in the next frame that delivers it (sections 8.3
// and 11). At 24 x 16 the failing block is the last of row 0, and the next
// frame's refresh row is row 1. At 8 x 8 the single row is the refresh row
// of every frame.
task automatic test_err_cf_double_small_roi();
  int target;
  cf_backlog_run(24, 16, 0, 2, 40, target);
  counter_check(C_FORCED_INTRA_BLOCKS, 6 + 39 * 3 + 3);
  cf_backlog_run(8, 8, 0, 0, 120, target);
  counter_check(C_FORCED_INTRA_BLOCKS, 120);
endtask

// ----------------------------------------------------------------------------
// err_cf_double_latent
// ----------------------------------------------------------------------------
// A flat step of 7 codes LATENT. Line 1 of a LATENT block in slice 3 of
// frame 1 is made uncorrectable, so latents 8 to 15 leave clamped to -128
// to +127 and slice 3 of frame 2 owes its INTRA refresh.
task automatic test_err_cf_double_latent();
  if (!LATENT) fail("a LATENT block needs the LATENT=1 build");
  setup(64, 64);
  cf_targets.delete();
  cf_hit_slices.delete();
  cf_hit_cols.delete();
  cf_mode = int'(pag_pkg::MODE_LATENT);
  u_source.send_frame(flat_frame(40, 64, 64));
  drain(1);
  cf_arm(1, 3, 2, RAD_HARD ? 2 : 1);
  u_source.send_frame(flat_frame(47, 64, 64));
  drain(2);
  check_value("coder FIFO upsets made in LATENT blocks", cf_hit_cols.size(), 1);
  cf_targets.delete();
  cf_mode = -1;
  u_source.send_frame(flat_frame(40, 64, 64));
  u_source.send_frame(flat_frame(47, 64, 64));
  drain(4);
  report_stats();
  check_clean_run(4);
  check(model_stat(PM_STAT_BLK_LATENT) > 0, "no LATENT block in the stream");
  check_value("decoder pixels unknown after the refresh", model_stat(PM_STAT_UNKNOWN_PIXELS), 0);
  counter_check(C_CF_UNCORRECTABLE, 1);
  counter_check(C_CF_CORRECTED, 0);
  error_counters_zero();
  // forced: frame 0 all, the refresh row of each frame, row 3 again in frame 2
  counter_check(C_FORCED_INTRA_BLOCKS, 64 + 3 * 8 + 8);
  log_count_check(1);
  if (cf_hit_cols.size() > 0)
    log_check(0, LOG_CF_UNCORR, cf_hit_slices[0] | (cf_hit_cols[0] << 5) | ((1 << CF_UPSET_LINE) << 10), 1);
  irq_status_check(7'h02);
endtask

// ----------------------------------------------------------------------------
// Core stall
// ----------------------------------------------------------------------------
// The coder's credit to the sequencer is forced low, so no record is
// admitted while the input waits. The run of such cycles is counted here as
// the watchdog counts it: a cycle with the link not ready holds the run.
localparam int WDOG_TEST_LIMIT = 400;
localparam int WDOG_LATENCY    = 4;    // expiry to irq, registered stages

bit     stall_forced     = 1'b0;
int     stall_limit      = 0;
longint stall_run        = 0;
longint stall_reached    = -1;  // edge at which the run reached the limit
longint irq_rise         = -1;
bit     irq_last         = 1'b0;

always @(posedge clk) begin
  if (stall_forced && s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0) begin
    if (m_axis_tready === 1'b1) stall_run++;
    if (stall_run == stall_limit && stall_reached < 0) stall_reached = cycle;
  end else begin
    stall_run = 0;
  end
  if (stall_forced && irq === 1'b1 && !irq_last && irq_rise < 0) irq_rise = cycle;
  irq_last = (irq === 1'b1);
end

// The coder's own checker compares the credit it sees with its FIFO count,
// so it is off while the net is forced. A simulator may take it for every
// checker.
task automatic stall_core(input int limit);
  stall_limit   = limit;
  stall_run     = 0;
  stall_reached = -1;
  irq_rise      = -1;
  $assertoff(0, u_dut.u_bcode.u_assert);
  force u_dut.bcode_seq_credit = 1'b0;
  stall_forced = 1'b1;
endtask

task automatic release_core();
  release u_dut.bcode_seq_credit;
  next_cycle();
  $asserton(0, u_dut.u_bcode.u_assert);
  stall_forced = 1'b0;
endtask

// Waits for irq after the stall has lasted the limit, and checks that it
// rose only then.
task automatic wait_expiry(input int limit);
  /* verilator no_inline_task */
  int waited;
  waited = 0;
  while (irq_rise < 0 && waited < 20 * limit) begin
    next_cycle();
    waited++;
  end
  if (irq_rise < 0) begin
    fail($sformatf("irq did not rise within %0d cycles of the core stall", 20 * limit));
  end else if (stall_reached < 0) begin
    fail($sformatf("irq rose at cycle %0d before the stall lasted %0d cycles (run %0d)",
                   irq_rise, limit, stall_run));
  end else begin
    $display("stall reached %0d cycles at cycle %0d, irq rose at cycle %0d", limit, stall_reached, irq_rise);
    if (irq_rise - stall_reached > WDOG_LATENCY)
      fail($sformatf("irq rose %0d cycles after the stall reached WDOG_LIMIT, expected at most %0d",
                     irq_rise - stall_reached, WDOG_LATENCY));
  end
endtask

// A restart started by the watchdog is seen by the model where a software
// restart would be. The input is stalled from the expiry on, so no beat is
// accepted between the two.
task automatic note_watchdog_restart();
  pm_in_restart();
  restarts_written++;
  restart_beats            = input_beats;
  restart_cycle            = cycle;
  first_beat_after_restart = -1;
  frame_open               = 1'b0;
endtask

// Polls COMMAND until the restart in progress completes
task automatic wait_restart_done();
  /* verilator no_inline_task */
  bit [31:0] value;
  int        polls;
  polls = 0;
  do begin
    reg_read(A_COMMAND, value);
    polls++;
  end while (value[0] && polls < 5000);
  check(!value[0], "the restart did not complete in 5000 polls after the stall was released");
endtask

// Beats of the cut frame after the restart up to the next header
function automatic longint beats_dropped_after_restart();
  foreach (header_beats[i]) if (header_beats[i] >= restart_beats) return header_beats[i] - restart_beats;
  return -1;
endfunction

// Frame 0 runs clean. The credit is forced low in frame 1 once slice 1 has
// arrived, so frame 1 is started and only its abort can end a restart. With
// disabled_first, the same stall is first held with WDOG_LIMIT at 0 and
// released, and the limit is written once records flow again.
task automatic watchdog_start(input bit restart_enable, input bit disabled_first, output int frames);
  frames = 4;
  setup(64, 64);
  reg_write(A_WDOG_LIMIT, disabled_first ? 32'h0 : 32'(WDOG_TEST_LIMIT));
  reg_write(A_CTRL, 32'(restart_enable));
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  drain(1);
  reg_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clean frame");
  fork
    send_workload(PM_WL_BEAMLINE, 1, frames - 1, 64, 64);
  join_none
  wait (headers_accepted >= 2 && u_source.frame_row >= 16);
  next_cycle();

  if (disabled_first) begin
    stall_core(WDOG_TEST_LIMIT);
    wait_cycles(3 * WDOG_TEST_LIMIT);
    check(stall_reached >= 0, "the core stall with WDOG_LIMIT at 0 did not last the test limit");
    check(irq_rise < 0, "irq rose in a core stall with WDOG_LIMIT at 0");
    counter_check(C_WATCHDOG_EXPIRIES, 0);
    release_core();
    wait (u_source.frame_row >= 32);
    reg_write(A_WDOG_LIMIT, 32'(WDOG_TEST_LIMIT));
    next_cycle();
  end

  stall_core(WDOG_TEST_LIMIT);
  wait_expiry(WDOG_TEST_LIMIT);
endtask

task automatic watchdog_finish(input int frames, input int expiries = 1);
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain();
  report_stats();
  check_frames_decoded(frames);
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 1);
  check_value("frames skipped by the model", model_stat(PM_STAT_FRAMES_SKIPPED), 0);
  counter_check(C_FRAMES_IN, frames);
  counter_check(C_FRAMES_OUT, frames);
  counter_check(C_PACKETS, u_sink.packets);
  counter_check(C_RESTARTS, 1);
  counter_check(C_WATCHDOG_EXPIRIES, expiries);
  counter_check(C_DROPPED_BEATS, beats_dropped_after_restart());
  check_sequence(0);
  error_counters_zero((32'(1) << C_DROPPED_BEATS) | (32'(1) << C_RESTARTS) |
                      (32'(1) << C_WATCHDOG_EXPIRIES) | (32'(1) << C_TRUNCATED_FRAMES) |
                      (32'(1) << C_MISSING_ROWS) | (32'(1) << C_MISSING_SLICES));
  reg_check(A_STATUS, 32'h0, "STATUS.restart in progress at the end", 32'h4);
endtask

// ----------------------------------------------------------------------------
// watchdog_restart
// ----------------------------------------------------------------------------
// CTRL.WDOG_RESTART_EN is set. A stall with WDOG_LIMIT at 0 raises nothing,
// and the expiry of the next stall starts a restart. The restart cannot end
// while the credit is held low, because the aborted frame's remaining blocks
// still have to be issued, and ends by itself once the credit is released.
task automatic test_watchdog_restart();
  int frames;
  watchdog_start(1'b1, 1'b1, frames);
  note_watchdog_restart();

  counter_check(C_WATCHDOG_EXPIRIES, 1);
  counter_check(C_RESTARTS, 0);
  log_count_check(1);
  log_check(0, LOG_WATCHDOG, 0, 1);
  irq_status_check(7'h04);
  reg_check(A_STATUS, 32'h4, "STATUS.restart in progress after the expiry", 32'h4);
  reg_check(A_COMMAND, 32'h1, "COMMAND.RESTART after the expiry", 32'h1);

  // still held: the restart waits for the aborted frame, and a software
  // restart written meanwhile adds nothing
  wait_cycles(WDOG_TEST_LIMIT / 2);
  check(s_axis_tready === 1'b0, "input open while the restart waits for the stalled core");
  counter_check(C_RESTARTS, 0);
  counter_check(C_WATCHDOG_EXPIRIES, 1);
  reg_write(A_COMMAND, 32'h1);
  wait_cycles(20);
  counter_check(C_RESTARTS, 0);

  release_core();
  wait_restart_done();
  counter_check(C_RESTARTS, 1);
  log_count_check(2);
  log_check(1, LOG_RESTART, 1, 1, 24'h00_0001);
  irq_status_check(7'h24);
  check(irq === 1'b1, "irq low with IRQ_STATUS.WATCHDOG set and enabled");

  watchdog_finish(frames);
  log_count_check(2);
  irq_status_check(7'h24);
endtask

// ----------------------------------------------------------------------------
// watchdog_hold
// ----------------------------------------------------------------------------
// CTRL.WDOG_RESTART_EN is clear: the stall is held for three times the
// limit after the expiry and nothing restarts. The count is not cleared by
// its own expiry, so the watchdog expires once. A software restart written
// with the core still stalled ends once the stall is released.
task automatic test_watchdog_hold();
  int        frames;
  longint    expiries;
  bit [31:0] status;
  watchdog_start(1'b0, 1'b0, frames);

  counter_check(C_WATCHDOG_EXPIRIES, 1);
  log_count_check(1);
  log_check(0, LOG_WATCHDOG, 0, 1);
  irq_status_check(7'h04);

  wait_cycles(3 * WDOG_TEST_LIMIT);
  check(irq === 1'b1, "irq fell while the alarm was held");
  check(s_axis_tready === 1'b0, "input open with the core stalled");
  counter_check(C_RESTARTS, 0);
  irq_status_check(7'h04);
  reg_check(A_STATUS, 32'h0, "STATUS.restart in progress with restart on expiry disabled", 32'h4);
  reg_check(A_COMMAND, 32'h0, "COMMAND.RESTART with restart on expiry disabled");

  // the later checks take the entries that were logged, so a repeated
  // expiry fails here only
  read_counter(C_WATCHDOG_EXPIRIES, expiries);
  check_value("WATCHDOG_EXPIRIES with the stall held for three times the limit", expiries, 1);
  reg_read(A_LOG_STATUS, status);
  check_value("log entries with the stall held for three times the limit", status[4:0], 1);
  for (int n = 1; n < int'(status[4:0]); n++) log_check(n, LOG_WATCHDOG, 0, 1);

  reg_write(A_COMMAND, 32'h1);
  wait_cycles(50);
  reg_check(A_COMMAND, 32'h1, "COMMAND.RESTART while the core is stalled", 32'h1);
  counter_check(C_RESTARTS, 0);
  reg_read(A_LOG_STATUS, status);

  release_core();
  wait_restart_done();
  counter_check(C_RESTARTS, 1);
  log_count_check(int'(status[4:0]) + 1);
  log_check(int'(status[4:0]), LOG_RESTART, 0, 1, 24'h00_0001);
  irq_status_check(7'h24);

  watchdog_finish(frames, int'(expiries) > 0 ? int'(expiries) : 1);
  log_count_check(int'(status[4:0]) + 1);
  irq_status_check(7'h24);
endtask

// ----------------------------------------------------------------------------
// watchdog_link_held
// ----------------------------------------------------------------------------
// The link is held while a full-ROI INTRA frame fills the output buffer, so
// the core and then the input stall. The watchdog holds its count while the
// link is not ready, so it must not expire however long the input waits.
task automatic test_watchdog_link_held();
  int run;
  int waited;
  setup();
  reg_write(A_WDOG_LIMIT, 32'(WDOG_TEST_LIMIT));
  u_sink.mode = READY_HOLD;
  fork
    u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 256, 256));
  join_none
  run    = 0;
  waited = 0;
  while (run < 3 * WDOG_TEST_LIMIT && waited < 40_000) begin
    next_cycle();
    waited++;
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0 && m_axis_tready === 1'b0) run++;
    else run = 0;
  end
  check(run >= 3 * WDOG_TEST_LIMIT,
        $sformatf("the input did not stall for %0d cycles behind the held link", 3 * WDOG_TEST_LIMIT));
  check(irq === 1'b0, "irq high with the input stalled behind the held link");
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  log_count_check(0);

  u_sink.mode = READY_ALWAYS;
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(1);
  report_stats();
  check_clean_run(1);
  error_counters_zero();
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  irq_status_check(7'h00);
endtask

// ----------------------------------------------------------------------------
// reg_parity_once
// ----------------------------------------------------------------------------
// WDOG_LIMIT is written only by software. Its single copy and its parity
// flop exist in the RAD_HARD=0 build only, so the flip runs in a generate
// branch started by an event and the RAD_HARD=1 image still elaborates.
localparam int PARITY_UPSET_BIT = 4;

event parity_upset;
bit   parity_upset_on_parity = 1'b0;  // flip the parity flop, not the data
int   parity_upsets          = 0;

if (!RAD_HARD) begin : g_parity_upset
  always @(parity_upset) begin
    if (parity_upset_on_parity) begin
      u_dut.u_wstore.u_cfg.u_wdog_limit.g_parity.parity_q = ~u_dut.u_wstore.u_cfg.u_wdog_limit.g_parity.parity_q;
    end else begin
      u_dut.u_wstore.u_cfg.u_wdog_limit.g_parity.copy0_q[PARITY_UPSET_BIT] =
          ~u_dut.u_wstore.u_cfg.u_wdog_limit.g_parity.copy0_q[PARITY_UPSET_BIT];
    end
    parity_upsets++;
  end
end

// One flip: one count, one log entry, IRQ bit 1 and irq, and no more of them
// while the register keeps the error. The register holds the flipped value
// until it is written.
task automatic parity_flip_check(input bit on_parity, input int flips);
  parity_upset_on_parity = on_parity;
  -> parity_upset;
  wait_cycles(100);
  check_value("register upsets deposited", parity_upsets, flips);
  reg_check(A_WDOG_LIMIT, on_parity ? 32'h0001_0000 : 32'h0001_0000 ^ (32'(1) << PARITY_UPSET_BIT),
            "WDOG_LIMIT holding the flip");
  counter_check(C_TMR_CORRECTIONS, flips);
  log_count_check(flips);
  log_check(flips - 1, LOG_REG_PARITY, 0, 1);
  irq_status_check(7'h02);
  check(irq === 1'b1, "irq low with IRQ_STATUS.MEM_UNCORRECTABLE set and enabled");
  wait_cycles(300);
  counter_check(C_TMR_CORRECTIONS, flips);
  log_count_check(flips);

  // the rewrite clears the error, so nothing more is reported
  reg_write(A_WDOG_LIMIT, 32'h0001_0000);
  reg_write(A_IRQ_STATUS, 32'h02);
  wait_cycles(300);
  counter_check(C_TMR_CORRECTIONS, flips);
  log_count_check(flips);
  irq_status_check(7'h00);
  check(irq === 1'b0, "irq high after the register was rewritten and IRQ_STATUS cleared");
endtask

task automatic test_reg_parity_once();
  if (RAD_HARD) begin
    fail("the register parity test needs the RAD_HARD=0 build");
    return;
  end
  setup(64, 64);
  send_workload(PM_WL_BEAMLINE, 0, 2, 64, 64);
  drain(2);
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);

  parity_flip_check(1'b0, 1);
  parity_flip_check(1'b1, 2);
  reg_check(A_WDOG_LIMIT, 32'h0001_0000, "WDOG_LIMIT after the rewrites");

  // coding goes on untouched
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 2, 64, 64));
  drain(3);
  report_stats();
  check_clean_run(3);
  counter_check(C_TMR_CORRECTIONS, 2);
  error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  log_count_check(2);
endtask

// ----------------------------------------------------------------------------
// weight_parity_bound
// ----------------------------------------------------------------------------
// Bit 3 of W1[0][21] (SH_W1 word 5, byte 1) in the active
// bank of the RAD_HARD=0 build. The default 64 becomes 72, so a flat step of
// 7 still passes the bound on chip while a receiver that decodes with the
// true weights rebuilds pixel 21 one lower.
localparam int WEIGHT_UPSET_WORD = 5;
localparam int WEIGHT_UPSET_BYTE = 1;
localparam int WEIGHT_UPSET_BIT  = 3;

event weight_upset;
int   weight_upset_bank = 0;
int   weight_upsets     = 0;

if (!RAD_HARD && LATENT) begin : g_weight_upset
  always @(weight_upset) begin
    if (weight_upset_bank == 0) begin
      u_dut.u_wstore.g_bank[0].u_bank.g_parity.g_word[WEIGHT_UPSET_WORD].copy0_q[8*WEIGHT_UPSET_BYTE+WEIGHT_UPSET_BIT] =
          ~u_dut.u_wstore.g_bank[0].u_bank.g_parity.g_word[WEIGHT_UPSET_WORD].copy0_q[8*WEIGHT_UPSET_BYTE+WEIGHT_UPSET_BIT];
    end else begin
      u_dut.u_wstore.g_bank[1].u_bank.g_parity.g_word[WEIGHT_UPSET_WORD].copy0_q[8*WEIGHT_UPSET_BYTE+WEIGHT_UPSET_BIT] =
          ~u_dut.u_wstore.g_bank[1].u_bank.g_parity.g_word[WEIGHT_UPSET_WORD].copy0_q[8*WEIGHT_UPSET_BYTE+WEIGHT_UPSET_BIT];
    end
    weight_upsets++;
  end
end

// Flat frames alternate between 40 and 47, so every block outside the
// refresh row codes LATENT. The flip lands in the middle of frame 3, and
// from frame 3 + H + 1 on (H the ROI height in block rows) the receiver's
// picture must equal the on-chip reference at every pixel. The model takes
// LATENT blocks of the flipped set as unknown and expects no LATENT block
// from that bank after the flip.
localparam int WP_FLIP_FRAME = 3;

task automatic test_weight_parity_bound();
  wset_t     set_x;
  bit [31:0] value;
  int        height_blocks;
  int        frames;
  longint    unknown[$];
  if (RAD_HARD) begin
    fail("the weight parity test needs the RAD_HARD=0 build");
    return;
  end
  height_blocks = 4;
  frames        = WP_FLIP_FRAME + height_blocks + 3;
  latent_setup(32, 8 * height_blocks, 1);
  renamed_default_set(8'h21, set_x);
  load_shadow_set(set_x, "set X");
  request_swap();
  u_source.send_frame(flat_frame(40, 32, 8 * height_blocks));
  drain(1);
  check_active_set(set_x, "set X");
  reg_read(A_STATUS, value);
  weight_upset_bank = int'(value[0]);

  fork
    for (int n = 1; n < frames; n++) u_source.send_frame(flat_frame((n % 2 == 1) ? 47 : 40, 32, 8 * height_blocks));
    begin
      wait (headers_accepted >= WP_FLIP_FRAME + 1 && u_source.frame_row >= 4 * height_blocks);
      @(negedge clk);
      -> weight_upset;
      pm_note_weight_upset(8'h21, WP_FLIP_FRAME);
      $display("W1[0][%0d] in bank %0d flipped at bit %0d in frame %0d, cycle %0d",
               4 * (WEIGHT_UPSET_WORD % 16) + WEIGHT_UPSET_BYTE, weight_upset_bank, WEIGHT_UPSET_BIT,
               WP_FLIP_FRAME, cycle);
    end
  join
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(frames);
  #1;
  report_stats();
  latent_report();
  check_value("weight upsets deposited", weight_upsets, 1);
  check_clean_run(frames);
  for (int n = 0; n < frames; n++) unknown.push_back(pm_frame_unknown(n));
  $display("pixels that may differ from the on-chip reference after frames 0 to %0d: %p", frames - 1, unknown);
  foreach (unknown[n]) begin
    if (unknown[n] < 0) fail($sformatf("the model holds no count for frame %0d", n));
    else if ((n < WP_FLIP_FRAME || n > WP_FLIP_FRAME + height_blocks) && unknown[n] != 0)
      fail($sformatf("%0d pixels differ after frame %0d, more than %0d frames after the flip in frame %0d",
                     unknown[n], n, height_blocks + 1, WP_FLIP_FRAME));
  end
  counter_check(C_TMR_CORRECTIONS, 1);
  error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  log_count_check(1);
  log_check(0, LOG_REG_PARITY, 0, WP_FLIP_FRAME);
  irq_status_check(7'h02);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_monitor(output bit found);
  found = 1'b1;
  case (base_name)
    "watchdog_restart":   fork test_watchdog_restart(); join
    "watchdog_hold":      fork test_watchdog_hold(); join
    "watchdog_link_held": fork test_watchdog_link_held(); join
    "reg_parity_once":    fork test_reg_parity_once(); join
    "err_cf_double":      fork test_err_cf_double(); join
    "err_cf_single":      fork test_err_cf_single(); join
    "err_cf_double_bound":     fork test_err_cf_double_bound(); join
    "err_cf_double_small_roi": fork test_err_cf_double_small_roi(); join
    "err_cf_double_latent":    fork test_err_cf_double_latent(); join
    "weight_parity_bound":     fork test_weight_parity_bound(); join
    default: found = 1'b0;
  endcase
endtask
