// ============================================================================
// tb_tests_probe_stall.svh : longest legal input stall against the watchdog
// ============================================================================

// ----------------------------------------------------------------------------
// Counted stall at the ports
// ----------------------------------------------------------------------------
// The run follows the watchdog's rules as far as the ports show them: a cycle
// with the input waiting counts with the link ready and holds with it held,
// and any other cycle clears. Admissions are not visible here, so the run is
// an upper bound of the watchdog's count. The watchdog itself is set to the
// specification's bound of 1,200 with its restart off, so that an expiry is
// counted and logged without disturbing the stream. The plusarg
// +legal_stall_limit=N sets another limit, and the stimulus does not depend
// on it, so runs at several limits bisect the watchdog's longest count.
localparam int STALL_BOUND = 1200;

bit     legal_stall_watch         = 1'b0;
bit     legal_stall_in_run        = 1'b0;
longint legal_stall_count         = 0;
longint legal_stall_span          = 0;
longint legal_stall_start         = 0;
longint legal_stall_longest       = 0;
longint legal_stall_longest_span  = 0;
longint legal_stall_longest_start = 0;
longint legal_stall_longest_end   = 0;
int     legal_stall_longest_kind  = 0;
longint legal_stall_expiry_cycle  = -1;
longint legal_stall_expiry_count  = 0;
bit     legal_stall_irq_last      = 1'b0;
int     legal_stall_limit         = STALL_BOUND;
string  legal_stall_phase         = "";
string  legal_stall_longest_phase = "";

