// ============================================================================
// tb_seq.sv : sequencer unit test
// ============================================================================

module tb_seq;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_seq";
  localparam realtime ClockPeriod = 15.625ns;
  localparam longint RunCycles = 120_000;
  localparam longint ResetAt = 60_000;
  localparam int ResetCycles = 3;
  localparam longint WatchdogCycles = 400_000;
  localparam int QueueLimit = SLICE_QUEUE;
  localparam int HazardSlots = 5;  // floor(43 / 8) earlier slots
  localparam int DrainRows = 10;  // fewer block rows wait for the coder to drain
  localparam int DirectedWidth = 2;
  localparam int DirectedHeight = 4;

  // Directed restarts after the random run: the aborted end record must carry
  // the truncation that the parser reported for its frame before the restart
  // or during its abort, and nothing for a frame that was never closed
  typedef enum int {
    D_SEND,
    D_PUSH,
    D_ABORT,
    D_FLUSH
  } directed_step_e;

  typedef struct packed {
    logic closed_before;
    logic closed_in_abort;
    logic truncated;
  } directed_case_t;

  localparam int DirectedCases = 6;

  // tags 0, 1, 2, 3, 0, 1 after the reset; the fifth reuses a flagged tag
  function automatic directed_case_t directed_plan(input int index);
    case (index)
      0:       return '{closed_before: 1'b1, closed_in_abort: 1'b0, truncated: 1'b1};
      1:       return '{closed_before: 1'b0, closed_in_abort: 1'b1, truncated: 1'b1};
      2:       return '{closed_before: 1'b0, closed_in_abort: 1'b0, truncated: 1'b0};
      3:       return '{closed_before: 1'b1, closed_in_abort: 1'b0, truncated: 1'b1};
      4:       return '{closed_before: 1'b0, closed_in_abort: 1'b0, truncated: 1'b0};
      default: return '{closed_before: 1'b1, closed_in_abort: 1'b0, truncated: 1'b1};
    endcase
  endfunction

  typedef enum int {
    M_RUN,
    M_ABORT,
    M_DRAIN,
    M_FLUSH
  } model_fsm_e;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                         clk;
  logic                                         rst_n;
  logic        [         2:0]                   rst_tmr_n;
  logic                                         desc_valid;
  logic        [   TAG_W-1:0]                   desc_tag;
  frame_desc_t                                  desc;
  logic                                         trunc_valid;
  logic        [   TAG_W-1:0]                   trunc_tag;
  logic                                         evt_valid;
  slice_evt_t                                   evt;
  logic                                         evt_ready;
  logic        [NUM_TAGS-1:0]                   tag_busy;
  logic                                         hold;
  logic                                         flush;
  rec_t                                         rec;
  frame_desc_t [NUM_TAGS-1:0]                   core_desc;
  logic                                         credit;
  logic                                         frame_done;
  logic        [   TAG_W-1:0]                   frame_done_tag;
  owe_req_t                                     owe;
  logic                                         drained;
  logic                                         idle;
  logic                                         sw_restart;
  logic                                         wdog_restart;
  logic                                         restart_busy;
  logic        [         1:0][BANK_COUNT_W-1:0] bank_count;
  logic                                         admit;
  seq_evt_t                                     mon_evt;
  log_req_t                                     mon_log;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  pag_seq #(
      .RAD_HARD(RAD_HARD)
  ) u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_tmr_n               (rst_tmr_n),
      .ingest_seq_desc_valid   (desc_valid),
      .ingest_seq_desc_tag     (desc_tag),
      .ingest_seq_desc         (desc),
      .ingest_seq_trunc_valid  (trunc_valid),
      .ingest_seq_trunc_tag    (trunc_tag),
      .ingest_seq_evt_valid    (evt_valid),
      .ingest_seq_evt          (evt),
      .seq_ingest_evt_ready    (evt_ready),
      .seq_ingest_tag_busy     (tag_busy),
      .seq_ingest_hold         (hold),
      .seq_ingest_flush        (flush),
      .seq_core_rec            (rec),
      .seq_core_desc           (core_desc),
      .bcode_seq_credit        (credit),
      .bcode_seq_frame_done    (frame_done),
      .bcode_seq_frame_done_tag(frame_done_tag),
      .bcode_seq_owe           (owe),
      .bcode_seq_drained       (drained),
      .bcode_seq_idle          (idle),
      .wstore_seq_restart      (sw_restart),
      .mon_seq_wdog_restart    (wdog_restart),
      .seq_wstore_restart_busy (restart_busy),
      .seq_wstore_bank_count   (bank_count),
      .seq_mon_admit           (admit),
      .seq_mon_evt             (mon_evt),
      .seq_mon_log             (mon_log)
  );

  // ==========================================================================
  // Reference model of the sequencer
  // ==========================================================================
  model_fsm_e  m_fsm;
  bit          m_by_watchdog;
  int          m_phase;
  bit          m_open;
  int          m_open_tag;
  int          m_next_slice;
  bit          m_in_slice;
  int          m_slice;
  bit          m_half;
  int          m_bad_rows;
  bit          m_slice_owed;
  bit          m_owe_again;
  bit          m_drain_wait;
  bit          m_sweep_wait;
  int          m_bcol;
  int          m_refresh;
  bit          m_owed         [  MAX_BLOCKS];
  bit          m_fresh        [  MAX_BLOCKS];
  bit          m_history_valid[HazardSlots];
  int          m_history_brow [HazardSlots];
  int          m_history_bcol [HazardSlots];
  bit          m_busy         [    NUM_TAGS];
  bit          m_started      [    NUM_TAGS];
  bit          m_ended        [    NUM_TAGS];
  frame_desc_t m_desc         [    NUM_TAGS];
  bit          m_truncated    [    NUM_TAGS];
  rec_t        m_rec;

  task automatic model_reset();
    m_fsm         = M_RUN;
    m_by_watchdog = 1'b0;
    m_phase       = 0;
    m_open        = 1'b0;
    m_open_tag    = 0;
    m_next_slice  = 0;
    m_in_slice    = 1'b0;
    m_slice       = 0;
    m_half        = 1'b0;
    m_bad_rows    = 0;
    m_slice_owed  = 1'b0;
    m_owe_again   = 1'b0;
    m_drain_wait  = 1'b0;
    m_sweep_wait  = 1'b0;
    m_bcol        = 0;
    m_refresh     = 0;
    m_rec         = '0;
    for (int row = 0; row < MAX_BLOCKS; row++) begin
      m_owed[row]  = 1'b0;
      m_fresh[row] = 1'b0;
    end
    for (int h = 0; h < HazardSlots; h++) m_history_valid[h] = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      m_busy[t]      = 1'b0;
      m_started[t]   = 1'b0;
      m_ended[t]     = 1'b0;
      m_desc[t]      = '0;
      m_truncated[t] = 1'b0;
    end
  endtask

  // ==========================================================================
  // Ingest side: frames, descriptors and the slice queue
  // ==========================================================================
  slice_evt_t queue                 [$];
  slice_evt_t pending               [$];  // events of the frame being received
  int         next_tag;
  bit         first_after_reset;
  bit         first_after_restart;
  int         last_width;
  int         last_height;
  bit         head_shown;
  bit         force_frame;
  int         close_at;  // events left to push when the parser closes the frame
  int         close_tag;
  // draws of the close on a seed of their own, so that they leave the
  // stream of the other stimulus as it was
  int         close_seed;

  // coder side: frames waiting for their end to be coded
  int         done_tag              [$];
  longint     done_due              [$];

  // run state
  longint     cycle;
  int         errors;
  bit         in_reset;
  bit         reset_pending;
  int         reset_countdown;
  bit         credit_burst;
  int         restart_cooldown;
  longint     repeat_restart_at;
  longint     lost_restart_at;
  // directed cases
  bit             directed;
  bit             directed_done;
  int             directed_index;
  directed_step_e directed_step;
  int             directed_tag;
  bit             directed_pulsed;
  int             directed_checked;

  // coverage
  int         cover_frames;
  int         cover_blocks;
  int         cover_missing;
  int         cover_aborted_frames;
  int         cover_abort_blocks;
  int         cover_abort_missing;
  int         cover_restarts_sw;
  int         cover_restarts_wdog;
  int         cover_restart_ignored;
  int         cover_discarded;
  int         cover_kept_started;
  int         cover_hazard_bubbles;
  int         cover_oldest_hazards;
  int         cover_drain_edge_small;
  int         cover_drain_edge_large;
  int         cover_credit_bubbles;
  int         cover_refresh_all;
  int         cover_refresh_wrap;
  int         cover_owed_blocks;
  int         cover_fresh_blocks;
  int         cover_first_cycle;
  int         cover_upsets;
  int         cover_owe_reports;
  int         cover_owe_open_slice;
  int         cover_owe_kept;
  int         cover_owe_with_clear;
  int         cover_drain_waits;
  int         cover_drain_starts;
  int         cover_undrained_starts;
  int         cover_sweeps;
  int         cover_swept_tags;
  int         cover_sweep_waits;
  int         cover_lost_dones;
  int         cover_abort_truncated;
  int         cover_abort_untruncated;
  int         cover_closes_in_hold;
  longint     upset_cycle;

  task automatic fail(input string message);
    errors++;
    $error("%s cycle %0d: %s", Name, cycle, message);
  endtask

  function automatic int roi_width(input int tag);
    return int'(m_desc[tag].hdr.cfg.roi_w_blocks);
  endfunction

  function automatic int roi_height(input int tag);
    return int'(m_desc[tag].hdr.cfg.roi_h_blocks);
  endfunction

  // builds the next frame's descriptor and all its queue events
  task automatic new_frame(output frame_desc_t frame);
    int width;
    int height;
    int shape;
    frame = '0;
    shape = $urandom_range(99);
    if (shape < 25) begin
      width  = 1;
      height = 1;
    end else if (shape < 45) begin
      width  = $urandom_range(1, 2);
      height = $urandom_range(1, 2);
    end else if (shape < 88) begin
      width  = $urandom_range(1, 6);
      height = $urandom_range(1, 6);
    end else if (shape < 93) begin
      width  = $urandom_range(1, 3);
      height = $urandom_range(DrainRows - 1, DrainRows);
    end else begin
      width  = $urandom_range(1, MAX_BLOCKS);
      height = $urandom_range(1, MAX_BLOCKS);
    end
    // keep the shape for a while so that owed rows build up
    if ($urandom_range(99) < 60 && last_width > 0) begin
      width  = last_width;
      height = last_height;
    end
    frame.hdr.cfg.roi_w_blocks = BCOUNT_W'(width);
    frame.hdr.cfg.roi_h_blocks = BCOUNT_W'(height);
    frame.hdr.cfg.e = E_W'($urandom_range(3));
    frame.hdr.bank = 1'($urandom_range(1));
    frame.hdr.set_id = SET_ID_W'($urandom_range(255));
    frame.frame_number = $urandom();
    frame.timestamp = {16'($urandom()), 32'($urandom())};
    frame.causes.reset = first_after_reset;
    frame.causes.restart = first_after_restart;
    frame.causes.roi_change    = !first_after_reset && !first_after_restart
        && (width != last_width || height != last_height);
    frame.causes.gap = 1'($urandom_range(1));
    first_after_reset = 1'b0;
    first_after_restart = 1'b0;
    last_width = width;
    last_height = height;
  endtask

  task automatic queue_frame_events(input int tag, input int height);
    slice_evt_t event_item;
    event_item      = '0;
    event_item.kind = EVT_FRAME_START;
    event_item.tag  = TAG_W'(tag);
    pending.push_back(event_item);
    for (int slice = 0; slice < height; slice++) begin
      event_item         = '0;
      event_item.kind    = EVT_SLICE;
      event_item.tag     = TAG_W'(tag);
      event_item.slice   = BCOORD_W'(slice);
      event_item.present = ($urandom_range(99) < 85);
      if (event_item.present) begin
        event_item.half     = 1'(slice % 2);
        event_item.bad_rows = ($urandom_range(99) < 20) ? 8'($urandom_range(255)) : 8'h00;
      end
      pending.push_back(event_item);
    end
    event_item           = '0;
    event_item.kind      = EVT_FRAME_END;
    event_item.tag       = TAG_W'(tag);
    event_item.truncated = 1'($urandom_range(1));
    pending.push_back(event_item);
    // the parser closes a truncated frame before its last slices and its end
    close_tag = tag;
    close_at  = event_item.truncated ? $dist_uniform(close_seed, 1, height + 1) : -1;
  endtask

  task automatic close_now();
    trunc_valid <= 1'b1;
    trunc_tag   <= TAG_W'(close_tag);
    close_at = -1;
  endtask

  task automatic push_pending();
    queue.push_back(pending.pop_front());
    if (pending.size() == close_at) close_now();
  endtask

  // ==========================================================================
  // Model step: expected outputs of this cycle, then the state after its edge
  // ==========================================================================
  task automatic model_cycle();
    rec_t       candidate;
    bit         candidate_valid;
    bit         from_event;
    bit         hazard;
    bit         oldest_hazard;
    bit         start_wait;
    bit         sweep;
    bit         issue;
    bit         slot_edge;
    bit         restart_active;
    bit         expect_ready;
    int         count           [2];
    int         tag;
    int         refresh_row;
    bit         refresh_all;
    slice_evt_t head;

    slot_edge       = (m_phase == SLOT_CYCLES - 1);
    restart_active  = (m_fsm != M_RUN);
    head            = evt;

    // candidate record
    candidate       = '0;
    candidate_valid = 1'b0;
    from_event      = 1'b0;
    if (m_in_slice && (m_fsm == M_RUN || m_fsm == M_ABORT)) begin
      candidate_valid      = 1'b1;
      candidate.kind       = REC_BLOCK;
      candidate.tag        = TAG_W'(m_open_tag);
      candidate.brow       = BCOORD_W'(m_slice);
      candidate.bcol       = BCOORD_W'(m_bcol);
      candidate.half       = m_half;
      candidate.last       = (m_bcol == roi_width(m_open_tag) - 1);
      candidate.owed       = m_slice_owed;
      candidate.bad_rows   = 8'(m_bad_rows);
      candidate.ecc_ignore = m_fresh[m_slice] || restart_active;
      candidate.abort_skip = restart_active;
    end else if (m_fsm == M_RUN && evt_valid) begin
      candidate_valid = 1'b1;
      from_event      = 1'b1;
      candidate.tag   = head.tag;
      case (head.kind)
        EVT_FRAME_START: candidate.kind = REC_FRAME_START;
        EVT_SLICE: begin
          candidate.brow = head.slice;
          candidate.owed = m_owed[head.slice];
          if (head.present) begin
            candidate.kind       = REC_BLOCK;
            candidate.half       = head.half;
            candidate.first      = 1'b1;
            candidate.last       = (roi_width(head.tag) == 1);
            candidate.bad_rows   = head.bad_rows;
            candidate.ecc_ignore = m_fresh[head.slice];
          end else begin
            candidate.kind = REC_MISSING;
          end
        end
        EVT_FRAME_END: begin
          candidate.kind      = REC_FRAME_END;
          candidate.truncated = head.truncated;
        end
        default:         fail("queue event of an unknown kind");
      endcase
    end else if (m_fsm == M_ABORT && m_open) begin
      candidate_valid = 1'b1;
      candidate.tag   = TAG_W'(m_open_tag);
      if (m_next_slice < roi_height(m_open_tag)) begin
        candidate.kind = REC_MISSING;
        candidate.brow = BCOORD_W'(m_next_slice);
        candidate.owed = m_owed[m_next_slice];
      end else begin
        candidate.kind      = REC_FRAME_END;
        candidate.aborted   = 1'b1;
        candidate.truncated = m_truncated[m_open_tag];
      end
    end
    candidate.valid = 1'b1;

    hazard = 1'b0;
    oldest_hazard = 1'b0;
    for (int h = 0; h < HazardSlots; h++) begin
      if (m_history_valid[h] && m_history_brow[h] == candidate.brow
          && m_history_bcol[h] == candidate.bcol) begin
        hazard = 1'b1;
        oldest_hazard = (h == HazardSlots - 1);
      end
    end
    hazard = hazard && candidate.kind == REC_BLOCK;
    // a frame after one of fewer than DrainRows block rows starts drained,
    // and the first after a restart once the coder is idle
    start_wait = candidate.kind == REC_FRAME_START && ((m_drain_wait && !drained) || m_sweep_wait);
    sweep  = m_sweep_wait && idle;
    issue  = slot_edge && candidate_valid && credit && !hazard && !start_wait;
    if (slot_edge && candidate_valid && credit && candidate.kind == REC_FRAME_START && m_sweep_wait)
      cover_sweep_waits++;
    if (slot_edge && candidate_valid && credit && start_wait) cover_drain_waits++;
    if (issue && candidate.kind == REC_FRAME_START) begin
      if (m_drain_wait) cover_drain_starts++;
      else if (!drained) cover_undrained_starts++;
    end
    if (slot_edge && candidate_valid && !credit) cover_credit_bubbles++;
    if (slot_edge && candidate_valid && credit && hazard) begin
      cover_hazard_bubbles++;
      if (oldest_hazard) cover_oldest_hazards++;
    end

    // outputs of this cycle
    expect_ready = restart_active || (issue && from_event);
    if (evt_ready !== expect_ready) begin
      fail($sformatf("ready %b, expected %b", evt_ready, expect_ready));
    end
    if (rec.valid !== m_rec.valid) begin
      fail($sformatf("record valid %b, expected %b", rec.valid, m_rec.valid));
    end else if (m_rec.valid && rec !== m_rec) begin
      fail($sformatf("record %p, expected %p", rec, m_rec));
    end
    if (admit !== m_rec.valid) fail($sformatf("admit %b", admit));
    if (hold !== restart_active || restart_busy !== restart_active) begin
      fail($sformatf("hold %b busy %b, expected %b", hold, restart_busy, restart_active));
    end
    if (flush !== (m_fsm == M_FLUSH)) fail($sformatf("flush %b", flush));
    if (mon_evt.restart_done !== (m_fsm == M_FLUSH)) fail("restart done");
    if (mon_evt.tmr_error !== (upset_cycle == cycle - 1)) begin
      fail($sformatf("tmr error %b", mon_evt.tmr_error));
    end
    if (mon_log.valid !== (m_fsm == M_FLUSH)) begin
      fail($sformatf("log valid %b", mon_log.valid));
    end else if (mon_log.valid) begin
      if (mon_log.code !== LOG_RESTART || mon_log.detail !== 24'(m_by_watchdog)) begin
        fail($sformatf("log code %h detail %h", mon_log.code, mon_log.detail));
      end
    end
    count[0] = 0;
    count[1] = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_busy[t] !== m_busy[t]) fail($sformatf("tag %0d busy %b", t, tag_busy[t]));
      if (m_busy[t]) begin
        count[m_desc[t].hdr.bank]++;
        if (core_desc[t] !== m_desc[t]) fail($sformatf("descriptor of tag %0d", t));
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (bank_count[b] !== BANK_COUNT_W'(count[b])) begin
        fail($sformatf("bank %0d count %0d, expected %0d", b, bank_count[b], count[b]));
      end
    end

    // record register
    m_rec = '0;
    if (issue) m_rec = candidate;

    // frame and slice state
    if (issue) begin
      tag = int'(candidate.tag);
      case (candidate.kind)
        REC_FRAME_START: begin
          m_open = 1'b1;
          m_open_tag = tag;
          m_next_slice = 0;
          m_in_slice = 1'b0;
          m_started[tag] = 1'b1;
          m_drain_wait = roi_height(tag) < DrainRows;
          if (roi_height(tag) == DrainRows - 1) cover_drain_edge_small++;
          if (roi_height(tag) == DrainRows) cover_drain_edge_large++;
          refresh_all = m_desc[tag].causes.reset || m_desc[tag].causes.restart
              || m_desc[tag].causes.roi_change;
          if (refresh_all) begin
            cover_refresh_all++;
            for (int row = 0; row < MAX_BLOCKS; row++) begin
              m_owed[row]  = 1'b1;
              m_fresh[row] = 1'b1;
            end
          end
          refresh_row = (m_refresh >= roi_height(tag)) ? 0 : m_refresh;
          m_owed[refresh_row] = 1'b1;
          if (refresh_row == roi_height(tag) - 1) begin
            m_refresh = 0;
            cover_refresh_wrap++;
          end else begin
            m_refresh = refresh_row + 1;
          end
          cover_frames++;
        end
        REC_BLOCK: begin
          cover_blocks++;
          if (candidate.owed) cover_owed_blocks++;
          if (candidate.ecc_ignore && !candidate.abort_skip) cover_fresh_blocks++;
          if (candidate.abort_skip) cover_abort_blocks++;
          if (candidate.first) begin
            m_slice      = int'(candidate.brow);
            m_half       = candidate.half;
            m_bad_rows   = int'(candidate.bad_rows);
            m_slice_owed = candidate.owed;
            m_owe_again  = 1'b0;
            m_next_slice = int'(candidate.brow) + 1;
          end
          m_bcol     = int'(candidate.bcol) + 1;
          m_in_slice = !candidate.last;
          // a coder report since the slice began keeps the row owed
          if (candidate.last && !candidate.abort_skip) begin
            if (m_owe_again) cover_owe_kept++;
            m_owed[candidate.brow]  = m_owe_again;
            m_fresh[candidate.brow] = 1'b0;
          end
        end
        REC_MISSING: begin
          cover_missing++;
          if (restart_active) cover_abort_missing++;
          m_next_slice = int'(candidate.brow) + 1;
        end
        REC_FRAME_END: begin
          m_open       = 1'b0;
          m_in_slice   = 1'b0;
          m_ended[tag] = 1'b1;
          if (candidate.aborted) begin
            cover_aborted_frames++;
            if (candidate.truncated) cover_abort_truncated++;
            else cover_abort_untruncated++;
          end
        end
        default: ;
      endcase
    end

    // coder report of a FIFO read error, after this cycle's record
    if (owe.valid) begin
      cover_owe_reports++;
      if (issue && candidate.kind == REC_BLOCK && candidate.last && !candidate.abort_skip
          && candidate.brow == owe.brow) begin
        cover_owe_with_clear++;
      end
      m_owed[owe.brow] = 1'b1;
      if (m_in_slice && m_slice == int'(owe.brow)) begin
        m_owe_again = 1'b1;
        cover_owe_open_slice++;
      end
    end

    if (slot_edge) begin
      for (int h = HazardSlots - 1; h > 0; h--) begin
        m_history_valid[h] = m_history_valid[h-1];
        m_history_brow[h]  = m_history_brow[h-1];
        m_history_bcol[h]  = m_history_bcol[h-1];
      end
      m_history_valid[0] = issue && candidate.kind == REC_BLOCK;
      m_history_brow[0]  = int'(candidate.brow);
      m_history_bcol[0]  = int'(candidate.bcol);
    end

    if (sweep) m_sweep_wait = 1'b0;

    // restart sequence
    case (m_fsm)
      M_RUN: begin
        if (sw_restart || wdog_restart) begin
          m_fsm         = M_ABORT;
          m_by_watchdog = wdog_restart && !sw_restart;
          if (m_by_watchdog) cover_restarts_wdog++;
          else cover_restarts_sw++;
        end
      end
      M_ABORT: begin
        if (sw_restart || wdog_restart) cover_restart_ignored++;
        if (!m_open || (issue && candidate.kind == REC_FRAME_END)) m_fsm = M_DRAIN;
      end
      M_DRAIN: begin
        if (sw_restart || wdog_restart) cover_restart_ignored++;
        if (slot_edge) m_fsm = M_FLUSH;
      end
      M_FLUSH: begin
        m_fsm        = M_RUN;
        m_sweep_wait = 1'b1;
      end
      default: ;
    endcase

    // tags: frames not started are dropped in the flush cycle
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (restart_active && m_fsm == M_RUN && m_busy[t]) begin
        // flush cycle just ended
        if (!m_started[t]) begin
          m_busy[t] = 1'b0;
          cover_discarded++;
        end else begin
          cover_kept_started++;
        end
      end
    end
    if (frame_done) begin
      if (!m_busy[frame_done_tag] || !m_started[frame_done_tag] || !m_ended[frame_done_tag])
        fail("frame done for idle tag");
      m_busy[frame_done_tag]    = 1'b0;
      m_started[frame_done_tag] = 1'b0;
      m_ended[frame_done_tag]   = 1'b0;
    end
    // the sweep retires every frame started before the restart
    if (sweep) begin
      cover_sweeps++;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (m_started[t]) begin
          cover_swept_tags++;
          m_busy[t]    = 1'b0;
          m_started[t] = 1'b0;
          m_ended[t]   = 1'b0;
        end
      end
    end
    if (desc_valid && !(restart_active && m_fsm == M_RUN)) begin
      if (m_busy[desc_tag]) fail("testbench wrote a busy tag");
      m_busy[desc_tag]    = 1'b1;
      m_started[desc_tag] = 1'b0;
    end
    if (desc_valid) m_desc[desc_tag] = desc;

    // truncation by tag, until the tag's next header
    if (trunc_valid) m_truncated[trunc_tag] = 1'b1;
    if (desc_valid) m_truncated[desc_tag] = 1'b0;

    m_phase = (m_phase + 1) % SLOT_CYCLES;
  endtask

  // ==========================================================================
  // Stimulus for the next cycle
  // ==========================================================================
  task automatic drive_inputs();
    frame_desc_t frame;
    bit          created;
    int          tag;

    desc_valid   <= 1'b0;
    trunc_valid  <= 1'b0;
    frame_done   <= 1'b0;
    sw_restart   <= 1'b0;
    wdog_restart <= 1'b0;
    owe          <= '0;

    // coder reports of FIFO read errors, often on the slice being issued and
    // now and then at the slot edge that may issue the slice's last block
    if (directed) begin
      // no reports while the directed cases run
    end else if (m_phase == SLOT_CYCLES - 1 && m_in_slice && m_bcol == roi_width(m_open_tag) - 1
        && $urandom_range(9) < 3) begin
      owe.valid <= 1'b1;
      owe.brow  <= BCOORD_W'(m_slice);
    end else if ($urandom_range(999) < 5) begin
      owe.valid <= 1'b1;
      if (m_in_slice && $urandom_range(1) == 1) begin
        owe.brow <= BCOORD_W'(m_slice);
      end else if ($urandom_range(3) == 0) begin
        owe.brow <= BCOORD_W'($urandom_range(MAX_BLOCKS - 1));
      end else begin
        owe.brow <= BCOORD_W'($urandom_range(5));
      end
    end

    // queue pop in the cycle that ends now
    if (evt_valid && evt_ready) begin
      void'(queue.pop_front());
      head_shown = 1'b0;
    end

    // the flush empties the parser and the queue
    if (flush) begin
      queue.delete();
      pending.delete();
      head_shown          = 1'b0;
      first_after_restart = 1'b1;
      close_at            = -1;
    end

    // coder reports frame ends some time after their end record, and now and
    // then loses one, which leaves the frame to the sweep after a restart
    if (rec.valid && rec.kind == REC_FRAME_END) begin
      if (!directed && $urandom_range(99) < 2) begin
        cover_lost_dones++;
        // the watchdog restarts once the lost frame holds the input
        if (lost_restart_at < cycle) lost_restart_at = cycle + longint'($urandom_range(100, 600));
      end else begin
        done_tag.push_back(int'(rec.tag));
        done_due.push_back(cycle + longint'($urandom_range(20, 300)));
      end
    end
    if (done_due.size() != 0 && done_due[0] <= cycle) begin
      frame_done     <= 1'b1;
      frame_done_tag <= TAG_W'(done_tag[0]);
      void'(done_tag.pop_front());
      void'(done_due.pop_front());
    end

    // the coder drains now and then, more often with credit low, and is idle
    // only with no frame end left to report
    drained <= ($urandom_range(99) < (credit_burst ? 60 : 80));
    idle    <= (done_due.size() == 0) && !(rec.valid && rec.kind == REC_FRAME_END)
        && ($urandom_range(99) < 30);

    // coder credit comes in bursts
    if ($urandom_range(999) < (credit_burst ? 10 : 40)) credit_burst = !credit_burst;
    credit <= directed || (credit_burst ? ($urandom_range(99) < 90) : ($urandom_range(99) < 20));

    if (directed) begin
      directed_inputs();
      show_head();
      return;
    end

    // restarts from software, the watchdog or both
    if (restart_cooldown > 0) restart_cooldown--;
    // a second request soon after the first meets a restart in progress
    if (!in_reset && !reset_pending && ((restart_cooldown == 0 && $urandom_range(
            2999
        ) == 0) || cycle == repeat_restart_at || cycle == lost_restart_at)) begin
      restart_cooldown = 400;
      if (cycle != repeat_restart_at && $urandom_range(1) == 1) begin
        repeat_restart_at = cycle + longint'($urandom_range(2, 6));
      end
      case ($urandom_range(
          2
      ))
        0: sw_restart <= 1'b1;
        1: wdog_restart <= 1'b1;
        default: begin
          sw_restart   <= 1'b1;
          wdog_restart <= 1'b1;
        end
      endcase
    end

    // ingest side is held from the cycle after a restart request
    created = 1'b0;
    if (!hold && !flush && !in_reset) begin
      // header of a new frame when its tag is free
      if (pending.size() == 0 && queue.size() < QueueLimit && !m_busy[next_tag]
          && (force_frame || $urandom_range(
              99
          ) < 10)) begin
        force_frame = 1'b0;
        tag = next_tag;
        new_frame(frame);
        desc_valid <= 1'b1;
        desc_tag   <= TAG_W'(tag);
        desc       <= frame;
        queue_frame_events(tag, int'(frame.hdr.cfg.roi_h_blocks));
        next_tag = (next_tag + 1) % NUM_TAGS;
        created  = 1'b1;
      end
      // events reach the queue from the cycle after their header
      if (!created && pending.size() != 0 && queue.size() < QueueLimit && $urandom_range(
              99
          ) < 25) begin
        push_pending();
      end
    end else if (hold && !flush && close_at >= 0 && $dist_uniform(close_seed, 0, 99) < 10) begin
      // an idle timeout or an early header closes the frame during the hold
      cover_closes_in_hold++;
      close_now();
    end

    show_head();
  endtask

  // head shown once, then held until taken
  task automatic show_head();
    if (queue.size() != 0 && (head_shown || $urandom_range(99) < 70)) begin
      head_shown = 1'b1;
      evt_valid <= 1'b1;
      evt       <= queue[0];
    end else begin
      head_shown = 1'b0;
      evt_valid <= 1'b0;
      evt       <= '0;
    end
  endtask

  // One frame of DirectedHeight slices per case, its first slice present,
  // and a restart once the first block of that slice has been issued
  task automatic directed_inputs();
    frame_desc_t    frame;
    slice_evt_t     event_item;
    directed_case_t plan;

    plan = directed_plan(directed_index);
    unique case (directed_step)
      D_SEND: begin
        if (!hold && !flush && !in_reset && pending.size() == 0 && queue.size() == 0
            && !m_busy[next_tag]) begin
          frame                      = '0;
          frame.hdr.cfg.roi_w_blocks = BCOUNT_W'(DirectedWidth);
          frame.hdr.cfg.roi_h_blocks = BCOUNT_W'(DirectedHeight);
          frame.frame_number         = 32'(directed_index);
          frame.causes.reset         = first_after_reset;
          frame.causes.restart       = first_after_restart;
          frame.causes.roi_change    = !first_after_reset && !first_after_restart
              && (last_width != DirectedWidth || last_height != DirectedHeight);
          first_after_reset          = 1'b0;
          first_after_restart        = 1'b0;
          last_width                 = DirectedWidth;
          last_height                = DirectedHeight;
          directed_tag               = next_tag;
          next_tag                   = (next_tag + 1) % NUM_TAGS;
          desc_valid <= 1'b1;
          desc_tag   <= TAG_W'(directed_tag);
          desc       <= frame;

          event_item      = '0;
          event_item.kind = EVT_FRAME_START;
          event_item.tag  = TAG_W'(directed_tag);
          pending.push_back(event_item);
          event_item.kind    = EVT_SLICE;
          event_item.present = 1'b1;
          pending.push_back(event_item);
          close_tag = directed_tag;
          close_at  = -1;
          // closed after the first slice: the rest missing, the end truncated
          if (plan.closed_before) begin
            for (int slice = 1; slice < DirectedHeight; slice++) begin
              event_item       = '0;
              event_item.kind  = EVT_SLICE;
              event_item.tag   = TAG_W'(directed_tag);
              event_item.slice = BCOORD_W'(slice);
              pending.push_back(event_item);
            end
            event_item           = '0;
            event_item.kind      = EVT_FRAME_END;
            event_item.tag       = TAG_W'(directed_tag);
            event_item.truncated = 1'b1;
            pending.push_back(event_item);
            close_at = DirectedHeight;
          end
          directed_pulsed = 1'b0;
          directed_step   = D_PUSH;
        end
      end

      D_PUSH: begin
        if (pending.size() != 0 && queue.size() < QueueLimit) push_pending();
        if (rec.valid && rec.kind == REC_BLOCK && int'(rec.tag) == directed_tag) begin
          sw_restart <= 1'b1;
          directed_step = D_ABORT;
        end
      end

      D_ABORT: begin
        if (plan.closed_in_abort && hold && !directed_pulsed) begin
          directed_pulsed = 1'b1;
          close_now();
        end
        if (rec.valid && rec.kind == REC_FRAME_END) begin
          if (int'(rec.tag) != directed_tag || !rec.aborted || rec.truncated !== plan.truncated) begin
            fail($sformatf(
                 "directed case %0d: end record tag %0d aborted %b truncated %b, expected tag %0d aborted 1 truncated %b",
                 directed_index,
                 rec.tag,
                 rec.aborted,
                 rec.truncated,
                 directed_tag,
                 plan.truncated
                 ));
          end
          directed_checked++;
          directed_step = D_FLUSH;
        end
      end

      D_FLUSH: begin
        if (flush) begin
          directed_index++;
          directed_step = D_SEND;
          if (directed_index == DirectedCases) directed_done = 1'b1;
        end
      end

      default: ;
    endcase
  endtask

  task automatic ingest_reset();
    queue.delete();
    pending.delete();
    done_tag.delete();
    done_due.delete();
    head_shown        = 1'b0;
    force_frame       = 1'b0;
    close_at          = -1;
    close_tag         = 0;
    trunc_valid       = 1'b0;
    trunc_tag         = '0;
    first_after_reset = 1'b1;
    next_tag          = 0;
    last_width        = 0;
    last_height       = 0;
    desc_valid        = 1'b0;
    desc_tag          = '0;
    desc              = '0;
    evt_valid         = 1'b0;
    evt               = '0;
    credit            = 1'b0;
    frame_done        = 1'b0;
    frame_done_tag    = '0;
    owe               = '0;
    drained           = 1'b0;
    idle              = 1'b0;
    sw_restart        = 1'b0;
    wdog_restart      = 1'b0;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  task automatic require(input string what, input int count, input int minimum);
    $display("%s: %s %0d", Name, what, count);
    if (count < minimum) fail($sformatf("coverage of %s is %0d, below %0d", what, count, minimum));
  endtask

  initial begin
    errors              = 0;
    cycle               = 0;
    credit_burst        = 1'b1;
    restart_cooldown    = 0;
    upset_cycle         = -10;
    repeat_restart_at   = -1;
    lost_restart_at     = -1;
    in_reset            = 1'b1;
    reset_pending       = 1'b0;
    reset_countdown     = ResetCycles + 2;
    rst_n               = 1'b0;
    rst_tmr_n           = '0;
    first_after_restart = 1'b0;
    directed            = 1'b0;
    directed_done       = 1'b0;
    close_seed          = 1;
    directed_index      = 0;
    directed_step       = D_SEND;
    directed_checked    = 0;
    ingest_reset();
    model_reset();

    // random run, then a reset and the directed cases
    while (!directed_done) begin
      @(negedge clk);
      if (reset_pending) begin
        reset_pending   = 1'b0;
        in_reset        = 1'b1;
        reset_countdown = ResetCycles;
        rst_n           = 1'b0;
        rst_tmr_n       = '0;
        directed        = (cycle >= RunCycles);
        ingest_reset();
        model_reset();
      end else if (in_reset) begin
        reset_countdown--;
        if (reset_countdown == 0) begin
          rst_n       = 1'b1;
          rst_tmr_n   = '1;
          in_reset    = 1'b0;
          // a header and credit in the first cycle after reset
          credit      = 1'b1;
          force_frame = 1'b1;
          cover_first_cycle++;
        end
      end

      @(posedge clk);
      if (!rst_n) begin
        if (rec.valid !== 1'b0 || evt_ready !== 1'b0 || tag_busy !== '0 || hold !== 1'b0
            || flush !== 1'b0 || admit !== 1'b0 || mon_log.valid !== 1'b0) begin
          fail("outputs active in reset");
        end
      end else begin
        model_cycle();
        if (cycle == ResetAt || cycle == RunCycles) reset_pending = 1'b1;
        drive_inputs();
      end
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "%s: watchdog expired", Name);
    end

    require("frames started", cover_frames, 300);
    require("blocks", cover_blocks, 3000);
    require("missing slices", cover_missing, 100);
    require("owed blocks", cover_owed_blocks, 500);
    require("fresh blocks", cover_fresh_blocks, 300);
    require("refresh of every row", cover_refresh_all, 20);
    require("refresh row wraps", cover_refresh_wrap, 50);
    require("software restarts", cover_restarts_sw, 5);
    require("watchdog restarts", cover_restarts_wdog, 3);
    require("restarts while busy", cover_restart_ignored, 1);
    require("aborted frames", cover_aborted_frames, 5);
    require("abort blocks", cover_abort_blocks, 5);
    require("abort missing slices", cover_abort_missing, 5);
    require("discarded frames", cover_discarded, 3);
    require("started frames kept", cover_kept_started, 3);
    require("hazard bubbles", cover_hazard_bubbles, 10);
    require("hazard bubbles from the oldest slot alone", cover_oldest_hazards, 5);
    require("credit bubbles", cover_credit_bubbles, 100);
    require("first cycle after reset", cover_first_cycle, 2);
    require("state copy upsets", cover_upsets, RAD_HARD ? 20 : 0);
    require("coder owe reports", cover_owe_reports, 300);
    require("reports on the open slice", cover_owe_open_slice, 50);
    require("rows kept owed past their slice", cover_owe_kept, 30);
    require("reports with the row's last block", cover_owe_with_clear, 10);
    require("frame starts waiting for the coder to drain", cover_drain_waits, 100);
    require("frame starts after a small frame", cover_drain_starts, 100);
    require("frame starts undrained after a large frame", cover_undrained_starts, 5);
    require("frames one row short of the drain limit", cover_drain_edge_small, 5);
    require("frames at the drain limit", cover_drain_edge_large, 5);
    require("sweeps after a restart", cover_sweeps, 5);
    require("frame starts waiting for the sweep", cover_sweep_waits, 3);
    require("lost frame ends", cover_lost_dones, 3);
    require("frames retired by a sweep", cover_swept_tags, 3);
    require("aborted frames with the truncated bit", cover_abort_truncated, 3);
    require("aborted frames without it", cover_abort_untruncated, 3);
    require("frames closed during the hold", cover_closes_in_hold, 3);
    require("directed aborted end records", directed_checked, DirectedCases);

    if (errors == 0) begin
      $display("PASS %s", Name);
    end else begin
      $display("FAIL %s (%0d errors)", Name, errors);
    end
    $finish;
  end

  // one copy of the sequencer state upset; the vote hides it and reports it
  if (RAD_HARD) begin : g_upset
    always @(negedge clk) begin
      int position;
      if (rst_n && !in_reset && upset_cycle < cycle - 1 && $urandom_range(999) < 2) begin
        position = $urandom_range(63);
        u_seq.u_state.g_tmr.copy2_q[position] <= !u_seq.u_state.g_tmr.copy2_q[position];
        upset_cycle = cycle;
        cover_upsets++;
      end
    end
  end

endmodule

bind pag_seq pag_seq_assert u_assert (.*);
