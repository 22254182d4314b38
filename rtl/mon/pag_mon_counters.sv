// ============================================================================
// pag_mon_counters.sv : saturating event counters
// ============================================================================

module pag_mon_counters
  import pag_pkg::*;
  import pag_mon_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      regs_counters_clear,
    input  logic [   NUM_COUNTERS-1:0][    INC_W-1:0] evt_counters_inc,
    input  logic [COUNTER_INDEX_W-1:0]                regs_counters_index,
    output logic [      COUNTER_W-1:0]                counters_regs_next,
    output logic [   NUM_COUNTERS-1:0][COUNTER_W-1:0] counters_regs_value
);

  // The counters are statistics that steer no decision and reach no output
  // but the register read, so they are plain flops. An upset costs one wrong
  // count, which the next COUNTER_CLEAR removes.
  logic [NUM_COUNTERS-1:0][    INC_W-1:0] inc_q;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_q;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_d;
  logic [NUM_COUNTERS-1:0]                count_en;

  // Events are registered before the adders, so that no unit's event logic
  // meets the carry chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
    end else begin
      inc_q <= evt_counters_inc;
    end
  end

  // Next values
  always_comb begin
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      logic [COUNTER_W:0] sum;
      sum         = {1'b0, count_q[n]} + (COUNTER_W + 1)'(inc_q[n]);
      count_en[n] = regs_counters_clear || (inc_q[n] != '0);
      if (regs_counters_clear) begin
        count_d[n] = '0;
      end else if (sum[COUNTER_W]) begin
        count_d[n] = '1;
      end else begin
        count_d[n] = sum[COUNTER_W-1:0];
      end
    end
  end

  // Counter flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        if (count_en[n]) begin
          count_q[n] <= count_d[n];
        end
      end
    end
  end

  assign counters_regs_value = count_q;

  // Next value of the counter at the setup-phase index. count_d equals
  // count_q in a cycle with no increment and no clear.
  always_comb begin
    counters_regs_next = '0;
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      if (regs_counters_index == COUNTER_INDEX_W'(n)) begin
        counters_regs_next = count_d[n];
      end
    end
  end

endmodule
