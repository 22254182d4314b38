// ============================================================================
// tb_tests_upset_hang.svh : upsets on frame retirement and slice release
// ============================================================================

localparam int HANG_FRAMES    = 16;
localparam int HANG_ROI       = 32;
localparam int HANG_REFRESH   = HANG_ROI / 8;  // frames, one block row each
localparam int HANG_WDOG      = 2000;
localparam int HANG_RUN_LIMIT = 60_000;
localparam int HANG_HOLD      = 3000;
localparam int HANG_SPLIT     = 6;  // frames sent before a pause, where one splits the run

typedef enum int {
  HANG_QUEUE_START,    // queued frame end read as a frame start, every copy
  HANG_QUEUE_ILLEGAL,  // queued frame end read as kind 3, every copy
  HANG_QUEUE_COPY,     // queued frame end read as a frame start, one copy
  HANG_DONE_COPY,      // frame done pulse cleared in one copy
  HANG_SLOT_HALF,      // line-buffer half of a slice's last block
  HANG_REC_KIND,       // end record turned into a missing slice
  HANG_SEG_END,        // frame end dropped from a segment held by the link
  HANG_LEN_SOFTWARE,   // end segment length 32 to 0, then COMMAND.RESTART
  HANG_LEN_WATCHDOG,   // end segment length 32 to 0, then a watchdog restart
  HANG_SEG_TAG,        // end segment tag bit 0
  HANG_BEAT_KIND,      // walker beat of a frame end read as a frame header
  HANG_FILL,           // packer fill count, top bit cleared with an end word pending
  HANG_POINTS
} hang_point_e;

localparam string HANG_NAMES[HANG_POINTS] = '{
    "queue entry kind 2 to 0, all copies",
    "queue entry kind 2 to 3, all copies",
    "queue entry kind 2 to 0, one copy",
    "frame done pulse, one copy",
    "line-buffer read slot half",
    "end record kind bit 0",
    "held segment frame end",
    "end segment length to 0, software restart",
    "end segment length to 0, watchdog restart",
    "end segment tag bit 0",
    "walker beat frame end to frame header",
    "packer fill top bit with an end word pending"
};

// A restart is needed where the upset loses a frame end or a column release,
// and nothing may change where a voter masks it. The watchdog starts every
// restart but the software one.
localparam bit HANG_RESTART[HANG_POINTS] = '{
    1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1
};
localparam bit HANG_EXPIRY[HANG_POINTS] = '{
    1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0
};

// A split run pauses after HANG_SPLIT frames, so that no header follows the
// struck frame end until the restart.
localparam bit HANG_SPLIT_RUN[HANG_POINTS] = '{
    1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1
};

// Points with the bound are checked from the refresh period plus one frame
// after the struck frame, as the requirements state it, and the others from
// the first frame after the restart. A receiver that loses sync skips to the
// next packet, which can hold several frames of this small ROI.
localparam bit HANG_BOUND[HANG_POINTS] = '{
    1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1
};

localparam int HangEntryW = $bits(pag_pkg::slice_evt_t);
localparam int HangKindW  = $bits(pag_pkg::slice_evt_kind_e);

`define HANG_ENTRY_KIND(N) \
  N: begin \
    if (all_copies) begin \
      u_dut.u_ingest.u_queue.g_entry[N].u_entry.g_tmr.copy1_q[HangEntryW-1-:HangKindW] = kind; \
      u_dut.u_ingest.u_queue.g_entry[N].u_entry.g_tmr.copy2_q[HangEntryW-1-:HangKindW] = kind; \
    end \
    u_dut.u_ingest.u_queue.g_entry[N].u_entry.g_tmr.copy0_q[HangEntryW-1-:HangKindW] = kind; \
  end

// Copies of the triplicated registers, in the RAD_HARD build alone. Both
// branches declare the same block, so that the calls elaborate in either
// build.
if (RAD_HARD) begin : g_hang_copies
  task automatic queue_kind(input int entry, input bit [1:0] kind, input bit all_copies);
    case (entry)
      `HANG_ENTRY_KIND(0)
      `HANG_ENTRY_KIND(1)
      `HANG_ENTRY_KIND(2)
      `HANG_ENTRY_KIND(3)
      `HANG_ENTRY_KIND(4)
      `HANG_ENTRY_KIND(5)
      `HANG_ENTRY_KIND(6)
      `HANG_ENTRY_KIND(7)
      default: fail($sformatf("queue entry %0d out of range", entry));
    endcase
  endtask

  task automatic done_copy();
    u_dut.u_bcode.u_pack.u_done_reg.g_tmr.copy0_q[pag_pkg::TAG_W] = 1'b0;
  endtask
end else begin : g_hang_copies
  task automatic queue_kind(input int entry, input bit [1:0] kind, input bit all_copies);
    fail("no copies to strike in this build");
  endtask

  task automatic done_copy();
    fail("no copies to strike in this build");
  endtask
end

`undef HANG_ENTRY_KIND

