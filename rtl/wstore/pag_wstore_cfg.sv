// ============================================================================
// pag_wstore_cfg.sv : shadow, active and link configuration registers
// ============================================================================

module pag_wstore_cfg
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                        clk,
    input  logic       [           2:0] rst_tmr_n,
    // register access, from the setup phase registers
    input  logic       [APB_ADDR_W-1:0] bus_cfg_addr,
    input  logic       [APB_DATA_W-1:0] bus_cfg_wdata,
    input  logic       [    STRB_W-1:0] bus_cfg_strb,
    input  logic                        bus_cfg_write,
    input  logic                        bus_cfg_swap,
    output logic       [APB_DATA_W-1:0] cfg_bus_rdata,
    // SH_ROI check, in the setup phase from the bus pins
    input  logic       [APB_DATA_W-1:0] bus_cfg_setup_wdata,
    input  logic       [    STRB_W-1:0] bus_cfg_setup_strb,
    output logic                        cfg_bus_setup_roi_invalid,
    // header capture
    input  logic                        ingest_wstore_hdr_accept,
    output frame_cfg_t                  cfg_hdr_cfg,
    // state
    output misc_cfg_t                   wstore_misc_cfg,
    output logic                        cfg_active,
    output logic                        cfg_swap_pending,
    output logic                        cfg_tmr_error
);

  localparam int RoiFieldWidth = 9;
  localparam int BlockShift = $clog2(BLK_DIM);
  localparam logic [E_W-1:0] EReset = LATENT ? E_RESET : '0;
  localparam frame_cfg_t CfgReset = '{
      roi_w_blocks: BCOUNT_W'(MAX_BLOCKS),
      roi_h_blocks: BCOUNT_W'(MAX_BLOCKS),
      e: EReset,
      rc_thresh: RC_THRESH_RESET
  };

  logic       [     APB_DATA_W-1:0] byte_mask;
  logic       [     APB_DATA_W-1:0] merged;
  logic       [  RoiFieldWidth-1:0] roi_width;
  logic       [  RoiFieldWidth-1:0] roi_height;
  logic                             roi_valid;
  logic       [     APB_DATA_W-1:0] setup_mask;
  logic       [     APB_DATA_W-1:0] setup_roi;
  logic                             take_swap;
  logic                             swap_pending_d;
  frame_cfg_t                       shadow_q;
  frame_cfg_t                       shadow_d;
  frame_cfg_t                       active_cfg_q;
  logic                             active_q;
  logic                             swap_pending_q;
  logic                             restart_en_q;
  logic       [ IDLE_TIMEOUT_W-1:0] idle_timeout_q;
  logic       [FLUSH_TIMEOUT_W-1:0] flush_timeout_q;
  logic       [   WDOG_LIMIT_W-1:0] wdog_limit_q;
  logic       [                7:0] state_err;

  // ==========================================================================
  // Register views
  // ==========================================================================
  function automatic logic [APB_DATA_W-1:0] roi_word(input logic [BCOUNT_W-1:0] width_blocks,
                                                     input logic [BCOUNT_W-1:0] height_blocks);
    return {7'b0, height_blocks, BlockShift'(0), 7'b0, width_blocks, BlockShift'(0)};
  endfunction

  function automatic logic [APB_DATA_W-1:0] pair_word(input logic [THRESH_W-1:0] low,
                                                      input logic [THRESH_W-1:0] high);
    return {4'b0, high, 4'b0, low};
  endfunction

  always_comb begin
    case (bus_cfg_addr)
      REG_CTRL: cfg_bus_rdata = APB_DATA_W'(restart_en_q);
      REG_IDLE_TIMEOUT: cfg_bus_rdata = APB_DATA_W'(idle_timeout_q);
      REG_FLUSH_TIMEOUT: cfg_bus_rdata = APB_DATA_W'(flush_timeout_q);
      REG_WDOG_LIMIT: cfg_bus_rdata = APB_DATA_W'(wdog_limit_q);
      REG_SH_ROI: cfg_bus_rdata = roi_word(shadow_q.roi_w_blocks, shadow_q.roi_h_blocks);
      REG_SH_CODING: cfg_bus_rdata = APB_DATA_W'(shadow_q.e);
      REG_SH_RC_T12: cfg_bus_rdata = pair_word(shadow_q.rc_thresh[0], shadow_q.rc_thresh[1]);
      REG_SH_RC_T34: cfg_bus_rdata = pair_word(shadow_q.rc_thresh[2], shadow_q.rc_thresh[3]);
      REG_SH_RC_T56: cfg_bus_rdata = pair_word(shadow_q.rc_thresh[4], shadow_q.rc_thresh[5]);
      REG_SH_RC_T7: cfg_bus_rdata = pair_word(shadow_q.rc_thresh[6], '0);
      REG_ACT_ROI: cfg_bus_rdata = roi_word(active_cfg_q.roi_w_blocks, active_cfg_q.roi_h_blocks);
      REG_ACT_CODING: cfg_bus_rdata = APB_DATA_W'(active_cfg_q.e);
      REG_ACT_RC_T12:
      cfg_bus_rdata = pair_word(active_cfg_q.rc_thresh[0], active_cfg_q.rc_thresh[1]);
      REG_ACT_RC_T34:
      cfg_bus_rdata = pair_word(active_cfg_q.rc_thresh[2], active_cfg_q.rc_thresh[3]);
      REG_ACT_RC_T56:
      cfg_bus_rdata = pair_word(active_cfg_q.rc_thresh[4], active_cfg_q.rc_thresh[5]);
      REG_ACT_RC_T7: cfg_bus_rdata = pair_word(active_cfg_q.rc_thresh[6], '0);
      default: cfg_bus_rdata = '0;
    endcase
  end

  // ==========================================================================
  // Writes
  // ==========================================================================
  // Unstrobed bytes keep their value
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      byte_mask[8*lane+:8]  = {8{bus_cfg_strb[lane]}};
      setup_mask[8*lane+:8] = {8{bus_cfg_setup_strb[lane]}};
    end
  end

  assign merged = (cfg_bus_rdata & ~byte_mask) | (bus_cfg_wdata & byte_mask);

  // bits 31:28 belong to no field of any register here
  logic unused_merged;
  assign unused_merged = ^merged[APB_DATA_W-1:28];

  // SH_ROI is checked on the value after the merge. Only a write to it can
  // change it, so the setup phase sees the value that the access phase
  // merges with, and the check stays off the access phase.
  assign setup_roi = (roi_word(
      shadow_q.roi_w_blocks, shadow_q.roi_h_blocks
  ) & ~setup_mask) | (bus_cfg_setup_wdata & setup_mask);
  assign roi_width = setup_roi[RoiFieldWidth-1:0];
  assign roi_height = setup_roi[16+:RoiFieldWidth];
  assign roi_valid  = (roi_width != '0) && (roi_width <= RoiFieldWidth'(MAX_BLOCKS * BLK_DIM)) &&
                      (roi_width[BlockShift-1:0] == '0) &&
                      (roi_height != '0) && (roi_height <= RoiFieldWidth'(MAX_BLOCKS * BLK_DIM)) &&
                      (roi_height[BlockShift-1:0] == '0);

  assign cfg_bus_setup_roi_invalid = !roi_valid;

  logic unused_setup_roi;
  assign unused_setup_roi = ^{setup_roi[APB_DATA_W-1:16+RoiFieldWidth],
                              setup_roi[15:RoiFieldWidth]};

  always_comb begin
    shadow_d = shadow_q;
    if (bus_cfg_write) begin
      case (bus_cfg_addr)
        REG_SH_ROI: begin
          shadow_d.roi_w_blocks = BCOUNT_W'(merged[RoiFieldWidth-1:0] >> BlockShift);
          shadow_d.roi_h_blocks = BCOUNT_W'(merged[16+:RoiFieldWidth] >> BlockShift);
        end
        REG_SH_CODING: begin
          // LATENT=0 builds accept the write and keep E at 0
          if (LATENT) shadow_d.e = merged[E_W-1:0];
        end
        REG_SH_RC_T12: begin
          shadow_d.rc_thresh[0] = merged[THRESH_W-1:0];
          shadow_d.rc_thresh[1] = merged[16+:THRESH_W];
        end
        REG_SH_RC_T34: begin
          shadow_d.rc_thresh[2] = merged[THRESH_W-1:0];
          shadow_d.rc_thresh[3] = merged[16+:THRESH_W];
        end
        REG_SH_RC_T56: begin
          shadow_d.rc_thresh[4] = merged[THRESH_W-1:0];
          shadow_d.rc_thresh[5] = merged[16+:THRESH_W];
        end
        REG_SH_RC_T7: begin
          shadow_d.rc_thresh[6] = merged[THRESH_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Swap
  // ==========================================================================
  // The request is taken by a header accepted after the cycle of the write.
  // Shadow writes are refused while it is pending, so the header and the
  // active copy take the shadow register as it stands. A request written
  // while one is pending has no further effect, also in the cycle in which
  // the header takes it.
  assign take_swap      = ingest_wstore_hdr_accept && swap_pending_q;
  assign swap_pending_d = take_swap ? 1'b0 : (swap_pending_q || bus_cfg_swap);
  assign cfg_hdr_cfg    = swap_pending_q ? shadow_q : active_cfg_q;

  // ==========================================================================
  // Registers
  // ==========================================================================
  pag_tmr_reg #(
      .WIDTH      ($bits(frame_cfg_t)),
      .RESET_VALUE(CfgReset),
      .RAD_HARD   (RAD_HARD)
  ) u_shadow (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (bus_cfg_write),
      .d_i    (shadow_d),
      .q_o    (shadow_q),
      .err_o  (state_err[0])
  );

  pag_tmr_reg #(
      .WIDTH      ($bits(frame_cfg_t)),
      .RESET_VALUE(CfgReset),
      .RAD_HARD   (RAD_HARD)
  ) u_active_cfg (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (take_swap),
      .d_i    (shadow_q),
      .q_o    (active_cfg_q),
      .err_o  (state_err[1])
  );

  pag_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .RAD_HARD   (RAD_HARD)
  ) u_active (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (take_swap),
      .d_i    (!active_q),
      .q_o    (active_q),
      .err_o  (state_err[2])
  );

  pag_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .RAD_HARD   (RAD_HARD)
  ) u_swap_pending (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (take_swap || bus_cfg_swap),
      .d_i    (swap_pending_d),
      .q_o    (swap_pending_q),
      .err_o  (state_err[3])
  );

  // Restart on expiry is armed from reset, so that a hang needs no register
  // write to be recovered
  pag_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1),
      .RAD_HARD   (RAD_HARD)
  ) u_restart_en (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (bus_cfg_write && (bus_cfg_addr == REG_CTRL)),
      .d_i    (merged[0]),
      .q_o    (restart_en_q),
      .err_o  (state_err[4])
  );

  pag_tmr_reg #(
      .WIDTH      (IDLE_TIMEOUT_W),
      .RESET_VALUE(IDLE_TIMEOUT_RESET),
      .RAD_HARD   (RAD_HARD)
  ) u_idle_timeout (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (bus_cfg_write && (bus_cfg_addr == REG_IDLE_TIMEOUT)),
      .d_i    (merged[IDLE_TIMEOUT_W-1:0]),
      .q_o    (idle_timeout_q),
      .err_o  (state_err[5])
  );

  pag_tmr_reg #(
      .WIDTH      (FLUSH_TIMEOUT_W),
      .RESET_VALUE(FLUSH_TIMEOUT_RESET),
      .RAD_HARD   (RAD_HARD)
  ) u_flush_timeout (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (bus_cfg_write && (bus_cfg_addr == REG_FLUSH_TIMEOUT)),
      .d_i    (merged[FLUSH_TIMEOUT_W-1:0]),
      .q_o    (flush_timeout_q),
      .err_o  (state_err[6])
  );

  pag_tmr_reg #(
      .WIDTH      (WDOG_LIMIT_W),
      .RESET_VALUE(WDOG_LIMIT_RESET),
      .RAD_HARD   (RAD_HARD)
  ) u_wdog_limit (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (bus_cfg_write && (bus_cfg_addr == REG_WDOG_LIMIT)),
      .d_i    (merged[WDOG_LIMIT_W-1:0]),
      .q_o    (wdog_limit_q),
      .err_o  (state_err[7])
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign wstore_misc_cfg = '{
          idle_timeout: idle_timeout_q,
          flush_timeout: flush_timeout_q,
          wdog_limit: wdog_limit_q,
          wdog_restart_en: restart_en_q
      };

  assign cfg_active = active_q;
  assign cfg_swap_pending = swap_pending_q;
  assign cfg_tmr_error = |state_err;

endmodule
