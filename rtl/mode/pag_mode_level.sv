// ============================================================================
// pag_mode_level.sv : slice rate-control level from buffer occupancy
// ============================================================================

module pag_mode_level
  import pag_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [           2:0]               rst_tmr_n,
    input  logic                                slice_start_i,
    input  logic [     OCC_W-1:0]               occupancy_i,
    input  logic [NUM_THRESH-1:0][THRESH_W-1:0] thresh_i,
    output logic [   LEVEL_W-1:0]               level_o,
    output logic                                err_o
);

  // ==========================================================================
  // Capture in the record cycle
  // ==========================================================================
  logic                                slice_start_s1;
  logic [     OCC_W-1:0]               occupancy_s1;
  logic [NUM_THRESH-1:0][THRESH_W-1:0] thresh_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_start_s1 <= 1'b0;
    end else begin
      slice_start_s1 <= slice_start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (slice_start_i) begin
      occupancy_s1 <= occupancy_i;
      thresh_s1    <= thresh_i;
    end
  end

  // ==========================================================================
  // Threshold compare
  // ==========================================================================
  logic                  slice_start_s2;
  logic [NUM_THRESH-1:0] reached_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_start_s2 <= 1'b0;
    end else begin
      slice_start_s2 <= slice_start_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (slice_start_s1) begin
      for (int k = 0; k < NUM_THRESH; k++) begin
        reached_s2[k] <= (occupancy_s1 >= OCC_W'(thresh_s1[k]));
      end
    end
  end

  // ==========================================================================
  // Level count and slice register
  // ==========================================================================
  // Thresholds are not required to rise, so the level is a count, not a
  // priority encode.
  logic [LEVEL_W-1:0] count;
  logic [LEVEL_W-1:0] slice_level_q;

  always_comb begin
    count = '0;
    for (int k = 0; k < NUM_THRESH; k++) begin
      count = count + LEVEL_W'(reached_s2[k]);
    end
  end

  pag_tmr_reg #(
      .WIDTH      (LEVEL_W),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_slice_level (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (slice_start_s2),
      .d_i    (count),
      .q_o    (slice_level_q),
      .err_o  (err_o)
  );

  // Level of a block record, read in its third cycle (A+2)
  assign level_o = slice_start_s2 ? count : slice_level_q;

endmodule