int     hang_point       = 0;
int     hang_frame       = -1;
int     hang_resume      = -1;
longint hang_struck      = -1;
longint hang_headers     = 0;
bit     hang_sender_done = 1'b0;
bit     hang_resume_send = 1'b0;

// The link is held for a while from here, so the end segment may wait
task automatic hang_hold_link();
  fork
    begin
      u_sink.mode = READY_HOLD;
      wait_cycles(HANG_HOLD);
      u_sink.mode = READY_ALWAYS;
    end
  join_none
endtask

// Waits for the end segment of the last frame before the pause at the packer
task automatic hang_wait_end_segment();
  do next_cycle();
  while (!(u_dut.u_bcode.concat_pack_seg.valid === 1'b1
           && u_dut.u_bcode.concat_pack_seg.ctl.frame_end === 1'b1
           && u_dut.u_bcode.concat_pack_seg.bits[15:0] == 16'(HANG_SPLIT - 1)));
endtask

// Injection at the moments of the review, once two headers are in
task automatic hang_strike();
  if (HANG_SPLIT_RUN[hang_point]) wait (headers_accepted >= hang_headers + HANG_SPLIT);
  else wait (headers_accepted >= hang_headers + 2);
  case (hang_point)
    HANG_QUEUE_START, HANG_QUEUE_ILLEGAL, HANG_QUEUE_COPY: begin
      int entry;
      entry = -1;
      while (entry < 0) begin
        next_cycle();
        for (int n = 0; n < pag_pkg::SLICE_QUEUE; n++) begin
          logic [3:0] write;
          logic [3:0] read;
          write = u_dut.u_ingest.u_queue.pointers_q.write;
          read  = u_dut.u_ingest.u_queue.pointers_q.read;
          if (entry < 0 && (4'(3'(n - int'(read[2:0]))) < 4'(write - read))
              && u_dut.u_ingest.u_queue.entries_q[n].kind == pag_pkg::EVT_FRAME_END) begin
            entry = n;
          end
        end
      end
      $assertoff(0);
      g_hang_copies.queue_kind(entry, (hang_point == HANG_QUEUE_ILLEGAL) ? 2'b11 : 2'b00,
                               hang_point != HANG_QUEUE_COPY);
    end
    HANG_DONE_COPY: begin
      do next_cycle(); while (u_dut.u_bcode.u_pack.done_q !== 1'b1);
      $assertoff(0);
      g_hang_copies.done_copy();
    end
    HANG_SLOT_HALF: begin
      do next_cycle();
      while (!(u_dut.u_blockscan.slot_q.active === 1'b1 && u_dut.u_blockscan.slot_q.last === 1'b1
               && u_dut.u_blockscan.slot_q.line == 3'd3));
      $assertoff(0);
      u_dut.u_blockscan.slot_q.half = !u_dut.u_blockscan.slot_q.half;
    end
    HANG_REC_KIND: begin
      do next_cycle();
      while (!(u_dut.u_seq.seq_core_rec.valid === 1'b1
               && u_dut.u_seq.seq_core_rec.kind == pag_pkg::REC_FRAME_END));
      $assertoff(0);
      u_dut.u_seq.seq_core_rec.kind = pag_pkg::rec_kind_e'(u_dut.u_seq.seq_core_rec.kind ^ 2'b01);
    end
    HANG_SEG_END: begin
      hang_hold_link();
      do next_cycle();
      while (!(u_dut.u_bcode.concat_pack_seg.valid === 1'b1
               && u_dut.u_bcode.concat_pack_seg.ctl.frame_end === 1'b1));
      $assertoff(0);
      u_dut.u_bcode.u_concat.concat_pack_seg.ctl.frame_end = 1'b0;
    end
    HANG_LEN_SOFTWARE, HANG_LEN_WATCHDOG: begin
      hang_hold_link();
      hang_wait_end_segment();
      $assertoff(0);
      u_dut.u_bcode.u_concat.concat_pack_seg.len[5] = 1'b0;
    end
    HANG_SEG_TAG: begin
      hang_hold_link();
      do next_cycle();
      while (!(u_dut.u_bcode.concat_pack_seg.valid === 1'b1
               && u_dut.u_bcode.concat_pack_seg.ctl.frame_end === 1'b1));
      $assertoff(0);
      u_dut.u_bcode.u_concat.concat_pack_seg.ctl.tag[0] = !u_dut.u_bcode.concat_pack_seg.ctl.tag[0];
    end
    HANG_BEAT_KIND: begin
      hang_hold_link();
      do next_cycle();
      while (!(u_dut.u_bcode.walk_words_beat.valid === 1'b1
               && u_dut.u_bcode.walk_words_beat.head == pag_bcode_pkg::HEAD_END));
      $assertoff(0);
      u_dut.u_bcode.u_walk.walk_words_beat.head = pag_bcode_pkg::HEAD_FRAME;
    end
    // the top set bit of the fill, in the cycle after the end segment is
    // taken, so that fewer words are held than lead up to the end word
    HANG_FILL: begin
      hang_wait_end_segment();
      while (u_dut.u_bcode.u_pack.pack_accept !== 1'b1) next_cycle();
      next_cycle();
      $assertoff(0);
      for (int b = pag_bcode_pkg::FILL_W - 1; b >= 0; b--) begin
        if (u_dut.u_bcode.u_pack.fill_q[b] === 1'b1) begin
          u_dut.u_bcode.u_pack.fill_q[b] = 1'b0;
          break;
        end
      end
    end
    default: fail($sformatf("hang point %0d unknown", hang_point));
  endcase
  hang_frame  = int'(headers_accepted - hang_headers) - 1;
  hang_struck = cycle;

  // Split runs restart before the next header: software writes
  // COMMAND.RESTART, or the core is held until the watchdog restarts it.
  if (HANG_SPLIT_RUN[hang_point]) begin
    if (HANG_EXPIRY[hang_point]) begin
      stall_core(HANG_WDOG);
      hang_resume_send = 1'b1;
      @(posedge clk iff u_dut.u_seq.seq_ingest_hold === 1'b1);
      wait_cycles(2);
      release_core();
      $assertoff(0);
    end else begin
      wait_cycles(200);
      reg_write(A_COMMAND, 32'h1);
      hang_resume_send = 1'b1;
    end
  end
endtask

// The model learns of the restart when the input is held for it, and the
// frame number of the first header after it is kept.
task automatic hang_watch_restart();
  @(posedge clk iff u_dut.u_seq.seq_ingest_hold === 1'b1);
  if (HANG_EXPIRY[hang_point]) note_watchdog_restart();
  @(posedge clk iff u_dut.u_seq.discard === 1'b1);
  @(posedge clk iff (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tuser == 2'd1));
  hang_resume = int'(s_axis_tdata[31:0]);
endtask

// Frames the model did not decode or found wrong, by the frame number its
// error text begins with; an error that names no frame of the run is charged
// to the frame named last before it.
function automatic void hang_wrong_frames(output int wrong[$]);
  int  frame_number;
  int  last_frame;
  bit  seen[int];
  last_frame = (hang_frame > 0) ? hang_frame - 1 : 0;
  for (int n = 0; n < pm_errors(); n++) begin
    string text;
    text = pm_error_text(n);
    if (text.len() > 6 && text.substr(0, 5) == "frame " && $sscanf(text.substr(6, text.len() - 1), "%d",
                                                                 frame_number) == 1 &&
        frame_number >= 0 && frame_number < HANG_FRAMES) begin
      last_frame = frame_number;
    end
    seen[last_frame] = 1'b1;
  end
  for (int f = 0; f < HANG_FRAMES; f++) if (pm_frame_decoded(f) != 1) seen[f] = 1'b1;
  wrong.delete();
  foreach (seen[f]) wrong.push_back(f);
  wrong.sort();
endfunction

task automatic hang_run(input int point);
  longint start;
  longint restarts;
  longint expiries;
  int     wrong[$];
  int     clean_from;
  string  verdict;

  setup(HANG_ROI, HANG_ROI);
  reg_write(A_WDOG_LIMIT, 32'(HANG_WDOG));
  reg_write(A_CTRL, 32'h1);
  u_sink.mode      = READY_ALWAYS;
  hang_point       = point;
  hang_frame       = -1;
  hang_resume      = -1;
  hang_struck      = -1;
  hang_headers     = headers_accepted;
  hang_sender_done = 1'b0;
  hang_resume_send = !HANG_SPLIT_RUN[point];
  start            = cycle;

  // the strike and the restart watch end with the run
  fork
    begin
      fork
        begin
          if (HANG_SPLIT_RUN[point]) begin
            send_workload(PM_WL_BEAMLINE, 0, HANG_SPLIT, HANG_ROI, HANG_ROI);
            wait (hang_resume_send);
            send_workload(PM_WL_BEAMLINE, HANG_SPLIT, HANG_FRAMES - HANG_SPLIT, HANG_ROI, HANG_ROI);
          end else begin
            send_workload(PM_WL_BEAMLINE, 0, HANG_FRAMES, HANG_ROI, HANG_ROI);
          end
          hang_sender_done = 1'b1;
        end
        hang_strike();
        hang_watch_restart();
      join_none
      while (!(hang_sender_done && pm_frame_decoded(HANG_FRAMES - 1) == 1) && cycle - start < HANG_RUN_LIMIT)
        next_cycle();
      check(hang_sender_done, $sformatf("%s: input still stalled after %0d cycles, %0d headers of %0d accepted",
                                        HANG_NAMES[point], cycle - start, headers_accepted - hang_headers,
                                        HANG_FRAMES));
      hang_resume_send = 1'b1;
      u_source.abort   = 1'b1;
      wait (hang_sender_done);
      drain(-1);
      disable fork;
    end
  join

  read_counter(C_RESTARTS, restarts);
  read_counter(C_WATCHDOG_EXPIRIES, expiries);
  hang_wrong_frames(wrong);

  // Every frame after the restart is refreshed in full. Without a restart
  // the upset may spoil at most the refresh period plus one frame.
  if (hang_resume >= 0 && !HANG_BOUND[point]) clean_from = hang_resume;
  else clean_from = hang_frame + HANG_REFRESH + 1;
  verdict = "";
  if (hang_struck < 0) verdict = "never injected";
  else if (HANG_RESTART[point] && restarts != 1) verdict = $sformatf("RESTARTS %0d, expected 1", restarts);
  else if (!HANG_RESTART[point] && restarts != 0) verdict = $sformatf("RESTARTS %0d, expected 0", restarts);
  else if (expiries != longint'(HANG_EXPIRY[point]))
    verdict = $sformatf("%0d watchdog expiries, expected %0d", expiries, HANG_EXPIRY[point]);
  else if (!HANG_RESTART[point] && wrong.size() != 0) verdict = $sformatf("%0d frames wrong behind a voter", wrong.size());
  else if (HANG_RESTART[point] && clean_from > HANG_FRAMES - 2) verdict = $sformatf("recovery from frame %0d, too late to check", clean_from);
  else if (wrong.size() != 0 && wrong[wrong.size()-1] >= clean_from)
    verdict = $sformatf("frame %0d wrong or lost, expected clean from frame %0d", wrong[wrong.size()-1], clean_from);
  $display("hang point %0d (%s): struck at cycle %0d in frame %0d, RESTARTS %0d, clean from frame %0d, frames wrong or lost %p, %0d decoded%s",
           point, HANG_NAMES[point], hang_struck - start, hang_frame, restarts, clean_from, wrong,
           pm_frames_decoded(), (verdict == "") ? "" : {": ", verdict});
  if (verdict != "") begin
    fail($sformatf("hang point %0d (%s): %s", point, HANG_NAMES[point], verdict));
    if (pm_errors() > 0) $display("  first mismatch: %s", pm_error_text(0));
  end
  u_source.abort = 1'b0;
endtask

// ----------------------------------------------------------------------------
// upset_hang_recovery
// ----------------------------------------------------------------------------
// One upset per point, with the watchdog restart enabled. The input must
// resume, and every frame after the restart, or after the refresh period
// where no restart is needed or the point has the bound, must decode
// bit-exactly. +hang_point=N runs one point alone.
task automatic test_upset_hang_recovery();
  int only;
  if (!RAD_HARD) begin
    fail("the hang points need the RAD_HARD build");
    return;
  end
  if (!$value$plusargs("hang_point=%d", only)) only = -1;
  max_cycles = cycle + longint'(HANG_POINTS) * (HANG_RUN_LIMIT + 20_000);
  for (int point = 0; point < HANG_POINTS; point++) begin
    if (only >= 0 && point != only) continue;
    hang_run(point);
  end

  // leave a clean model and the checkers on for the end-of-test checks
  reset_dut();
  $asserton(0);
  u_sink.model_rejects = 0;
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_upset_hang(output bit found);
  found = 1'b1;
  case (base_name)
    "upset_hang_recovery": fork test_upset_hang_recovery(); join
    default: found = 1'b0;
  endcase
endtask
