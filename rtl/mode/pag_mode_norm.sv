// ============================================================================
// pag_mode_norm.sv : latent-norm statistics and frame flag
// ============================================================================

module pag_mode_norm
  import pag_pkg::*;
  import pag_mode_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic           [         2:0] rst_tmr_n,
    input  frame_desc_t    [NUM_TAGS-1:0] desc_i,
    input  norm_limits_t   [         1:0] limits_i,
    // record at the decision stage, cycles A+35 to A+42
    input  slot_ctx_t                     ctx_i,
    input  logic                          result_cycle_i,
    input  latent_result_t                result_i,
    input  logic           [         1:0] bank_error_i,
    output logic                          flag_o,
    output logic                          unmeasured_o,
    // record at the header push, cycle A+42
    input  slot_ctx_t                     header_ctx_i,
    input  logic                          header_cycle_i,
    output norm_snap_t                    snap_o,
    // state for the checker
    output norm_acc_t                     state_o,
    output logic                          err_o
);

  typedef logic [NORM_W-1:0] norm_t;
  typedef logic [NORM_W-3:0] quad_t;  // four magnitudes, at most 512

  // magnitude of a saturated latent, 128 for -128
  function automatic logic [LATENT_W-1:0] magnitude(input logic [LATENT_W-1:0] latent);
    return latent[LATENT_W-1] ? LATENT_W'(-latent) : latent;
  endfunction

  // ==========================================================================
  // Magnitude sums of four latents (cycle A+39)
  // ==========================================================================
  localparam int Quads = NUM_LATENTS / 4;

  logic              block_result;
  quad_t [Quads-1:0] quad_d;
  quad_t [Quads-1:0] quad_s40;
  logic              take_s40;

  assign block_result = result_cycle_i && (ctx_i.hdr.kind == REC_BLOCK) && result_i.valid;

  always_comb begin
    for (int q = 0; q < Quads; q++) begin
      quad_d[q] = '0;
      for (int k = 4 * q; k < 4 * q + 4; k++) begin
        quad_d[q] += quad_t'(magnitude(result_i.latent[k]));
      end
    end
  end

  // A slice parity error vetoes LATENT in this cycle, so it leaves the block
  // out as well. The other causes come with the context.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s40 <= 1'b0;
    end else begin
      take_s40 <= block_result && !ctx_i.norm_skip && !result_i.enc_error && !result_i.dec_error;
    end
  end

  always_ff @(posedge clk) begin
    if (block_result) begin
      quad_s40 <= quad_d;
    end
  end

  // ==========================================================================
  // Frame causes and bank limits
  // ==========================================================================
  // The descriptor is held until the frame retires, and a bank is never
  // written while a frame uses it, so both are read in the cycle that needs
  // them rather than carried with the record.
  frame_causes_t causes;
  logic          bank;
  logic          new_reference;
  norm_limits_t  limits;

  assign causes        = desc_i[ctx_i.hdr.tag].causes;
  assign bank          = desc_i[ctx_i.hdr.tag].hdr.bank;
  assign new_reference = causes.reset || causes.restart || causes.roi_change;
  assign limits        = limits_i[bank];

  // ==========================================================================
  // Block norm and outlying block (cycle A+40)
  // ==========================================================================
  // The bank error is read in the cycle in which step 5 reads it, so a block
  // is left out exactly when its LATENT is refused for the bank.
  norm_t norm_d;
  logic  measure_s41;
  norm_t norm_s41;
  logic  outlying_s41;

  assign norm_d = norm_t'(quad_s40[0]) + norm_t'(quad_s40[1]) + norm_t'(quad_s40[2])
                + norm_t'(quad_s40[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_s41 <= 1'b0;
    end else begin
      measure_s41 <= take_s40 && !bank_error_i[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (take_s40) begin
      norm_s41     <= norm_d;
      outlying_s41 <= (norm_d > limits.block_limit);
    end
  end

  // ==========================================================================
  // Frame statistics (cycle A+41)
  // ==========================================================================
  logic            clear;
  norm_acc_t       acc_q;
  norm_acc_t [2:0] acc_state;
  norm_acc_t [2:0] acc_d;
  logic      [2:0] acc_en;

  assign clear = header_cycle_i && (header_ctx_i.hdr.kind inside {REC_FRAME_START, REC_FRAME_END});

  // Each copy adds to its own vote. A frame holds at most 1,024 blocks, and
  // both frame records clear the statistics, so neither count can wrap.
  for (genvar copy = 0; copy < 3; copy++) begin : g_next
    always_comb begin
      acc_d[copy] = '0;
      if (!clear) begin
        acc_d[copy].measured = 1'b1;
        acc_d[copy].count    = acc_state[copy].count + NORM_COUNT_W'(outlying_s41);
        acc_d[copy].total    = acc_state[copy].total + NORM_SUM_W'(norm_s41);
      end
    end

    assign acc_en[copy] = clear || measure_s41;
  end

  pag_tmr_loop #(
      .WIDTH      ($bits(norm_acc_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_acc (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (acc_en),
      .d_i    (acc_d),
      .state_o(acc_state),
      .q_o    (acc_q),
      .err_o  (err_o)
  );

  assign state_o = acc_q;

  // ==========================================================================
  // Frame judgement, end record at the decision stage (cycle A+41)
  // ==========================================================================
  // A frame whose reference is not the previous frame is not measured, and
  // a frame limit of 0 turns the flag off.
  assign unmeasured_o = new_reference || !acc_q.measured || (limits.frame_limit == '0);
  assign flag_o = !unmeasured_o && (acc_q.count >= limits.frame_limit);

  // ==========================================================================
  // Snapshot, with the end record's coder push (cycle A+42, seen from A+43)
  // ==========================================================================
  logic       publish;
  norm_snap_t snap_d;

  assign publish = header_cycle_i && (header_ctx_i.hdr.kind == REC_FRAME_END)
                && !header_ctx_i.hdr.norm_unmeasured;
  assign snap_d = '{
          valid: 1'b1,
          count: acc_q.count,
          flag: header_ctx_i.hdr.norm_flag,
          sum: acc_q.total,
          frame_number: desc_i[header_ctx_i.hdr.tag].frame_number
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_o <= '0;
    end else if (publish) begin
      snap_o <= snap_d;
    end else begin
      snap_o.valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================
  // A copy's measured bit is set by every add and never read back
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{ctx_i, header_ctx_i, result_i.ok, causes.gap};
    for (int copy = 0; copy < 3; copy++) begin
      unused_inputs ^= acc_state[copy].measured;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      unused_inputs ^= ^{desc_i[t].hdr.cfg, desc_i[t].hdr.set_id, desc_i[t].timestamp};
    end
  end

endmodule
