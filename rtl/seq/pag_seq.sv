// ============================================================================
// pag_seq.sv : frame and slice sequencer with restart policy
// ============================================================================

module pag_seq
  import pag_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic        [         2:0]                   rst_tmr_n,
    // frame descriptors and slice queue
    input  logic                                         ingest_seq_desc_valid,
    input  logic        [   TAG_W-1:0]                   ingest_seq_desc_tag,
    input  frame_desc_t                                  ingest_seq_desc,
    input  logic                                         ingest_seq_trunc_valid,
    input  logic        [   TAG_W-1:0]                   ingest_seq_trunc_tag,
    input  logic                                         ingest_seq_evt_valid,
    input  slice_evt_t                                   ingest_seq_evt,
    output logic                                         seq_ingest_evt_ready,
    output logic        [NUM_TAGS-1:0]                   seq_ingest_tag_busy,
    output logic                                         seq_ingest_hold,
    output logic                                         seq_ingest_flush,
    // block-slot pipeline
    output rec_t                                         seq_core_rec,
    output frame_desc_t [NUM_TAGS-1:0]                   seq_core_desc,
    input  logic                                         bcode_seq_credit,
    input  logic                                         bcode_seq_frame_done,
    input  logic        [   TAG_W-1:0]                   bcode_seq_frame_done_tag,
    input  owe_req_t                                     bcode_seq_owe,
    input  logic                                         bcode_seq_drained,
    input  logic                                         bcode_seq_idle,
    // restart and weight banks
    input  logic                                         wstore_seq_restart,
    input  logic                                         mon_seq_wdog_restart,
    output logic                                         seq_wstore_restart_busy,
    output logic        [         1:0][BANK_COUNT_W-1:0] seq_wstore_bank_count,
    // monitor
    output logic                                         seq_mon_admit,
    output seq_evt_t                                     seq_mon_evt,
    output log_req_t                                     seq_mon_log
);

  // ==========================================================================
  // State
  // ==========================================================================
  typedef enum logic [1:0] {
    ST_RUN   = 2'd0,
    ST_ABORT = 2'd1,  // closing the open frame
    ST_DRAIN = 2'd2,  // dropping queue events
    ST_FLUSH = 2'd3   // one cycle, datapath flush
  } seq_fsm_e;

  typedef struct packed {
    logic                valid;
    logic [BCOORD_W-1:0] brow;
    logic [BCOORD_W-1:0] bcol;
  } history_t;

  typedef struct packed {
    seq_fsm_e                    fsm;
    logic                        by_watchdog;
    logic                        frame_open;    // frame start issued, end not
    logic [TAG_W-1:0]            frame_tag;
    logic [NUM_TAGS-1:0]         truncated;     // closed short by the parser
    logic [BCOUNT_W-1:0]         next_slice;    // slice after the last one begun
    logic                        in_slice;      // present slice partly issued
    logic [BCOORD_W-1:0]         slice;
    logic                        half;
    logic [BLK_DIM-1:0]          bad_rows;
    logic                        slice_owed;    // owed bit when the slice began
    logic                        owe_again;     // coder report since it began
    logic                        drain_wait;    // last frame started had few rows
    logic                        sweep_wait;    // restart done, coder not yet idle
    logic [BCOORD_W-1:0]         bcol;          // next column of the slice
    logic [BCOORD_W-1:0]         refresh_next;  // R
    logic [MAX_BLOCKS-1:0]       owed;
    logic [MAX_BLOCKS-1:0]       fresh;
    history_t [HAZARD_SLOTS-1:0] history;       // [0] is the previous slot
  } seq_state_t;

  localparam logic [LINE_IDX_W-1:0] LastPhase = LINE_IDX_W'(SLOT_CYCLES - 1);
  localparam int Copies = 3;
  localparam int OutputView = Copies;

  // The state and the slot phase are written in every cycle. Each copy
  // computes its next value from its own feedback voter, so that a transient
  // in that logic reaches one copy only. The outputs come from the output
  // voter, through a fourth instance of the record logic.
  seq_state_t                                  state_q;
  seq_state_t [    Copies-1:0]                 state_copy;
  seq_state_t [    Copies-1:0]                 state_d;
  logic                                        state_error;
  logic       [LINE_IDX_W-1:0]                 phase_q;
  logic       [    Copies-1:0][LINE_IDX_W-1:0] phase_copy;
  logic       [    Copies-1:0][LINE_IDX_W-1:0] phase_d;
  logic                                        phase_error;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  for (genvar copy = 0; copy < Copies; copy++) begin : g_phase
    assign phase_d[copy] = phase_copy[copy] + 1'b1;
  end

  pag_tmr_loop #(
      .WIDTH      (LINE_IDX_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_phase (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   ({Copies{1'b1}}),
      .d_i    (phase_d),
      .state_o(phase_copy),
      .q_o    (phase_q),
      .err_o  (phase_error)
  );

  // ==========================================================================
  // Descriptors and tags
  // ==========================================================================
  logic                start_valid;
  logic [   TAG_W-1:0] start_tag;
  logic                end_valid;
  logic                discard;
  logic                sweep;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_TAGS-1:0] tag_started;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                desc_error;

  pag_seq_desc #(
      .RAD_HARD(RAD_HARD)
  ) u_desc (
      .clk                     (clk),
      .rst_tmr_n               (rst_tmr_n),
      .ingest_seq_desc_valid   (ingest_seq_desc_valid),
      .ingest_seq_desc_tag     (ingest_seq_desc_tag),
      .ingest_seq_desc         (ingest_seq_desc),
      .start_valid             (start_valid),
      .start_tag               (start_tag),
      .end_valid               (end_valid),
      .end_tag                 (start_tag),
      .bcode_seq_frame_done    (bcode_seq_frame_done),
      .bcode_seq_frame_done_tag(bcode_seq_frame_done_tag),
      .discard                 (discard),
      .sweep                   (sweep),
      .seq_core_desc           (seq_core_desc),
      .tag_busy                (seq_ingest_tag_busy),
      .tag_started             (tag_started),
      .seq_wstore_bank_count   (seq_wstore_bank_count),
      .tmr_error               (desc_error)
  );

  // ==========================================================================
  // Record and next state, one view per copy and one for the outputs
  // ==========================================================================
  logic       [BCOUNT_W-1:0]                 event_width;
  logic       [BCOUNT_W-1:0]                 event_height;
  logic                                      restart_request;
  logic                                      refresh_all;
  seq_state_t [OutputView:0]                 view_state;
  logic       [OutputView:0][LINE_IDX_W-1:0] view_phase;

  assign event_width = seq_core_desc[ingest_seq_evt.tag].hdr.cfg.roi_w_blocks;
  assign event_height = seq_core_desc[ingest_seq_evt.tag].hdr.cfg.roi_h_blocks;
  assign restart_request = wstore_seq_restart || mon_seq_wdog_restart;
  assign refresh_all     = seq_core_desc[ingest_seq_evt.tag].causes.reset
      || seq_core_desc[ingest_seq_evt.tag].causes.restart
      || seq_core_desc[ingest_seq_evt.tag].causes.roi_change;

  assign view_state = {state_q, state_copy};
  assign view_phase = {phase_q, phase_copy};

  for (genvar view = 0; view <= OutputView; view++) begin : g_view
    // A copy reads part of the record and the outputs part of the state
    /* verilator lint_off UNUSEDSIGNAL */
    seq_state_t                state;
    logic                      slot_edge;
    logic       [BCOUNT_W-1:0] open_width;
    logic       [BCOUNT_W-1:0] open_height;
    logic                      restart_active;
    rec_t                      candidate;
    logic                      candidate_valid;
    logic                      candidate_from_event;
    logic                      candidate_hazard;
    logic                      start_wait;
    logic                      issue;
    logic                      sweep_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign state          = view_state[view];

    // records are loaded at the last phase and valid at phase 0
    assign slot_edge      = (view_phase[view] == LastPhase);
    assign open_width     = seq_core_desc[state.frame_tag].hdr.cfg.roi_w_blocks;
    assign open_height    = seq_core_desc[state.frame_tag].hdr.cfg.roi_h_blocks;
    assign restart_active = (state.fsm != ST_RUN);

    always_comb begin
      candidate            = '0;
      candidate_valid      = 1'b0;
      candidate_from_event = 1'b0;

      if (state.in_slice && (state.fsm == ST_RUN || state.fsm == ST_ABORT)) begin
        // next block of the open slice, SKIP without write-back once a restart began
        candidate_valid      = 1'b1;
        candidate.kind       = REC_BLOCK;
        candidate.tag        = state.frame_tag;
        candidate.brow       = state.slice;
        candidate.bcol       = state.bcol;
        candidate.half       = state.half;
        candidate.last       = ({1'b0, state.bcol} == open_width - 1'b1);
        candidate.owed       = state.slice_owed;
        candidate.bad_rows   = state.bad_rows;
        candidate.ecc_ignore = state.fresh[state.slice] || restart_active;
        candidate.abort_skip = restart_active;
      end else if (state.fsm == ST_RUN && ingest_seq_evt_valid) begin
        candidate_valid      = 1'b1;
        candidate_from_event = 1'b1;
        candidate.tag        = ingest_seq_evt.tag;
        candidate.brow       = ingest_seq_evt.slice;
        case (ingest_seq_evt.kind)
          EVT_FRAME_START: begin
            candidate.kind = REC_FRAME_START;
            candidate.brow = '0;
          end
          EVT_SLICE: begin
            if (ingest_seq_evt.present) begin
              candidate.kind       = REC_BLOCK;
              candidate.half       = ingest_seq_evt.half;
              candidate.first      = 1'b1;
              candidate.last       = (event_width == BCOUNT_W'(1'b1));
              candidate.bad_rows   = ingest_seq_evt.bad_rows;
              candidate.ecc_ignore = state.fresh[ingest_seq_evt.slice];
            end else begin
              candidate.kind = REC_MISSING;
            end
            candidate.owed = state.owed[ingest_seq_evt.slice];
          end
          EVT_FRAME_END: begin
            candidate.kind      = REC_FRAME_END;
            candidate.brow      = '0;
            candidate.truncated = ingest_seq_evt.truncated;
          end
          default: begin
            candidate_valid = 1'b0;
          end
        endcase
      end else if (state.fsm == ST_ABORT && state.frame_open) begin
        // remaining slices of the aborted frame, then its end
        candidate_valid = 1'b1;
        candidate.tag   = state.frame_tag;
        if (state.next_slice < open_height) begin
          candidate.kind = REC_MISSING;
          candidate.brow = state.next_slice[BCOORD_W-1:0];
          candidate.owed = state.owed[state.next_slice[BCOORD_W-1:0]];
        end else begin
          candidate.kind      = REC_FRAME_END;
          candidate.aborted   = 1'b1;
          candidate.truncated = state.truncated[state.frame_tag];
        end
      end

      candidate.valid = candidate_valid;
    end

    // a block waits while the same block is in one of the HAZARD_SLOTS previous slots
    always_comb begin
      candidate_hazard = 1'b0;
      for (int slot = 0; slot < HAZARD_SLOTS; slot++) begin
        if (state.history[slot].valid && state.history[slot].brow == candidate.brow
            && state.history[slot].bcol == candidate.bcol) begin
          candidate_hazard = 1'b1;
        end
      end
    end

    // After a frame of few block rows the next frame starts only once the
    // coder has reported on every earlier record, so that a row owed for a
    // coder FIFO error is refreshed in the next frame that delivers it.
    assign start_wait = (candidate.kind == REC_FRAME_START)
        && ((state.drain_wait && !bcode_seq_drained) || state.sweep_wait);

    assign issue = slot_edge && candidate_valid && bcode_seq_credit
        && !((candidate.kind == REC_BLOCK) && candidate_hazard) && !start_wait;

    // Once the coder holds nothing issued before a restart, every frame still
    // started has lost its end record or its done pulse to an upset, and is
    // retired. The next frame start waits for this.
    assign sweep_ready = state.sweep_wait && bcode_seq_idle;

    // ------------------------------------------------------------------------
    // Next state of one copy
    // ------------------------------------------------------------------------
    if (view < OutputView) begin : g_next
      seq_state_t                next;
      logic       [BCOORD_W-1:0] refresh_row;
      logic                      clear_row;
      logic       [BCOORD_W-1:0] block_row;

      assign refresh_row = ({1'b0, state.refresh_next} >= event_height) ? '0 : state.refresh_next;

      // a slice finished by its own last block no longer owes its refresh
      assign block_row = candidate.brow;
      assign clear_row = issue && (candidate.kind == REC_BLOCK) && candidate.last
          && !candidate.abort_skip;

      always_comb begin
        next = state;

        // slot history moves at every slot edge, bubbles included
        if (slot_edge) begin
          next.history[0] = '{
              valid: issue && (candidate.kind == REC_BLOCK),
              brow: candidate.brow,
              bcol: candidate.bcol
          };
          for (int slot = 1; slot < HAZARD_SLOTS; slot++) begin
            next.history[slot] = state.history[slot-1];
          end
        end

        if (issue) begin
          unique case (candidate.kind)
            REC_FRAME_START: begin
              next.frame_open = 1'b1;
              next.frame_tag  = candidate.tag;
              next.next_slice = '0;
              next.in_slice   = 1'b0;
              next.drain_wait = (event_height < BCOUNT_W'(DRAIN_ROWS));
              if (refresh_all) begin
                next.owed  = '1;
                next.fresh = '1;
              end
              next.owed[refresh_row] = 1'b1;
              next.refresh_next = ({1'b0, refresh_row} == event_height - 1'b1) ? '0
                  : refresh_row + 1'b1;
            end
            REC_BLOCK: begin
              next.in_slice = !candidate.last;
              next.bcol     = candidate.bcol + 1'b1;
              if (candidate.first) begin
                next.slice      = candidate.brow;
                next.half       = candidate.half;
                next.bad_rows   = candidate.bad_rows;
                next.slice_owed = candidate.owed;
                next.owe_again  = 1'b0;
                next.next_slice = {1'b0, candidate.brow} + 1'b1;
              end
              if (clear_row) begin
                next.owed[block_row]  = next.owe_again;
                next.fresh[block_row] = 1'b0;
              end
            end
            REC_MISSING: begin
              next.next_slice = {1'b0, candidate.brow} + 1'b1;
            end
            REC_FRAME_END: begin
              next.frame_open = 1'b0;
              next.in_slice   = 1'b0;
            end
          endcase
        end

        // A row reported by the coder owes a refresh. A report that meets the
        // row's slice after its first block stays set past the slice's last
        // block, because that slice began before the report.
        if (bcode_seq_owe.valid) begin
          next.owed[bcode_seq_owe.brow] = 1'b1;
          if (bcode_seq_owe.brow == next.slice) begin
            next.owe_again = 1'b1;
          end
        end

        // truncation by tag, until the tag's next header
        if (ingest_seq_trunc_valid) begin
          next.truncated[ingest_seq_trunc_tag] = 1'b1;
        end
        if (ingest_seq_desc_valid) begin
          next.truncated[ingest_seq_desc_tag] = 1'b0;
        end

        if (sweep_ready) begin
          next.sweep_wait = 1'b0;
        end

        // restart sequence
        unique case (state.fsm)
          ST_RUN: begin
            if (restart_request) begin
              next.fsm         = ST_ABORT;
              next.by_watchdog = mon_seq_wdog_restart && !wstore_seq_restart;
            end
          end
          ST_ABORT: begin
            if (!state.frame_open || (issue && candidate.kind == REC_FRAME_END)) begin
              next.fsm = ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (slot_edge) next.fsm = ST_FLUSH;
          end
          ST_FLUSH: begin
            next.fsm        = ST_RUN;
            next.sweep_wait = 1'b1;
          end
        endcase
      end

      assign state_d[view] = next;
    end
  end

  pag_tmr_loop #(
      .WIDTH      ($bits(seq_state_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_state (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   ({Copies{1'b1}}),
      .d_i    (state_d),
      .state_o(state_copy),
      .q_o    (state_q),
      .err_o  (state_error)
  );

  // ==========================================================================
  // Record issue
  // ==========================================================================
  rec_t candidate;
  logic restart_active;
  logic issue;
  logic event_illegal;

  assign candidate = g_view[OutputView].candidate;
  assign restart_active = g_view[OutputView].restart_active;
  assign issue = g_view[OutputView].issue;

  // An event of no known kind is dropped, so that it cannot hold the queue.
  // Queue events are dropped from the start of a restart to its end.
  assign event_illegal = (state_q.fsm == ST_RUN) && !state_q.in_slice && ingest_seq_evt_valid
      && !(ingest_seq_evt.kind inside {EVT_FRAME_START, EVT_SLICE, EVT_FRAME_END});
  assign seq_ingest_evt_ready = restart_active
      || (issue && g_view[OutputView].candidate_from_event) || event_illegal;

  assign start_valid = issue && (candidate.kind == REC_FRAME_START);
  assign start_tag = candidate.tag;
  assign end_valid = issue && (candidate.kind == REC_FRAME_END);
  assign sweep = g_view[OutputView].sweep_ready;

  assign discard = (state_q.fsm == ST_FLUSH);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_core_rec  <= '0;
      seq_mon_admit <= 1'b0;
    end else begin
      seq_core_rec.valid <= issue;
      seq_mon_admit      <= issue;
      if (issue) begin
        seq_core_rec <= candidate;
      end
    end
  end

  assign seq_ingest_hold         = restart_active;
  assign seq_wstore_restart_busy = restart_active;
  assign seq_ingest_flush        = discard;

  logic tmr_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_error_q <= 1'b0;
    end else begin
      tmr_error_q <= state_error || phase_error || desc_error;
    end
  end

  // restart completes in the flush cycle
  always_comb begin
    seq_mon_evt              = '0;
    seq_mon_evt.restart_done = discard;
    seq_mon_evt.tmr_error    = tmr_error_q;
  end

  always_comb begin
    seq_mon_log        = '0;
    seq_mon_log.valid  = discard;
    seq_mon_log.code   = LOG_RESTART;
    seq_mon_log.detail = 24'(state_q.by_watchdog);
  end

endmodule
