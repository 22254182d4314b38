// ============================================================================
// tb_tests_reset.svh : reset and restart under traffic
// ============================================================================

// ----------------------------------------------------------------------------
// Port state while closed
// ----------------------------------------------------------------------------
function automatic void check_ports_closed(input string when);
  if (s_axis_tready !== 1'b0) fail($sformatf("s_axis_tready is %b %s", s_axis_tready, when));
  if (m_axis_tvalid !== 1'b0) fail($sformatf("m_axis_tvalid is %b %s", m_axis_tvalid, when));
  if (pready !== 1'b0) fail($sformatf("pready is %b %s", pready, when));
  if (pslverr !== 1'b0) fail($sformatf("pslverr is %b %s", pslverr, when));
  if (prdata !== 32'h0) fail($sformatf("prdata is %h %s", prdata, when));
  if (irq !== 1'b0) fail($sformatf("irq is %b %s", irq, when));
endfunction

// ----------------------------------------------------------------------------
// reset_mid_frame
// ----------------------------------------------------------------------------
// rst_n falls in the third frame under random backpressure. From then on a
// header beat, an APB write and a ready link are offered in every cycle:
// none may complete before edge 4 after rst_n rises, and all complete there.
task automatic test_reset_mid_frame();
  frame_c    f;
  bit        apb_err;
  bit        first_done;
  setup(64, 64);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 70;
  fork
    begin
      for (int i = 0; i < 10 && !u_source.abort; i++) begin
        f = workload_frame(PM_WL_BEAMLINE, i, 64, 64);
        f.gap_percent = 5;
        u_source.send_frame(f);
      end
    end
    begin
      wait (headers_accepted >= 3 && u_source.frame_row >= 20);
      assert_reset();
      u_source.abort = 1'b1;
    end
  join
  $display("rst_n asserted in frame 2 after row %0d", u_source.frame_row);

  // offers held through reset
  u_source.abort = 1'b0;
  u_sink.mode    = READY_ALWAYS;
  u_sink.clear_stats();
  next_number    = 0;
  flush_cycles   = 100;
  first_done     = 1'b0;
  fork
    begin
      u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 20, 256, 256));
      first_done = 1'b1;
    end
    u_apb.write(A_FLUSH_TIMEOUT, 32'd100, apb_err);
  join_none
  repeat (6) begin
    @(posedge clk);
    check_ports_closed("while rst_n is low");
  end

  release_reset();
  for (int edge_number = 1; edge_number <= 4; edge_number++) begin
    @(posedge clk);
    if (edge_number < 4) begin
      check_ports_closed($sformatf("at edge %0d after rst_n rose", edge_number));
    end else begin
      if (!(s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1))
        fail("the header offered since reset is not accepted at edge 4");
      if (pready !== 1'b1) fail("the APB write offered since reset does not complete at edge 4");
      if (!(m_axis_tvalid === 1'b1 && m_axis_tdata === IDLE_WORD))
        fail($sformatf("no idle word at edge 4 (valid %b, data %h)", m_axis_tvalid, m_axis_tdata));
    end
  end
  #1;
  check_value("cycle of the APB write after reset", u_apb.done_cycle, cycle - 1);
  check(!apb_err, "the APB write after reset returned pslverr");

  wait (first_done);
  send_workload(PM_WL_BEAMLINE, 21, 2, 256, 256);
  drain(3);
  report_stats();
  check_frames_decoded(3);
  check_sequence(0);
  counter_check(C_FRAMES_IN, 3);
  counter_check(C_FRAMES_OUT, 3);
  reg_check(A_FLUSH_TIMEOUT, 32'd100, "FLUSH_TIMEOUT written in the first open cycle");
  error_counters_zero();
  log_count_check(0);
endtask

// ----------------------------------------------------------------------------
// restart_mid_frame
// ----------------------------------------------------------------------------
// COMMAND.RESTART in the third frame with beats offered in every cycle.
// COMMAND is polled back to back: no beat may be accepted from the cycle
// after the write while it reads 1, and the input opens when it reads 0.
// The specification does not say which cycle of a transfer a read samples,
// so a read may show the state of its setup cycle.
task automatic test_restart_mid_frame();
  bit [31:0] value;
  bit        err;
  longint    write_edge;
  longint    last_busy_edge;
  longint    first_idle_edge;
  longint    dropped;
  int        polls;
  setup(64, 64);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 70;
  fork
    send_workload(PM_WL_BEAMLINE, 0, 6, 64, 64);
    begin
      wait (headers_accepted >= 3 && u_source.frame_row >= 20);
      next_cycle();
      u_apb.write(A_COMMAND, 32'h1, err);
      write_edge = u_apb.done_cycle;
      check(!err, "COMMAND.RESTART write returned pslverr");
      last_busy_edge  = write_edge;
      first_idle_edge = -1;
      polls           = 0;
      while (first_idle_edge < 0 && polls < 5000) begin
        reg_read(A_COMMAND, value);
        polls++;
        if (value[0]) last_busy_edge = u_apb.done_cycle;
        else first_idle_edge = u_apb.done_cycle;
      end
      $display("restart written at cycle %0d, COMMAND.RESTART last read 1 at %0d, first read 0 at %0d",
               write_edge, last_busy_edge, first_idle_edge);
      if (first_idle_edge < 0) fail("the restart did not complete in 5000 polls");
    end
  join
  drain();
  report_stats();

  check(first_beat_after_restart > write_edge + 1,
        $sformatf("beat accepted at cycle %0d, the cycle after the restart write", first_beat_after_restart));
  check(first_beat_after_restart >= last_busy_edge,
        $sformatf("beat accepted at cycle %0d before COMMAND.RESTART read 1 at %0d",
                  first_beat_after_restart, last_busy_edge));
  check(first_idle_edge < 0 || first_beat_after_restart <= first_idle_edge + 2,
        $sformatf("input still closed at cycle %0d, after COMMAND.RESTART read 0 at %0d",
                  first_beat_after_restart, first_idle_edge));

  // beats of the cut frame after the restart are out of frame
  dropped = -1;
  foreach (header_beats[i]) begin
    if (header_beats[i] >= restart_beats) begin
      dropped = header_beats[i] - restart_beats;
      break;
    end
  end
  counter_check(C_DROPPED_BEATS, dropped);
  counter_check(C_RESTARTS, 1);
  counter_check(C_FRAMES_IN, 6);
  counter_check(C_FRAMES_OUT, 6);
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 1);
  check(pm_frames_decoded() >= 5, "fewer than 5 frames decoded");
  check_sequence(0);
  error_counters_zero((32'(1) << C_DROPPED_BEATS) | (32'(1) << C_RESTARTS) |
                      (32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS) |
                      (32'(1) << C_MISSING_SLICES));
  log_count_check(1);
  log_check(0, LOG_RESTART, 0, 2);
  irq_status_check(7'h20);
  reg_check(A_COMMAND, 32'h0, "COMMAND after the restart");
  reg_check(A_STATUS, 32'h0, "STATUS.restart in progress", 32'h0000_0004);
endtask
