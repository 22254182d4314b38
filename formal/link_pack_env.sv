// ============================================================================
// link_pack_env.sv : packetizer payload order and sequence environment
// ============================================================================

module link_pack_env
  import pag_pkg::*;
  import pag_link_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tready,
    input logic                       wr_active,
    input logic [FLUSH_TIMEOUT_W-1:0] flush_timeout,
    input logic                       full,
    input hdr_offset_t                full_hdr,
    input logic [  PAYLOAD_LEN_W-1:0] fill_count,
    input hdr_offset_t                fill_hdr,
    input logic                       rd_sec,
    input logic                       rd_ded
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
  logic [WORD_W-1:0] tdata;
  logic              tlast;
  logic              tvalid;
  logic              close;
  logic              pop;
  link_evt_t         evt;
  log_req_t          log_req;
  logic              tmr_error;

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
      .offset_pack_fill_count   (fill_count),
      .offset_pack_fill_hdr     (fill_hdr),
      .pack_offset_close        (close),
      .pack_offset_pop          (pop),
      .pack_ram_rd_en           (rd_en),
      .pack_ram_rd_addr         (rd_addr),
      .ram_pack_rd_data         (WORD_W'(rd_addr_q)),
      .ram_pack_rd_sec          (rd_sec),
      .ram_pack_rd_ded          (rd_ded),
      .pack_evt                 (evt),
      .pack_log                 (log_req),
      .pack_tmr_error           (tmr_error)
  );

  // ==========================================================================
  // Stream as a receiver parses it
  // ==========================================================================
  // Words are counted from each sync word. Payload words must carry
  // consecutive addresses from 0 across all packets, so no payload word is
  // dropped or sent twice, and every sync word must carry the sequence
  // number after that of the packet before, from 0.
  logic                      transfer;
  logic                      sync_word;
  logic                      in_packet_q;
  logic [  WORD_INDEX_W-1:0] word_q;
  logic [ PAYLOAD_LEN_W-1:0] length_q;
  logic [     OB_ADDR_W-1:0] expect_addr_q;
  logic [              15:0] expect_seq_q;
  logic                      payload_word;

  assign transfer     = tvalid && tready;
  assign sync_word    = (tdata[31:16] == PACKET_SYNC);
  assign payload_word = in_packet_q && (word_q >= WORD_INDEX_W'(WORD_PAYLOAD))
                     && (word_q != WORD_INDEX_W'(WORD_CRC))
                     && ((word_q - WORD_INDEX_W'(WORD_PAYLOAD)) < WORD_INDEX_W'(length_q));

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
      a_length_bound :
      assert (!in_packet_q || (word_q != WORD_INDEX_W'(WORD_INFO))
          || (tdata[15:0] <= 16'(PAYLOAD_WORDS)));
    end
  end

endmodule
