// ============================================================================
// tb_tests_reset.svh : reset and restart under traffic
// ============================================================================

// ----------------------------------------------------------------------------
// Port state while closed
// ----------------------------------------------------------------------------
function automatic void check_ports_closed(input string when);
  /* verilator no_inline_task */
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

`ifndef PAG_NETLIST
// ----------------------------------------------------------------------------
// restart_after_end
// ----------------------------------------------------------------------------
// End records issued by the sequencer, blocks entering the coder and frames
// the coder has finished
int     end_issue_frame  = -1;
longint end_issue_cycle  = -1;
int     last_block_frame = -1;
int     last_block_mode  = -1;
longint frames_done      = 0;
longint frame_done_cycle = -1;

always @(posedge clk) begin
  if (u_dut.seq_core_rec.valid === 1'b1 && u_dut.seq_core_rec.kind == pag_pkg::REC_FRAME_END) begin
    end_issue_frame = int'(u_dut.seq_core_desc[u_dut.seq_core_rec.tag].frame_number);
    end_issue_cycle = cycle;
  end
  if (u_dut.mode_bcode_hdr_valid === 1'b1 && u_dut.mode_bcode_hdr.kind == pag_pkg::REC_BLOCK) begin
    last_block_frame = int'(u_dut.seq_core_desc[u_dut.mode_bcode_hdr.tag].frame_number);
    last_block_mode  = int'(u_dut.mode_bcode_hdr.mode);
  end
  if (u_dut.bcode_seq_frame_done === 1'b1) begin
    frames_done++;
    frame_done_cycle = cycle;
  end
end

// COMMAND.RESTART is written 0, 2, 6 and 12 cycles after the end record of
// a frame that is a flat step of 7, so its blocks code LATENT and its last
// block may still be in the encoder and decoder. The frame must end
// normally with its bank counted in every BANK_COUNT read until the coder
// has finished it, and the
// next frame is coded all INTRA with cause bit 9. At 16 x 40 the refresh
// rows of the stepped frames are 1, 3, 0 and 2, so their last block is never
// forced INTRA.
task automatic test_restart_after_end();
  int        delays[$] = '{0, 2, 6, 12};
  int        width;
  int        height;
  int        frames;
  int        held;
  int        latent_last;
  bit [31:0] status;
  bit [31:0] count;
  bit        err;
  width  = 16;
  height = 40;
  setup(width, height);
  u_source.send_frame(flat_frame(40, width, height));
  drain(1);
  frames      = 1;
  held        = 0;
  latent_last = 0;
  reg_read(A_STATUS, status);

  foreach (delays[i]) begin
    frame_c stepped;
    int     stepped_number;
    longint done_before;
    longint write_cycle;
    longint read_cycle;
    int     reads;
    stepped        = flat_frame(47, width, height);
    stepped_number = stepped.number;
    done_before    = frames_done;
    fork
      u_source.send_frame(stepped);
    join_none
    // The frame number is waited on as a plain value, because one simulator
    // evaluates a wait condition before the handle is set
    wait (end_issue_frame == stepped_number);
    next_cycle();
    if (delays[i] > 0) wait_cycles(delays[i]);
    u_apb.write(A_COMMAND, 32'h1, err);
    write_cycle = u_apb.done_cycle;
    check(!err, "COMMAND.RESTART write returned pslverr");

    // the frame's bank stays counted until the coder has finished it, read
    // back to back
    reads = 0;
    do begin
      reg_read(A_BANK_COUNT, count);
      read_cycle = u_apb.done_cycle;
      if (frames_done == done_before) begin
        reads++;
        check_value($sformatf("BANK_COUNT of the active bank %0d cycles after the end record, frame not yet coded",
                              read_cycle - end_issue_cycle),
                    status[0] ? count[11:8] : count[3:0], 1);
      end
    end while (frames_done == done_before && reads < 1000);
    if (reads > 0) held++;
    $display("frame %0d: end record at cycle %0d, restart written at %0d, BANK_COUNT read %0d times before the frame was coded at %0d",
             stepped.number, end_issue_cycle, write_cycle, reads, frame_done_cycle);
    wait_restart_done();
    wait (u_source.jobs_done == u_source.jobs_submitted);
    drain(frames + 1);
    if (last_block_frame == stepped.number && last_block_mode == int'(pag_pkg::MODE_LATENT)) latent_last++;
    reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT once the frame has left");

    // all INTRA after the restart
    u_source.send_frame(flat_frame(40, width, height));
    drain(frames + 2);
    frames += 2;
  end
  report_stats();
  latent_report();

  $display("restarts with the frame not yet coded at the BANK_COUNT read: %0d of %0d, last block LATENT in %0d",
           held, delays.size(), latent_last);
  check(held > 0, "no restart met a frame that the coder had not yet finished");
  check_value("stepped frames whose last block was LATENT", latent_last, delays.size());
  check_clean_run(frames);
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 0);
  check_value("frames skipped by the model", model_stat(PM_STAT_FRAMES_SKIPPED), 0);
  check(model_stat(PM_STAT_BLK_LATENT) > 0, "no LATENT block in the stream");
  counter_check(C_RESTARTS, delays.size());
  // forced: frame 0 and each frame after a restart all, the refresh row of
  // each stepped frame
  counter_check(C_FORCED_INTRA_BLOCKS, (1 + delays.size()) * 10 + delays.size() * 2);
  error_counters_zero(32'(1) << C_RESTARTS);
  log_count_check(delays.size());
  for (int n = 0; n < delays.size(); n++) log_check(n, LOG_RESTART, 0, 2 * n + 1);
  irq_status_check(7'h20);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT at the end");
endtask

// ----------------------------------------------------------------------------
// reset_release_skew
// ----------------------------------------------------------------------------
// rst_n rising close to a clock edge can leave the first stages of the three
// synchronizer chains on different sides of it. After a reset with the input
// idle, one chain's first stage is held at 0 through edge 1 (late) or set to
// 1 before it (early), for each chain and each way, and once not at all. No
// upset occurs, so TMR_CORRECTIONS and IRQ_STATUS read 0 after every release,
// the ports open after edge 3, and a frame sent after it decodes exactly.
localparam int SKEW_NONE  = 0;
localparam int SKEW_LATE  = 1;
localparam int SKEW_EARLY = 2;

task automatic release_skewed(input int chain, input int skew);
  release_reset();
  if (skew == SKEW_EARLY) begin
    #1000;
    release_skew_chain = chain;
    release_skew_value = 1'b1;
    ->release_skew;
  end
  for (int edge_number = 1; edge_number <= 4; edge_number++) begin
    @(posedge clk);
    if (edge_number < 4) begin
      check_ports_closed($sformatf("at edge %0d after rst_n rose", edge_number));
    end else if (!(m_axis_tvalid === 1'b1 && m_axis_tdata === IDLE_WORD)) begin
      fail($sformatf("no idle word at edge 4 (valid %b, data %h)", m_axis_tvalid, m_axis_tdata));
    end
    if (edge_number == 1 && skew == SKEW_LATE) begin
      #1000;
      release_skew_chain = chain;
      release_skew_value = 1'b0;
      ->release_skew;
    end
  end
  #1;
endtask

task automatic test_reset_release_skew();
  string     names[3] = '{"no skew", "late", "early"};
  longint    corrections;
  bit [31:0] status;
  if (!RAD_HARD) fail("reset_release_skew needs the synchronizer chains of a RAD_HARD=1 build");
  u_sink.mode = READY_ALWAYS;
  for (int pass = 0; pass < 7; pass++) begin
    int    chain;
    int    skew;
    string what;
    skew  = (pass == 0) ? SKEW_NONE : ((pass - 1) / 3 + 1);
    chain = (pass == 0) ? 0 : (pass - 1) % 3;
    what  = (skew == SKEW_NONE) ? names[0] : $sformatf("chain %0d %s", chain, names[skew]);

    // reset with the input idle
    u_source.abort = 1'b1;
    assert_reset();
    u_source.idle(1);
    u_source.abort = 1'b0;
    u_sink.clear_stats();
    repeat (8) @(posedge clk);
    release_skewed(chain, skew);
    next_number = 0;

    wait_cycles(300);
    read_counter(C_TMR_CORRECTIONS, corrections);
    reg_read(A_IRQ_STATUS, status);
    $display("%s: TMR_CORRECTIONS %0d, IRQ_STATUS %02h after the release", what, corrections, status);
    check(corrections == 0, $sformatf("%s: TMR_CORRECTIONS reads %0d after a reset with no upset", what,
                                      corrections));
    check(status == 32'h0, $sformatf("%s: IRQ_STATUS reads %08h after a reset with no upset", what, status));

    // the stream after the release
    flush_cycles = 64;
    reg_write(A_FLUSH_TIMEOUT, 32'd64);
    set_roi(64, 64);
    u_source.send_frame(workload_frame(PM_WL_BEAMLINE, pass, 64, 64));
    drain(1);
    report_stats();
    check_frames_decoded(1);
    check_sequence(0);
    counter_check(C_FRAMES_IN, 1);
    counter_check(C_FRAMES_OUT, 1);
    error_counters_zero();
    log_count_check(0);
    irq_status_check(8'h00);
  end
endtask

// ----------------------------------------------------------------------------
// abort_truncated_end
// ----------------------------------------------------------------------------
// At 256 x 40, frame 2 stops after row 23 and is closed by its trailer, by
// frame 3's header or by the idle timeout. A restart written 40 cycles later,
// with the link held so that the frame's end record is still pending, aborts
// it. Its end-of-frame word must carry the truncated bit beside the aborted
// bit, and the next frame is whole. A fourth pass writes the restart in row
// 23 with the frame still open, which is aborted and not truncated.
localparam int ABORT_WIDTH        = 256;
localparam int ABORT_HEIGHT       = 40;
localparam int ABORT_ROWS         = 24;
localparam int ABORT_MARGIN       = 40;
localparam int ABORT_IDLE_TIMEOUT = 64;
localparam int ABORT_FLUSH        = 32'h800;   // FLUSH_TIMEOUT reset value

localparam int ABORT_BY_TRAILER = 0;
localparam int ABORT_BY_HEADER  = 1;
localparam int ABORT_BY_TIMEOUT = 2;
localparam int ABORT_OPEN       = 3;

task automatic abort_truncated_pass(input int close_kind);
  string     name;
  frame_c    cut;
  frame_c    closer;
  frame_c    after;
  bit        closed;
  bit        err;
  bit [31:0] expected_end[3];
  longint    timeouts_before;
  longint    close_cycle;
  longint    write_cycle;
  int        frames_in;
  int        restart_log_frame;

  case (close_kind)
    ABORT_BY_TRAILER: name = "closed by its trailer";
    ABORT_BY_HEADER:  name = "closed by the next header";
    ABORT_BY_TIMEOUT: name = "closed by the idle timeout";
    default:          name = "open at the restart";
  endcase
  closed = close_kind != ABORT_OPEN;
  $display("pass: frame 2 %s, then aborted", name);

  reset_dut();
  flush_cycles = ABORT_FLUSH;
  if (close_kind == ABORT_BY_TIMEOUT) reg_write(A_IDLE_TIMEOUT, 32'(ABORT_IDLE_TIMEOUT));
  reg_write(A_SH_ROI, 32'h0028_0100);
  reg_write(A_SH_CODING, 32'h1);
  reg_write(A_COMMAND, 32'h2);
  next_number = 1;

  // frame 1 whole, frame 2 cut after row 23
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, ABORT_WIDTH, ABORT_HEIGHT));
  cut         = workload_frame(PM_WL_BEAMLINE, 1, ABORT_WIDTH, ABORT_HEIGHT);
  cut.rows    = ABORT_ROWS;
  cut.trailer = close_kind == ABORT_BY_TRAILER;
  if (close_kind == ABORT_OPEN) begin
    cut.rows          = ABORT_ROWS - 1;
    cut.partial_beats = ABORT_WIDTH / 16;
  end
  timeouts_before = timeouts_seen;
  u_source.send_frame(cut);

  // the closing event
  closer = null;
  if (close_kind == ABORT_BY_HEADER) begin
    closer = workload_frame(PM_WL_BEAMLINE, 2, ABORT_WIDTH, ABORT_HEIGHT);
    u_source.send_header(closer);
  end else if (close_kind == ABORT_BY_TIMEOUT) begin
    wait (timeouts_seen > timeouts_before);
    next_cycle();
  end
  if (close_kind == ABORT_BY_TRAILER || close_kind == ABORT_BY_TIMEOUT)
    check(!frame_open, $sformatf("frame 2 %s: the testbench still sees it open", name));

  close_cycle = cycle;

  // link held through the margin, and the frame's end record still pending
  // at the write, or the case is not reached
  u_sink.mode = READY_HOLD;
  wait_cycles(ABORT_MARGIN);
  check(end_issue_frame != cut.number,
        $sformatf("frame 2 %s: its end record was issued before the restart, so the case was not reached",
                  name));
  u_apb.write(A_COMMAND, 32'h1, err);
  write_cycle = u_apb.done_cycle;
  check(!err, "COMMAND.RESTART write returned pslverr");
  check(end_issue_frame != cut.number,
        $sformatf("frame 2 %s: its end record was issued in the cycle of the restart write", name));
  u_sink.mode = READY_ALWAYS;
  wait_restart_done();
  $display("frame 2 %s at cycle %0d, restart written at %0d, end record issued at %0d", name, close_cycle,
           write_cycle, end_issue_cycle);

  // frame 3 whole, or frame 4 when frame 3's header was discarded
  after = workload_frame(PM_WL_BEAMLINE, 3, ABORT_WIDTH, ABORT_HEIGHT);
  u_source.send_frame(after);
  drain(3);
  report_stats();

  // end words from the specification: never measured at the reset limits
  expected_end[0] = 32'hE008_0001;
  expected_end[1] = 32'hE00A_0000 | (32'(closed) << 16) | 32'(cut.number);
  expected_end[2] = 32'hE008_0000 | 32'(after.number);
  for (int n = 0; n < 3; n++) begin
    int          number;
    int          set_id;
    int          e;
    int          latent;
    int          degraded;
    int          saturated;
    int unsigned word;
    if (pm_frame_note(n, number, set_id, e, latent, degraded, saturated) != 0 ||
        pm_frame_end(n, word) != 0) begin
      fail($sformatf("frame 2 %s: frame %0d of the stream was not decoded", name, n + 1));
      continue;
    end
    if (word != expected_end[n])
      fail($sformatf("frame 2 %s: end-of-frame word of frame %0d is %08h, expected %08h", name, number,
                     word, expected_end[n]));
  end
  check_frames_decoded(3);
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 1);
  check_value("end-of-frame words with the truncated bit", model_stat(PM_STAT_TRUNCATED), closed);
  check_value("frames skipped by the model", model_stat(PM_STAT_FRAMES_SKIPPED),
              close_kind == ABORT_BY_HEADER);

  frames_in = (close_kind == ABORT_BY_HEADER) ? 4 : 3;
  counter_check(C_TRUNCATED_FRAMES, closed);
  counter_check(C_RESTARTS, 1);
  counter_check(C_FRAMES_IN, frames_in);
  counter_check(C_FRAMES_OUT, 3);
  counter_check(C_MISSING_ROWS, 0);
  counter_check(C_MISSING_SLICES, model_stat(PM_STAT_MISSING));
  counter_check(C_PACKETS, u_sink.packets);
  check_sequence(0);
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_RESTARTS) |
                      (32'(1) << C_MISSING_SLICES));

  // the restart entry names the last header accepted
  restart_log_frame = (close_kind == ABORT_BY_HEADER) ? closer.number : cut.number;
  case (close_kind)
    ABORT_BY_TRAILER: log_check(0, LOG_TRUNCATED, ABORT_ROWS | (TRUNC_TRAILER << 9), cut.number);
    ABORT_BY_HEADER:  log_check_truncated_by_header(0, ABORT_ROWS, cut.number);
    ABORT_BY_TIMEOUT: log_check(0, LOG_TRUNCATED, ABORT_ROWS | (TRUNC_IDLE << 9), cut.number);
    default: ;
  endcase
  log_check(closed ? 1 : 0, LOG_RESTART, 0, restart_log_frame);
  log_count_check(closed ? 2 : 1);
  irq_status_check(closed ? 8'h21 : 8'h20);
endtask

task automatic test_abort_truncated_end();
  int kinds[$] = '{ABORT_BY_TRAILER, ABORT_BY_HEADER, ABORT_BY_TIMEOUT, ABORT_OPEN};
  foreach (kinds[i]) begin
    // the next reset clears the model, so take its findings first
    if (i > 0 && pm_errors() != 0) begin
      fail($sformatf("the model found %0d mismatches in the pass before", pm_errors()));
      for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
    end
    abort_truncated_pass(kinds[i]);
  end
endtask

// ----------------------------------------------------------------------------
// restart_truncated_close, restart_truncated_kinds
// ----------------------------------------------------------------------------
// At 256 x 64, frame 1 is sent whole, frame A is uniform noise and frame B
// stops after row 7, so B is closed with 8 of 64 rows. A has fewer than ten
// block rows, so B's start waits for the coder to drain, and the link is held
// low from edge T+20 (T the close) so that it cannot. COMMAND.RESTART is
// written at T+50 to T+57, which discards B, the link is released 40 cycles
// after the write, and frame C is sent whole. B's truncation must be counted
// and logged at every restart edge, whatever event closed B.
//
// The kinds test closes B by C's header, by the idle timeout and by a trailer
// after part of row 11, and by C's header or the idle timeout 1 to 3 cycles
// after the restart write, with and without part of row 11. Where the close
// is not the beat after row 7, the link is held from 21 cycles after row 7
// instead, because the coder would otherwise drain and start B before the
// write.
localparam int CLOSE_WIDTH         = 256;
localparam int CLOSE_HEIGHT        = 64;
localparam int CLOSE_ROWS          = 8;
localparam int CLOSE_PARTIAL_ROWS  = 11;
localparam int CLOSE_PARTIAL_BEATS = 4;
localparam int CLOSE_HOLD          = 20;
localparam int CLOSE_FIRST_WRITE   = 50;
localparam int CLOSE_WRITES        = 8;
localparam int CLOSE_RELEASE       = 40;
localparam int CLOSE_OPEN_LIMIT    = 5000;
localparam int CLOSE_IDLE_TIMEOUT  = 64;
localparam int CLOSE_FLUSH         = 32'h800;   // FLUSH_TIMEOUT reset value
localparam int CLOSE_LATE_OFFSETS  = 3;

localparam int CLOSE_BY_TRAILER = 0;
localparam int CLOSE_BY_HEADER  = 1;
localparam int CLOSE_BY_TIMEOUT = 2;

localparam string CLOSE_NAMES[3] = '{"its trailer", "C's header", "the idle timeout"};

string close_pass_name = "";
string close_passes[$];
bit    close_pass_failed[string];

// Returns one time unit after the given edge
task automatic wait_for_edge(input longint target);
  if (cycle - 1 > target) fail($sformatf("%s: edge %0d already passed at %0d", close_pass_name, target, cycle - 1));
  else if (cycle - 1 < target) wait_cycles(int'(target - (cycle - 1)));
endtask

task automatic hold_link_from(input longint hold_edge);
  wait_for_edge(hold_edge - 2);
  u_sink.mode = READY_HOLD;
endtask

// One pass from reset. With in_restart set, the close is made offset cycles
// after the restart write, otherwise the write is made offset cycles after
// the close.
task automatic truncated_close_pass(input int close_event, input bit partial, input bit in_restart,
                                    input int offset);
  frame_c    first;
  frame_c    noise;
  frame_c    cut;
  frame_c    after;
  bit        err;
  bit        by_header;
  bit        late_hold;
  int        rows_done;
  int        detail;
  int        failures_before;
  int        truncated_entry;
  int        restart_entry;
  longint    slice_edge;
  longint    last_beat;
  longint    close_edge;
  longint    hold_edge;
  longint    write_edge;
  longint    open_edge;
  longint    timeouts_before;
  longint    headers_before;
  longint    truncated;
  longint    missing_rows;
  longint    restarts;
  bit [31:0] log_status;
  bit [31:0] log_word0[2];
  bit [31:0] log_word1[2];
  bit [31:0] irq_status;
  bit [7:0]  irq_expected;
  bit [31:0] expected_end[3];

  // the next reset clears the model, so take its findings first
  if (close_pass_name != "" && pm_errors() != 0) begin
    fail($sformatf("%s: the model found %0d mismatches", close_pass_name, pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
    close_pass_failed[close_pass_name] = 1'b1;
  end

  by_header = close_event == CLOSE_BY_HEADER;
  late_hold = partial || in_restart || close_event == CLOSE_BY_TIMEOUT;
  rows_done = partial ? CLOSE_PARTIAL_ROWS : CLOSE_ROWS;
  detail    = rows_done | ((by_header ? TRUNC_HEADER :
                            (close_event == CLOSE_BY_TIMEOUT ? TRUNC_IDLE : TRUNC_TRAILER)) << 9);
  if (partial) close_pass_name = $sformatf("B with part of row 11 closed by %s", CLOSE_NAMES[close_event]);
  else close_pass_name = $sformatf("B of 8 rows closed by %s", CLOSE_NAMES[close_event]);
  if (in_restart) close_pass_name = $sformatf("%s %0d cycle(s) after the restart write", close_pass_name, offset);
  else close_pass_name = $sformatf("%s at T, restart at T+%0d", close_pass_name, offset);
  close_passes.push_back(close_pass_name);
  failures_before = failures;
  $display("pass: %s", close_pass_name);

  reset_dut();
  flush_cycles = CLOSE_FLUSH;
  if (close_event == CLOSE_BY_TIMEOUT) reg_write(A_IDLE_TIMEOUT, 32'(CLOSE_IDLE_TIMEOUT));
  reg_write(A_SH_ROI, (32'(CLOSE_HEIGHT) << 16) | 32'(CLOSE_WIDTH));
  reg_write(A_SH_CODING, 32'h1);
  reg_write(A_COMMAND, 32'h2);
  next_number = 1;
  u_sink.mode = READY_ALWAYS;

  // frame 1, A and B back to back
  first = workload_frame(PM_WL_BEAMLINE, 0, CLOSE_WIDTH, CLOSE_HEIGHT);
  noise = workload_frame(PM_WL_NOISE, 1, CLOSE_WIDTH, CLOSE_HEIGHT);
  cut   = workload_frame(PM_WL_BEAMLINE, 2, CLOSE_WIDTH, CLOSE_HEIGHT);
  after = workload_frame(PM_WL_BEAMLINE, 3, CLOSE_WIDTH, CLOSE_HEIGHT);
  u_source.send_frame(first);
  u_source.send_frame(noise);
  timeouts_before = timeouts_seen;
  u_source.send_header(cut);
  u_source.send_rows(cut, 0, CLOSE_ROWS - 1);
  slice_edge = u_source.last_accept_cycle;
  if (late_hold) begin
    hold_edge = slice_edge + CLOSE_HOLD + 1;
    fork
      hold_link_from(hold_edge);
    join_none
  end
  if (partial) begin
    u_source.send_rows(cut, CLOSE_ROWS, CLOSE_PARTIAL_ROWS - 1);
    u_source.send_row_data(cut, CLOSE_PARTIAL_ROWS, CLOSE_PARTIAL_BEATS);
  end
  if (close_event == CLOSE_BY_TRAILER) u_source.send_trailer(cut);
  last_beat      = u_source.last_accept_cycle;
  headers_before = headers_accepted;

  // the close at edge T
  close_edge = last_beat;
  if (in_restart) begin
    write_edge = last_beat + CLOSE_IDLE_TIMEOUT - offset;
    close_edge = write_edge + offset;
  end else begin
    if (close_event == CLOSE_BY_HEADER) begin
      fork
        u_source.send_frame(after);
      join_none
      @(posedge clk);
      close_edge = last_beat + 1;
      if (!(s_axis_tvalid === 1'b1 && s_axis_tuser === 2'd1))
        fail($sformatf("%s: C's header is not presented at edge %0d", close_pass_name, close_edge));
      #1;
    end else if (close_event == CLOSE_BY_TIMEOUT) begin
      wait (timeouts_seen > timeouts_before);
      #1;
      close_edge = cycle - 1;
      check_value($sformatf("%s: idle cycles before the timeout", close_pass_name), close_edge - last_beat,
                  CLOSE_IDLE_TIMEOUT);
    end
    write_edge = close_edge + offset;
  end
  if (!late_hold) begin
    hold_edge = close_edge + CLOSE_HOLD;
    hold_link_from(hold_edge);
  end

  // the write at its edge
  wait_for_edge(write_edge - 2);
  u_apb.write(A_COMMAND, 32'h1, err);
  check(!err, $sformatf("%s: COMMAND.RESTART write returned pslverr", close_pass_name));
  check_value($sformatf("%s: edge of the restart write", close_pass_name), u_apb.done_cycle, write_edge);
  check_value($sformatf("%s: headers accepted after B's before the restart write, so the case was not reached",
                        close_pass_name), headers_accepted - headers_before, 0);

  // input closed until the restart completes, C's header offered from the
  // close edge in the restart, link released 40 cycles after the write
  open_edge = -1;
  for (int n = 1; n <= CLOSE_OPEN_LIMIT && (open_edge < 0 || n < CLOSE_RELEASE); n++) begin
    if (in_restart && by_header && n == offset) begin
      fork
        u_source.send_frame(after);
      join_none
    end
    if (n == CLOSE_RELEASE - 1) u_sink.mode = READY_ALWAYS;
    @(posedge clk);
    if (open_edge < 0 && s_axis_tready === 1'b1) open_edge = write_edge + longint'(n);
    #1;
  end
  if (open_edge < 0)
    fail($sformatf("%s: the input is still closed %0d cycles after the restart write", close_pass_name,
                   CLOSE_OPEN_LIMIT));
  if (in_restart && open_edge >= 0 && open_edge <= close_edge)
    fail($sformatf("%s: the input opened at edge %0d, before the close at %0d, so the case was not reached",
                   close_pass_name, open_edge, close_edge));
  wait_restart_done();
  if (!by_header) u_source.send_frame(after);
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(3);
  report_stats();

  // stream: frame 1, A and C whole, B discarded
  expected_end[0] = 32'hE008_0000 | 32'(first.number);
  expected_end[1] = 32'hE008_0000 | 32'(noise.number);
  expected_end[2] = 32'hE008_0000 | 32'(after.number);
  for (int n = 0; n < 3; n++) begin
    int          number;
    int          set_id;
    int          e;
    int          latent;
    int          degraded;
    int          saturated;
    int unsigned word;
    if (pm_frame_note(n, number, set_id, e, latent, degraded, saturated) != 0 || pm_frame_end(n, word) != 0) begin
      fail($sformatf("%s: frame %0d of the stream was not decoded", close_pass_name, n + 1));
      continue;
    end
    if (word != expected_end[n])
      fail($sformatf("%s: end-of-frame word %0d is %08h, expected %08h", close_pass_name, n, word, expected_end[n]));
  end
  check_frames_decoded(3);
  check(pm_frame_decoded(cut.number) == 0,
        $sformatf("%s: B is in the stream, so its start was issued and the case was not reached", close_pass_name));
  check_value("frames skipped by the model", model_stat(PM_STAT_FRAMES_SKIPPED), 1);
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 0);
  check_value("end-of-frame words with the truncated bit", model_stat(PM_STAT_TRUNCATED), 0);
  check_value("missing slices in the stream", model_stat(PM_STAT_MISSING), 0);
  check_sequence(0);

  // counters
  read_counter(C_TRUNCATED_FRAMES, truncated);
  read_counter(C_MISSING_ROWS, missing_rows);
  read_counter(C_RESTARTS, restarts);
  check_value($sformatf("%s: TRUNCATED_FRAMES", close_pass_name), truncated, 1);
  check_value($sformatf("%s: MISSING_ROWS", close_pass_name), missing_rows,
              partial ? 8 * (CLOSE_PARTIAL_ROWS / 8 + 1) - CLOSE_PARTIAL_ROWS : 0);
  check_value($sformatf("%s: RESTARTS", close_pass_name), restarts, 1);
  counter_check(C_FRAMES_IN, 4);
  counter_check(C_FRAMES_OUT, 3);
  counter_check(C_PACKETS, u_sink.packets);
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS) | (32'(1) << C_RESTARTS));

  // log, the truncation first when the close came before the write. C's
  // header can be accepted in the cycle in which the restart completes, so
  // with a header close either entry may name B or C.
  reg_read(A_LOG_STATUS, log_status);
  for (int n = 0; n < 2; n++) begin
    reg_read(A_LOG + addr_t'(8 * n), log_word0[n]);
    reg_read(A_LOG + addr_t'(8 * n + 4), log_word1[n]);
  end
  truncated_entry = -1;
  restart_entry   = -1;
  for (int n = 0; n < 2 && n < int'(log_status[4:0]); n++) begin
    if (log_word0[n][31:24] == 8'(LOG_TRUNCATED) && truncated_entry < 0) truncated_entry = n;
    if (log_word0[n][31:24] == 8'(LOG_RESTART) && restart_entry < 0) restart_entry = n;
  end
  check_value($sformatf("%s: LOG_STATUS", close_pass_name), log_status, 2);
  if (truncated_entry < 0) begin
    fail($sformatf("%s: no truncated-frame entry in the log", close_pass_name));
  end else begin
    if (log_word0[truncated_entry] != ((32'(LOG_TRUNCATED) << 24) | 32'(detail)))
      fail($sformatf("%s: truncated-frame entry word 0 is %08h, expected %08h", close_pass_name,
                     log_word0[truncated_entry], (32'(LOG_TRUNCATED) << 24) | 32'(detail)));
    if (!(log_word1[truncated_entry] == 32'(cut.number) ||
          (by_header && log_word1[truncated_entry] == 32'(after.number))))
      fail($sformatf("%s: truncated-frame entry names frame %0d, expected %0d", close_pass_name,
                     log_word1[truncated_entry], cut.number));
    if (!in_restart && truncated_entry != 0)
      fail($sformatf("%s: truncated-frame entry is entry %0d, after the restart entry", close_pass_name,
                     truncated_entry));
  end
  if (restart_entry < 0) begin
    fail($sformatf("%s: no restart entry in the log", close_pass_name));
  end else begin
    if (log_word0[restart_entry] != (32'(LOG_RESTART) << 24))
      fail($sformatf("%s: restart entry word 0 is %08h, expected %08h", close_pass_name,
                     log_word0[restart_entry], 32'(LOG_RESTART) << 24));
    if (!(log_word1[restart_entry] == 32'(cut.number) ||
          (by_header && log_word1[restart_entry] == 32'(after.number))))
      fail($sformatf("%s: restart entry names frame %0d, expected %0d", close_pass_name,
                     log_word1[restart_entry], cut.number));
  end

  // alarms
  irq_expected = (8'(1) << IRQ_INPUT_ERROR) | (8'(1) << IRQ_RESTART_DONE);
  if (model_stat(PM_STAT_DEGRADED) > 0) irq_expected[IRQ_DEGRADED] = 1'b1;
  reg_read(A_IRQ_STATUS, irq_status);
  check_value($sformatf("%s: IRQ_STATUS", close_pass_name), irq_status, irq_expected);

  $display("%s: row 7 at edge %0d, close at %0d, link held from %0d, write at %0d, input open at %0d, TRUNCATED_FRAMES %0d, MISSING_ROWS %0d, RESTARTS %0d, LOG_STATUS %0h, log %08h %0d, %08h %0d, IRQ_STATUS %02h",
           close_pass_name, slice_edge, close_edge, hold_edge, write_edge, open_edge, truncated, missing_rows,
           restarts, log_status, log_word0[0], log_word1[0], log_word0[1], log_word1[1], irq_status);
  if (failures != failures_before) close_pass_failed[close_pass_name] = 1'b1;
endtask

function automatic void close_summary();
  int failed;
  failed = 0;
  foreach (close_passes[i]) begin
    if (close_pass_failed.exists(close_passes[i])) begin
      $display("failed pass: %s", close_passes[i]);
      failed++;
    end
  end
  $display("%0d of %0d passes failed, not counting the model's findings in the last pass", failed,
           close_passes.size());
endfunction

task automatic test_restart_truncated_close();
  for (int offset = CLOSE_FIRST_WRITE; offset < CLOSE_FIRST_WRITE + CLOSE_WRITES; offset++)
    truncated_close_pass(CLOSE_BY_TRAILER, 1'b0, 1'b0, offset);
  close_summary();
endtask

task automatic test_restart_truncated_kinds();
  for (int offset = CLOSE_FIRST_WRITE; offset < CLOSE_FIRST_WRITE + CLOSE_WRITES; offset++) begin
    truncated_close_pass(CLOSE_BY_HEADER, 1'b0, 1'b0, offset);
    truncated_close_pass(CLOSE_BY_TIMEOUT, 1'b0, 1'b0, offset);
    truncated_close_pass(CLOSE_BY_TRAILER, 1'b1, 1'b0, offset);
  end
  for (int offset = 1; offset <= CLOSE_LATE_OFFSETS; offset++) begin
    for (int partial = 0; partial < 2; partial++) begin
      truncated_close_pass(CLOSE_BY_HEADER, partial[0], 1'b1, offset);
      truncated_close_pass(CLOSE_BY_TIMEOUT, partial[0], 1'b1, offset);
    end
  end
  close_summary();
endtask

// ----------------------------------------------------------------------------
// restart_log_same_cycle
// ----------------------------------------------------------------------------
// At 256 x 40, frame 2 stops after row 23 without a trailer and a restart is
// written 24 cycles after its last beat, which aborts it in its open slice.
// The restart holds the input while the rest of that slice and the frame's
// end are issued, and the input opens at edge O, so the hold ends with cycle
// O-1. Frame 2 is closed by frame 3's header or by the idle timeout from 6
// to 1 cycles ahead of that cycle, after a first point with the timeout 16
// cycles ahead of the write, which finds O.
//
// Each point runs twice from reset, with IRQ_MASK enabling INPUT_ERROR alone
// and then RESTART_DONE alone, so that irq shows the edge at which each bit
// is set. Where the two edges are the same, the truncation and the restart
// are errors of one cycle and the log holds the truncation alone (lowest
// code), otherwise it holds both in the order of the edges. Both counters
// count either way.
localparam int SAME_WIDTH     = 256;
localparam int SAME_HEIGHT    = 40;
localparam int SAME_ROWS      = 24;
localparam int SAME_WRITE     = 24;
localparam int SAME_LEADS     = 6;
localparam int SAME_FAR_CLOSE = 16;
localparam int SAME_TRIES     = 3;
localparam int SAME_FLUSH     = 32'h800;   // FLUSH_TIMEOUT reset value
localparam int SAME_ALARMS    = 2;

localparam int    SAME_ALARM_BITS[SAME_ALARMS]  = '{IRQ_INPUT_ERROR, IRQ_RESTART_DONE};
localparam string SAME_ALARM_NAMES[SAME_ALARMS] = '{"INPUT_ERROR", "RESTART_DONE"};

function automatic string same_close_name(input int close_event);
  return close_event == CLOSE_BY_HEADER ? "frame 3's header" : "the idle timeout";
endfunction

typedef struct {
  longint    close_edge;
  longint    write_edge;
  longint    open_edge;
  longint    alarm_edge;
  bit [31:0] log_status;
  bit [31:0] log_word0[2];
  bit [31:0] log_word1[2];
  int        cut_number;
  int        after_number;
} same_pass_t;

bit     same_watching    = 1'b0;
longint same_write_edge  = -1;
longint same_open_edge   = -1;
longint same_valid_edge  = -1;
longint same_alarm_edge  = -1;

// irq changes at the edge that sets the IRQ_STATUS bit, so it is first
// sampled high at the edge after it
always @(posedge clk) begin
  if (same_watching) begin
    if (irq === 1'b1 && same_alarm_edge < 0) same_alarm_edge = cycle - 1;
    if (same_open_edge < 0 && same_write_edge >= 0 && cycle > same_write_edge && s_axis_tready === 1'b1)
      same_open_edge = cycle;
    if (same_valid_edge < 0 && s_axis_tvalid === 1'b1) same_valid_edge = cycle;
  end
end

// One run from reset, frame 2 closed offset cycles after the restart write
// (before it when negative), irq enabled for one alarm
task automatic same_cycle_pass(input int close_event, input int offset, input int alarm,
                               output same_pass_t result);
  frame_c    first;
  frame_c    cut;
  frame_c    after;
  bit        err;
  bit        by_header;
  int        failures_before;
  longint    last_beat;
  longint    headers_before;
  longint    truncated;
  longint    restarts;
  bit [31:0] irq_status;
  bit [7:0]  irq_expected;
  bit [31:0] expected_end[3];
  bit [31:0] end_mask[3];

  // the next reset clears the model, so take its findings first
  if (close_pass_name != "" && pm_errors() != 0) begin
    fail($sformatf("%s: the model found %0d mismatches", close_pass_name, pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
    close_pass_failed[close_pass_name] = 1'b1;
  end

  by_header = close_event == CLOSE_BY_HEADER;
  close_pass_name = $sformatf("frame 2 closed by %s %0d cycle(s) %s the restart write, irq on %s",
                              same_close_name(close_event), offset < 0 ? -offset : offset,
                              offset < 0 ? "before" : "after", SAME_ALARM_NAMES[alarm]);
  close_passes.push_back(close_pass_name);
  failures_before = failures;

  reset_dut();
  flush_cycles = SAME_FLUSH;
  reg_write(A_IRQ_MASK, 32'(1) << SAME_ALARM_BITS[alarm]);
  if (!by_header) begin
    if (SAME_WRITE + offset < 1) fail($sformatf("%s: no idle timeout closes the frame there", close_pass_name));
    reg_write(A_IDLE_TIMEOUT, 32'(SAME_WRITE + offset));
  end
  reg_write(A_SH_ROI, (32'(SAME_HEIGHT) << 16) | 32'(SAME_WIDTH));
  reg_write(A_SH_CODING, 32'h1);
  reg_write(A_COMMAND, 32'h2);
  next_number = 1;
  u_sink.mode = READY_ALWAYS;
  same_watching   = 1'b0;
  same_write_edge = -1;
  same_open_edge  = -1;
  same_valid_edge = -1;
  same_alarm_edge = -1;

  // frame 1 whole, frame 2 cut after row 23
  first       = workload_frame(PM_WL_BEAMLINE, 0, SAME_WIDTH, SAME_HEIGHT);
  cut         = workload_frame(PM_WL_BEAMLINE, 1, SAME_WIDTH, SAME_HEIGHT);
  after       = workload_frame(PM_WL_BEAMLINE, 2, SAME_WIDTH, SAME_HEIGHT);
  cut.rows    = SAME_ROWS;
  cut.trailer = 1'b0;
  result.cut_number   = cut.number;
  result.after_number = after.number;
  u_source.send_frame(first);
  u_source.send_frame(cut);
  last_beat      = u_source.last_accept_cycle;
  headers_before = headers_accepted;
  check(irq !== 1'b1, $sformatf("%s: irq is high before frame 2 was closed", close_pass_name));

  // write at its edge, the close offset cycles from it
  result.write_edge = last_beat + SAME_WRITE;
  result.close_edge = result.write_edge + offset;
  same_write_edge   = result.write_edge;
  same_watching     = 1'b1;
  if (by_header) begin
    fork
      begin
        wait_for_edge(result.close_edge - 1);
        u_source.send_frame(after);
      end
    join_none
  end
  wait_for_edge(result.write_edge - 2);
  u_apb.write(A_COMMAND, 32'h1, err);
  check(!err, $sformatf("%s: COMMAND.RESTART write returned pslverr", close_pass_name));
  check_value($sformatf("%s: edge of the restart write", close_pass_name), u_apb.done_cycle, result.write_edge);
  check_value($sformatf("%s: headers accepted after frame 2's before the restart write", close_pass_name),
              headers_accepted - headers_before, 0);

  while (same_open_edge < 0 && cycle - result.write_edge < CLOSE_OPEN_LIMIT) next_cycle();
  result.open_edge = same_open_edge;
  if (result.open_edge < 0)
    fail($sformatf("%s: the input is still closed %0d cycles after the restart write", close_pass_name,
                   CLOSE_OPEN_LIMIT));
  wait_restart_done();
  if (!by_header) u_source.send_frame(after);
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(3);
  report_stats();
  same_watching     = 1'b0;
  result.alarm_edge = same_alarm_edge;

  // the input idle from frame 2's last beat to the close, and the close
  // inside the hold
  if (by_header)
    check_value($sformatf("%s: first edge with s_axis_tvalid high after frame 2", close_pass_name),
                same_valid_edge, result.close_edge);
  else
    check(same_valid_edge > result.open_edge,
          $sformatf("%s: s_axis_tvalid high at edge %0d, before the input opened", close_pass_name,
                    same_valid_edge));
  if (result.open_edge >= 0 && result.close_edge >= result.open_edge)
    fail($sformatf("%s: the input opened at edge %0d, not after the close at %0d, so the case was not reached",
                   close_pass_name, result.open_edge, result.close_edge));
  check(result.alarm_edge >= 0, $sformatf("%s: irq never rose with %s enabled", close_pass_name,
                                          SAME_ALARM_NAMES[alarm]));

  // stream: frame 2 aborted, and truncated when closed by the write's cycle
  expected_end[0] = 32'hE008_0000 | 32'(first.number);
  expected_end[1] = 32'hE00B_0000 | 32'(cut.number);
  expected_end[2] = 32'hE008_0000 | 32'(after.number);
  end_mask        = '{32'hFFFF_FFFF, offset <= 0 ? 32'hFFFF_FFFF : 32'hFFFE_FFFF, 32'hFFFF_FFFF};
  for (int n = 0; n < 3; n++) begin
    int          number;
    int          set_id;
    int          e;
    int          latent;
    int          degraded;
    int          saturated;
    int unsigned word;
    if (pm_frame_note(n, number, set_id, e, latent, degraded, saturated) != 0 || pm_frame_end(n, word) != 0) begin
      fail($sformatf("%s: frame %0d of the stream was not decoded", close_pass_name, n + 1));
      continue;
    end
    if ((word & end_mask[n]) != (expected_end[n] & end_mask[n]))
      fail($sformatf("%s: end-of-frame word %0d is %08h, expected %08h under mask %08h", close_pass_name, n, word,
                     expected_end[n], end_mask[n]));
  end
  check_frames_decoded(3);
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 1);
  check_value("frames skipped by the model", model_stat(PM_STAT_FRAMES_SKIPPED), 0);
  check_sequence(0);

  // counters, one truncation and one restart whatever the log holds
  read_counter(C_TRUNCATED_FRAMES, truncated);
  read_counter(C_RESTARTS, restarts);
  check_value($sformatf("%s: TRUNCATED_FRAMES", close_pass_name), truncated, 1);
  check_value($sformatf("%s: RESTARTS", close_pass_name), restarts, 1);
  counter_check(C_MISSING_ROWS, 0);
  counter_check(C_MISSING_SLICES, model_stat(PM_STAT_MISSING));
  counter_check(C_FRAMES_IN, 3);
  counter_check(C_FRAMES_OUT, 3);
  counter_check(C_PACKETS, u_sink.packets);
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_RESTARTS) | (32'(1) << C_MISSING_SLICES));

  // alarms
  irq_expected = (8'(1) << IRQ_INPUT_ERROR) | (8'(1) << IRQ_RESTART_DONE);
  if (model_stat(PM_STAT_DEGRADED) > 0) irq_expected[IRQ_DEGRADED] = 1'b1;
  reg_read(A_IRQ_STATUS, irq_status);
  check_value($sformatf("%s: IRQ_STATUS", close_pass_name), irq_status, irq_expected);

  // log, judged by the caller
  reg_read(A_LOG_STATUS, result.log_status);
  for (int n = 0; n < 2; n++) begin
    reg_read(A_LOG + addr_t'(8 * n), result.log_word0[n]);
    reg_read(A_LOG + addr_t'(8 * n + 4), result.log_word1[n]);
  end

  $display("%s: row 23 at edge %0d, close at W%0s%0d, write at W = %0d, input open at W+%0d, %s set at W%0s%0d, TRUNCATED_FRAMES %0d, RESTARTS %0d, LOG_STATUS %0h, log %08h %0d, %08h %0d, IRQ_STATUS %02h",
           close_pass_name, last_beat, offset < 0 ? "" : "+", offset, result.write_edge,
           result.open_edge - result.write_edge, SAME_ALARM_NAMES[alarm],
           result.alarm_edge < result.write_edge ? "" : "+", result.alarm_edge - result.write_edge, truncated,
           restarts, result.log_status, result.log_word0[0], result.log_word1[0], result.log_word0[1],
           result.log_word1[1], irq_status);
  if (failures != failures_before) close_pass_failed[close_pass_name] = 1'b1;
endtask

// Both runs of one point. Returns the input's open edge after the write, the
// cycles from the close to the last cycle of the hold, whether both alarms
// were set at one edge, and whether a log lacks the restart entry.
task automatic same_cycle_point(input int close_event, input int offset, output longint open_after_write,
                                output longint lead, output bit single, output bit restart_missing);
  same_pass_t runs[SAME_ALARMS];
  string      name;
  bit         by_header;
  int         detail;
  int         failures_before;
  int         expected_codes[$];
  bit [31:0]  expected_word0;

  for (int alarm = 0; alarm < SAME_ALARMS; alarm++) same_cycle_pass(close_event, offset, alarm, runs[alarm]);
  by_header        = close_event == CLOSE_BY_HEADER;
  detail           = SAME_ROWS | ((by_header ? TRUNC_HEADER : TRUNC_IDLE) << 9);
  open_after_write = runs[0].open_edge - runs[0].write_edge;
  lead             = runs[0].open_edge - 1 - runs[0].close_edge;
  single           = runs[0].alarm_edge >= 0 && runs[1].alarm_edge >= 0 &&
                     runs[0].alarm_edge - runs[0].write_edge == runs[1].alarm_edge - runs[1].write_edge;
  name             = $sformatf("frame 2 closed by %s %0d cycle(s) ahead of the restart's last hold cycle",
                               same_close_name(close_event), lead);
  failures_before  = failures;

  // the two runs differ only in IRQ_MASK
  for (int alarm = 1; alarm < SAME_ALARMS; alarm++) begin
    check_value($sformatf("%s: close after the write in the %s run", name, SAME_ALARM_NAMES[alarm]),
                runs[alarm].close_edge - runs[alarm].write_edge, runs[0].close_edge - runs[0].write_edge);
    check_value($sformatf("%s: input open after the write in the %s run", name, SAME_ALARM_NAMES[alarm]),
                runs[alarm].open_edge - runs[alarm].write_edge, open_after_write);
  end

  // lowest code alone in one cycle, otherwise both in the order of the alarms
  if (single || runs[0].alarm_edge - runs[0].write_edge < runs[1].alarm_edge - runs[1].write_edge) begin
    expected_codes.push_back(LOG_TRUNCATED);
    if (!single) expected_codes.push_back(LOG_RESTART);
  end else begin
    expected_codes.push_back(LOG_RESTART);
    expected_codes.push_back(LOG_TRUNCATED);
  end
  restart_missing = 1'b0;
  for (int alarm = 0; alarm < SAME_ALARMS; alarm++) begin
    if (!(runs[alarm].log_status >= 1 && runs[alarm].log_word0[0][31:24] == 8'(LOG_RESTART)) &&
        !(runs[alarm].log_status >= 2 && runs[alarm].log_word0[1][31:24] == 8'(LOG_RESTART)))
      restart_missing = 1'b1;
    check_value($sformatf("%s: LOG_STATUS in the %s run", name, SAME_ALARM_NAMES[alarm]),
                runs[alarm].log_status, expected_codes.size());
    foreach (expected_codes[n]) begin
      expected_word0 = (32'(expected_codes[n]) << 24) | (expected_codes[n] == LOG_TRUNCATED ? 32'(detail) : 32'h0);
      if (runs[alarm].log_word0[n] != expected_word0)
        fail($sformatf("%s: log entry %0d word 0 is %08h in the %s run, expected %08h", name, n,
                       runs[alarm].log_word0[n], SAME_ALARM_NAMES[alarm], expected_word0));
      // frame 3's header can be accepted as the restart completes, so with a
      // header close an entry may name frame 2 or 3
      if (!(runs[alarm].log_word1[n] == 32'(runs[alarm].cut_number) ||
            (by_header && runs[alarm].log_word1[n] == 32'(runs[alarm].after_number))))
        fail($sformatf("%s: log entry %0d names frame %0d in the %s run, expected %0d", name, n,
                       runs[alarm].log_word1[n], SAME_ALARM_NAMES[alarm], runs[alarm].cut_number));
    end
  end

  $display("point: %s, close at W%0s%0d, input open at W+%0d, INPUT_ERROR set %0d and RESTART_DONE %0d cycle(s) after the close, %s",
           name, offset < 0 ? "" : "+", offset, open_after_write, runs[0].alarm_edge - runs[0].close_edge,
           runs[1].alarm_edge - runs[1].close_edge,
           single ? "one cycle, truncation logged alone" : "two cycles, both logged");
  if (failures != failures_before) begin
    for (int alarm = 0; alarm < SAME_ALARMS; alarm++)
      close_pass_failed[close_passes[close_passes.size() - 1 - alarm]] = 1'b1;
  end
endtask

task automatic test_restart_log_same_cycle();
  int     kinds[2] = '{CLOSE_BY_TIMEOUT, CLOSE_BY_HEADER};
  longint open_after_write;
  longint lead;
  bit     single;
  bit     restart_missing;
  int     singles;
  int     restarts_missing;
  bit     covered[int];

  // a close well ahead of the write finds the edge at which the input opens
  same_cycle_point(CLOSE_BY_TIMEOUT, -SAME_FAR_CLOSE, open_after_write, lead, single, restart_missing);
  check(!single && !restart_missing,
        "the idle timeout 16 cycles ahead of the write met the restart in one cycle");

  // Each lead is tried again from the open edge just seen when the close
  // moved that edge
  foreach (kinds[k]) begin
    singles          = 0;
    restarts_missing = 0;
    covered.delete();
    for (int target = SAME_LEADS; target >= 1; target--) begin
      for (int tries = 0; tries < SAME_TRIES && !covered.exists(target); tries++) begin
        same_cycle_point(kinds[k], int'(open_after_write) - 1 - target, open_after_write, lead, single,
                         restart_missing);
        if (!covered.exists(int'(lead))) begin
          singles          += int'(single);
          restarts_missing += int'(restart_missing);
        end
        covered[int'(lead)] = 1'b1;
      end
    end

    $display("frame 2 closed by %s: %0d point(s) with both alarms at one edge, %0d without a restart entry",
             same_close_name(kinds[k]), singles, restarts_missing);
    for (int target = 1; target <= SAME_LEADS; target++) begin
      if (!covered.exists(target))
        fail($sformatf("frame 2 closed by %s: no point closed it %0d cycle(s) ahead of the restart's last hold cycle",
                       same_close_name(kinds[k]), target));
    end
    if (restarts_missing > 1)
      fail($sformatf("frame 2 closed by %s: %0d points lack the restart entry, at most one close can meet the restart's cycle",
                     same_close_name(kinds[k]), restarts_missing));
    if (singles > 1)
      fail($sformatf("frame 2 closed by %s: both alarms at one edge at %0d points, at most one close can meet the restart's cycle",
                     same_close_name(kinds[k]), singles));
    if (singles == 0)
      fail($sformatf("frame 2 closed by %s: no point put the truncation and the restart in one cycle, so the case was not reached",
                     same_close_name(kinds[k])));
  end
  close_summary();
endtask

`endif
