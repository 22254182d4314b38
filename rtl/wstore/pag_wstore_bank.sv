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

  logic [   STORE_W-1:0] store;
  logic                  store_err;
  logic [APB_DATA_W-1:0] bus_word;
  logic [APB_DATA_W-1:0] crc_word;
  logic [           1:0] read_err;

  // ==========================================================================
  // Write decode
  // ==========================================================================
  logic [BANK_WORDS-1:0] word_en;
  logic [APB_DATA_W-1:0] lane_mask;

  for (genvar lane = 0; lane < STRB_W; lane++) begin : g_lane_mask
    assign lane_mask[8*lane+:8] = {8{bus_bank_strb[lane]}};
  end

  for (genvar word = 0; word < BANK_WORDS; word++) begin : g_word_en
    assign word_en[word] = bus_bank_write && (bus_bank_index == BANK_INDEX_W'(word));
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  if (RAD_HARD) begin : g_tmr
    logic [BANK_WORDS-1:0] word_err;

    // One triplicated register per word. Each copy merges a write into its
    // own feedback vote, so that a transient in one voter reaches one copy
    // only. SH_W_SHIFT[10] keeps t alone and SET_ID its low byte.
    for (genvar word = 0; word < BANK_WORDS; word++) begin : g_word
      localparam int Width = (word == INDEX_T) ? SHIFT_W :
          (word == INDEX_SET_ID) ? SET_ID_W : APB_DATA_W;
      localparam int Lsb = (word == INDEX_SET_ID) ? SET_ID_LSB : APB_DATA_W * word;

      logic [2:0][Width-1:0] word_state;
      logic [2:0][Width-1:0] word_d;

      for (genvar copy = 0; copy < 3; copy++) begin : g_copy
        assign word_d[copy] = (word_state[copy] & ~lane_mask[Width-1:0]) |
            (bus_bank_wdata[Width-1:0] & lane_mask[Width-1:0]);
      end

      pag_tmr_loop #(
          .WIDTH      (Width),
          .RESET_VALUE(DEFAULT_WORDS[word][Width-1:0]),
          .RAD_HARD   (1'b1)
      ) u_word (
          .clk    (clk),
          .rst_n_i(rst_tmr_n),
          .en_i   ({3{word_en[word]}}),
          .d_i    (word_d),
          .state_o(word_state),
          .q_o    (store[Lsb+:Width]),
          .err_o  (word_err[word])
      );
    end

    assign store_err     = |word_err;
    assign bank_in_error = 1'b0;

  end else begin : g_parity
    // Single copy with even parity per byte. Nothing repairs a flipped byte,
    // so its error is reported once and a flag holds it until the byte is
    // written.
    logic [STORE_BYTES-1:0] byte_err;
    logic [STORE_BYTES-1:0] flag_q;
    logic [STORE_BYTES-1:0] flag_d;
    logic [STORE_BYTES-1:0] byte_en;
    logic                   in_error_q;

    for (genvar word = 0; word < BANK_WORDS; word++) begin : g_word
      localparam int Width = (word == INDEX_T) ? SHIFT_W :
          (word == INDEX_SET_ID) ? SET_ID_W : APB_DATA_W;
      localparam int Lsb = (word == INDEX_SET_ID) ? SET_ID_LSB : APB_DATA_W * word;
      localparam int Bytes = (Width + 7) / 8;
      localparam int FirstByte = (word == INDEX_SET_ID) ? BYTE_SET_ID : STRB_W * word;

      logic [Width-1:0] copy0_q;
      logic [Bytes-1:0] parity_q;
      logic [Bytes-1:0] parity_bad;
      logic [Bytes-1:0] reported_q;
      logic [Bytes-1:0] lane_en;

      assign lane_en = word_en[word] ? bus_bank_strb[Bytes-1:0] : '0;

      always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
        if (!rst_tmr_n[0]) begin
          copy0_q <= DEFAULT_WORDS[word][Width-1:0];
        end else if (word_en[word]) begin
          copy0_q <= (copy0_q & ~lane_mask[Width-1:0]) |
              (bus_bank_wdata[Width-1:0] & lane_mask[Width-1:0]);
        end
      end

      for (genvar lane = 0; lane < Bytes; lane++) begin : g_lane
        localparam int LaneW = (Width < 8) ? Width : 8;

        always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
          if (!rst_tmr_n[0]) begin
            parity_q[lane] <= ^DEFAULT_WORDS[word][8*lane+:LaneW];
          end else if (lane_en[lane]) begin
            parity_q[lane] <= ^bus_bank_wdata[8*lane+:LaneW];
          end
        end

        assign parity_bad[lane] = ^{copy0_q[8*lane+:LaneW], parity_q[lane]};
      end

      // reported once, as a single-copy register is
      always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
        if (!rst_tmr_n[0]) begin
          reported_q <= '0;
        end else begin
          reported_q <= parity_bad & ~lane_en;
        end
      end

      assign byte_err[FirstByte+:Bytes] = parity_bad & ~reported_q;
      assign byte_en[FirstByte+:Bytes]  = lane_en;
      assign store[Lsb+:Width]          = copy0_q;
    end

    // bank error state
    assign flag_d = (flag_q | byte_err) & ~byte_en;

    always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) begin
        flag_q     <= '0;
        in_error_q <= 1'b0;
      end else begin
        flag_q     <= flag_d;
        in_error_q <= |flag_d;
      end
    end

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
