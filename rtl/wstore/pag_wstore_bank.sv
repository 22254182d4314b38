// ============================================================================
// pag_wstore_bank.sv : one weight bank, triplicated or with parity
// ============================================================================

module pag_wstore_bank
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                           clk,
    input  logic        [             2:0] rst_tmr_n,
    // register write, already accepted
    input  logic                           bus_bank_write,
    input  logic        [BANK_INDEX_W-1:0] bus_bank_index,
    input  logic        [  APB_DATA_W-1:0] bus_bank_wdata,
    input  logic        [      STRB_W-1:0] bus_bank_strb,
    // word reads for the APB and the CRC pass, data the cycle after the index
    input  logic        [BANK_INDEX_W-1:0] bus_bank_read_index,
    output logic        [  APB_DATA_W-1:0] bank_bus_read_word,
    input  logic        [BANK_INDEX_W-1:0] crc_bank_read_index,
    output logic        [  APB_DATA_W-1:0] bank_crc_read_word,
    // voted contents
    output bank_words_t                    bank_words,
    output logic                           bank_tmr_error,
    output logic                           bank_in_error
);

  logic [BANK_WORDS-1:0][STRB_W-1:0] word_byte_en;
  logic [ STORE_BYTES-1:0]           byte_en;
  logic [     STORE_W-1:0]           write_mask;
  logic [     STORE_W-1:0]           write_data;
  logic [     STORE_W-1:0]           store;
  logic                              store_err;
  logic [  APB_DATA_W-1:0]           bus_word;
  logic [  APB_DATA_W-1:0]           crc_word;
  logic [             1:0]           read_err;

  // ==========================================================================
  // Write decode
  // ==========================================================================
  always_comb begin
    for (int word = 0; word < BANK_WORDS; word++) begin
      word_byte_en[word] = (bus_bank_write && (bus_bank_index == BANK_INDEX_W'(word))) ?
          bus_bank_strb : '0;
    end
  end

  assign byte_en = {word_byte_en[INDEX_SET_ID][0], word_byte_en[INDEX_T][0],
                    word_byte_en[FULL_WORDS-1:0]};

  always_comb begin
    for (int lane = 0; lane < FULL_WORDS * STRB_W; lane++) begin
      write_mask[8*lane+:8] = {8{byte_en[lane]}};
    end
    write_mask[T_LSB+:SHIFT_W]     = {SHIFT_W{byte_en[BYTE_T]}};
    write_mask[SET_ID_LSB+:SET_ID_W] = {SET_ID_W{byte_en[BYTE_SET_ID]}};
  end

  assign write_data = {bus_bank_wdata[SET_ID_W-1:0], bus_bank_wdata[SHIFT_W-1:0],
                       {FULL_WORDS{bus_bank_wdata}}};

  // ==========================================================================
  // Storage
  // ==========================================================================
  if (RAD_HARD) begin : g_tmr
    logic [2:0][STORE_W-1:0] store_state;
    logic [2:0][STORE_W-1:0] store_d;

    // Each copy merges the write into its own feedback vote, so that a
    // transient in one voter reaches one copy only.
    for (genvar copy = 0; copy < 3; copy++) begin : g_copy
      assign store_d[copy] = (store_state[copy] & ~write_mask) | (write_data & write_mask);
    end

    pag_tmr_loop #(
        .WIDTH      (STORE_W),
        .RESET_VALUE(DEFAULT_STORE),
        .RAD_HARD   (1'b1)
    ) u_store (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   ({3{bus_bank_write}}),
        .d_i    (store_d),
        .state_o(store_state),
        .q_o    (store),
        .err_o  (store_err)
    );

    assign bank_in_error = 1'b0;

  end else begin : g_parity
    // Single copy with even parity per byte. Nothing repairs a flipped byte,
    // so its error is reported once and a flag holds it until the byte is
    // written.
    logic [    STORE_W-1:0] copy0_q;
    logic [STORE_BYTES-1:0] parity_q;
    logic [STORE_BYTES-1:0] parity_d;
    logic [STORE_BYTES-1:0] write_parity;
    logic [STORE_BYTES-1:0] stored_parity;
    logic [STORE_BYTES-1:0] parity_bad;
    logic [STORE_BYTES-1:0] reported_q;
    logic [STORE_BYTES-1:0] byte_err;
    logic [STORE_BYTES-1:0] flag_q;
    logic [STORE_BYTES-1:0] flag_d;
    logic                   in_error_q;
    logic [     STRB_W-1:0] lane_parity;

    for (genvar lane = 0; lane < STRB_W; lane++) begin : g_lane
      assign lane_parity[lane] = ^bus_bank_wdata[8*lane+:8];
    end

    assign write_parity = {^bus_bank_wdata[SET_ID_W-1:0], ^bus_bank_wdata[SHIFT_W-1:0],
                           {FULL_WORDS{lane_parity}}};
    assign parity_d     = (parity_q & ~byte_en) | (write_parity & byte_en);

    always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) begin
        copy0_q  <= DEFAULT_STORE;
        parity_q <= parity_of(DEFAULT_STORE);
      end else if (bus_bank_write) begin
        copy0_q  <= (copy0_q & ~write_mask) | (write_data & write_mask);
        parity_q <= parity_d;
      end
    end

    assign stored_parity = parity_of(copy0_q);
    assign parity_bad    = stored_parity ^ parity_q;

    // reported once, as a single-copy register is
    always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) begin
        reported_q <= '0;
      end else begin
        reported_q <= parity_bad & ~byte_en;
      end
    end

    assign byte_err = parity_bad & ~reported_q;
    assign flag_d   = (flag_q | byte_err) & ~byte_en;

    // bank error state
    always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) begin
        flag_q     <= '0;
        in_error_q <= 1'b0;
      end else begin
        flag_q     <= flag_d;
        in_error_q <= |flag_d;
      end
    end

    assign store         = copy0_q;
    assign store_err     = |byte_err;
    assign bank_in_error = in_error_q;

    logic unused_reset;
    assign unused_reset = ^rst_tmr_n[2:1];
  end

  // ==========================================================================
  // Word reads
  // ==========================================================================
  // Each reader has its own word mux, so that psel reaches no mux select
  // and the CRC pass never waits for the bus
  assign bank_words = store_words(store);
  assign bus_word   = (bus_bank_read_index < BANK_INDEX_W'(BANK_WORDS)) ?
      bank_words[bus_bank_read_index] : '0;
  assign crc_word   = (crc_bank_read_index < BANK_INDEX_W'(BANK_WORDS)) ?
      bank_words[crc_bank_read_index] : '0;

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

  assign bank_tmr_error = store_err || (|read_err);

endmodule
