// ============================================================================
// pag_wstore_bank.sv : one triplicated weight bank
// ============================================================================

module pag_wstore_bank
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                              clk,
    input  logic   [                     2:0] rst_tmr_n,
    // register write, already accepted
    input  logic                              bus_bank_write,
    input  logic   [        BANK_INDEX_W-1:0] bus_bank_index,
    input  logic   [          APB_DATA_W-1:0] bus_bank_wdata,
    input  logic   [              STRB_W-1:0] bus_bank_strb,
    // weight read for the APB and word read for the CRC pass, data the cycle
    // after the index
    input  logic   [$clog2(WEIGHT_WORDS)-1:0] bus_bank_read_index,
    output logic   [          APB_DATA_W-1:0] bank_bus_read_word,
    input  logic   [        BANK_INDEX_W-1:0] crc_bank_read_index,
    output logic   [          APB_DATA_W-1:0] bank_crc_read_word,
    // contents
    output wbank_t                            bank,
    output logic                              bank_tmr_error,
    output logic                              bank_in_error
);

  localparam int ShiftWords = 2;

  logic [WEIGHT_WORDS-1:0][APB_DATA_W-1:0] weight_word;
  logic [  ShiftWords-1:0][APB_DATA_W-1:0] shift_word;
  logic [     SHIFT_W-1:0]                 dec_shift;
  logic [    SET_ID_W-1:0]                 set_id;
  logic [WEIGHT_WORDS-1:0][    STRB_W-1:0] weight_en;
  logic [WEIGHT_WORDS-1:0][    STRB_W-1:0] weight_err;
  logic [  ShiftWords-1:0][    STRB_W-1:0] shift_en;
  logic [  ShiftWords-1:0][    STRB_W-1:0] shift_err;
  logic [             1:0]                 misc_en;
  logic [             1:0]                 misc_err;
  logic [  BANK_WORDS-1:0][APB_DATA_W-1:0] bank_word;
  logic [  APB_DATA_W-1:0]                 bus_word;
  logic [  APB_DATA_W-1:0]                 crc_word;
  logic [             1:0]                 read_err;

  // ==========================================================================
  // Weights, one triplicated register per byte
  // ==========================================================================
  for (genvar word = 0; word < WEIGHT_WORDS; word++) begin : g_word
    for (genvar lane = 0; lane < STRB_W; lane++) begin : g_byte
      assign weight_en[word][lane] = bus_bank_write && (bus_bank_index == BANK_INDEX_W'(word))
          && bus_bank_strb[lane];

      pag_tmr_reg #(
          .WIDTH      (8),
          .RESET_VALUE(DEFAULT_WORDS[word][8*lane+:8]),
          .RAD_HARD   (RAD_HARD)
      ) u_byte (
          .clk(clk),
          .rst_n_i(rst_tmr_n),
          .en_i(weight_en[word][lane]),
          .d_i(bus_bank_wdata[8*lane+:8]),
          .q_o(weight_word[word][8*lane+:8]),
          .err_o(weight_err[word][lane])
      );
    end
  end

  // ==========================================================================
  // Shifts and set ID
  // ==========================================================================
  for (genvar word = 0; word < ShiftWords; word++) begin : g_shift
    for (genvar lane = 0; lane < STRB_W; lane++) begin : g_byte
      assign shift_en[word][lane] = bus_bank_write
          && (bus_bank_index == BANK_INDEX_W'(INDEX_SHIFT0 + word)) && bus_bank_strb[lane];

      pag_tmr_reg #(
          .WIDTH      (8),
          .RESET_VALUE(DEFAULT_SHIFT_WORD[8*lane+:8]),
          .RAD_HARD   (RAD_HARD)
      ) u_byte (
          .clk(clk),
          .rst_n_i(rst_tmr_n),
          .en_i(shift_en[word][lane]),
          .d_i(bus_bank_wdata[8*lane+:8]),
          .q_o(shift_word[word][8*lane+:8]),
          .err_o(shift_err[word][lane])
      );
    end
  end

  assign misc_en[0] = bus_bank_write && (bus_bank_index == BANK_INDEX_W'(INDEX_DEC_SHIFT))
      && bus_bank_strb[0];
  assign misc_en[1] = bus_bank_write && (bus_bank_index == BANK_INDEX_W'(INDEX_SET_ID))
      && bus_bank_strb[0];

  pag_tmr_reg #(
      .WIDTH      (SHIFT_W),
      .RESET_VALUE(SHIFT_RESET),
      .RAD_HARD   (RAD_HARD)
  ) u_dec_shift (
      .clk(clk),
      .rst_n_i(rst_tmr_n),
      .en_i(misc_en[0]),
      .d_i(bus_bank_wdata[SHIFT_W-1:0]),
      .q_o(dec_shift),
      .err_o(misc_err[0])
  );

  pag_tmr_reg #(
      .WIDTH      (SET_ID_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_set_id (
      .clk(clk),
      .rst_n_i(rst_tmr_n),
      .en_i(misc_en[1]),
      .d_i(bus_bank_wdata[SET_ID_W-1:0]),
      .q_o(set_id),
      .err_o(misc_err[1])
  );

  // ==========================================================================
  // Word read
  // ==========================================================================
  // Each reader has its own word mux, so that psel reaches no mux select
  // and the CRC pass never waits for the bus
  assign bank_word[WEIGHT_WORDS-1:0]  = weight_word;
  assign bank_word[INDEX_SHIFT0]      = shift_word[0];
  assign bank_word[INDEX_SHIFT1]      = shift_word[1];
  assign bank_word[INDEX_DEC_SHIFT]   = APB_DATA_W'(dec_shift);
  assign bank_word[INDEX_SET_ID]      = APB_DATA_W'(set_id);

  // The bus reads weights alone this way, the other bank words go by their
  // registers' own read mux
  assign bus_word = weight_word[bus_bank_read_index];
  assign crc_word = (crc_bank_read_index < BANK_INDEX_W'(BANK_WORDS)) ?
      bank_word[crc_bank_read_index] : '0;

  // The word muxes take most of a cycle, so their results are registered
  // before they reach prdata or the CRC step
  pag_tmr_reg #(
      .WIDTH      (APB_DATA_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_bus_word (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (bus_word),
      .q_o    (bank_bus_read_word),
      .err_o  (read_err[0])
  );

  pag_tmr_reg #(
      .WIDTH      (APB_DATA_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_crc_word (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (crc_word),
      .q_o    (bank_crc_read_word),
      .err_o  (read_err[1])
  );

  assign bank.weight    = weight_word;
  assign bank.shift     = shift_word;
  assign bank.dec_shift = dec_shift;
  assign bank.set_id    = set_id;

  assign bank_tmr_error = (|weight_err) || (|shift_err) || (|misc_err) || (|read_err);

  // ==========================================================================
  // Bank error state
  // ==========================================================================
  // In RAD_HARD=0 a parity error is reported once and nothing repairs the
  // byte, so each byte keeps a flag from its report until its next write.
  // The bus and CRC read registers are rewritten every cycle and have none.
  if (RAD_HARD) begin : g_no_error_state
    assign bank_in_error = 1'b0;
  end else begin : g_error_state
    localparam int FlagW = (WEIGHT_WORDS + ShiftWords) * STRB_W + 2;

    logic [FlagW-1:0] flag_q;
    logic [FlagW-1:0] flag_d;
    logic             in_error_q;

    assign flag_d = (flag_q | {misc_err, shift_err, weight_err}) & ~{misc_en, shift_en, weight_en};

    always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) begin
        flag_q     <= '0;
        in_error_q <= 1'b0;
      end else begin
        flag_q     <= flag_d;
        in_error_q <= |flag_d;
      end
    end

    assign bank_in_error = in_error_q;
  end

endmodule