always @(posedge clk) begin
  if (legal_stall_watch) begin
    if (s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1) begin
      if (!legal_stall_in_run) legal_stall_start = cycle;
      legal_stall_in_run = 1'b1;
      if (m_axis_tready === 1'b1) legal_stall_count++;
      legal_stall_span++;
      if (legal_stall_count > legal_stall_longest) begin
        legal_stall_longest       = legal_stall_count;
        legal_stall_longest_span  = legal_stall_span;
        legal_stall_longest_start = legal_stall_start;
        legal_stall_longest_end   = cycle;
        legal_stall_longest_kind  = int'(s_axis_tuser);
        legal_stall_longest_phase = legal_stall_phase;
      end
    end else begin
      legal_stall_in_run = 1'b0;
      legal_stall_count  = 0;
      legal_stall_span   = 0;
    end

    // IRQ_MASK holds only the watchdog cause
    if (irq === 1'b1 && !legal_stall_irq_last && legal_stall_expiry_cycle < 0) begin
      legal_stall_expiry_cycle = cycle;
      legal_stall_expiry_count = legal_stall_count;
      $display("watchdog expiry seen on irq at cycle %0d (%s): counted run at the ports %0d, started at cycle %0d",
               cycle, legal_stall_phase, legal_stall_count, legal_stall_start);
    end
    legal_stall_irq_last = (irq === 1'b1);
  end
end

function automatic string beat_kind_name(input int kind);
  /* verilator no_inline_task */
  case (kind)
    0:       return "data";
    1:       return "header";
    2:       return "row end";
    default: return "trailer";
  endcase
endfunction

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
// Containers alternate between 0 and 4,095 in a checkerboard whose phase
// flips from frame to frame, so every block differs from its reference by
// 767 at every pixel and codes as INTRA of about 1,540 bits, the longest
// block of legal operation. Rate control is off, so no slice is degraded.
int legal_stall_phase_flip = 0;

function automatic frame_c legal_stall_board(input int width, input int height, input int board_rows = 256);
  /* verilator no_inline_task */
  frame_c f;
  f = new(width, height, next_number);
  f.content = CONTENT_ZERO;
  next_number++;
  for (int y = 0; y < height && y < board_rows; y++) begin
    for (int x = 0; x < width; x++) begin
      if ((x + y + legal_stall_phase_flip) % 2 == 1) f.pixel_override[y*256+x] = 4095;
    end
  end
  legal_stall_phase_flip ^= 1;
  return f;
endfunction

// A flat step of 7 on a flat picture, which the default set codes as LATENT
function automatic frame_c legal_stall_flat(input int width, input int height);
  frame_c f;
  f = flat_frame(legal_stall_phase_flip ? 107 : 100, width, height);
  legal_stall_phase_flip ^= 1;
  return f;
endfunction

task automatic legal_stall_setup(input int width, input int height);
  bit [11:0] off[7] = '{12'd4095, 12'd4095, 12'd4095, 12'd4095, 12'd4095, 12'd4095, 12'd4095};
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  if (!$value$plusargs("legal_stall_limit=%d", legal_stall_limit)) legal_stall_limit = STALL_BOUND;
  reg_write(A_CTRL, 32'h0);
  reg_write(A_WDOG_LIMIT, 32'(legal_stall_limit));
  reg_write(A_IRQ_MASK, 32'(1) << IRQ_WATCHDOG);
  reg_write(A_SH_CODING, 32'd0);
  probe_set_thresholds(off);
  set_roi(width, height);
  probe_record_start();
  probe_valid_watch   = 1'b1;
  legal_stall_phase_flip    = 0;
  legal_stall_longest       = 0;
  legal_stall_expiry_cycle  = -1;
  legal_stall_irq_last      = 1'b0;
  legal_stall_watch         = 1'b1;
endtask

// Frames go to the source from one process, in order and without a gap
int legal_stall_frames_queued = 0;
int legal_stall_frames_sent   = 0;

task automatic legal_stall_send(input frame_c list[$]);
  /* verilator no_inline_task */
  legal_stall_frames_queued += list.size();
  fork
    begin
      frame_c frames_left[$];
      frames_left = list;
      foreach (frames_left[i]) begin
        u_source.send_frame(frames_left[i]);
        legal_stall_frames_sent++;
      end
    end
  join_none
endtask

// Waits until the source has placed every queued frame
task automatic legal_stall_input_done(input int limit, input string what);
  /* verilator no_inline_task */
  int waited;
  waited = 0;
  while ((legal_stall_frames_sent != legal_stall_frames_queued || u_source.jobs_done != u_source.jobs_submitted) &&
         waited < limit) begin
    next_cycle();
    waited++;
  end
  if (legal_stall_frames_sent != legal_stall_frames_queued || u_source.jobs_done != u_source.jobs_submitted) begin
    fail($sformatf("%s: input still stalled after %0d cycles at cycle %0d, %0d of %0d frames sent", what, limit,
                   cycle, legal_stall_frames_sent, legal_stall_frames_queued));
    finish_test();
  end
endtask

// Changes the ROI between segments, once the input has taken every beat
task automatic legal_stall_roi(input int width, input int height);
  legal_stall_input_done(400_000, "segment");
  set_roi(width, height);
endtask

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// The run is legal, so the watchdog never expires at the bound, nothing
// restarts, the stream and the reference follow the model, and only the
// error counters in the mask move.
task automatic legal_stall_report(input string name);
  /* verilator no_inline_task */
  $display("%s: longest counted stall at the ports %0d cycles (%0d with the link held included), beat %s, cycles %0d to %0d, in %s",
           name, legal_stall_longest, legal_stall_longest_span, beat_kind_name(legal_stall_longest_kind), legal_stall_longest_start,
           legal_stall_longest_end, legal_stall_longest_phase);
endtask

task automatic legal_stall_check(input string name, input int frames, input bit [31:0] except = 32'h0,
                           input int log_entries = 0);
  /* verilator no_inline_task */
  bit [31:0] status;
  longint    expiries;
  drain(frames);
  legal_stall_watch       = 1'b0;
  probe_valid_watch = 1'b0;
  report_stats();
  legal_stall_report(name);
  read_counter(C_WATCHDOG_EXPIRIES, expiries);
  if (expiries != 0 || legal_stall_expiry_cycle >= 0)
    fail($sformatf("%s: %0d watchdog expiries at WDOG_LIMIT %0d in a legal run, first on irq at cycle %0d with a counted run of %0d at the ports",
                   name, expiries, legal_stall_limit, legal_stall_expiry_cycle, legal_stall_expiry_count));
  check_clean_run(frames);
  probe_errors_zero(except);
  counter_check(C_RESTARTS, 0);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_WATCHDOG] == 1'b0, $sformatf("%s: IRQ_STATUS.WATCHDOG set", name));
  check(status[IRQ_RESTART_DONE] == 1'b0, $sformatf("%s: IRQ_STATUS.RESTART_DONE set", name));
  check(status[1] == 1'b0, $sformatf("%s: IRQ_STATUS.MEM_UNCORRECTABLE set", name));
  log_count_check(log_entries);
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  no_restart_cause();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_stall_drain
// ----------------------------------------------------------------------------
// Frames of fewer than ten block rows, back to back with the link always
// ready, so that every frame start waits for the coder to drain while the
// output buffer is full of the longest INTRA blocks. The widths give one,
// two, four, eight and 32 blocks a slice, and a frame of one block row
// drains after each slice.
task automatic test_probe_stall_drain();
  int widths[6]  = '{16, 8, 64, 32, 256, 8};
  int heights[6] = '{72, 72, 72, 32, 72, 8};
  int counts[6]  = '{10, 10, 6, 8, 3, 24};
  int frames;
  max_cycles = 400_000;
  legal_stall_setup(widths[0], heights[0]);
  frames = 0;
  for (int s = 0; s < 6; s++) begin
    frame_c list[$];
    if (s > 0) legal_stall_roi(widths[s], heights[s]);
    legal_stall_phase = $sformatf("%0d x %0d", widths[s], heights[s]);
    for (int i = 0; i < counts[s]; i++) list.push_back(legal_stall_board(widths[s], heights[s]));
    legal_stall_send(list);
    frames += counts[s];
  end
  legal_stall_input_done(400_000, "last segment");
  legal_stall_check("probe_stall_drain", frames);
endtask

// ----------------------------------------------------------------------------
// probe_stall_link_release
// ----------------------------------------------------------------------------
// The same drains under a link held for long stretches and released in
// patterns: held until the buffer is full and released for as long, ready
// for a few cycles in every period, ready for about one packet at a time,
// ready every other cycle, and long holds with short releases. Held cycles
// do not count, so every pattern must stay within the bound in the cycles
// with the link ready.
bit legal_stall_pattern_run = 1'b0;
int legal_stall_pattern     = 0;

localparam int SP_HOLD_RELEASE = 0;  // held 3,000 cycles, then ready 3,000
localparam int SP_SHORT_READY  = 1;  // ready 7 of every 64 cycles
localparam int SP_PACKET       = 2;  // ready 256 cycles, held 700
localparam int SP_HALF         = 3;  // ready every other cycle
localparam int SP_LONG_HOLD    = 4;  // held 20,000 cycles, ready 1,500

task automatic legal_stall_pattern_driver();
  while (legal_stall_pattern_run) begin
    int ready_cycles;
    int held_cycles;
    case (legal_stall_pattern)
      SP_HOLD_RELEASE: begin ready_cycles = 3000; held_cycles = 3000;  end
      SP_SHORT_READY:  begin ready_cycles = 7;    held_cycles = 57;    end
      SP_PACKET:       begin ready_cycles = 256;  held_cycles = 700;   end
      SP_HALF:         begin ready_cycles = 1;    held_cycles = 1;     end
      default:         begin ready_cycles = 1500; held_cycles = 20000; end
    endcase
    u_sink.mode = READY_HOLD;
    for (int k = 0; k < held_cycles && legal_stall_pattern_run; k++) next_cycle();
    u_sink.mode = READY_ALWAYS;
    for (int k = 0; k < ready_cycles && legal_stall_pattern_run; k++) next_cycle();
  end
  u_sink.mode = READY_ALWAYS;
endtask

task automatic legal_stall_pattern_start(input int pattern);
  legal_stall_pattern     = pattern;
  legal_stall_pattern_run = 1'b1;
  fork
    legal_stall_pattern_driver();
  join_none
endtask

task automatic legal_stall_pattern_stop();
  legal_stall_pattern_run = 1'b0;
  wait_cycles(2);
endtask

task automatic test_probe_stall_link_release();
  string names[5] = '{"held then released", "ready 7 in 64", "one packet at a time", "ready every other cycle",
                      "long holds"};
  int    widths[5]  = '{64, 16, 16, 8, 32};
  int    heights[5] = '{72, 72, 72, 72, 32};
  int    frames;
  max_cycles = 900_000;
  legal_stall_setup(widths[0], heights[0]);
  frames = 0;
  for (int p = 0; p < 5; p++) begin
    frame_c list[$];
    if (p > 0) begin
      legal_stall_input_done(400_000, "pattern");
      legal_stall_pattern_stop();
      set_roi(widths[p], heights[p]);
    end
    legal_stall_phase = $sformatf("%s, %0d x %0d", names[p], widths[p], heights[p]);
    legal_stall_pattern_start(p);
    for (int i = 0; i < 5; i++) list.push_back(legal_stall_board(widths[p], heights[p]));
    legal_stall_send(list);
    frames += 5;
  end
  legal_stall_input_done(800_000, "last pattern");
  legal_stall_pattern_stop();
  legal_stall_check("probe_stall_link_release", frames);
endtask

// ----------------------------------------------------------------------------
// probe_stall_frame_tags
// ----------------------------------------------------------------------------
// Frames of one and two blocks back to back, so that four frames are in the
// block and each further header waits for a free frame tag while the frame
// starts wait for the coder to drain. The link is ready, then ready for
// about one packet at a time.
task automatic test_probe_stall_frame_tags();
  int widths[3]  = '{8, 16, 8};
  int heights[3] = '{8, 8, 16};
  int frames;
  max_cycles = 400_000;
  legal_stall_setup(widths[0], heights[0]);
  frames = 0;
  for (int s = 0; s < 6; s++) begin
    frame_c list[$];
    int     w;
    int     h;
    w = widths[s % 3];
    h = heights[s % 3];
    if (s > 0) begin
      legal_stall_input_done(400_000, "segment");
      legal_stall_pattern_stop();
      set_roi(w, h);
    end
    legal_stall_phase = $sformatf("%0d x %0d, link %s", w, h, (s < 3) ? "ready" : "one packet at a time");
    if (s >= 3) legal_stall_pattern_start(SP_PACKET);
    for (int i = 0; i < 30; i++) list.push_back(legal_stall_board(w, h));
    legal_stall_send(list);
    frames += 30;
  end
  legal_stall_input_done(400_000, "last segment");
  legal_stall_pattern_stop();
  legal_stall_check("probe_stall_frame_tags", frames);
endtask

// ----------------------------------------------------------------------------
// probe_stall_missing_end
// ----------------------------------------------------------------------------
// Frames whose last slices are missing, closed by their trailer or by the
// next header, between complete frames of the longest blocks. A closing
// frame holds the input until its missing slices and its end have entered
// the slice queue, and with fewer than ten block rows the next frame start
// also waits for the coder to drain. Truncated frames are counted and
// logged as the specification lists, nothing else.
task automatic test_probe_stall_missing_end();
  int widths[3]  = '{64, 16, 256};
  int heights[3] = '{72, 72, 256};
  int kept[3]    = '{8, 16, 8};     // rows sent in a truncated frame
  int counts[3]  = '{6, 6, 3};
  int frames;
  int truncated;
  int missing_slices;
  int log_entries;
  max_cycles = 600_000;
  legal_stall_setup(widths[0], heights[0]);
  frames         = 0;
  truncated      = 0;
  missing_slices = 0;
  for (int s = 0; s < 3; s++) begin
    frame_c list[$];
    if (s > 0) legal_stall_roi(widths[s], heights[s]);
    legal_stall_phase = $sformatf("%0d x %0d, %0d rows kept", widths[s], heights[s], kept[s]);
    for (int i = 0; i < counts[s]; i++) begin
      frame_c f;
      f = legal_stall_board(widths[s], heights[s]);
      // odd frames truncated, every other one closed by the next header
      if (i % 2 == 1 || (s == 2 && i > 0)) begin
        f.rows    = kept[s];
        f.trailer = (i % 4 == 1) || (i == counts[s] - 1);
        truncated++;
        missing_slices += (heights[s] - kept[s]) / 8;
      end
      list.push_back(f);
    end
    legal_stall_send(list);
    frames += counts[s];
  end
  legal_stall_input_done(600_000, "last segment");
  log_entries = (truncated < LOG_ENTRIES) ? truncated : LOG_ENTRIES;
  legal_stall_check("probe_stall_missing_end", frames,
              (32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_SLICES), log_entries);
  counter_check(C_TRUNCATED_FRAMES, truncated);
  counter_check(C_MISSING_SLICES, missing_slices);
  for (int n = 0; n < log_entries; n++) begin
    bit [31:0] word0;
    reg_read(A_LOG + addr_t'(8 * n), word0);
    check_value($sformatf("code of log entry %0d", n), longint'(word0[31:24]), LOG_TRUNCATED);
  end
endtask

// ----------------------------------------------------------------------------
// probe_stall_roi_swap
// ----------------------------------------------------------------------------
// Back-to-back frames in which every header after the first takes a swap of
// the weight banks, most with a new ROI, and a new E, so that frames of
// different shapes, all INTRA after each ROI change, meet in the block.
// Frames of the longest blocks alternate with flat steps, which are LATENT
// when they follow a flat frame of the same ROI. Each
// request is written once the previous frame's header has been accepted, so
// the next header takes it while the source offers it without a gap.
task automatic test_probe_stall_roi_swap();
  int     widths[14]  = '{256, 16, 64, 64, 64, 8, 256, 32, 32, 32, 8, 128, 16, 256};
  int     heights[14] = '{72, 8, 72, 72, 72, 8, 16, 72, 72, 72, 72, 24, 256, 72};
  int     latent[14]  = '{0, 0, 1, 1, 0, 0, 1, 0, 1, 1, 0, 0, 0, 0};
  frame_c list[$];
  longint base_headers;
  int     frames;
  max_cycles = 900_000;
  legal_stall_setup(widths[0], heights[0]);
  frames = 14;
  for (int i = 0; i < frames; i++) begin
    if (latent[i] && LATENT) list.push_back(legal_stall_flat(widths[i], heights[i]));
    else list.push_back(legal_stall_board(widths[i], heights[i]));
  end
  legal_stall_phase  = "ROI changes and swaps";
  base_headers = headers_accepted;
  legal_stall_send(list);
  for (int i = 1; i < frames; i++) begin
    wait (headers_accepted >= base_headers + i);
    #1;
    if (widths[i] != widths[i-1] || heights[i] != heights[i-1])
      reg_write(A_SH_ROI, (32'(heights[i]) << 16) | 32'(widths[i]));
    reg_write(A_SH_CODING, 32'(i % 3));
    reg_write(A_COMMAND, 32'h2);
    check(headers_accepted == base_headers + i,
          $sformatf("header of frame %0d accepted before its swap request was written", i));
  end
  legal_stall_input_done(800_000, "last frame");
  legal_stall_check("probe_stall_roi_swap", frames);
  foreach (probe_frames[i]) begin
    if (i >= frames) break;
    if (probe_frames[i].width_blocks != widths[i] / 8 || probe_frames[i].height_blocks != heights[i] / 8)
      fail($sformatf("frame %0d: header ROI %0d x %0d blocks, expected %0d x %0d", probe_frames[i].number,
                     probe_frames[i].width_blocks, probe_frames[i].height_blocks, widths[i] / 8,
                     heights[i] / 8));
  end
  if (LATENT) check(model_stat(PM_STAT_BLK_LATENT) > 0, "no LATENT block in the flat steps");
endtask

// ----------------------------------------------------------------------------
// probe_stall_flush_hold
// ----------------------------------------------------------------------------
// A partial packet closed by the flush timeout takes 256 cycles of the link
// like a full one but frees only the words that it carries. The link is
// held just after such a packet has started, while frames of the longest
// blocks keep coming, until the output buffer is full and the input has
// stalled for a long time, and is then released for good. The rest of the
// partial packet then goes out in cycles that count while the coder cannot
// write, ahead of the drain of section 11.1.
localparam int LEGAL_STALL_FLUSH = 16;

longint legal_stall_packet_start = -1;  // cycle in which word 0 of a packet was taken
int     legal_stall_packet_word  = -1;  // words of the current packet taken
int     legal_stall_payload      = 0;   // payload length of the current packet

always @(posedge clk) begin
  if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
    if (legal_stall_packet_word < 0) begin
      if (m_axis_tdata != IDLE_WORD || m_axis_tlast === 1'b1) begin
        legal_stall_packet_word  = 1;
        legal_stall_packet_start = cycle;
      end
    end else begin
      if (legal_stall_packet_word == 1) legal_stall_payload = int'(m_axis_tdata[15:0]);
      legal_stall_packet_word++;
    end
    if (m_axis_tlast === 1'b1) legal_stall_packet_word = -1;
  end
end

// Holds the link from the word after word 1 of the next partial packet
task automatic legal_stall_hold_partial(output int payload, output longint start);
  longint seen;
  seen = legal_stall_packet_start;
  forever begin
    while (legal_stall_packet_start == seen) next_cycle();
    seen        = legal_stall_packet_start;
    u_sink.mode = READY_HOLD;
    wait_cycles(2);
    if (legal_stall_payload < 253) break;
    u_sink.mode = READY_ALWAYS;
  end
  payload = legal_stall_payload;
  start   = seen;
endtask

// Waits until the input has waited for the given number of cycles in a row
task automatic legal_stall_input_held(input int cycles, input int limit, input string what);
  int run;
  int waited;
  run    = 0;
  waited = 0;
  while (run < cycles && waited < limit) begin
    next_cycle();
    waited++;
    if (s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1) run++;
    else run = 0;
  end
  check(run >= cycles, $sformatf("%s: the input did not stall behind the held link", what));
endtask

task automatic test_probe_stall_flush_hold();
  localparam int ROUNDS = 12;
  int frames;
  max_cycles = 900_000;
  legal_stall_setup(8, 72);
  flush_cycles = LEGAL_STALL_FLUSH;
  reg_write(A_FLUSH_TIMEOUT, 32'(LEGAL_STALL_FLUSH));
  frames = 0;
  for (int r = 0; r < ROUNDS; r++) begin
    frame_c first;
    frame_c rest[$];
    int     width;
    int     height;
    int     payload;
    longint start;
    longint longest_before;
    longint span_before;
    longint start_before;
    longint end_before;
    int     kind_before;
    string  phase_before;
    longint released_at;

    // 8 x 72 frames, the first of each round with r mod 10 slices of the
    // board and flat rows below, which moves the point where the buffer
    // fills by one block a round; 16 x 72 in the last two rounds
    width  = (r < 10) ? 8 : 16;
    height = 72;
    if (r > 0) begin
      legal_stall_input_done(400_000, "round");
      drain(frames);
      if (r == 10) set_roi(width, height);
    end
    legal_stall_phase = $sformatf("round %0d, %0d x %0d", r, width, height);
    first = legal_stall_board(width, height, 8 * ((r < 10) ? r : 9 * (r - 10)));
    for (int i = 1; i < 9; i++) rest.push_back(legal_stall_board(width, height));
    frames += 9;
    legal_stall_frames_queued += 9;

    // the frame header alone starts a partial packet, which is held
    u_source.send_header(first);
    legal_stall_hold_partial(payload, start);
    fork
      begin
        u_source.send_rows(first, 0, height - 1);
        u_source.send_trailer(first);
        legal_stall_frames_sent++;
        foreach (rest[i]) begin
          u_source.send_frame(rest[i]);
          legal_stall_frames_sent++;
        end
      end
    join_none
    legal_stall_input_held(3000, 200_000, legal_stall_phase);

    longest_before      = legal_stall_longest;
    span_before         = legal_stall_longest_span;
    start_before        = legal_stall_longest_start;
    end_before          = legal_stall_longest_end;
    kind_before         = legal_stall_longest_kind;
    phase_before        = legal_stall_longest_phase;
    legal_stall_longest = 0;
    u_sink.mode         = READY_ALWAYS;
    released_at         = cycle;
    legal_stall_input_done(400_000, legal_stall_phase);
    $display("%s: link held from word 2 of a partial packet of %0d payload words started at cycle %0d, released at cycle %0d, longest counted stall after the release %0d",
             legal_stall_phase, payload, start, released_at, legal_stall_longest);
    if (longest_before > legal_stall_longest) begin
      legal_stall_longest       = longest_before;
      legal_stall_longest_span  = span_before;
      legal_stall_longest_start = start_before;
      legal_stall_longest_end   = end_before;
      legal_stall_longest_kind  = kind_before;
      legal_stall_longest_phase = phase_before;
    end
  end
  legal_stall_check("probe_stall_flush_hold", frames);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_probe_stall(output bit found);
  found = 1'b1;
  case (base_name)
    "probe_stall_drain":        fork test_probe_stall_drain(); join
    "probe_stall_link_release": fork test_probe_stall_link_release(); join
    "probe_stall_frame_tags":   fork test_probe_stall_frame_tags(); join
    "probe_stall_missing_end":  fork test_probe_stall_missing_end(); join
    "probe_stall_roi_swap":     fork test_probe_stall_roi_swap(); join
    "probe_stall_flush_hold":   fork test_probe_stall_flush_hold(); join
    default: found = 1'b0;
  endcase
endtask
