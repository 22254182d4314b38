// ============================================================================
// pag_link_pack.sv : packetizer, packet CRC and idle fill
// ============================================================================

module pag_link_pack
  import pag_pkg::*;
  import pag_link_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic        [                2:0]                rst_tmr_n,
    // coded output
    output logic        [         WORD_W-1:0]                m_axis_tdata,
    output logic                                             m_axis_tlast,
    output logic                                             m_axis_tvalid,
    input  logic                                             m_axis_tready,
    // flush timer
    input  logic                                             bcode_link_wr_active,
    input  logic        [FLUSH_TIMEOUT_W-1:0]                wstore_link_flush_timeout,
    // packet assignment
    input  logic                                             offset_pack_full,
    input  hdr_offset_t                                      offset_pack_full_hdr,
    input  logic        [      OB_ADDR_W-1:0]                offset_pack_full_start,
    input  logic        [  PAYLOAD_LEN_W-1:0]                offset_pack_fill_count,
    input  hdr_offset_t                                      offset_pack_fill_hdr,
    input  logic        [      OB_ADDR_W-1:0]                offset_pack_fill_start,
    output logic                                             pack_offset_close,
    output logic                                             pack_offset_pop,
    // read pointer moves of each copy, for the occupancy copies
    output logic        [                2:0]                pack_link_read,
    output logic        [                2:0]                pack_link_start,
    output logic        [                2:0][OB_ADDR_W-1:0] pack_link_start_addr,
    // output-buffer read, data the cycle after the request
    output logic                                             pack_ram_rd_en,
    output logic        [      OB_ADDR_W-1:0]                pack_ram_rd_addr,
    input  logic        [         WORD_W-1:0]                ram_pack_rd_data,
    input  logic                                             ram_pack_rd_sec,
    input  logic                                             ram_pack_rd_ded,
    // events, not registered
    output link_evt_t                                        pack_evt,
    output log_req_t                                         pack_log,
    output logic                                             pack_tmr_error,
    // state for the checker
    output logic                                             pack_fifo_write,
    output logic        [       FIFO_PTR_W:0]                pack_fifo_count
);

  localparam logic [WORD_INDEX_W-1:0] IndexSync = WORD_INDEX_W'(WORD_SYNC);
  localparam logic [WORD_INDEX_W-1:0] IndexInfo = WORD_INDEX_W'(WORD_INFO);
  localparam logic [WORD_INDEX_W-1:0] IndexPayload = WORD_INDEX_W'(WORD_PAYLOAD);
  localparam logic [WORD_INDEX_W-1:0] IndexCrc = WORD_INDEX_W'(WORD_CRC);
  localparam logic [PAYLOAD_LEN_W-1:0] FullLength = PAYLOAD_LEN_W'(PAYLOAD_WORDS);
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [FLUSH_TIMEOUT_W-1:0] QuietMax = '1;
  localparam gen_state_t GenIdle = '{
      busy: 1'b0,
      index: '0,
      length: '0,
      hdr: '{none: 1'b1, index: '0}
  };

  // control state
  logic                                                      port_open_q;
  gen_state_t                                                gen_q;
  logic        [               15:0]                         seq_q;
  logic        [      OB_ADDR_W-1:0]                         rd_ptr_q;
  logic        [FLUSH_TIMEOUT_W-1:0]                         quiet_q;
  logic        [FLUSH_TIMEOUT_W-1:0]                         quiet_d;
  logic        [       FIFO_PTR_W:0]                         fifo_wr_ptr_q;
  logic        [       FIFO_PTR_W:0]                         fifo_rd_ptr_q;
  logic        [                6:0]                         state_err;
  logic        [                2:0][$bits(gen_state_t)-1:0] gen_state;
  logic        [                2:0][$bits(gen_state_t)-1:0] gen_next;
  logic        [                2:0]                         gen_en;
  logic        [                2:0][                  15:0] seq_state;
  logic        [                2:0][                  15:0] seq_next;
  logic        [                2:0]                         seq_en;
  logic        [                2:0][         OB_ADDR_W-1:0] rd_ptr_state;
  logic        [                2:0][         OB_ADDR_W-1:0] rd_ptr_next;
  logic        [                2:0]                         rd_ptr_en;
  logic        [                2:0]                         copy_full;
  logic        [                2:0]                         copy_partial;
  logic        [                2:0]                         copy_read;
  logic        [                2:0][          FIFO_PTR_W:0] fifo_wr_state;
  logic        [                2:0][          FIFO_PTR_W:0] fifo_wr_next;
  logic        [                2:0]                         fifo_wr_en;
  logic        [                2:0][          FIFO_PTR_W:0] fifo_rd_state;
  logic        [                2:0][          FIFO_PTR_W:0] fifo_rd_next;
  logic        [                2:0]                         fifo_rd_en;

  // generator
  logic        [       FIFO_PTR_W:0]                         fifo_count;
  logic                                                      fifo_empty;
  logic                                                      issue;
  logic        [   WORD_INDEX_W-1:0]                         payload_pos;
  logic                                                      payload_read;
  logic                                                      last_word;
  logic                                                      decide;
  logic                                                      quiet_expired;
  logic                                                      start_full;
  logic                                                      start_partial;
  logic        [         WORD_W-1:0]                         fixed_word;
  word_kind_e                                                kind;

  // word stage
  logic                                                      g1_valid_q;
  word_kind_e                                                g1_kind_q;
  logic                                                      g1_first_q;
  logic                                                      g1_last_q;
  logic        [         WORD_W-1:0]                         g1_fixed_q;
  logic        [      OB_ADDR_W-1:0]                         g1_addr_q;
  logic        [         WORD_W-1:0]                         g1_word;
  logic                                                      g1_sec;
  logic                                                      g1_ded;

  // CRC stage
  logic                                                      g2_valid_q;
  logic                                                      g2_first_q;
  logic                                                      g2_ded_q;
  logic        [         WORD_W-1:0]                         g2_word_q;
  logic        [               31:0]                         crc_q;
  logic        [               31:0]                         crc_base;
  logic        [               31:0]                         crc_next;
  logic        [               31:0]                         crc_current;
  logic                                                      bad_q;
  logic                                                      bad_current;

  // word FIFO and output register
  fifo_entry_t [     FIFO_DEPTH-1:0]                         fifo_q;
  fifo_entry_t                                               fifo_head;
  logic                                                      fifo_write;
  logic                                                      accept;
  logic        [         WORD_W-1:0]                         out_data_q;
  logic                                                      out_last_q;
  logic                                                      out_idle_q;

  // ==========================================================================
  // Port open
  // ==========================================================================
  // Set on the first edge after the internal reset ends, so the first word
  // is presented after edge 3 and accepted at edge 4 at the earliest.
  pag_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .RAD_HARD   (RAD_HARD)
  ) u_port_open (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (1'b1),
      .q_o    (port_open_q),
      .err_o  (state_err[0])
  );

  // ==========================================================================
  // Packet start
  // ==========================================================================
  // Decisions use registered counts only. A full packet waits in the ring
  // exactly when 253 or more unsent words are held.
  assign fifo_count = fifo_wr_ptr_q - fifo_rd_ptr_q;
  assign fifo_empty = (fifo_count == '0);
  assign issue         = gen_q.busy && ((fifo_count + (FIFO_PTR_W + 1)'(g1_valid_q)) < (FIFO_PTR_W + 1)'(FIFO_DEPTH));
  assign last_word = (gen_q.index == IndexCrc);
  assign decide = !gen_q.busy || (issue && last_word);
  assign quiet_expired = (wstore_link_flush_timeout != '0) && (quiet_q >= wstore_link_flush_timeout);
  assign start_full = decide && offset_pack_full;
  assign start_partial = decide && !offset_pack_full && (offset_pack_fill_count != '0) && quiet_expired;

  assign pack_offset_pop = start_full;
  assign pack_offset_close = start_partial;

  // Every copy of the generator, read pointer and sequence number steps
  // from its own feedback voter, so that a transient in the start, read or
  // step logic of one copy reaches that copy only. The voted state drives
  // only the words sent, the buffer read and the packet ring.
  function automatic gen_state_t gen_step(
      input gen_state_t gen, input logic step, input logic full, input hdr_offset_t full_hdr,
      input logic partial, input logic [PAYLOAD_LEN_W-1:0] fill_count, input hdr_offset_t fill_hdr);
    gen_state_t next;
    next = gen;
    if (step) begin
      next.index = gen.index + 1'b1;
      if (gen.index == IndexCrc) begin
        next = GenIdle;
      end
    end
    if (full) begin
      next = '{busy: 1'b1, index: '0, length: FullLength, hdr: full_hdr};
    end else if (partial) begin
      next = '{busy: 1'b1, index: '0, length: fill_count, hdr: fill_hdr};
    end
    return next;
  endfunction

  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      gen_state_t gen;
      logic       copy_last;
      logic       copy_decide;
      gen = gen_state_t'(gen_state[copy]);
      copy_last = (gen.index == IndexCrc);
      copy_decide = !gen.busy || (issue && copy_last);
      copy_full[copy] = copy_decide && offset_pack_full;
      copy_partial[copy] = copy_decide && !offset_pack_full && (offset_pack_fill_count != '0)
          && quiet_expired;
      copy_read[copy] = issue && (gen.index >= IndexPayload) && !copy_last
          && ((gen.index - IndexPayload) < gen.length);
      gen_en[copy] = issue || copy_decide;
      gen_next[copy] = gen_step(
        gen,
        issue,
        copy_full[copy],
        offset_pack_full_hdr,
        copy_partial[copy],
        offset_pack_fill_count,
        offset_pack_fill_hdr
      );
      seq_en[copy] = issue && (gen.index == IndexSync);
    end
  end

  pag_tmr_loop #(
      .WIDTH      ($bits(gen_state_t)),
      .RESET_VALUE(GenIdle),
      .RAD_HARD   (RAD_HARD)
  ) u_gen (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (gen_en),
      .d_i    (gen_next),
      .state_o(gen_state),
      .q_o    (gen_q),
      .err_o  (state_err[1])
  );

  // Flush timer, cycles since the last write
  assign quiet_d = bcode_link_wr_active ? '0 : (quiet_q == QuietMax) ? QuietMax : quiet_q + 1'b1;

  pag_tmr_reg #(
      .WIDTH      (FLUSH_TIMEOUT_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_quiet (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (quiet_d),
      .q_o    (quiet_q),
      .err_o  (state_err[2])
  );

  // ==========================================================================
  // Word generation
  // ==========================================================================
  assign payload_pos = gen_q.index - IndexPayload;
  assign payload_read = issue && (gen_q.index >= IndexPayload) && !last_word &&
                        (payload_pos < gen_q.length);

  always_comb begin
    fixed_word = '0;
    if (gen_q.index == IndexSync) begin
      fixed_word = {PACKET_SYNC, seq_q};
    end else if (gen_q.index == IndexInfo) begin
      fixed_word = {gen_q.hdr.none ? NO_HEADER_OFFSET : 16'(gen_q.hdr.index), 16'(gen_q.length)};
    end
  end

  always_comb begin
    if (last_word) begin
      kind = KIND_CRC;
    end else if (payload_read) begin
      kind = KIND_PAYLOAD;
    end else begin
      kind = KIND_FIXED;
    end
  end

  assign pack_ram_rd_en   = payload_read;
  assign pack_ram_rd_addr = rd_ptr_q;

  // The read pointer is set to the first word of each packet, as the write
  // side counted it, so a read that a transient added or dropped leaves the
  // next packet aligned with its header offset.
  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      seq_next[copy]  = seq_state[copy] + 1'b1;
      rd_ptr_en[copy] = copy_read[copy] || copy_full[copy] || copy_partial[copy];
      if (copy_full[copy]) begin
        rd_ptr_next[copy] = offset_pack_full_start;
      end else if (copy_partial[copy]) begin
        rd_ptr_next[copy] = offset_pack_fill_start;
      end else begin
        rd_ptr_next[copy] = rd_ptr_state[copy] + 1'b1;
      end
      pack_link_start_addr[copy] = copy_full[copy] ? offset_pack_full_start : offset_pack_fill_start;
    end
  end

  assign pack_link_read  = copy_read;
  assign pack_link_start = copy_full | copy_partial;

  pag_tmr_loop #(
      .WIDTH      (16),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_seq (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (seq_en),
      .d_i    (seq_next),
      .state_o(seq_state),
      .q_o    (seq_q),
      .err_o  (state_err[3])
  );

  pag_tmr_loop #(
      .WIDTH      (OB_ADDR_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_rd_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (rd_ptr_en),
      .d_i    (rd_ptr_next),
      .state_o(rd_ptr_state),
      .q_o    (rd_ptr_q),
      .err_o  (state_err[4])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g1_kind_q  <= KIND_FIXED;
      g1_first_q <= 1'b0;
      g1_last_q  <= 1'b0;
      g1_fixed_q <= '0;
      g1_addr_q  <= '0;
    end else begin
      g1_valid_q <= issue;
      if (issue) begin
        g1_kind_q  <= kind;
        g1_first_q <= (gen_q.index == IndexSync);
        g1_last_q  <= last_word;
        g1_fixed_q <= fixed_word;
        g1_addr_q  <= rd_ptr_q;
      end
    end
  end

  // ==========================================================================
  // Packet word and CRC
  // ==========================================================================
  assign g1_sec = g1_valid_q && (g1_kind_q == KIND_PAYLOAD) && ram_pack_rd_sec;
  assign g1_ded = g1_valid_q && (g1_kind_q == KIND_PAYLOAD) && ram_pack_rd_ded;

  // An uncorrectable word sends the CRC inverted, so the receiver drops the
  // packet as lost
  always_comb begin
    case (g1_kind_q)
      KIND_PAYLOAD: g1_word = ram_pack_rd_data;
      KIND_CRC:     g1_word = bad_current ? crc_current : ~crc_current;
      KIND_FIXED:   g1_word = g1_fixed_q;
      default:      g1_word = g1_fixed_q;
    endcase
  end

  // The CRC takes each word one cycle after the FIFO does, so the output
  // buffer read and its correction stay off the CRC step. The CRC word adds
  // the word still held in this stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2_valid_q <= 1'b0;
      g2_first_q <= 1'b0;
      g2_ded_q   <= 1'b0;
      g2_word_q  <= '0;
    end else begin
      g2_valid_q <= g1_valid_q && (g1_kind_q != KIND_CRC);
      if (g1_valid_q) begin
        g2_first_q <= g1_first_q;
        g2_ded_q   <= g1_ded;
        g2_word_q  <= g1_word;
      end
    end
  end

  assign crc_base = g2_first_q ? CrcInit : crc_q;

  pag_crc32_step #(
      .BYTES(4)
  ) u_crc (
      .crc_i (crc_base),
      .data_i(g2_word_q),
      .crc_o (crc_next)
  );

  assign crc_current = g2_valid_q ? crc_next : crc_q;
  assign bad_current = g2_valid_q ? ((bad_q && !g2_first_q) || g2_ded_q) : bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
      bad_q <= 1'b0;
    end else if (g2_valid_q) begin
      crc_q <= crc_next;
      bad_q <= bad_current;
    end
  end

  // ==========================================================================
  // Word FIFO
  // ==========================================================================
  // A word that reaches a full FIFO is refused, which only a transient on
  // the issue decision can cause. Each copy checks its own pointers, and the
  // entry is written on the vote of the three checks.
  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      fifo_wr_en[copy]   = g1_valid_q
          && ((fifo_wr_state[copy] - fifo_rd_state[copy]) < (FIFO_PTR_W + 1)'(FIFO_DEPTH));
      fifo_rd_en[copy] = accept && (fifo_wr_state[copy] != fifo_rd_state[copy]);
      fifo_wr_next[copy] = fifo_wr_state[copy] + 1'b1;
      fifo_rd_next[copy] = fifo_rd_state[copy] + 1'b1;
    end
  end

  assign fifo_write = (fifo_wr_en[0] && fifo_wr_en[1]) || (fifo_wr_en[0] && fifo_wr_en[2])
      || (fifo_wr_en[1] && fifo_wr_en[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_q <= '0;
    end else if (fifo_write) begin
      fifo_q[fifo_wr_ptr_q[FIFO_PTR_W-1:0]] <= '{last: g1_last_q, data: g1_word};
    end
  end

  pag_tmr_loop #(
      .WIDTH      (FIFO_PTR_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_fifo_wr_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (fifo_wr_en),
      .d_i    (fifo_wr_next),
      .state_o(fifo_wr_state),
      .q_o    (fifo_wr_ptr_q),
      .err_o  (state_err[5])
  );

  pag_tmr_loop #(
      .WIDTH      (FIFO_PTR_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_fifo_rd_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (fifo_rd_en),
      .d_i    (fifo_rd_next),
      .state_o(fifo_rd_state),
      .q_o    (fifo_rd_ptr_q),
      .err_o  (state_err[6])
  );

  assign fifo_head = fifo_q[fifo_rd_ptr_q[FIFO_PTR_W-1:0]];

  // ==========================================================================
  // Output register
  // ==========================================================================
  // The idle word is loaded only when the FIFO is empty, which never happens
  // inside a packet once its first word has been loaded.
  assign accept = port_open_q && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data_q <= IDLE_WORD;
      out_last_q <= 1'b0;
      out_idle_q <= 1'b1;
    end else if (accept) begin
      out_data_q <= fifo_empty ? IDLE_WORD : fifo_head.data;
      out_last_q <= !fifo_empty && fifo_head.last;
      out_idle_q <= fifo_empty;
    end
  end

  assign m_axis_tdata  = out_data_q;
  assign m_axis_tlast  = out_last_q;
  assign m_axis_tvalid = port_open_q;

  // ==========================================================================
  // Events
  // ==========================================================================
  always_comb begin
    pack_evt                  = '0;
    pack_evt.ob_corrected     = g1_sec;
    pack_evt.ob_uncorrectable = g1_ded;
    pack_evt.packet           = accept && out_last_q;
    pack_evt.idle_word        = accept && out_idle_q;
    pack_evt.out_stall        = port_open_q && !m_axis_tready;
  end

  assign pack_log = '{valid: g1_ded, code: LOG_OB_UNCORR, detail: 24'(g1_addr_q)};

  assign pack_tmr_error = |state_err;
  assign pack_fifo_write = fifo_write;
  assign pack_fifo_count = fifo_count;

endmodule
