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
    input  logic                         rst_n,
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

  pointers_t  pointers_q;
  pointers_t  pointers_d;
  logic       pointers_en;
  logic       pop;
  slice_evt_t entries_q   [SLICE_QUEUE];

  assign queue_parse_count    = pointers_q.write - pointers_q.read;
  assign ingest_seq_evt_valid = queue_parse_count != '0;
  assign ingest_seq_evt       = entries_q[pointers_q.read[IndexW-1:0]];
  assign pop                  = ingest_seq_evt_valid && seq_ingest_evt_ready;

  // Pointers
  always_comb begin
    pointers_d  = pointers_q;
    pointers_en = row_queue_push || pop || seq_ingest_flush;
    if (seq_ingest_flush) begin
      pointers_d = '0;
    end else begin
      if (row_queue_push) begin
        pointers_d.write = pointers_q.write + QUEUE_PTR_W'(1);
      end
      if (pop) begin
        pointers_d.read = pointers_q.read + QUEUE_PTR_W'(1);
      end
    end
  end

  pag_tmr_reg #(
      .WIDTH      ($bits(pointers_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_pointers_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (pointers_en),
      .d_i    (pointers_d),
      .q_o    (pointers_q),
      .err_o  (queue_tmr_error)
  );

  // Entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < SLICE_QUEUE; entry++) begin
        entries_q[entry] <= '0;
      end
    end else if (row_queue_push && !seq_ingest_flush) begin
      entries_q[pointers_q.write[IndexW-1:0]] <= row_queue_evt;
    end
  end

endmodule
