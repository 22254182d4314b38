// ============================================================================
// pag_refstore_assert.sv : reference store checker
// ============================================================================

// The checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pag_refstore_assert
  import pag_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input rec_t                seq_core_rec,
    input wb_t                 mode_refstore_wb,
    input logic                refstore_mode_line_valid,
    input logic                refstore_mode_ded,
    input logic                refstore_mode_poison,
    input refstore_evt_t       refstore_mon_evt,
    input log_req_t            refstore_mon_log,
    input logic          [1:0] bank_read_en,
    input logic          [1:0] bank_write_en
);
  /* verilator lint_on UNUSEDSIGNAL */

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

  logic block_admit;
  logic block_writes;

  assign block_admit  = seq_core_rec.valid && (seq_core_rec.kind == REC_BLOCK);
  assign block_writes = block_admit && !seq_core_rec.abort_skip;

  // ==========================================================================
  // Bank schedule
  // ==========================================================================
  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (in_reset)
    !(bank_read_en[0] && bank_write_en[0]) && !(bank_read_en[1] && bank_write_en[1]))
  else $error("refstore: read and write in one bank in one cycle");

  // Same property as one clocked expression, the form the formal flow reads
  a_bank_exclusive_formal :
  assert property (@(posedge clk)
    !rst_n || (!(bank_read_en[0] && bank_write_en[0]) && !(bank_read_en[1] && bank_write_en[1])));

  // The formal flow reads only the properties above
`ifndef FORMAL

  // ==========================================================================
  // Inputs follow the slot schedule
  // ==========================================================================
  a_record_spacing :
  assert property (@(posedge clk) disable iff (in_reset)
    seq_core_rec.valid |=> !seq_core_rec.valid [* (SLOT_CYCLES - 1)])
  else $error("refstore: records closer than one slot");

  // admissions of the last LAT_WB + BLK_DIM cycles, entry k from k + 1 cycles ago
  localparam int HistoryDepth = LAT_WB + BLK_DIM;

  typedef struct packed {
    logic                writes;
    logic [BCOORD_W-1:0] brow;
    logic [BCOORD_W-1:0] bcol;
  } admission_t;

  admission_t admit_history_q[HistoryDepth];

  // synchronous reset, so that the history holds no unknown after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 0; age < HistoryDepth; age++) begin
        admit_history_q[age] <= '0;
      end
    end else begin
      admit_history_q[0] <= '{block_writes, seq_core_rec.brow, seq_core_rec.bcol};
      for (int age = 1; age < HistoryDepth; age++) begin
        admit_history_q[age] <= admit_history_q[age-1];
      end
    end
  end

  // write-back line r belongs to a writing block admitted LAT_WB + r cycles earlier
  for (genvar line = 0; line < BLK_DIM; line++) begin : g_wb_line
    a_wb_timing :
    assert property (@(posedge clk) disable iff (in_reset)
      (mode_refstore_wb.valid && (mode_refstore_wb.line == LINE_IDX_W'(unsigned'(line)))) |->
        (admit_history_q[LAT_WB+line-1].writes
         && (admit_history_q[LAT_WB+line-1].brow == mode_refstore_wb.brow)
         && (admit_history_q[LAT_WB+line-1].bcol == mode_refstore_wb.bcol)))
    else $error("refstore: write-back of line %0d off its slot", line);
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  a_line_window :
  assert property (@(posedge clk) disable iff (in_reset)
    block_admit |-> ##LAT_READ refstore_mode_line_valid [* BLK_DIM])
  else $error("refstore: read lines not in cycles A+3 to A+10");

  a_line_count :
  assert property (@(posedge clk) disable iff (in_reset) $rose(
      refstore_mode_line_valid
  ) |-> refstore_mode_line_valid [* BLK_DIM] ##1
      (!refstore_mode_line_valid || $past(
      block_admit, LAT_READ
  )))
  else $error("refstore: read line run not eight lines");

  a_ded_in_line :
  assert property (@(posedge clk) disable iff (in_reset)
    (refstore_mode_ded || refstore_mode_poison) |-> refstore_mode_line_valid)
  else $error("refstore: ded or poison outside a read line");

  // The monitor outputs follow the line outputs by one cycle
  a_ded_counted :
  assert property (@(posedge clk) disable iff (in_reset)
    refstore_mode_ded |=> refstore_mon_evt.ref_uncorrectable)
  else $error("refstore: uncorrectable line not counted");

  a_count_on_ded :
  assert property (@(posedge clk) disable iff (in_reset) refstore_mon_evt.ref_uncorrectable |-> $past(
      refstore_mode_ded
  ))
  else $error("refstore: uncorrectable event without an uncorrectable line");

  a_log_on_ded :
  assert property (@(posedge clk) disable iff (in_reset) refstore_mon_log.valid |-> $past(
      refstore_mode_ded
  ))
  else $error("refstore: log entry without an uncorrectable line");

  a_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {
        refstore_mode_line_valid,
        refstore_mode_ded,
        refstore_mode_poison,
        refstore_mon_evt,
        refstore_mon_log.valid,
        bank_read_en,
        bank_write_en
      }
  ))
  else $error("refstore: unknown control output");

`endif

endmodule
