// ============================================================================
// tb_tests_probe_close.svh : restarts around the close of a truncated frame
// ============================================================================

// ----------------------------------------------------------------------------
// probe_restart_after_close
// ----------------------------------------------------------------------------
// Each draw sends a lead frame and then a frame T that stops early: whole
// slices only or a partly received last slice, closed by its trailer, by the
// next frame's header or by the idle timeout. The coder may still hold the
// lead frame (a noise frame sent directly ahead) and the link may be held
// from inside T's rows or around its close. COMMAND.RESTART is written at a
// drawn offset from a few cycles before the close to about a hundred after
// it, and a frame F follows once the restart has completed.
//
// The close decides every input count (interface sections 3.4, 10.3, 12.3):
// a frame closed no later than the write is truncated, counted, logged ahead
// of the restart's own entry and raises IRQ bit 0 whatever the restart does
// to it afterwards, and a frame still open when the restart completed is
// none of these. A header or an
// idle timeout that meets T from the cycle before the write until the
// restart has completed may close it or not (section 12.6), and then the
// counts, the log entry and the alarm must agree with each other and with
// T's end word. The counters are compared as differences over the draw, the
// log and IRQ_STATUS are cleared before each draw, and the model checks the
// stream and keeps its own input counts.
localparam int RC_TRAILER = 0;
localparam int RC_HEADER  = 1;
localparam int RC_TIMEOUT = 2;
localparam string RC_CLOSE_NAMES[3] = '{"trailer", "header", "idle timeout"};

localparam int RC_HOLD_NONE  = 0;
localparam int RC_HOLD_ROWS  = 1;  // link held from inside T's rows
localparam int RC_HOLD_CLOSE = 2;  // link held from around T's close
localparam string RC_HOLD_NAMES[3] = '{"ready", "held in the rows", "held at the close"};

localparam int RC_CLOSED = 0;  // closed no later than the write
localparam int RC_OPEN   = 1;  // open until the restart completed
localparam int RC_EITHER = 2;  // met the restart, either outcome
localparam string RC_OUTCOME_NAMES[3] = '{"closed", "open", "either"};

localparam int RC_DRAWS         = 600;
localparam int RC_QUIET_TIMEOUT = 4096;
localparam int RC_WAIT_LIMIT    = 200_000;
localparam int RC_POLL_LIMIT    = 40_000;

typedef struct {
  int     index;
  int     width;
  int     height;
  int     close;
  int     rows;
  int     partial;
  bit     busy;
  int     hold;
  int     offset;
  int     idle_gap;
  int     idle_timeout;
  bit     mismatch;
  int     gap;
  int     number;
  int     next_number;
  int     trailer_number;
  int     missing_rows;
  // measured edges, -1 where there is none
  longint last_beat;
  longint close_edge;
  longint present_edge;
  longint close_accept;
  longint write_edge;
  longint done_edge;
  longint hold_start;
  longint hold_end;
  int     outcome;
  int     open_before;  // STATUS bit 1 two edges before the write, -1 unread
} rc_draw_t;

rc_draw_t rc;
int       rc_failures_before = 0;
int       rc_failed_draws    = 0;
int       rc_outcomes[3];
int       rc_failed_outcomes[3];

// Headers and trailers seen at the input. The watched beat is the closing
// beat of T, by kind, and by number for a header.
int     rc_watch_kind   = -1;
int     rc_watch_number = 0;
longint rc_watch_present = -1;
longint rc_watch_accept  = -1;
int     rc_last_header   = -1;

