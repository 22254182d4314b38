// ============================================================================
// tb_tests_errors.svh : input faults and memory upsets
// ============================================================================

// ----------------------------------------------------------------------------
// Shared sequence
// ----------------------------------------------------------------------------
localparam int ERR_WIDTH   = 64;
localparam int ERR_HEIGHT  = 64;
localparam int ERR_TIMEOUT = 2000;

function automatic frame_c error_frame(input int index);
  /* verilator no_inline_task */
  return workload_frame(PM_WL_BEAMLINE, index, ERR_WIDTH, ERR_HEIGHT);
endfunction

// A clean frame, the faulty frame and a clean frame after it
task automatic run_faulty_frame(input frame_c faulty);
  setup(ERR_WIDTH, ERR_HEIGHT, 64, ERR_TIMEOUT);
  u_source.send_frame(error_frame(0));
  faulty.number         = next_number;
  faulty.trailer_number = next_number;
  next_number++;
  u_source.send_frame(faulty);
  u_source.send_frame(error_frame(2));
  drain(3);
  report_stats();
  check_frames_decoded(3);
  check_sequence(0);
  counter_check(C_FRAMES_IN, 3);
  counter_check(C_FRAMES_OUT, 3);
endtask

function automatic frame_c fault_template(input int index);
  /* verilator no_inline_task */
  frame_c f;
  f       = new(ERR_WIDTH, ERR_HEIGHT, 0);
  f.kind  = PM_WL_BEAMLINE;
  f.seed  = seed;
  f.index = index;
  return f;
endfunction

