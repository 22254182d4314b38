// ============================================================================
// refstore_env.sv : reference store bank schedule environment
// ============================================================================

module refstore_env
  import pag_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic      [LINE_IDX_W-1:0] phase_start_in,
    input logic                       rec_valid_in,
    input rec_kind_e                  rec_kind_in,
    input logic      [  BCOORD_W-1:0] rec_brow_in,
    input logic      [  BCOORD_W-1:0] rec_bcol_in,
    input logic                       rec_abort_in,
    input logic                       rec_ignore_in,
    input logic                       wb_valid_in,
    input line_t                      wb_pix_in,
    input logic                       wb_intra_in
);

  localparam int HistoryDepth = LAT_WB + BLK_DIM;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ==========================================================================
  // Records on the slot grid
  // ==========================================================================
  // Records come at phase 0 of an eight-cycle grid, whose phase after reset
  // is left free.
  logic [LINE_IDX_W-1:0] phase_q;
  rec_t                  rec;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= phase_start_in;
    else phase_q <= phase_q + 1'b1;
  end

  always_comb begin
    rec            = '0;
    rec.valid      = rst_n && rec_valid_in && (phase_q == '0);
    rec.kind       = rec_kind_in;
    rec.brow       = rec_brow_in;
    rec.bcol       = rec_bcol_in;
    rec.abort_skip = rec_abort_in;
    rec.ecc_ignore = rec_ignore_in;
  end

  // ==========================================================================
  // Write-back lines LAT_WB + r cycles after their block
  // ==========================================================================
  // Any line of a writing block may be left out, which covers every
  // subset the mode decision can send.
  logic [HistoryDepth-1:0]               writes_q;
  logic [HistoryDepth-1:0][BCOORD_W-1:0] brow_q;
  logic [HistoryDepth-1:0][BCOORD_W-1:0] bcol_q;
  wb_t                                   wb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_q <= '0;
      brow_q   <= '0;
      bcol_q   <= '0;
    end else begin
      writes_q <= {
        writes_q[HistoryDepth-2:0], rec.valid && (rec.kind == REC_BLOCK) && !rec.abort_skip
      };
      brow_q <= {brow_q[HistoryDepth-2:0], rec.brow};
      bcol_q <= {bcol_q[HistoryDepth-2:0], rec.bcol};
    end
  end

  always_comb begin
    wb       = '0;
    wb.pix   = wb_pix_in;
    wb.intra = wb_intra_in;
    for (int line = 0; line < BLK_DIM; line++) begin
      if (writes_q[LAT_WB+line-1]) begin
        wb.valid = rst_n && wb_valid_in;
        wb.line  = LINE_IDX_W'(line);
        wb.brow  = brow_q[LAT_WB+line-1];
        wb.bcol  = bcol_q[LAT_WB+line-1];
      end
    end
  end

  // ==========================================================================
  // Store
  // ==========================================================================
  logic          line_valid;
  line_t         line_data;
  logic          ded;
  logic          poison;
  refstore_evt_t evt;
  log_req_t      log_req;

  pag_refstore #(
      .RAD_HARD(RAD_HARD)
  ) u_refstore (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_tmr_n               ({3{rst_n}}),
      .seq_core_rec            (rec),
      .mode_refstore_wb        (wb),
      .refstore_mode_line_valid(line_valid),
      .refstore_mode_line      (line_data),
      .refstore_mode_ded       (ded),
      .refstore_mode_poison    (poison),
      .refstore_mon_evt        (evt),
      .refstore_mon_log        (log_req)
  );

endmodule

bind pag_refstore pag_refstore_assert u_assert (.*);
