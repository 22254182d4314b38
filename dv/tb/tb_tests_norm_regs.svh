// ============================================================================
// tb_tests_norm_regs.svh : latent-norm snapshot, counter and alarm
// ============================================================================

// ----------------------------------------------------------------------------
// Limits and model results
// ----------------------------------------------------------------------------
function automatic bit [31:0] norm_limits(input int block_limit, input int frame_limit);
  /* verilator no_inline_task */
  return (32'(frame_limit & 'h7FF) << 16) | 32'(block_limit & 'hFFF);
endfunction

// Set ID and limits into the shadow bank, whose weights stay the default
// set, and the same words to the model
task automatic norm_load_limits(input int set_id, input int block_limit, input int frame_limit);
  /* verilator no_inline_task */
  bit [31:0] limits;
  limits = norm_limits(block_limit, frame_limit);
  reg_write(A_SH_W_SET_ID, 32'(set_id));
  reg_write(A_SH_W_NORM_LIMITS, limits);
  reg_check(A_SH_W_NORM_LIMITS, LATENT ? limits : 32'h0, "SH_W_NORM_LIMITS after the write");
  pm_weight_word(set_id, IDX_SET_ID, 32'(set_id));
  pm_weight_word(set_id, IDX_NORM_LIMITS, limits);
endtask

// A measured value of -1 allows either outcome, and a count or sum of -1
// any value
typedef struct {
  bit ended;
  int measured;
  int flag;
  int count;
  int sum;
} norm_result_t;

function automatic norm_result_t norm_of_header(input int n);
  /* verilator no_inline_task */
  norm_result_t r;
  r.ended = pm_frame_norm(n, r.measured, r.flag, r.count, r.sum) != -1;
  return r;
endfunction

function automatic norm_result_t norm_of_number(input int unsigned frame_number);
  /* verilator no_inline_task */
  norm_result_t r;
  r.ended = pm_frame_norm_by_number(frame_number, r.measured, r.flag, r.count, r.sum) != -1;
  return r;
endfunction

// End-of-frame words with bit 18 that the model requires (low) and allows
// (high) among frame headers first on
function automatic void norm_flag_bounds(input int first, output int low, output int high);
  /* verilator no_inline_task */
  longint headers;
  headers = model_stat(PM_STAT_FRAME_HEADERS);
  low     = 0;
  high    = 0;
  for (int n = first; n < headers; n++) begin
    norm_result_t r;
    r = norm_of_header(n);
    if (!r.ended) continue;
    if (r.measured == 1 && r.flag == 1) low++;
    if (r.measured != 0 && r.flag != 0) high++;
  end
endfunction

// NORM_FLAGGED_FRAMES against the end words with bit 18 that the model has
// received since the last clear (flagged_base of them before it), and
// against the flags that the model requires and allows
task automatic norm_counter_check(input int first_header, input longint flagged_base, input string when);
  /* verilator no_inline_task */
  longint value;
  int     low;
  int     high;
  norm_flag_bounds(first_header, low, high);
  read_counter(C_NORM_FLAGGED_FRAMES, value);
  check_value($sformatf("NORM_FLAGGED_FRAMES %s against the end words with bit 18", when), value,
              model_stat(PM_STAT_NORM_FLAGGED) - flagged_base);
  if (value < low || value > high)
    fail($sformatf("NORM_FLAGGED_FRAMES is %0d %s, the model gives %0d to %0d flagged end words",
                   value, when, low, high));
endtask

// One frame's result against the spec values a test knows
function automatic void norm_expect(input int frame_number, input int measured, input int flag = -1,
                                    input int count = -1, input int sum = -1);
  /* verilator no_inline_task */
  norm_result_t r;
  r = norm_of_number(frame_number);
  if (!r.ended) begin
    fail($sformatf("the model holds no ended frame %0d", frame_number));
    return;
  end
  check_value($sformatf("measured bit of frame %0d in the model", frame_number), r.measured, measured);
  if (flag >= 0) check_value($sformatf("flag of frame %0d in the model", frame_number), r.flag, flag);
  if (count >= 0) check_value($sformatf("C of frame %0d in the model", frame_number), r.count, count);
  if (sum >= 0) check_value($sformatf("S of frame %0d in the model", frame_number), r.sum, sum);
endfunction

// ----------------------------------------------------------------------------
// Snapshot reads
// ----------------------------------------------------------------------------
typedef struct {
  bit [31:0] count_word;
  bit [31:0] sum_word;
  bit [31:0] frame_word;
  longint    count_edge;
  longint    frame_edge;
} snap_read_t;

// NORM_SNAP_COUNT, then SUM and FRAME, with random gaps up to max_gap
task automatic norm_snap_read(output snap_read_t s, input int max_gap = 0);
  /* verilator no_inline_task */
  reg_read(A_NORM_SNAP_COUNT, s.count_word);
  s.count_edge = u_apb.done_cycle;
  if (max_gap > 0) wait_cycles($urandom_range(max_gap));
  reg_read(A_NORM_SNAP_SUM, s.sum_word);
  if (max_gap > 0) wait_cycles($urandom_range(max_gap));
  reg_read(A_NORM_SNAP_FRAME, s.frame_word);
  s.frame_edge = u_apb.done_cycle;
endtask

// A read set must be empty before the first snapshot, and otherwise one
// measured frame of the model. Returns the failure, or "" for a match.
function automatic string norm_snap_mismatch(input snap_read_t s);
  /* verilator no_inline_task */
  norm_result_t r;
  if (!s.count_word[31]) begin
    if (s.count_word != 0 || s.sum_word != 0 || s.frame_word != 0) return "values without the valid bit";
    return "";
  end
  if ((s.count_word & 32'h7FFE_F800) != 0) return "NORM_SNAP_COUNT bits outside its fields";
  if (s.sum_word[31:22] != 0) return "NORM_SNAP_SUM bits outside S";
  r = norm_of_number(s.frame_word);
  if (!r.ended) return "a frame number that the model has not ended";
  if (r.measured == 0) return "a frame that is not measured";
  if (r.count >= 0 && r.count != int'(s.count_word[10:0])) return $sformatf("C of frame %0d is %0d", s.frame_word, r.count);
  if (r.flag >= 0 && r.flag != int'(s.count_word[16])) return $sformatf("flag of frame %0d is %0d", s.frame_word, r.flag);
  if (r.sum >= 0 && r.sum != int'(s.sum_word[21:0])) return $sformatf("S of frame %0d is %0d", s.frame_word, r.sum);
  return "";
endfunction

// A measured frame after frame header `after` that the model has ended
function automatic bit norm_newer_measured(input int after);
  /* verilator no_inline_task */
  longint headers;
  headers = model_stat(PM_STAT_FRAME_HEADERS);
  for (int n = after + 1; n < headers; n++) begin
    norm_result_t r;
    r = norm_of_header(n);
    if (r.ended && r.measured == 1) return 1'b1;
  end
  return 1'b0;
endfunction

// Latest measured frame that the model has ended, or -1
function automatic int norm_last_measured();
  /* verilator no_inline_task */
  longint headers;
  headers = model_stat(PM_STAT_FRAME_HEADERS);
  for (int n = int'(headers) - 1; n >= 0; n--) begin
    norm_result_t r;
    r = norm_of_header(n);
    if (r.ended && r.measured == 1) return frame_note(n).frame_number;
  end
  return -1;
endfunction

// ----------------------------------------------------------------------------
// norm_snapshot_latch
// ----------------------------------------------------------------------------
// At the 8 x 8 ROI a frame ends every few hundred cycles. Flat frames that
// repeat the level before give a block norm of 0, a new level or a
// beamline frame a norm above 0, which limits of 0 and 1 flag, and a bad
// row leaves the frame unmeasured. NORM_SNAP_COUNT, SUM and FRAME are read
// in turn with random gaps of up to 120 cycles, so that frame ends fall
// between them, and every set of three reads must be one measured frame of
// the model. Every sixth set, SUM and FRAME are read again without a new
// COUNT read, once two more end words have been written and the model has
// received the end word of a later measured frame, and must not change.
// The flush timeout is short, so that end words leave within a few hundred
// cycles.
localparam int NS_FRAMES = 80;
localparam int NS_SET_ID = 8'h4E;

task automatic test_norm_snapshot_latch();
  snap_read_t reads[$];
  snap_read_t first;
  snap_read_t last;
  int         levels[5] = '{30, 40, 55, 70, 90};
  int         bad_frames;
  bit         traffic_done;
  int         holds;
  int         hold_changes;
  int         shown;
  int         distinct;
  int         flagged;
  int         clear;
  int         unmeasured;
  int         expected_last;

  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  max_cycles = 400_000;
  reset_dut();
  flush_cycles = 16;
  reg_write(A_FLUSH_TIMEOUT, 32'd16);
  norm_load_limits(NS_SET_ID, 0, 1);
  set_roi(8, 8);

  // nothing published yet
  norm_snap_read(first);
  check(first.count_word == 0 && first.sum_word == 0 && first.frame_word == 0,
        $sformatf("snapshot reads %08h %08h %08h after reset, expected 0", first.count_word, first.sum_word,
                  first.frame_word));

  bad_frames   = 0;
  traffic_done = 1'b0;
  holds        = 0;
  hold_changes = 0;
  fork
    begin
      int level;
      level = 40;
      for (int i = 0; i < NS_FRAMES; i++) begin
        frame_c f;
        int     pick;
        pick = (i == 0) ? 0 : $urandom_range(9);
        if (pick == 8) begin
          f = workload_frame(PM_WL_BEAMLINE, i, 8, 8);
        end else begin
          if (pick >= 4) level = levels[$urandom_range(4)];
          f = flat_frame(level, 8, 8);
          if (pick == 9) begin
            f.row_fault[$urandom_range(7)] = ROW_BAD_CRC;
            bad_frames++;
          end
        end
        f.gap_percent = $urandom_range(20);
        u_source.send_frame(f);
      end
      traffic_done = 1'b1;
    end
    begin
      while (!traffic_done) begin
        snap_read_t s;
        norm_snap_read(s, 120);
        reads.push_back(s);
        if (reads.size() % 6 == 0 && s.count_word[31]) begin
          longint    out_before;
          longint    out_now;
          bit [31:0] sum_again;
          bit [31:0] frame_again;
          int        waited;
          read_counter(C_FRAMES_OUT, out_before);
          do read_counter(C_FRAMES_OUT, out_now); while (out_now < out_before + 2 && !traffic_done);
          waited = 0;
          while (!norm_newer_measured(int'(s.frame_word)) && waited < 4000) begin
            wait_cycles(10);
            waited += 10;
          end
          reg_read(A_NORM_SNAP_SUM, sum_again);
          reg_read(A_NORM_SNAP_FRAME, frame_again);
          holds++;
          if (sum_again != s.sum_word || frame_again != s.frame_word) begin
            hold_changes++;
            if (hold_changes <= 5)
              fail($sformatf("NORM_SNAP_SUM and FRAME read %08h %08h after %0d end words without a COUNT read, latched %08h %08h",
                             sum_again, frame_again, out_now - out_before, s.sum_word, s.frame_word));
          end
        end
      end
    end
  join
  drain(NS_FRAMES);

  // the snapshot after the run is that of the last measured frame
  norm_snap_read(last);
  expected_last = norm_last_measured();
  check_value("NORM_SNAP_FRAME after the run, the last measured frame", last.frame_word, expected_last);
  reads.push_back(last);

  // every set of reads is one measured frame
  shown    = 0;
  distinct = 0;
  foreach (reads[i]) begin
    string why;
    why = norm_snap_mismatch(reads[i]);
    if (why != "") begin
      if (shown < 10)
        fail($sformatf("snapshot read at cycles %0d to %0d (%08h %08h %08h): %s", reads[i].count_edge,
                       reads[i].frame_edge, reads[i].count_word, reads[i].sum_word, reads[i].frame_word, why));
      shown++;
    end
    if (i > 0 && reads[i].frame_word != reads[i-1].frame_word) distinct++;
    if (i > 0 && reads[i].count_word[31] && reads[i-1].count_word[31] && reads[i].frame_word < reads[i-1].frame_word)
      fail($sformatf("NORM_SNAP_FRAME went back from %0d to %0d", reads[i-1].frame_word, reads[i].frame_word));
  end
  if (shown > 10) fail($sformatf("%0d snapshot read sets match no measured frame", shown));

  // the stimulus reached every outcome
  flagged    = 0;
  clear      = 0;
  unmeasured = 0;
  for (int n = 0; n < NS_FRAMES; n++) begin
    norm_result_t r;
    r = norm_of_header(n);
    if (r.measured == 1 && r.flag == 1) flagged++;
    else if (r.measured == 1) clear++;
    else if (r.measured == 0) unmeasured++;
  end
  $display("snapshot reads: %0d sets, %0d changes of frame, %0d holds (%0d changed); frames flagged %0d, measured and clear %0d, not measured %0d",
           reads.size(), distinct, holds, hold_changes, flagged, clear, unmeasured);
  check(flagged > 0 && clear > 0 && unmeasured > 1, "the frames did not reach flagged, clear and unmeasured outcomes");
  check(distinct > 10, "fewer than ten snapshot changes were read");
  check(holds > 3, "fewer than four holds were made");
  check(u_cover.count_norm_latch_held > 0, "no SUM or FRAME read followed a later measured frame's end word (cp_norm_latch_held)");

  report_stats();
  check_clean_run(NS_FRAMES);
  norm_counter_check(0, 0, "after the run");
  counter_check(C_ROW_CRC_ERRORS, bad_frames);
  error_counters_zero(32'(1) << C_ROW_CRC_ERRORS);
endtask

// ----------------------------------------------------------------------------
// norm_counter_irq
// ----------------------------------------------------------------------------
// At 8 x 8 a frame has one block, so with NORM_FRAME_LIMIT 1 it is flagged
// exactly when its block norm n is above NORM_BLOCK_LIMIT. The step from a
// flat 40 to a flat 47 gives one norm N, which the model reports as S of
// that frame, and the same step is repeated on a bank with the block limit
// N - 1 (flagged) and on one with N (not flagged). NORM_FLAGGED_FRAMES
// follows the end words with bit 18, IRQ_STATUS bit 7 is set by them and
// reaches irq only when IRQ_MASK enables it, which it does not at reset, and
// no flag makes a log entry.
task automatic norm_send_flat(input int level);
  /* verilator no_inline_task */
  u_source.send_frame(flat_frame(level, 8, 8));
endtask

task automatic test_norm_counter_irq();
  bit [31:0] value;
  int        step_norm;
  int        frames;
  int        cleared_at;
  longint    flagged_at_clear;
  norm_result_t r;

  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);

  // reset state
  reg_check(A_IRQ_MASK, 32'h7, "IRQ_MASK at reset, NORM_FLAG off");
  irq_status_check(8'h00);
  counter_check(C_NORM_FLAGGED_FRAMES, 0);
  check(irq === 1'b0, "irq high after reset");

  // frame 0 is first after reset, frame 1 the step, frame 2 repeats it
  norm_load_limits(8'h51, 0, 1);
  set_roi(8, 8);
  norm_send_flat(40);
  norm_send_flat(47);
  norm_send_flat(47);
  drain(3);
  frames = 3;
  norm_expect(0, 0, 0);
  norm_expect(1, 1, 1, 1);
  norm_expect(2, 1, 0, 0, 0);
  r         = norm_of_number(1);
  step_norm = r.sum;
  $display("norm of the step from 40 to 47: %0d", step_norm);
  check(step_norm > 0, "the step from 40 to 47 gives no block norm");
  counter_check(C_NORM_FLAGGED_FRAMES, 1);
  norm_counter_check(0, 0, "after frame 2");
  irq_status_check(8'h80);
  check(irq === 1'b0, "irq high with NORM_FLAG under the reset mask");
  log_count_check(0);
  reg_check(A_NORM_SNAP_COUNT, 32'h8000_0000, "NORM_SNAP_COUNT of frame 2");
  reg_check(A_NORM_SNAP_SUM, 32'h0, "NORM_SNAP_SUM of frame 2");
  reg_check(A_NORM_SNAP_FRAME, 32'd2, "NORM_SNAP_FRAME of frame 2");

  // W1C needs bit 7 and the strobe of byte 0
  reg_write(A_IRQ_STATUS, 32'hFFFF_FF7F);
  irq_status_check(8'h80);
  reg_write(A_IRQ_STATUS, 32'h0000_0080, 1'b0, 4'b1110);
  irq_status_check(8'h80);
  reg_write(A_IRQ_STATUS, 32'h0000_0080, 1'b0, 4'b0001);
  irq_status_check(8'h00);

  // the same step one above the block limit, then at it
  if (step_norm > 0) begin
    norm_load_limits(8'h52, step_norm - 1, 1);
    request_swap();
    norm_send_flat(40);
    norm_send_flat(47);
    drain(5);
    norm_expect(4, 1, 1, 1, step_norm);
    reg_check(A_ACT_W_NORM_LIMITS, norm_limits(step_norm - 1, 1), "ACT_W_NORM_LIMITS one below the step's norm");
    reg_check(A_NORM_SNAP_COUNT, 32'h8001_0001, "NORM_SNAP_COUNT of frame 4, one above the limit");
    reg_check(A_NORM_SNAP_SUM, 32'(step_norm), "NORM_SNAP_SUM of frame 4");
    reg_check(A_NORM_SNAP_FRAME, 32'd4, "NORM_SNAP_FRAME of frame 4");
    norm_load_limits(8'h53, step_norm, 1);
    request_swap();
    norm_send_flat(40);
    norm_send_flat(47);
    drain(7);
    frames = 7;
    norm_expect(6, 1, 0, 0, step_norm);
    reg_check(A_NORM_SNAP_COUNT, 32'h8000_0000, "NORM_SNAP_COUNT of frame 6, at the limit");
    reg_check(A_NORM_SNAP_SUM, 32'(step_norm), "NORM_SNAP_SUM of frame 6");
    norm_counter_check(0, 0, "after the limit steps");
    reg_read(A_IRQ_STATUS, value);
    check(value[IRQ_NORM_FLAG], "IRQ_STATUS.NORM_FLAG not set by frame 4");
    check(irq === 1'b0, "irq high with NORM_FLAG under the reset mask");
    reg_write(A_IRQ_STATUS, 32'h80);
  end

  // NORM_FLAG enabled: a clear frame leaves irq low, a flagged one raises it.
  // The bank of set 0x52 (limit N - 1) is swapped back in.
  reg_write(A_IRQ_MASK, 32'h87);
  request_swap();
  norm_send_flat(47);
  drain(frames + 1);
  norm_expect(frames, 1, 0, 0, 0);
  frames++;
  irq_status_check(8'h00);
  probe_irq_steady(1'b0, 20, "a clear frame with NORM_FLAG enabled");
  norm_send_flat(40);
  norm_send_flat(47);
  drain(frames + 2);
  norm_expect(frames + 1, 1, 1, 1, step_norm);
  frames += 2;
  reg_read(A_IRQ_STATUS, value);
  check(value[IRQ_NORM_FLAG], "IRQ_STATUS.NORM_FLAG not set with the flag enabled");
  check_value("IRQ_STATUS bits other than NORM_FLAG", value & 32'hFFFF_FF7F, 0);
  probe_irq_steady(1'b1, 20, "NORM_FLAG set and enabled");

  // irq follows the mask and the W1C at the edge of the write
  probe_irq_write(A_IRQ_MASK, 32'h07, 1'b1, 1'b0, "IRQ_MASK = 0x07 with NORM_FLAG set");
  probe_irq_write(A_IRQ_MASK, 32'h80, 1'b0, 1'b1, "IRQ_MASK = 0x80 with NORM_FLAG set");
  probe_irq_write(A_IRQ_STATUS, 32'h80, 1'b1, 1'b0, "W1C of IRQ_STATUS.NORM_FLAG");
  irq_status_check(8'h00);

  // the counter clears, and counts on from 0
  norm_counter_check(0, 0, "before the clear");
  clear_counters();
  counter_check(C_NORM_FLAGGED_FRAMES, 0);
  cleared_at       = frames;
  flagged_at_clear = model_stat(PM_STAT_NORM_FLAGGED);
  norm_send_flat(40);
  norm_send_flat(47);
  norm_send_flat(47);
  drain(frames + 3);
  frames += 3;
  norm_expect(frames - 2, 1, 1, 1, step_norm);
  norm_expect(frames - 1, 1, 0, 0, 0);
  norm_counter_check(cleared_at, flagged_at_clear, "after the clear");
  check(irq === 1'b1, "irq low with NORM_FLAG set again and enabled");
  reg_write(A_IRQ_MASK, 32'h07);
  $display("block norms at and one above the limit: %p", u_cover.tally_norm_block);
  check(u_cover.tally_norm_block[u_cover.NORM_AT_LIMIT] > 0, "no block norm at its limit (cp_norm_block_limit)");
  check(u_cover.tally_norm_block[u_cover.NORM_ONE_ABOVE] > 0, "no block norm one above its limit (cp_norm_block_limit)");

  // the frame counters were cleared with the rest
  report_stats();
  check_frames_decoded(frames);
  check_value("snapshots of the on-chip reference", snapshots_taken, frames);
  counter_check(C_FRAMES_IN, frames - cleared_at);
  counter_check(C_FRAMES_OUT, frames - cleared_at);
  check_sequence(0);
  log_count_check(0);
  error_counters_zero();
endtask

// ----------------------------------------------------------------------------
// norm_reset_traffic
// ----------------------------------------------------------------------------
// Four rounds: both banks get limits of their own, frames flow under random
// backpressure until a frame has been flagged, and rst_n falls in mid-frame.
// The first APB transfer after each release starts after edge 1 and must
// complete at edge 4 and no earlier (section 10.1), each round with another
// of NORM_SNAP_COUNT, COUNTER[31], ACT_W_NORM_LIMITS and SH_W_NORM_LIMITS,
// which must read 0. Afterwards the first frame after reset ends by the
// idle timeout after three of eight block rows, so the next frame is
// measured with rows 3 to 7 still fresh, and the frames that follow must
// decode with exact flags.
localparam int NRT_ROI = 64;

task automatic norm_reset_round(input int round, input addr_t first_read);
  /* verilator no_inline_task */
  first_access_t access;
  bit [31:0]     value;
  int            base_headers;
  bit            flagged_seen;

  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  norm_load_limits(8'h60 + round, 0, 1);
  set_roi(NRT_ROI, NRT_ROI);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 70;
  base_headers         = int'(headers_accepted);
  flagged_seen         = 1'b0;
  fork
    begin
      for (int i = 0; i < 12 && !u_source.abort; i++) begin
        frame_c f;
        f = (i % 3 == 2) ? workload_frame(PM_WL_BEAMLINE, i, NRT_ROI, NRT_ROI)
                         : flat_frame((i % 2 == 0) ? 40 : 47, NRT_ROI, NRT_ROI);
        f.gap_percent = 5;
        u_source.send_frame(f);
      end
    end
    begin
      longint flags;
      // the bank left as shadow by the first header gets limits too
      wait (int'(headers_accepted) >= base_headers + 1);
      next_cycle();
      norm_load_limits(8'h70 + round, 5, 2);
      do begin
        read_counter(C_NORM_FLAGGED_FRAMES, flags);
        wait_cycles(50);
      end while (flags == 0 && int'(headers_accepted) < base_headers + 10);
      flagged_seen = flags > 0;
      reg_read(A_NORM_SNAP_COUNT, value);
      check(value[31], $sformatf("round %0d: no snapshot before the reset", round));
      reg_check(A_ACT_W_NORM_LIMITS, norm_limits(0, 1), $sformatf("ACT_W_NORM_LIMITS in round %0d", round));
      reg_check(A_SH_W_NORM_LIMITS, norm_limits(5, 2), $sformatf("SH_W_NORM_LIMITS in round %0d", round));
      wait (u_source.frame_row >= 20 && u_source.frame_row < 50);
      assert_reset();
      u_source.abort = 1'b1;
    end
  join
  check(flagged_seen, $sformatf("round %0d: no frame was flagged before the reset", round));
  $display("round %0d: rst_n asserted after %0d headers, row %0d", round,
           int'(headers_accepted) - base_headers, u_source.frame_row);

  u_source.idle(1);
  u_source.abort = 1'b0;
  u_sink.mode    = READY_ALWAYS;
  u_sink.clear_stats();
  next_number = 0;
  repeat (5) @(posedge clk);
  access = '{1'b0, first_read, 32'h0, 1'b0};
  first_access_after_release(access, $sformatf("after the reset of round %0d", round));

  reg_check(A_NORM_SNAP_COUNT, 32'h0, "NORM_SNAP_COUNT after rst_n");
  reg_check(A_NORM_SNAP_SUM, 32'h0, "NORM_SNAP_SUM after rst_n");
  reg_check(A_NORM_SNAP_FRAME, 32'h0, "NORM_SNAP_FRAME after rst_n");
  reg_check(A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES), 32'h0, "COUNTER[31] after rst_n");
  reg_check(A_ACT_W_NORM_LIMITS, 32'h0, "ACT_W_NORM_LIMITS after rst_n");
  reg_check(A_SH_W_NORM_LIMITS, 32'h0, "SH_W_NORM_LIMITS after rst_n");
  reg_check(A_IRQ_MASK, 32'h7, "IRQ_MASK after rst_n");
  irq_status_check(8'h00);
endtask

task automatic test_norm_reset_traffic();
  addr_t  first_reads[4] = '{A_NORM_SNAP_COUNT, A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES),
                             A_ACT_W_NORM_LIMITS, A_SH_W_NORM_LIMITS};
  frame_c f;
  int     frames;
  int     last;

  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  max_cycles = 600_000;
  reset_dut();
  foreach (first_reads[round]) norm_reset_round(round, first_reads[round]);

  // frame 0 stops after three block rows and the idle timeout closes it
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  reg_write(A_IDLE_TIMEOUT, 32'd500);
  norm_load_limits(8'h5A, 0, 1);
  set_roi(NRT_ROI, NRT_ROI);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 70;
  f         = flat_frame(40, NRT_ROI, NRT_ROI);
  f.rows    = 24;
  f.trailer = 1'b0;
  u_source.send_frame(f);
  u_source.idle(1000);
  check_value("idle timeouts seen by the testbench", timeouts_seen, 1);
  frames = 7;
  for (int i = 1; i < frames; i++) begin
    f = (i % 3 == 0) ? workload_frame(PM_WL_BEAMLINE, i, NRT_ROI, NRT_ROI)
                     : flat_frame((i % 2 == 0) ? 40 : 47, NRT_ROI, NRT_ROI);
    u_source.send_frame(f);
  end
  drain(frames);
  report_stats();
  check_clean_run(frames);
  norm_expect(0, 0, 0);
  norm_counter_check(0, 0, "after the frames that follow the resets");
  last = norm_last_measured();
  check(last > 0, "no measured frame after the resets");
  if (last > 0) begin
    snap_read_t   s;
    string        why;
    norm_snap_read(s);
    why = norm_snap_mismatch(s);
    check(why == "", $sformatf("snapshot after the run: %s", why));
    check_value("NORM_SNAP_FRAME after the run", s.frame_word, last);
  end
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_MISSING_SLICES, 5);
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_SLICES));
  log_count_check(1);
  log_check(0, LOG_TRUNCATED, 24 | (TRUNC_IDLE << 9), 0);
  check(u_cover.tally_norm_exclusion[u_cover.EXCL_FRESH] > 0,
        "no block of a judged frame was left out for its fresh row (cp_norm_exclusion)");
endtask

// ----------------------------------------------------------------------------
// norm_lite, norm_lite_rh0
// ----------------------------------------------------------------------------
// A LATENT=0 build keeps the set ID, the swap and the lock. Every other
// shadow weight word, the limits among them, is accepted and ignored and
// reads 0, and the CRC registers read 0. No frame is measured, so every
// end-of-frame word carries bit 19 and not bit 18 (which the model checks
// word for word), the snapshot stays 0, COUNTER[31] and IRQ_STATUS bit 7
// stay 0 with NORM_FLAG enabled, and a shadow write is refused exactly
// where a LATENT=1 build refuses it: with the shadow bank's count above 0
// or a swap pending.
localparam addr_t NL_IGNORED[6] = '{A_SH_W1, A_SH_W1 + addr_t'(4 * 511), A_SH_W2 + addr_t'(4 * 64),
                                     A_SH_W_SHIFT, A_SH_W_SHIFT + addr_t'(40), A_SH_W_NORM_LIMITS};

task automatic norm_lite_writes(input bit refused, input string when);
  /* verilator no_inline_task */
  foreach (NL_IGNORED[i]) begin
    reg_write(NL_IGNORED[i], 32'h0123_4567 + 32'(i), refused);
    reg_check(NL_IGNORED[i], 32'h0, $sformatf("word %04h after a write %s", NL_IGNORED[i], when));
  end
endtask

task automatic test_norm_lite();
  bit [31:0] value;
  frame_c    f[3];
  int        frames;

  if (LATENT) fail($sformatf("%s needs a LATENT=0 build", test_name));
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  reg_write(A_WDOG_LIMIT, 32'h0);

  // reset values
  reg_check(A_SH_W_NORM_LIMITS, 32'h0, "SH_W_NORM_LIMITS at reset");
  reg_check(A_ACT_W_NORM_LIMITS, 32'h0, "ACT_W_NORM_LIMITS at reset");
  reg_check(A_SH_W_CRC, 32'h0, "SH_W_CRC at reset");
  reg_check(A_ACT_W_CRC, 32'h0, "ACT_W_CRC at reset");
  reg_check(A_ACT_W_SHIFT, 32'h0, "ACT_W_SHIFT[0] at reset");
  reg_check(A_ACT_W1, 32'h0, "ACT_W1[0] at reset");
  counter_check(C_NORM_FLAGGED_FRAMES, 0);

  // accepted and ignored; the set ID is kept
  norm_lite_writes(1'b0, "to a free shadow bank");
  reg_write(A_SH_W_SET_ID, 32'h6B);
  reg_check(A_SH_W_SET_ID, 32'h6B, "SH_W_SET_ID");
  pm_weight_word(8'h6B, IDX_SET_ID, 32'h6B);
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, 32'h0, "SH_W_CRC after shadow writes");
  reg_check(A_ACT_W_CRC, 32'h0, "ACT_W_CRC after shadow writes");

  // steps that a LATENT=1 build would flag with these limits, a beamline
  // frame and a bad row, with NORM_FLAG enabled
  reg_write(A_IRQ_MASK, 32'h80);
  set_roi(32, 32);
  norm_lite_writes(1'b1, "with the swap pending");
  u_source.send_frame(flat_frame(40, 32, 32));
  u_source.send_frame(flat_frame(47, 32, 32));
  u_source.send_frame(flat_frame(40, 32, 32));
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 3, 32, 32));
  f[0] = workload_frame(PM_WL_BEAMLINE, 4, 32, 32);
  f[0].row_fault[10] = ROW_BAD_CRC;
  u_source.send_frame(f[0]);
  u_source.send_frame(flat_frame(90, 32, 32));
  drain(6);
  frames = 6;
  reg_check(A_ACT_W_SET_ID, 32'h6B, "ACT_W_SET_ID after the swap");
  reg_check(A_ACT_W_NORM_LIMITS, 32'h0, "ACT_W_NORM_LIMITS after the swap");
  reg_check(A_ACT_W_CRC, 32'h0, "ACT_W_CRC after the swap");
  for (int n = 0; n < frames; n++) begin
    check_value($sformatf("weight-set ID of frame %0d", n), frame_note(n).set_id, 8'h6B);
    norm_expect(n, 0, 0);
  end

  // the 8 x 8 ROI for the lock, since the slice queue then holds three frames
  set_roi(8, 8);
  u_source.send_frame(flat_frame(40, 8, 8));
  drain(frames + 1);
  frames++;

  // a swap with a frame held on bank 0: its shadow words are refused until
  // the frame has been coded
  reg_write(A_SH_W_SET_ID, 32'h6C);
  pm_weight_word(8'h6C, IDX_SET_ID, 32'h6C);
  stall_core(0);
  f[1] = flat_frame(47, 8, 8);
  u_source.send_frame(f[1]);
  request_swap();
  reg_write(A_SH_W_SET_ID, 32'h6D, 1'b1);
  f[2] = flat_frame(40, 8, 8);
  u_source.send_header(f[2]);
  u_source.send_trailer(f[2]);
  u_source.idle(20);
  reg_read(A_BANK_COUNT, value);
  $display("BANK_COUNT %08h with the core stalled after the swap", value);
  check(value[3:0] != 4'h0, "BANK_COUNT shows no frame on bank 0, now the shadow bank");
  reg_check(A_STATUS, 32'h1, "STATUS.active bank after the swap", 32'h9);
  norm_lite_writes(1'b1, "with the shadow bank holding a frame");
  reg_write(A_SH_W_SET_ID, 32'h6D, 1'b1);
  reg_check(A_SH_W_SET_ID, 32'h0, "SH_W_SET_ID of bank 0 after a refused write");
  reg_write(A_SH_RC_T7, 32'h0000_07D1);
  reg_check(A_SH_RC_T7, 32'h0000_07D1, "SH_RC_T7, which the bank lock does not cover");
  reg_write(A_SH_RC_T7, 32'h0000_07D0);
  release_core();
  u_source.send_frame(flat_frame(47, 8, 8));
  drain(frames + 3);
  frames += 3;
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the held frames");
  norm_lite_writes(1'b0, "once the shadow bank is free");
  reg_write(A_SH_W_SET_ID, 32'h6D);
  reg_check(A_SH_W_SET_ID, 32'h6D, "SH_W_SET_ID once the shadow bank is free");

  // nothing of the flag anywhere
  for (int n = 0; n < frames; n++) begin
    norm_result_t r;
    r = norm_of_header(n);
    check(r.ended, $sformatf("the model holds no ended frame header %0d", n));
    check(r.measured == 0 && r.flag == 0,
          $sformatf("frame header %0d: the model gives measured %0d flag %0d in a LATENT=0 build", n, r.measured,
                    r.flag));
  end
  counter_check(C_NORM_FLAGGED_FRAMES, 0);
  reg_check(A_NORM_SNAP_COUNT, 32'h0, "NORM_SNAP_COUNT in a LATENT=0 build");
  reg_check(A_NORM_SNAP_SUM, 32'h0, "NORM_SNAP_SUM in a LATENT=0 build");
  reg_check(A_NORM_SNAP_FRAME, 32'h0, "NORM_SNAP_FRAME in a LATENT=0 build");
  reg_read(A_IRQ_STATUS, value);
  check(!value[IRQ_NORM_FLAG], "IRQ_STATUS.NORM_FLAG set in a LATENT=0 build");
  reg_write(A_IRQ_MASK, 32'h7);
  report_stats();
  check_clean_run(frames);
  counter_check(C_ROW_CRC_ERRORS, 1);
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_MISSING_SLICES, 1);
  error_counters_zero((32'(1) << C_ROW_CRC_ERRORS) | (32'(1) << C_TRUNCATED_FRAMES) |
                      (32'(1) << C_MISSING_SLICES));
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
// The LATENT=0 test is registered as norm_lite and norm_lite_rh0, whose
// build suffixes leave the name norm.
task automatic run_tests_norm_regs(output bit found);
  found = 1'b1;
  case (base_name)
    "norm_snapshot_latch": fork test_norm_snapshot_latch(); join
    "norm_counter_irq":    fork test_norm_counter_irq(); join
    "norm_reset_traffic":  fork test_norm_reset_traffic(); join
    "norm":                fork test_norm_lite(); join
    default: found = 1'b0;
  endcase
endtask
