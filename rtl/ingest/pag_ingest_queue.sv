// ============================================================================
// pag_ingest_queue.sv : slice event queue to the sequencer
// ============================================================================

module pag_ingest_queue
  import pag_pkg::*;
  import pag_ingest_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                         clk,
    input  logic       [            2:0] rst_tmr_n,
    input  logic                         row_queue_push,
    input  slice_evt_t                   row_queue_evt,
    input  logic                         seq_ingest_flush,
    output logic                         ingest_seq_evt_valid,
    output slice_evt_t                   ingest_seq_evt,
    input  logic                         seq_ingest_evt_ready,
    output logic       [QUEUE_PTR_W-1:0] queue_parse_count,
    output logic                         queue_tmr_error
);

  localparam int IndexW = QUEUE_PTR_W - 1;

  typedef struct packed {
    logic [QUEUE_PTR_W-1:0] write;
    logic [QUEUE_PTR_W-1:0] read;
  } pointers_t;

  pointers_t                                           pointers_q;
  logic       [            2:0][$bits(pointers_t)-1:0] pointers_state;
  logic       [            2:0][$bits(pointers_t)-1:0] pointers_next;
  logic       [            2:0]                        pointers_en;
  logic       [            2:0]                        push_copy;
  logic                                                push;
  logic                                                pointers_error;
  logic                                                pop;
  slice_evt_t                                          entries_q      [SLICE_QUEUE];
  logic       [SLICE_QUEUE-1:0]                        entry_write;
  logic       [SLICE_QUEUE-1:0]                        entry_error;

  assign queue_parse_count    = pointers_q.write - pointers_q.read;
  assign ingest_seq_evt_valid = queue_parse_count != '0;
  assign ingest_seq_evt       = entries_q[pointers_q.read[IndexW-1:0]];
  assign pop                  = ingest_seq_evt_valid && seq_ingest_evt_ready;

  // Pointers
  // Each copy steps from its own feedback voter, so that a transient in one
  // step reaches one copy only. A push into a full queue, which only a
  // transient on the parser's count can cause, is refused by each copy, and
  // the entry is written on the vote of the three.
  always_comb begin
    for (int copy = 0; copy < 3; copy++) begin
      pointers_t current;
      pointers_t next;
      logic      copy_pop;
      current = pointers_t'(pointers_state[copy]);
      push_copy[copy] = row_queue_push
          && ((current.write - current.read) < QUEUE_PTR_W'(SLICE_QUEUE));
      copy_pop = pop && (current.write != current.read);
      next = current;
      if (seq_ingest_flush) begin
        next = '0;
      end else begin
        if (push_copy[copy]) begin
          next.write = current.write + QUEUE_PTR_W'(1);
        end
        if (copy_pop) begin
          next.read = current.read + QUEUE_PTR_W'(1);
        end
      end
      pointers_next[copy] = next;
      pointers_en[copy]   = push_copy[copy] || copy_pop || seq_ingest_flush;
    end
  end

  assign push = (push_copy[0] && push_copy[1]) || (push_copy[0] && push_copy[2])
      || (push_copy[1] && push_copy[2]);

  pag_tmr_loop #(
      .WIDTH      ($bits(pointers_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_pointers_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (pointers_en),
      .d_i    (pointers_next),
      .state_o(pointers_state),
      .q_o    (pointers_q),
      .err_o  (pointers_error)
  );

  // Entries wait behind earlier slices for as long as the core is held, so
  // they are protected like the pointers.
  for (genvar entry = 0; entry < SLICE_QUEUE; entry++) begin : g_entry
    assign entry_write[entry] = push && !seq_ingest_flush
        && (pointers_q.write[IndexW-1:0] == IndexW'(unsigned'(entry)));

    pag_tmr_reg #(
        .WIDTH      ($bits(slice_evt_t)),
        .RESET_VALUE('0),
        .RAD_HARD   (RAD_HARD)
    ) u_entry (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (entry_write[entry]),
        .d_i    (row_queue_evt),
        .q_o    (entries_q[entry]),
        .err_o  (entry_error[entry])
    );
  end

  assign queue_tmr_error = pointers_error || (|entry_error);

endmodule
