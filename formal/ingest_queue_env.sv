// ============================================================================
// ingest_queue_env.sv : row queue order environment
// ============================================================================

module ingest_queue_env
  import pag_pkg::*;
  import pag_ingest_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input slice_evt_t evt_in,
    input logic       flush,
    input logic       ready
);

  localparam int IndexW = QUEUE_PTR_W - 1;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ==========================================================================
  // Queue
  // ==========================================================================
  logic                         evt_valid;
  slice_evt_t                   evt_out;
  logic       [QUEUE_PTR_W-1:0] count;
  logic                         tmr_error;
  logic                         pop;

  pag_ingest_queue #(
      .RAD_HARD(RAD_HARD)
  ) u_queue (
      .clk                 (clk),
      .rst_tmr_n           ({3{rst_n}}),
      .row_queue_push      (push),
      .row_queue_evt       (evt_in),
      .seq_ingest_flush    (flush),
      .ingest_seq_evt_valid(evt_valid),
      .ingest_seq_evt      (evt_out),
      .seq_ingest_evt_ready(ready),
      .queue_parse_count   (count),
      .queue_tmr_error     (tmr_error)
  );

  assign pop = evt_valid && ready;

  // The row stage pushes only while the queue has room (a_queue_no_overflow
  // in pag_ingest_assert), except in a flush, which empties the queue.
  always_comb begin
    if (rst_n && push && !flush) assume (count < QUEUE_PTR_W'(SLICE_QUEUE));
  end

  // ==========================================================================
  // Model queue
  // ==========================================================================
  // Every event pushed outside a flush leaves the queue once, in the order
  // it came, so no row is lost or duplicated.
  slice_evt_t                   model_q       [SLICE_QUEUE];
  logic       [QUEUE_PTR_W-1:0] model_write_q;
  logic       [QUEUE_PTR_W-1:0] model_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      model_write_q <= '0;
      model_read_q  <= '0;
    end else begin
      if (push) begin
        model_q[model_write_q[IndexW-1:0]] <= evt_in;
        model_write_q <= model_write_q + QUEUE_PTR_W'(1);
      end
      if (pop) begin
        model_read_q <= model_read_q + QUEUE_PTR_W'(1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_row_count : assert (count == model_write_q - model_read_q);
      a_row_head : assert (!evt_valid || (evt_out == model_q[model_read_q[IndexW-1:0]]));
    end
  end

  // ==========================================================================
  // Helping invariants
  // ==========================================================================
  // The queue's pointers equal the model's, and every held entry equals the
  // model's, which makes the two properties inductive.
  always_comb begin
    if (rst_n) begin
      a_model_write : assert (u_queue.pointers_q.write == model_write_q);
      a_model_read : assert (u_queue.pointers_q.read == model_read_q);
      a_model_bound : assert (count <= QUEUE_PTR_W'(SLICE_QUEUE));
    end
  end

  for (genvar entry = 0; entry < SLICE_QUEUE; entry++) begin : g_entry
    logic [IndexW-1:0] index;

    assign index = model_read_q[IndexW-1:0] + IndexW'(entry);

    always_comb begin
      if (rst_n && (QUEUE_PTR_W'(entry) < count)) begin
        a_model_entry : assert (u_queue.entries_q[index] == model_q[index]);
      end
    end
  end

endmodule
