// ============================================================================
// pag_blockscan_assert.sv : line-buffer and slot checks
// ============================================================================

module pag_blockscan_assert
  import pag_pkg::*;
#(
    localparam int LbAddrW = $clog2(NUM_HALVES * BLK_DIM * MAX_BLOCKS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ingest_blockscan_wr_valid,
    input logic                                  ingest_blockscan_wr_half,
    input logic [  BCOORD_W-1:0]                 ingest_blockscan_wr_col,
    input logic                                  ingest_blockscan_slice_done,
    input logic                                  ingest_blockscan_slice_half,
    input logic [NUM_HALVES-1:0][MAX_BLOCKS-1:0] blockscan_ingest_col_free,
    input rec_t                                  seq_core_rec,
    input logic                                  seq_blockscan_flush,
    input logic                                  lb_we_q,
    input logic [   LbAddrW-1:0]                 lb_waddr_q,
    input logic                                  lb_re,
    input logic [   LbAddrW-1:0]                 lb_raddr,
    input logic                                  read_done,
    input logic                                  read_half
);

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

  logic unused_rec;
  assign unused_rec = ^seq_core_rec;

  // Writes only to columns the core has read
  a_write_free :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_blockscan_wr_valid
      |-> blockscan_ingest_col_free[ingest_blockscan_wr_half][ingest_blockscan_wr_col]);

  // Reads are made only of words in use, so a write to the same word is a fault
  a_no_collision :
  assert property (@(posedge clk) disable iff (in_reset)
    (lb_we_q && lb_re) |-> (lb_waddr_q != lb_raddr));

  // One record per slot
  a_record_spacing :
  assert property (@(posedge clk) disable iff (in_reset)
    seq_core_rec.valid |=> !seq_core_rec.valid [* (SLOT_CYCLES - 1)]);

  // A half is released only after its earlier occupant has been read
  a_release_read :
  assert property (@(posedge clk) disable iff (in_reset || seq_blockscan_flush)
    ingest_blockscan_slice_done |-> !(read_done && (read_half == ingest_blockscan_slice_half)));

  // Write side. A column of a half is complete from the release of its
  // slice until the core has read its block, eight cycles after the block's
  // record, and the parser never writes a complete column. The state is
  // kept here from the records and the parser's writes, apart from the
  // unit's read slot and free map.
  logic [NUM_HALVES-1:0][MAX_BLOCKS-1:0] written_q;
  logic [NUM_HALVES-1:0][MAX_BLOCKS-1:0] complete_q;
  logic [   BLK_DIM-1:0]                 read_valid_q;
  logic [   BLK_DIM-1:0]                 read_half_q;
  logic [   BLK_DIM-1:0][  BCOORD_W-1:0] read_col_q;
  logic                                  rec_block;

  assign rec_block = seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q    <= '0;
      complete_q   <= '0;
      read_valid_q <= '0;
      read_half_q  <= '0;
      read_col_q   <= '0;
    end else begin
      read_valid_q <= {read_valid_q[BLK_DIM-2:0], rec_block};
      read_half_q  <= {read_half_q[BLK_DIM-2:0], seq_core_rec.half};
      read_col_q   <= {read_col_q[BLK_DIM-2:0], seq_core_rec.bcol};
      if (seq_blockscan_flush) begin
        written_q  <= '0;
        complete_q <= '0;
      end else begin
        if (ingest_blockscan_wr_valid) begin
          written_q[ingest_blockscan_wr_half][ingest_blockscan_wr_col] <= 1'b1;
        end
        if (ingest_blockscan_slice_done) begin
          written_q[ingest_blockscan_slice_half] <= '0;
          complete_q[ingest_blockscan_slice_half] <= written_q[ingest_blockscan_slice_half]
              | (ingest_blockscan_wr_valid && (ingest_blockscan_wr_half == ingest_blockscan_slice_half)
                 ? (MAX_BLOCKS'(1) << ingest_blockscan_wr_col) : '0);
        end
        if (read_valid_q[BLK_DIM-1]) begin
          complete_q[read_half_q[BLK_DIM-1]][read_col_q[BLK_DIM-1]] <= 1'b0;
        end
      end
    end
  end

  a_line_buffer_never_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_blockscan_wr_valid |-> !complete_q[ingest_blockscan_wr_half][ingest_blockscan_wr_col])
  else $error("blockscan: line-buffer column written before the core read it");

endmodule
