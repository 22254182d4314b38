// ============================================================================
// pag_ingest_assert.sv : input handshake and slice queue checks
// ============================================================================

module pag_ingest_assert
  import pag_pkg::*;
  import pag_ingest_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic       [   S_USER_W-1:0]                 s_axis_tuser,
    input logic                                         s_axis_tvalid,
    input logic                                         s_axis_tready,
    input logic                                         port_open_q,
    input logic                                         ingest_wstore_hdr_accept,
    input logic                                         ingest_seq_desc_valid,
    input logic       [      TAG_W-1:0]                 ingest_seq_desc_tag,
    input logic       [   NUM_TAGS-1:0]                 seq_ingest_tag_busy,
    input logic                                         seq_ingest_hold,
    input logic                                         seq_ingest_flush,
    input logic                                         ingest_seq_evt_valid,
    input slice_evt_t                                   ingest_seq_evt,
    input logic                                         seq_ingest_evt_ready,
    input logic                                         row_queue_push,
    input slice_evt_t                                   row_queue_evt,
    input logic       [QUEUE_PTR_W-1:0]                 queue_parse_count,
    input logic                                         ingest_blockscan_wr_valid,
    input logic                                         ingest_blockscan_wr_half,
    input logic       [   BCOORD_W-1:0]                 ingest_blockscan_wr_col,
    input logic                                         ingest_blockscan_slice_done,
    input logic                                         ingest_blockscan_slice_half,
    input logic       [ NUM_HALVES-1:0][MAX_BLOCKS-1:0] blockscan_ingest_col_free
);

  logic [TAG_W-1:0] next_tag_q;

  // Disable from a flop that reset sets and the first edge after release
  // clears. Read straight from rst_n, the condition is already off at the
  // release edge, where the properties still sample the last cycle of reset.
  // set from time 0, since a bench may hold rst_n low with no edge
  /* verilator lint_off PROCASSINIT */
  logic in_reset = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q <= '0;
    end else if (ingest_seq_desc_valid) begin
      next_tag_q <= ingest_seq_desc_tag + TAG_W'(1);
    end
  end

  // Port closed
  a_closed :
  assert property (@(posedge clk) disable iff (in_reset)
    (!port_open_q || seq_ingest_hold || seq_ingest_flush) |-> !s_axis_tready);

  // From the second cycle of reset, so that a start from a random state
  // without a reset edge is not flagged before the first clock edge
  a_closed_in_reset :
  assert property (@(posedge clk) (!rst_n && $past(!rst_n)) |-> !s_axis_tready);

  // Header acceptance
  a_header_accept :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_seq_desc_valid
      |-> (ingest_wstore_hdr_accept && s_axis_tvalid && s_axis_tready
           && (beat_kind_e'(s_axis_tuser) == BEAT_HEADER)));

  a_header_once :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_wstore_hdr_accept |-> ingest_seq_desc_valid);

  a_tag_free :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_seq_desc_valid |-> !seq_ingest_tag_busy[ingest_seq_desc_tag]);

  a_tag_order :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_seq_desc_valid |-> (ingest_seq_desc_tag == next_tag_q));

  // Slice queue
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset || seq_ingest_flush)
    row_queue_push |-> (queue_parse_count < QUEUE_PTR_W'(SLICE_QUEUE)));

  a_queue_count :
  assert property (@(posedge clk) disable iff (in_reset)
    queue_parse_count <= QUEUE_PTR_W'(SLICE_QUEUE));

  a_queue_head_held :
  assert property (@(posedge clk) disable iff (in_reset || seq_ingest_flush)
    (ingest_seq_evt_valid && !seq_ingest_evt_ready)
      |=> (ingest_seq_evt_valid && $stable(
      ingest_seq_evt
  )));

  // Twin of the row queue proof. A model queue takes the same pushes, and
  // the queue's count and head must follow it, so no event is lost or
  // duplicated. A flush empties both.
  localparam int QueueIndexW = QUEUE_PTR_W - 1;

  slice_evt_t                   model_q       [SLICE_QUEUE];
  logic       [QUEUE_PTR_W-1:0] model_write_q;
  logic       [QUEUE_PTR_W-1:0] model_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_q <= '0;
      model_read_q  <= '0;
    end else if (seq_ingest_flush) begin
      model_write_q <= '0;
      model_read_q  <= '0;
    end else begin
      if (row_queue_push) begin
        model_q[model_write_q[QueueIndexW-1:0]] <= row_queue_evt;
        model_write_q <= model_write_q + QUEUE_PTR_W'(1);
      end
      if (ingest_seq_evt_valid && seq_ingest_evt_ready) begin
        model_read_q <= model_read_q + QUEUE_PTR_W'(1);
      end
    end
  end

  a_queue_model_count :
  assert property (@(posedge clk) disable iff (in_reset)
    queue_parse_count == (model_write_q - model_read_q));

  a_queue_model_head :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_seq_evt_valid |-> (ingest_seq_evt == model_q[model_read_q[QueueIndexW-1:0]]));

  // Write side. An entry is written only while the model queue, which
  // counts pushes and pops apart from the queue's own pointers, has room.
  a_queue_never_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
    (|u_queue.entry_write) |-> ((model_write_q - model_read_q) < QUEUE_PTR_W'(SLICE_QUEUE)))
  else $error("ingest: slice queue written while full");

  // Log. The close report never meets another logged error of the row stage,
  // which would take its slot.
  a_close_report_alone :
  assert property (@(posedge clk) disable iff (in_reset)
    u_row.close_valid_q
      |-> !(u_row.row_mon_evt.row_crc_error || u_row.row_mon_evt.row_length_error
            || u_row.row_mon_evt.row_index_error || u_row.row_mon_evt.frame_gap
            || u_row.row_mon_evt.trailer_mismatch));

  // Line buffer
  a_write_free :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_blockscan_wr_valid
      |-> blockscan_ingest_col_free[ingest_blockscan_wr_half][ingest_blockscan_wr_col]);

  a_release_free :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_blockscan_slice_done |-> (&blockscan_ingest_col_free[ingest_blockscan_slice_half]));

endmodule