always @(posedge clk) begin
  if (s_axis_tvalid === 1'b1) begin
    if (int'(s_axis_tuser) == rc_watch_kind &&
        (rc_watch_kind != 1 || s_axis_tdata[31:0] == 32'(rc_watch_number))) begin
      if (rc_watch_present < 0) rc_watch_present = cycle;
      if (s_axis_tready === 1'b1 && rc_watch_accept < 0) rc_watch_accept = cycle;
    end
    if (s_axis_tready === 1'b1 && s_axis_tuser == 2'd1) rc_last_header = int'(s_axis_tdata[31:0]);
  end
end

function automatic string rc_case();
  /* verilator no_inline_task */
  return $sformatf("seed %0d draw %0d: %0d x %0d, T %0d with %0d rows and %0d beats of the next, closed by %s, coder %s, link %s, restart offset %0d planned, %0d measured",
                   seed, rc.index, rc.width, rc.height, rc.number, rc.rows, rc.partial,
                   RC_CLOSE_NAMES[rc.close], rc.busy ? "behind a noise frame" : "idle", RC_HOLD_NAMES[rc.hold],
                   rc.offset, (rc.close_edge >= 0 && rc.write_edge >= 0) ? rc.write_edge - rc.close_edge : 0);
endfunction

function automatic void rc_fail(input string text);
  /* verilator no_inline_task */
  fail($sformatf("draw %0d: %s", rc.index, text));
endfunction

function automatic void rc_check_value(input string what, input longint actual, input longint expected);
  /* verilator no_inline_task */
  if (actual != expected) rc_fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
endfunction

// Link holds, from an edge or from T's header
bit rc_hold_busy = 1'b0;

task automatic rc_hold_link(input longint start_edge, input int cycles);
  rc_hold_busy = 1'b1;
  while (cycle < start_edge) next_cycle();
  rc.hold_start = cycle;
  u_sink.mode   = READY_HOLD;
  wait_cycles(cycles);
  u_sink.mode   = READY_ALWAYS;
  rc.hold_end   = cycle;
  rc_hold_busy  = 1'b0;
endtask

task automatic rc_hold_in_rows(input int delay, input int cycles);
  int waited;
  rc_hold_busy = 1'b1;
  waited = 0;
  while (rc_last_header != rc.number && waited < RC_WAIT_LIMIT) begin
    next_cycle();
    waited++;
  end
  rc_hold_link(cycle + delay, cycles);
endtask

// Waits until the source has placed every beat, or ends the run
task automatic rc_wait_source(input string what);
  int waited;
  waited = 0;
  while (u_source.jobs_done != u_source.jobs_submitted && waited < RC_WAIT_LIMIT) begin
    next_cycle();
    waited++;
  end
  if (u_source.jobs_done != u_source.jobs_submitted) begin
    rc_fail($sformatf("%s: input still stalled after %0d cycles (%s)", what, RC_WAIT_LIMIT, rc_case()));
    finish_test();
  end
endtask

// ----------------------------------------------------------------------------
// Draw
// ----------------------------------------------------------------------------
function automatic void rc_draw(input int index, input int width, input int height);
  /* verilator no_inline_task */
  int draw;
  int row_beats;

  rc              = '{default: 0};
  rc.index        = index;
  rc.width        = width;
  rc.height       = height;
  rc.close        = $urandom_range(2);
  rc.busy         = $urandom_range(99) < 65;
  draw            = $urandom_range(99);
  rc.hold         = (draw < 25) ? RC_HOLD_NONE : (draw < 40) ? RC_HOLD_ROWS : RC_HOLD_CLOSE;
  rc.idle_gap     = ($urandom_range(1) == 0) ? 0 : 1 + $urandom_range(2);
  rc.idle_timeout = (rc.close == RC_TIMEOUT) ? 24 + $urandom_range(176) : RC_QUIET_TIMEOUT;
  rc.mismatch     = (rc.close == RC_TRAILER) && ($urandom_range(99) < 20);
  rc.gap          = (rc.close == RC_HEADER && $urandom_range(99) < 20) ? 1 + $urandom_range(5) : 0;

  // restart offset, many near the close
  draw = $urandom_range(99);
  if (draw < 30) rc.offset = -6 + $urandom_range(12);
  else if (draw < 75) rc.offset = 7 + $urandom_range(63);
  else rc.offset = 71 + $urandom_range(39);

  // rows of T: whole slices, or a partly received last slice
  row_beats = width / 8;
  if ($urandom_range(1) == 0) begin
    rc.rows    = 8 * $urandom_range(height / 8 - 1);
    rc.partial = 0;
  end else begin
    rc.rows    = $urandom_range(height - 1);
    rc.partial = ($urandom_range(2) == 0) ? 0 : 1 + $urandom_range(row_beats - 1);
    if (rc.rows % 8 == 0 && rc.partial == 0) rc.partial = 1;
  end
  for (int s = 0; s < height / 8; s++) begin
    bit touched;
    int done;
    touched = (8 * s < rc.rows) || (rc.partial > 0 && rc.rows / 8 == s);
    if (!touched) continue;
    done = rc.rows - 8 * s;
    if (done > 8) done = 8;
    rc.missing_rows += 8 - done;
  end

  rc.last_beat     = -1;
  rc.close_edge    = -1;
  rc.present_edge  = -1;
  rc.close_accept  = -1;
  rc.write_edge    = -1;
  rc.done_edge     = -1;
  rc.hold_start    = -1;
  rc.hold_end      = -1;
  rc.open_before   = -1;
endfunction

function automatic frame_c rc_frame(input int kind, input int index, input int number, input int width,
                                    input int height);
  /* verilator no_inline_task */
  frame_c f;
  f       = new(width, height, number);
  f.kind  = kind;
  f.seed  = seed;
  f.index = index;
  return f;
endfunction

// ----------------------------------------------------------------------------
// One draw: lead frame, T, the close and the restart, then F
// ----------------------------------------------------------------------------
localparam int RC_MODEL_STATS = PM_STAT_IN_DROPPED_BEATS + 1;

longint rc_counts_before[NUM_COUNTERS];
longint rc_model_before[RC_MODEL_STATS];

task automatic rc_snapshot(output longint counts[NUM_COUNTERS], output longint model[RC_MODEL_STATS]);
  for (int n = 0; n < NUM_COUNTERS; n++) begin
    if (n == C_IDLE_WORDS || n == C_IN_STALL_CYCLES || n == C_OUT_STALL_CYCLES) begin
      counts[n] = 0;
      continue;
    end
    read_counter(n, counts[n]);
  end
  for (int k = 0; k < RC_MODEL_STATS; k++) model[k] = model_stat(k);
endtask

task automatic rc_run_draw(input int index, input int width, input int height, inout int number);
  frame_c    lead;
  frame_c    t;
  frame_c    closer;
  frame_c    fresh;
  longint    counts_after[NUM_COUNTERS];
  longint    model_after[RC_MODEL_STATS];
  longint    delta[NUM_COUNTERS];
  longint    model_delta[RC_MODEL_STATS];
  longint    beat_edge;
  longint    write_target;
  longint    timeouts_before;
  longint    restarts_before;
  longint    headers_before;
  int        lead_kind;
  int        restart_header;
  bit        close_done;
  bit [31:0] value;
  bit        err;
  int        polls;

  rc_draw(index, width, height);
  rc_failures_before = failures;

  // quiet block: clear the log and the alarm, note every count
  reg_write(A_IDLE_TIMEOUT, 32'(rc.idle_timeout));
  reg_write(A_LOG_CLEAR, 32'h1);
  reg_write(A_IRQ_STATUS, 32'hFF);
  rc_snapshot(rc_counts_before, rc_model_before);
  timeouts_before = timeouts_seen;
  restarts_before = restarts_written;
  headers_before  = headers_accepted;

  // frames of the draw, containers counted while the source is idle
  lead_kind = rc.busy ? PM_WL_NOISE : PM_WL_BEAMLINE;
  lead      = rc_frame(lead_kind, 4 * index, number + 1, width, height);
  t         = rc_frame(($urandom_range(1) == 0) ? PM_WL_NOISE : PM_WL_GRADIENT, 4 * index + 1, number + 2,
                       width, height);
  t.rows          = rc.rows;
  t.partial_beats = rc.partial;
  t.trailer       = 1'b0;
  if (rc.mismatch) t.trailer_number = t.number ^ (1 << $urandom_range(31));
  rc.trailer_number = t.trailer_number;
  rc.number       = t.number;
  rc.next_number  = t.number + 1 + rc.gap;
  closer          = rc_frame(PM_WL_GRADIENT, 4 * index + 2, rc.next_number, width, height);
  probe_saturated_sent += count_saturated(lead) + count_saturated(t);
  number = (rc.close == RC_HEADER) ? rc.next_number : t.number;

  // lead frame: drained first, or directly ahead of T
  u_source.send_frame(lead);
  if (!rc.busy) begin
    frame_out_wait(lead.number, RC_WAIT_LIMIT, $sformatf("draw %0d, lead frame", index));
    drain_bounded(RC_WAIT_LIMIT, $sformatf("draw %0d, lead frame", index));
  end
  if (rc.hold == RC_HOLD_ROWS) begin
    int delay;
    int cycles;
    delay  = $urandom_range(3 * width);
    cycles = 50 + $urandom_range(1450);
    rc_hold_busy = 1'b1;
    fork
      rc_hold_in_rows(delay, cycles);
    join_none
  end
  u_source.send_header(t);
  if (rc.rows > 0) u_source.send_rows(t, 0, rc.rows - 1);
  if (rc.partial > 0) u_source.send_row_data(t, rc.rows, rc.partial);
  rc_wait_source($sformatf("draw %0d, rows of T", index));
  rc.last_beat = u_source.last_accept_cycle;

  // the close and the write, both planned from the last beat of T
  if (rc.close == RC_TIMEOUT) begin
    beat_edge = rc.last_beat + rc.idle_timeout;
  end else begin
    int idle;
    idle = rc.idle_gap;
    if (idle + rc.offset < 1) idle = 1 - rc.offset;
    beat_edge = rc.last_beat + 1 + idle;
  end
  write_target = beat_edge + rc.offset;
  if (rc.hold == RC_HOLD_CLOSE) begin
    longint start;
    longint stop;
    start = beat_edge - 10 + $urandom_range(60);
    if (start <= cycle) start = cycle + 1;
    stop = write_target - 20 + $urandom_range(320);
    if (stop < start + 10) stop = start + 10;
    rc_hold_busy = 1'b1;
    fork
      rc_hold_link(start, int'(stop - start));
    join_none
  end

  rc_watch_present = -1;
  rc_watch_accept  = -1;
  rc_watch_kind    = (rc.close == RC_TRAILER) ? 3 : (rc.close == RC_HEADER) ? 1 : -1;
  rc_watch_number  = rc.next_number;
  close_done       = (rc.close == RC_TIMEOUT);
  if (rc.close != RC_TIMEOUT) begin
    fork
      begin
        while (cycle < beat_edge) next_cycle();
        if (rc.close == RC_TRAILER) begin
          u_source.send_trailer(t);
        end else begin
          u_source.send_header(closer);
          u_source.send_rows(closer, 0, height - 1);
          u_source.send_trailer(closer);
        end
        close_done = 1'b1;
      end
    join_none
  end

  if (write_target - 3 >= cycle) begin
    while (cycle < write_target - 3) next_cycle();
    reg_read(A_STATUS, value);
    rc.open_before = value[1];
  end
  while (cycle < write_target - 1) next_cycle();
  u_apb.write(A_COMMAND, 32'h1, err);
  rc.write_edge  = u_apb.done_cycle;
  restart_header = rc_last_header;
  if (err) rc_fail("COMMAND.RESTART write returned pslverr");

  // restart completion, bounded by the first read of 0
  polls = 0;
  do begin
    reg_read(A_COMMAND, value);
    polls++;
  end while (value[0] && polls < RC_POLL_LIMIT);
  if (value[0]) begin
    rc_fail($sformatf("COMMAND.RESTART still reads 1 after %0d polls (%s)", polls, rc_case()));
    finish_test();
  end
  rc.done_edge = u_apb.done_cycle;

  // the closing beats are taken, the link is free again
  while (!close_done && cycle < beat_edge + RC_WAIT_LIMIT) next_cycle();
  rc_wait_source($sformatf("draw %0d, closing beats", index));
  while (rc_hold_busy) next_cycle();

  // where T closed against the write
  rc.close_accept = rc_watch_accept;
  case (rc.close)
    RC_TRAILER: begin
      rc.present_edge = rc_watch_present;
      rc.close_edge   = rc_watch_accept;
      rc.outcome      = (rc.close_edge <= rc.write_edge) ? RC_CLOSED : RC_OPEN;
    end
    RC_HEADER: begin
      rc.present_edge = rc_watch_present;
      rc.close_edge   = rc_watch_present;
      if ((rc_watch_accept >= 0 && rc_watch_accept <= rc.write_edge) || rc.present_edge <= rc.write_edge - 2)
        rc.outcome = RC_CLOSED;
      else if (rc.present_edge <= rc.done_edge + 2) rc.outcome = RC_EITHER;
      else rc.outcome = RC_OPEN;
    end
    default: begin
      rc.close_edge   = rc.last_beat + rc.idle_timeout;
      rc.present_edge = rc.close_edge;
      if (rc.close_edge <= rc.write_edge - 2) rc.outcome = RC_CLOSED;
      else if (rc.close_edge <= rc.done_edge + 2) rc.outcome = RC_EITHER;
      else rc.outcome = RC_OPEN;
      if (rc.close_edge < rc.write_edge && timeouts_seen == timeouts_before)
        rc_fail($sformatf("the testbench saw no idle timeout at edge %0d before the write at %0d", rc.close_edge,
                          rc.write_edge));
    end
  endcase

  rc_watch_kind = -1;

  // F, the frame after the restart, with any number when it is the first
  if (after_restart_seen == restarts_written && restarts_written > restarts_before) number = number + 1;
  else number = number + 1 + (($urandom_range(1) == 0) ? 0 : 1 + $urandom_range(1000));
  fresh = rc_frame(PM_WL_GRADIENT, 4 * index + 3, number, width, height);
  u_source.send_frame(fresh);
  rc_wait_source($sformatf("draw %0d, frame after the restart", index));
  frame_out_wait(fresh.number, RC_WAIT_LIMIT, $sformatf("draw %0d, frame after the restart", index));
  drain_bounded(RC_WAIT_LIMIT, $sformatf("draw %0d", index));

  $display("probe_restart_after_close: %s: beat presented at %0d, accepted at %0d, closed at %0d, STATUS.frame open %0d before the write at %0d, restart done by %0d, link held %0d to %0d, outcome %s",
           rc_case(), rc.present_edge, rc.close_accept, rc.close_edge, rc.open_before, rc.write_edge, rc.done_edge,
           rc.hold_start, rc.hold_end, RC_OUTCOME_NAMES[rc.outcome]);

  rc_snapshot(counts_after, model_after);
  for (int n = 0; n < NUM_COUNTERS; n++) delta[n] = counts_after[n] - rc_counts_before[n];
  for (int k = 0; k < RC_MODEL_STATS; k++) model_delta[k] = model_after[k] - rc_model_before[k];
  rc_check_draw(delta, model_delta, restart_header, headers_accepted - headers_before);

  rc_outcomes[rc.outcome]++;
  if (failures != rc_failures_before) begin
    rc_failed_draws++;
    rc_failed_outcomes[rc.outcome]++;
    $display("probe_restart_after_close: FAILED %s, outcome %s", rc_case(), RC_OUTCOME_NAMES[rc.outcome]);
  end
endtask

// ----------------------------------------------------------------------------
// Checks of one draw
// ----------------------------------------------------------------------------
typedef struct {
  int code;
  int detail;
  int frame_a;
  int frame_b;
  bit required;
  bit seen;
} rc_entry_t;

task automatic rc_check_draw(input longint delta[NUM_COUNTERS], input longint model_delta[RC_MODEL_STATS],
                             input int restart_header, input longint headers);
  rc_entry_t   expected[$];
  string       entries;
  bit [31:0]   log_status;
  bit [31:0]   irq_status;
  bit [31:0]   word0;
  bit [31:0]   word1;
  longint      truncated;
  longint      missing;
  longint      gaps;
  longint      mismatches;
  longint      dropped;
  bit          counted;
  bit          accepted_before;
  bit          input_error;
  int          note;
  int          truncated_entry;
  int          restart_entry;
  int unsigned end_word;
  bit          end_seen;

  // T's end word, where T reached the stream
  end_seen = 1'b0;
  note     = note_index(rc.number);
  if (note >= 0 && pm_frame_end(note, end_word) == 0) end_seen = 1'b1;

  // expected input counts
  accepted_before = (rc.close == RC_HEADER) && rc.close_accept >= 0 && rc.close_accept <= rc.write_edge;
  counted         = (rc.outcome == RC_CLOSED);
  if (rc.outcome == RC_EITHER) begin
    counted = delta[C_TRUNCATED_FRAMES] == 1;
    if (end_seen && (end_word[16] || !end_word[17]) && !counted)
      rc_fail($sformatf("T's end word %08h shows a close, but TRUNCATED_FRAMES did not count it", end_word));
  end
  truncated  = counted;
  missing    = counted ? rc.missing_rows : 0;
  gaps       = (accepted_before && rc.gap > 0) ? 1 : 0;
  mismatches = (rc.close == RC_TRAILER && rc.outcome == RC_CLOSED && rc.mismatch) ? 1 : 0;
  dropped    = beats_dropped_after_restart();

  rc_check_value("TRUNCATED_FRAMES over the draw", delta[C_TRUNCATED_FRAMES], truncated);
  rc_check_value("MISSING_ROWS over the draw", delta[C_MISSING_ROWS], missing);
  rc_check_value("FRAME_GAPS over the draw", delta[C_FRAME_GAPS], gaps);
  rc_check_value("TRAILER_MISMATCHES over the draw", delta[C_TRAILER_MISMATCHES], mismatches);
  rc_check_value("DROPPED_BEATS over the draw", delta[C_DROPPED_BEATS], dropped);
  rc_check_value("FRAMES_IN over the draw", delta[C_FRAMES_IN], headers);
  rc_check_value("headers accepted in the draw", headers, (rc.close == RC_HEADER) ? 4 : 3);
  rc_check_value("RESTARTS over the draw", delta[C_RESTARTS], 1);
  foreach (delta[n]) begin
    if (n inside {C_ROW_CRC_ERRORS, C_ROW_LENGTH_ERRORS, C_ROW_INDEX_ERRORS, C_WATCHDOG_EXPIRIES,
                  C_SUBSTITUTED_BLOCKS, C_LB_CORRECTED, C_LB_UNCORRECTABLE, C_REF_CORRECTED,
                  C_REF_UNCORRECTABLE, C_OB_CORRECTED, C_OB_UNCORRECTABLE, C_TMR_CORRECTIONS,
                  C_CF_CORRECTED, C_CF_UNCORRECTABLE, C_SLICE_PARITY})
      rc_check_value({COUNTER_NAMES[n], " over the draw"}, delta[n], 0);
  end

  // The model counts where the testbench saw the close, so it must agree
  // with a firm outcome, and give one of the two otherwise.
  if (rc.outcome != RC_EITHER) begin
    if (model_delta[PM_STAT_IN_TRUNCATED] != truncated || model_delta[PM_STAT_IN_MISSING_ROWS] != missing)
      rc_fail($sformatf("the model counts %0d truncated frames and %0d missing rows, the draw gives %0d and %0d",
                        model_delta[PM_STAT_IN_TRUNCATED], model_delta[PM_STAT_IN_MISSING_ROWS], truncated,
                        missing));
  end
  rc_check_value("model frame-number gaps", model_delta[PM_STAT_IN_GAPS], gaps);
  rc_check_value("model trailer mismatches", model_delta[PM_STAT_IN_TRAILER_MISMATCHES], mismatches);
  rc_check_value("model dropped beats", model_delta[PM_STAT_IN_DROPPED_BEATS], dropped);
  rc_check_value("model headers", model_delta[PM_STAT_FRAMES_IN], headers);

  // T's end word against its close
  if (end_seen) begin
    if (rc.outcome == RC_CLOSED && !end_word[16])
      rc_fail($sformatf("T's end word %08h lacks the truncated bit of a close no later than the write", end_word));
    if (rc.outcome == RC_OPEN && (end_word[16] || !end_word[17]))
      rc_fail($sformatf("T's end word %08h, for a frame open until the restart completed", end_word));
  end

  // log entries: required ones in order, optional ones where two errors can
  // meet in one cycle
  if (counted) begin
    expected.push_back('{LOG_TRUNCATED, rc.rows | ((rc.close == RC_HEADER) ? TRUNC_HEADER << 9 :
                                                   (rc.close == RC_TIMEOUT) ? TRUNC_IDLE << 9 : TRUNC_TRAILER << 9),
                         rc.number, (rc.close == RC_HEADER) ? rc.next_number : rc.number, 1'b1, 1'b0});
  end
  if (mismatches > 0)
    expected.push_back('{LOG_TRAILER_MISMATCH, rc.trailer_number & 32'hFF_FFFF, rc.number, rc.number, 1'b0,
                         1'b0});
  if (gaps > 0)
    expected.push_back('{LOG_FRAME_GAP, rc.next_number & 32'hFF_FFFF, rc.next_number, rc.next_number, 1'b0, 1'b0});
  // The log writes one entry per cycle, the lowest code. A close from two
  // cycles before the write on can reach the monitor in the cycle that
  // completes the restart, and then only the truncation is logged.
  expected.push_back('{LOG_RESTART, 0, restart_header, restart_header,
                       !(counted && rc.close_edge + 2 >= rc.write_edge), 1'b0});

  reg_read(A_LOG_STATUS, log_status);
  if (log_status[8]) rc_fail($sformatf("LOG_STATUS %08h shows an overflow", log_status));
  truncated_entry = -1;
  restart_entry   = -1;
  entries         = "";
  for (int n = 0; n < int'(log_status[4:0]) && n < LOG_ENTRIES; n++) begin
    bit matched;
    reg_read(A_LOG + addr_t'(8 * n), word0);
    reg_read(A_LOG + addr_t'(8 * n + 4), word1);
    entries = {entries, $sformatf(" %08h/%0d", word0, word1)};
    matched = 1'b0;
    foreach (expected[i]) begin
      if (matched || expected[i].seen || int'(word0[31:24]) != expected[i].code) continue;
      matched = 1'b1;
      expected[i].seen = 1'b1;
      if (int'(word0[23:0]) != expected[i].detail)
        rc_fail($sformatf("log entry %0d (code %02h) has detail %06h, expected %06h", n, word0[31:24], word0[23:0],
                          expected[i].detail));
      if (int'(word1) != expected[i].frame_a && int'(word1) != expected[i].frame_b)
        rc_fail($sformatf("log entry %0d (code %02h) names frame %0d, expected %0d%s", n, word0[31:24], word1,
                          expected[i].frame_a,
                          (expected[i].frame_b != expected[i].frame_a) ? $sformatf(" or %0d", expected[i].frame_b) : ""));
      if (expected[i].code == LOG_TRUNCATED) truncated_entry = n;
      if (expected[i].code == LOG_RESTART) restart_entry = n;
    end
    if (!matched) rc_fail($sformatf("log entry %0d is %08h %08h, which the draw does not explain", n, word0, word1));
  end
  foreach (expected[i]) begin
    if (expected[i].required && !expected[i].seen)
      rc_fail($sformatf("no log entry with code %02h (detail %06h, frame %0d)%s", expected[i].code,
                        expected[i].detail, expected[i].frame_a,
                        (expected[i].code == LOG_TRUNCATED) ? $sformatf(", %0d entries held", log_status[4:0]) : ""));
  end
  if (rc.outcome == RC_CLOSED && truncated_entry >= 0 && restart_entry >= 0 && truncated_entry > restart_entry)
    rc_fail($sformatf("the truncation is logged in entry %0d, after the restart in entry %0d", truncated_entry,
                      restart_entry));

  // alarm causes: restart done, input error as counted
  input_error = (delta[C_TRUNCATED_FRAMES] + delta[C_FRAME_GAPS] + delta[C_TRAILER_MISMATCHES]) > 0;
  if (rc.outcome != RC_EITHER) input_error = (truncated + gaps + mismatches) > 0;
  reg_read(A_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_RESTART_DONE] != 1'b1) rc_fail($sformatf("IRQ_STATUS %08h without RESTART_DONE", irq_status));
  if (irq_status[IRQ_INPUT_ERROR] != input_error)
    rc_fail($sformatf("IRQ_STATUS %08h has INPUT_ERROR %0b, expected %0b", irq_status, irq_status[IRQ_INPUT_ERROR],
                      input_error));
  if ((irq_status & 32'hD6) != 0) rc_fail($sformatf("IRQ_STATUS %08h has causes the draw does not raise", irq_status));
  reg_check(A_STATUS, 32'h0, "STATUS.restart in progress after the draw", 32'h4);
  if (failures != rc_failures_before)
    $display("probe_restart_after_close: draw %0d log:%s, counter changes TRUNCATED_FRAMES %0d MISSING_ROWS %0d FRAME_GAPS %0d TRAILER_MISMATCHES %0d DROPPED_BEATS %0d FRAMES_IN %0d RESTARTS %0d, IRQ_STATUS %02h, T's end word %s",
             rc.index, entries, delta[C_TRUNCATED_FRAMES], delta[C_MISSING_ROWS], delta[C_FRAME_GAPS],
             delta[C_TRAILER_MISMATCHES], delta[C_DROPPED_BEATS], delta[C_FRAMES_IN], delta[C_RESTARTS],
             irq_status[7:0], end_seen ? $sformatf("%08h", end_word) : "not in the stream");
endtask

// Counters that follow from the walked stream. Every block of a slice with
// the owed or bad-row flag is INTRA, except the blocks that an abort issued
// as SKIP at the end of its open slice.
task automatic rc_stream_counters();
  longint forced;
  longint missing;
  longint degraded;
  forced   = 0;
  missing  = 0;
  degraded = 0;
  foreach (probe_slices[i]) begin
    probe_slice_t s;
    probe_frame_t f;
    s = probe_slices[i];
    f = probe_frames[s.frame];
    missing  += s.missing;
    degraded += s.level > 0;
    if (s.missing || !(s.owed || s.bad)) continue;
    forced += s.modes[0];
    if (s.modes[0] != f.width_blocks && !(f.ended && f.end_word[17] && s.modes[0] < f.width_blocks))
      fail($sformatf("frame %0d slice %0d: forced slice with %0d INTRA mode words for %0d blocks, end word %08h",
                     f.number, s.index, s.modes[0], f.width_blocks, f.end_word));
  end
  counter_check(C_FORCED_INTRA_BLOCKS, forced);
  counter_check(C_MISSING_SLICES, missing);
  counter_check(C_DEGRADED_SLICES, degraded);
  counter_check(C_FRAMES_OUT, probe_ended_frames());
endtask

// ----------------------------------------------------------------------------
// Run
// ----------------------------------------------------------------------------
task automatic test_probe_restart_after_close();
  int draws;
  int number;
  int width;
  int height;
  int widths[6] = '{8, 16, 32, 64, 128, 256};
  int weights[6] = '{15, 15, 20, 20, 15, 15};

  if (!$value$plusargs("draws=%d", draws)) draws = RC_DRAWS;
  max_cycles = 40_000_000;
  setup(256, 256, 32);
  probe_record_start();
  probe_valid_watch = 1'b1;
  after_restart_numbers.delete();
  after_restart_seen = restarts_written;
  rc_outcomes        = '{0, 0, 0};
  rc_failed_outcomes = '{0, 0, 0};
  rc_failed_draws    = 0;
  number             = $urandom_range(1000);
  width              = 256;
  height             = 256;

  for (int index = 0; index < draws; index++) begin
    int new_width;
    int new_height;
    int pick;
    pick = $urandom_range(99);
    new_width = 8;
    for (int k = 5; k >= 0; k--) begin
      int sum;
      sum = 0;
      for (int j = 0; j < k; j++) sum += weights[j];
      if (pick >= sum) begin
        new_width = widths[k];
        break;
      end
    end
    // Seven to nine block rows fill the slice queue of a frame closed early
    // while its start waits for the coder to drain (section 8.3).
    pick = $urandom_range(99);
    if (pick < 35) new_height = 8 * (7 + $urandom_range(2));
    else if (pick < 65) new_height = 8 * (1 + $urandom_range(5));
    else new_height = 8 * (10 + $urandom_range(22));
    if (new_width != width || new_height != height) begin
      set_roi(new_width, new_height);
      width  = new_width;
      height = new_height;
    end
    rc_run_draw(index, width, height, number);
  end

  drain_bounded(RC_WAIT_LIMIT, "the last draw");
  probe_valid_watch = 1'b0;
  report_stats();

  // the whole stream
  probe_walk();
  rc_stream_counters();
  counter_check(C_PACKETS, u_sink.packets);
  counter_check(C_SATURATED_PIXELS, probe_saturated_sent);
  check_sequence(0);
  probe_valid_check();
  check_value("frames first after a restart", after_restart_numbers.size(), restarts_written);
  foreach (after_restart_numbers[i]) fresh_frame_check(after_restart_numbers[i]);

  $display("probe_restart_after_close: %0d draws, %0d closed, %0d open, %0d either; failed draws %0d (%0d closed, %0d open, %0d either)",
           draws, rc_outcomes[RC_CLOSED], rc_outcomes[RC_OPEN], rc_outcomes[RC_EITHER], rc_failed_draws,
           rc_failed_outcomes[RC_CLOSED], rc_failed_outcomes[RC_OPEN], rc_failed_outcomes[RC_EITHER]);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_probe_close(output bit found);
  found = 1'b1;
  case (base_name)
    "probe_restart_after_close": fork test_probe_restart_after_close(); join
    default: found = 1'b0;
  endcase
endtask
