// ============================================================================
// pag_link_offset.sv : packet filling and first-header ring
// ============================================================================

module pag_link_offset
  import pag_pkg::*;
  import pag_link_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                            clk,
    input  logic        [              2:0] rst_tmr_n,
    input  logic        [              2:0] bcode_link_wr_count,
    input  logic        [  OB_WR_PORTS-1:0] bcode_link_wr_hdr_start,
    input  logic                            pack_offset_close,
    input  logic                            pack_offset_pop,
    output logic                            offset_pack_full,
    output hdr_offset_t                     offset_pack_full_hdr,
    output logic        [PAYLOAD_LEN_W-1:0] offset_pack_fill_count,
    output hdr_offset_t                     offset_pack_fill_hdr,
    output logic                            offset_tmr_error
);

  localparam int PositionWidth = PAYLOAD_LEN_W + 1;
  localparam logic [PositionWidth-1:0] PayloadWords = PositionWidth'(PAYLOAD_WORDS);
  localparam hdr_offset_t NoHeader = '{none: 1'b1, index: '0};

  logic        [PAYLOAD_LEN_W-1:0]                    fill_count_q;
  logic        [PAYLOAD_LEN_W-1:0]                    fill_count_d;
  hdr_offset_t                                        fill_hdr_q;
  hdr_offset_t                                        fill_hdr_d;
  logic                                               fill_en;
  logic        [PositionWidth-1:0]                    base_count;
  hdr_offset_t                                        base_hdr;
  logic        [PositionWidth-1:0]                    total_count;
  logic        [  OB_WR_PORTS-1:0][PositionWidth-1:0] position;
  logic        [  OB_WR_PORTS-1:0]                    in_current;
  logic        [  OB_WR_PORTS-1:0]                    in_next;
  hdr_offset_t                                        current_hdr;
  hdr_offset_t                                        next_hdr;
  logic                                               packet_complete;

  logic        [     RING_PTR_W:0]                    ring_wr_ptr_q;
  logic        [     RING_PTR_W:0]                    ring_rd_ptr_q;
  hdr_offset_t [   RING_DEPTH-1:0]                    ring_entry_q;
  logic        [   RING_DEPTH-1:0]                    ring_entry_err;
  logic        [              3:0]                    pointer_err;

  // --------------------------------------------------------------------------
  // Word positions in the packet being filled
  // --------------------------------------------------------------------------
  // A partial packet closed in this cycle takes only the words of earlier
  // cycles, so this cycle's words open the next packet.
  assign base_count  = pack_offset_close ? '0 : PositionWidth'(fill_count_q);
  assign base_hdr    = pack_offset_close ? NoHeader : fill_hdr_q;
  assign total_count = base_count + PositionWidth'(bcode_link_wr_count);

  always_comb begin
    for (int port = 0; port < OB_WR_PORTS; port++) begin
      position[port]   = base_count + PositionWidth'(port);
      in_current[port] = (3'(port) < bcode_link_wr_count) && (position[port] < PayloadWords);
      in_next[port]    = (3'(port) < bcode_link_wr_count) && (position[port] >= PayloadWords);
    end
  end

  // First header word, lowest port first
  always_comb begin
    current_hdr = base_hdr;
    next_hdr    = NoHeader;
    for (int port = OB_WR_PORTS - 1; port >= 0; port--) begin
      if (base_hdr.none && in_current[port] && bcode_link_wr_hdr_start[port]) begin
        current_hdr = '{none: 1'b0, index: PAYLOAD_LEN_W'(position[port])};
      end
      if (in_next[port] && bcode_link_wr_hdr_start[port]) begin
        next_hdr = '{none: 1'b0, index: PAYLOAD_LEN_W'(position[port] - PayloadWords)};
      end
    end
  end

  assign packet_complete = (total_count >= PayloadWords);

  always_comb begin
    if (packet_complete) begin
      fill_count_d = PAYLOAD_LEN_W'(total_count - PayloadWords);
      fill_hdr_d   = next_hdr;
    end else begin
      fill_count_d = PAYLOAD_LEN_W'(total_count);
      fill_hdr_d   = current_hdr;
    end
  end

  assign fill_en = pack_offset_close || (bcode_link_wr_count != '0);

  // --------------------------------------------------------------------------
  // Fill state
  // --------------------------------------------------------------------------
  pag_tmr_reg #(
      .WIDTH      (PAYLOAD_LEN_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_fill_count (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (fill_en),
      .d_i    (fill_count_d),
      .q_o    (fill_count_q),
      .err_o  (pointer_err[0])
  );

  pag_tmr_reg #(
      .WIDTH      ($bits(hdr_offset_t)),
      .RESET_VALUE(NoHeader),
      .RAD_HARD   (RAD_HARD)
  ) u_fill_hdr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (fill_en),
      .d_i    (fill_hdr_d),
      .q_o    (fill_hdr_q),
      .err_o  (pointer_err[1])
  );

  // --------------------------------------------------------------------------
  // Ring of complete packets
  // --------------------------------------------------------------------------
  pag_tmr_reg #(
      .WIDTH      (RING_PTR_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_ring_wr_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (packet_complete),
      .d_i    (ring_wr_ptr_q + 1'b1),
      .q_o    (ring_wr_ptr_q),
      .err_o  (pointer_err[2])
  );

  pag_tmr_reg #(
      .WIDTH      (RING_PTR_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_ring_rd_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (pack_offset_pop),
      .d_i    (ring_rd_ptr_q + 1'b1),
      .q_o    (ring_rd_ptr_q),
      .err_o  (pointer_err[3])
  );

  for (genvar entry = 0; entry < RING_DEPTH; entry++) begin : g_ring
    pag_tmr_reg #(
        .WIDTH      ($bits(hdr_offset_t)),
        .RESET_VALUE(NoHeader),
        .RAD_HARD   (RAD_HARD)
    ) u_entry (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (packet_complete && (ring_wr_ptr_q[RING_PTR_W-1:0] == RING_PTR_W'(entry))),
        .d_i    (current_hdr),
        .q_o    (ring_entry_q[entry]),
        .err_o  (ring_entry_err[entry])
    );
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign offset_pack_full       = (ring_wr_ptr_q != ring_rd_ptr_q);
  assign offset_pack_full_hdr   = ring_entry_q[ring_rd_ptr_q[RING_PTR_W-1:0]];
  assign offset_pack_fill_count = fill_count_q;
  assign offset_pack_fill_hdr   = fill_hdr_q;
  assign offset_tmr_error       = (|pointer_err) || (|ring_entry_err);

endmodule
