// ============================================================================
// tb_tests_probe_release.svh : reset values, restart phases, link holds, watchdog
// ============================================================================

// ----------------------------------------------------------------------------
// Shared pieces
// ----------------------------------------------------------------------------
// Frame number of the first header accepted after each restart. A header in
// the cycle of the restart write belongs to the frames before it, and the
// monitor of tb_top may take the write before or after this block at that
// edge, so both orders leave it out.
int     after_restart_numbers[$];
longint after_restart_seen = 0;

always @(posedge clk) begin
  if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd1 &&
      restarts_written > after_restart_seen && cycle > restart_cycle) begin
    after_restart_numbers.push_back(int'(s_axis_tdata[31:0]));
    after_restart_seen = restarts_written;
  end
end

// Longest runs of input stall, with the link held and with it ready. The
// watchdog counts only the second kind, and only up to the next admission,
// so a run with the link ready is an upper bound of its count.
longint held_stall_run     = 0;
longint held_stall_longest = 0;
longint ready_stall_run     = 0;
longint ready_stall_longest = 0;

always @(posedge clk) begin
  if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0 && m_axis_tready === 1'b0) held_stall_run++;
  else held_stall_run = 0;
  if (held_stall_run > held_stall_longest) held_stall_longest = held_stall_run;
  if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0 && m_axis_tready === 1'b1) ready_stall_run++;
  else ready_stall_run = 0;
  if (ready_stall_run > ready_stall_longest) ready_stall_longest = ready_stall_run;
end

function automatic void stall_runs_clear();
  held_stall_longest  = 0;
  ready_stall_longest = 0;
endfunction

// Ends the run when the source has not placed its queued beats within the
// limit, because every later step would wait on the same stall.
task automatic input_wait(input int limit, input string what);
  /* verilator no_inline_task */
  int waited;
  waited = 0;
  while (u_source.jobs_done != u_source.jobs_submitted && waited < limit) begin
    next_cycle();
    waited++;
  end
  if (u_source.jobs_done != u_source.jobs_submitted) begin
    fail($sformatf("%s: input still stalled after %0d cycles at cycle %0d (s_axis valid %b ready %b, m_axis ready %b)",
                   what, limit, cycle, s_axis_tvalid, s_axis_tready, m_axis_tready));
    finish_test();
  end
endtask

// Polls COMMAND.RESTART until it reads 0, and ends the run when it does not
task automatic restart_wait(input int polls_limit, input string what);
  bit [31:0] value;
  int        polls;
  polls = 0;
  do begin
    reg_read(A_COMMAND, value);
    polls++;
  end while (value[0] && polls < polls_limit);
  if (value[0]) begin
    fail($sformatf("%s: COMMAND.RESTART still reads 1 after %0d polls at cycle %0d", what, polls, cycle));
    finish_test();
  end
endtask

// Waits until the link has sent every packet, or ends the run
task automatic drain_bounded(input int limit, input string what);
  int quiet;
  int waited;
  u_sink.mode = READY_ALWAYS;
  quiet       = 0;
  waited      = 0;
  while (quiet < flush_cycles + 600 && waited < limit) begin
    next_cycle();
    waited++;
    if (link_occupancy() == 0 && !u_sink.in_packet) quiet++;
    else quiet = 0;
  end
  if (quiet < flush_cycles + 600) begin
    fail($sformatf("%s: the link did not drain within %0d cycles", what, limit));
    finish_test();
  end
endtask

// Model frame note of the last header with this frame number, or -1
function automatic int note_index(input int frame_number);
  /* verilator no_inline_task */
  longint headers;
  headers = model_stat(PM_STAT_FRAME_HEADERS);
  for (int n = int'(headers) - 1; n >= 0; n--) begin
    frame_note_t note;
    note = frame_note(n);
    if (note.frame_number == frame_number) return n;
  end
  return -1;
endfunction

// Waits until the model has seen the end word of a frame, or ends the run
task automatic frame_out_wait(input int frame_number, input int limit, input string what);
  int waited;
  int note;
  waited = 0;
  note   = -1;
  while (waited < limit) begin
    note = note_index(frame_number);
    if (note >= 0 && pm_frame_unknown(note) >= 0) return;
    wait_cycles(8);
    waited += 8;
  end
  fail($sformatf("%s: the end word of frame %0d did not leave the link within %0d cycles", what, frame_number,
                 limit));
  finish_test();
endtask

// The first frame accepted after a restart: cause bit 9, every slice present,
// owed and all INTRA, a normal end word, and every decoder pixel of the ROI
// known at its end, so it decodes exactly.
task automatic fresh_frame_check(input int frame_number);
  int found;
  int note;
  found = -1;
  foreach (probe_frames[i]) if (probe_frames[i].number == frame_number) found = i;
  if (found < 0) begin
    fail($sformatf("frame %0d, first after a restart, is not in the stream", frame_number));
    return;
  end
  begin
    probe_frame_t f;
    f = probe_frames[found];
    if (!f.causes[1]) fail($sformatf("frame %0d, first after a restart, has frame causes %04b without bit 9",
                                     frame_number, f.causes));
    if (!f.ended) fail($sformatf("frame %0d, first after a restart, has no end word", frame_number));
    else if (f.end_word[17:16] != 2'b00)
      fail($sformatf("frame %0d, first after a restart, ends with %08h", frame_number, f.end_word));
    for (int s = f.first_slice; s < f.first_slice + f.slices; s++) begin
      probe_slice_t slice;
      slice = probe_slices[s];
      if (slice.missing || !slice.owed || slice.modes[0] != f.width_blocks)
        fail($sformatf("frame %0d slice %0d, first frame after a restart: missing %0b owed %0b, %0d INTRA mode words for %0d blocks",
                       frame_number, slice.index, slice.missing, slice.owed, slice.modes[0], f.width_blocks));
    end
  end
  note = note_index(frame_number);
  if (note < 0) fail($sformatf("the model decoded no header of frame %0d", frame_number));
  else if (pm_frame_unknown(note) != 0)
    fail($sformatf("frame %0d, first after a restart, leaves %0d decoder pixels unknown", frame_number,
                   pm_frame_unknown(note)));
endtask

// No frame of the stream carries frame cause bit 9
function automatic void no_restart_cause();
  /* verilator no_inline_task */
  foreach (probe_frames[i]) begin
    if (probe_frames[i].causes[1])
      fail($sformatf("frame %0d carries frame cause bit 9 with no restart", probe_frames[i].number));
  end
endfunction

// ----------------------------------------------------------------------------
// probe_reset_values
// ----------------------------------------------------------------------------
// An APB read of CTRL held through rst_n completes at edge 4 and returns
// 0x1, because WDOG_RESTART_EN resets to 1. Every other register then reads
// its reset value: the map's, the default weight table and its CRC in both
// banks, counters and log empty. IDLE_WORDS moves with the idle words that
// the ready link takes from edge 4 on and is compared with the monitor's
// count.
task automatic test_probe_reset_values();
  reg_desc_t table_rows[$];
  wset_t     set_default;
  bit [31:0] read_value;
  bit        read_err;
  bit        read_done;
  longint    read_edge;
  longint    edge4;

  register_table(LATENT, RAD_HARD, table_rows);
  foreach (table_rows[i]) if (table_rows[i].addr == A_CTRL) table_rows[i].reset = 32'h1;
  default_set(set_default);

  u_source.abort = 1'b1;
  assert_reset();
  u_source.idle(1);
  u_source.abort = 1'b0;
  u_sink.mode    = READY_ALWAYS;
  u_sink.clear_stats();
  read_done = 1'b0;
  fork
    begin
      u_apb.read(A_CTRL, read_value, read_err);
      read_edge = u_apb.done_cycle;
      read_done = 1'b1;
    end
  join_none
  repeat (8) @(posedge clk);
  check(!read_done, "an APB read completed while rst_n was low");
  release_reset();
  repeat (3) @(posedge clk);
  check(!read_done, "an APB read completed before edge 4");
  @(posedge clk);
  #1;
  edge4 = cycle - 1;
  @(negedge clk);
  check(read_done, "the APB read of CTRL held through reset did not complete at edge 4");
  wait (read_done);
  check_value("cycle of the CTRL read after reset", read_edge, edge4);
  check(!read_err, "the CTRL read after reset returned pslverr");
  check_value("CTRL read at edge 4 after reset", read_value, 32'h1);
  probe_valid_watch = 1'b1;
  next_cycle();

  foreach (table_rows[i]) reg_check(table_rows[i].addr, table_rows[i].reset, {table_rows[i].name, " after reset"});
  for (int n = 0; n < NUM_COUNTERS; n++) begin
    if (n == C_IDLE_WORDS) continue;
    counter_check(n, 0);
  end
  live_counter_check(C_IDLE_WORDS);
  for (int n = 0; n < 2 * LOG_ENTRIES; n++)
    reg_check(A_LOG + addr_t'(4 * n), 32'h0, $sformatf("LOG word %0d after reset", n));
  bank_check(set_default, 1'b0, "after reset");
  bank_check(set_default, 1'b1, "after reset");
  reg_check(A_SH_W_CRC, set_crc(set_default), "SH_W_CRC after reset");
  reg_check(A_ACT_W_CRC, set_crc(set_default), "ACT_W_CRC after reset");
  check(irq === 1'b0, "irq high after reset");
  check(s_axis_tready === 1'b1, "s_axis_tready low after reset with nothing to hold the input");
  probe_valid_watch = 1'b0;
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_restart_phases
// ----------------------------------------------------------------------------
// COMMAND.RESTART is written at points around the end of a frame F, with the
// link free or held from just before the write: in F's last rows, at a
// fixed distance from the edge that accepts F's trailer (before it, in it
// and after it, while the end word is still inside the block), after F's
// end word has left the link, at a fixed distance from the edge that
// accepts the next header, and in that frame's first rows. F may also end
// three rows early, by its trailer or by the next header, so that it is
// closing at the write, or be a noise frame that fills the output buffer
// with the next frame queued behind it. Beats still queued at the source
// are offered through the restart. After each restart the link is
// released, the restart must complete and the input must take every queued
// beat. The next frame follows at once, so its start waits inside the block
// for the coder to drain, and the first frame accepted after the restart
// must be all INTRA with cause bit 9 and decode exactly. Every step is
// bounded, so a hang ends the run at once.
localparam int PH_ROWS      = 0;  // offset: rows of F still to come
localparam int PH_TRAILER   = 1;  // offset: write edge minus F's trailer edge
localparam int PH_LEFT      = 2;  // offset: cycles after F's end word was taken
localparam int PH_HEADER    = 3;  // offset: write edge minus the next header's edge
localparam int PH_NEXT_ROWS = 4;  // offset: rows of the next frame sent
localparam int PH_SHORT     = 5;  // as PH_TRAILER, F closed three rows early
localparam int PH_CUT       = 6;  // as PH_HEADER, F cut three rows early by it
localparam int PH_FULL      = 7;  // output buffer full, F and the next frame sent

localparam string PHASE_NAMES[8] = '{"last rows", "trailer", "end word left", "next header", "next rows",
                                     "early trailer", "early header", "full buffer"};
localparam int PHASE_FULL_WORDS = 1800;

localparam int PHASE_HOLD_CYCLES = 800;
localparam int PHASE_INPUT_LIMIT = 40000;

int phase_offsets_seen[int];  // write edge minus the edge of an accepted trailer or header
int phase_runs = 0;
int phase_full_reached = 0;

// Write edge at write_delay + 2 cycles from now, beat edge at beat_delay + 2
// when the input takes it at once
task automatic phase_aligned(input int offset, input frame_c f, input bit header_beat,
                             output longint write_edge, output longint beat_edge);
  int write_delay;
  int beat_delay;
  bit err;
  write_delay = (offset > 0) ? offset : 0;
  beat_delay  = (offset < 0) ? -offset : 0;
  fork
    begin
      if (write_delay > 0) wait_cycles(write_delay);
      u_apb.write(A_COMMAND, 32'h1, err);
      write_edge = u_apb.done_cycle;
    end
    begin
      wait_cycles(1 + beat_delay);
      if (header_beat) u_source.send_header(f);
      else u_source.send_trailer(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
  check(!err, "COMMAND.RESTART write returned pslverr");
endtask

task automatic restart_phase(input int width, input int height, input int phase, input int offset,
                             input bit held, input int content);
  frame_c f;
  frame_c next;
  frame_c fresh;
  longint write_edge;
  longint beat_edge;
  longint start;
  longint decoded;
  string  what;

  what = $sformatf("restart %0d (%s %0d, %s link, %0d x %0d)", phase_runs, PHASE_NAMES[phase], offset,
                   held ? "held" : "free", width, height);
  if (content == PM_WL_NOISE) f = workload_frame(PM_WL_NOISE, 2 * phase_runs, width, height);
  else f = workload_frame(PM_WL_BEAMLINE, 2 * phase_runs, width, height);
  next       = workload_frame(PM_WL_BEAMLINE, 2 * phase_runs + 1, width, height);
  write_edge = -1;
  beat_edge  = -1;

  case (phase)
    PH_TRAILER, PH_SHORT, PH_HEADER, PH_CUT: begin
      bit header_beat;
      header_beat = (phase == PH_HEADER || phase == PH_CUT);
      if (phase == PH_HEADER) begin
        u_source.send_frame(f);
      end else begin
        u_source.send_header(f);
        u_source.send_rows(f, 0, (phase == PH_TRAILER) ? height - 1 : height - 4);
      end
      if (held) u_sink.mode = READY_HOLD;
      phase_aligned(offset, header_beat ? next : f, header_beat, write_edge, beat_edge);
      phase_offsets_seen[int'(write_edge - beat_edge)] = 1;
      if (header_beat) begin
        fork
          begin
            u_source.send_rows(next, 0, height - 1);
            u_source.send_trailer(next);
          end
        join_none
      end
    end
    default: begin
      bit [31:0] status;
      int        waited;

      // F, and for some phases the next frame, sent in the background
      if (phase == PH_LEFT) begin
        decoded = pm_frames_decoded();
        u_source.send_frame(f);
        start = cycle;
        while (pm_frames_decoded() == decoded && cycle < start + 200_000) next_cycle();
        if (pm_frames_decoded() == decoded) begin
          fail($sformatf("%s: frame %0d never left the link", what, f.number));
          finish_test();
        end
      end else begin
        if (phase == PH_FULL && held) u_sink.mode = READY_HOLD;
        if (phase == PH_NEXT_ROWS) u_source.send_frame(f);
        fork
          begin
            if (phase != PH_NEXT_ROWS) u_source.send_frame(f);
            if (phase != PH_ROWS) u_source.send_frame(next);
          end
        join_none
      end

      // the point of the write
      case (phase)
        PH_ROWS:      wait (u_source.in_frame && u_source.frame_row >= height - offset);
        PH_NEXT_ROWS: wait (u_source.in_frame && u_source.frame_row >= offset);
        PH_FULL: begin
          waited = 0;
          do begin
            reg_read(A_STATUS, status);
            waited += 2;
          end while (status[27:16] < PHASE_FULL_WORDS && waited < 20000);
          if (status[27:16] >= PHASE_FULL_WORDS) phase_full_reached++;
        end
        default: ;
      endcase
      if (phase == PH_ROWS || phase == PH_NEXT_ROWS) next_cycle();
      if (held) u_sink.mode = READY_HOLD;
      if (offset > 0 && (phase == PH_LEFT || phase == PH_FULL)) wait_cycles(offset);
      reg_write(A_COMMAND, 32'h1);
      write_edge = u_apb.done_cycle;
    end
  endcase

  // the link stays held well past the write, then the restart completes
  if (held) begin
    wait_cycles(PHASE_HOLD_CYCLES);
    u_sink.mode = READY_ALWAYS;
  end
  restart_wait(5000, what);
  input_wait(PHASE_INPUT_LIMIT, what);

  // the next frame, all INTRA with cause bit 9 unless the next header
  // already was the first after the restart
  fresh = workload_frame(PM_WL_BEAMLINE, 2 * phase_runs + 1, width, height);
  u_source.send_frame(fresh);
  input_wait(PHASE_INPUT_LIMIT, {what, ", next frame"});
  frame_out_wait(fresh.number, 200_000, {what, ", next frame"});
  $display("%s: write at cycle %0d, %s beat at %0d, restarts %0d, frames decoded %0d, model errors %0d",
           what, write_edge, (phase == PH_HEADER || phase == PH_CUT) ? "header" : "trailer", beat_edge,
           restarts_written, pm_frames_decoded(), pm_errors());
  phase_runs++;
endtask

typedef struct {
  int phase;
  int offset;
} phase_step_t;

// Every restart of one ROI, each with the link free and then held
task automatic restart_phase_sweep(input int width, input int height, input int trailer_offsets[$],
                                   input int content, input bit all_phases);
  int          short_offsets[$] = '{0, 1, 3, 8, 40};
  phase_step_t steps[$];
  foreach (trailer_offsets[i]) steps.push_back('{PH_TRAILER, trailer_offsets[i]});
  steps.push_back('{PH_ROWS, 1});
  if (all_phases) begin
    if (height > 3) steps.push_back('{PH_ROWS, 3});
    steps.push_back('{PH_ROWS, height - 1});
    steps.push_back('{PH_LEFT, 0});
    steps.push_back('{PH_LEFT, 2});
    for (int offset = -2; offset <= 2; offset++) steps.push_back('{PH_HEADER, offset});
    steps.push_back('{PH_HEADER, 6});
    if (height > 8) steps.push_back('{PH_NEXT_ROWS, 9});
    foreach (short_offsets[i]) begin
      steps.push_back('{PH_SHORT, short_offsets[i]});
      steps.push_back('{PH_CUT, short_offsets[i]});
    end
  end else begin
    steps.push_back('{PH_LEFT, 0});
    steps.push_back('{PH_HEADER, 0});
    steps.push_back('{PH_FULL, 0});
    steps.push_back('{PH_FULL, 50});
  end
  steps.push_back('{PH_NEXT_ROWS, 1});

  set_roi(width, height);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 2 * phase_runs, width, height));
  drain_bounded(200_000, "first frame of the ROI");
  for (int held = 0; held < 2; held++) begin
    foreach (steps[i]) restart_phase(width, height, steps[i].phase, steps[i].offset, held, content);
  end
endtask

task automatic test_probe_restart_phases();
  int     offsets_small[$] = '{-2, -1, 0, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 64, 128, 256, 512};
  int     offsets_tiny[$]  = '{-1, 0, 1, 2, 4, 8, 16, 32, 64};
  int     offsets_wide[$]  = '{-1, 0, 1, 2, 8, 64, 512, 2048};
  longint restarts;
  longint frames_out;
  bit [31:0] status;

  max_cycles = 3_000_000;
  setup(256, 256, 16);
  probe_record_start();
  probe_valid_watch = 1'b1;
  after_restart_numbers.delete();
  after_restart_seen = restarts_written;
  phase_runs         = 0;
  phase_full_reached = 0;

  for (int segment = 0; segment < 3; segment++) begin
    int widths[3]   = '{64, 8, 256};
    int heights[3]  = '{32, 8, 16};
    int contents[3] = '{PM_WL_BEAMLINE, PM_WL_BEAMLINE, PM_WL_NOISE};
    int offsets[$];
    case (segment)
      0:       offsets = offsets_small;
      1:       offsets = offsets_tiny;
      default: offsets = offsets_wide;
    endcase
    restart_phase_sweep(widths[segment], heights[segment], offsets, contents[segment], segment < 2);
  end
  drain_bounded(200_000, "the last frame");
  probe_valid_watch = 1'b0;
  report_stats();

  // every restart completed and none started by itself
  read_counter(C_RESTARTS, restarts);
  check_value("RESTARTS against the restart writes", restarts, restarts_written);
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_RESTART_DONE] == 1'b1, "IRQ_STATUS.RESTART_DONE not set after the restarts");
  check(status[IRQ_WATCHDOG] == 1'b0, "IRQ_STATUS.WATCHDOG set in a run with no stall");
  reg_check(A_STATUS, 32'h0, "STATUS.restart in progress at the end", 32'h4);
  counter_check(C_FRAMES_IN, headers_accepted);
  counter_check(C_FRAME_GAPS, 0);
  counter_check(C_PACKETS, u_sink.packets);
  check_sequence(0);
  probe_valid_check();

  // the stream: end words, and every frame first after a restart
  probe_walk();
  read_counter(C_FRAMES_OUT, frames_out);
  check_value("FRAMES_OUT against the end words in the stream", frames_out, probe_ended_frames());
  check_value("frames first after a restart", after_restart_numbers.size(), restarts_written);
  foreach (after_restart_numbers[i]) fresh_frame_check(after_restart_numbers[i]);

  check(phase_full_reached > 0, "no restart was written with the output buffer full");

  // the sweep reached the edge of the trailer or header and the two after it
  for (int offset = 0; offset <= 2; offset++) begin
    if (!phase_offsets_seen.exists(offset))
      fail($sformatf("no restart was written %0d cycles after the edge of a trailer or header", offset));
  end
  $display("probe_restart_phases: %0d restarts, %0d aborted end words, %0d frames discarded, %0d frames decoded",
           restarts_written, model_stat(PM_STAT_ABORTED), model_stat(PM_STAT_FRAMES_SKIPPED), pm_frames_decoded());
endtask

// ----------------------------------------------------------------------------
// probe_backpressure_long
// ----------------------------------------------------------------------------
// The link is held for several times the reset WDOG_LIMIT at points of
// full-ROI frames while the source keeps offering beats: before the first
// header, in the rows of noise frames, and at a trailer. The
// watchdog counts only cycles with the link ready, so the block never
// restarts, although CTRL.WDOG_RESTART_EN is 1 after reset. After each
// release every word checks against the model.
localparam longint WDOG_RESET_LIMIT = 64'h1_0000;

task automatic link_hold(input longint cycles, input string where);
  /* verilator no_inline_task */
  bit [31:0] value;
  longint    held_before;
  stall_runs_clear();
  u_sink.mode = READY_HOLD;
  wait_cycles(int'(cycles));
  reg_read(A_COMMAND, value);
  check(value[0] == 1'b0, $sformatf("COMMAND.RESTART reads 1 with the link held %s", where));
  reg_read(A_STATUS, value);
  check(value[2] == 1'b0, $sformatf("STATUS.restart in progress with the link held %s", where));
  held_before = held_stall_longest;
  u_sink.mode = READY_ALWAYS;
  wait_cycles(1000);
  $display("link held %0d cycles %s: input stalled up to %0d cycles behind it, cycle %0d", cycles, where,
           held_before, cycle);
  check(held_before >= WDOG_RESET_LIMIT,
        $sformatf("the input stalled only %0d cycles behind the link held %s", held_before, where));
endtask

task automatic test_probe_backpressure_long();
  int        frames;
  bit [31:0] status;
  longint    base_jobs;

  max_cycles = 2_500_000;
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  probe_record_start();
  probe_valid_watch = 1'b1;
  frames    = 4;
  base_jobs = u_source.jobs_submitted;
  fork
    for (int i = 0; i < frames; i++)
      probe_send(workload_frame((i % 2 == 1) ? PM_WL_NOISE : PM_WL_BEAMLINE, i, 256, 256));
  join_none

  // at the first header, the source already waiting
  link_hold(2 * WDOG_RESET_LIMIT, "from before the first header");

  // at the last rows of noise frame 1
  wait (headers_accepted >= 2 && u_source.frame_row >= 250);
  link_hold(3 * WDOG_RESET_LIMIT + 777, "at row 250 of frame 1");

  // as frame 2 ends, its end word still inside the block
  wait (u_source.jobs_done >= base_jobs + 3);
  link_hold(2 * WDOG_RESET_LIMIT + 5, "at the trailer of frame 2");

  // in the rows of noise frame 3
  wait (headers_accepted >= 4 && u_source.frame_row >= 100);
  link_hold(2 * WDOG_RESET_LIMIT + 4096, "at row 100 of frame 3");

  input_wait(2_000_000, "frames after the holds");
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  check_clean_run(frames);
  probe_errors_zero();
  counter_check(C_RESTARTS, 0);
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_RESTART_DONE] == 1'b0, "IRQ_STATUS.RESTART_DONE set with the link held");
  check(status[IRQ_WATCHDOG] == 1'b0, "IRQ_STATUS.WATCHDOG set with the link held");
  live_counter_check(C_OUT_STALL_CYCLES);
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  no_restart_cause();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_backpressure_flicker
// ----------------------------------------------------------------------------
// In every 16 cycles the link drops ready for a burst of 1 to 8 cycles at a
// random place, over many full-ROI frames, noise among them, so the output
// buffer fills and rate control and input stalls take turns. Nothing
// restarts and the stream is exact.
bit flicker_run = 1'b0;

task automatic flicker_driver();
  while (flicker_run) begin
    int low;
    int first;
    low   = 1 + $urandom_range(7);
    first = $urandom_range(16 - low);
    for (int k = 0; k < 16 && flicker_run; k++) begin
      u_sink.mode = (k >= first && k < first + low) ? READY_HOLD : READY_ALWAYS;
      next_cycle();
    end
  end
  u_sink.mode = READY_ALWAYS;
endtask

task automatic test_probe_backpressure_flicker();
  int        frames;
  bit [31:0] status;
  longint    stalls_before;

  max_cycles = 1_500_000;
  setup(256, 256, 64);
  probe_record_start();
  probe_valid_watch = 1'b1;
  flicker_run       = 1'b1;
  fork
    flicker_driver();
  join_none
  frames = 12;
  for (int i = 0; i < frames; i++)
    probe_send(workload_frame((i % 4 == 2) ? PM_WL_NOISE : PM_WL_BEAMLINE, i, 256, 256));
  flicker_run = 1'b0;
  wait_cycles(20);
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  $display("probe_backpressure_flicker: output stall cycles %0d, input stall cycles %0d, longest input stall with the link ready %0d",
           out_stall_total, in_stall_total, ready_stall_longest);
  check_clean_run(frames);
  probe_errors_zero();
  counter_check(C_RESTARTS, 0);
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_RESTART_DONE] == 1'b0, "IRQ_STATUS.RESTART_DONE set under a flickering link");
  check(status[IRQ_WATCHDOG] == 1'b0, "IRQ_STATUS.WATCHDOG set under a flickering link");
  check(in_stall_total > 0, "the input never stalled behind the flickering link");
  stalls_before = out_stall_total;
  check(stalls_before > 0, "the link never held a word back");
  live_counter_check(C_OUT_STALL_CYCLES);
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  no_restart_cause();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_wdog_zero_limit
// ----------------------------------------------------------------------------
// Pure-noise INTRA with rate control off codes far more than 32 bits a
// cycle, so the coder waits on the output buffer and the input stalls with
// the link ready. The core admits at most one record in 8 cycles, so a
// stall of 16 cycles holds 4 counted cycles in a row. With WDOG_LIMIT 4 and
// restart disabled that stimulus
// expires the watchdog, which shows that its stalls are counted. With
// WDOG_LIMIT 0 and CTRL at its reset value 1 the same stimulus, and then a
// core stall of twice the reset limit, raise nothing. The only stall
// that long is an internal one, so the coder's credit is forced low as in
// watchdog_restart.
task automatic noise_frames(input int count, input int first_index);
  for (int i = 0; i < count; i++) probe_send(workload_frame(PM_WL_NOISE, first_index + i, 256, 64));
  input_wait(400_000, "noise frames");
  drain(-1);
endtask

task automatic test_probe_wdog_zero_limit();
  bit [11:0] off[7] = '{12'd4095, 12'd4095, 12'd4095, 12'd4095, 12'd4095, 12'd4095, 12'd4095};
  longint    expiries;
  longint    frames;
  bit [31:0] status;
  int        waited;

  max_cycles = 1_500_000;
  setup(256, 256, 64);
  probe_record_start();
  probe_valid_watch = 1'b1;
  reg_write(A_SH_ROI, (32'd64 << 16) | 32'd256);
  probe_set_thresholds(off);
  reg_write(A_COMMAND, 32'h2);

  // calibration: small limit, no restart
  reg_write(A_CTRL, 32'h0);
  reg_write(A_WDOG_LIMIT, 32'd4);
  stall_runs_clear();
  noise_frames(2, 0);
  read_counter(C_WATCHDOG_EXPIRIES, expiries);
  $display("WDOG_LIMIT 4: %0d expiries, longest input stall with the link ready %0d cycles", expiries,
           ready_stall_longest);
  check(ready_stall_longest >= 16, "no input stall of 16 cycles with the link ready, the stimulus proves nothing");
  check(expiries > 0, "no expiry with WDOG_LIMIT 4 under stalls with the link ready");
  counter_check(C_RESTARTS, 0);

  // limit 0 under the same stalls, restart enabled
  reg_write(A_WDOG_LIMIT, 32'h0);
  reg_write(A_CTRL, 32'h1);
  reg_write(A_IRQ_STATUS, 32'h7F);
  clear_counters();
  stall_runs_clear();
  noise_frames(2, 2);
  $display("WDOG_LIMIT 0: longest input stall with the link ready %0d cycles", ready_stall_longest);
  check(ready_stall_longest >= 16, "no input stall of 16 cycles with the link ready at WDOG_LIMIT 0");
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  counter_check(C_RESTARTS, 0);

  // a core stall of twice the reset limit with the input waiting
  fork
    probe_send(workload_frame(PM_WL_BEAMLINE, 4, 256, 64));
  join_none
  wait (headers_accepted >= 5 && u_source.frame_row >= 12);
  next_cycle();
  stall_core(int'(2 * WDOG_RESET_LIMIT));
  waited = 0;
  while (stall_reached < 0 && waited < 3 * int'(WDOG_RESET_LIMIT)) begin
    next_cycle();
    waited++;
  end
  check(stall_reached >= 0, "the core stall did not hold the input for twice the reset limit");
  wait_cycles(100);
  check(irq === 1'b0, "irq high in a core stall with WDOG_LIMIT 0");
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  reg_check(A_COMMAND, 32'h0, "COMMAND in a core stall with WDOG_LIMIT 0");
  release_core();
  input_wait(200_000, "frame after the core stall");
  drain(-1);
  report_stats();

  frames = headers_accepted;
  check_frames_decoded(int'(frames));
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  counter_check(C_RESTARTS, 0);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_RESTART_DONE] == 1'b0, "IRQ_STATUS.RESTART_DONE set with WDOG_LIMIT 0");
  check(status[IRQ_WATCHDOG] == 1'b0, "IRQ_STATUS.WATCHDOG set with WDOG_LIMIT 0");
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 0);
  check_sequence(0);
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  no_restart_cause();
  probe_valid_watch = 1'b0;
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_wdog_reset_restart
// ----------------------------------------------------------------------------
// No register is written after reset. A core stall with the input waiting
// and the link ready expires the watchdog after the reset WDOG_LIMIT of
// 0x1_0000 cycles, and with WDOG_RESTART_EN at its reset value 1 the
// watchdog restarts the block. The restart ends once the stall is released,
// and the next frame accepted is all INTRA with cause bit 9 and exact.
task automatic test_probe_wdog_reset_restart();
  bit [31:0] status;
  int        frames;

  max_cycles = 600_000;
  reset_dut();
  flush_cycles = 'h800;
  probe_record_start();
  probe_valid_watch = 1'b1;
  after_restart_numbers.delete();
  after_restart_seen = restarts_written;
  frames = 4;
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 256, 256));
  fork
    send_workload(PM_WL_BEAMLINE, 1, frames - 1, 256, 256);
  join_none
  wait (headers_accepted >= 2 && u_source.frame_row >= 40);
  next_cycle();
  stall_core(int'(WDOG_RESET_LIMIT));
  wait_expiry(int'(WDOG_RESET_LIMIT));

  // Without the restart the model would wait for one, so the run ends here.
  reg_read(A_STATUS, status);
  if (!status[2]) begin
    fail($sformatf("no restart in progress after the expiry at cycle %0d with CTRL at its reset value, STATUS %08h",
                   cycle, status));
    release_core();
    finish_test();
  end
  note_watchdog_restart();
  release_core();
  restart_wait(5000, "watchdog restart");
  input_wait(200_000, "frames after the watchdog restart");
  drain();
  report_stats();

  check_frames_decoded(frames);
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 1);
  counter_check(C_WATCHDOG_EXPIRIES, 1);
  counter_check(C_RESTARTS, 1);
  counter_check(C_FRAMES_IN, frames);
  counter_check(C_FRAMES_OUT, frames);
  counter_check(C_PACKETS, u_sink.packets);
  check_sequence(0);
  log_count_check(2);
  log_check(0, LOG_WATCHDOG, 0, 1);
  log_check(1, LOG_RESTART, 1, 1, 24'h00_0001);
  reg_read(A_IRQ_STATUS, status);
  check_value("IRQ_STATUS watchdog and restart bits", status & 32'h24, 32'h24);
  probe_walk();
  check_value("frames first after a restart", after_restart_numbers.size(), 1);
  foreach (after_restart_numbers[i]) fresh_frame_check(after_restart_numbers[i]);
  probe_valid_watch = 1'b0;
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_probe_release(output bit found);
  found = 1'b1;
  case (base_name)
    "probe_reset_values":         fork test_probe_reset_values(); join
    "probe_restart_phases":       fork test_probe_restart_phases(); join
    "probe_backpressure_long":    fork test_probe_backpressure_long(); join
    "probe_backpressure_flicker": fork test_probe_backpressure_flicker(); join
    "probe_wdog_zero_limit":      fork test_probe_wdog_zero_limit(); join
    "probe_wdog_reset_restart":   fork test_probe_wdog_reset_restart(); join
    default: found = 1'b0;
  endcase
endtask
