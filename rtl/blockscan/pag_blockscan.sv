// ============================================================================
// pag_blockscan.sv : compander and line-to-block buffer
// ============================================================================

module pag_blockscan
  import pag_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic           [           2:0]                 rst_tmr_n,
    // writes from the parser
    input  logic                                            ingest_blockscan_wr_valid,
    input  logic                                            ingest_blockscan_wr_half,
    input  logic           [LINE_IDX_W-1:0]                 ingest_blockscan_wr_row,
    input  logic           [  BCOORD_W-1:0]                 ingest_blockscan_wr_col,
    input  logic           [  LINE_PIX-1:0][     PIX_W-1:0] ingest_blockscan_wr_pix,
    input  logic                                            ingest_blockscan_slice_done,
    input  logic                                            ingest_blockscan_slice_half,
    output logic           [NUM_HALVES-1:0][MAX_BLOCKS-1:0] blockscan_ingest_col_free,
    // block slots
    input  rec_t                                            seq_core_rec,
    input  logic                                            seq_blockscan_flush,
    output logic                                            blockscan_mode_line_valid,
    output line_t                                           blockscan_mode_line,
    output logic                                            blockscan_mode_line_zeroed,
    // monitor
    output blockscan_evt_t                                  blockscan_mon_evt,
    output log_req_t                                        blockscan_mon_log
);

  localparam int CheckW = ecc_check_w(LINE_W, RAD_HARD);
  localparam int WordW = LINE_W + CheckW;
  localparam int LbDepth = NUM_HALVES * BLK_DIM * MAX_BLOCKS;
  localparam int LbAddrW = $clog2(LbDepth);
  localparam int ColFreeW = NUM_HALVES * MAX_BLOCKS;

  // ==========================================================================
  // Compander
  // ==========================================================================
  // Steps of 1, 2, 4, 8 and 16 from the breakpoints 256, 512, 1024 and 2048
  function automatic logic [IDX_W-1:0] compand(input logic [PIX_W-1:0] pixel);
    if (pixel[11]) begin
      return IDX_W'(512) + IDX_W'(pixel[11:4]);
    end else if (pixel[10]) begin
      return IDX_W'(384) + IDX_W'(pixel[10:3]);
    end else if (pixel[9]) begin
      return IDX_W'(256) + IDX_W'(pixel[9:2]);
    end else if (pixel[8]) begin
      return IDX_W'(128) + IDX_W'(pixel[8:1]);
    end
    return IDX_W'(pixel[7:0]);
  endfunction

  // ==========================================================================
  // Write side
  // ==========================================================================
  line_t               write_line;
  logic  [ CheckW-1:0] write_check;
  logic                lb_we_q;
  logic  [LbAddrW-1:0] lb_waddr_q;
  logic  [  WordW-1:0] lb_wdata_q;

  always_comb begin
    for (int pixel = 0; pixel < LINE_PIX; pixel++) begin
      write_line[pixel] = compand(ingest_blockscan_wr_pix[pixel]);
    end
  end

  pag_ecc_enc #(
      .DATA_W  (LINE_W),
      .RAD_HARD(RAD_HARD)
  ) u_ecc_enc (
      .data_i (write_line),
      .check_o(write_check)
  );

  // A line for a column the core has not read yet, which only a transient on
  // the parser's view of the column can send, is refused. The check votes
  // the three copies of the column state, so that no single transient writes
  // over a line still waiting to be read.
  logic [2:0]               write_free;
  logic                     write_allowed;
  logic [2:0][ColFreeW-1:0] col_free_state;

  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      write_free[copy] = col_free_state[copy][{ingest_blockscan_wr_half, ingest_blockscan_wr_col}];
    end
  end

  assign write_allowed = ingest_blockscan_wr_valid
      && ((write_free[0] && write_free[1]) || (write_free[0] && write_free[2])
          || (write_free[1] && write_free[2]));

  // Register the word so the macro inputs come from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_we_q <= 1'b0;
    end else begin
      lb_we_q <= write_allowed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_waddr_q <= '0;
      lb_wdata_q <= '0;
    end else if (ingest_blockscan_wr_valid) begin
      lb_waddr_q <= {ingest_blockscan_wr_half, ingest_blockscan_wr_row, ingest_blockscan_wr_col};
      lb_wdata_q <= {write_check, write_line};
    end
  end

  // ==========================================================================
  // Slot
  // ==========================================================================
  typedef struct packed {
    logic                  active;
    logic [LINE_IDX_W-1:0] line;
    logic                  half;
    logic [BCOORD_W-1:0]   bcol;
    logic [BCOORD_W-1:0]   brow;
    logic [BLK_DIM-1:0]    bad_rows;
    logic                  abort_skip;
    logic                  last;
  } slot_t;

  slot_t slot_q;
  slot_t slot_d;
  logic  slot_en;
  logic  rec_block;
  logic  read_done;
  logic  read_half;

  assign rec_block = seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK);
  assign read_done = slot_q.active && (slot_q.line == LINE_IDX_W'(BLK_DIM - 1));
  assign read_half = slot_q.half;

  // A record may arrive in the cycle of the previous record's line 7
  always_comb begin
    slot_d  = slot_q;
    slot_en = rec_block || slot_q.active;
    if (rec_block) begin
      slot_d.active     = 1'b1;
      slot_d.line       = '0;
      slot_d.half       = seq_core_rec.half;
      slot_d.bcol       = seq_core_rec.bcol;
      slot_d.brow       = seq_core_rec.brow;
      slot_d.bad_rows   = seq_core_rec.bad_rows;
      slot_d.abort_skip = seq_core_rec.abort_skip;
      slot_d.last       = seq_core_rec.last;
    end else if (read_done) begin
      slot_d.active = 1'b0;
    end else begin
      slot_d.line = slot_q.line + LINE_IDX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (slot_en) begin
      slot_q <= slot_d;
    end
  end

  // ==========================================================================
  // Read, cycle A+1+r
  // ==========================================================================
  typedef struct packed {
    logic                  valid;
    logic [LINE_IDX_W-1:0] line;
    logic                  skip;   // bad row or abort block, no read
    logic [BCOORD_W-1:0]   bcol;
    logic [BCOORD_W-1:0]   brow;
  } read_stage_t;

  read_stage_t               read_q;
  logic                      lb_re;
  logic        [LbAddrW-1:0] lb_raddr;
  logic        [  WordW-1:0] lb_rdata;
  logic                      line_skip;

  // Bad rows are zeros and abort blocks are never used, so neither is read
  assign line_skip = slot_q.bad_rows[slot_q.line] || slot_q.abort_skip;
  assign lb_re     = slot_q.active && !line_skip;
  assign lb_raddr  = {slot_q.half, slot_q.line, slot_q.bcol};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (slot_q.active || read_q.valid) begin
      read_q.valid <= slot_q.active;
      read_q.line  <= slot_q.line;
      read_q.skip  <= line_skip;
      read_q.bcol  <= slot_q.bcol;
      read_q.brow  <= slot_q.brow;
    end
  end

  pag_ram_tp #(
      .DEPTH(LbDepth),
      .WIDTH(WordW)
  ) u_lb_ram (
      .clk    (clk),
      .we_i   (lb_we_q),
      .waddr_i(lb_waddr_q),
      .wdata_i(lb_wdata_q),
      .re_i   (lb_re),
      .raddr_i(lb_raddr),
      .rdata_o(lb_rdata)
  );

  // ==========================================================================
  // Check, cycle A+2+r
  // ==========================================================================
  line_t                  read_line;
  logic                   read_sec;
  logic                   read_ded;
  logic                   line_zeroed;
  logic                   line_corrected;
  line_t                  line_d;
  logic     [BLK_DIM-1:0] zeroed_mask_q;
  logic     [BLK_DIM-1:0] zeroed_mask;
  log_req_t               log_d;

  pag_ecc_dec #(
      .DATA_W  (LINE_W),
      .RAD_HARD(RAD_HARD)
  ) u_ecc_dec (
      .data_i (lb_rdata[LINE_W-1:0]),
      .check_i(lb_rdata[WordW-1:LINE_W]),
      .data_o (read_line),
      .sec_o  (read_sec),
      .ded_o  (read_ded)
  );

  assign line_zeroed    = read_q.valid && !read_q.skip && read_ded;
  assign line_corrected = read_q.valid && !read_q.skip && read_sec;
  assign line_d         = (read_q.skip || read_ded) ? '0 : read_line;
  assign zeroed_mask    = zeroed_mask_q | (BLK_DIM'(line_zeroed) << read_q.line);

  // One log entry per block, after its last line
  always_comb begin
    log_d        = '0;
    log_d.code   = LOG_LB_UNCORR;
    log_d.detail = {6'd0, zeroed_mask, read_q.bcol, read_q.brow};
    log_d.valid  = read_q.valid && (read_q.line == LINE_IDX_W'(BLK_DIM - 1)) && (zeroed_mask != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroed_mask_q <= '0;
    end else if (read_q.valid) begin
      zeroed_mask_q <= (read_q.line == LINE_IDX_W'(BLK_DIM - 1)) ? '0 : zeroed_mask;
    end
  end

  // ==========================================================================
  // Output, cycle A+3+r
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blockscan_mode_line_valid  <= 1'b0;
      blockscan_mode_line_zeroed <= 1'b0;
    end else begin
      blockscan_mode_line_valid  <= read_q.valid;
      blockscan_mode_line_zeroed <= line_zeroed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blockscan_mode_line <= '0;
    end else if (read_q.valid) begin
      blockscan_mode_line <= line_d;
    end
  end

  // ==========================================================================
  // Column state
  // ==========================================================================
  logic [NUM_HALVES-1:0][MAX_BLOCKS-1:0] col_free_q;
  logic [           2:0][  ColFreeW-1:0] col_free_next;
  logic                                  col_free_en;
  logic                                  col_free_tmr_error;

  // A release by the parser wins over a read in the same half. Each copy
  // steps from its own feedback voter, so that a transient in one step
  // reaches one copy only.
  assign col_free_en = read_done || ingest_blockscan_slice_done || seq_blockscan_flush;

  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      logic [NUM_HALVES-1:0][MAX_BLOCKS-1:0] next;
      next = col_free_state[copy];
      if (read_done) begin
        if (slot_q.last) begin
          next[read_half] = '1;
        end else begin
          next[read_half][slot_q.bcol] = 1'b1;
        end
      end
      if (ingest_blockscan_slice_done) begin
        next[ingest_blockscan_slice_half] = '0;
      end
      if (seq_blockscan_flush) begin
        next = '1;
      end
      col_free_next[copy] = next;
    end
  end

  pag_tmr_loop #(
      .WIDTH      (ColFreeW),
      .RESET_VALUE('1),
      .RAD_HARD   (RAD_HARD)
  ) u_col_free_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   ({3{col_free_en}}),
      .d_i    (col_free_next),
      .state_o(col_free_state),
      .q_o    (col_free_q),
      .err_o  (col_free_tmr_error)
  );

  assign blockscan_ingest_col_free = col_free_q;

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blockscan_mon_evt <= '0;
      blockscan_mon_log <= '0;
    end else begin
      blockscan_mon_evt.lb_corrected     <= line_corrected;
      blockscan_mon_evt.lb_uncorrectable <= line_zeroed;
      blockscan_mon_evt.tmr_error        <= col_free_tmr_error;
      blockscan_mon_log                  <= log_d;
    end
  end

  logic unused_rec;
  assign unused_rec = ^{
    seq_core_rec.tag,
    seq_core_rec.first,
    seq_core_rec.owed,
    seq_core_rec.ecc_ignore,
    seq_core_rec.truncated,
    seq_core_rec.aborted
  };

endmodule
