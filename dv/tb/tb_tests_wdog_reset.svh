// ============================================================================
// tb_tests_wdog_reset.svh : hang recovery with reset register values
// ============================================================================

// Reset values and the legal stall bound of the specification (sections 11.1
// and 12.2). No test here writes a register, so the full ROI is coded and a
// full-ROI frame takes at least 8,192 cycles at the input.
localparam int WRESET_LIMIT     = 32'h0001_0000;
localparam int WRESET_FLUSH     = 32'h0000_0800;
localparam int WRESET_BOUND     = 1200;
localparam int WRESET_ROI       = 256;
localparam int WRESET_REFRESH   = WRESET_ROI / 8;
localparam int WRESET_FRAME     = 8192;
localparam int WRESET_EXPIRY    = 8;  // last counted cycle to the input held
localparam int WRESET_RESUME    = 1800;  // restart and sweep
localparam int WRESET_LINK_HOLD = 3 * WRESET_LIMIT;

typedef enum int {
  WRESET_RECOVERY,   // frame end lost, link always ready
  WRESET_PAUSING,    // frame end lost, link pausing at random
  WRESET_LINK_HELD,  // no upset, link held for three limits
  WRESET_NOISE       // no upset, noise frames, link ready in half the cycles
} wreset_case_e;

bit     wreset_watch     = 1'b0;
longint wreset_writes    = 0;
longint wreset_counted   = 0;  // cycles the watchdog counts in the present stall
longint wreset_peak      = 0;  // longest counted stall without an upset
bit     wreset_struck    = 1'b0;
int     wreset_frame     = -1;  // frame whose end record was struck
longint wreset_hold_at   = -1;  // cycle at which the restart held the input
longint wreset_stall_run = -1;  // counted cycles of the stall at that cycle
int     wreset_resume    = -1;  // frame number of the first header after it
longint wreset_resume_at = -1;
longint wreset_rejects   = 0;
bit     wreset_sent      = 1'b0;

