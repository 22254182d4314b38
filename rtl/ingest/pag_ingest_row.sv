// ============================================================================
// pag_ingest_row.sv : row checks, line-buffer writes and slice events
// ============================================================================

module pag_ingest_row
  import pag_pkg::*;
  import pag_ingest_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic        [            2:0]            rst_tmr_n,
    input  step_t                                    parse_row_step_q,
    input  close_t                                   parse_row_close_q,
    input  logic                                     seq_ingest_flush,
    // line buffer
    output logic                                     ingest_blockscan_wr_valid,
    output logic                                     ingest_blockscan_wr_half,
    output logic        [ LINE_IDX_W-1:0]            ingest_blockscan_wr_row,
    output logic        [   BCOORD_W-1:0]            ingest_blockscan_wr_col,
    output logic        [   LINE_PIX-1:0][PIX_W-1:0] ingest_blockscan_wr_pix,
    output logic                                     ingest_blockscan_slice_done,
    output logic                                     ingest_blockscan_slice_half,
    // slice queue
    output logic                                     row_queue_push,
    output slice_evt_t                               row_queue_evt,
    // frame number of the last header
    output logic        [FRAME_NUM_W-1:0]            row_parse_frame_number,
    // monitor, before the output register
    output ingest_evt_t                              row_mon_evt,
    output log_req_t                                 row_mon_log,
    output logic                                     row_tmr_error
);

  step_t                   step;
  logic                    is_data;
  logic                    is_row_end;
  logic                    is_header;
  logic                    is_trailer;
  logic                    is_partial;
  logic                    is_missing;
  logic                    is_end;
  logic  [ LINE_IDX_W-1:0] line;
  logic  [   BCOORD_W-1:0] slice;
  logic                    row_completes_slice;

  logic  [           31:0] crc_q;
  logic  [           31:0] crc_d;
  logic                    crc_en;
  logic  [           31:0] crc_next;

  logic                    crc_error;
  logic                    index_error;
  logic                    length_error;
  logic                    row_bad;
  logic  [    BLK_DIM-1:0] row_bad_mask;
  logic  [    BLK_DIM-1:0] missing_mask;

  logic  [    BLK_DIM-1:0] bad_rows_q;
  logic  [    BLK_DIM-1:0] bad_rows_d;
  logic                    bad_rows_en;

  logic  [FRAME_NUM_W-1:0] frame_number_q;
  logic                    trailer_mismatch;
  logic                    close_valid_q;
  logic  [    CAUSE_W-1:0] close_cause_q;
  logic  [ POSITION_W-1:0] close_position_q;
  logic  [            3:0] close_missing_rows_q;
  logic                    frame_truncated;
  logic  [PIX_COUNT_W-1:0] saturated_count;

  assign step                = parse_row_step_q;
  assign is_data             = step.kind == STEP_DATA;
  assign is_row_end          = step.kind == STEP_ROW_END;
  assign is_header           = step.kind == STEP_HEADER;
  assign is_trailer          = step.kind == STEP_TRAILER;
  assign is_partial          = step.kind == STEP_PARTIAL;
  assign is_missing          = step.kind == STEP_MISSING;
  assign is_end              = step.kind == STEP_END;
  assign line                = step.position[LINE_IDX_W-1:0];
  assign slice               = step.position[ROW_W-1:LINE_IDX_W];
  assign row_completes_slice = is_row_end && (line == LINE_IDX_W'(BLK_DIM - 1));

  // ==========================================================================
  // Row CRC
  // ==========================================================================
  // The beat register of the first stage feeds the XOR network, and the
  // row-end compare reads the CRC register, so neither path starts at a port.
  pag_crc32_step #(
      .BYTES(S_DATA_W / 8)
  ) u_crc_step (
      .crc_i (crc_q),
      .data_i(step.data),
      .crc_o (crc_next)
  );

  assign crc_d  = is_data ? crc_next : '1;
  assign crc_en = is_data || is_row_end || is_header || seq_ingest_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '1;
    end else if (crc_en) begin
      crc_q <= crc_d;
    end
  end

  // ==========================================================================
  // Row checks
  // ==========================================================================
  assign length_error = step.length_error;
  assign index_error  = step.data[ROW_W-1:0] != step.position[ROW_W-1:0];
  assign crc_error    = ~crc_q != step.data[63:32];
  assign row_bad      = length_error || index_error || crc_error;
  assign row_bad_mask = BLK_DIM'(row_bad) << line;
  assign missing_mask = {BLK_DIM{1'b1}} << line;

  // Bad-row mask of the current slice
  always_comb begin
    bad_rows_d  = bad_rows_q;
    bad_rows_en = 1'b0;
    if (is_header || is_partial || row_completes_slice || seq_ingest_flush) begin
      bad_rows_d  = '0;
      bad_rows_en = 1'b1;
    end else if (is_row_end) begin
      bad_rows_d  = bad_rows_q | row_bad_mask;
      bad_rows_en = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_rows_q <= '0;
    end else if (bad_rows_en) begin
      bad_rows_q <= bad_rows_d;
    end
  end

  // ==========================================================================
  // Line-buffer write
  // ==========================================================================
  always_comb begin
    saturated_count = '0;
    for (int pixel = 0; pixel < LINE_PIX; pixel++) begin
      if (step.data[CONT_W*pixel+PIX_W+:CONT_W-PIX_W] != '0) begin
        ingest_blockscan_wr_pix[pixel] = {PIX_W{1'b1}};
        saturated_count                = saturated_count + PIX_COUNT_W'(1);
      end else begin
        ingest_blockscan_wr_pix[pixel] = step.data[CONT_W*pixel+:PIX_W];
      end
    end
  end

  assign ingest_blockscan_wr_valid   = is_data && step.write;
  assign ingest_blockscan_wr_half    = step.half;
  assign ingest_blockscan_wr_row     = line;
  assign ingest_blockscan_wr_col     = step.column;
  assign ingest_blockscan_slice_done = row_completes_slice || is_partial;
  assign ingest_blockscan_slice_half = step.half;

  // ==========================================================================
  // Slice events
  // ==========================================================================
  always_comb begin
    row_queue_push    = 1'b0;
    row_queue_evt     = '0;
    row_queue_evt.tag = step.tag;
    if (is_header) begin
      row_queue_push     = 1'b1;
      row_queue_evt.kind = EVT_FRAME_START;
    end else if (row_completes_slice || is_partial) begin
      row_queue_push = 1'b1;
      row_queue_evt.kind = EVT_SLICE;
      row_queue_evt.slice = slice;
      row_queue_evt.present = 1'b1;
      row_queue_evt.half = step.half;
      row_queue_evt.bad_rows = is_partial ? (bad_rows_q | missing_mask) : (bad_rows_q | row_bad_mask);
    end else if (is_missing) begin
      row_queue_push      = 1'b1;
      row_queue_evt.kind  = EVT_SLICE;
      row_queue_evt.slice = step.slice;
    end else if (is_end || (is_trailer && step.frame_end)) begin
      row_queue_push          = 1'b1;
      row_queue_evt.kind      = EVT_FRAME_END;
      row_queue_evt.truncated = is_end && step.truncated;
    end
  end

  // ==========================================================================
  // Frame number
  // ==========================================================================
  pag_tmr_reg #(
      .WIDTH      (FRAME_NUM_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_frame_number_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (is_header),
      .d_i    (step.data[FRAME_NUM_W-1:0]),
      .q_o    (frame_number_q),
      .err_o  (row_tmr_error)
  );

  assign row_parse_frame_number = frame_number_q;

  // ==========================================================================
  // Close report
  // ==========================================================================
  // Held one cycle more, so that it meets the steps that the parser makes
  // while closing, none of which logs. A trailer step can log a mismatch
  // in the cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= parse_row_close_q.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_cause_q        <= '0;
      close_position_q     <= '0;
      close_missing_rows_q <= '0;
    end else if (parse_row_close_q.valid) begin
      close_cause_q        <= parse_row_close_q.cause;
      close_position_q     <= parse_row_close_q.position;
      close_missing_rows_q <= parse_row_close_q.missing_rows;
    end
  end

  // ==========================================================================
  // Events and log
  // ==========================================================================
  assign trailer_mismatch = is_trailer && (step.data[FRAME_NUM_W-1:0] != frame_number_q);
  assign frame_truncated  = close_valid_q;

  always_comb begin
    row_mon_evt                  = '0;
    row_mon_evt.row_length_error = is_row_end && length_error;
    row_mon_evt.row_index_error  = is_row_end && !length_error && index_error;
    row_mon_evt.row_crc_error    = is_row_end && !length_error && !index_error && crc_error;
    row_mon_evt.missing_rows     = frame_truncated ? close_missing_rows_q : '0;
    row_mon_evt.frame_gap        = is_header && step.gap;
    row_mon_evt.truncated        = frame_truncated;
    row_mon_evt.trailer_mismatch = trailer_mismatch;
    row_mon_evt.dropped_beat     = (step.kind == STEP_DROP) || (is_data && !step.write);
    row_mon_evt.saturated_pixels = ingest_blockscan_wr_valid ? saturated_count : '0;
    row_mon_evt.frame_in         = is_header;
  end

  // One error at most per step, so the log needs no arbitration
  always_comb begin
    row_mon_log = '0;
    if (row_mon_evt.row_crc_error) begin
      row_mon_log.valid  = 1'b1;
      row_mon_log.code   = LOG_ROW_CRC;
      row_mon_log.detail = 24'(step.position[ROW_W-1:0]);
    end else if (row_mon_evt.row_length_error) begin
      row_mon_log.valid  = 1'b1;
      row_mon_log.code   = LOG_ROW_LENGTH;
      row_mon_log.detail = {step.beats, step.position[ROW_W-1:0]};
    end else if (row_mon_evt.row_index_error) begin
      row_mon_log.valid  = 1'b1;
      row_mon_log.code   = LOG_ROW_INDEX;
      row_mon_log.detail = {8'd0, step.data[ROW_W-1:0], step.position[ROW_W-1:0]};
    end else if (frame_truncated) begin
      row_mon_log.valid  = 1'b1;
      row_mon_log.code   = LOG_TRUNCATED;
      row_mon_log.detail = {12'd0, close_cause_q, close_position_q};
    end else if (row_mon_evt.frame_gap) begin
      row_mon_log.valid  = 1'b1;
      row_mon_log.code   = LOG_FRAME_GAP;
      row_mon_log.detail = step.data[23:0];
    end else if (trailer_mismatch) begin
      row_mon_log.valid  = 1'b1;
      row_mon_log.code   = LOG_TRAILER_MISMATCH;
      row_mon_log.detail = step.data[23:0];
    end
  end

endmodule
