// ============================================================================
// tb_tests_link_guard.svh : output buffer guards under a transient
// ============================================================================

localparam int GUARD_FRAMES    = 40;
localparam int GUARD_ROI       = 64;
localparam int GUARD_REFRESH   = GUARD_ROI / 8;  // frames, one block row each
localparam int GUARD_FILL_WAIT = 120_000;
localparam int GUARD_RUN_LIMIT = 250_000;
localparam int GUARD_HELD      = 300;  // cycles the link stays held after the strike

longint guard_overfull = 0;
longint guard_refused  = 0;
bit     guard_watch    = 1'b0;

// Words written to the banks in a cycle, against the space before the write
task automatic guard_watch_writes();
  while (guard_watch) begin
    int written;
    int space;
    @(negedge clk);
    written = 0;
    if (u_dut.u_link.g_bank[0].write_en === 1'b1) written++;
    if (u_dut.u_link.g_bank[1].write_en === 1'b1) written++;
    if (u_dut.u_link.g_bank[2].write_en === 1'b1) written++;
    if (u_dut.u_link.g_bank[3].write_en === 1'b1) written++;
    space = int'(u_dut.link_bcode_space);
    if (written > space) begin
      guard_overfull++;
      if (guard_overfull == 1) fail($sformatf("%0d words written with %0d words of space", written, space));
    end
    if (int'(u_dut.bcode_link_wr.count) > written) guard_refused += int'(u_dut.bcode_link_wr.count) - written;
  end
endtask

// Frames the model did not decode or found wrong, charged as in the hang
// tests to the frame that the error text names last
function automatic void guard_wrong_frames(input int struck_frame, output int wrong[$],
                                           input int frames = GUARD_FRAMES);
  int frame_number;
  int last_frame;
  bit seen[int];
  last_frame = (struck_frame > 0) ? struck_frame - 1 : 0;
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

// The three copies of the packer's write count are set to 4 for one cycle
// with the buffer full, as a transient on its output voter or on the step of
// every copy would. The copies are rewritten at the next edge.
if (RAD_HARD) begin : g_guard_copies
  task automatic strike_count();
    u_dut.u_bcode.u_pack.u_count_reg.g_tmr.copy0_q = 3'd4;
    u_dut.u_bcode.u_pack.u_count_reg.g_tmr.copy1_q = 3'd4;
    u_dut.u_bcode.u_pack.u_count_reg.g_tmr.copy2_q = 3'd4;
  endtask
end else begin : g_guard_copies
  task automatic strike_count();
    fail("no copies to strike in this build");
  endtask
end

// ----------------------------------------------------------------------------
// link_guard_count
// ----------------------------------------------------------------------------
// The link is held until the output buffer is full, and the write count is
// struck. Nothing may be written past the space, the run must finish, and
// every frame from the refresh period plus one frame after the struck frame
// must decode exactly.
task automatic test_link_guard_count();
  longint start;
  longint struck;
  int     space;
  int     wrong[$];
  int     clean_from;
  bit     sender_done;

  if (!RAD_HARD) begin
    fail("the strike needs the RAD_HARD build");
    return;
  end
  setup(GUARD_ROI, GUARD_ROI);
  max_cycles     = cycle + GUARD_FILL_WAIT + GUARD_RUN_LIMIT + 20_000;
  u_sink.mode    = READY_HOLD;
  hang_frame     = -1;
  hang_headers   = headers_accepted;
  guard_overfull = 0;
  guard_refused  = 0;
  guard_watch    = 1'b1;
  sender_done    = 1'b0;
  start          = cycle;
  struck         = -1;

  fork
    begin
      fork
        guard_watch_writes();
        begin
          send_workload(PM_WL_BEAMLINE, 0, GUARD_FRAMES, GUARD_ROI, GUARD_ROI);
          sender_done = 1'b1;
        end
      join_none

      // Fill, then strike with the buffer full. The packer's checker counts
      // the words it sends from the struck count, so it stays off to the end.
      do begin
        next_cycle();
        space = int'(u_dut.link_bcode_space);
      end while (space != 0 && cycle - start < GUARD_FILL_WAIT);
      check(space == 0, $sformatf("the output buffer did not fill in %0d cycles", GUARD_FILL_WAIT));
      if (space == 0) begin
        $assertoff(0, u_dut.u_link.u_assert.a_write_within_space);
        $assertoff(0, u_dut.u_bcode.u_assert);
        g_guard_copies.strike_count();
        struck     = cycle;
        hang_frame = int'(headers_accepted - hang_headers) - 1;
        next_cycle();
        next_cycle();
        $asserton(0, u_dut.u_link.u_assert.a_write_within_space);
      end
      wait_cycles(GUARD_HELD);
      u_sink.mode = READY_ALWAYS;

      while (!(sender_done && pm_frame_decoded(GUARD_FRAMES - 1) == 1) && cycle - start < GUARD_RUN_LIMIT)
        next_cycle();
      check(sender_done, $sformatf("input still stalled after %0d cycles, %0d headers of %0d accepted",
                                   cycle - start, headers_accepted - hang_headers, GUARD_FRAMES));
      check(pm_frame_decoded(GUARD_FRAMES - 1) == 1, "the last frame was not decoded");
      u_source.abort = 1'b1;
      wait (sender_done);
      drain(-1);
      guard_watch = 1'b0;
      disable fork;
    end
  join

  guard_wrong_frames(hang_frame, wrong);
  clean_from = hang_frame + GUARD_REFRESH + 1;
  $display("link guard: struck at cycle %0d in frame %0d with %0d words of space, %0d words refused, clean from frame %0d, frames wrong or lost %p, %0d decoded",
           struck - start, hang_frame, space, guard_refused, clean_from, wrong, pm_frames_decoded());
  check(guard_overfull == 0, $sformatf("%0d cycles wrote past the space", guard_overfull));
  check(guard_refused >= 4 - space, $sformatf("%0d words refused, expected at least %0d", guard_refused, 4 - space));
  check(clean_from <= GUARD_FRAMES - 2, $sformatf("struck in frame %0d, too late to check", hang_frame));
  if (wrong.size() != 0 && wrong[wrong.size()-1] >= clean_from) begin
    fail($sformatf("frame %0d wrong or lost, expected clean from frame %0d", wrong[wrong.size()-1], clean_from));
    if (pm_errors() > 0) $display("  first mismatch: %s", pm_error_text(0));
  end
  u_source.abort = 1'b0;

  // leave a clean model for the end-of-test checks
  reset_dut();
  $asserton(0, u_dut.u_bcode.u_assert);
  u_sink.model_rejects = 0;
endtask

// ----------------------------------------------------------------------------
// link_guard_read
// ----------------------------------------------------------------------------
// The packetizer's read enable is forced for one cycle, as a transient on
// that net would, in six places: a spurious read while no packet is sent,
// on the info word and on the CRC word, and a missed read on the first,
// middle and last payload word. Each point is a run of its own from reset
// with the link always ready. The run must finish, and every frame from the
// refresh period plus one frame after the frame in flight must decode
// exactly.
localparam int READ_FRAMES      = 14;
localparam int READ_STRIKE_WAIT = 20_000;
localparam int READ_RUN_LIMIT   = 60_000;
localparam int READ_QUIET_LIMIT = 5_000;

typedef enum int {
  READ_IDLE,
  READ_INFO,
  READ_CRC,
  READ_FIRST,
  READ_MIDDLE,
  READ_LAST,
  READ_POINTS
} read_point_e;

localparam string READ_NAMES[READ_POINTS] = '{
    "spurious read while idle",
    "spurious read on the info word",
    "spurious read on the CRC word",
    "missed read of the first payload word",
    "missed read of a middle payload word",
    "missed read of the last payload word"
};

// The generator is at the point's word in this cycle
function automatic bit read_point_now(input int point);
  pag_link_pkg::gen_state_t gen;
  int index;
  int length;
  gen    = u_dut.u_link.u_pack.gen_q;
  index  = int'(gen.index);
  length = int'(gen.length);
  case (point)
    READ_IDLE:   return !gen.busy && link_occupancy() != 0;
    READ_INFO:   return u_dut.u_link.u_pack.issue === 1'b1 && index == pag_link_pkg::WORD_INFO;
    READ_CRC:    return u_dut.u_link.u_pack.issue === 1'b1 && index == pag_link_pkg::WORD_CRC;
    READ_FIRST:
    return u_dut.u_link.u_pack.payload_read === 1'b1 && index == pag_link_pkg::WORD_PAYLOAD;
    READ_MIDDLE:
    return u_dut.u_link.u_pack.payload_read === 1'b1 && length >= 3
        && index == pag_link_pkg::WORD_PAYLOAD + length / 2;
    READ_LAST:
    return u_dut.u_link.u_pack.payload_read === 1'b1 && length >= 2
        && index == pag_link_pkg::WORD_PAYLOAD + length - 1;
    default:     return 1'b0;
  endcase
endfunction

// A bounded drain, since a buffer that keeps a word for good never empties
task automatic read_drain(input int point);
  int quiet;
  int waited;
  quiet  = 0;
  waited = 0;
  while (quiet < flush_cycles + 600 && waited < READ_QUIET_LIMIT) begin
    next_cycle();
    waited++;
    if (link_occupancy() == 0 && !u_sink.in_packet) quiet++;
    else quiet = 0;
  end
  check(quiet >= flush_cycles + 600, $sformatf("%s: the output buffer still holds %0d words after the run",
                                               READ_NAMES[point], link_occupancy()));
endtask

// The link is idle, with no word read and not yet sent
function automatic bit read_link_quiet();
  return !u_dut.u_link.u_pack.gen_q.busy && u_dut.u_link.u_pack.g1_valid_q === 1'b0
      && u_dut.u_link.u_pack.fifo_empty === 1'b1 && u_dut.u_link.u_assert.read_data_q === 1'b0
      && !u_sink.in_packet;
endfunction

task automatic read_strike(input int point, output longint struck);
  bit     level;
  longint waited;
  struck = -1;
  wait (headers_accepted >= hang_headers + 3);
  #1;
  waited = 0;
  while (!read_point_now(point) && waited < READ_STRIKE_WAIT) begin
    next_cycle();
    waited++;
  end
  if (!read_point_now(point)) begin
    fail($sformatf("%s: no such word in %0d cycles", READ_NAMES[point], READ_STRIKE_WAIT));
    return;
  end

  // The link checker pairs every buffer read with the next payload word
  // sent, so the forced read, or the missing one, puts its read queue one
  // word off and its read count one word out. It is off from the strike
  // until the link is next idle, where its queue is emptied and the count
  // set right, and on again from there to the end of the run.
  $assertoff(0, u_dut.u_link.u_assert);
  level = (point == READ_IDLE || point == READ_INFO || point == READ_CRC);
  force u_dut.u_link.u_pack.payload_read = level;
  struck     = cycle;
  hang_frame = int'(headers_accepted - hang_headers) - 1;
  next_cycle();
  release u_dut.u_link.u_pack.payload_read;
  wait_cycles(4);
  waited = 0;
  while (!read_link_quiet() && waited < READ_QUIET_LIMIT) begin
    next_cycle();
    waited++;
  end
  check(read_link_quiet(), $sformatf("%s: the link not idle %0d cycles after the strike", READ_NAMES[point],
                                     READ_QUIET_LIMIT));
  u_dut.u_link.u_assert.read_read_q = u_dut.u_link.u_assert.read_write_q;
  if (level) u_dut.u_link.u_assert.held_words_q = u_dut.u_link.u_assert.held_words_q + 1;
  else u_dut.u_link.u_assert.held_words_q = u_dut.u_link.u_assert.held_words_q - 1;
  $asserton(0, u_dut.u_link.u_assert);
endtask

task automatic read_run(input int point);
  longint start;
  longint struck;
  int     wrong[$];
  int     clean_from;
  bit     sender_done;
  string  verdict;

  setup(GUARD_ROI, GUARD_ROI);
  max_cycles   = cycle + READ_STRIKE_WAIT + READ_RUN_LIMIT + 20_000;
  u_sink.mode  = READY_ALWAYS;
  hang_frame   = -1;
  hang_headers = headers_accepted;
  sender_done  = 1'b0;
  start        = cycle;
  struck       = -1;

  fork
    begin
      fork
        begin
          send_workload(PM_WL_BEAMLINE, 0, READ_FRAMES, GUARD_ROI, GUARD_ROI);
          sender_done = 1'b1;
        end
      join_none
      read_strike(point, struck);
      while (!(sender_done && pm_frame_decoded(READ_FRAMES - 1) == 1) && cycle - start < READ_RUN_LIMIT)
        next_cycle();
      check(sender_done, $sformatf("%s: input still stalled after %0d cycles, %0d headers of %0d accepted",
                                   READ_NAMES[point], cycle - start, headers_accepted - hang_headers,
                                   READ_FRAMES));
      u_source.abort = 1'b1;
      wait (sender_done);
      read_drain(point);
      disable fork;
    end
  join

  guard_wrong_frames(hang_frame, wrong, READ_FRAMES);
  clean_from = hang_frame + GUARD_REFRESH + 1;
  verdict = "";
  if (struck < 0) verdict = "never struck";
  else if (clean_from > READ_FRAMES - 2) verdict = $sformatf("struck in frame %0d, too late to check", hang_frame);
  else if (pm_frame_decoded(READ_FRAMES - 1) != 1) verdict = "the last frame was not decoded";
  else if (wrong.size() != 0 && wrong[wrong.size()-1] >= clean_from)
    verdict = $sformatf("frame %0d wrong or lost, expected clean from frame %0d", wrong[wrong.size()-1], clean_from);
  $display("link read point %0d (%s): struck at cycle %0d in frame %0d, clean from frame %0d, frames wrong or lost %p, %0d decoded%s",
           point, READ_NAMES[point], struck - start, hang_frame, clean_from, wrong, pm_frames_decoded(),
           (verdict == "") ? "" : {": ", verdict});
  if (verdict != "") begin
    fail($sformatf("%s: %s", READ_NAMES[point], verdict));
    if (pm_errors() > 0) $display("  first mismatch: %s", pm_error_text(0));
  end
  u_source.abort = 1'b0;

  // leave a clean model for the next point and the end-of-test checks
  reset_dut();
  u_sink.model_rejects = 0;
endtask

task automatic test_link_guard_read();
  for (int point = 0; point < READ_POINTS; point++) read_run(point);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_link_guard(output bit found);
  found = 1'b1;
  case (base_name)
    "link_guard_count": fork test_link_guard_count(); join
    "link_guard_read":  fork test_link_guard_read(); join
    default: found = 1'b0;
  endcase
endtask
