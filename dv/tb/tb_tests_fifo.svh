// ============================================================================
// tb_tests_fifo.svh : coder FIFO against a lost credit
// ============================================================================

localparam int FIFO_FRAMES    = 24;
localparam int FIFO_ROI       = 128;
localparam int FIFO_REFRESH   = FIFO_ROI / 8;  // frames, one block row each
localparam int FIFO_WDOG      = 2000;
localparam int FIFO_HOLD_FULL  = 2000;   // cycles with the FIFO full before the link resumes
localparam int FIFO_HOLD_LIMIT = 60_000;
localparam int FIFO_RUN_LIMIT = 200_000;

// Copies of the admission timer, in the RAD_HARD build alone. Both branches
// declare the same block, so that the call elaborates in either build.
if (RAD_HARD) begin : g_fifo_copies
  task automatic timer_zero();
    u_dut.u_bcode.u_fifo.u_quiet_reg.g_tmr.copy0_q = '0;
    u_dut.u_bcode.u_fifo.u_quiet_reg.g_tmr.copy1_q = '0;
    u_dut.u_bcode.u_fifo.u_quiet_reg.g_tmr.copy2_q = '0;
  endtask
end else begin : g_fifo_copies
  task automatic timer_zero();
    fail("no copies to strike in this build");
  endtask
end

int     fifo_frame       = -1;
int     fifo_resume      = -1;
longint fifo_struck      = -1;
longint fifo_headers     = 0;
bit     fifo_sender_done = 1'b0;
bit     fifo_watch       = 1'b0;
int     fifo_most        = 0;
int     fifo_refusals    = 0;
int     fifo_in_flight   = 0;
int     fifo_full_cycles = 0;

