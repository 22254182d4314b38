// ============================================================================
// pag_ingest.sv : pixel stream parser and slice queue
// ============================================================================

module pag_ingest
  import pag_pkg::*;
  import pag_ingest_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic        [            2:0]                 rst_tmr_n,
    // pixel input
    input  logic        [   S_DATA_W-1:0]                 s_axis_tdata,
    input  logic        [   S_USER_W-1:0]                 s_axis_tuser,
    input  logic                                          s_axis_tlast,
    input  logic                                          s_axis_tvalid,
    output logic                                          s_axis_tready,
    // configuration
    input  hdr_cfg_t                                      wstore_ingest_hdr_cfg,
    input  misc_cfg_t                                     wstore_ingest_misc_cfg,
    output logic                                          ingest_wstore_hdr_accept,
    output logic                                          ingest_wstore_frame_open,
    // sequencer
    output logic                                          ingest_seq_desc_valid,
    output logic        [      TAG_W-1:0]                 ingest_seq_desc_tag,
    output frame_desc_t                                   ingest_seq_desc,
    output logic                                          ingest_seq_trunc_valid,
    output logic        [      TAG_W-1:0]                 ingest_seq_trunc_tag,
    output logic                                          ingest_seq_evt_valid,
    output slice_evt_t                                    ingest_seq_evt,
    input  logic                                          seq_ingest_evt_ready,
    input  logic        [   NUM_TAGS-1:0]                 seq_ingest_tag_busy,
    input  logic                                          seq_ingest_hold,
    input  logic                                          seq_ingest_flush,
    // line buffer
    output logic                                          ingest_blockscan_wr_valid,
    output logic                                          ingest_blockscan_wr_half,
    output logic        [ LINE_IDX_W-1:0]                 ingest_blockscan_wr_row,
    output logic        [   BCOORD_W-1:0]                 ingest_blockscan_wr_col,
    output logic        [   LINE_PIX-1:0][     PIX_W-1:0] ingest_blockscan_wr_pix,
    output logic                                          ingest_blockscan_slice_done,
    output logic                                          ingest_blockscan_slice_half,
    input  logic        [ NUM_HALVES-1:0][MAX_BLOCKS-1:0] blockscan_ingest_col_free,
    // monitor
    output ingest_evt_t                                   ingest_mon_evt,
    output log_req_t                                      ingest_mon_log,
    output logic        [FRAME_NUM_W-1:0]                 ingest_mon_frame_number
);

  logic                          port_open_q;

  step_t                         parse_row_step_q;
  close_t                        parse_row_close_q;
  logic                          row_queue_push;
  slice_evt_t                    row_queue_evt;
  logic        [FRAME_NUM_W-1:0] row_parse_frame_number;
  logic        [QUEUE_PTR_W-1:0] queue_parse_count;
  ingest_evt_t                   row_mon_evt;
  log_req_t                      row_mon_log;
  logic                          parse_tmr_error;
  logic                          row_tmr_error;
  logic                          queue_tmr_error;
  ingest_evt_t                   mon_evt_d;

  // ==========================================================================
  // Port open
  // ==========================================================================
  // Set on the first edge after the internal reset is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else if (!port_open_q) begin
      port_open_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Acceptance and frame state
  // ==========================================================================
  pag_ingest_parse #(
      .RAD_HARD(RAD_HARD)
  ) u_parse (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rst_tmr_n                 (rst_tmr_n),
      .port_open_q               (port_open_q),
      .s_axis_tdata              (s_axis_tdata),
      .s_axis_tuser              (s_axis_tuser),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .wstore_ingest_hdr_cfg     (wstore_ingest_hdr_cfg),
      .wstore_ingest_idle_timeout(wstore_ingest_misc_cfg.idle_timeout),
      .ingest_wstore_hdr_accept  (ingest_wstore_hdr_accept),
      .ingest_wstore_frame_open  (ingest_wstore_frame_open),
      .ingest_seq_desc_valid     (ingest_seq_desc_valid),
      .ingest_seq_desc_tag       (ingest_seq_desc_tag),
      .ingest_seq_desc           (ingest_seq_desc),
      .ingest_seq_trunc_valid    (ingest_seq_trunc_valid),
      .ingest_seq_trunc_tag      (ingest_seq_trunc_tag),
      .seq_ingest_tag_busy       (seq_ingest_tag_busy),
      .seq_ingest_hold           (seq_ingest_hold),
      .seq_ingest_flush          (seq_ingest_flush),
      .blockscan_ingest_col_free (blockscan_ingest_col_free),
      .queue_parse_count         (queue_parse_count),
      .row_queue_push            (row_queue_push),
      .row_parse_frame_number    (row_parse_frame_number),
      .parse_row_step_q          (parse_row_step_q),
      .parse_row_close_q         (parse_row_close_q),
      .parse_tmr_error           (parse_tmr_error)
  );

  // ==========================================================================
  // Row checks and line-buffer writes
  // ==========================================================================
  pag_ingest_row #(
      .RAD_HARD(RAD_HARD)
  ) u_row (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .rst_tmr_n                  (rst_tmr_n),
      .parse_row_step_q           (parse_row_step_q),
      .parse_row_close_q          (parse_row_close_q),
      .seq_ingest_flush           (seq_ingest_flush),
      .ingest_blockscan_wr_valid  (ingest_blockscan_wr_valid),
      .ingest_blockscan_wr_half   (ingest_blockscan_wr_half),
      .ingest_blockscan_wr_row    (ingest_blockscan_wr_row),
      .ingest_blockscan_wr_col    (ingest_blockscan_wr_col),
      .ingest_blockscan_wr_pix    (ingest_blockscan_wr_pix),
      .ingest_blockscan_slice_done(ingest_blockscan_slice_done),
      .ingest_blockscan_slice_half(ingest_blockscan_slice_half),
      .row_queue_push             (row_queue_push),
      .row_queue_evt              (row_queue_evt),
      .row_parse_frame_number     (row_parse_frame_number),
      .row_mon_evt                (row_mon_evt),
      .row_mon_log                (row_mon_log),
      .row_tmr_error              (row_tmr_error)
  );

  // ==========================================================================
  // Slice queue
  // ==========================================================================
  pag_ingest_queue #(
      .RAD_HARD(RAD_HARD)
  ) u_queue (
      .clk                 (clk),
      .rst_tmr_n           (rst_tmr_n),
      .row_queue_push      (row_queue_push),
      .row_queue_evt       (row_queue_evt),
      .seq_ingest_flush    (seq_ingest_flush),
      .ingest_seq_evt_valid(ingest_seq_evt_valid),
      .ingest_seq_evt      (ingest_seq_evt),
      .seq_ingest_evt_ready(seq_ingest_evt_ready),
      .queue_parse_count   (queue_parse_count),
      .queue_tmr_error     (queue_tmr_error)
  );

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always_comb begin
    mon_evt_d           = row_mon_evt;
    mon_evt_d.in_stall  = s_axis_tvalid && !s_axis_tready;
    mon_evt_d.tmr_error = parse_tmr_error || row_tmr_error || queue_tmr_error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_mon_evt <= '0;
      ingest_mon_log <= '0;
    end else begin
      ingest_mon_evt <= mon_evt_d;
      ingest_mon_log <= row_mon_log;
    end
  end

  assign ingest_mon_frame_number = row_parse_frame_number;

  // The trailer is recognised by its beat kind alone
  logic unused_inputs;
  assign unused_inputs = ^{
    s_axis_tlast,
    wstore_ingest_misc_cfg.flush_timeout,
    wstore_ingest_misc_cfg.wdog_limit,
    wstore_ingest_misc_cfg.wdog_restart_en
  };

endmodule
