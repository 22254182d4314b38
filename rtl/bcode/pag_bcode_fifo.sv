// ============================================================================
// pag_bcode_fifo.sv : coder input FIFO and credit
// ============================================================================

module pag_bcode_fifo
  import pag_pkg::*;
  import pag_bcode_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                         clk,
    input  logic        [           2:0] rst_tmr_n,
    // admission and credit
    input  logic                         seq_admit,
    output logic                         bcode_seq_credit,
    // push side
    input  logic                         mode_bcode_hdr_valid,
    input  sym_hdr_t                     mode_bcode_hdr,
    input  logic                         mode_bcode_line_valid,
    input  value_line_t                  mode_bcode_line,
    // pop side
    output logic                         fifo_walk_empty,
    output sym_hdr_t                     fifo_walk_hdr,
    input  logic                         walk_fifo_pop,
    input  logic                         walk_fifo_read,
    input  logic        [LINE_IDX_W-1:0] walk_fifo_line,
    output value_line_t                  fifo_words_line,
    output logic                         fifo_line_corrected,
    output logic                         fifo_line_uncorrectable,
    // refused push, and state for the checker
    output logic                         fifo_refused,
    output logic        [     PTR_W-1:0] fifo_used,
    output logic        [   COUNT_W-1:0] fifo_outstanding,
    output logic                         fifo_quiet,
    output logic                         fifo_tmr_error
);

  localparam int CheckW = ecc_check_w(LINE_DATA_W, RAD_HARD);
  localparam int StoreW = LINE_DATA_W + CheckW;

  // ==========================================================================
  // Pointers and credit
  // ==========================================================================
  // Pointers, credit count and admission timer keep a next-state logic per
  // copy, each fed by its own copy's feedback voter, so that a transient in
  // one voter or adder reaches one copy only. The credit reload of copy c
  // reads the timer and pointers of copy c.
  logic [            2:0][2*PTR_W-1:0] ptr_state;
  logic [            2:0][2*PTR_W-1:0] ptr_next;
  logic [            2:0][  COUNT_W:0] credit_state;
  logic [            2:0][  COUNT_W:0] credit_next;
  logic [            2:0][QUIET_W-1:0] quiet_state;
  logic [            2:0][QUIET_W-1:0] quiet_next;
  logic [      PTR_W-1:0]              write_ptr_q;
  logic [      PTR_W-1:0]              read_ptr_q;
  logic [    COUNT_W-1:0]              outstanding_q;
  logic                                credit_q;
  logic [    QUIET_W-1:0]              quiet_q;
  logic                                block_hdr;
  logic                                fifo_full;
  logic                                push;
  logic                                block_push;
  logic [            3:0]              tmr_errors;
  logic [CODER_SLOTS-1:0]              hdr_errors;

  // A record that meets CODER_FIFO held records is refused and reported,
  // never written. Credit keeps this from happening unless a fault let a
  // record in. At most CODER_FIFO of the CODER_SLOTS slots are held at once,
  // and the others only let the pointers and line addresses wrap at a power
  // of two.
  assign fifo_full    = (write_ptr_q - read_ptr_q) >= PTR_W'(CODER_FIFO);
  assign block_hdr    = mode_bcode_hdr_valid && (mode_bcode_hdr.kind == REC_BLOCK);
  assign push         = mode_bcode_hdr_valid && !fifo_full;
  assign block_push   = block_hdr && !fifo_full;
  assign fifo_refused = mode_bcode_hdr_valid && fifo_full;

  for (genvar copy = 0; copy < 3; copy++) begin : g_next
    logic [  PTR_W-1:0] write_ptr;
    logic [  PTR_W-1:0] read_ptr;
    logic [  PTR_W-1:0] read_ptr_d;
    logic [COUNT_W-1:0] outstanding;
    logic [COUNT_W-1:0] outstanding_d;
    logic [QUIET_W-1:0] quiet;

    assign write_ptr = ptr_state[copy][2*PTR_W-1:PTR_W];
    assign read_ptr = ptr_state[copy][PTR_W-1:0];
    assign read_ptr_d = read_ptr + PTR_W'(walk_fifo_pop);
    assign outstanding = credit_state[copy][COUNT_W:1];
    assign quiet = quiet_state[copy];

    assign ptr_next[copy] = {write_ptr + PTR_W'(push), read_ptr_d};

    // Cycles left until every admitted record has been pushed. The timer
    // counts down on its own, so an upset in it delays the drained flag by
    // at most DRAIN_QUIET cycles and never holds it low.
    assign quiet_next[copy] = seq_admit ? QUIET_W'(DRAIN_QUIET)
                            : (quiet != '0) ? quiet - QUIET_W'(1) : '0;

    // Admitted and not yet popped. With no record between admission and
    // push the count is rebuilt from the pointers, so that a wrong count
    // lasts only until the pipeline next empties. A refused record stays
    // counted, which brings a count left too low back up.
    always_comb begin
      outstanding_d = outstanding;
      if (quiet == '0) begin
        outstanding_d = COUNT_W'(write_ptr - read_ptr_d) + COUNT_W'(seq_admit);
      end else if (seq_admit && !walk_fifo_pop) begin
        outstanding_d = outstanding + COUNT_W'(1);
      end else if (!seq_admit && walk_fifo_pop) begin
        outstanding_d = outstanding - COUNT_W'(1);
      end
    end

    assign credit_next[copy] = {outstanding_d, outstanding_d < COUNT_W'(CODER_FIFO)};
  end

  pag_tmr_loop #(
      .WIDTH      (2 * PTR_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_ptr_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   ({3{push || walk_fifo_pop}}),
      .d_i    (ptr_next),
      .state_o(ptr_state),
      .q_o    ({write_ptr_q, read_ptr_q}),
      .err_o  (tmr_errors[0])
  );

  // credit resets low and opens in the first cycle after reset
  pag_tmr_loop #(
      .WIDTH      (COUNT_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_credit_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (3'b111),
      .d_i    (credit_next),
      .state_o(credit_state),
      .q_o    ({outstanding_q, credit_q}),
      .err_o  (tmr_errors[1])
  );

  pag_tmr_loop #(
      .WIDTH      (QUIET_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_quiet_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (3'b111),
      .d_i    (quiet_next),
      .state_o(quiet_state),
      .q_o    (quiet_q),
      .err_o  (tmr_errors[3])
  );

  assign fifo_quiet = (quiet_q == '0) && !seq_admit;

  // ==========================================================================
  // Value line slot
  // ==========================================================================
  // Lines of a block follow its header, line 0 in the header's cycle. The
  // lines of a refused block are dropped, because its slot belongs to the
  // oldest queued record.
  logic [    SLOT_W-1:0] line_slot_q;
  logic [    SLOT_W-1:0] line_slot_d;
  logic [LINE_IDX_W-1:0] line_index_q;
  logic [LINE_IDX_W-1:0] line_index_d;
  logic                  line_drop_q;
  logic                  line_drop_d;
  logic                  line_write;

  always_comb begin
    line_slot_d  = line_slot_q;
    line_index_d = line_index_q;
    line_drop_d  = line_drop_q;
    if (block_hdr) begin
      line_slot_d  = write_ptr_q[SLOT_W-1:0];
      line_index_d = LINE_IDX_W'(mode_bcode_line_valid);
      line_drop_d  = fifo_full;
    end else if (mode_bcode_line_valid) begin
      line_index_d = line_index_q + LINE_IDX_W'(1);
    end
  end

  assign line_write = mode_bcode_line_valid && !(block_hdr ? fifo_full : line_drop_q);

  pag_tmr_reg #(
      .WIDTH      (SLOT_W + LINE_IDX_W + 1),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_line_reg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (block_hdr || mode_bcode_line_valid),
      .d_i    ({line_slot_d, line_index_d, line_drop_d}),
      .q_o    ({line_slot_q, line_index_q, line_drop_q}),
      .err_o  (tmr_errors[2])
  );

  assign fifo_tmr_error   = |{hdr_errors, tmr_errors};
  assign bcode_seq_credit = credit_q;
  assign fifo_used        = write_ptr_q - read_ptr_q;
  assign fifo_outstanding = outstanding_q;
  assign fifo_walk_empty  = (write_ptr_q == read_ptr_q);

  // ==========================================================================
  // Record headers
  // ==========================================================================
  // Headers are triplicated as well, because an upset in the kind of a
  // queued end record would lose the end word and never retire the frame.
  // A refused block that ends its slice moves the slice end to the newest
  // queued block of the slice, so that the walker still closes the skip run
  // and pads the slice. That block waits nine records behind the head.
  sym_hdr_t [CODER_SLOTS-1:0] hdr_slot_q;
  logic     [     SLOT_W-1:0] newest_slot;
  sym_hdr_t                   newest_hdr;
  sym_hdr_t                   newest_closed;
  logic                       close_newest;

  assign newest_slot = write_ptr_q[SLOT_W-1:0] - SLOT_W'(1);
  assign newest_hdr = hdr_slot_q[newest_slot];
  assign close_newest = fifo_refused && (mode_bcode_hdr.kind == REC_BLOCK) && mode_bcode_hdr.last
                     && (newest_hdr.kind == REC_BLOCK) && !newest_hdr.last;

  always_comb begin
    newest_closed      = newest_hdr;
    newest_closed.last = 1'b1;
  end

  for (genvar slot = 0; slot < CODER_SLOTS; slot++) begin : g_hdr
    logic slot_write;

    assign slot_write = (push && (write_ptr_q[SLOT_W-1:0] == SLOT_W'(slot)))
        || (close_newest && (newest_slot == SLOT_W'(slot)));

    pag_tmr_reg #(
        .WIDTH      ($bits(sym_hdr_t)),
        .RESET_VALUE('0),
        .RAD_HARD   (RAD_HARD)
    ) u_hdr_reg (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (slot_write),
        .d_i    (close_newest ? newest_closed : mode_bcode_hdr),
        .q_o    (hdr_slot_q[slot]),
        .err_o  (hdr_errors[slot])
    );
  end

  assign fifo_walk_hdr = hdr_slot_q[read_ptr_q[SLOT_W-1:0]];

  // ==========================================================================
  // Value lines
  // ==========================================================================
  logic [LINE_ADDR_W-1:0] line_write_addr;
  logic [LINE_ADDR_W-1:0] line_read_addr;
  logic [LINE_DATA_W-1:0] line_write_data;
  logic [     CheckW-1:0] line_write_check;
  logic [     StoreW-1:0] line_read_word;

  assign line_write_addr = block_push ? {write_ptr_q[SLOT_W-1:0], LINE_IDX_W'(0)}
                                      : {line_slot_q, line_index_q};
  assign line_read_addr = {read_ptr_q[SLOT_W-1:0], walk_fifo_line};
  assign line_write_data = mode_bcode_line;

  pag_ecc_enc #(
      .DATA_W  (LINE_DATA_W),
      .RAD_HARD(RAD_HARD)
  ) u_line_enc (
      .data_i (line_write_data),
      .check_o(line_write_check)
  );

  // A line is written in the cycle it arrives and read no earlier than the
  // cycle after, because the walker sees a record only once its header has
  // been pushed and reads at most one line per cycle.
  pag_ram_tp #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(StoreW)
  ) u_line_ram (
      .clk    (clk),
      .we_i   (line_write),
      .waddr_i(line_write_addr),
      .wdata_i({line_write_check, line_write_data}),
      .re_i   (walk_fifo_read),
      .raddr_i(line_read_addr),
      .rdata_o(line_read_word)
  );

  pag_ecc_dec #(
      .DATA_W  (LINE_DATA_W),
      .RAD_HARD(RAD_HARD)
  ) u_line_dec (
      .data_i (line_read_word[LINE_DATA_W-1:0]),
      .check_i(line_read_word[StoreW-1:LINE_DATA_W]),
      .data_o (fifo_words_line),
      .sec_o  (fifo_line_corrected),
      .ded_o  (fifo_line_uncorrectable)
  );

endmodule
