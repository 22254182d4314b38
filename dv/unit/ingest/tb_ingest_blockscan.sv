// ============================================================================
// tb_ingest_blockscan.sv : parser and line-buffer unit test
// ============================================================================

bind pag_ingest pag_ingest_assert u_assert (.*);
bind pag_blockscan pag_blockscan_assert u_assert (.*);

module tb_ingest_blockscan;

  timeunit 1ns; timeprecision 1ps;

  import pag_pkg::*;

  parameter bit RAD_HARD = 1'b1;

  localparam string Name = "tb_ingest_blockscan";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 1_500_000;
  localparam int CheckW = ecc_check_w(LINE_W, RAD_HARD);
  localparam int WordW = LINE_W + CheckW;
  localparam int MaxBeats = 40;  // data beats of one sent row, long rows included
  localparam int IdleTimeout = 120;
  localparam int RandomFrames = 12;
  localparam int FlushOffsets = 20;  // latest restart flush after a close, in cycles

  // ==========================================================================
  // Design under test, wired as in the top level
  // ==========================================================================
  logic                                             clk;
  logic                                             rst_n;
  logic                                             rst_sync_n;
  logic           [            2:0]                 rst_tmr_n;

  logic           [   S_DATA_W-1:0]                 s_axis_tdata;
  logic           [   S_USER_W-1:0]                 s_axis_tuser;
  logic                                             s_axis_tlast;
  logic                                             s_axis_tvalid;
  logic                                             s_axis_tready;

  hdr_cfg_t                                         wstore_ingest_hdr_cfg;
  misc_cfg_t                                        wstore_misc_cfg;
  logic                                             ingest_wstore_hdr_accept;
  logic                                             ingest_wstore_frame_open;

  logic                                             ingest_seq_desc_valid;
  logic           [      TAG_W-1:0]                 ingest_seq_desc_tag;
  frame_desc_t                                      ingest_seq_desc;
  logic                                             ingest_seq_trunc_valid;
  logic           [      TAG_W-1:0]                 ingest_seq_trunc_tag;
  logic                                             ingest_seq_evt_valid;
  slice_evt_t                                       ingest_seq_evt;
  logic                                             seq_ingest_evt_ready;
  logic           [   NUM_TAGS-1:0]                 seq_ingest_tag_busy;
  logic                                             seq_ingest_hold;
  logic                                             seq_ingest_flush;

  logic                                             ingest_blockscan_wr_valid;
  logic                                             ingest_blockscan_wr_half;
  logic           [ LINE_IDX_W-1:0]                 ingest_blockscan_wr_row;
  logic           [   BCOORD_W-1:0]                 ingest_blockscan_wr_col;
  logic           [   LINE_PIX-1:0][     PIX_W-1:0] ingest_blockscan_wr_pix;
  logic                                             ingest_blockscan_slice_done;
  logic                                             ingest_blockscan_slice_half;
  logic           [ NUM_HALVES-1:0][MAX_BLOCKS-1:0] blockscan_ingest_col_free;

  rec_t                                             seq_core_rec;
  logic                                             blockscan_mode_line_valid;
  line_t                                            blockscan_mode_line;
  logic                                             blockscan_mode_line_zeroed;

  logic           [FRAME_NUM_W-1:0]                 ingest_mon_frame_number;
  ingest_evt_t                                      ingest_mon_evt;
  blockscan_evt_t                                   blockscan_mon_evt;
  log_req_t                                         ingest_mon_log;
  log_req_t                                         blockscan_mon_log;

  pag_rst_sync #(
      .RAD_HARD(RAD_HARD)
  ) u_rst_sync (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .rst_copy_n_o(rst_tmr_n),
      .rst_n_o     (rst_sync_n)
  );

  pag_ingest #(
      .RAD_HARD(RAD_HARD)
  ) u_ingest (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .rst_tmr_n                  (rst_tmr_n),
      .s_axis_tdata               (s_axis_tdata),
      .s_axis_tuser               (s_axis_tuser),
      .s_axis_tlast               (s_axis_tlast),
      .s_axis_tvalid              (s_axis_tvalid),
      .s_axis_tready              (s_axis_tready),
      .wstore_ingest_hdr_cfg      (wstore_ingest_hdr_cfg),
      .wstore_ingest_misc_cfg     (wstore_misc_cfg),
      .ingest_wstore_hdr_accept   (ingest_wstore_hdr_accept),
      .ingest_wstore_frame_open   (ingest_wstore_frame_open),
      .ingest_seq_desc_valid      (ingest_seq_desc_valid),
      .ingest_seq_desc_tag        (ingest_seq_desc_tag),
      .ingest_seq_desc            (ingest_seq_desc),
      .ingest_seq_trunc_valid     (ingest_seq_trunc_valid),
      .ingest_seq_trunc_tag       (ingest_seq_trunc_tag),
      .ingest_seq_evt_valid       (ingest_seq_evt_valid),
      .ingest_seq_evt             (ingest_seq_evt),
      .seq_ingest_evt_ready       (seq_ingest_evt_ready),
      .seq_ingest_tag_busy        (seq_ingest_tag_busy),
      .seq_ingest_hold            (seq_ingest_hold),
      .seq_ingest_flush           (seq_ingest_flush),
      .ingest_blockscan_wr_valid  (ingest_blockscan_wr_valid),
      .ingest_blockscan_wr_half   (ingest_blockscan_wr_half),
      .ingest_blockscan_wr_row    (ingest_blockscan_wr_row),
      .ingest_blockscan_wr_col    (ingest_blockscan_wr_col),
      .ingest_blockscan_wr_pix    (ingest_blockscan_wr_pix),
      .ingest_blockscan_slice_done(ingest_blockscan_slice_done),
      .ingest_blockscan_slice_half(ingest_blockscan_slice_half),
      .blockscan_ingest_col_free  (blockscan_ingest_col_free),
      .ingest_mon_evt             (ingest_mon_evt),
      .ingest_mon_log             (ingest_mon_log),
      .ingest_mon_frame_number    (ingest_mon_frame_number)
  );

  pag_blockscan #(
      .RAD_HARD(RAD_HARD)
  ) u_blockscan (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .rst_tmr_n                  (rst_tmr_n),
      .ingest_blockscan_wr_valid  (ingest_blockscan_wr_valid),
      .ingest_blockscan_wr_half   (ingest_blockscan_wr_half),
      .ingest_blockscan_wr_row    (ingest_blockscan_wr_row),
      .ingest_blockscan_wr_col    (ingest_blockscan_wr_col),
      .ingest_blockscan_wr_pix    (ingest_blockscan_wr_pix),
      .ingest_blockscan_slice_done(ingest_blockscan_slice_done),
      .ingest_blockscan_slice_half(ingest_blockscan_slice_half),
      .blockscan_ingest_col_free  (blockscan_ingest_col_free),
      .seq_core_rec               (seq_core_rec),
      .seq_blockscan_flush        (seq_ingest_flush),
      .blockscan_mode_line_valid  (blockscan_mode_line_valid),
      .blockscan_mode_line        (blockscan_mode_line),
      .blockscan_mode_line_zeroed (blockscan_mode_line_zeroed),
      .blockscan_mon_evt          (blockscan_mon_evt),
      .blockscan_mon_log          (blockscan_mon_log)
  );

  // ==========================================================================
  // Plans
  // ==========================================================================
  typedef enum int {
    ROW_GOOD,
    ROW_BAD_CRC,
    ROW_SHORT,
    ROW_LONG,
    ROW_BAD_INDEX,
    ROW_NO_END     // beats without a row end, last row sent
  } row_kind_e;

  typedef enum int {
    END_TRAILER,
    END_MISMATCH,
    END_HEADER,    // closed by the next frame's header
    END_IDLE,      // closed by the idle timeout
    END_FLUSH      // abandoned and flushed
  } end_kind_e;

  typedef struct {
    row_kind_e kind;
    int        beats;
  } row_plan_t;

  typedef struct {
    int slice;
    int line;
    int column;
    int bits;
  } ecc_plan_t;

  typedef struct {
    logic [S_USER_W-1:0] kind;
    logic [S_DATA_W-1:0] data;
    int                  idle_before;
    bit                  has_cfg;
    hdr_cfg_t            cfg;
  } beat_t;

  typedef struct {
    line_t line;
    logic  zeroed;
  } line_expect_t;

  class Frame;
    int unsigned number;
    logic [47:0] timestamp;
    hdr_cfg_t cfg;
    int width;
    int height;
    int junk_before;
    row_plan_t rows[$];
    end_kind_e ending;
    int unsigned trailer_number;
    ecc_plan_t ecc[$];
    logic [15:0] pix[];  // [(row * MaxBeats + beat) * 8 + pixel]
    frame_causes_t causes;
    logic [TAG_W-1:0] tag;
    int idle_row;  // row preceded by idle_row_gap cycles without a beat
    int idle_row_gap;
    int idle_extra;  // idle cycles past the timeout at END_IDLE
  endclass

  // ==========================================================================
  // Reference functions
  // ==========================================================================
  // Compander of the specification table, with its divisions
  function automatic logic [IDX_W-1:0] ref_compand(input int pixel);
    if (pixel > 4095) pixel = 4095;
    if (pixel < 256) return IDX_W'(pixel);
    if (pixel < 512) return IDX_W'(256 + (pixel - 256) / 2);
    if (pixel < 1024) return IDX_W'(384 + (pixel - 512) / 4);
    if (pixel < 2048) return IDX_W'(512 + (pixel - 1024) / 8);
    return IDX_W'(640 + (pixel - 2048) / 16);
  endfunction

  // CRC-32 one bit at a time, bytes least significant first
  function automatic logic [31:0] ref_crc_beat(input logic [31:0] crc, input logic [127:0] data);
    for (int byte_index = 0; byte_index < 16; byte_index++) begin
      crc ^= 32'(data[8*byte_index+:8]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] ref_crc_text(input string text);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < text.len(); index++) begin
      crc ^= 32'(text[index]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // ==========================================================================
  // Clock, reset, cycle count
  // ==========================================================================
  int unsigned cycle;
  int          edges_after_release;
  int          errors;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) edges_after_release <= edges_after_release + 1;
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // ==========================================================================
  // Expectations
  // ==========================================================================
  slice_evt_t   exp_events    [       $];
  log_req_t     exp_ingest_log[       $];
  log_req_t     exp_lb_log    [       $];
  line_expect_t exp_lines     [int unsigned];
  Frame         hdr_frames    [       $];
  Frame         tag_frame     [NUM_TAGS];

  int exp_row_crc, exp_row_length, exp_row_index, exp_missing_rows, exp_gaps, exp_truncated;
  int exp_mismatches, exp_dropped, exp_saturated, exp_frames_in, exp_lb_corrected;
  int exp_lb_uncorrectable;
  int got_row_crc, got_row_length, got_row_index, got_missing_rows, got_gaps, got_truncated;
  int got_mismatches, got_dropped, got_saturated, got_frames_in, got_lb_corrected;
  int got_lb_uncorrectable, got_in_stall, got_tmr_error, seen_stall;
  int tag_stall_cycles, queue_full_cycles, column_stall_cycles;
  int lines_checked, blocks_issued, logs_checked, events_checked;
  // truncation pulses to the sequencer, each ahead of its frame's end event
  int trunc_pulse_tags[$];
  int got_trunc_pulses;
  int matched_trunc_pulses;
  int flushed_trunc_pulses;
  // queue events dropped while a restart holds the input
  int dropped_events;
  int unsigned last_accept_cycle;

  // Model state of the stream, in sending order
  int unsigned next_number;
  int          exp_half;
  int          exp_tag;
  bit          exp_first_reset;
  bit          exp_first_flush;
  int          last_width;
  int          last_height;
  int unsigned last_number;
  int          pending_idle;
  end_kind_e   last_ending;

  function automatic log_req_t make_log(input logic [7:0] code, input logic [23:0] detail);
    log_req_t entry;
    entry.valid  = 1'b1;
    entry.code   = code;
    entry.detail = detail;
    return entry;
  endfunction

  function automatic slice_evt_t make_evt(input slice_evt_kind_e kind, input logic [TAG_W-1:0] tag,
                                          input int slice, input bit present, input int half,
                                          input logic [7:0] bad_rows, input bit truncated);
    slice_evt_t evt;
    evt           = '0;
    evt.kind      = kind;
    evt.tag       = tag;
    evt.slice     = BCOORD_W'(slice);
    evt.present   = present;
    evt.half      = half[0];
    evt.bad_rows  = bad_rows;
    evt.truncated = truncated;
    return evt;
  endfunction

  // ==========================================================================
  // Source
  // ==========================================================================
  beat_t source_beats[$];
  bit    accept_pending;
  bit    source_presenting;

  always @(negedge clk) accept_pending = s_axis_tvalid && s_axis_tready;

  initial begin : source
    s_axis_tvalid     = 1'b0;
    s_axis_tdata      = '0;
    s_axis_tuser      = '0;
    s_axis_tlast      = 1'b0;
    source_presenting = 1'b0;
    // The first beat is offered from time zero to test the closed port
    #1;
    forever begin
      if (source_presenting && accept_pending) begin
        void'(source_beats.pop_front());
        source_presenting = 1'b0;
      end
      if (!source_presenting && source_beats.size() > 0) begin
        if (source_beats[0].idle_before > 0) begin
          source_beats[0].idle_before--;
        end else begin
          source_presenting = 1'b1;
        end
      end
      if (source_presenting) begin
        s_axis_tvalid = 1'b1;
        s_axis_tdata  = source_beats[0].data;
        s_axis_tuser  = source_beats[0].kind;
        s_axis_tlast  = source_beats[0].kind == BEAT_TRAILER;
        if (source_beats[0].has_cfg) wstore_ingest_hdr_cfg = source_beats[0].cfg;
      end else begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = {4{$urandom()}};
        s_axis_tuser  = 2'($urandom());
      end
      tick();
    end
  end

  function automatic int random_gap(input int gap_max);
    if (gap_max == 0 || $urandom_range(3) != 0) return 0;
    return $urandom_range(gap_max);
  endfunction

  function automatic void push_beat(input logic [1:0] kind, input logic [127:0] data,
                                    input int gap_max);
    beat_t beat;
    beat.kind        = kind;
    beat.data        = data;
    beat.idle_before = (pending_idle > 0) ? pending_idle : random_gap(gap_max);
    beat.has_cfg     = 1'b0;
    beat.cfg         = '0;
    pending_idle     = 0;
    source_beats.push_back(beat);
  endfunction

  // ==========================================================================
  // Frame construction
  // ==========================================================================
  function automatic logic [15:0] random_container();
    case ($urandom_range(
        9
    ))
      0, 1, 2: return 16'($urandom_range(4095));
      3, 4:    return 16'($urandom_range(300));
      5:       return 16'($urandom_range(8) + (256 << $urandom_range(3)) - 4);
      6:       return 16'(4095 - $urandom_range(20));
      7:       return 16'($urandom_range(65535, 4096));
      default: return 16'($urandom_range(2100));
    endcase
  endfunction

  function automatic Frame new_frame(input int width, input int height, input int number_step = 1);
    Frame frame;
    frame                      = new();
    frame.number               = next_number + number_step - 1;
    next_number                = frame.number + 1;
    frame.timestamp            = {16'($urandom()), 32'($urandom())};
    frame.width                = width;
    frame.height               = height;
    frame.cfg                  = '0;
    frame.cfg.cfg.roi_w_blocks = BCOUNT_W'(width);
    frame.cfg.cfg.roi_h_blocks = BCOUNT_W'(height);
    frame.cfg.cfg.e            = E_W'($urandom());
    frame.cfg.cfg.rc_thresh    = 84'({3{$urandom()}});
    frame.cfg.bank             = 1'($urandom());
    frame.cfg.set_id           = SET_ID_W'($urandom());
    frame.junk_before          = 0;
    frame.ending               = END_TRAILER;
    frame.trailer_number       = frame.number;
    frame.idle_row             = -1;
    frame.idle_row_gap         = 0;
    frame.idle_extra           = 20;
    for (int row = 0; row < 8 * height; row++) frame.rows.push_back('{ROW_GOOD, width});
    return frame;
  endfunction

  // Out of line, because Verilator splits the test process between inlined
  // copies and then reads one copy's frame handle before it is set.
  function automatic void set_row(input Frame frame, input int row, input row_kind_e kind,
                                  input int beats = -1);
    /* verilator no_inline_task */
    if (beats < 0) beats = frame.width;
    while (frame.rows.size() <= row) frame.rows.push_back('{ROW_GOOD, frame.width});
    frame.rows[row] = '{kind, beats};
  endfunction

  function automatic void cut_rows(input Frame frame, input int count);
    while (frame.rows.size() > count) void'(frame.rows.pop_back());
  endfunction

  // Beats, pixels and every expectation of one frame, in the order of sending
  function automatic void send_frame(input Frame frame, input int gap_max = 0);
    int           rows_total;
    int           frame_rows;
    int           completed;
    bit           started       [32];
    logic [  7:0] mask          [32];
    logic [ 31:0] crc;
    logic [127:0] data;
    int           written_beats;
    bit           partial;

    rows_total = frame.rows.size();
    frame_rows = 8 * frame.height;
    frame.pix  = new[rows_total * MaxBeats * 8];
    foreach (frame.pix[index]) frame.pix[index] = random_container();
    foreach (started[index]) begin
      started[index] = 1'b0;
      mask[index]    = '0;
    end

    // Out-of-frame beats, only where the previous frame is closed
    if (last_ending == END_HEADER) frame.junk_before = 0;
    last_ending = frame.ending;
    for (int junk = 0; junk < frame.junk_before; junk++) begin
      case ($urandom_range(
          2
      ))
        0:       push_beat(BEAT_DATA, {4{$urandom()}}, gap_max);
        1:       push_beat(BEAT_ROW_END, {4{$urandom()}}, gap_max);
        default: push_beat(BEAT_TRAILER, {4{$urandom()}}, gap_max);
      endcase
      exp_dropped++;
    end

    // Header and descriptor causes
    frame.causes.reset = exp_first_reset;
    frame.causes.restart = exp_first_flush;
    frame.causes.roi_change = !(exp_first_reset || exp_first_flush)
                              && (frame.width != last_width || frame.height != last_height);
    frame.causes.gap = !(exp_first_reset || exp_first_flush) && (frame.number != last_number + 1);
    exp_first_reset = 1'b0;
    exp_first_flush = 1'b0;
    last_width = frame.width;
    last_height = frame.height;
    last_number = frame.number;
    frame.tag = TAG_W'(exp_tag);
    exp_tag = (exp_tag + 1) % NUM_TAGS;
    push_beat(BEAT_HEADER, {48'($urandom()), frame.timestamp, frame.number}, gap_max);
    source_beats[$].has_cfg = 1'b1;
    source_beats[$].cfg     = frame.cfg;
    hdr_frames.push_back(frame);
    exp_frames_in++;
    exp_events.push_back(make_evt(EVT_FRAME_START, frame.tag, 0, 0, 0, 0, 0));
    if (frame.causes.gap) begin
      exp_gaps++;
      exp_ingest_log.push_back(make_log(LOG_FRAME_GAP, frame.number[23:0]));
    end

    // Rows
    completed = 0;
    partial   = 1'b0;
    foreach (frame.rows[row]) begin
      row_plan_t plan;
      plan = frame.rows[row];
      crc  = 32'hFFFF_FFFF;
      if (row == frame.idle_row) pending_idle = frame.idle_row_gap;
      for (int beat = 0; beat < plan.beats; beat++) begin
        for (int pixel = 0; pixel < 8; pixel++) begin
          data[16*pixel+:16] = frame.pix[(row*MaxBeats+beat)*8+pixel];
        end
        crc = ref_crc_beat(crc, data);
        push_beat(BEAT_DATA, data, gap_max);
      end
      if (plan.kind != ROW_NO_END) begin
        data        = {4{$urandom()}};
        data[7:0]   = (plan.kind == ROW_BAD_INDEX) ? 8'(row + $urandom_range(1, 255)) : 8'(row);
        data[63:32] = (plan.kind == ROW_BAD_CRC) ? ~crc ^ (32'd1 << $urandom_range(31)) : ~crc;
        push_beat(BEAT_ROW_END, data, gap_max);
      end

      if (completed == frame_rows) begin
        // past the last row: every beat dropped
        exp_dropped += plan.beats + ((plan.kind != ROW_NO_END) ? 1 : 0);
      end else begin
        written_beats = (plan.beats < frame.width) ? plan.beats : frame.width;
        exp_dropped += plan.beats - written_beats;
        for (int beat = 0; beat < written_beats; beat++) begin
          for (int pixel = 0; pixel < 8; pixel++) begin
            if (frame.pix[(row*MaxBeats+beat)*8+pixel] > 16'd4095) exp_saturated++;
          end
        end
        if (plan.kind == ROW_NO_END) begin
          if (plan.beats > 0) begin
            started[completed/8] = 1'b1;
            partial              = 1'b1;
          end
        end else begin
          started[completed/8] = 1'b1;
          if (plan.beats != frame.width) begin
            exp_row_length++;
            exp_ingest_log.push_back(make_log(LOG_ROW_LENGTH, {16'(plan.beats), 8'(completed)}));
            mask[completed/8][completed%8] = 1'b1;
          end else if (plan.kind == ROW_BAD_INDEX) begin
            exp_row_index++;
            exp_ingest_log.push_back(make_log(LOG_ROW_INDEX, {8'd0, data[7:0], 8'(completed)}));
            mask[completed/8][completed%8] = 1'b1;
          end else if (plan.kind == ROW_BAD_CRC) begin
            exp_row_crc++;
            exp_ingest_log.push_back(make_log(LOG_ROW_CRC, 24'(completed)));
            mask[completed/8][completed%8] = 1'b1;
          end
          completed++;
          if (completed % 8 == 0) begin
            // slice completed by its last row
            exp_events.push_back(
                make_evt(
                EVT_SLICE, frame.tag, completed / 8 - 1, 1, exp_half, mask[completed/8-1], 0));
            exp_half ^= 1;
          end
        end
      end
    end

    // Ending
    case (frame.ending)
      END_TRAILER, END_MISMATCH: begin
        push_beat(BEAT_TRAILER, {96'($urandom()), 32'(frame.trailer_number)}, gap_max);
        if (frame.trailer_number != frame.number) begin
          exp_mismatches++;
          exp_ingest_log.push_back(make_log(LOG_TRAILER_MISMATCH, frame.trailer_number[23:0]));
        end
      end
      END_IDLE: pending_idle = IdleTimeout + frame.idle_extra;
      default:  ;
    endcase

    if (frame.ending != END_FLUSH) begin
      for (int slice = completed / 8; slice < frame.height; slice++) begin
        if (started[slice]) begin
          exp_missing_rows += 8 - completed % 8;
          mask[slice] |= 8'hFF << (completed % 8);
          exp_events.push_back(make_evt(EVT_SLICE, frame.tag, slice, 1, exp_half, mask[slice], 0));
          exp_half ^= 1;
        end else begin
          exp_events.push_back(make_evt(EVT_SLICE, frame.tag, slice, 0, 0, 0, 0));
        end
      end
      exp_events.push_back(make_evt(EVT_FRAME_END, frame.tag, 0, 0, 0, 0, completed < frame_rows));
      if (completed < frame_rows) begin
        exp_truncated++;
        exp_ingest_log.push_back(make_log(
                                 LOG_TRUNCATED,
                                 {
                                   12'd0,
                                   (frame.ending == END_HEADER) ? TRUNC_HEADER :
             (frame.ending == END_IDLE) ? TRUNC_IDLE : TRUNC_TRAILER,
                                   9'(completed)
                                 }
                                 ));
      end
    end
  endfunction

  // ==========================================================================
  // Sequencer model
  // ==========================================================================
  bit          seq_pause;
  bit          seq_busy;
  int          seq_gap_max;
  int          tag_release_max;
  logic        seq_take;
  bit          tag_set_pending  [NUM_TAGS];
  int unsigned tag_release_cycle[NUM_TAGS];
  bit          tag_release_armed[NUM_TAGS];

  // The sequencer drops every queue event while it holds the input for a restart
  assign seq_ingest_evt_ready = seq_take || seq_ingest_hold;

  // Tag bookkeeping: busy from the header until a while after the frame end
  initial begin : tags
    seq_ingest_tag_busy = '0;
    foreach (tag_set_pending[tag]) begin
      tag_set_pending[tag]   = 1'b0;
      tag_release_armed[tag] = 1'b0;
    end
    forever begin
      tick();
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (tag_set_pending[tag]) begin
          seq_ingest_tag_busy[tag] = 1'b1;
          tag_set_pending[tag]     = 1'b0;
        end else if (tag_release_armed[tag] && cycle >= tag_release_cycle[tag]) begin
          seq_ingest_tag_busy[tag] = 1'b0;
          tag_release_armed[tag]   = 1'b0;
        end
      end
    end
  end

  task automatic issue_record(input rec_t rec);
    while (cycle % SLOT_CYCLES != 0) tick();
    seq_core_rec       = rec;
    seq_core_rec.valid = 1'b1;
    tick();
    seq_core_rec = '0;
  endtask

  // One block: deposit planned upsets, issue the record, expect its lines
  task automatic issue_block(input Frame frame, input slice_evt_t evt, input int column);
    rec_t                     rec;
    int                       row;
    int                       flips;
    logic         [      7:0] zero_mask;
    line_expect_t             expect_line[8];
    int unsigned              address;
    logic         [WordW-1:0] flip_mask;
    int                       bit_index;

    zero_mask = '0;
    for (int line = 0; line < 8; line++) begin
      row = 8 * evt.slice + line;
      expect_line[line].zeroed = 1'b0;
      for (int pixel = 0; pixel < 8; pixel++) begin
        expect_line[line].line[pixel] = evt.bad_rows[line] ? '0 :
            ref_compand(int'(frame.pix[(row*MaxBeats+column)*8+pixel]));
      end
      flips = 0;
      foreach (frame.ecc[index]) begin
        if (frame.ecc[index].slice == int'(evt.slice) && frame.ecc[index].line == line
            && frame.ecc[index].column == column) begin
          flips = frame.ecc[index].bits;
        end
      end
      if (flips > 0 && !evt.bad_rows[line]) begin
        address   = 32'({evt.half, 3'(line), 5'(column)});
        flip_mask = '0;
        while ($countones(
            flip_mask
        ) < flips) begin
          bit_index = $urandom_range(WordW - 1);
          flip_mask[bit_index] = 1'b1;
        end
        u_blockscan.u_lb_ram.mem[address] = u_blockscan.u_lb_ram.mem[address] ^ flip_mask;
        if (RAD_HARD && flips == 1) begin
          exp_lb_corrected++;
        end else begin
          exp_lb_uncorrectable++;
          expect_line[line].line   = '0;
          expect_line[line].zeroed = 1'b1;
          zero_mask[line]          = 1'b1;
        end
      end
    end
    if (zero_mask != '0) begin
      exp_lb_log.push_back(make_log(LOG_LB_UNCORR, {6'd0, zero_mask, 5'(column), evt.slice}));
    end

    rec          = '0;
    rec.kind     = REC_BLOCK;
    rec.tag      = evt.tag;
    rec.brow     = evt.slice;
    rec.bcol     = BCOORD_W'(column);
    rec.half     = evt.half;
    rec.first    = column == 0;
    rec.last     = column == frame.width - 1;
    rec.bad_rows = evt.bad_rows;
    while (cycle % SLOT_CYCLES != 0) tick();
    for (int line = 0; line < 8; line++) begin
      exp_lines[cycle+LAT_READ+line] = expect_line[line];
    end
    blocks_issued++;
    issue_record(rec);
  endtask

  // Block closing an aborted frame: read nothing, report nothing
  task automatic issue_abort_block(input int half, input int column, input logic [7:0] bad_rows,
                                   input int flip_line);
    rec_t                     rec;
    int unsigned              address;
    logic         [WordW-1:0] flip_mask;
    line_expect_t             zero_line;

    address = 32'({half[0], 3'(flip_line), 5'(column)});
    flip_mask = '0;
    flip_mask[$urandom_range(WordW-1, LINE_W)] = 1'b1;
    if (RAD_HARD) flip_mask[$urandom_range(LINE_W-1)] = 1'b1;
    u_blockscan.u_lb_ram.mem[address] = u_blockscan.u_lb_ram.mem[address] ^ flip_mask;

    rec                               = '0;
    rec.kind                          = REC_BLOCK;
    rec.half                          = half[0];
    rec.bcol                          = BCOORD_W'(column);
    rec.bad_rows                      = bad_rows;
    rec.abort_skip                    = 1'b1;
    rec.ecc_ignore                    = 1'b1;
    zero_line.line                    = '0;
    zero_line.zeroed                  = 1'b0;
    while (cycle % SLOT_CYCLES != 0) tick();
    for (int line = 0; line < 8; line++) exp_lines[cycle+LAT_READ+line] = zero_line;
    blocks_issued++;
    issue_record(rec);
  endtask

  // Compare an event with the next one expected
  task automatic check_event(input slice_evt_t evt, output bit expected_any);
    slice_evt_t expected;

    expected_any = exp_events.size() != 0;
    if (!expected_any) begin
      fail($sformatf("unexpected event %p", evt));
      return;
    end
    expected = exp_events.pop_front();
    events_checked++;
    if (evt.kind == EVT_FRAME_END && evt.truncated) begin
      if (trunc_pulse_tags.size() == 0) begin
        fail($sformatf("truncated end of tag %0d without a truncation pulse", evt.tag));
      end else begin
        if (trunc_pulse_tags[0] != int'(evt.tag)) begin
          fail($sformatf("truncated end of tag %0d after a pulse for another tag", evt.tag));
        end
        trunc_pulse_tags.delete(0);
        matched_trunc_pulses++;
      end
    end
    if (evt.kind != expected.kind || evt.tag != expected.tag
        || (evt.kind == EVT_SLICE && (evt.slice != expected.slice || evt.present != expected.present))
        || (evt.kind == EVT_SLICE && evt.present
            && (evt.half != expected.half || evt.bad_rows != expected.bad_rows))
        || (evt.kind == EVT_FRAME_END && evt.truncated != expected.truncated)) begin
      fail($sformatf("event %p, expected %p", evt, expected));
    end
  endtask

  task automatic handle_event(input slice_evt_t evt);
    Frame frame;
    rec_t rec;
    bit   expected_any;

    check_event(evt, expected_any);
    if (!expected_any) return;

    frame    = tag_frame[evt.tag];
    if (frame == null) begin
      fail($sformatf("event for tag %0d, which has no frame", evt.tag));
      $display("FAIL %s", Name);
      $fatal(1, "no frame to issue records for");
    end
    rec      = '0;
    rec.tag  = evt.tag;
    rec.brow = evt.slice;
    case (evt.kind)
      EVT_FRAME_START: begin
        rec.kind = REC_FRAME_START;
        issue_record(rec);
      end
      EVT_SLICE: begin
        if (evt.present) begin
          for (int column = 0; column < frame.width; column++) issue_block(frame, evt, column);
        end else begin
          rec.kind = REC_MISSING;
          issue_record(rec);
        end
      end
      default: begin
        rec.kind      = REC_FRAME_END;
        rec.truncated = evt.truncated;
        issue_record(rec);
        tag_release_cycle[evt.tag] = cycle +
            ((tag_release_max > 0) ? $urandom_range(tag_release_max) : 0);
        tag_release_armed[evt.tag] = 1'b1;
      end
    endcase
  endtask

  initial begin : sequencer
    slice_evt_t evt;
    seq_take     = 1'b0;
    seq_core_rec = '0;
    seq_busy     = 1'b0;
    forever begin
      tick();
      if (!seq_pause && ingest_seq_evt_valid) begin
        seq_busy = 1'b1;
        if (seq_gap_max > 0 && $urandom_range(3) == 0) begin
          repeat ($urandom_range(seq_gap_max)) tick();
        end
        evt      = ingest_seq_evt;
        seq_take = 1'b1;
        tick();
        seq_take = 1'b0;
        handle_event(evt);
        seq_busy = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  bit stall_window;

  always @(negedge clk) begin
    // closed port
    if (!rst_n || edges_after_release < 3) begin
      if (s_axis_tready) fail("tready high while the port is closed");
    end else if (edges_after_release == 3 && !s_axis_tready) begin
      fail("tready low after edge 3 with an out-of-frame beat offered");
    end

    if (rst_sync_n) begin
      // header descriptor
      if (ingest_seq_desc_valid) begin
        Frame frame;
        if (hdr_frames.size() == 0) begin
          fail("descriptor without a header sent");
        end else begin
          frame = hdr_frames.pop_front();
          if (ingest_seq_desc_tag != frame.tag) begin
            fail($sformatf("header tag %0d, expected %0d", ingest_seq_desc_tag, frame.tag));
          end
          if (seq_ingest_tag_busy[ingest_seq_desc_tag]) fail("header accepted on a busy tag");
          if (ingest_seq_desc.frame_number != frame.number
              || ingest_seq_desc.timestamp != frame.timestamp
              || ingest_seq_desc.hdr != frame.cfg || ingest_seq_desc.causes != frame.causes) begin
            fail($sformatf(
                 "descriptor %p, expected number %0d causes %b",
                 ingest_seq_desc,
                 frame.number,
                 frame.causes
                 ));
          end
          if (!ingest_wstore_hdr_accept) fail("header accept missing");
          tag_frame[ingest_seq_desc_tag]       = frame;
          tag_set_pending[ingest_seq_desc_tag] = 1'b1;
        end
      end

      // lines to the mode unit
      if (exp_lines.exists(cycle)) begin
        if (!blockscan_mode_line_valid) begin
          fail("line valid missing");
        end else if (blockscan_mode_line != exp_lines[cycle].line
                     || blockscan_mode_line_zeroed != exp_lines[cycle].zeroed) begin
          fail($sformatf(
               "line %h zeroed %b, expected %h zeroed %b",
               blockscan_mode_line,
               blockscan_mode_line_zeroed,
               exp_lines[cycle].line,
               exp_lines[cycle].zeroed
               ));
        end
        lines_checked++;
        exp_lines.delete(cycle);
      end else if (blockscan_mode_line_valid) begin
        fail("line valid without a block");
      end

      // counters
      got_row_crc += int'(ingest_mon_evt.row_crc_error);
      got_row_length += int'(ingest_mon_evt.row_length_error);
      got_row_index += int'(ingest_mon_evt.row_index_error);
      got_missing_rows += int'(ingest_mon_evt.missing_rows);
      got_gaps += int'(ingest_mon_evt.frame_gap);
      got_truncated += int'(ingest_mon_evt.truncated);
      if (ingest_seq_trunc_valid) begin
        got_trunc_pulses++;
        trunc_pulse_tags.push_back(int'(ingest_seq_trunc_tag));
      end
      if (s_axis_tvalid && s_axis_tready) last_accept_cycle = cycle;

      // Events dropped by a restart are checked in order. The head in the
      // flush cycle is discarded with its frame and is not checked.
      if (seq_ingest_hold && !seq_ingest_flush && ingest_seq_evt_valid) begin
        bit expected_any;
        check_event(ingest_seq_evt, expected_any);
        dropped_events++;
      end
      got_mismatches += int'(ingest_mon_evt.trailer_mismatch);
      got_dropped += int'(ingest_mon_evt.dropped_beat);
      got_saturated += int'(ingest_mon_evt.saturated_pixels);
      got_frames_in += int'(ingest_mon_evt.frame_in);
      got_in_stall += int'(ingest_mon_evt.in_stall);
      got_tmr_error += int'(ingest_mon_evt.tmr_error) + int'(blockscan_mon_evt.tmr_error);
      got_lb_corrected += int'(blockscan_mon_evt.lb_corrected);
      got_lb_uncorrectable += int'(blockscan_mon_evt.lb_uncorrectable);
      if (s_axis_tvalid && !s_axis_tready && stall_window) seen_stall++;
      if (s_axis_tvalid && !s_axis_tready && !seq_ingest_hold) begin
        if (s_axis_tuser == BEAT_HEADER && !ingest_wstore_frame_open && hdr_frames.size() > 0
            && seq_ingest_tag_busy[hdr_frames[0].tag]) begin
          tag_stall_cycles++;
        end
        if (s_axis_tuser == BEAT_DATA && ingest_wstore_frame_open) column_stall_cycles++;
      end
      if (int'(u_ingest.queue_parse_count) == SLICE_QUEUE) queue_full_cycles++;

      // logs
      if (ingest_mon_log.valid) begin
        if (exp_ingest_log.size() == 0) begin
          fail($sformatf("unexpected log %h %h", ingest_mon_log.code, ingest_mon_log.detail));
        end else begin
          log_req_t expected;
          expected = exp_ingest_log.pop_front();
          if (ingest_mon_log != expected) begin
            fail($sformatf(
                 "log %h %h, expected %h %h",
                 ingest_mon_log.code,
                 ingest_mon_log.detail,
                 expected.code,
                 expected.detail
                 ));
          end
          logs_checked++;
        end
      end
      if (blockscan_mon_log.valid) begin
        if (exp_lb_log.size() == 0) begin
          fail($sformatf(
               "unexpected line-buffer log %h %h", blockscan_mon_log.code, blockscan_mon_log.detail
               ));
        end else begin
          log_req_t expected;
          expected = exp_lb_log.pop_front();
          if (blockscan_mon_log != expected) begin
            fail($sformatf(
                 "line-buffer log %h %h, expected %h %h",
                 blockscan_mon_log.code,
                 blockscan_mon_log.detail,
                 expected.code,
                 expected.detail
                 ));
          end
          logs_checked++;
        end
      end
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic wait_quiet(input int limit = 0);
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 40) begin
      tick();
      waited++;
      if (limit > 0 && waited > limit) begin
        fail($sformatf(
             "not quiet after %0d cycles, %0d events and %0d lines still expected",
             limit,
             exp_events.size(),
             exp_lines.size()
             ));
        exp_events.delete();
        exp_lines.delete();
        return;
      end
      if (source_beats.size() == 0 && !seq_busy && !ingest_seq_evt_valid && exp_lines.size() == 0
          && exp_events.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic wait_source_empty();
    while (source_beats.size() > 0) tick();
    repeat (4) tick();
  endtask

  task automatic check_totals(input string step);
    if (got_row_crc != exp_row_crc || got_row_length != exp_row_length
        || got_row_index != exp_row_index || got_missing_rows != exp_missing_rows
        || got_gaps != exp_gaps || got_truncated != exp_truncated
        || got_mismatches != exp_mismatches || got_dropped != exp_dropped
        || got_saturated != exp_saturated || got_frames_in != exp_frames_in
        || got_lb_corrected != exp_lb_corrected || got_lb_uncorrectable != exp_lb_uncorrectable) begin
      fail($sformatf(
           {
             "%s: counters crc %0d/%0d length %0d/%0d index %0d/%0d missing %0d/%0d ",
             "gap %0d/%0d truncated %0d/%0d mismatch %0d/%0d dropped %0d/%0d ",
             "saturated %0d/%0d frames %0d/%0d corrected %0d/%0d uncorrectable %0d/%0d"
           },
           step,
           got_row_crc,
           exp_row_crc,
           got_row_length,
           exp_row_length,
           got_row_index,
           exp_row_index,
           got_missing_rows,
           exp_missing_rows,
           got_gaps,
           exp_gaps,
           got_truncated,
           exp_truncated,
           got_mismatches,
           exp_mismatches,
           got_dropped,
           exp_dropped,
           got_saturated,
           exp_saturated,
           got_frames_in,
           exp_frames_in,
           got_lb_corrected,
           exp_lb_corrected,
           got_lb_uncorrectable,
           exp_lb_uncorrectable
           ));
    end
    if (exp_ingest_log.size() != 0 || exp_lb_log.size() != 0) begin
      fail($sformatf(
           "%s: %0d parser and %0d line-buffer log entries missing",
           step,
           exp_ingest_log.size(),
           exp_lb_log.size()
           ));
    end
    $display("%s: %0d events, %0d blocks, %0d lines, %0d log entries checked", step,
             events_checked, blocks_issued, lines_checked, logs_checked);
  endtask

  // Truncation pulses against the truncated frames sent. The pulse of a frame
  // that a restart discards has no end event to match.
  task automatic check_trunc_pulses(input string step);
    if (got_trunc_pulses != exp_truncated
        || matched_trunc_pulses + flushed_trunc_pulses != exp_truncated) begin
      fail($sformatf(
           "%s: %0d truncation pulses, %0d matched by an end event, %0d discarded, expected %0d",
           step,
           got_trunc_pulses,
           matched_trunc_pulses,
           flushed_trunc_pulses,
           exp_truncated
           ));
    end
  endtask

  function automatic Frame random_frame();
    Frame frame;
    int   width;
    int   height;
    int   rows;
    width  = ($urandom_range(3) == 0) ? $urandom_range(32, 1) : $urandom_range(6, 1);
    height = $urandom_range(5, 1);
    frame  = new_frame(width, height, ($urandom_range(7) == 0) ? 3 : 1);
    for (int row = 0; row < 8 * height; row++) begin
      case ($urandom_range(
          24
      ))
        0: set_row(frame, row, ROW_BAD_CRC);
        1: set_row(frame, row, ROW_SHORT, $urandom_range(width - 1));
        2: set_row(frame, row, ROW_LONG, width + $urandom_range(3, 1));
        3: set_row(frame, row, ROW_BAD_INDEX);
        default: ;
      endcase
    end
    case ($urandom_range(
        7
    ))
      0: begin
        rows = $urandom_range(8 * height - 1);
        cut_rows(frame, rows);
        frame.ending = END_HEADER;
        if ($urandom_range(1) != 0) begin
          frame.rows.push_back('{ROW_NO_END, $urandom_range(width, 1)});
        end
      end
      1: begin
        cut_rows(frame, $urandom_range(8 * height - 1));
        frame.ending = END_TRAILER;
      end
      2: frame.ending = END_MISMATCH;
      3: begin
        for (int row = 0; row < 3; row++) frame.rows.push_back('{ROW_GOOD, width});
      end
      default: ;
    endcase
    frame.junk_before    = ($urandom_range(4) == 0) ? $urandom_range(3, 1) : 0;
    frame.trailer_number = (frame.ending == END_MISMATCH) ? frame.number ^ 32'h10 : frame.number;
    return frame;
  endfunction

  // ==========================================================================
  // Close followed by a restart
  // ==========================================================================
  int close_flush_cases;
  int close_flush_failed;
  int close_steps_waited;
  int close_steps_pending;

  // Queue events and truncation pulses of frames that a restart discards
  task automatic discard_frames(input int tags[$]);
    foreach (tags[index]) begin
      for (int entry = exp_events.size() - 1; entry >= 0; entry--) begin
        if (int'(exp_events[entry].tag) == tags[index]) exp_events.delete(entry);
      end
      for (int entry = trunc_pulse_tags.size() - 1; entry >= 0; entry--) begin
        if (trunc_pulse_tags[entry] == tags[index]) begin
          trunc_pulse_tags.delete(entry);
          flushed_trunc_pulses++;
        end
      end
      tag_release_cycle[tags[index]] = cycle;
      tag_release_armed[tags[index]] = 1'b1;
    end
  endtask

  // Counters and log of one case. After a mismatch the model takes the
  // counts seen, so that the next case is judged alone.
  task automatic check_case(input string name, input int base_truncated, input int base_missing);
    string differences;
    differences = "";
    if (got_truncated != exp_truncated) begin
      differences = {
        differences,
        $sformatf(
            "; truncated +%0d, expected +%0d",
            got_truncated - base_truncated,
            exp_truncated - base_truncated
        )
      };
    end
    if (got_missing_rows != exp_missing_rows) begin
      differences = {
        differences,
        $sformatf(
            "; missing rows +%0d, expected +%0d",
            got_missing_rows - base_missing,
            exp_missing_rows - base_missing
        )
      };
    end
    if (got_row_crc != exp_row_crc || got_row_length != exp_row_length
        || got_row_index != exp_row_index || got_gaps != exp_gaps
        || got_mismatches != exp_mismatches || got_dropped != exp_dropped
        || got_saturated != exp_saturated || got_frames_in != exp_frames_in
        || got_lb_corrected != exp_lb_corrected || got_lb_uncorrectable != exp_lb_uncorrectable) begin
      differences = {differences, "; another counter differs"};
    end
    foreach (exp_ingest_log[index]) begin
      differences = {
        differences,
        $sformatf("; log %h %h missing", exp_ingest_log[index].code, exp_ingest_log[index].detail)
      };
    end
    if (differences != "") fail({name, ":", differences.substr(1, differences.len() - 1)});

    got_row_crc          = exp_row_crc;
    got_row_length       = exp_row_length;
    got_row_index        = exp_row_index;
    got_missing_rows     = exp_missing_rows;
    got_gaps             = exp_gaps;
    got_truncated        = exp_truncated;
    got_mismatches       = exp_mismatches;
    got_dropped          = exp_dropped;
    got_saturated        = exp_saturated;
    got_frames_in        = exp_frames_in;
    got_lb_corrected     = exp_lb_corrected;
    got_lb_uncorrectable = exp_lb_uncorrectable;
    exp_ingest_log.delete();
    exp_lb_log.delete();
  endtask

  // A frame closed with rows missing while the sequencer takes no event,
  // then a restart whose flush comes offset cycles after the close
  // condition, offset 0 being its cycle. The input is held for lead cycles
  // up to the flush, and the queue's events are dropped meanwhile, as the
  // sequencer does. With fill_ahead a frame of missing slices fills the
  // queue before the header, otherwise the frame's own missing slices do.
  task automatic close_then_flush(input end_kind_e ending, input bit partial,
                                  input bit fill_ahead, input int offset, input int lead);
    Frame        filler;
    Frame        frame;
    Frame        next_frame;
    beat_t       closing;
    int          discarded   [$];
    int          rows;
    int          errors_before;
    int          base_truncated;
    int          base_missing;
    int unsigned accept_cycle;
    int unsigned close_cycle;
    int unsigned hold_cycle;
    int unsigned flush_cycle;
    int unsigned exp_accept_cycle;
    bit          steps_waited;
    string       name;

    errors_before  = errors;
    base_truncated = exp_truncated;
    base_missing   = exp_missing_rows;
    close_flush_cases++;
    seq_pause = 1'b1;

    // Frames
    if (fill_ahead) begin
      filler = new_frame(1, 5);
      cut_rows(filler, 0);
      send_frame(filler, 0);
      discarded.push_back(int'(filler.tag));
      frame = new_frame($urandom_range(2, 1), $urandom_range(3, 1));
      rows  = 0;
    end else begin
      frame = new_frame($urandom_range(2, 1), ($urandom_range(1) != 0) ? 32 : 24);
      rows  = 8 * $urandom_range(1);
    end
    if (partial) rows += $urandom_range(7);
    cut_rows(frame, rows);
    if (rows > 0 && $urandom_range(3) == 0) set_row(frame, $urandom_range(rows - 1), ROW_BAD_CRC);
    if (partial && (rows % 8 == 0 || $urandom_range(1) != 0)) begin
      frame.rows.push_back('{ROW_NO_END, $urandom_range(frame.width, 1)});
    end
    frame.ending = (offset == 0) ? END_FLUSH : ending;
    send_frame(frame, 0);
    discarded.push_back(int'(frame.tag));
    pending_idle = 0;

    // Trailer held back, so that it is offered in the cycle planned for it.
    // In the flush cycle it is not taken, and it is dropped after the restart.
    if (frame.ending == END_TRAILER) begin
      closing = source_beats.pop_back();
    end else begin
      closing.kind        = BEAT_TRAILER;
      closing.data        = {96'($urandom()), 32'(frame.number)};
      closing.idle_before = 0;
      closing.has_cfg     = 1'b0;
      closing.cfg         = '0;
      if (ending == END_TRAILER) exp_dropped++;
    end

    while (source_beats.size() > 0) tick();
    repeat (2) tick();
    accept_cycle = last_accept_cycle;

    // Plan. A trailer is taken only while the input is open, so at offsets 1
    // and 2 its hold is shorter than the two cycles that the sequencer gives
    // at least.
    close_cycle = accept_cycle + ((ending == END_IDLE) ? IdleTimeout : 20);
    flush_cycle = close_cycle + offset;
    if (ending == END_TRAILER && offset > 0 && lead >= offset) lead = offset - 1;
    hold_cycle = flush_cycle - lead;
    exp_accept_cycle = (ending == END_TRAILER && offset > 0) ? close_cycle : accept_cycle;
    name = $sformatf(
        "close then flush, %s, %s, %s, flush %0d after the close, hold %0d",
        ending.name(),
        partial ? "partly received slice" : "no partly received slice",
        fill_ahead ? "queue filled ahead" : "queue filled by the frame",
        offset,
        lead
    );
    if (cycle >= hold_cycle) fail({name, ": planned too late"});
    steps_waited = 1'b0;

    // Close and restart
    while (cycle < flush_cycle) begin
      if (cycle >= hold_cycle) seq_ingest_hold = 1'b1;
      if (cycle > close_cycle && !seq_ingest_hold && ingest_wstore_frame_open
          && int'(u_ingest.queue_parse_count) == SLICE_QUEUE) begin
        steps_waited = 1'b1;
      end
      if (ending != END_IDLE && cycle == close_cycle - 1) begin
        @(negedge clk);
        if (ending == END_HEADER) begin
          exp_first_flush = 1'b1;
          exp_half        = 0;
          next_frame      = new_frame(1, 1);
          send_frame(next_frame, 0);
        end else begin
          source_beats.push_back(closing);
        end
      end
      tick();
    end
    seq_ingest_hold  = 1'b1;
    seq_ingest_flush = 1'b1;
    if (offset > 0 && ingest_wstore_frame_open) close_steps_pending++;
    if (steps_waited) close_steps_waited++;
    tick();
    seq_ingest_flush = 1'b0;
    seq_ingest_hold  = 1'b0;
    if (last_accept_cycle != exp_accept_cycle) begin
      fail($sformatf(
           "%s: last beat before the flush taken in cycle %0d, expected %0d",
           name,
           last_accept_cycle,
           exp_accept_cycle
           ));
    end

    // Model after the restart
    repeat (3) tick();
    if (ending != END_HEADER) begin
      exp_half        = 0;
      exp_first_flush = 1'b1;
    end
    discard_frames(discarded);
    seq_pause = 1'b0;
    wait_quiet(4000);
    check_case(name, base_truncated, base_missing);
    if (errors != errors_before) close_flush_failed++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin : test
    Frame frame;
    int   stall_cycles;

    errors                        = 0;
    cycle                         = 0;
    got_trunc_pulses              = 0;
    close_flush_cases             = 0;
    close_flush_failed            = 0;
    close_steps_waited            = 0;
    close_steps_pending           = 0;
    matched_trunc_pulses          = 0;
    flushed_trunc_pulses          = 0;
    dropped_events                = 0;
    last_accept_cycle             = 0;
    edges_after_release           = 0;
    rst_n                         = 1'b0;
    seq_ingest_hold               = 1'b0;
    seq_ingest_flush              = 1'b0;
    seq_pause                     = 1'b0;
    seq_gap_max                   = 0;
    tag_release_max               = 0;
    stall_window                  = 1'b0;
    next_number                   = 32'h00FF_FFF0;
    exp_half                      = 0;
    exp_tag                       = 0;
    exp_first_reset               = 1'b1;
    exp_first_flush               = 1'b0;
    last_width                    = 0;
    last_height                   = 0;
    last_number                   = 0;
    pending_idle                  = 0;
    last_ending                   = END_TRAILER;
    wstore_ingest_hdr_cfg         = '0;
    wstore_misc_cfg               = '0;
    wstore_misc_cfg.idle_timeout  = IDLE_TIMEOUT_W'(IdleTimeout);
    wstore_misc_cfg.flush_timeout = 16'h0800;
    wstore_misc_cfg.wdog_limit    = 24'h01_0000;

    if (ref_crc_text("123456789") != 32'hCBF4_3926) fail("testbench CRC reference");
    if (ref_compand(
            255
        ) != 255 || ref_compand(
            256
        ) != 256 || ref_compand(
            511
        ) != 383 || ref_compand(
            1023
        ) != 511 || ref_compand(
            2048
        ) != 640 || ref_compand(
            4095
        ) != 767 || ref_compand(
            60000
        ) != 767) begin
      fail("testbench compander reference");
    end

    // Full frame with beats offered from reset on, out-of-frame beats first
    frame             = new_frame(32, 32);
    frame.junk_before = 5;
    send_frame(frame, 2);
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    seq_gap_max = 30;
    wait_quiet();
    check_totals("first frame");

    // Line-buffer upsets, then a back-to-back run without input gaps
    frame = new_frame(32, 32);
    frame.ecc.push_back('{3, 2, 5, 1});
    frame.ecc.push_back('{3, 6, 5, RAD_HARD ? 2 : 1});
    frame.ecc.push_back('{3, 0, 31, RAD_HARD ? 2 : 1});
    frame.ecc.push_back('{7, 7, 0, 1});
    frame.ecc.push_back('{31, 3, 17, RAD_HARD ? 2 : 1});
    frame.ecc.push_back('{31, 4, 17, 1});
    send_frame(frame, 0);
    wait_quiet();
    check_totals("line-buffer upsets");

    seq_gap_max  = 0;
    stall_window = 1'b1;
    for (int count = 0; count < 3; count++) begin
      send_frame(new_frame(32, 32), 0);
    end
    wait_quiet();
    stall_window = 1'b0;
    stall_cycles = seen_stall;
    if (stall_cycles != 0) fail($sformatf("%0d input stall cycles back to back", stall_cycles));
    check_totals("back to back");

    // Bad rows: CRC, short, long, index, an empty row and a slice of short rows
    seq_gap_max = 30;
    frame = new_frame(32, 32);
    set_row(frame, 9, ROW_BAD_CRC);
    set_row(frame, 10, ROW_SHORT, 29);
    set_row(frame, 11, ROW_LONG, 34);
    set_row(frame, 12, ROW_BAD_INDEX);
    set_row(frame, 40, ROW_SHORT, 0);
    set_row(frame, 41, ROW_LONG, 33);
    set_row(frame, 42, ROW_BAD_CRC, 31);
    for (int row = 160; row < 168; row++) set_row(frame, row, ROW_SHORT, 1);
    set_row(frame, 255, ROW_BAD_CRC);
    send_frame(frame, 3);
    wait_quiet();
    check_totals("bad rows");

    // Frame-number gap and ROI change, closed early by the next header
    frame = new_frame(8, 4, 2);
    cut_rows(frame, 13);
    frame.rows.push_back('{ROW_NO_END, 3});
    frame.ending = END_HEADER;
    send_frame(frame, 2);

    // Trailer mismatch and rows past the ROI height
    frame = new_frame(8, 4);
    for (int row = 0; row < 9; row++) frame.rows.push_back('{ROW_GOOD, 8});
    frame.rows.push_back('{ROW_LONG, 11});
    frame.ending         = END_MISMATCH;
    frame.trailer_number = frame.number + 7;
    send_frame(frame, 2);

    // Idle timeout in the second slice, after a gap one cycle short of it,
    // and out-of-frame beats offered in the first cycle after it expires
    frame = new_frame(8, 4);
    cut_rows(frame, 10);
    frame.idle_row     = 5;
    frame.idle_row_gap = IdleTimeout - 1;
    frame.ending       = END_IDLE;
    frame.idle_extra   = 0;
    send_frame(frame, 0);

    // Trailer after 21 rows of a full ROI
    frame = new_frame(32, 32);
    frame.junk_before = 3;
    cut_rows(frame, 21);
    send_frame(frame, 1);
    wait_quiet();
    check_totals("truncated frames");

    // Smallest ROI, and a one-block-wide ROI with bad rows
    send_frame(new_frame(1, 1), 1);
    frame = new_frame(1, 32);
    set_row(frame, 3, ROW_LONG, 2);
    set_row(frame, 17, ROW_SHORT, 0);
    set_row(frame, 100, ROW_BAD_CRC);
    send_frame(frame, 1);
    wait_quiet();
    check_totals("narrow ROI");

    // Tags held busy long after their frame ends
    tag_release_max = 400;
    for (int count = 0; count < 8; count++) begin
      frame = new_frame($urandom_range(2, 1), 1);
      if (count % 3 == 1) begin
        cut_rows(frame, 0);
        frame.ending = END_HEADER;
      end
      send_frame(frame, 0);
    end
    send_frame(new_frame(1, 1), 0);
    wait_quiet();
    repeat (450) tick();
    tag_release_max = 0;
    check_totals("tag pressure");

    // Random frames
    tag_release_max = 60;
    for (int count = 0; count < RandomFrames; count++) begin
      frame = random_frame();
      if (count % 4 == 3 && RAD_HARD) frame.ecc.push_back('{0, $urandom_range(7), 0, 1});
      send_frame(frame, 3);
    end
    send_frame(new_frame(2, 1), 0);
    wait_quiet();
    repeat (100) tick();
    tag_release_max = 0;
    check_totals("random frames");

    // Queue filled by a frame of missing slices, so the next header waits
    seq_pause = 1'b1;
    frame = new_frame(1, 6);
    cut_rows(frame, 0);
    send_frame(frame, 0);
    send_frame(new_frame(1, 1), 0);
    repeat (100) tick();
    if (int'(u_ingest.queue_parse_count) != SLICE_QUEUE || source_beats.size() == 0
        || source_beats[0].kind != BEAT_HEADER || ingest_wstore_frame_open) begin
      fail("header not held by a full queue");
    end
    seq_pause = 1'b0;
    wait_quiet();
    check_totals("queue full");

    // Restart in mid-frame with the half pointer at 1: hold, flush, then a
    // new frame that starts again in half 0
    wstore_misc_cfg.idle_timeout = '0;
    frame = new_frame(4, 3);
    cut_rows(frame, (exp_half == 0) ? 10 : 18);
    frame.ending = END_FLUSH;
    send_frame(frame, 0);
    wait_source_empty();
    wait_quiet();
    tick();
    seq_ingest_hold = 1'b1;
    tick();
    seq_ingest_flush = 1'b1;
    tick();
    seq_ingest_flush = 1'b0;
    for (int column = 0; column < 4; column++) begin
      issue_abort_block(1, column, 8'($urandom()), $urandom_range(7));
    end
    wait_quiet();
    seq_ingest_hold = 1'b0;
    if (ingest_wstore_frame_open) fail("frame still open after the flush");
    tag_release_cycle[frame.tag] = cycle;
    tag_release_armed[frame.tag] = 1'b1;
    exp_half                     = 0;
    exp_first_flush              = 1'b1;
    frame                        = new_frame(4, 2);
    set_row(frame, 2, ROW_BAD_INDEX);
    send_frame(frame, 1);
    send_frame(new_frame(4, 2), 1);
    wait_quiet();
    check_totals("restart");

    // Frames closed with rows missing by each event, then a restart at every
    // offset from the close condition
    wstore_misc_cfg.idle_timeout = IDLE_TIMEOUT_W'(IdleTimeout);
    for (int kind = 0; kind < 3; kind++) begin
      for (int variant = 0; variant < 4; variant++) begin
        for (int offset = 0; offset <= FlushOffsets; offset++) begin
          close_then_flush((kind == 0) ? END_TRAILER : (kind == 1) ? END_HEADER : END_IDLE,
                           variant[0], variant[1], offset, 2 + (3 * offset + variant + kind) % 8);
        end
      end
    end
    $display("close then flush: %0d cases, %0d failed", close_flush_cases, close_flush_failed);
    $display("close then flush: %0d with close steps held by a full queue, %0d still closing",
             close_steps_waited, close_steps_pending);
    $display("close then flush: %0d queue events dropped by the restarts", dropped_events);
    if (close_steps_waited == 0 || close_steps_pending == 0) begin
      fail("no flush met close steps held by a full queue");
    end
    check_totals("close then flush");

    if (got_in_stall == 0) fail("no input stall seen at all");
    $display("stall cycles: %0d on a busy tag, %0d on a busy column, %0d with the queue full",
             tag_stall_cycles, column_stall_cycles, queue_full_cycles);
    if (tag_stall_cycles == 0 || column_stall_cycles == 0 || queue_full_cycles == 0) begin
      fail("a stall case was never reached");
    end
    if (got_tmr_error != 0) fail($sformatf("%0d cycles with a TMR error", got_tmr_error));
    check_trunc_pulses("end of test");

    if (errors != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
