// ============================================================================
// pag_wstore_assert.sv : register bus and swap checks
// ============================================================================

module pag_wstore_assert
  import pag_pkg::*;
  import pag_wstore_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic     [APB_ADDR_W-1:0] paddr,
    input logic     [APB_DATA_W-1:0] pwdata,
    input logic     [    STRB_W-1:0] pstrb,
    input logic     [APB_DATA_W-1:0] prdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic                      access,
    input logic                      capture,
    input logic                      bus_valid,
    input bus_req_t                  request_q,
    input logic                      bank_locked,
    input logic                      command_write,
    input logic                      wstore_seq_restart,
    input reg_req_t                  wstore_mon_req,
    input logic                      ingest_wstore_hdr_accept,
    input hdr_cfg_t                  wstore_ingest_hdr_cfg,
    input logic                      cfg_active,
    input logic                      cfg_swap_pending,
    input logic                      cfg_tmr_error,
    input logic     [           1:0] bank_tmr_error
);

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

  logic upset;
  assign upset = cfg_tmr_error || (|bank_tmr_error);

  // ==========================================================================
  // Register bus
  // ==========================================================================
  a_error_in_access :
  assert property (@(posedge clk) disable iff (in_reset) pslverr |-> psel && penable && pready);

  a_no_data_on_error :
  assert property (@(posedge clk) disable iff (in_reset) pslverr |-> prdata == '0);

  a_closed_port :
  assert property (@(posedge clk) !pready |-> !pslverr && (prdata == '0));

  a_stays_open :
  assert property (@(posedge clk) disable iff (in_reset) pready |=> pready);

  // the access phase runs on what the setup phase captured, which the
  // master holds through the transfer
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (in_reset) access |-> $past(capture));

  a_access_registered :
  assert property (@(posedge clk) disable iff (in_reset) bus_valid == access);

  a_request_held :
  assert property (@(posedge clk) disable iff (in_reset)
    access |-> (request_q.write == pwrite) &&
      (request_q.addr[APB_ADDR_W-1:2] == paddr[APB_ADDR_W-1:2]) &&
      (!pwrite || ((request_q.wdata == pwdata) && (request_q.strb == pstrb))));

  a_monitor_in_access :
  assert property (@(posedge clk) disable iff (in_reset) wstore_mon_req.valid |-> access);

  a_locked_bank_refused :
  assert property (@(posedge clk) disable iff (in_reset)
    access && request_q.write && (request_q.kind == ACCESS_BANK) && bank_locked |-> pslverr);

  a_pending_shadow_refused :
  assert property (@(posedge clk) disable iff (in_reset)
    access && request_q.write && (request_q.kind inside {ACCESS_BANK, ACCESS_SHADOW}) &&
      cfg_swap_pending |-> pslverr);

  a_unmapped_refused :
  assert property (@(posedge clk) disable iff (in_reset)
    access && (request_q.kind == ACCESS_NONE) |-> pslverr);

  // ==========================================================================
  // Commands and swap
  // ==========================================================================
  a_restart_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
    wstore_seq_restart |-> command_write ##1 !wstore_seq_restart);

  a_swap_request :
  assert property (@(posedge clk) disable iff (in_reset)
    !cfg_swap_pending ##1 cfg_swap_pending |-> $past(
      command_write
  ));

  a_swap_taken :
  assert property (@(posedge clk) disable iff (in_reset)
    ingest_wstore_hdr_accept && cfg_swap_pending |=> (cfg_active != $past(
      cfg_active
  )) && !cfg_swap_pending);

  a_active_held :
  assert property (@(posedge clk) disable iff (in_reset)
    !(ingest_wstore_hdr_accept && cfg_swap_pending) |=> cfg_active == $past(
      cfg_active
  ));

  a_header_bank :
  assert property (@(posedge clk) disable iff (in_reset)
    wstore_ingest_hdr_cfg.bank == (cfg_swap_pending ? !cfg_active : cfg_active));

  // A pending swap freezes what the next header takes, and the header that
  // takes it leaves the same set active. An upset of a single-copy register
  // may break both, so they are skipped while one is reported.
  a_pending_header_held :
  assert property (@(posedge clk) disable iff (in_reset || upset)
    cfg_swap_pending && !ingest_wstore_hdr_accept |=> $stable(
      wstore_ingest_hdr_cfg
  ));

  a_swap_keeps_header :
  assert property (@(posedge clk) disable iff (in_reset || upset)
    ingest_wstore_hdr_accept && cfg_swap_pending |=> $stable(
      wstore_ingest_hdr_cfg
  ));

endmodule
