// ============================================================================
// pag_bcode_fifo.sv : coder input FIFO and credit
// ============================================================================

module pag_bcode_fifo
  import pag_pkg::*;
  import pag_bcode_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                         clk,
    input  logic        [           2:0] rst_tmr_n,
    // admission and credit
    input  logic                         seq_admit,
    output logic                         bcode_seq_credit,
    // push side
    input  logic                         mode_bcode_hdr_valid,
    input  sym_hdr_t                     mode_bcode_hdr,
    input  logic                         mode_bcode_line_valid,
    input  value_line_t                  mode_bcode_line,
    // pop side
    output logic                         fifo_walk_empty,
    output sym_hdr_t                     fifo_walk_hdr,
    input  logic                         walk_fifo_pop,
    input  logic                         walk_fifo_read,
    input  logic        [LINE_IDX_W-1:0] walk_fifo_line,
    output value_line_t                  fifo_words_line,
    output logic                         fifo_line_corrected,
    output logic                         fifo_line_uncorrectable,
    // state for the checker
    output logic        [     PTR_W-1:0] fifo_used,
    output logic        [   COUNT_W-1:0] fifo_outstanding,
    output logic                         fifo_quiet,
    output logic                         fifo_tmr_error
);

  localparam int CheckW = ecc_check_w(LINE_DATA_W, RAD_HARD);
  localparam int StoreW = LINE_DATA_W + CheckW;

  // ==========================================================================
  // Pointers and credit
  // ==========================================================================
  logic [     PTR_W-1:0] write_ptr_q;
  logic [     PTR_W-1:0] write_ptr_d;
  logic [     PTR_W-1:0] read_ptr_q;
  logic [     PTR_W-1:0] read_ptr_d;
  logic [   COUNT_W-1:0] outstanding_q;
  logic [   COUNT_W-1:0] outstanding_d;
  logic                  credit_q;
  logic                  credit_d;
  logic [    SLOT_W-1:0] line_slot_q;
  logic [    SLOT_W-1:0] line_slot_d;
  logic [LINE_IDX_W-1:0] line_index_q;
  logic [LINE_IDX_W-1:0] line_index_d;
  logic [   QUIET_W-1:0] quiet_q;
  logic [   QUIET_W-1:0] quiet_d;
  logic                  push;
  logic                  block_push;
  logic [           3:0] tmr_errors;
  logic [CODER_FIFO-1:0] hdr_errors;

  assign push        = mode_bcode_hdr_valid;
  assign block_push  = mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK);
  assign write_ptr_d = write_ptr_q + PTR_W'(push);
  assign read_ptr_d  = read_ptr_q + PTR_W'(walk_fifo_pop);

  // Cycles left until every admitted record has been pushed. The timer
  // counts down on its own, so an upset in it delays the drained flag by at
  // most DRAIN_QUIET cycles and never holds it low.
  assign quiet_d = seq_admit ? QUIET_W'(DRAIN_QUIET)
                 : (quiet_q != '0) ? quiet_q - QUIET_W'(1) : '0;
  assign fifo_quiet = (quiet_q == '0) && !seq_admit;

  // Admitted and not yet popped. With no record between admission and push
  // the count is rebuilt from the pointers, so that a wrong count lasts only
  // until the pipeline next empties.
  always_comb begin
    outstanding_d = outstanding_q;
    if (quiet_q == '0) begin
      outstanding_d = COUNT_W'(write_ptr_q - read_ptr_d) + COUNT_W'(seq_admit);
    end else if (seq_admit && !walk_fifo_pop) begin
      outstanding_d = outstanding_q + COUNT_W'(1);
    end else if (!seq_admit && walk_fifo_pop) begin
      outstanding_d = outstanding_q - COUNT_W'(1);
    end
  end

  assign credit_d = outstanding_d < COUNT_W'(CODER_FIFO);

  // lines of a block follow its header, line 0 in the header's cycle
  always_comb begin
    line_slot_d  = line_slot_q;
    line_index_d = line_index_q;
    if (block_push) begin
      line_slot_d  = write_ptr_q[SLOT_W-1:0];
      line_index_d = LINE_IDX_W'(mode_bcode_line_valid);
    end else if (mode_bcode_line_valid) begin
      line_index_d = line_index_q + LINE_IDX_W'(1);
    end
  end

  pag_tmr_reg #(
      .WIDTH      (2 * PTR_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_ptr_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (push || walk_fifo_pop),
      .d_i    ({write_ptr_d, read_ptr_d}),
      .q_o    ({write_ptr_q, read_ptr_q}),
      .err_o  (tmr_errors[0])
  );

  // credit resets low and opens in the first cycle after reset
  pag_tmr_reg #(
      .WIDTH      (COUNT_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_credit_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    ({outstanding_d, credit_d}),
      .q_o    ({outstanding_q, credit_q}),
      .err_o  (tmr_errors[1])
  );

  pag_tmr_reg #(
      .WIDTH      (QUIET_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_quiet_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (quiet_d),
      .q_o    (quiet_q),
      .err_o  (tmr_errors[3])
  );

  pag_tmr_reg #(
      .WIDTH      (SLOT_W + LINE_IDX_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_line_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (block_push || mode_bcode_line_valid),
      .d_i    ({line_slot_d, line_index_d}),
      .q_o    ({line_slot_q, line_index_q}),
      .err_o  (tmr_errors[2])
  );

  assign fifo_tmr_error   = |{hdr_errors, tmr_errors};
  assign bcode_seq_credit = credit_q;
  assign fifo_used        = write_ptr_q - read_ptr_q;
  assign fifo_outstanding = outstanding_q;
  assign fifo_walk_empty  = (write_ptr_q == read_ptr_q);

  // ==========================================================================
  // Record headers
  // ==========================================================================
  // Headers are triplicated as well, because an upset in the kind of a
  // queued end record would lose the end word and never retire the frame.
  sym_hdr_t [CODER_FIFO-1:0] hdr_slot_q;

  for (genvar slot = 0; slot < CODER_FIFO; slot++) begin : g_hdr
    pag_tmr_reg #(
        .WIDTH      ($bits(sym_hdr_t)),
        .RESET_VALUE('0),
        .RAD_HARD   (RAD_HARD)
    ) u_hdr_reg (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (push && (write_ptr_q[SLOT_W-1:0] == SLOT_W'(slot))),
        .d_i    (mode_bcode_hdr),
        .q_o    (hdr_slot_q[slot]),
        .err_o  (hdr_errors[slot])
    );
  end

  assign fifo_walk_hdr = hdr_slot_q[read_ptr_q[SLOT_W-1:0]];

  // ==========================================================================
  // Value lines
  // ==========================================================================
  logic [LINE_ADDR_W-1:0] line_write_addr;
  logic [LINE_ADDR_W-1:0] line_read_addr;
  logic [LINE_DATA_W-1:0] line_write_data;
  logic [     CheckW-1:0] line_write_check;
  logic [     StoreW-1:0] line_read_word;

  assign line_write_addr = block_push ? {write_ptr_q[SLOT_W-1:0], LINE_IDX_W'(0)}
                                      : {line_slot_q, line_index_q};
  assign line_read_addr = {read_ptr_q[SLOT_W-1:0], walk_fifo_line};
  assign line_write_data = mode_bcode_line;

  pag_ecc_enc #(
      .DATA_W  (LINE_DATA_W),
      .RAD_HARD(RAD_HARD)
  ) u_line_enc (
      .data_i (line_write_data),
      .check_o(line_write_check)
  );

  // A line is written in the cycle it arrives and read no earlier than the
  // cycle after, because the walker sees a record only once its header has
  // been pushed and reads at most one line per cycle.
  pag_ram_tp #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(StoreW)
  ) u_line_ram (
      .clk    (clk),
      .we_i   (mode_bcode_line_valid),
      .waddr_i(line_write_addr),
      .wdata_i({line_write_check, line_write_data}),
      .re_i   (walk_fifo_read),
      .raddr_i(line_read_addr),
      .rdata_o(line_read_word)
  );

  pag_ecc_dec #(
      .DATA_W  (LINE_DATA_W),
      .RAD_HARD(RAD_HARD)
  ) u_line_dec (
      .data_i (line_read_word[LINE_DATA_W-1:0]),
      .check_i(line_read_word[StoreW-1:LINE_DATA_W]),
      .data_o (fifo_words_line),
      .sec_o  (fifo_line_corrected),
      .ded_o  (fifo_line_uncorrectable)
  );

endmodule
