// ============================================================================
// pag_link.sv : output buffer, packetizer and link port
// ============================================================================

module pag_link
  import pag_pkg::*;
  import pag_link_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic      [       2:0] rst_tmr_n,
    // coded output
    output logic      [WORD_W-1:0] m_axis_tdata,
    output logic                   m_axis_tlast,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    // coder writes
    input  ob_wr_t                 bcode_link_wr,
    output logic      [ OCC_W-1:0] link_bcode_space,
    output logic      [ OCC_W-1:0] link_core_occupancy,
    // configuration
    input  misc_cfg_t              wstore_link_misc_cfg,
    // monitor
    output link_evt_t              link_mon_evt,
    output log_req_t               link_mon_log
);

  localparam int CheckWidth = ecc_check_w(WORD_W, RAD_HARD);
  localparam int RamWidth = CheckWidth + WORD_W;
  localparam logic [OCC_W-1:0] BufferWords = OCC_W'(OB_DEPTH);

  // write side
  logic        [    OB_ADDR_W-1:0]                wr_ptr_q;
  logic        [              2:0][OB_ADDR_W-1:0] wr_ptr_state;
  logic        [              2:0][OB_ADDR_W-1:0] wr_ptr_next;
  logic        [        OCC_W-1:0]                occupancy_q;
  logic        [              2:0][    OCC_W-1:0] occupancy_state;
  logic        [              2:0][    OCC_W-1:0] occupancy_next;
  logic        [        OCC_W-1:0]                space_q;
  logic        [              2:0][    OCC_W-1:0] space_state;
  logic        [              2:0][    OCC_W-1:0] space_next;
  logic        [              2:0][          2:0] wr_taken_copy;
  logic        [              2:0]                read_copy;
  logic        [              2:0][OB_ADDR_W-1:0] behind_copy;
  logic        [              2:0][    OCC_W-1:0] realigned_copy;
  logic        [              2:0][    OCC_W-1:0] stepped_copy;
  logic        [              2:0]                wr_en_copy;
  logic        [              2:0]                count_en_copy;
  logic        [              2:0]                wr_taken;
  logic                                           wr_active;
  logic        [              2:0]                count_err;

  // banks
  logic        [    NUM_BANKS-1:0][ RamWidth-1:0] bank_rdata;
  logic        [   BANK_SEL_W-1:0]                rd_bank_q;
  logic        [     RamWidth-1:0]                rd_word;

  // packetizer
  logic                                           pack_ram_rd_en;
  logic        [    OB_ADDR_W-1:0]                pack_ram_rd_addr;
  logic        [       WORD_W-1:0]                ram_pack_rd_data;
  logic                                           ram_pack_rd_sec;
  logic                                           ram_pack_rd_ded;
  logic                                           offset_pack_full;
  hdr_offset_t                                    offset_pack_full_hdr;
  logic        [    OB_ADDR_W-1:0]                offset_pack_full_start;
  logic        [PAYLOAD_LEN_W-1:0]                offset_pack_fill_count;
  hdr_offset_t                                    offset_pack_fill_hdr;
  logic        [    OB_ADDR_W-1:0]                offset_pack_fill_start;
  logic        [              2:0]                pack_link_read;
  logic        [              2:0]                pack_link_start;
  logic        [              2:0][OB_ADDR_W-1:0] pack_link_start_addr;
  logic                                           pack_offset_close;
  logic                                           pack_offset_pop;
  logic                                           offset_tmr_error;
  link_evt_t                                      pack_evt;
  log_req_t                                       pack_log;
  logic                                           pack_tmr_error;
  logic                                           pack_fifo_write;
  logic        [     FIFO_PTR_W:0]                pack_fifo_count;

  // ==========================================================================
  // Write pointer and occupancy
  // ==========================================================================
  // Each copy takes at most its own space, so a write count above the room
  // (a transient on the coder's count) is cut to the room and the words
  // beyond it are refused. Every copy steps from its own feedback voter and
  // from the reads of its own read pointer copy, so that a transient in one
  // step reaches one copy only.
  //
  // At a packet start every word before the packet's first word has been
  // sent, so the occupancy is set to the words from there to the write
  // pointer, 1 to 2,048. A count that a transient moved is then right again
  // from the next packet on, together with the read pointer. The start comes
  // late from the flush timer, so it only selects between the two counts.
  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      wr_taken_copy[copy] = (OCC_W'(bcode_link_wr.count) <= space_state[copy]) ? bcode_link_wr.count
          : 3'(space_state[copy]);
      read_copy[copy] = pack_link_read[copy] && (occupancy_state[copy] != '0);
      wr_en_copy[copy] = (wr_taken_copy[copy] != '0);
      count_en_copy[copy] = wr_en_copy[copy] || read_copy[copy] || pack_link_start[copy];
      wr_ptr_next[copy] = wr_ptr_state[copy] + OB_ADDR_W'(wr_taken_copy[copy]);
      behind_copy[copy] = wr_ptr_next[copy] - pack_link_start_addr[copy] - 1'b1;
      realigned_copy[copy] = OCC_W'(behind_copy[copy]) + 1'b1;
      stepped_copy[copy] = occupancy_state[copy] + OCC_W'(wr_taken_copy[copy])
          - OCC_W'(read_copy[copy]);
      if (pack_link_start[copy]) begin
        occupancy_next[copy] = realigned_copy[copy];
        space_next[copy]     = BufferWords - realigned_copy[copy];
      end else begin
        occupancy_next[copy] = stepped_copy[copy];
        space_next[copy]     = BufferWords - stepped_copy[copy];
      end
    end
  end

  // words written to the banks, voted from the copies
  assign wr_taken = (wr_taken_copy[0] & wr_taken_copy[1]) | (wr_taken_copy[0] & wr_taken_copy[2])
      | (wr_taken_copy[1] & wr_taken_copy[2]);
  assign wr_active = (wr_taken != '0);

  pag_tmr_loop #(
      .WIDTH      (OB_ADDR_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_wr_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (wr_en_copy),
      .d_i    (wr_ptr_next),
      .state_o(wr_ptr_state),
      .q_o    (wr_ptr_q),
      .err_o  (count_err[0])
  );

  pag_tmr_loop #(
      .WIDTH      (OCC_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_occupancy (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (count_en_copy),
      .d_i    (occupancy_next),
      .state_o(occupancy_state),
      .q_o    (occupancy_q),
      .err_o  (count_err[1])
  );

  pag_tmr_loop #(
      .WIDTH      (OCC_W),
      .RESET_VALUE(BufferWords),
      .RAD_HARD   (RAD_HARD)
  ) u_space (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (count_en_copy),
      .d_i    (space_next),
      .state_o(space_state),
      .q_o    (space_q),
      .err_o  (count_err[2])
  );

  assign link_core_occupancy = occupancy_q;
  assign link_bcode_space    = space_q;

  // ==========================================================================
  // Output buffer banks
  // ==========================================================================
  // Word address modulo 4 selects the bank, so the up to four words of one
  // write land in four different banks.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [ BANK_SEL_W-1:0] port;
    logic                   write_en;
    logic [BANK_ADDR_W-1:0] write_addr;
    logic [     WORD_W-1:0] write_data;
    logic [ CheckWidth-1:0] write_check;
    logic                   read_en;

    assign port       = BANK_SEL_W'(bank) - wr_ptr_q[BANK_SEL_W-1:0];
    assign write_en   = (3'(port) < wr_taken);
    assign write_addr = BANK_ADDR_W'((wr_ptr_q + OB_ADDR_W'(port)) >> BANK_SEL_W);
    assign write_data = bcode_link_wr.word[port];
    assign read_en    = pack_ram_rd_en && (pack_ram_rd_addr[BANK_SEL_W-1:0] == BANK_SEL_W'(bank));

    pag_ecc_enc #(
        .DATA_W  (WORD_W),
        .RAD_HARD(RAD_HARD)
    ) u_ecc_enc (
        .data_i (write_data),
        .check_o(write_check)
    );

    pag_ram_tp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RamWidth)
    ) u_ram (
        .clk    (clk),
        .we_i   (write_en),
        .waddr_i(write_addr),
        .wdata_i({write_check, write_data}),
        .re_i   (read_en),
        .raddr_i(pack_ram_rd_addr[OB_ADDR_W-1:BANK_SEL_W]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Read data and check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (pack_ram_rd_en) begin
      rd_bank_q <= pack_ram_rd_addr[BANK_SEL_W-1:0];
    end
  end

  assign rd_word = bank_rdata[rd_bank_q];

  pag_ecc_dec #(
      .DATA_W  (WORD_W),
      .RAD_HARD(RAD_HARD)
  ) u_ecc_dec (
      .data_i (rd_word[WORD_W-1:0]),
      .check_i(rd_word[RamWidth-1:WORD_W]),
      .data_o (ram_pack_rd_data),
      .sec_o  (ram_pack_rd_sec),
      .ded_o  (ram_pack_rd_ded)
  );

  // ==========================================================================
  // Packet assignment
  // ==========================================================================
  pag_link_offset #(
      .RAD_HARD(RAD_HARD)
  ) u_offset (
      .clk                    (clk),
      .rst_tmr_n              (rst_tmr_n),
      .link_offset_taken      (wr_taken_copy),
      .bcode_link_wr_hdr_start(bcode_link_wr.hdr_start),
      .pack_offset_close      (pack_offset_close),
      .pack_offset_pop        (pack_offset_pop),
      .offset_pack_full       (offset_pack_full),
      .offset_pack_full_hdr   (offset_pack_full_hdr),
      .offset_pack_full_start (offset_pack_full_start),
      .offset_pack_fill_count (offset_pack_fill_count),
      .offset_pack_fill_hdr   (offset_pack_fill_hdr),
      .offset_pack_fill_start (offset_pack_fill_start),
      .offset_tmr_error       (offset_tmr_error)
  );

  // ==========================================================================
  // Packetizer
  // ==========================================================================
  pag_link_pack #(
      .RAD_HARD(RAD_HARD)
  ) u_pack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_tmr_n                (rst_tmr_n),
      .m_axis_tdata             (m_axis_tdata),
      .m_axis_tlast             (m_axis_tlast),
      .m_axis_tvalid            (m_axis_tvalid),
      .m_axis_tready            (m_axis_tready),
      .bcode_link_wr_active     (wr_active),
      .wstore_link_flush_timeout(wstore_link_misc_cfg.flush_timeout),
      .offset_pack_full         (offset_pack_full),
      .offset_pack_full_hdr     (offset_pack_full_hdr),
      .offset_pack_full_start   (offset_pack_full_start),
      .offset_pack_fill_count   (offset_pack_fill_count),
      .offset_pack_fill_hdr     (offset_pack_fill_hdr),
      .offset_pack_fill_start   (offset_pack_fill_start),
      .pack_offset_close        (pack_offset_close),
      .pack_offset_pop          (pack_offset_pop),
      .pack_link_read           (pack_link_read),
      .pack_link_start          (pack_link_start),
      .pack_link_start_addr     (pack_link_start_addr),
      .pack_ram_rd_en           (pack_ram_rd_en),
      .pack_ram_rd_addr         (pack_ram_rd_addr),
      .ram_pack_rd_data         (ram_pack_rd_data),
      .ram_pack_rd_sec          (ram_pack_rd_sec),
      .ram_pack_rd_ded          (ram_pack_rd_ded),
      .pack_evt                 (pack_evt),
      .pack_log                 (pack_log),
      .pack_tmr_error           (pack_tmr_error),
      .pack_fifo_write          (pack_fifo_write),
      .pack_fifo_count          (pack_fifo_count)
  );

  // ==========================================================================
  // Monitor outputs
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_mon_evt <= '0;
      link_mon_log <= '0;
    end else begin
      link_mon_evt           <= pack_evt;
      link_mon_evt.tmr_error <= (|count_err) || offset_tmr_error || pack_tmr_error;
      link_mon_log           <= pack_log;
    end
  end

  // the word FIFO state is seen only by the checker
  logic unused_pack_fifo;
  assign unused_pack_fifo = ^{pack_fifo_write, pack_fifo_count};

  // Only the flush timeout is used here
  logic unused_misc_cfg;
  assign unused_misc_cfg = ^{
    wstore_link_misc_cfg.idle_timeout,
    wstore_link_misc_cfg.wdog_limit,
    wstore_link_misc_cfg.wdog_restart_en
  };

endmodule
