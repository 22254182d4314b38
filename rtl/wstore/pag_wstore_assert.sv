// ============================================================================
// pag_wstore_assert.sv : register bus, swap, slice and snapshot checks
// ============================================================================

module pag_wstore_assert
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               psel,
    input logic                                               penable,
    input logic                                               pwrite,
    input logic          [ APB_ADDR_W-1:0]                    paddr,
    input logic          [ APB_DATA_W-1:0]                    pwdata,
    input logic          [     STRB_W-1:0]                    pstrb,
    input logic          [ APB_DATA_W-1:0]                    prdata,
    input logic                                               pready,
    input logic                                               pslverr,
    input logic                                               access,
    input logic                                               capture,
    input logic                                               bus_valid,
    input bus_req_t                                           request_q,
    input logic                                               bank_locked,
    input logic                                               wstore_seq_restart,
    input reg_req_t                                           wstore_mon_req,
    input logic                                               ingest_wstore_hdr_accept,
    input hdr_cfg_t                                           wstore_ingest_hdr_cfg,
    input logic                                               cfg_active,
    input logic                                               cfg_swap_pending,
    input logic                                               cfg_tmr_error,
    input logic          [            1:0]                    bank_tmr_error,
    input logic          [            1:0]                    bank_in_error,
    input bank_words_t   [            1:0]                    bank_words,
    input norm_limits_t  [            1:0]                    wstore_mode_norm_limits,
    input norm_snap_t                                         mode_wstore_norm_snap,
    input logic                                               snap_latch,
    input logic          [ APB_DATA_W-1:0]                    snap_count_word,
    input logic          [ APB_DATA_W-1:0]                    snap_sum_word,
    input logic          [ APB_DATA_W-1:0]                    snap_frame_word,
    input logic                                               snap_tmr_error,
    input wslice_req_t   [SLICE_PORTS-1:0]                    slice_req,
    input logic          [SLICE_PORTS-1:0][SLICE_SELECTS-1:0] slice_select_q,
    input logic          [SLICE_PORTS-1:0]                    slice_load_q,
    input logic                                               select_tmr_error,
    input enc_l1_slice_t                                      slice_enc_l1_d,
    input enc_l1_slice_t                                      slice_enc_l1_q,
    input enc_l2_slice_t                                      slice_enc_l2_d,
    input enc_l2_slice_t                                      slice_enc_l2_q,
    input dec_l1_slice_t                                      slice_dec_l1_d,
    input dec_l1_slice_t                                      slice_dec_l1_q,
    input dec_l2_slice_t                                      slice_dec_l2_d,
    input dec_l2_slice_t                                      slice_dec_l2_q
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
  assign upset = cfg_tmr_error || (|bank_tmr_error) || select_tmr_error || snap_tmr_error;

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
  // a COMMAND write with the bit and its strobe set, from the pins that the
  // master holds through the transfer
  logic command_restart;
  logic command_swap;

  assign command_restart = access && pwrite && (paddr[APB_ADDR_W-1:2] == REG_COMMAND[APB_ADDR_W-1:2]) &&
      pstrb[0] && pwdata[0];
  assign command_swap = access && pwrite && (paddr[APB_ADDR_W-1:2] == REG_COMMAND[APB_ADDR_W-1:2]) &&
      pstrb[0] && pwdata[1];

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (in_reset) wstore_seq_restart == command_restart);

  a_swap_request :
  assert property (@(posedge clk) disable iff (in_reset)
    !cfg_swap_pending ##1 cfg_swap_pending |-> $past(
      command_swap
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

  a_no_bank_error_voted :
  assert property (@(posedge clk) disable iff (in_reset) RAD_HARD |-> bank_in_error == 2'b00);

  // ==========================================================================
  // Latent-norm limits
  // ==========================================================================
  for (genvar bank = 0; bank < 2; bank++) begin : g_limits
    norm_limits_t expected_limits;

    assign expected_limits.frame_limit =
        LATENT ? bank_words[bank][INDEX_NORM_LIMITS][FRAME_LIMIT_LSB+:NORM_COUNT_W] : '0;
    assign expected_limits.block_limit =
        LATENT ? bank_words[bank][INDEX_NORM_LIMITS][BLOCK_LIMIT_LSB+:NORM_W] : '0;

    a_limits_voted :
    assert property (@(posedge clk) wstore_mode_norm_limits[bank] == expected_limits);
  end

  // ==========================================================================
  // Latent-norm snapshot
  // ==========================================================================
  // Model of the live snapshot and of the latch. An upset reported in the
  // snapshot registers stops the value checks of the live snapshot until the
  // next publish, and those of the latched words until a latch after that.
  snap_live_t    snap_model;
  snap_latched_t latched_model;
  logic          live_checked;
  logic          latched_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_model      <= '0;
      latched_model   <= '0;
      live_checked    <= 1'b1;
      latched_checked <= 1'b1;
    end else begin
      if (snap_latch)
        latched_model <= '{sum: snap_model.sum, frame_number: snap_model.frame_number};
      if (mode_wstore_norm_snap.valid) begin
        snap_model <= '{
            valid: 1'b1,
            flag: mode_wstore_norm_snap.flag,
            count: mode_wstore_norm_snap.count,
            sum: mode_wstore_norm_snap.sum,
            frame_number: mode_wstore_norm_snap.frame_number
        };
      end
      if (snap_tmr_error) begin
        live_checked    <= 1'b0;
        latched_checked <= 1'b0;
      end else begin
        if (mode_wstore_norm_snap.valid) live_checked <= 1'b1;
        if (snap_latch) latched_checked <= live_checked;
      end
    end
  end

  a_snap_latch_on_read :
  assert property (@(posedge clk) disable iff (in_reset)
    snap_latch == (access && !pwrite && (request_q.addr == REG_NORM_SNAP_COUNT)));

  // NORM_SNAP_SUM and NORM_SNAP_FRAME change only at a read of
  // NORM_SNAP_COUNT
  a_snap_latched_held :
  assert property (@(posedge clk) disable iff (in_reset || upset) !snap_latch |=> $stable(
      snap_sum_word
  ) && $stable(
      snap_frame_word
  ));

  a_snap_reads :
  assert property (@(posedge clk) disable iff (in_reset)
    access && !pwrite && !pslverr |->
      (request_q.addr != REG_NORM_SNAP_COUNT || prdata == snap_count_word) &&
      (request_q.addr != REG_NORM_SNAP_SUM || prdata == snap_sum_word) &&
      (request_q.addr != REG_NORM_SNAP_FRAME || prdata == snap_frame_word));

  if (LATENT) begin : g_snap
    a_snap_live :
    assert property (@(posedge clk) disable iff (in_reset || upset)
      live_checked |-> snap_count_word ==
        {snap_model.valid, 14'b0, snap_model.flag, 5'b0, snap_model.count});

    // the latch takes the snapshot that the read returns, also when a new
    // one is published in the cycle of the read
    a_snap_latched :
    assert property (@(posedge clk) disable iff (in_reset || upset)
      latched_checked |-> (snap_sum_word == APB_DATA_W'(latched_model.sum)) &&
        (snap_frame_word == latched_model.frame_number));
  end else begin : g_no_snap
    a_snap_zero :
    assert property (@(posedge clk)
      (snap_count_word == '0) && (snap_sum_word == '0) && (snap_frame_word == '0));
  end

  // ==========================================================================
  // Weight slices
  // ==========================================================================
  // Expected slices, taken from the voted words by the layout of the bank
  // words: W1[j][p] in byte p mod 4 of word 16j + p/4, W2[k][j] in byte
  // j mod 4 of word 512 + 8k + j/4, shift q in bits 4(q mod 8) of word
  // 640 + q/8.
  function automatic logic [WEIGHT_W-1:0] w1_of(input bank_words_t words, input int unit,
                                                input int pixel);
    return words[(unit<<4)+(pixel>>2)][8*(pixel&3)+:8];
  endfunction

  function automatic logic [WEIGHT_W-1:0] w2_of(input bank_words_t words, input int latent,
                                                input int unit);
    return words[512+(latent<<3)+(unit>>2)][8*(unit&3)+:8];
  endfunction

  function automatic logic [SHIFT_W-1:0] shift_at(input bank_words_t words, input int q);
    return words[640+(q>>3)][4*(q&7)+:4];
  endfunction

  function automatic w1_slice_t expected_w1(input bank_words_t words, input int line);
    w1_slice_t slice;
    for (int unit = 0; unit < NUM_HIDDEN; unit++) begin
      for (int column = 0; column < LINE_PIX; column++) begin
        slice.weight[unit][column] = w1_of(words, unit, 8 * line + column);
      end
      slice.parity[unit] = ^slice.weight[unit];
    end
    return slice;
  endfunction

  function automatic w2_slice_t expected_w2(input bank_words_t words, input int pair);
    w2_slice_t slice;
    for (int row = 0; row < 2; row++) begin
      for (int unit = 0; unit < NUM_HIDDEN; unit++) begin
        slice.weight[row][unit] = w2_of(words, 2 * pair + row, unit);
      end
      for (int group = 0; group < NUM_HIDDEN / 8; group++) begin
        slice.parity[row][group] = ^slice.weight[row][8*group+:8];
      end
    end
    return slice;
  endfunction

  // ==========================================================================
  // Registered selects
  // ==========================================================================
  // The select takes the request of the cycle before, one-hot over bank and
  // index, and holds it until the next request. The slice register loads in
  // the cycle after a request.
  for (genvar port = 0; port < SLICE_PORTS; port++) begin : g_select
    if (LATENT) begin : g_latent
      a_select_one_hot :
      assert property (@(posedge clk) disable iff (in_reset || upset) $onehot0(
          slice_select_q[port]
      ));

      a_select_decoded :
      assert property (@(posedge clk) disable iff (in_reset || upset)
        slice_req[port].valid |=> slice_select_q[port] == SLICE_SELECTS'(1) << $past(
          {slice_req[port].bank, slice_req[port].index}
      ));

      a_select_held :
      assert property (@(posedge clk) disable iff (in_reset || upset)
        !slice_req[port].valid |=> $stable(
          slice_select_q[port]
      ));

      a_load_after_request :
      assert property (@(posedge clk) disable iff (in_reset || upset) slice_load_q[port] == $past(
          slice_req[port].valid
      ));
    end else begin : g_no_latent
      a_no_select :
      assert property (@(posedge clk) (slice_select_q[port] == '0) && !slice_load_q[port]);
    end
  end

  // ==========================================================================
  // Slice registers
  // ==========================================================================
  // Expected slice of each port, from the voted words of the cycle after
  // the request, to compare with the slice register a cycle later
  enc_l1_slice_t expected_enc_l1;
  enc_l2_slice_t expected_enc_l2;
  dec_l1_slice_t expected_dec_l1;
  dec_l2_slice_t expected_dec_l2;

  enc_l1_slice_t loaded_enc_l1;
  enc_l2_slice_t loaded_enc_l2;
  dec_l1_slice_t loaded_dec_l1;
  dec_l2_slice_t loaded_dec_l2;

  wslice_req_t [SLICE_PORTS-1:0] request_before;

  always_ff @(posedge clk) begin
    request_before <= slice_req;
    if (slice_load_q[PORT_ENC_L1]) loaded_enc_l1 <= slice_enc_l1_d;
    if (slice_load_q[PORT_ENC_L2]) loaded_enc_l2 <= slice_enc_l2_d;
    if (slice_load_q[PORT_DEC_L1]) loaded_dec_l1 <= slice_dec_l1_d;
    if (slice_load_q[PORT_DEC_L2]) loaded_dec_l2 <= slice_dec_l2_d;
  end

  always_ff @(posedge clk) begin
    wslice_req_t request;
    request = request_before[PORT_ENC_L1];
    if (request.valid) begin
      expected_enc_l1.w1 <= expected_w1(bank_words[request.bank], int'(request.index));
      for (int unit = 0; unit < NUM_HIDDEN; unit++) begin
        expected_enc_l1.shift[unit]        <= shift_at(bank_words[request.bank], unit);
        expected_enc_l1.shift_parity[unit] <= ^shift_at(bank_words[request.bank], unit);
      end
    end
    request = request_before[PORT_ENC_L2];
    if (request.valid) begin
      expected_enc_l2.w2 <= expected_w2(bank_words[request.bank], int'(request.index));
      for (int row = 0; row < 2; row++) begin
        expected_enc_l2.shift[row] <= shift_at(
            bank_words[request.bank], 32 + 2 * int'(request.index) + row
        );
        expected_enc_l2.shift_parity[row] <= ^shift_at(
            bank_words[request.bank], 32 + 2 * int'(request.index) + row
        );
      end
    end
    request = request_before[PORT_DEC_L1];
    if (request.valid) begin
      expected_dec_l1.w2 <= expected_w2(bank_words[request.bank], int'(request.index));
      for (int unit = 0; unit < NUM_HIDDEN; unit++) begin
        expected_dec_l1.shift[unit]        <= shift_at(bank_words[request.bank], 48 + unit);
        expected_dec_l1.shift_parity[unit] <= ^shift_at(bank_words[request.bank], 48 + unit);
      end
    end
    request = request_before[PORT_DEC_L2];
    if (request.valid) begin
      expected_dec_l2.w1           <= expected_w1(bank_words[request.bank], int'(request.index));
      expected_dec_l2.shift        <= shift_at(bank_words[request.bank], 80);
      expected_dec_l2.shift_parity <= ^shift_at(bank_words[request.bank], 80);
    end
  end

  // parity errors of a held slice, as the MAC arrays check them
  logic enc_l1_bad;
  logic enc_l2_bad;
  logic dec_l1_bad;
  logic dec_l2_bad;

  assign enc_l1_bad = enc_l1_slice_bad(slice_enc_l1_q);
  assign enc_l2_bad = enc_l2_slice_bad(slice_enc_l2_q);
  assign dec_l1_bad = dec_l1_slice_bad(slice_dec_l1_q);
  assign dec_l2_bad = dec_l2_slice_bad(slice_dec_l2_q);

  if (LATENT) begin : g_slices
    // The value selected is the voted bank bits of the cycle after the
    // request, with parity taken from them
    a_enc_l1_source :
    assert property (@(posedge clk) disable iff (in_reset || upset)
      slice_req[PORT_ENC_L1].valid |=> ##1 loaded_enc_l1 == expected_enc_l1);

    a_enc_l2_source :
    assert property (@(posedge clk) disable iff (in_reset || upset)
      slice_req[PORT_ENC_L2].valid |=> ##1 loaded_enc_l2 == expected_enc_l2);

    a_dec_l1_source :
    assert property (@(posedge clk) disable iff (in_reset || upset)
      slice_req[PORT_DEC_L1].valid |=> ##1 loaded_dec_l1 == expected_dec_l1);

    a_dec_l2_source :
    assert property (@(posedge clk) disable iff (in_reset || upset)
      slice_req[PORT_DEC_L2].valid |=> ##1 loaded_dec_l2 == expected_dec_l2);

    // and the register takes it. Upsets are deposited in these registers, so
    // a value that shows a parity error is let pass.
    a_enc_l1_load :
    assert property (@(posedge clk) disable iff (in_reset)
      slice_req[PORT_ENC_L1].valid |=> ##1 (slice_enc_l1_q == loaded_enc_l1) || enc_l1_bad);

    a_enc_l2_load :
    assert property (@(posedge clk) disable iff (in_reset)
      slice_req[PORT_ENC_L2].valid |=> ##1 (slice_enc_l2_q == loaded_enc_l2) || enc_l2_bad);

    a_dec_l1_load :
    assert property (@(posedge clk) disable iff (in_reset)
      slice_req[PORT_DEC_L1].valid |=> ##1 (slice_dec_l1_q == loaded_dec_l1) || dec_l1_bad);

    a_dec_l2_load :
    assert property (@(posedge clk) disable iff (in_reset)
      slice_req[PORT_DEC_L2].valid |=> ##1 (slice_dec_l2_q == loaded_dec_l2) || dec_l2_bad);

    // A slice register changes only in the cycle after a request
    a_enc_l1_held :
    assert property (@(posedge clk) disable iff (in_reset) !slice_load_q[PORT_ENC_L1] |=> $stable(
        slice_enc_l1_q
    ) || enc_l1_bad);

    a_enc_l2_held :
    assert property (@(posedge clk) disable iff (in_reset) !slice_load_q[PORT_ENC_L2] |=> $stable(
        slice_enc_l2_q
    ) || enc_l2_bad);

    a_dec_l1_held :
    assert property (@(posedge clk) disable iff (in_reset) !slice_load_q[PORT_DEC_L1] |=> $stable(
        slice_dec_l1_q
    ) || dec_l1_bad);

    a_dec_l2_held :
    assert property (@(posedge clk) disable iff (in_reset) !slice_load_q[PORT_DEC_L2] |=> $stable(
        slice_dec_l2_q
    ) || dec_l2_bad);

  end else begin : g_no_slices
    a_no_slices :
    assert property (@(posedge clk)
      (slice_enc_l1_q == '0) && (slice_enc_l2_q == '0) && (slice_dec_l1_q == '0) &&
        (slice_dec_l2_q == '0));
  end

endmodule
