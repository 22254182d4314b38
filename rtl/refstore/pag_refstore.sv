// ============================================================================
// pag_refstore.sv : reference picture store and poison map
// ============================================================================

module pag_refstore
  import pag_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic          [2:0] rst_tmr_n,
    // block-slot pipeline
    input  rec_t                seq_core_rec,
    input  wb_t                 mode_refstore_wb,
    output logic                refstore_mode_line_valid,
    output line_t               refstore_mode_line,
    output logic                refstore_mode_ded,
    output logic                refstore_mode_poison,
    // monitor
    output refstore_evt_t       refstore_mon_evt,
    output log_req_t            refstore_mon_log
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int CheckWidth = ecc_check_w(LINE_W, RAD_HARD);
  localparam int WordWidth = LINE_W + CheckWidth;
  localparam int BankDepth = 4096;
  localparam int BankAddrWidth = $clog2(BankDepth);
  localparam int NumBanks = 2;
  localparam int NumBlocks = MAX_BLOCKS * MAX_BLOCKS;
  localparam int BlockIndexWidth = 2 * BCOORD_W;
  localparam logic [LINE_IDX_W-1:0] LastLine = LINE_IDX_W'(BLK_DIM - 1);
  localparam int SyndromeWidth = pag_secded_pkg::check_width(LINE_W);
  localparam int Syndromes = 2 ** SyndromeWidth;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [WordWidth-1:0] bank_word_t;

  // Picture row y = 8 * brow + line sits in bank y[0] at word (y >> 1) * 32 + bcol
  function automatic bank_addr_t bank_address(input logic [BCOORD_W-1:0] brow,
                                              input logic [LINE_IDX_W-2:0] line_pair,
                                              input logic [BCOORD_W-1:0] bcol);
    return {brow, line_pair, bcol};
  endfunction

  // Correctable SECDED syndromes of a line: one data column or one check bit
  function automatic logic [Syndromes-1:0] correctable_syndromes();
    logic [Syndromes-1:0] correctable;
    int                   column;
    correctable = '0;
    column = 0;
    for (int bit_index = 0; bit_index < LINE_W; bit_index++) begin
      column = pag_secded_pkg::next_column(SyndromeWidth, column);
      correctable[column] = 1'b1;
    end
    for (int bit_index = 0; bit_index < SyndromeWidth; bit_index++) begin
      correctable[2**bit_index] = 1'b1;
    end
    return correctable;
  endfunction

  function automatic logic [BlockIndexWidth-1:0] block_index(input logic [BCOORD_W-1:0] brow,
                                                             input logic [BCOORD_W-1:0] bcol);
    return {brow, bcol};
  endfunction

  // ==========================================================================
  // Poison map
  // ==========================================================================
  logic [      NumBlocks-1:0] poison_q;
  logic [      NumBlocks-1:0] poison_d;
  logic [      NumBlocks-1:0] poison_set_mask;
  logic [      NumBlocks-1:0] poison_clear_mask;
  logic                       poison_en;
  logic                       poison_err;
  logic                       poison_clear;
  logic                       poison_set;
  logic [BlockIndexWidth-1:0] poison_set_index;

  // Only line 0 of an INTRA write-back clears the bit. The next block at these
  // coordinates can read its first lines while the later ones are still
  // being written back, so an error it finds then must stay set.
  assign poison_clear = mode_refstore_wb.valid && mode_refstore_wb.intra
      && (mode_refstore_wb.line == '0);

  always_comb begin
    poison_set_mask = '0;
    poison_clear_mask = '0;
    poison_set_mask[poison_set_index] = poison_set;
    poison_clear_mask[block_index(mode_refstore_wb.brow, mode_refstore_wb.bcol)] = poison_clear;
  end

  // set wins over clear
  assign poison_d  = (poison_q & ~poison_clear_mask) | poison_set_mask;
  assign poison_en = poison_set || poison_clear;

  pag_tmr_reg #(
      .WIDTH      (NumBlocks),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_poison (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (poison_en),
      .d_i    (poison_d),
      .q_o    (poison_q),
      .err_o  (poison_err)
  );

  // ==========================================================================
  // Read, cycles A+1 to A+8
  // ==========================================================================
  logic                        read_start;
  logic                        read_active_q;
  logic       [LINE_IDX_W-1:0] read_line_q;
  logic       [  BCOORD_W-1:0] read_brow_q;
  logic       [  BCOORD_W-1:0] read_bcol_q;
  logic                        read_ignore_q;
  logic                        read_poison_q;
  bank_addr_t                  read_addr;

  assign read_start = seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK);

  // record fields for the other units
  logic unused_rec_fields;
  assign unused_rec_fields = ^{
    seq_core_rec.tag,
    seq_core_rec.half,
    seq_core_rec.first,
    seq_core_rec.last,
    seq_core_rec.owed,
    seq_core_rec.bad_rows,
    seq_core_rec.abort_skip,
    seq_core_rec.truncated,
    seq_core_rec.aborted
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_line_q   <= '0;
    end else if (read_start) begin
      read_active_q <= 1'b1;
      read_line_q   <= '0;
    end else if (read_active_q) begin
      read_active_q <= (read_line_q != LastLine);
      read_line_q   <= read_line_q + 1'b1;
    end
  end

  // poison bit as it stands at admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_brow_q   <= '0;
      read_bcol_q   <= '0;
      read_ignore_q <= 1'b0;
      read_poison_q <= 1'b0;
    end else if (read_start) begin
      read_brow_q   <= seq_core_rec.brow;
      read_bcol_q   <= seq_core_rec.bcol;
      read_ignore_q <= seq_core_rec.ecc_ignore;
      read_poison_q <= poison_q[block_index(seq_core_rec.brow, seq_core_rec.bcol)];
    end
  end

  assign read_addr = bank_address(read_brow_q, read_line_q[LINE_IDX_W-1:1], read_bcol_q);

  // ==========================================================================
  // Write-back, request in A+LAT_WB+r, SRAM write one cycle later
  // ==========================================================================
  logic                        write_valid_q;
  logic       [  BCOORD_W-1:0] write_brow_q;
  logic       [  BCOORD_W-1:0] write_bcol_q;
  logic       [LINE_IDX_W-1:0] write_line_q;
  line_t                       write_pix_q;
  logic       [CheckWidth-1:0] write_check;
  bank_addr_t                  write_addr;
  bank_word_t                  write_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= mode_refstore_wb.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_brow_q <= '0;
      write_bcol_q <= '0;
      write_line_q <= '0;
      write_pix_q  <= '0;
    end else if (mode_refstore_wb.valid) begin
      write_brow_q <= mode_refstore_wb.brow;
      write_bcol_q <= mode_refstore_wb.bcol;
      write_line_q <= mode_refstore_wb.line;
      write_pix_q  <= mode_refstore_wb.pix;
    end
  end

  pag_ecc_enc #(
      .DATA_W  (LINE_W),
      .RAD_HARD(RAD_HARD)
  ) u_ecc_enc (
      .data_i (LINE_W'(write_pix_q)),
      .check_o(write_check)
  );

  assign write_addr = bank_address(write_brow_q, write_line_q[LINE_IDX_W-1:1], write_bcol_q);
  assign write_word = {write_check, write_pix_q};

  // ==========================================================================
  // Banks by picture-row parity
  // ==========================================================================
  // Read and write of one cycle are LAT_WB cycles apart in the slot schedule,
  // an odd number, so they always address opposite banks. Should they ever
  // meet, the write is kept and the checker flags the cycle.
  logic       [NumBanks-1:0] bank_read_en;
  logic       [NumBanks-1:0] bank_write_en;
  logic       [NumBanks-1:0] bank_en;
  bank_addr_t [NumBanks-1:0] bank_addr;
  bank_word_t [NumBanks-1:0] bank_rdata;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_read_en[bank]  = read_active_q && (read_line_q[0] == bank[0]);
      bank_write_en[bank] = write_valid_q && (write_line_q[0] == bank[0]);
      bank_en[bank]       = bank_read_en[bank] || bank_write_en[bank];
      bank_addr[bank]     = bank_write_en[bank] ? write_addr : read_addr;
    end
  end

  // even picture rows
  pag_ram_sp #(
      .DEPTH(BankDepth),
      .WIDTH(WordWidth)
  ) u_bank0 (
      .clk    (clk),
      .en_i   (bank_en[0]),
      .we_i   (bank_write_en[0]),
      .addr_i (bank_addr[0]),
      .wdata_i(write_word),
      .rdata_o(bank_rdata[0])
  );

  // odd picture rows
  pag_ram_sp #(
      .DEPTH(BankDepth),
      .WIDTH(WordWidth)
  ) u_bank1 (
      .clk    (clk),
      .en_i   (bank_en[1]),
      .we_i   (bank_write_en[1]),
      .addr_i (bank_addr[1]),
      .wdata_i(write_word),
      .rdata_o(bank_rdata[1])
  );

  // ==========================================================================
  // Check, cycles A+2 to A+9
  // ==========================================================================
  logic                 check_valid_q;
  logic                 check_bank_q;
  logic                 check_first_q;
  logic  [BCOORD_W-1:0] check_brow_q;
  logic  [BCOORD_W-1:0] check_bcol_q;
  logic                 check_ignore_q;
  logic                 check_poison_q;
  logic  [  LINE_W-1:0] check_data;
  line_t                check_line;
  logic                 check_sec;
  logic                 check_ded;
  logic                 check_corrected;
  logic                 check_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= read_active_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_bank_q   <= 1'b0;
      check_first_q  <= 1'b0;
      check_brow_q   <= '0;
      check_bcol_q   <= '0;
      check_ignore_q <= 1'b0;
      check_poison_q <= 1'b0;
    end else if (read_active_q) begin
      check_bank_q   <= read_line_q[0];
      check_first_q  <= (read_line_q == '0);
      check_brow_q   <= read_brow_q;
      check_bcol_q   <= read_bcol_q;
      check_ignore_q <= read_ignore_q;
      check_poison_q <= read_poison_q;
    end
  end

  // Each bank has its own decoder and the results are chosen after it, so
  // that no choice stands between the late SRAM output and the syndrome.
  logic [NumBanks-1:0][LINE_W-1:0] bank_data;
  logic [NumBanks-1:0]             bank_sec;
  logic [NumBanks-1:0]             bank_ded;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check
    logic decoder_sec;
    logic decoder_ded;

    pag_ecc_dec #(
        .DATA_W  (LINE_W),
        .RAD_HARD(RAD_HARD)
    ) u_ecc_dec (
        .data_i (bank_rdata[bank][LINE_W-1:0]),
        .check_i(bank_rdata[bank][WordWidth-1:LINE_W]),
        .data_o (bank_data[bank]),
        .sec_o  (decoder_sec),
        .ded_o  (decoder_ded)
    );

    if (RAD_HARD) begin : g_flags
      // The decoder ORs its 80 column matches into the flags. The same flags
      // are read here from a table of the 8-bit syndrome, which gives the
      // late SRAM output a shorter path to refstore_mode_ded.
      localparam logic [Syndromes-1:0] Correctable = correctable_syndromes();

      logic [SyndromeWidth-1:0] check_calc;
      logic [SyndromeWidth-1:0] syndrome;
      logic                     unused_decoder_flags;

      pag_secded_enc #(
          .DATA_W(LINE_W)
      ) u_syndrome (
          .data_i (bank_rdata[bank][LINE_W-1:0]),
          .check_o(check_calc)
      );

      assign syndrome             = check_calc ^ bank_rdata[bank][WordWidth-1:LINE_W];
      assign bank_sec[bank]       = Correctable[syndrome];
      assign bank_ded[bank]       = (syndrome != '0) && !Correctable[syndrome];
      assign unused_decoder_flags = decoder_sec ^ decoder_ded;
    end else begin : g_flags
      assign bank_sec[bank] = decoder_sec;
      assign bank_ded[bank] = decoder_ded;
    end
  end

  assign check_data          = bank_data[check_bank_q];
  assign check_sec           = bank_sec[check_bank_q];
  assign check_ded           = bank_ded[check_bank_q];
  assign check_line          = line_t'(check_data);

  // ECC results of fresh rows and abort blocks are dropped
  assign check_corrected     = check_valid_q && check_sec && !check_ignore_q;
  assign check_uncorrectable = check_valid_q && check_ded && !check_ignore_q;

  // ==========================================================================
  // Outputs, cycles A+3 to A+10
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refstore_mode_line_valid <= 1'b0;
      refstore_mode_ded        <= 1'b0;
      refstore_mode_poison     <= 1'b0;
    end else begin
      refstore_mode_line_valid <= check_valid_q;
      refstore_mode_ded        <= check_uncorrectable;
      refstore_mode_poison     <= check_valid_q && check_poison_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refstore_mode_line <= '0;
    end else if (check_valid_q) begin
      refstore_mode_line <= check_line;
    end
  end

  // ==========================================================================
  // Result, cycles A+3 to A+10
  // ==========================================================================
  // The ECC result is registered once more before the poison map and the
  // monitor read it, so that the decoder path ends at the line outputs.
  logic                result_valid_q;
  logic                result_first_q;
  logic                result_corrected_q;
  logic                result_uncorrectable_q;
  logic [BCOORD_W-1:0] result_brow_q;
  logic [BCOORD_W-1:0] result_bcol_q;
  logic                result_logged_q;
  logic                result_log;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q         <= 1'b0;
      result_corrected_q     <= 1'b0;
      result_uncorrectable_q <= 1'b0;
    end else begin
      result_valid_q         <= check_valid_q;
      result_corrected_q     <= check_corrected;
      result_uncorrectable_q <= check_uncorrectable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_first_q <= 1'b0;
      result_brow_q  <= '0;
      result_bcol_q  <= '0;
    end else if (check_valid_q) begin
      result_first_q <= check_first_q;
      result_brow_q  <= check_brow_q;
      result_bcol_q  <= check_bcol_q;
    end
  end

  // one log entry per block
  assign result_log = result_uncorrectable_q && (result_first_q || !result_logged_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_logged_q <= 1'b0;
    end else if (result_valid_q) begin
      result_logged_q <= result_uncorrectable_q || (result_logged_q && !result_first_q);
    end
  end

  // poison set in the cycle after the line outputs
  assign poison_set       = result_uncorrectable_q;
  assign poison_set_index = block_index(result_brow_q, result_bcol_q);

  // ==========================================================================
  // Monitor, cycles A+4 to A+11
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refstore_mon_evt <= '0;
      refstore_mon_log <= '0;
    end else begin
      refstore_mon_evt.ref_corrected     <= result_corrected_q;
      refstore_mon_evt.ref_uncorrectable <= result_uncorrectable_q;
      refstore_mon_evt.tmr_error         <= poison_err;
      refstore_mon_log.valid             <= result_log;
      refstore_mon_log.code              <= LOG_REF_UNCORR;
      refstore_mon_log.detail            <= 24'({result_bcol_q, result_brow_q});
    end
  end

endmodule
