// ============================================================================
// pag_ingest_parse.sv : input beat acceptance and frame state
// ============================================================================

module pag_ingest_parse
  import pag_pkg::*;
  import pag_ingest_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic        [               2:0]                 rst_tmr_n,
    input  logic                                             port_open_q,
    // pixel input
    input  logic        [      S_DATA_W-1:0]                 s_axis_tdata,
    input  logic        [      S_USER_W-1:0]                 s_axis_tuser,
    input  logic                                             s_axis_tvalid,
    output logic                                             s_axis_tready,
    // configuration
    input  hdr_cfg_t                                         wstore_ingest_hdr_cfg,
    input  logic        [IDLE_TIMEOUT_W-1:0]                 wstore_ingest_idle_timeout,
    output logic                                             ingest_wstore_hdr_accept,
    output logic                                             ingest_wstore_frame_open,
    // sequencer
    output logic                                             ingest_seq_desc_valid,
    output logic        [         TAG_W-1:0]                 ingest_seq_desc_tag,
    output frame_desc_t                                      ingest_seq_desc,
    output logic                                             ingest_seq_trunc_valid,
    output logic        [         TAG_W-1:0]                 ingest_seq_trunc_tag,
    input  logic        [      NUM_TAGS-1:0]                 seq_ingest_tag_busy,
    input  logic                                             seq_ingest_hold,
    input  logic                                             seq_ingest_flush,
    // line buffer
    input  logic        [    NUM_HALVES-1:0][MAX_BLOCKS-1:0] blockscan_ingest_col_free,
    // second stage and slice queue
    input  logic        [   QUEUE_PTR_W-1:0]                 queue_parse_count,
    input  logic                                             row_queue_push,
    input  logic        [   FRAME_NUM_W-1:0]                 row_parse_frame_number,
    output step_t                                            parse_row_step_q,
    output close_t                                           parse_row_close_q,
    output logic                                             parse_tmr_error
);

  // ==========================================================================
  // State
  // ==========================================================================
  typedef enum logic [1:0] {
    PARSE_OUT   = 2'd0,
    PARSE_IN    = 2'd1,
    PARSE_CLOSE = 2'd2
  } parse_state_e;

  typedef struct packed {
    parse_state_e             state;
    logic [SLICE_COUNT_W-1:0] close_slice;  // next slice to report missing
  } frame_state_t;

  typedef struct packed {
    logic [POSITION_W-1:0]   position;       // rows completed
    logic [BEAT_COUNT_W-1:0] beats;          // data beats of the current row
    logic                    slice_started;  // a beat of the current slice arrived
    logic                    half;           // line-buffer half of the current slice
  } row_state_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;          // next tag to allocate
    logic                first_reset;
    logic                first_flush;
    logic [BCOUNT_W-1:0] width;        // ROI of the last header, in blocks
    logic [BCOUNT_W-1:0] height;
  } alloc_state_t;

  localparam frame_state_t FrameReset = '{state: PARSE_OUT, close_slice: '0};
  localparam row_state_t RowReset = '{position: '0, beats: '0, slice_started: 1'b0, half: 1'b0};
  localparam alloc_state_t AllocReset = '{
      tag: '0,
      first_reset: 1'b1,
      first_flush: 1'b0,
      width: '0,
      height: '0
  };

  frame_state_t                      frame_q;
  frame_state_t                      frame_d;
  logic                              frame_en;
  row_state_t                        row_q;
  row_state_t                        row_d;
  logic                              row_en;
  alloc_state_t                      alloc_q;
  alloc_state_t                      alloc_d;
  logic                              alloc_en;
  logic         [IDLE_TIMEOUT_W-1:0] idle_q;
  logic         [IDLE_TIMEOUT_W-1:0] idle_d;
  logic                              idle_en;
  logic         [               3:0] tmr_error;

  step_t                             step_d;
  logic                              step_en;
  logic         [       CAUSE_W-1:0] close_cause;
  logic                              close_truncated;

  // ==========================================================================
  // Conditions
  // ==========================================================================
  beat_kind_e                        beat_kind;
  logic                              beat_accept;
  logic                              header_accept;
  logic                              ready_for_kind;
  logic                              port_ready;
  logic         [    POSITION_W-1:0] frame_rows;
  logic                              rows_done;
  logic         [    LINE_IDX_W-1:0] line;
  logic         [ SLICE_COUNT_W-1:0] next_slice;
  logic                              beat_in_roi;
  logic                              beat_col_free;
  logic                              half_free;
  logic                              queue_space;
  logic                              tag_free;
  logic                              idle_expired;
  logic                              first_frame;
  logic                              header_gap;
  logic                              header_roi_change;
  logic         [   FRAME_NUM_W-1:0] expected_frame_number;

  assign beat_kind = beat_kind_e'(s_axis_tuser);
  assign frame_rows = {alloc_q.height, 3'b000};
  assign rows_done = row_q.position == frame_rows;
  assign line = row_q.position[LINE_IDX_W-1:0];
  assign next_slice = row_q.position[POSITION_W-1:LINE_IDX_W] + SLICE_COUNT_W'(row_q.slice_started);
  assign beat_in_roi = row_q.beats < BEAT_COUNT_W'(alloc_q.width);
  assign beat_col_free = blockscan_ingest_col_free[row_q.half][row_q.beats[BCOORD_W-1:0]];
  assign half_free = &blockscan_ingest_col_free[row_q.half];
  assign tag_free = !seq_ingest_tag_busy[alloc_q.tag];

  // The step in the second stage may push in this cycle, so it counts as taken
  assign queue_space    = (queue_parse_count + QUEUE_PTR_W'(row_queue_push)) < QUEUE_PTR_W'(SLICE_QUEUE);

  assign idle_expired   = (wstore_ingest_idle_timeout != '0)
                        && ({1'b0, idle_q} + 1'b1 >= {1'b0, wstore_ingest_idle_timeout});

  // Frame causes
  assign first_frame = alloc_q.first_reset || alloc_q.first_flush;
  assign expected_frame_number = row_parse_frame_number + FRAME_NUM_W'(1);
  assign header_gap = !first_frame && (s_axis_tdata[FRAME_NUM_W-1:0] != expected_frame_number);
  assign header_roi_change = !first_frame
      && ({wstore_ingest_hdr_cfg.cfg.roi_w_blocks, wstore_ingest_hdr_cfg.cfg.roi_h_blocks}
          != {alloc_q.width, alloc_q.height});

  // ==========================================================================
  // Ready
  // ==========================================================================
  always_comb begin
    ready_for_kind = 1'b0;
    unique case (frame_q.state)
      PARSE_OUT: begin
        ready_for_kind = (beat_kind != BEAT_HEADER) || (tag_free && queue_space);
      end
      PARSE_IN: begin
        unique case (beat_kind)
          BEAT_HEADER:  ready_for_kind = 1'b0;
          BEAT_TRAILER: ready_for_kind = !rows_done || queue_space;
          BEAT_DATA:    ready_for_kind = rows_done || !beat_in_roi || beat_col_free;
          BEAT_ROW_END: begin
            ready_for_kind = rows_done || (line != LINE_IDX_W'(BLK_DIM - 1))
                           || (queue_space && half_free);
          end
          default:      ready_for_kind = 1'b0;
        endcase
      end
      default: ready_for_kind = 1'b0;
    endcase
  end

  assign port_ready    = port_open_q && !seq_ingest_hold && !seq_ingest_flush;
  assign s_axis_tready = port_ready && ready_for_kind;
  assign beat_accept   = s_axis_tvalid && s_axis_tready;
  assign header_accept = beat_accept && (frame_q.state == PARSE_OUT) && (beat_kind == BEAT_HEADER);

  // ==========================================================================
  // Frame descriptor
  // ==========================================================================
  always_comb begin
    ingest_seq_desc                   = '0;
    ingest_seq_desc.hdr               = wstore_ingest_hdr_cfg;
    ingest_seq_desc.frame_number      = s_axis_tdata[FRAME_NUM_W-1:0];
    ingest_seq_desc.timestamp         = s_axis_tdata[FRAME_NUM_W+:TIMESTAMP_W];
    ingest_seq_desc.causes.reset      = alloc_q.first_reset;
    ingest_seq_desc.causes.restart    = alloc_q.first_flush;
    ingest_seq_desc.causes.roi_change = header_roi_change;
    ingest_seq_desc.causes.gap        = header_gap;
  end

  assign ingest_seq_desc_valid    = header_accept;
  assign ingest_seq_desc_tag      = alloc_q.tag;
  assign ingest_wstore_hdr_accept = header_accept;
  assign ingest_wstore_frame_open = frame_q.state != PARSE_OUT;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    frame_d             = frame_q;
    frame_en            = 1'b0;
    row_d               = row_q;
    row_en              = 1'b0;
    alloc_d             = alloc_q;
    alloc_en            = 1'b0;
    idle_d              = '0;
    idle_en             = idle_q != '0;
    close_cause         = '0;

    // step defaults, used by the kinds that need them
    step_d              = '0;
    step_d.data         = s_axis_tdata;
    step_d.tag          = alloc_q.tag - TAG_W'(1);
    step_d.half         = row_q.half;
    step_d.position     = row_q.position;
    step_d.beats        = row_q.beats;
    step_d.length_error = row_q.beats != BEAT_COUNT_W'(alloc_q.width);
    step_d.write        = beat_in_roi;
    step_d.column       = row_q.beats[BCOORD_W-1:0];
    step_d.slice        = frame_q.close_slice[BCOORD_W-1:0];
    step_d.gap          = header_gap;
    step_d.truncated    = !rows_done;

    unique case (frame_q.state)

      // out of frame
      PARSE_OUT: begin
        if (header_accept) begin
          step_d.kind         = STEP_HEADER;
          step_d.tag          = alloc_q.tag;
          frame_d.state       = PARSE_IN;
          frame_en            = 1'b1;
          row_d.position      = '0;
          row_d.beats         = '0;
          row_d.slice_started = 1'b0;
          row_en              = 1'b1;
          alloc_d.tag         = alloc_q.tag + TAG_W'(1);
          alloc_d.first_reset = 1'b0;
          alloc_d.first_flush = 1'b0;
          alloc_d.width       = wstore_ingest_hdr_cfg.cfg.roi_w_blocks;
          alloc_d.height      = wstore_ingest_hdr_cfg.cfg.roi_h_blocks;
          alloc_en            = 1'b1;
        end else if (beat_accept) begin
          step_d.kind = STEP_DROP;
        end
      end

      // in frame
      PARSE_IN: begin
        if (s_axis_tvalid && (beat_kind == BEAT_HEADER)) begin
          // Early header: close first, the header is taken once out of frame
          frame_d.state       = PARSE_CLOSE;
          close_cause         = TRUNC_HEADER;
          frame_d.close_slice = next_slice;
          frame_en            = 1'b1;
        end else if (beat_accept) begin
          unique case (beat_kind)
            BEAT_TRAILER: begin
              step_d.kind = STEP_TRAILER;
              frame_en    = 1'b1;
              if (rows_done) begin
                step_d.frame_end = 1'b1;
                frame_d.state    = PARSE_OUT;
              end else begin
                frame_d.state       = PARSE_CLOSE;
                close_cause         = TRUNC_TRAILER;
                frame_d.close_slice = next_slice;
              end
            end
            BEAT_DATA: begin
              if (rows_done) begin
                step_d.kind = STEP_DROP;
              end else begin
                step_d.kind         = STEP_DATA;
                row_d.beats         = (&row_q.beats) ? row_q.beats : row_q.beats + BEAT_COUNT_W'(1);
                row_d.slice_started = 1'b1;
                row_en              = 1'b1;
              end
            end
            BEAT_ROW_END: begin
              if (rows_done) begin
                step_d.kind = STEP_DROP;
              end else begin
                step_d.kind    = STEP_ROW_END;
                row_d.position = row_q.position + POSITION_W'(1);
                row_d.beats    = '0;
                row_en         = 1'b1;
                if (line == LINE_IDX_W'(BLK_DIM - 1)) begin
                  row_d.slice_started = 1'b0;
                  row_d.half          = !row_q.half;
                end else begin
                  row_d.slice_started = 1'b1;
                end
              end
            end
            default: step_d.kind = STEP_DROP;
          endcase
        end else if (!s_axis_tvalid) begin
          idle_d  = idle_q + IDLE_TIMEOUT_W'(1);
          idle_en = 1'b1;
          if (idle_expired) begin
            frame_d.state       = PARSE_CLOSE;
            close_cause         = TRUNC_IDLE;
            frame_d.close_slice = next_slice;
            frame_en            = 1'b1;
          end
        end
      end

      // closing: partly received slice, then missing slices, then the end
      PARSE_CLOSE: begin
        if (row_q.slice_started) begin
          // The earlier occupant of the half must be read before its release
          if (queue_space && half_free) begin
            step_d.kind         = STEP_PARTIAL;
            row_d.slice_started = 1'b0;
            row_d.half          = !row_q.half;
            row_en              = 1'b1;
          end
        end else if (frame_q.close_slice < alloc_q.height) begin
          if (queue_space) begin
            step_d.kind         = STEP_MISSING;
            frame_d.close_slice = frame_q.close_slice + SLICE_COUNT_W'(1);
            frame_en            = 1'b1;
          end
        end else if (queue_space) begin
          step_d.kind   = STEP_END;
          frame_d.state = PARSE_OUT;
          frame_en      = 1'b1;
        end
      end

      default: begin
        frame_d.state = PARSE_OUT;
        frame_en      = 1'b1;
      end
    endcase

    // Flush wins over everything in its cycle
    if (seq_ingest_flush) begin
      frame_d             = FrameReset;
      frame_en            = 1'b1;
      row_d               = RowReset;
      row_en              = 1'b1;
      alloc_d.first_flush = 1'b1;
      alloc_en            = 1'b1;
      idle_d              = '0;
      idle_en             = 1'b1;
      step_d.kind         = STEP_NONE;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  pag_tmr_reg #(
      .WIDTH      ($bits(frame_state_t)),
      .RESET_VALUE(FrameReset),
      .RAD_HARD   (RAD_HARD)
  ) u_frame_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (frame_en),
      .d_i    (frame_d),
      .q_o    (frame_q),
      .err_o  (tmr_error[0])
  );

  pag_tmr_reg #(
      .WIDTH      ($bits(row_state_t)),
      .RESET_VALUE(RowReset),
      .RAD_HARD   (RAD_HARD)
  ) u_row_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (row_en),
      .d_i    (row_d),
      .q_o    (row_q),
      .err_o  (tmr_error[1])
  );

  pag_tmr_reg #(
      .WIDTH      ($bits(alloc_state_t)),
      .RESET_VALUE(AllocReset),
      .RAD_HARD   (RAD_HARD)
  ) u_alloc_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (alloc_en),
      .d_i    (alloc_d),
      .q_o    (alloc_q),
      .err_o  (tmr_error[2])
  );

  pag_tmr_reg #(
      .WIDTH      (IDLE_TIMEOUT_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_idle_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (idle_en),
      .d_i    (idle_d),
      .q_o    (idle_q),
      .err_o  (tmr_error[3])
  );

  assign parse_tmr_error = |tmr_error;

  // Second stage
  assign step_en = (step_d.kind != STEP_NONE) || (parse_row_step_q.kind != STEP_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_row_step_q <= '0;
    end else if (step_en) begin
      parse_row_step_q <= step_d;
    end
  end

  // Truncation report
  // The close is counted, logged and flagged to the sequencer from here,
  // because a restart flushes the steps that would follow it. The flush
  // overrides frame_d, so a close is never made in a flush cycle.
  assign close_truncated = (frame_q.state == PARSE_IN) && (frame_d.state == PARSE_CLOSE)
      && !rows_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_row_close_q.valid <= 1'b0;
    end else begin
      parse_row_close_q.valid <= close_truncated;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_row_close_q.cause        <= '0;
      parse_row_close_q.position     <= '0;
      parse_row_close_q.missing_rows <= '0;
    end else if (close_truncated) begin
      parse_row_close_q.cause        <= close_cause;
      parse_row_close_q.position     <= row_q.position;
      parse_row_close_q.missing_rows <= row_q.slice_started ? 4'(BLK_DIM) - 4'(line) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_seq_trunc_tag <= '0;
    end else if (close_truncated) begin
      ingest_seq_trunc_tag <= alloc_q.tag - TAG_W'(1);
    end
  end

  assign ingest_seq_trunc_valid = parse_row_close_q.valid;

endmodule
