// ============================================================================
// pag_link_offset.sv : packet filling and first-header ring
// ============================================================================

module pag_link_offset
  import pag_pkg::*;
  import pag_link_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                 clk,
    input  logic        [              2:0]      rst_tmr_n,
    input  logic        [              2:0][2:0] link_offset_taken,
    input  logic        [  OB_WR_PORTS-1:0]      bcode_link_wr_hdr_start,
    input  logic                                 pack_offset_close,
    input  logic                                 pack_offset_pop,
    output logic                                 offset_pack_full,
    output hdr_offset_t                          offset_pack_full_hdr,
    output logic        [    OB_ADDR_W-1:0]      offset_pack_full_start,
    output logic        [PAYLOAD_LEN_W-1:0]      offset_pack_fill_count,
    output hdr_offset_t                          offset_pack_fill_hdr,
    output logic        [    OB_ADDR_W-1:0]      offset_pack_fill_start,
    output logic                                 offset_tmr_error
);

  localparam int PositionWidth = PAYLOAD_LEN_W + 1;
  localparam logic [PositionWidth-1:0] PayloadWords = PositionWidth'(PAYLOAD_WORDS);
  localparam logic [OB_ADDR_W-1:0] PayloadStep = OB_ADDR_W'(PAYLOAD_WORDS);
  localparam hdr_offset_t NoHeader = '{none: 1'b1, index: '0};

  // packet being filled, with its first buffer word
  typedef struct packed {
    logic [PAYLOAD_LEN_W-1:0] count;
    hdr_offset_t              hdr;
    logic [OB_ADDR_W-1:0]     start;
  } fill_t;

  typedef struct packed {
    hdr_offset_t          hdr;
    logic [OB_ADDR_W-1:0] start;
  } entry_t;

  typedef struct packed {
    fill_t  fill;
    logic   complete;
    entry_t current;
  } step_t;

  localparam fill_t FillReset = '{count: '0, hdr: NoHeader, start: '0};
  localparam entry_t EntryReset = '{hdr: NoHeader, start: '0};

  fill_t                                      fill_q;
  logic   [           2:0][$bits(fill_t)-1:0] fill_state;
  logic   [           2:0][$bits(fill_t)-1:0] fill_next;
  logic   [           2:0]                    fill_en;
  logic   [           2:0]                    complete_copy;
  logic   [           2:0]                    pop_copy;
  logic   [           2:0][     RING_PTR_W:0] ring_wr_next;
  logic   [           2:0][     RING_PTR_W:0] ring_wr_state;
  logic   [           2:0][     RING_PTR_W:0] ring_rd_next;
  logic   [           2:0][     RING_PTR_W:0] ring_rd_state;
  logic   [           2:0]                    taken;
  step_t                                      step;
  entry_t [           2:0]                    copy_entry;
  logic                                       unused_step;
  logic                                       packet_complete;

  logic   [  RING_PTR_W:0]                    ring_wr_ptr_q;
  logic   [  RING_PTR_W:0]                    ring_rd_ptr_q;
  entry_t [RING_DEPTH-1:0]                    ring_entry_q;
  logic   [RING_DEPTH-1:0]                    ring_entry_err;
  logic   [           2:0]                    pointer_err;

  // --------------------------------------------------------------------------
  // Word positions in the packet being filled
  // --------------------------------------------------------------------------
  // A partial packet closed in this cycle takes only the words of earlier
  // cycles, so this cycle's words open the next packet, which starts in the
  // buffer after the closed packet's words.
  function automatic step_t fill_step(input fill_t fill, input logic [2:0] count,
                                      input logic [OB_WR_PORTS-1:0] hdr_start, input logic close);
    logic        [PositionWidth-1:0] base_count;
    hdr_offset_t                     base_hdr;
    logic        [    OB_ADDR_W-1:0] base_start;
    logic        [PositionWidth-1:0] total_count;
    logic        [PositionWidth-1:0] position;
    logic                            in_current;
    logic                            in_next;
    hdr_offset_t                     next_hdr;
    step_t                           result;

    base_count           = close ? '0 : PositionWidth'(fill.count);
    base_hdr             = close ? NoHeader : fill.hdr;
    base_start           = close ? fill.start + OB_ADDR_W'(fill.count) : fill.start;
    total_count          = base_count + PositionWidth'(count);

    // first header word, lowest port first
    result.current.hdr   = base_hdr;
    result.current.start = base_start;
    next_hdr             = NoHeader;
    for (int port = OB_WR_PORTS - 1; port >= 0; port--) begin
      position   = base_count + PositionWidth'(port);
      in_current = (3'(port) < count) && (position < PayloadWords);
      in_next    = (3'(port) < count) && (position >= PayloadWords);
      if (base_hdr.none && in_current && hdr_start[port]) begin
        result.current.hdr = '{none: 1'b0, index: PAYLOAD_LEN_W'(position)};
      end
      if (in_next && hdr_start[port]) begin
        next_hdr = '{none: 1'b0, index: PAYLOAD_LEN_W'(position - PayloadWords)};
      end
    end

    result.complete = (total_count >= PayloadWords);
    if (result.complete) begin
      // a closed packet leaves too few words to complete one
      result.fill = '{
          count: PAYLOAD_LEN_W'(total_count - PayloadWords),
          hdr: next_hdr,
          start: fill.start + PayloadStep
      };
    end else begin
      result.fill = '{
          count: PAYLOAD_LEN_W'(total_count),
          hdr: result.current.hdr,
          start: base_start
      };
    end
    return result;
  endfunction

  // The close comes late from the flush timer, so both steps are formed
  // ahead of it and the close only selects one.
  function automatic step_t fill_select(input fill_t fill, input logic [2:0] count,
                                        input logic [OB_WR_PORTS-1:0] hdr_start, input logic close);
    step_t open_step;
    step_t closed_step;
    open_step   = fill_step(fill, count, hdr_start, 1'b0);
    closed_step = fill_step(fill, count, hdr_start, 1'b1);
    return close ? closed_step : open_step;
  endfunction

  // --------------------------------------------------------------------------
  // Fill state
  // --------------------------------------------------------------------------
  // Each copy counts the words that its own copy of the write side took and
  // steps from its own feedback voter, so that a transient reaches one copy
  // only. The ring entry is data and is written from the voted fill. A pop
  // of an empty ring, which only a transient on the pop can cause, leaves
  // that copy's ring read pointer where it is.
  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      step_t copy_step;
      copy_step = fill_select(
        fill_t'(fill_state[copy]),
        link_offset_taken[copy],
        bcode_link_wr_hdr_start,
        pack_offset_close
      );
      fill_next[copy] = copy_step.fill;
      complete_copy[copy] = copy_step.complete;
      copy_entry[copy] = copy_step.current;
      fill_en[copy] = pack_offset_close || (link_offset_taken[copy] != '0);
      pop_copy[copy] = pack_offset_pop && (ring_wr_state[copy] != ring_rd_state[copy]);
      ring_wr_next[copy] = ring_wr_state[copy] + 1'b1;
      ring_rd_next[copy] = ring_rd_state[copy] + 1'b1;
    end
  end

  assign taken = (link_offset_taken[0] & link_offset_taken[1])
      | (link_offset_taken[0] & link_offset_taken[2]) | (link_offset_taken[1] & link_offset_taken[2]);
  assign step = fill_select(fill_q, taken, bcode_link_wr_hdr_start, pack_offset_close);
  assign packet_complete = step.complete;

  // the voted step gives only the ring entry and its write
  assign unused_step = ^{step.fill, copy_entry};

  pag_tmr_loop #(
      .WIDTH      ($bits(fill_t)),
      .RESET_VALUE(FillReset),
      .RAD_HARD   (RAD_HARD)
  ) u_fill (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (fill_en),
      .d_i    (fill_next),
      .state_o(fill_state),
      .q_o    (fill_q),
      .err_o  (pointer_err[0])
  );

  // --------------------------------------------------------------------------
  // Ring of complete packets
  // --------------------------------------------------------------------------
  pag_tmr_loop #(
      .WIDTH      (RING_PTR_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_ring_wr_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (complete_copy),
      .d_i    (ring_wr_next),
      .state_o(ring_wr_state),
      .q_o    (ring_wr_ptr_q),
      .err_o  (pointer_err[1])
  );

  pag_tmr_loop #(
      .WIDTH      (RING_PTR_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_ring_rd_ptr (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (pop_copy),
      .d_i    (ring_rd_next),
      .state_o(ring_rd_state),
      .q_o    (ring_rd_ptr_q),
      .err_o  (pointer_err[2])
  );

  for (genvar entry = 0; entry < RING_DEPTH; entry++) begin : g_ring
    pag_tmr_reg #(
        .WIDTH      ($bits(entry_t)),
        .RESET_VALUE(EntryReset),
        .RAD_HARD   (RAD_HARD)
    ) u_entry (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (packet_complete && (ring_wr_ptr_q[RING_PTR_W-1:0] == RING_PTR_W'(entry))),
        .d_i    (step.current),
        .q_o    (ring_entry_q[entry]),
        .err_o  (ring_entry_err[entry])
    );
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign offset_pack_full       = (ring_wr_ptr_q != ring_rd_ptr_q);
  assign offset_pack_full_hdr   = ring_entry_q[ring_rd_ptr_q[RING_PTR_W-1:0]].hdr;
  assign offset_pack_full_start = ring_entry_q[ring_rd_ptr_q[RING_PTR_W-1:0]].start;
  assign offset_pack_fill_count = fill_q.count;
  assign offset_pack_fill_hdr   = fill_q.hdr;
  assign offset_pack_fill_start = fill_q.start;
  assign offset_tmr_error       = (|pointer_err) || (|ring_entry_err);

endmodule