task automatic check_input_alarm();
  irq_status_check(7'h01);
  wait_cycles(2);
  check(irq === 1'b1, "irq is low with IRQ_STATUS.INPUT_ERROR set and enabled");
  reg_write(A_IRQ_STATUS, 32'h1);
  irq_status_check(7'h00);
  wait_cycles(2);
  check(irq === 1'b0, "irq stays high after IRQ_STATUS was cleared");
endtask

// ----------------------------------------------------------------------------
// Row faults
// ----------------------------------------------------------------------------
task automatic test_err_bad_crc();
  frame_c f;
  f = fault_template(1);
  f.row_fault[13] = ROW_BAD_CRC;
  run_faulty_frame(f);
  counter_check(C_ROW_CRC_ERRORS, 1);
  error_counters_zero(32'(1) << C_ROW_CRC_ERRORS);
  log_count_check(1);
  log_check(0, LOG_ROW_CRC, 13, 1);
  check_input_alarm();
endtask

task automatic test_err_short_row();
  frame_c f;
  f = fault_template(1);
  f.row_fault[20] = ROW_SHORT;
  run_faulty_frame(f);
  counter_check(C_ROW_LENGTH_ERRORS, 1);
  error_counters_zero(32'(1) << C_ROW_LENGTH_ERRORS);
  log_count_check(1);
  log_check(0, LOG_ROW_LENGTH, 20 | (7 << 8), 1);
  check_input_alarm();
endtask

// The extra data beat is dropped. Whether DROPPED_BEATS counts it is left
// open by the specification, so that counter is not checked here.
task automatic test_err_long_row();
  frame_c f;
  f = fault_template(1);
  f.row_fault[20] = ROW_LONG;
  run_faulty_frame(f);
  counter_check(C_ROW_LENGTH_ERRORS, 1);
  error_counters_zero((32'(1) << C_ROW_LENGTH_ERRORS) | (32'(1) << C_DROPPED_BEATS));
  log_count_check(1);
  log_check(0, LOG_ROW_LENGTH, 20 | (9 << 8), 1);
  check_input_alarm();
endtask

task automatic test_err_wrong_index();
  frame_c f;
  f = fault_template(1);
  f.row_fault[20] = ROW_WRONG_INDEX;
  run_faulty_frame(f);
  counter_check(C_ROW_INDEX_ERRORS, 1);
  error_counters_zero(32'(1) << C_ROW_INDEX_ERRORS);
  log_count_check(1);
  log_check(0, LOG_ROW_INDEX, 20 | (21 << 8), 1);
  check_input_alarm();
endtask

// ----------------------------------------------------------------------------
// Frame faults
// ----------------------------------------------------------------------------
// The trailer follows row 49: rows 50 to 55 are missing from slice 6 and
// slice 7 is missing.
task automatic test_err_missing_rows();
  frame_c f;
  f = fault_template(1);
  f.rows = 50;
  run_faulty_frame(f);
  counter_check(C_MISSING_ROWS, 6);
  counter_check(C_MISSING_SLICES, 1);
  counter_check(C_TRUNCATED_FRAMES, 1);
  error_counters_zero((32'(1) << C_MISSING_ROWS) | (32'(1) << C_MISSING_SLICES) |
                      (32'(1) << C_TRUNCATED_FRAMES));
  log_count_check(1);
  log_check(0, LOG_TRUNCATED, 50 | (TRUNC_TRAILER << 9), 1);
  check_input_alarm();
endtask

// Frame 1 sends every row and no trailer, so the next header closes it
// complete and not truncated. Frame 2 stops after row 59 without a trailer,
// so frame 3's header closes it truncated with rows 60 to 63 missing.
task automatic test_err_missing_trailer();
  frame_c f;
  int     waited;
  setup(ERR_WIDTH, ERR_HEIGHT);
  u_source.send_frame(error_frame(0));
  f         = error_frame(1);
  f.trailer = 1'b0;
  u_source.send_frame(f);
  f         = error_frame(2);
  f.rows    = 60;
  f.trailer = 1'b0;
  u_source.send_frame(f);

  // frame 1 is closed and coded while frame 2 is still open
  waited = 0;
  while (pm_frames_decoded() < 2 && waited < 6000) begin
    next_cycle();
    waited++;
  end
  check_frames_decoded(2);
  check_value("end words with the truncated bit after frame 1", model_stat(PM_STAT_TRUNCATED), 0);
  check_value("idle timeouts seen by the testbench", timeouts_seen, 0);
  counter_check(C_TRUNCATED_FRAMES, 0);
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);
  check(irq === 1'b0, "irq is high after a complete frame without its trailer");

  u_source.send_frame(error_frame(3));
  drain(4);
  report_stats();
  check_frames_decoded(4);
  check_sequence(0);
  counter_check(C_FRAMES_IN, 4);
  counter_check(C_FRAMES_OUT, 4);
  check_value("end words with the truncated bit", model_stat(PM_STAT_TRUNCATED), 1);
  check_value("bad or missing rows in the stream", model_stat(PM_STAT_BAD_ROWS), 4);
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_MISSING_ROWS, 4);
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS));
  log_count_check(1);
  log_check_truncated_by_header(0, 60, 2);
  check_input_alarm();
endtask

// The header that closes a frame is also the last header accepted, so the
// entry may name either frame.
task automatic log_check_truncated_by_header(input int entry, input int rows, input int frame_number);
  bit [31:0] word1;
  reg_read(A_LOG + addr_t'(8 * entry + 4), word1);
  if (word1 == 32'(frame_number + 1)) log_check(entry, LOG_TRUNCATED, rows | (TRUNC_HEADER << 9), frame_number + 1);
  else log_check(entry, LOG_TRUNCATED, rows | (TRUNC_HEADER << 9), frame_number);
endtask

// The source stops in row 30 after four data beats, for longer than the idle
// timeout. Rows 30 and 31 are missing, slices 4 to 7 are missing.
task automatic test_err_idle_timeout();
  frame_c    f;
  bit [31:0] status;
  setup(ERR_WIDTH, ERR_HEIGHT, 64, ERR_TIMEOUT);
  measure_start();
  u_source.send_frame(error_frame(0));
  f               = error_frame(1);
  f.rows          = 30;
  f.partial_beats = 4;
  f.trailer       = 1'b0;
  u_source.send_frame(f);
  u_source.idle(ERR_TIMEOUT / 2);
  reg_read(A_STATUS, status);
  check(status[1] == 1'b1, "STATUS.frame open is clear while the frame waits for its rows");
  u_source.idle(ERR_TIMEOUT);
  reg_read(A_STATUS, status);
  check(status[1] == 1'b0, "STATUS.frame open is still set after the idle timeout");
  check_value("idle timeouts seen by the testbench", timeouts_seen, 1);
  u_source.send_frame(error_frame(2));
  drain(3);
  measuring = 1'b0;
  report_stats();
  check_frames_decoded(3);
  check_sequence(0);
  counter_check(C_MISSING_ROWS, 2);
  counter_check(C_MISSING_SLICES, 4);
  counter_check(C_TRUNCATED_FRAMES, 1);
  error_counters_zero((32'(1) << C_MISSING_ROWS) | (32'(1) << C_MISSING_SLICES) |
                      (32'(1) << C_TRUNCATED_FRAMES));
  log_count_check(1);
  log_check(0, LOG_TRUNCATED, 30 | (TRUNC_IDLE << 9), 1);
  if (measure_in_stall > ERR_WIDTH)
    fail($sformatf("input stalled %0d cycles, above the ROI-width bound of one partly received slice",
                   measure_in_stall));
  check_input_alarm();
endtask

// A header arrives in row 40 after three data beats
task automatic test_err_early_header();
  frame_c f;
  f = fault_template(1);
  f.rows          = 40;
  f.partial_beats = 3;
  f.trailer       = 1'b0;
  run_faulty_frame(f);
  counter_check(C_MISSING_ROWS, 8);
  counter_check(C_MISSING_SLICES, 2);
  counter_check(C_TRUNCATED_FRAMES, 1);
  error_counters_zero((32'(1) << C_MISSING_ROWS) | (32'(1) << C_MISSING_SLICES) |
                      (32'(1) << C_TRUNCATED_FRAMES));
  log_count_check(1);
  log_check_truncated_by_header(0, 40, 1);
  check_input_alarm();
endtask

// Beats before the first header, a row past the ROI height and beats after
// a trailer are dropped and counted, nothing else.
task automatic test_err_out_of_frame();
  frame_c f;
  setup(ERR_WIDTH, ERR_HEIGHT, 64, ERR_TIMEOUT);
  u_source.send_beat(0, {8{16'h0123}});
  u_source.send_beat(2, 128'h0000_0000_0000_0000_1234_5678_0000_0000);
  u_source.send_beat(3, 128'h0);
  f = error_frame(0);
  f.extra_rows = 1;
  u_source.send_frame(f);
  u_source.send_beat(0, {8{16'h0055}});
  u_source.send_beat(0, {8{16'h0066}});
  u_source.send_frame(error_frame(1));
  drain(2);
  report_stats();
  check_frames_decoded(2);
  check_sequence(0);
  counter_check(C_DROPPED_BEATS, 3 + 9 + 2);
  error_counters_zero(32'(1) << C_DROPPED_BEATS);
  log_count_check(0);
  irq_status_check(7'h00);
endtask

// Every row arrives, row 60 with a bad CRC, and no trailer. The next header
// closes the frame complete, so only the bad row is reported.
task automatic test_err_crc_then_missing_trailer();
  frame_c f;
  f = fault_template(1);
  f.row_fault[60] = ROW_BAD_CRC;
  f.trailer       = 1'b0;
  run_faulty_frame(f);
  check_value("end words with the truncated bit", model_stat(PM_STAT_TRUNCATED), 0);
  check_value("bad or missing rows in the stream", model_stat(PM_STAT_BAD_ROWS), 1);
  counter_check(C_ROW_CRC_ERRORS, 1);
  counter_check(C_TRUNCATED_FRAMES, 0);
  error_counters_zero(32'(1) << C_ROW_CRC_ERRORS);
  log_count_check(1);
  log_check(0, LOG_ROW_CRC, 60, 1);
  check_input_alarm();
endtask

// ----------------------------------------------------------------------------
// Reference double error
// ----------------------------------------------------------------------------
// Static content, so block (5, 3) would be SKIP in frame 2. A double error
// in its line 2 forces it INTRA, and frame 3 skips it again.
task automatic test_err_ref_double_skip();
  setup(ERR_WIDTH, ERR_HEIGHT);
  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  drain(2);
  ref_uncorrectable(5 * 8 + 2, 3);
  pm_note_ref_ded(5, 3);
  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  drain(3);
  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  drain(4);
  report_stats();
  check_clean_run(4);
  counter_check(C_REF_UNCORRECTABLE, 1);
  error_counters_zero(32'(1) << C_REF_UNCORRECTABLE);
  // forced: frame 0 all, then the refresh row of each frame and block (5, 3)
  counter_check(C_FORCED_INTRA_BLOCKS, 64 + 8 + 9 + 8);
  log_count_check(1);
  log_check(0, LOG_REF_UNCORR, 5 | (3 << 5), 2);
  irq_status_check(7'h02);
  check(irq === 1'b1, "irq is low with IRQ_STATUS.MEM_UNCORRECTABLE set");
endtask

// ----------------------------------------------------------------------------
// Line-buffer double error
// ----------------------------------------------------------------------------
// Slice 2 of frame 1 waits for its last row end while line 3 of block column
// 4 is corrupted. The model learns of it before the frame header, which a
// flush may send during the wait. The word is corrupted in both halves because the half a
// slice uses is not visible at the ports; the other half holds a slice
// that the core has read, and it is rewritten before its next read.
task automatic test_err_lb_double();
  frame_c f;
  setup(ERR_WIDTH, ERR_HEIGHT);
  u_source.send_frame(error_frame(0));
  f = error_frame(1);
  pm_note_lb_ded(f.number, 2, 3, 4);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 22);
  u_source.send_row_data(f, 23, f.data_beats(23));
  u_source.idle(400);
  for (int half = 0; half < 2; half++) lb_flip(half, 3, 4, 5, RAD_HARD ? 61 : -1);
  u_source.send_row_end(f, 23);
  u_source.send_rows(f, 24, ERR_HEIGHT - 1);
  u_source.send_trailer(f);
  u_source.send_frame(error_frame(2));
  drain(3);
  report_stats();
  check_clean_run(3);
  check_value("substituted blocks in the stream", model_stat(PM_STAT_BLK_SUBST), 1);
  counter_check(C_LB_UNCORRECTABLE, 1);
  counter_check(C_SUBSTITUTED_BLOCKS, 1);
  error_counters_zero((32'(1) << C_LB_UNCORRECTABLE) | (32'(1) << C_SUBSTITUTED_BLOCKS));
  log_count_check(1);
  log_check(0, LOG_LB_UNCORR, 2 | (4 << 5) | (8'h08 << 10), 1);
  irq_status_check(7'h02);
endtask

// ----------------------------------------------------------------------------
// Output-buffer words
// ----------------------------------------------------------------------------
logic [63:0] ob_before[2048];

// Marks every word of a drained buffer, so the words written later stand out
task automatic ob_save();
  for (int a = 0; a < 2048; a++) begin
    ob_fill(a);
    ob_before[a] = ob_word(a);
  end
endtask

// The written range is the run of written words after the longest run of
// marked ones. Picks a word about 70% into it, far from the read pointer.
function automatic int ob_pick_written();
  /* verilator no_inline_task */
  int changed[$];
  int gap_end;
  int longest;
  int first;
  int n;
  for (int a = 0; a < 2048; a++) if (ob_word(a) !== ob_before[a]) changed.push_back(a);
  n = changed.size();
  if (n < 8) return -1;
  longest = -1;
  first   = 0;
  for (int i = 0; i < n; i++) begin
    int previous;
    int gap;
    previous = changed[(i + n - 1) % n];
    gap      = (changed[i] - previous + 2048) % 2048;
    if (gap > longest) begin
      longest = gap;
      first   = i;
    end
  end
  gap_end = first;
  return changed[(gap_end + (n * 7) / 10) % n];
endfunction

task automatic test_err_ob_double();
  int address;
  setup(ERR_WIDTH, ERR_HEIGHT);
  u_source.send_frame(error_frame(0));
  drain(1);
  ob_save();
  u_sink.mode = READY_HOLD;
  u_source.send_frame(error_frame(1));
  wait_cycles(2000);
  address = ob_pick_written();
  if (address < 0) begin
    fail("no output-buffer word was written for frame 1");
  end else begin
    $display("output-buffer word %0d corrupted", address);
    ob_flip(address, 9, RAD_HARD ? 22 : -1);
    pm_note_ob_ded();
  end
  u_sink.mode = READY_ALWAYS;
  drain();
  u_source.send_frame(error_frame(2));
  drain();
  report_stats();
  check_value("packets with an inverted CRC", model_stat(PM_STAT_INVERTED_CRC), 1);
  counter_check(C_OB_UNCORRECTABLE, 1);
  error_counters_zero(32'(1) << C_OB_UNCORRECTABLE);
  counter_check(C_FRAMES_OUT, 3);
  check_sequence(0);
  log_count_check(1);
  if (address >= 0) log_check(0, LOG_OB_UNCORR, address, 1, 24'h00_07FF);
  irq_status_check(7'h02);
endtask

// ----------------------------------------------------------------------------
// Corrected single errors
// ----------------------------------------------------------------------------
// The same stimulus runs twice from reset, the second time with single-bit
// errors in reference, line-buffer and output-buffer words. The packets of
// both runs must be identical.
task automatic single_error_run(input bit inject, output int unsigned words[$]);
  frame_c f;
  int     address;
  setup(ERR_WIDTH, ERR_HEIGHT);
  u_sink.recorded.delete();
  u_sink.record = 1'b1;
  u_source.send_frame(error_frame(0));
  u_source.send_frame(error_frame(1));
  drain(2);
  if (inject) begin
    ref_flip(10, 2, 7);
    ref_flip(33, 6, 70);
  end

  f = error_frame(2);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 30);
  u_source.send_row_data(f, 31, f.data_beats(31));
  u_source.idle(400);
  if (inject) for (int half = 0; half < 2; half++) lb_flip(half, 7, 5, 12);
  u_source.send_row_end(f, 31);
  u_source.send_rows(f, 32, ERR_HEIGHT - 1);
  u_source.send_trailer(f);
  drain(3);

  ob_save();
  u_sink.mode = READY_HOLD;
  u_source.send_frame(error_frame(3));
  wait_cycles(2000);
  address = ob_pick_written();
  if (address < 0) fail("no output-buffer word was written for frame 3");
  else if (inject) ob_flip(address, 17);
  u_sink.mode = READY_ALWAYS;
  u_source.send_frame(error_frame(4));
  drain(5);
  report_stats();
  check_clean_run(5);

  if (inject) begin
    counter_check(C_REF_CORRECTED, 2);
    counter_check(C_LB_CORRECTED, 1);
    counter_check(C_OB_CORRECTED, 1);
    error_counters_zero((32'(1) << C_REF_CORRECTED) | (32'(1) << C_LB_CORRECTED) |
                        (32'(1) << C_OB_CORRECTED));
    log_count_check(0);
    irq_status_check(7'h40);
  end else begin
    error_counters_zero();
    irq_status_check(7'h00);
  end
  u_sink.record = 1'b0;
  words = u_sink.recorded;
endtask

task automatic test_err_single_corrected();
  int unsigned clean[$];
  int unsigned upset[$];
  if (!RAD_HARD) begin
    fail("single-bit correction needs the RAD_HARD=1 build");
    return;
  end
  single_error_run(1'b0, clean);
  // the second run's reset clears the model, so take its findings first
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches in the run without upsets", pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end
  single_error_run(1'b1, upset);
  check_value("packet words with upsets against without", upset.size(), clean.size());
  foreach (clean[i]) begin
    if (i >= upset.size()) break;
    if (upset[i] != clean[i]) begin
      fail($sformatf("packet word %0d is %08h with upsets, %08h without", i, upset[i], clean[i]));
      break;
    end
  end
endtask
