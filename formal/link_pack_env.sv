// ============================================================================
// link_pack_env.sv : packetizer payload order and sequence environment
// ============================================================================

module link_pack_env
  import pag_pkg::*;
  import pag_link_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              tready,
    input logic                              wr_active,
    input logic        [FLUSH_TIMEOUT_W-1:0] flush_timeout,
    input logic                              full,
    input hdr_offset_t                       full_hdr,
    input logic        [      OB_ADDR_W-1:0] full_start,
    input logic        [  PAYLOAD_LEN_W-1:0] fill_count,
    input hdr_offset_t                       fill_hdr,
    input logic        [      OB_ADDR_W-1:0] fill_start,
    input logic                              rd_sec,
    input logic                              rd_ded
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // A partial packet holds at most the words of a full one
  always_comb begin
    assume (fill_count <= PAYLOAD_LEN_W'(PAYLOAD_WORDS));
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  // Each word holds its own address, so the stream shows which words were
  // read and in what order.
  logic                 rd_en;
  logic [OB_ADDR_W-1:0] rd_addr;
  logic [OB_ADDR_W-1:0] rd_addr_q;

  always_ff @(posedge clk) begin
    if (rd_en) rd_addr_q <= rd_addr;
  end

  // ==========================================================================
  // Packetizer
  // ==========================================================================
  logic      [WORD_W-1:0]                tdata;
  logic                                  tlast;
  logic                                  tvalid;
  logic                                  close;
  logic                                  pop;
  link_evt_t                             evt;
  log_req_t                              log_req;
  logic                                  tmr_error;
  logic      [       2:0]                link_read;
  logic      [       2:0]                link_start;
  logic      [       2:0][OB_ADDR_W-1:0] link_start_addr;

  pag_link_pack #(
      .RAD_HARD(RAD_HARD)
  ) u_pack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_tmr_n                ({3{rst_n}}),
      .m_axis_tdata             (tdata),
      .m_axis_tlast             (tlast),
      .m_axis_tvalid            (tvalid),
      .m_axis_tready            (tready),
      .bcode_link_wr_active     (wr_active),
      .wstore_link_flush_timeout(flush_timeout),
      .offset_pack_full         (full),
      .offset_pack_full_hdr     (full_hdr),
      .offset_pack_full_start   (full_start),
      .offset_pack_fill_count   (fill_count),
      .offset_pack_fill_hdr     (fill_hdr),
      .offset_pack_fill_start   (fill_start),
      .pack_offset_close        (close),
      .pack_offset_pop          (pop),
      .pack_link_read           (link_read),
      .pack_link_start          (link_start),
      .pack_link_start_addr     (link_start_addr),
      .pack_ram_rd_en           (rd_en),
      .pack_ram_rd_addr         (rd_addr),
      .ram_pack_rd_data         (WORD_W'(rd_addr_q)),
      .ram_pack_rd_sec          (rd_sec),
      .ram_pack_rd_ded          (rd_ded),
      .pack_evt                 (evt),
      .pack_log                 (log_req),
      .pack_tmr_error           (tmr_error)
  );

  // Each packet starts in the buffer after the words of the packet before,
  // as the write side counts them
  logic [OB_ADDR_W-1:0] next_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_start_q <= '0;
    end else if (pop) begin
      next_start_q <= next_start_q + OB_ADDR_W'(PAYLOAD_WORDS);
    end else if (close) begin
      next_start_q <= next_start_q + OB_ADDR_W'(fill_count);
    end
  end

  always_comb begin
    assume (full_start == next_start_q);
    assume (fill_start == next_start_q);
  end

  // ==========================================================================
  // Stream as a receiver parses it
  // ==========================================================================
  // Words are counted from each sync word. Payload words must carry
  // consecutive addresses from 0 across all packets, so no payload word is
  // dropped or sent twice, and every sync word must carry the sequence
  // number after that of the packet before, from 0.
  logic                     transfer;
  logic                     sync_word;
  logic                     in_packet_q;
  logic [ WORD_INDEX_W-1:0] word_q;
  logic [PAYLOAD_LEN_W-1:0] length_q;
  logic [    OB_ADDR_W-1:0] expect_addr_q;
  logic [             15:0] expect_seq_q;
  logic                     payload_word;
  logic                     pad_word;

  assign transfer = tvalid && tready;
  assign sync_word = (tdata[31:16] == PACKET_SYNC);
  assign payload_word = in_packet_q && (word_q >= WORD_INDEX_W'(WORD_PAYLOAD))
                     && (word_q != WORD_INDEX_W'(WORD_CRC))
                     && ((word_q - WORD_INDEX_W'(WORD_PAYLOAD)) < WORD_INDEX_W'(length_q));
  assign pad_word     = in_packet_q && (word_q >= WORD_INDEX_W'(WORD_PAYLOAD))
                     && (word_q != WORD_INDEX_W'(WORD_CRC)) && !payload_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q   <= 1'b0;
      word_q        <= '0;
      length_q      <= '0;
      expect_addr_q <= '0;
      expect_seq_q  <= '0;
    end else if (transfer) begin
      if (in_packet_q) begin
        word_q      <= word_q + WORD_INDEX_W'(1);
        in_packet_q <= (word_q != WORD_INDEX_W'(WORD_CRC));
        if (word_q == WORD_INDEX_W'(WORD_INFO)) begin
          length_q <= PAYLOAD_LEN_W'(tdata[15:0]);
        end
        if (payload_word) begin
          expect_addr_q <= expect_addr_q + OB_ADDR_W'(1);
        end
      end else if (sync_word) begin
        in_packet_q  <= 1'b1;
        word_q       <= WORD_INDEX_W'(WORD_INFO);
        expect_seq_q <= tdata[15:0] + 16'd1;
      end
    end
  end

  always_comb begin
    if (rst_n && transfer) begin
      a_outside_packet : assert (in_packet_q || sync_word || (tdata == IDLE_WORD));
      a_sequence_step : assert (in_packet_q || !sync_word || (tdata[15:0] == expect_seq_q));
      a_payload_order : assert (!payload_word || (tdata == WORD_W'(expect_addr_q)));
      a_padding_zero : assert (!pad_word || (tdata == '0));
      a_last_word : assert (tlast == (in_packet_q && (word_q == WORD_INDEX_W'(WORD_CRC))));
      a_length_bound :
      assert (!in_packet_q || (word_q != WORD_INDEX_W'(WORD_INFO))
          || (tdata[15:0] <= 16'(PAYLOAD_WORDS)));
    end
  end

  // ==========================================================================
  // Words in flight
  // ==========================================================================
  // Helping invariants that make the four properties inductive. The words
  // held in the output register, the FIFO and the word stage are slots 0 to
  // 5 in the order they will be sent. Each takes its place in the packet
  // from the receiver's word count, and must hold what that place calls for.
  // The generator, the sequence number and the read pointer run ahead of
  // the receiver by the words in flight. A packet of 256 words wraps the
  // 8-bit place by itself.
  localparam int Slots = FIFO_DEPTH + 2;
  localparam int SlotCountW = $clog2(Slots + 1);
  localparam int StageSlot = Slots - 1;

  gen_state_t                                        gen;
  logic       [     FIFO_PTR_W:0]                    fifo_count;
  logic       [   FIFO_PTR_W-1:0]                    fifo_read;
  logic                                              stage_valid;
  logic                                              out_word;
  logic       [ WORD_INDEX_W-1:0]                    place;
  logic       [   WORD_INDEX_W:0]                    stream_end;
  logic                                              wrapped;
  logic       [        Slots-1:0]                    slot_valid;
  logic       [        Slots-1:0][ WORD_INDEX_W-1:0] slot_index;
  logic       [        Slots-1:0][       WORD_W-1:0] slot_data;
  logic       [        Slots-1:0]                    slot_last;
  logic       [        Slots-1:0][PAYLOAD_LEN_W-1:0] slot_length;
  logic       [        Slots-1:0]                    slot_sync;
  logic       [        Slots-1:0]                    slot_info;
  logic       [        Slots-1:0]                    slot_payload;
  logic       [        Slots-1:0]                    slot_pad;
  logic       [        Slots-1:0][   SlotCountW-1:0] sync_before;
  logic       [        Slots-1:0][    OB_ADDR_W-1:0] slot_address;
  logic       [   SlotCountW-1:0]                    sync_flight;
  logic       [   SlotCountW-1:0]                    payload_flight;
  logic       [PAYLOAD_LEN_W-1:0]                    unread;

  assign gen = u_pack.gen_q;

  // payload words of the packet being generated that are not yet read
  always_comb begin
    if (!gen.busy) begin
      unread = '0;
    end else if (gen.index <= WORD_INDEX_W'(WORD_PAYLOAD)) begin
      unread = gen.length;
    end else if ((gen.index - WORD_INDEX_W'(WORD_PAYLOAD)) >= WORD_INDEX_W'(gen.length)) begin
      unread = '0;
    end else begin
      unread = gen.length - PAYLOAD_LEN_W'(gen.index - WORD_INDEX_W'(WORD_PAYLOAD));
    end
  end
  assign fifo_count = u_pack.fifo_count;
  assign fifo_read = u_pack.fifo_rd_ptr_q[FIFO_PTR_W-1:0];
  assign stage_valid = u_pack.g1_valid_q;
  assign out_word = !u_pack.out_idle_q;
  assign place = in_packet_q ? word_q : '0;
  assign stream_end  = (WORD_INDEX_W + 1)'(place) + (WORD_INDEX_W + 1)'(out_word)
                     + (WORD_INDEX_W + 1)'(fifo_count) + (WORD_INDEX_W + 1)'(stage_valid);
  assign wrapped = stream_end[WORD_INDEX_W];

  // Slots in send order
  always_comb begin
    slot_valid[0] = out_word;
    slot_index[0] = place;
    slot_data[0]  = u_pack.out_data_q;
    slot_last[0]  = u_pack.out_last_q;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      slot_valid[entry+1] = ((FIFO_PTR_W + 1)'(entry) < fifo_count);
      slot_index[entry+1] = place + WORD_INDEX_W'(out_word) + WORD_INDEX_W'(entry);
      slot_data[entry+1]  = u_pack.fifo_q[fifo_read+FIFO_PTR_W'(entry)].data;
      slot_last[entry+1]  = u_pack.fifo_q[fifo_read+FIFO_PTR_W'(entry)].last;
    end
    slot_valid[StageSlot] = stage_valid;
    slot_index[StageSlot] = place + WORD_INDEX_W'(out_word) + WORD_INDEX_W'(fifo_count);
    slot_data[StageSlot]  = u_pack.g1_word;
    slot_last[StageSlot]  = u_pack.g1_last_q;
  end

  // Place kinds. A slot ahead of the generator's index belongs to the
  // packet that the receiver is in, whose length it has taken.
  always_comb begin
    sync_flight    = '0;
    payload_flight = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_length[slot] = (slot_index[slot] < gen.index) ? gen.length : length_q;
      slot_sync[slot] = slot_valid[slot] && (slot_index[slot] == WORD_INDEX_W'(WORD_SYNC));
      slot_info[slot] = slot_valid[slot] && (slot_index[slot] == WORD_INDEX_W'(WORD_INFO));
      slot_payload[slot] = slot_valid[slot] && (slot_index[slot] >= WORD_INDEX_W'(WORD_PAYLOAD))
                        && (slot_index[slot] != WORD_INDEX_W'(WORD_CRC))
                        && ((slot_index[slot] - WORD_INDEX_W'(WORD_PAYLOAD))
                            < WORD_INDEX_W'(slot_length[slot]));
      slot_pad[slot]     = slot_valid[slot] && (slot_index[slot] >= WORD_INDEX_W'(WORD_PAYLOAD))
                        && (slot_index[slot] != WORD_INDEX_W'(WORD_CRC)) && !slot_payload[slot];
      sync_before[slot] = sync_flight;
      slot_address[slot] = expect_addr_q + OB_ADDR_W'(payload_flight);
      sync_flight = sync_flight + SlotCountW'(slot_sync[slot]);
      payload_flight = payload_flight + SlotCountW'(slot_payload[slot]);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_gen_idle : assert (gen.busy || (gen.index == '0));
      a_gen_length : assert (!gen.busy || (gen.length <= PAYLOAD_LEN_W'(PAYLOAD_WORDS)));
      a_fifo_room :
      assert ((fifo_count + (FIFO_PTR_W + 1)'(stage_valid)) <= (FIFO_PTR_W + 1)'(FIFO_DEPTH));
      a_idle_word :
      assert (out_word || (!in_packet_q && (u_pack.out_data_q == IDLE_WORD) && !u_pack.out_last_q));
      a_word_count : assert (!in_packet_q || (word_q != '0));
      a_gen_ahead : assert (gen.index == stream_end[WORD_INDEX_W-1:0]);
      a_seq_ahead : assert (u_pack.seq_q == expect_seq_q + 16'(sync_flight));
      a_read_ahead : assert (u_pack.rd_ptr_q == expect_addr_q + OB_ADDR_W'(payload_flight));
      a_start_ahead : assert (next_start_q == u_pack.rd_ptr_q + OB_ADDR_W'(unread));
      a_receiver_length :
      assert (!in_packet_q || (word_q < WORD_INDEX_W'(WORD_PAYLOAD))
          || ((length_q <= PAYLOAD_LEN_W'(PAYLOAD_WORDS))
              && (wrapped || (length_q == gen.length))));

      // The FIFO never runs dry inside a packet
      a_next_word : assert (!out_word || (place == WORD_INDEX_W'(WORD_CRC)) || (fifo_count != '0));
      a_word_after :
      assert ((fifo_count == '0) || ((place + WORD_INDEX_W'(out_word)) == WORD_INDEX_W'(WORD_CRC))
          || ((fifo_count + (FIFO_PTR_W + 1)'(stage_valid)) >= (FIFO_PTR_W + 1)'(2)));
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    always_comb begin
      if (rst_n && slot_valid[slot]) begin
        a_slot_last : assert (slot_last[slot] == (slot_index[slot] == WORD_INDEX_W'(WORD_CRC)));
        a_slot_sync :
        assert (!slot_sync[slot]
            || (slot_data[slot] == {PACKET_SYNC, expect_seq_q + 16'(sync_before[slot])}));
        a_slot_info : assert (!slot_info[slot] || (slot_data[slot][15:0] == 16'(gen.length)));
        a_slot_payload :
        assert (!slot_payload[slot] || (slot_data[slot] == WORD_W'(slot_address[slot])));
        a_slot_pad : assert (!slot_pad[slot] || (slot_data[slot] == '0));
      end
    end
  end

endmodule
