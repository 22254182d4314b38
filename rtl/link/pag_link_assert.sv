// ============================================================================
// pag_link_assert.sv : link stream and buffer checks
// ============================================================================

module pag_link_assert
  import pag_pkg::*;
  import pag_link_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic   [       WORD_W-1:0] m_axis_tdata,
    input logic                       m_axis_tlast,
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input ob_wr_t                     bcode_link_wr,
    input logic   [        OCC_W-1:0] link_bcode_space,
    input logic   [        OCC_W-1:0] link_core_occupancy,
    input logic                       pack_ram_rd_en,
    input logic   [       WORD_W-1:0] ram_pack_rd_data,
    input logic                       offset_pack_full,
    input logic   [    OB_ADDR_W-1:0] offset_pack_full_start,
    input logic   [PAYLOAD_LEN_W-1:0] offset_pack_fill_count,
    input logic   [    OB_ADDR_W-1:0] offset_pack_fill_start,
    input logic                       pack_offset_close,
    input logic                       pack_offset_pop,
    input logic   [              2:0] wr_taken,
    input logic                       pack_fifo_write,
    input logic   [     FIFO_PTR_W:0] pack_fifo_count
);

  // Disable from a flop that reset sets and the first edge after release
  // clears. Read straight from rst_n, the condition is already off at the
  // release edge, where the properties still sample the last cycle of reset.
  // set from time 0, since a bench may hold rst_n low with no edge
  /* verilator lint_off PROCASSINIT */
  logic in_reset = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;
    end
  end

  logic                    in_packet_q;
  logic [WORD_INDEX_W-1:0] packet_word_q;
  logic                    transfer;
  logic                    sync_word;

  // ==========================================================================
  // Output stream
  // ==========================================================================
  assign transfer  = m_axis_tvalid && m_axis_tready;
  assign sync_word = (m_axis_tdata[31:16] == PACKET_SYNC);

  a_axis_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  a_axis_stays_valid :
  assert property (@(posedge clk) disable iff (in_reset) m_axis_tvalid |=> m_axis_tvalid);

  // Words of a packet, counted as they are accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q   <= 1'b0;
      packet_word_q <= '0;
    end else if (transfer) begin
      if (in_packet_q) begin
        packet_word_q <= packet_word_q + 1'b1;
        in_packet_q   <= (packet_word_q != WORD_INDEX_W'(WORD_CRC));
      end else if (sync_word) begin
        packet_word_q <= WORD_INDEX_W'(1);
        in_packet_q   <= 1'b1;
      end
    end
  end

  a_tlast_on_word_255 :
  assert property (@(posedge clk) disable iff (in_reset)
    transfer |-> (m_axis_tlast == (in_packet_q && (packet_word_q == WORD_INDEX_W'(WORD_CRC)))));

  a_idle_outside_packet :
  assert property (@(posedge clk) disable iff (in_reset)
    transfer && !in_packet_q |-> sync_word || (m_axis_tdata == IDLE_WORD));

  // ==========================================================================
  // Payload order and sequence number
  // ==========================================================================
  // Twins of the packetizer proof. Words read from the output buffer are
  // queued here as their data returns, and every payload word sent must be
  // the head of that queue, so none is dropped or sent twice. The words after
  // the payload are zero. The sequence number is 0 in the first packet and
  // rises by one per packet.
  localparam int ReadQueueDepth = 8;
  localparam int ReadIndexW = $clog2(ReadQueueDepth);

  logic [       WORD_W-1:0] read_q       [ReadQueueDepth];
  logic [     ReadIndexW:0] read_write_q;
  logic [     ReadIndexW:0] read_read_q;
  logic                     read_data_q;
  logic [PAYLOAD_LEN_W-1:0] length_q;
  logic [             15:0] expect_seq_q;
  logic                     payload_word;

  assign payload_word = transfer && in_packet_q
                     && (packet_word_q >= WORD_INDEX_W'(WORD_PAYLOAD))
                     && (packet_word_q != WORD_INDEX_W'(WORD_CRC))
                     && ((packet_word_q - WORD_INDEX_W'(WORD_PAYLOAD)) < WORD_INDEX_W'(length_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_write_q <= '0;
      read_read_q  <= '0;
      read_data_q  <= 1'b0;
      length_q     <= '0;
      expect_seq_q <= '0;
    end else begin
      read_data_q <= pack_ram_rd_en;
      if (read_data_q) begin
        read_q[read_write_q[ReadIndexW-1:0]] <= ram_pack_rd_data;
        read_write_q <= read_write_q + 1'b1;
      end
      if (payload_word) begin
        read_read_q <= read_read_q + 1'b1;
      end
      if (transfer && in_packet_q && (packet_word_q == WORD_INDEX_W'(WORD_INFO))) begin
        length_q <= PAYLOAD_LEN_W'(m_axis_tdata[15:0]);
      end
      if (transfer && !in_packet_q && sync_word) begin
        expect_seq_q <= m_axis_tdata[15:0] + 16'd1;
      end
    end
  end

  a_payload_order :
  assert property (@(posedge clk) disable iff (in_reset)
    payload_word |-> (read_write_q != read_read_q)
                     && (m_axis_tdata == read_q[read_read_q[ReadIndexW-1:0]]))
  else $error("link: payload word differs from the next word read");

  a_padding_zero :
  assert property (@(posedge clk) disable iff (in_reset)
    transfer && in_packet_q && (packet_word_q >= WORD_INDEX_W'(WORD_PAYLOAD))
      && (packet_word_q != WORD_INDEX_W'(WORD_CRC)) && !payload_word |-> (m_axis_tdata == '0))
  else $error("link: padding word is not zero");

  a_read_queue_bound :
  assert property (@(posedge clk) disable iff (in_reset)
    (read_write_q - read_read_q) <= (ReadIndexW + 1)'(ReadQueueDepth - 1))
  else $error("link: more words read than the packetizer holds");

  a_sequence_step :
  assert property (@(posedge clk) disable iff (in_reset)
    transfer && !in_packet_q && sync_word |-> (m_axis_tdata[15:0] == expect_seq_q))
  else $error("link: sequence number does not rise by one");

  a_length_bound :
  assert property (@(posedge clk) disable iff (in_reset)
    transfer && in_packet_q && (packet_word_q == WORD_INDEX_W'(WORD_INFO))
      |-> (m_axis_tdata[15:0] <= 16'(PAYLOAD_WORDS)))
  else $error("link: payload length above a full packet");

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  a_write_count :
  assert property (@(posedge clk) disable iff (in_reset) bcode_link_wr.count <= 3'(OB_WR_PORTS));

  a_write_within_space :
  assert property (@(posedge clk) disable iff (in_reset) OCC_W'(bcode_link_wr.count) <= link_bcode_space);

  a_space_plus_occupancy :
  assert property (@(posedge clk) disable iff (in_reset)
    (link_bcode_space + link_core_occupancy) == OCC_W'(OB_DEPTH));

  // Never written full. Words past the space are refused, and the banks take
  // only the words that the write side counted.
  a_buffer_not_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
    (wr_taken != '0) |-> (OCC_W'(wr_taken) <= link_bcode_space))
  else $error("link: output buffer written past its space");

  a_refused_only_past_space :
  assert property (@(posedge clk) disable iff (in_reset)
    (wr_taken != bcode_link_wr.count) |-> (OCC_W'(wr_taken) == link_bcode_space))
  else $error("link: words refused below the space");

  a_word_fifo_not_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
    pack_fifo_write |-> (pack_fifo_count < (FIFO_PTR_W + 1)'(FIFO_DEPTH)))
  else $error("link: packet word FIFO written full");

  a_read_not_empty :
  assert property (@(posedge clk) disable iff (in_reset) pack_ram_rd_en |-> link_core_occupancy != '0);

  // Write side. The words held are counted here from the words taken and
  // read alone, apart from the buffer's own occupancy and space registers, and a
  // write never reaches a word not yet sent.
  logic [OCC_W:0] held_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_words_q <= '0;
    end else begin
      held_words_q <= held_words_q + (OCC_W + 1)'(wr_taken) - (OCC_W + 1)'(pack_ram_rd_en);
    end
  end

  a_buffer_never_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
    (wr_taken != '0) |->
      ((held_words_q + (OCC_W + 1)'(wr_taken)) <= (OCC_W + 1)'(OB_DEPTH)))
  else $error("link: output buffer written while full");

  // The first-header ring takes one entry per complete packet and gives it
  // back at the packet's start
  a_ring_never_written_full :
  assert property (@(posedge clk) disable iff (in_reset)
    u_offset.packet_complete |->
      ((u_offset.ring_wr_ptr_q - u_offset.ring_rd_ptr_q) < (RING_PTR_W + 1)'(RING_DEPTH)))
  else $error("link: first-header ring written while full");

  // ==========================================================================
  // Packet start
  // ==========================================================================
  // A complete packet waits exactly when 253 unsent words are held, and a
  // partial packet takes every unsent word.
  a_start_one_kind :
  assert property (@(posedge clk) disable iff (in_reset) !(pack_offset_pop && pack_offset_close));

  a_full_start :
  assert property (@(posedge clk) disable iff (in_reset)
    pack_offset_pop |-> offset_pack_full && (link_core_occupancy >= OCC_W'(PAYLOAD_WORDS)));

  a_partial_start :
  assert property (@(posedge clk) disable iff (in_reset)
    pack_offset_close |-> !offset_pack_full && (offset_pack_fill_count != '0) &&
                          (OCC_W'(offset_pack_fill_count) == link_core_occupancy));

  a_full_means_253 :
  assert property (@(posedge clk) disable iff (in_reset)
    pack_offset_pop || pack_offset_close |->
      offset_pack_full == (link_core_occupancy >= OCC_W'(PAYLOAD_WORDS)));

  // Twin of the packetizer proof's assumption. Each packet starts in the
  // buffer right after the payload of the packet before.
  logic [OB_ADDR_W-1:0] next_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_start_q <= '0;
    end else if (pack_offset_pop) begin
      next_start_q <= next_start_q + OB_ADDR_W'(PAYLOAD_WORDS);
    end else if (pack_offset_close) begin
      next_start_q <= next_start_q + OB_ADDR_W'(offset_pack_fill_count);
    end
  end

  a_full_start_follows :
  assert property (@(posedge clk) disable iff (in_reset)
    pack_offset_pop |-> (offset_pack_full_start == next_start_q))
  else $error("link: full packet does not start after the packet before");

  a_partial_start_follows :
  assert property (@(posedge clk) disable iff (in_reset)
    pack_offset_close |-> (offset_pack_fill_start == next_start_q))
  else $error("link: partial packet does not start after the packet before");

endmodule
