// ============================================================================
// pag_wstore_bank.sv : one weight bank, triplicated or with parity
// ============================================================================

module pag_wstore_bank
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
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

  // LATENT=0 builds keep the set ID alone
  localparam int FirstWord = LATENT ? 0 : INDEX_SET_ID;
  localparam int LastWord = LATENT ? INDEX_NORM_LIMITS : INDEX_SET_ID;
  localparam int FirstByte = first_byte(FirstWord);
  localparam int StoreBytes = LATENT ? STORE_BYTES : byte_count(SET_ID_MASK);

  logic                      store_err;
  logic [               1:0] read_err;

  // ==========================================================================
  // Write decode
  // ==========================================================================
  logic [LastWord:FirstWord] word_en;
  logic [    APB_DATA_W-1:0] lane_mask;

  for (genvar lane = 0; lane < STRB_W; lane++) begin : g_lane_mask
    assign lane_mask[8*lane+:8] = {8{bus_bank_strb[lane]}};
  end

  for (genvar word = FirstWord; word <= LastWord; word++) begin : g_word_en
    assign word_en[word] = bus_bank_write && (bus_bank_index == BANK_INDEX_W'(word));
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  // A word keeps the bits of its mask, packed from bit 0. NORM_LIMITS keeps
  // its frame limit above its block limit.
  if (RAD_HARD) begin : g_tmr
    logic [LastWord:FirstWord] word_err;

    // One triplicated register per word. Each copy merges a write into its
    // own feedback vote, so that a transient in one voter reaches one copy
    // only.
    for (genvar word = FirstWord; word <= LastWord; word++) begin : g_word
      localparam int Width = word_width(word);
      localparam logic [APB_DATA_W-1:0] ResetBits = word_bits(word, DEFAULT_WORDS[word]);

      logic [Width-1:0]            write_bits;
      logic [Width-1:0]            write_mask;
      logic [      2:0][Width-1:0] word_state;
      logic [      2:0][Width-1:0] word_d;
      logic [Width-1:0]            word_q;

      if (word == INDEX_NORM_LIMITS) begin : g_limits
        assign write_bits = {
          bus_bank_wdata[FRAME_LIMIT_LSB+:NORM_COUNT_W], bus_bank_wdata[BLOCK_LIMIT_LSB+:NORM_W]
        };
        assign write_mask = {
          lane_mask[FRAME_LIMIT_LSB+:NORM_COUNT_W], lane_mask[BLOCK_LIMIT_LSB+:NORM_W]
        };
      end else begin : g_low
        assign write_bits = bus_bank_wdata[Width-1:0];
        assign write_mask = lane_mask[Width-1:0];
      end

      for (genvar copy = 0; copy < 3; copy++) begin : g_copy
        assign word_d[copy] = (word_state[copy] & ~write_mask) | (write_bits & write_mask);
      end

      pag_tmr_loop #(
          .WIDTH      (Width),
          .RESET_VALUE(ResetBits[Width-1:0]),
          .RAD_HARD   (1'b1)
      ) u_word (
          .clk    (clk),
          .rst_n_i(rst_tmr_n),
          .en_i   ({3{word_en[word]}}),
          .d_i    (word_d),
          .state_o(word_state),
          .q_o    (word_q),
          .err_o  (word_err[word])
      );

      assign bank_words[word] = word_view(word, APB_DATA_W'(word_q));
    end

    assign store_err     = |word_err;
    assign bank_in_error = 1'b0;

  end else begin : g_parity
    // Single copy with even parity per byte. Nothing repairs a flipped byte,
    // so its error is reported once and a flag holds it until the byte is
    // written.
    logic [StoreBytes-1:0] byte_err;
    logic [StoreBytes-1:0] flag_q;
    logic [StoreBytes-1:0] flag_d;
    logic [StoreBytes-1:0] byte_en;

    for (genvar word = FirstWord; word <= LastWord; word++) begin : g_word
      localparam int Width = word_width(word);
      localparam logic [APB_DATA_W-1:0] Mask = word_mask(word);
      localparam logic [APB_DATA_W-1:0] ResetBits = word_bits(word, DEFAULT_WORDS[word]);
      localparam int Bytes = byte_count(Mask);
      localparam int WordByte = first_byte(word) - FirstByte;

      logic [Width-1:0] write_bits;
      logic [Width-1:0] write_mask;
      logic [Width-1:0] copy0_q;
      logic [Bytes-1:0] parity_q;
      logic [Bytes-1:0] parity_bad;
      logic [Bytes-1:0] reported_q;
      logic [Bytes-1:0] lane_en;

      if (word == INDEX_NORM_LIMITS) begin : g_limits
        assign write_bits = {
          bus_bank_wdata[FRAME_LIMIT_LSB+:NORM_COUNT_W], bus_bank_wdata[BLOCK_LIMIT_LSB+:NORM_W]
        };
        assign write_mask = {
          lane_mask[FRAME_LIMIT_LSB+:NORM_COUNT_W], lane_mask[BLOCK_LIMIT_LSB+:NORM_W]
        };
      end else begin : g_low
        assign write_bits = bus_bank_wdata[Width-1:0];
        assign write_mask = lane_mask[Width-1:0];
      end

      assign lane_en = word_en[word] ? bus_bank_strb[Bytes-1:0] : '0;

      always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
        if (!rst_tmr_n[0]) begin
          copy0_q <= ResetBits[Width-1:0];
        end else if (word_en[word]) begin
          copy0_q <= (copy0_q & ~write_mask) | (write_bits & write_mask);
        end
      end

      // byte lane of the word and the kept bits that it holds
      for (genvar lane = 0; lane < Bytes; lane++) begin : g_lane
        localparam int LaneLsb = kept_below(Mask, 8 * lane);
        localparam int LaneW = kept_below(Mask, 8 * lane + 8) - LaneLsb;

        always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
          if (!rst_tmr_n[0]) begin
            parity_q[lane] <= ^ResetBits[LaneLsb+:LaneW];
          end else if (lane_en[lane]) begin
            parity_q[lane] <= ^write_bits[LaneLsb+:LaneW];
          end
        end

        assign parity_bad[lane] = ^{copy0_q[LaneLsb+:LaneW], parity_q[lane]};
      end

      // reported once, as a single-copy register is
      always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
        if (!rst_tmr_n[0]) begin
          reported_q <= '0;
        end else begin
          reported_q <= parity_bad & ~lane_en;
        end
      end

      assign byte_err[WordByte+:Bytes] = parity_bad & ~reported_q;
      assign byte_en[WordByte+:Bytes]  = lane_en;
      assign bank_words[word]          = word_view(word, APB_DATA_W'(copy0_q));
    end

    // Bank error state. The flags are reduced after their registers, so that
    // the write decode reaches the flags alone.
    assign flag_d = (flag_q | byte_err) & ~byte_en;

    always_ff @(posedge clk or negedge rst_tmr_n[0]) begin
      if (!rst_tmr_n[0]) begin
        flag_q <= '0;
      end else begin
        flag_q <= flag_d;
      end
    end

    assign store_err     = |byte_err;
    assign bank_in_error = |flag_q;

    logic unused_reset;
    assign unused_reset = ^rst_tmr_n[2:1];
  end

  // ==========================================================================
  // Word reads
  // ==========================================================================
  // Each reader has its own word mux, so that psel reaches no mux select
  // and the CRC pass never waits for the bus. The word muxes take most of a
  // cycle, so their results are registered before they reach prdata or the
  // CRC step.
  if (LATENT) begin : g_reads
    // The bus index comes from paddr late in the setup phase. Its low bits
    // pick a word in each page of 128 words, which is registered with the
    // page number, and the access phase picks the page.
    localparam int OffsetW = 7;
    localparam int PageW = BANK_INDEX_W - OffsetW;
    localparam int Pages = (BANK_WORDS + 2 ** OffsetW - 1) / 2 ** OffsetW;  // 6

    typedef logic [Pages*2**OffsetW-1:0][APB_DATA_W-1:0] paged_words_t;

    paged_words_t                                  paged_words;
    logic         [     Pages-1:0][APB_DATA_W-1:0] page_words_q;
    logic         [     PageW-1:0]                 page_q;
    logic         [     Pages-1:0]                 page_err;
    logic                                          page_select_err;
    logic         [APB_DATA_W-1:0]                 crc_word;

    // words past the end of the bank read 0
    assign paged_words = $bits(paged_words_t)'(bank_words);

    for (genvar page = 0; page < Pages; page++) begin : g_page
      logic [APB_DATA_W-1:0] page_word;

      assign page_word = paged_words[{PageW'(page), bus_bank_read_index[OffsetW-1:0]}];

      pag_tmr_reg #(
          .WIDTH      (APB_DATA_W),
          .RESET_VALUE('0),
          .RAD_HARD   (RAD_HARD)
      ) u_bus_word (
          .clk    (clk),
          .rst_n_i(rst_tmr_n),
          .en_i   (1'b1),
          .d_i    (page_word),
          .q_o    (page_words_q[page]),
          .err_o  (page_err[page])
      );
    end

    pag_tmr_reg #(
        .WIDTH      (PageW),
        .RESET_VALUE('0),
        .RAD_HARD   (RAD_HARD)
    ) u_bus_page (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (1'b1),
        .d_i    (bus_bank_read_index[BANK_INDEX_W-1:OffsetW]),
        .q_o    (page_q),
        .err_o  (page_select_err)
    );

    always_comb begin
      bank_bus_read_word = '0;
      for (int page = 0; page < Pages; page++) begin
        bank_bus_read_word |= page_words_q[page] & {APB_DATA_W{page_q == PageW'(page)}};
      end
    end

    assign read_err[0] = (|page_err) || page_select_err;

    assign crc_word = (crc_bank_read_index < BANK_INDEX_W'(BANK_WORDS)) ?
        bank_words[crc_bank_read_index] : '0;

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

  end else begin : g_set_id_read
    // Every other word of the bank reads 0, and there is no CRC pass
    logic [SET_ID_W-1:0] set_id_word;
    logic [SET_ID_W-1:0] set_id_word_q;

    for (genvar word = 0; word < BANK_WORDS; word++) begin : g_empty
      if (word != INDEX_SET_ID) begin : g_zero
        assign bank_words[word] = '0;
      end
    end

    assign set_id_word = (bus_bank_read_index == BANK_INDEX_W'(INDEX_SET_ID)) ?
        bank_words[INDEX_SET_ID][SET_ID_W-1:0] : '0;

    pag_tmr_reg #(
        .WIDTH      (SET_ID_W),
        .RESET_VALUE('0),
        .RAD_HARD   (RAD_HARD)
    ) u_bus_word (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (1'b1),
        .d_i    (set_id_word),
        .q_o    (set_id_word_q),
        .err_o  (read_err[0])
    );

    assign bank_bus_read_word = APB_DATA_W'(set_id_word_q);
    assign bank_crc_read_word = '0;
    assign read_err[1]        = 1'b0;

    logic unused_bus;
    assign unused_bus = ^{crc_bank_read_index, bus_bank_wdata[APB_DATA_W-1:SET_ID_W],
                          lane_mask[APB_DATA_W-1:SET_ID_W], bank_words[INDEX_SET_ID][APB_DATA_W-1:SET_ID_W]};
  end

  assign bank_tmr_error = store_err || (|read_err);

endmodule
