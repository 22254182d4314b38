// ============================================================================
// pag_wstore_crc.sv : continuous CRC-32 pass over one bank
// ============================================================================

module pag_wstore_crc
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                    clk,
    input  logic [             2:0] rst_tmr_n,
    input  logic                    crc_restart,
    // word at crc_index, the cycle after the index
    input  logic [  APB_DATA_W-1:0] crc_word,
    output logic [BANK_INDEX_W-1:0] crc_index,
    output logic [            31:0] crc_result,
    output logic                    crc_tmr_error
);

  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [BANK_INDEX_W-1:0] LastIndex = BANK_INDEX_W'(BANK_WORDS - 1);
  // Both banks reset to the default set, whose CRC is known at elaboration
  localparam logic [31:0] DefaultCrc = default_set_crc();

  logic [BANK_INDEX_W-1:0] index_d;
  logic                    last_read;
  logic                    step_q;
  logic                    step_last_q;
  logic [            31:0] running_q;
  logic [            31:0] running_d;
  logic [            31:0] running_next;
  logic                    pass_done;
  logic [             3:0] state_err;

  pag_crc32_step #(
      .BYTES(4)
  ) u_step (
      .crc_i (running_q),
      .data_i(crc_word),
      .crc_o (running_next)
  );

  // ==========================================================================
  // Word index
  // ==========================================================================
  // A write to the bank starts the pass again, so the next result shown is
  // taken over the contents after the write
  assign last_read = (crc_index == LastIndex);

  assign index_d   = (crc_restart || last_read) ? '0 : crc_index + 1'b1;

  pag_tmr_reg #(
      .WIDTH      (BANK_INDEX_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_index (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (index_d),
      .q_o    (crc_index),
      .err_o  (state_err[0])
  );

  // A word read in the cycle of a write holds the old contents and is dropped
  pag_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_pending (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    ({!crc_restart, last_read && !crc_restart}),
      .q_o    ({step_q, step_last_q}),
      .err_o  (state_err[1])
  );

  // ==========================================================================
  // Running CRC and result
  // ==========================================================================
  // The last word of a pass completes it even in the cycle of a write, as
  // every word of the pass was read before the write.
  assign pass_done = step_q && step_last_q;
  assign running_d = (crc_restart || pass_done) ? CrcInit : running_next;

  pag_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(CrcInit),
      .RAD_HARD   (RAD_HARD)
  ) u_running (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (crc_restart || step_q),
      .d_i    (running_d),
      .q_o    (running_q),
      .err_o  (state_err[2])
  );

  pag_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(DefaultCrc),
      .RAD_HARD   (RAD_HARD)
  ) u_result (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (pass_done),
      .d_i    (~running_next),
      .q_o    (crc_result),
      .err_o  (state_err[3])
  );

  assign crc_tmr_error = |state_err;

endmodule
