// ============================================================================
// pag_wstore_snap.sv : latent-norm snapshot registers
// ============================================================================

module pag_wstore_snap
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                        clk,
    input  logic       [           2:0] rst_tmr_n,
    // statistics of a measured frame, one cycle
    input  norm_snap_t                  mode_wstore_norm_snap,
    // a read of NORM_SNAP_COUNT completes
    input  logic                        bus_snap_latch,
    output logic       [APB_DATA_W-1:0] snap_bus_count_word,
    output logic       [APB_DATA_W-1:0] snap_bus_sum_word,
    output logic       [APB_DATA_W-1:0] snap_bus_frame_word,
    output logic                        snap_tmr_error
);

  snap_live_t    [2:0] live_state;
  snap_live_t    [2:0] live_d;
  snap_live_t          live_q;
  snap_latched_t [2:0] latched_state;
  snap_latched_t [2:0] latched_d;
  snap_latched_t       latched_q;
  logic          [1:0] state_err;

  // ==========================================================================
  // Live snapshot
  // ==========================================================================
  for (genvar copy = 0; copy < 3; copy++) begin : g_live_copy
    assign live_d[copy] = '{
            valid: 1'b1,
            flag: mode_wstore_norm_snap.flag,
            count: mode_wstore_norm_snap.count,
            sum: mode_wstore_norm_snap.sum,
            frame_number: mode_wstore_norm_snap.frame_number
        };
  end

  pag_tmr_loop #(
      .WIDTH      ($bits(snap_live_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_live (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   ({3{mode_wstore_norm_snap.valid}}),
      .d_i    (live_d),
      .state_o(live_state),
      .q_o    (live_q),
      .err_o  (state_err[0])
  );

  // ==========================================================================
  // Latched sum and frame number
  // ==========================================================================
  // Each copy latches from its own copy of the live snapshot. A publish in
  // the cycle of the read reaches the live registers at the same edge, so
  // the latch takes the snapshot that the read returns.
  for (genvar copy = 0; copy < 3; copy++) begin : g_latched_copy
    assign latched_d[copy] = '{
            sum: live_state[copy].sum,
            frame_number: live_state[copy].frame_number
        };
  end

  pag_tmr_loop #(
      .WIDTH      ($bits(snap_latched_t)),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_latched (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   ({3{bus_snap_latch}}),
      .d_i    (latched_d),
      .state_o(latched_state),
      .q_o    (latched_q),
      .err_o  (state_err[1])
  );

  // ==========================================================================
  // Register words
  // ==========================================================================
  always_comb begin
    snap_bus_count_word = '0;
    snap_bus_count_word[NORM_COUNT_W-1:0] = live_q.count;
    snap_bus_count_word[16] = live_q.flag;
    snap_bus_count_word[31] = live_q.valid;
  end

  assign snap_bus_sum_word   = APB_DATA_W'(latched_q.sum);
  assign snap_bus_frame_word = APB_DATA_W'(latched_q.frame_number);
  assign snap_tmr_error      = |state_err;

  // The latched copies load from the live ones alone, and software reads the
  // sum and the frame number only as latched
  logic unused_latched_state;
  assign unused_latched_state = ^{latched_state, live_q.sum, live_q.frame_number};

endmodule
