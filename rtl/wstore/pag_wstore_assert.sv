// ============================================================================
// pag_wstore_assert.sv : register bus, swap and weight slice checks
// ============================================================================

module pag_wstore_assert
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic          [APB_ADDR_W-1:0] paddr,
    input logic          [APB_DATA_W-1:0] pwdata,
    input logic          [    STRB_W-1:0] pstrb,
    input logic          [APB_DATA_W-1:0] prdata,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           access,
    input logic                           capture,
    input logic                           bus_valid,
    input bus_req_t                       request_q,
    input logic                           bank_locked,
    input logic                           command_write,
    input logic                           wstore_seq_restart,
    input reg_req_t                       wstore_mon_req,
    input logic                           ingest_wstore_hdr_accept,
    input hdr_cfg_t                       wstore_ingest_hdr_cfg,
    input logic                           cfg_active,
    input logic                           cfg_swap_pending,
    input logic                           cfg_tmr_error,
    input logic          [           1:0] bank_tmr_error,
    input logic          [           1:0] bank_in_error,
    input bank_words_t   [           1:0] bank_words,
    input wslice_req_t                    enc_wstore_l1_req,
    input wslice_req_t                    enc_wstore_l2_req,
    input wslice_req_t                    dec_wstore_l1_req,
    input wslice_req_t                    dec_wstore_l2_req,
    input enc_l1_slice_t                  slice_enc_l1_d,
    input enc_l1_slice_t                  slice_enc_l1_q,
    input enc_l2_slice_t                  slice_enc_l2_d,
    input enc_l2_slice_t                  slice_enc_l2_q,
    input dec_l1_slice_t                  slice_dec_l1_d,
    input dec_l1_slice_t                  slice_dec_l1_q,
    input dec_l2_slice_t                  slice_dec_l2_d,
    input dec_l2_slice_t                  slice_dec_l2_q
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

  a_no_bank_error_voted :
  assert property (@(posedge clk) disable iff (in_reset) RAD_HARD |-> bank_in_error == 2'b00);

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

  // Taken in the cycle of each request, to compare with the slice register
  // in the next cycle
  enc_l1_slice_t expected_enc_l1;
  enc_l2_slice_t expected_enc_l2;
  dec_l1_slice_t expected_dec_l1;
  dec_l2_slice_t expected_dec_l2;

  enc_l1_slice_t loaded_enc_l1;
  enc_l2_slice_t loaded_enc_l2;
  dec_l1_slice_t loaded_dec_l1;
  dec_l2_slice_t loaded_dec_l2;

  always_ff @(posedge clk) begin
    if (enc_wstore_l1_req.valid) loaded_enc_l1 <= slice_enc_l1_d;
    if (enc_wstore_l2_req.valid) loaded_enc_l2 <= slice_enc_l2_d;
    if (dec_wstore_l1_req.valid) loaded_dec_l1 <= slice_dec_l1_d;
    if (dec_wstore_l2_req.valid) loaded_dec_l2 <= slice_dec_l2_d;
  end

  always_ff @(posedge clk) begin
    if (enc_wstore_l1_req.valid) begin
      expected_enc_l1.w1 <= expected_w1(
          bank_words[enc_wstore_l1_req.bank], int'(enc_wstore_l1_req.index)
      );
      for (int unit = 0; unit < NUM_HIDDEN; unit++) begin
        expected_enc_l1.shift[unit]        <= shift_at(bank_words[enc_wstore_l1_req.bank], unit);
        expected_enc_l1.shift_parity[unit] <= ^shift_at(bank_words[enc_wstore_l1_req.bank], unit);
      end
    end
    if (enc_wstore_l2_req.valid) begin
      expected_enc_l2.w2 <= expected_w2(
          bank_words[enc_wstore_l2_req.bank], int'(enc_wstore_l2_req.index)
      );
      for (int row = 0; row < 2; row++) begin
        expected_enc_l2.shift[row] <= shift_at(
            bank_words[enc_wstore_l2_req.bank], 32 + 2 * int'(enc_wstore_l2_req.index) + row
        );
        expected_enc_l2.shift_parity[row] <= ^shift_at(
            bank_words[enc_wstore_l2_req.bank], 32 + 2 * int'(enc_wstore_l2_req.index) + row
        );
      end
    end
    if (dec_wstore_l1_req.valid) begin
      expected_dec_l1.w2 <= expected_w2(
          bank_words[dec_wstore_l1_req.bank], int'(dec_wstore_l1_req.index)
      );
      for (int unit = 0; unit < NUM_HIDDEN; unit++) begin
        expected_dec_l1.shift[unit] <= shift_at(bank_words[dec_wstore_l1_req.bank], 48 + unit);
        expected_dec_l1.shift_parity[unit] <= ^shift_at(
            bank_words[dec_wstore_l1_req.bank], 48 + unit
        );
      end
    end
    if (dec_wstore_l2_req.valid) begin
      expected_dec_l2.w1 <= expected_w1(
          bank_words[dec_wstore_l2_req.bank], int'(dec_wstore_l2_req.index)
      );
      expected_dec_l2.shift <= shift_at(bank_words[dec_wstore_l2_req.bank], 80);
      expected_dec_l2.shift_parity <= ^shift_at(bank_words[dec_wstore_l2_req.bank], 80);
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
    // The value loaded is the voted bank bits of the request's cycle, with
    // parity taken from them
    a_enc_l1_source :
    assert property (@(posedge clk) disable iff (in_reset)
      enc_wstore_l1_req.valid |=> loaded_enc_l1 == expected_enc_l1);

    a_enc_l2_source :
    assert property (@(posedge clk) disable iff (in_reset)
      enc_wstore_l2_req.valid |=> loaded_enc_l2 == expected_enc_l2);

    a_dec_l1_source :
    assert property (@(posedge clk) disable iff (in_reset)
      dec_wstore_l1_req.valid |=> loaded_dec_l1 == expected_dec_l1);

    a_dec_l2_source :
    assert property (@(posedge clk) disable iff (in_reset)
      dec_wstore_l2_req.valid |=> loaded_dec_l2 == expected_dec_l2);

    // and the register takes it. Upsets are deposited in these registers, so
    // a value that shows a parity error is let pass.
    a_enc_l1_load :
    assert property (@(posedge clk) disable iff (in_reset)
      enc_wstore_l1_req.valid |=> (slice_enc_l1_q == loaded_enc_l1) || enc_l1_bad);

    a_enc_l2_load :
    assert property (@(posedge clk) disable iff (in_reset)
      enc_wstore_l2_req.valid |=> (slice_enc_l2_q == loaded_enc_l2) || enc_l2_bad);

    a_dec_l1_load :
    assert property (@(posedge clk) disable iff (in_reset)
      dec_wstore_l1_req.valid |=> (slice_dec_l1_q == loaded_dec_l1) || dec_l1_bad);

    a_dec_l2_load :
    assert property (@(posedge clk) disable iff (in_reset)
      dec_wstore_l2_req.valid |=> (slice_dec_l2_q == loaded_dec_l2) || dec_l2_bad);

    // A slice register changes only on its request
    a_enc_l1_held :
    assert property (@(posedge clk) disable iff (in_reset) !enc_wstore_l1_req.valid |=> $stable(
        slice_enc_l1_q
    ) || enc_l1_bad);

    a_enc_l2_held :
    assert property (@(posedge clk) disable iff (in_reset) !enc_wstore_l2_req.valid |=> $stable(
        slice_enc_l2_q
    ) || enc_l2_bad);

    a_dec_l1_held :
    assert property (@(posedge clk) disable iff (in_reset) !dec_wstore_l1_req.valid |=> $stable(
        slice_dec_l1_q
    ) || dec_l1_bad);

    a_dec_l2_held :
    assert property (@(posedge clk) disable iff (in_reset) !dec_wstore_l2_req.valid |=> $stable(
        slice_dec_l2_q
    ) || dec_l2_bad);

  end else begin : g_no_slices
    a_no_slices :
    assert property (@(posedge clk)
      (slice_enc_l1_q == '0) && (slice_enc_l2_q == '0) && (slice_dec_l1_q == '0) &&
        (slice_dec_l2_q == '0));
  end

endmodule