// Records the coder FIFO holds, by its pointers, and the records it refused
always @(posedge clk) begin
  if (fifo_watch && rst_n === 1'b1) begin
    if (int'(u_dut.u_bcode.fifo_used) > fifo_most) fifo_most = int'(u_dut.u_bcode.fifo_used);
    if (u_dut.u_bcode.mode_bcode_hdr_valid === 1'b1 && u_dut.u_bcode.fifo_used >= CODER_CREDIT)
      fifo_refusals++;
  end
end

// The deposit of the review: the link is held from the third header on, and
// one cycle after an admission the three copies of the admission timer are
// set to 0 while records are between admission and push. The checks that the
// deposit itself breaks (count against occupancy, no record against a full
// FIFO) are turned off. The write-side checks stay on.
task automatic fifo_strike();
  int full_cycles;
  wait (headers_accepted >= fifo_headers + 3);
  u_sink.mode = READY_HOLD;
  do next_cycle();
  while (!(u_dut.u_bcode.seq_core_rec.valid === 1'b1 && u_dut.u_bcode.fifo_used < 3));
  next_cycle();
  $assertoff(0, u_dut.u_bcode.u_assert.a_fifo_no_overflow);
  $assertoff(0, u_dut.u_bcode.u_assert.a_fifo_within_outstanding);
  $assertoff(0, u_dut.u_bcode.u_assert.a_outstanding_bound);
  $assertoff(0, u_dut.u_bcode.u_assert.a_quiet_count);
  $assertoff(0, u_dut.u_bcode.u_assert.a_push_within_quiet);
  fifo_in_flight = int'(u_dut.u_bcode.fifo_outstanding) - int'(u_dut.u_bcode.fifo_used);
  g_fifo_copies.timer_zero();
  fifo_frame  = int'(headers_accepted - fifo_headers) - 1;
  fifo_struck = cycle;
  full_cycles = 0;
  for (int held = 0; held < FIFO_HOLD_LIMIT && full_cycles < FIFO_HOLD_FULL; held++) begin
    next_cycle();
    if (u_dut.u_bcode.fifo_used >= CODER_CREDIT) full_cycles++;
  end
  fifo_full_cycles = full_cycles;
  u_sink.mode = READY_ALWAYS;
endtask

// The model learns of a watchdog restart when the input is held for it
task automatic fifo_watch_restart();
  @(posedge clk iff u_dut.u_seq.seq_ingest_hold === 1'b1);
  note_watchdog_restart();
  @(posedge clk iff u_dut.u_seq.discard === 1'b1);
  @(posedge clk iff (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd1));
  fifo_resume = int'(s_axis_tdata[31:0]);
endtask

// Frames the model did not decode or found wrong, by the frame number its
// error text begins with. An error that names no frame is charged to the
// frame named last before it.
function automatic void fifo_wrong_frames(input int frames, output int wrong[$]);
  int frame_number;
  int last_frame;
  bit seen[int];
  last_frame = (fifo_frame > 0) ? fifo_frame - 1 : 0;
  for (int n = 0; n < pm_errors(); n++) begin
    string text;
    text = pm_error_text(n);
    if (text.len() > 6 && text.substr(0, 5) == "frame " && $sscanf(text.substr(6, text.len() - 1), "%d",
                                                                 frame_number) == 1 &&
        frame_number >= 0 && frame_number < frames) begin
      last_frame = frame_number;
    end
    seen[last_frame] = 1'b1;
  end
  for (int f = 0; f < frames; f++) if (pm_frame_decoded(f) != 1) seen[f] = 1'b1;
  wrong.delete();
  foreach (seen[f]) wrong.push_back(f);
  wrong.sort();
endfunction

// ----------------------------------------------------------------------------
// cf_timer_zero
// ----------------------------------------------------------------------------
// Design review finding 37 at 128 x 128 with the watchdog restart enabled.
// The coder FIFO must never hold more than ten records, every record it
// refuses is counted and logged as a coder FIFO error with no failed line,
// and every frame from the refresh period plus one frame after the strike
// on, or from the first frame after a watchdog restart, decodes exactly.
task automatic test_cf_timer_zero();
  longint start;
  longint restarts;
  longint expiries;
  longint uncorrectable;
  int     wrong[$];
  int     clean_from;
  int     logged;
  bit     [31:0] status;
  bit     [31:0] word0;

  if (!RAD_HARD) begin
    fail("the timer copies need the RAD_HARD build");
    return;
  end
  max_cycles = cycle + longint'(FIFO_RUN_LIMIT) + 40_000;
  setup(FIFO_ROI, FIFO_ROI);
  reg_write(A_WDOG_LIMIT, 32'(FIFO_WDOG));
  reg_write(A_CTRL, 32'h1);
  u_sink.mode      = READY_ALWAYS;
  fifo_headers     = headers_accepted;
  fifo_sender_done = 1'b0;
  fifo_most        = 0;
  fifo_refusals    = 0;
  fifo_watch       = 1'b1;
  start            = cycle;

  fork
    begin
      fork
        begin
          send_workload(PM_WL_BEAMLINE, 0, FIFO_FRAMES, FIFO_ROI, FIFO_ROI);
          fifo_sender_done = 1'b1;
        end
        fifo_strike();
        fifo_watch_restart();
      join_none
      while (!(fifo_sender_done && pm_frame_decoded(FIFO_FRAMES - 1) == 1) && cycle - start < FIFO_RUN_LIMIT)
        next_cycle();
      check(fifo_sender_done, $sformatf("input still stalled after %0d cycles, %0d headers of %0d accepted",
                                        cycle - start, headers_accepted - fifo_headers, FIFO_FRAMES));
      u_source.abort = 1'b1;
      wait (fifo_sender_done);
      drain(-1);
      disable fork;
    end
  join
  fifo_watch = 1'b0;

  read_counter(C_RESTARTS, restarts);
  read_counter(C_WATCHDOG_EXPIRIES, expiries);
  read_counter(C_CF_UNCORRECTABLE, uncorrectable);
  fifo_wrong_frames(FIFO_FRAMES, wrong);
  if (fifo_resume >= 0) clean_from = fifo_resume;
  else clean_from = fifo_frame + FIFO_REFRESH + 1;
  $display("cf_timer_zero: struck at cycle %0d in frame %0d with %0d records in flight, FIFO full for %0d cycles of the hold, held at most %0d, %0d refused, CF_UNCORRECTABLE %0d, RESTARTS %0d, clean from frame %0d, frames wrong or lost %p, %0d decoded",
           fifo_struck - start, fifo_frame, fifo_in_flight, fifo_full_cycles, fifo_most, fifo_refusals, uncorrectable,
           restarts, clean_from, wrong, pm_frames_decoded());

  check(fifo_struck >= 0, "timer never struck");
  check(fifo_full_cycles >= FIFO_HOLD_FULL, "the coder FIFO did not fill while the link was held");
  check(fifo_most <= CODER_CREDIT, $sformatf("coder FIFO held %0d records", fifo_most));
  check_value("coder FIFO errors counted", uncorrectable, fifo_refusals);
  check_value("watchdog restarts against expiries", restarts, expiries);
  check(clean_from <= FIFO_FRAMES - 2, $sformatf("recovery from frame %0d, too late to check", clean_from));
  if (wrong.size() != 0 && wrong[wrong.size()-1] >= clean_from)
    fail($sformatf("frame %0d wrong or lost, expected clean from frame %0d", wrong[wrong.size()-1], clean_from));

  // refused records are logged with code 0x0D and an empty line mask
  reg_read(A_LOG_STATUS, status);
  logged = 0;
  for (int entry = 0; entry < int'(status[4:0]) && entry < 16; entry++) begin
    reg_read(A_LOG + addr_t'(8 * entry), word0);
    if (word0[31:24] == LOG_CF_UNCORR) begin
      check(word0[17:10] == 8'h00, $sformatf("log entry %0d of a refused record has line mask %02h",
                                             entry, word0[17:10]));
      logged++;
    end
  end
  if (!status[8]) check_value("refused records logged", logged, fifo_refusals);
  for (int n = 0; n < pm_errors() && n < 6; n++) $display("  model: %s", pm_error_text(n));

  // leave a clean model and the checkers on for the end-of-test checks
  reset_dut();
  $asserton(0);
  u_sink.model_rejects = 0;
endtask

// ----------------------------------------------------------------------------
// cf_credit_transient
// ----------------------------------------------------------------------------
// A transient in the output voter of the coder's credit, one cycle long,
// with the link held and the coder FIFO full. The link is let go for one
// admission at a time until the sequencer's next record is of the point's
// kind, and credit is then forced high in the cycle of its slot, so that the
// record reaches the full FIFO. The record must be refused and reported,
// the FIFO must never hold more than ten records, and the output must be
// exact again within the refresh period plus one frame, or from the first
// frame after the watchdog restart that a lost frame end needs.
localparam int CREDIT_ROI       = 128;
localparam int CREDIT_FRAMES_MAX = 64;
localparam int CREDIT_REFRESH   = CREDIT_ROI / 8;
localparam int CREDIT_RUN_LIMIT = 600_000;
localparam int CREDIT_STEPS     = 2000;

typedef enum int {
  CREDIT_FRAME_START,
  CREDIT_FRAME_END,
  CREDIT_FIRST_BLOCK,
  CREDIT_LAST_BLOCK,
  CREDIT_POINTS
} credit_point_e;

localparam string CREDIT_NAMES[CREDIT_POINTS] = '{
    "frame start", "frame end", "first block of a slice", "last block of a slice"
};

// A lost frame end needs the watchdog restart
localparam bit CREDIT_RESTART[CREDIT_POINTS] = '{1'b0, 1'b1, 1'b0, 1'b0};

int credit_point  = 0;
int credit_frames = 0;

function automatic bit credit_candidate_is(input int point);
  pag_pkg::rec_t candidate;
  candidate = u_dut.u_seq.candidate;
  if (u_dut.u_seq.g_view[3].candidate_valid !== 1'b1) return 1'b0;
  case (point)
    CREDIT_FRAME_START: return candidate.kind == pag_pkg::REC_FRAME_START;
    CREDIT_FRAME_END:   return candidate.kind == pag_pkg::REC_FRAME_END;
    CREDIT_FIRST_BLOCK: return candidate.kind == pag_pkg::REC_BLOCK && candidate.first;
    CREDIT_LAST_BLOCK:  return candidate.kind == pag_pkg::REC_BLOCK && candidate.last && !candidate.first;
    default:            return 1'b0;
  endcase
endfunction

// The FIFO is full and the sequencer waits for credit
function automatic bit credit_stuck();
  return u_dut.u_bcode.fifo_used >= CODER_CREDIT && u_dut.bcode_seq_credit === 1'b0;
endfunction

// Admits the sequencer's next record on a forced credit, one slot at a time
// until it is issued. The coder's own credit must be high.
task automatic credit_admit_one();
  int slots;
  slots = 0;
  while (u_dut.u_bcode.seq_core_rec.valid !== 1'b1 && slots < 64) begin
    while (u_dut.u_seq.g_view[3].slot_edge !== 1'b1) next_cycle();
    force u_dut.bcode_seq_credit = 1'b1;
    next_cycle();
    force u_dut.bcode_seq_credit = 1'b0;
    slots++;
  end
  if (slots >= 64) fail("no record issued in 64 slots on a forced credit");
endtask

task automatic credit_strike();
  int steps;
  int waited;
  wait (headers_accepted >= fifo_headers + 3);

  // the link is held until the coder FIFO is full and credit is withdrawn
  u_sink.mode = READY_HOLD;
  waited = 0;
  while (!credit_stuck() && waited < FIFO_HOLD_LIMIT) begin
    next_cycle();
    waited++;
  end
  if (!credit_stuck()) begin
    fail("the coder FIFO did not fill while the link was held");
    u_sink.mode = READY_ALWAYS;
    return;
  end

  // From here credit is forced, so records pass one at a time. The forced
  // credit breaks the coder's handshake checks, which stay off. Its
  // write-side checks stay on.
  $assertoff(0, u_dut.u_bcode.u_assert.a_admit_with_credit);
  $assertoff(0, u_dut.u_bcode.u_assert.a_credit_matches_count);
  force u_dut.bcode_seq_credit = 1'b0;
  steps = 0;
  forever begin
    // every admitted record pushed
    wait_cycles(2 * pag_pkg::SLOT_CYCLES + 40);
    if (u_dut.u_bcode.fifo_used < CODER_CREDIT) begin
      credit_admit_one();
      continue;
    end
    if (credit_candidate_is(credit_point)) break;
    steps++;
    if (steps > CREDIT_STEPS) begin
      fail($sformatf("no %s reached the sequencer in %0d steps", CREDIT_NAMES[credit_point], steps));
      release u_dut.bcode_seq_credit;
      u_sink.mode = READY_ALWAYS;
      return;
    end
    // the link takes one word at a time until the coder takes a record
    while (u_dut.u_bcode.fifo_used >= CODER_CREDIT) begin
      u_sink.mode = READY_ALWAYS;
      next_cycle();
      u_sink.mode = READY_HOLD;
      wait_cycles(4);
    end
  end

  // one cycle of credit in the record's slot, with the FIFO full
  $assertoff(0, u_dut.u_bcode.u_assert.a_fifo_no_overflow);
  $assertoff(0, u_dut.u_bcode.u_assert.a_fifo_within_outstanding);
  $assertoff(0, u_dut.u_bcode.u_assert.a_outstanding_bound);
  $assertoff(0, u_dut.u_bcode.u_assert.a_quiet_count);
  while (u_dut.u_seq.g_view[3].slot_edge !== 1'b1) next_cycle();
  force u_dut.bcode_seq_credit = 1'b1;
  next_cycle();
  force u_dut.bcode_seq_credit = 1'b0;
  if (u_dut.u_bcode.seq_core_rec.valid !== 1'b1) fail("no record issued on the forced credit");
  fifo_frame  = int'(headers_accepted - fifo_headers) - 1;
  fifo_struck = cycle;

  // held until the record has met the full FIFO
  wait_cycles(2 * pag_pkg::SLOT_CYCLES + 40);
  release u_dut.bcode_seq_credit;
  u_sink.mode = READY_ALWAYS;
endtask

task automatic credit_run(input int point);
  longint start;
  longint restarts;
  longint expiries;
  longint uncorrectable_before;
  longint uncorrectable;
  int     wrong[$];
  int     clean_from;
  string  verdict;

  setup(CREDIT_ROI, CREDIT_ROI);
  reg_write(A_WDOG_LIMIT, 32'(FIFO_WDOG));
  reg_write(A_CTRL, 32'h1);
  u_sink.mode      = READY_ALWAYS;
  credit_point     = point;
  fifo_frame       = -1;
  fifo_resume      = -1;
  fifo_struck      = -1;
  fifo_headers     = headers_accepted;
  fifo_sender_done = 1'b0;
  fifo_most        = 0;
  fifo_refusals    = 0;
  fifo_watch       = 1'b1;
  start            = cycle;

  fork
    begin
      fork
        // frames go on until the refresh period plus three frames after the strike
        begin
          credit_frames = 0;
          while (credit_frames < CREDIT_FRAMES_MAX
                 && (fifo_struck < 0 || credit_frames < fifo_frame + CREDIT_REFRESH + 4)) begin
            send_workload(PM_WL_BEAMLINE, credit_frames, 1, CREDIT_ROI, CREDIT_ROI);
            credit_frames++;
          end
          fifo_sender_done = 1'b1;
        end
        credit_strike();
        fifo_watch_restart();
      join_none
      while (!(fifo_sender_done && pm_frame_decoded(credit_frames - 1) == 1)
             && cycle - start < CREDIT_RUN_LIMIT)
        next_cycle();
      check(fifo_sender_done, $sformatf("%s: input still stalled after %0d cycles, %0d headers of %0d accepted",
                                        CREDIT_NAMES[point], cycle - start, headers_accepted - fifo_headers,
                                        credit_frames));
      u_source.abort = 1'b1;
      wait (fifo_sender_done);
      drain(-1);
      disable fork;
    end
  join
  fifo_watch = 1'b0;

  read_counter(C_RESTARTS, restarts);
  read_counter(C_WATCHDOG_EXPIRIES, expiries);
  read_counter(C_CF_UNCORRECTABLE, uncorrectable);
  fifo_wrong_frames(credit_frames, wrong);
  if (fifo_resume >= 0) clean_from = fifo_resume;
  else clean_from = fifo_frame + CREDIT_REFRESH + 1;

  verdict = "";
  if (fifo_struck < 0) verdict = "never struck";
  else if (fifo_most > CODER_CREDIT) verdict = $sformatf("coder FIFO held %0d records", fifo_most);
  else if (fifo_refusals != 1) verdict = $sformatf("%0d records refused, expected 1", fifo_refusals);
  else if (uncorrectable != 1) verdict = $sformatf("CF_UNCORRECTABLE %0d, expected 1", uncorrectable);
  else if (CREDIT_RESTART[point] && restarts != 1) verdict = $sformatf("RESTARTS %0d, expected 1", restarts);
  else if (!CREDIT_RESTART[point] && restarts != 0) verdict = $sformatf("RESTARTS %0d, expected 0", restarts);
  else if (restarts != expiries) verdict = $sformatf("RESTARTS %0d but %0d watchdog expiries", restarts, expiries);
  else if (clean_from > credit_frames - 2) verdict = $sformatf("recovery from frame %0d, too late to check", clean_from);
  else if (wrong.size() != 0 && wrong[wrong.size()-1] >= clean_from)
    verdict = $sformatf("frame %0d wrong or lost, expected clean from frame %0d", wrong[wrong.size()-1], clean_from);
  $display("credit point %0d (%s): struck at cycle %0d in frame %0d, FIFO held at most %0d, %0d refused, CF_UNCORRECTABLE %0d, RESTARTS %0d, clean from frame %0d, frames wrong or lost %p, %0d decoded%s",
           point, CREDIT_NAMES[point], fifo_struck - start, fifo_frame, fifo_most, fifo_refusals,
           uncorrectable, restarts, clean_from, wrong, pm_frames_decoded(),
           (verdict == "") ? "" : {": ", verdict});
  if (verdict != "") begin
    fail($sformatf("credit point %0d (%s): %s", point, CREDIT_NAMES[point], verdict));
    for (int n = 0; n < pm_errors() && n < 4; n++) $display("  model: %s", pm_error_text(n));
  end
  u_source.abort = 1'b0;
  $asserton(0);
endtask

// +credit_point=N runs one point alone
task automatic test_cf_credit_transient();
  int only;
  if (!$value$plusargs("credit_point=%d", only)) only = -1;
  max_cycles = cycle + longint'(CREDIT_POINTS) * (CREDIT_RUN_LIMIT + 20_000);
  for (int point = 0; point < CREDIT_POINTS; point++) begin
    if (only >= 0 && point != only) continue;
    credit_run(point);
  end

  // leave a clean model and the checkers on for the end-of-test checks
  reset_dut();
  $asserton(0);
  u_sink.model_rejects = 0;
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_fifo(output bit found);
  found = 1'b1;
  case (base_name)
    "cf_timer_zero":       fork test_cf_timer_zero(); join
    "cf_credit_transient": fork test_cf_credit_transient(); join
    default: found = 1'b0;
  endcase
endtask