// APB writes, and the stall as section 11.1 counts it: a waiting cycle
// counts with the link ready and holds the count without it
always @(posedge clk) begin
  if (wreset_watch) begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1) wreset_writes++;
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0 && u_dut.seq_mon_admit !== 1'b1) begin
      if (m_axis_tready === 1'b1) wreset_counted++;
    end else begin
      wreset_counted = 0;
    end
    if (!wreset_struck && wreset_counted > wreset_peak) wreset_peak = wreset_counted;
  end
end

// The end record of a frame, turned into a missing slice in the sequencer's
// single-copy record register, once two headers are in
task automatic wreset_strike();
  wait (headers_accepted >= 2);
  do next_cycle();
  while (!(u_dut.u_seq.seq_core_rec.valid === 1'b1 && u_dut.u_seq.seq_core_rec.kind == pag_pkg::REC_FRAME_END));
  wreset_frame = int'(u_dut.u_seq.seq_core_desc[u_dut.u_seq.seq_core_rec.tag].frame_number);
  $assertoff(0);
  u_dut.u_seq.seq_core_rec.kind = pag_pkg::REC_MISSING;
  wreset_struck = 1'b1;
  $display("frame end of frame %0d struck at cycle %0d", wreset_frame, cycle);
endtask

// The model learns of the restart when the input is held for it
task automatic wreset_watch_restart();
  @(posedge clk iff u_dut.u_seq.seq_ingest_hold === 1'b1);
  wreset_hold_at   = cycle;
  wreset_stall_run = wreset_counted;
  note_watchdog_restart();
  @(posedge clk iff (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd1));
  wreset_resume    = int'(s_axis_tdata[31:0]);
  wreset_resume_at = cycle;
  wreset_rejects   = u_sink.model_rejects;
endtask

// Frames decoded wrong or not at all. A model error names its frame, and
// one that names none is charged to the frame named before it.
function automatic void wreset_wrong_frames(input int frames, output int wrong[$]);
  /* verilator no_inline_task */
  int last_frame;
  int frame_number;
  bit seen[int];
  last_frame = 0;
  for (int n = 0; n < pm_errors(); n++) begin
    string text;
    text = pm_error_text(n);
    if (text.len() > 6 && text.substr(0, 5) == "frame " &&
        $sscanf(text.substr(6, text.len() - 1), "%d", frame_number) == 1 &&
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

task automatic wreset_run(input wreset_case_e which, input int frames);
  longint start;
  longint restarts;
  longint expiries;
  longint run_limit;
  int     wrong[$];
  int     clean_from;
  bit     upset;

  upset = (which inside {WRESET_RECOVERY, WRESET_PAUSING});
  reset_dut();
  flush_cycles     = WRESET_FLUSH;
  wreset_writes    = 0;
  wreset_counted   = 0;
  wreset_peak      = 0;
  wreset_struck    = 1'b0;
  wreset_frame     = -1;
  wreset_hold_at   = -1;
  wreset_stall_run = -1;
  wreset_resume    = -1;
  wreset_resume_at = -1;
  wreset_sent      = 1'b0;
  wreset_watch     = 1'b1;
  u_sink.mode      = READY_ALWAYS;
  if (which inside {WRESET_PAUSING, WRESET_NOISE}) begin
    u_sink.ready_percent = (which == WRESET_NOISE) ? 50 : 75;
    u_sink.mode          = READY_RANDOM;
  end
  start     = cycle;
  run_limit = 2 * longint'(frames) * WRESET_FRAME + 4 * WRESET_LIMIT + WRESET_LINK_HOLD;
  max_cycles = cycle + run_limit + 100_000;

  fork
    begin
      fork
        begin
          send_workload((which == WRESET_NOISE) ? PM_WL_NOISE : PM_WL_BEAMLINE, 0, frames, WRESET_ROI,
                        WRESET_ROI);
          wreset_sent = 1'b1;
        end
        if (upset) begin
          wreset_strike();
        end
        if (upset) begin
          wreset_watch_restart();
        end

        // the link held while frame 1 fills the output buffer and the
        // input waits behind it
        if (which == WRESET_LINK_HELD) begin
          longint waited;
          wait (headers_accepted >= 2);
          u_sink.mode = READY_HOLD;
          waited = 0;
          repeat (WRESET_LINK_HOLD) begin
            next_cycle();
            if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0) waited++;
          end
          check(waited >= 2 * WRESET_LIMIT,
                $sformatf("the input waited %0d cycles behind the held link, expected at least %0d", waited,
                          2 * WRESET_LIMIT));
          u_sink.mode = READY_ALWAYS;
        end
      join_none
      while (!(wreset_sent && pm_frame_decoded(frames - 1) == 1) && cycle - start < run_limit) next_cycle();
      check(wreset_sent, $sformatf("input still stalled after %0d cycles, %0d headers of %0d accepted",
                                   cycle - start, headers_accepted, frames));
      u_source.abort = 1'b1;
      wait (wreset_sent);
      drain(-1);
      disable fork;
    end
  join
  wreset_watch = 1'b0;

  check_value("APB writes after reset", wreset_writes, 0);
  read_counter(C_RESTARTS, restarts);
  read_counter(C_WATCHDOG_EXPIRIES, expiries);
  wreset_wrong_frames(frames, wrong);
  $display("%s: longest counted stall before any upset %0d cycles, frame %0d struck, input held at cycle %0d after %0d counted cycles, resumed with frame %0d at cycle %0d, RESTARTS %0d, expiries %0d, frames wrong or lost %p",
           test_name, wreset_peak, wreset_frame, wreset_hold_at - start, wreset_stall_run, wreset_resume,
           wreset_resume_at - start, restarts, expiries, wrong);

  // no legal stall reaches the bound, let alone WDOG_LIMIT
  check(wreset_peak <= WRESET_BOUND,
        $sformatf("a legal stall counted %0d cycles, above the bound of %0d", wreset_peak, WRESET_BOUND));

  if (!upset) begin
    check_value("RESTARTS without an upset", restarts, 0);
    check_value("WATCHDOG_EXPIRIES without an upset", expiries, 0);
    check(wrong.size() == 0, $sformatf("frames %p wrong without an upset", wrong));
    check_frames_decoded(frames);
    check_sequence(0);
    u_source.abort = 1'b0;
    return;
  end

  // one expiry after exactly WDOG_LIMIT counted cycles, and a restart
  check(wreset_frame >= 0, "the frame end was never struck");
  check_value("RESTARTS", restarts, 1);
  check_value("WATCHDOG_EXPIRIES", expiries, 1);
  log_count_check(2);
  log_check(0, LOG_WATCHDOG, 0, wreset_frame + 3);
  log_check(1, LOG_RESTART, 1, wreset_frame + 3, 24'h00_0001);
  check(wreset_hold_at >= 0, "the watchdog never restarted the block");
  check(wreset_stall_run >= WRESET_LIMIT && wreset_stall_run <= WRESET_LIMIT + WRESET_EXPIRY,
        $sformatf("the restart held the input after %0d counted cycles of the stall, expected %0d to %0d",
                  wreset_stall_run, WRESET_LIMIT, WRESET_LIMIT + WRESET_EXPIRY));

  // coding resumes with the next header
  check(wreset_resume >= 0, "no header accepted after the restart");
  check(wreset_resume_at - wreset_hold_at <= WRESET_RESUME,
        $sformatf("the first header after the restart came %0d cycles after the hold, expected at most %0d",
                  wreset_resume_at - wreset_hold_at, WRESET_RESUME));
  check_value("model rejects after the restart", u_sink.model_rejects - wreset_rejects, 0);

  // every frame from the restart on decodes exactly, and so does every frame
  // from the refresh period plus one frame after the upset on
  clean_from = wreset_resume;
  if (wreset_frame + WRESET_REFRESH + 1 < clean_from) clean_from = wreset_frame + WRESET_REFRESH + 1;
  if (which == WRESET_RECOVERY)
    check(wreset_frame + WRESET_REFRESH + 1 < frames,
          $sformatf("frame %0d struck, too late to check the refresh period in %0d frames", wreset_frame,
                    frames));
  check(clean_from < frames, "no frame after the restart to check");
  foreach (wrong[i]) begin
    if (wrong[i] >= clean_from)
      fail($sformatf("frame %0d wrong or lost, expected exact from frame %0d", wrong[i], clean_from));
  end
  if (pm_errors() > 0) $display("  first model error: %s", pm_error_text(0));

  // leave a clean model and the checkers on for the end-of-test checks
  u_source.abort = 1'b0;
  reset_dut();
  $asserton(0);
  u_sink.model_rejects = 0;
endtask

// ----------------------------------------------------------------------------
// wdog_reset_recovery, wdog_reset_pausing_link, wdog_reset_link_held,
// wdog_reset_noise_link
// ----------------------------------------------------------------------------
// From reset with no register write. A frame end lost to an upset stalls
// the input after three more headers, and the watchdog restarts the block
// with its reset settings, with the link always ready or pausing at random.
// A link held for three times WDOG_LIMIT restarts nothing, and neither do
// noise frames coded all INTRA behind a link ready in half the cycles, the
// heaviest load on the coder drain.
task automatic test_wdog_reset(input wreset_case_e which);
  if (!RAD_HARD) begin
    fail("the frame-end upset needs the RAD_HARD build");
    return;
  end
  case (which)
    WRESET_RECOVERY: wreset_run(which, WRESET_REFRESH + 4);
    WRESET_PAUSING:  wreset_run(which, 8);
    WRESET_NOISE:    wreset_run(which, 3);
    default:         wreset_run(which, 4);
  endcase
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_wdog_reset(output bit found);
  found = 1'b1;
  case (base_name)
    "wdog_reset_recovery":     fork test_wdog_reset(WRESET_RECOVERY); join
    "wdog_reset_pausing_link": fork test_wdog_reset(WRESET_PAUSING); join
    "wdog_reset_link_held":    fork test_wdog_reset(WRESET_LINK_HELD); join
    "wdog_reset_noise_link":   fork test_wdog_reset(WRESET_NOISE); join
    default: found = 1'b0;
  endcase
endtask
