// ============================================================================
// tb_tests_probe_regs.svh : register, alarm, log and weight-bank probes
// ============================================================================

// ----------------------------------------------------------------------------
// Shared pieces
// ----------------------------------------------------------------------------
// Word addresses listed in the register map. The weight arrays start at
// 0x0800 and end at 0x1BFC, so 0x0400 to 0x07FC and 0x1C00 to 0x1FFC are
// not listed.
function automatic bit probe_listed(input addr_t addr);
  addr_t word;
  word = {addr[12:2], 2'b00};
  if (word <= A_WDOG_LIMIT) return 1;
  if (word >= A_SH_ROI && word <= A_SH_RC_T7) return 1;
  if (word >= A_ACT_ROI && word <= A_ACT_RC_T7) return 1;
  if (word >= A_SH_W_SHIFT && word <= A_SH_W_NORM_LIMITS) return 1;
  if (word >= A_ACT_W_SHIFT && word <= A_ACT_W_NORM_LIMITS) return 1;
  if (word inside {A_IRQ_STATUS, A_IRQ_MASK, A_COUNTER_CLEAR, A_LOG_STATUS, A_LOG_CLEAR}) return 1;
  if (word >= A_NORM_SNAP_COUNT && word <= A_NORM_SNAP_FRAME) return 1;
  if (word >= A_COUNTER && word < A_COUNTER + addr_t'(4 * NUM_COUNTERS)) return 1;
  if (word >= A_LOG && word < A_LOG + addr_t'(8 * LOG_ENTRIES)) return 1;
  if (word >= A_SH_W1 && word < A_ACT_W2 + addr_t'(4 * W2_WORDS)) return 1;
  return 0;
endfunction

// Every register that holds state, the live counters and STATUS left out
typedef struct {
  addr_t addr;
  bit [31:0] value;
} probe_word_t;

task automatic probe_snapshot(output probe_word_t words[$]);
  /* verilator no_inline_task */
  reg_desc_t table_rows[$];
  bit [31:0] value;
  words.delete();
  register_table(LATENT, RAD_HARD, table_rows);
  foreach (table_rows[i]) begin
    if (table_rows[i].addr == A_STATUS) continue;
    reg_read(table_rows[i].addr, value);
    words.push_back('{table_rows[i].addr, value});
  end
  for (int n = 0; n < NUM_COUNTERS; n++) begin
    if (n inside {C_IDLE_WORDS, C_IN_STALL_CYCLES, C_OUT_STALL_CYCLES}) continue;
    reg_read(A_COUNTER + addr_t'(4 * n), value);
    words.push_back('{A_COUNTER + addr_t'(4 * n), value});
  end
  for (int n = 0; n < 2 * LOG_ENTRIES; n++) begin
    reg_read(A_LOG + addr_t'(4 * n), value);
    words.push_back('{A_LOG + addr_t'(4 * n), value});
  end
  for (int n = 0; n < SET_WORDS; n++) begin
    reg_read(set_word_addr(n), value);
    words.push_back('{set_word_addr(n), value});
    reg_read(set_word_addr(n, 1'b1), value);
    words.push_back('{set_word_addr(n, 1'b1), value});
  end
  reg_read(A_SH_W_CRC, value);
  words.push_back('{A_SH_W_CRC, value});
  reg_read(A_ACT_W_CRC, value);
  words.push_back('{A_ACT_W_CRC, value});
endtask

// Fails once per changed word, at most ten times
task automatic probe_snapshot_compare(input probe_word_t saved[$], input string when,
                                      input addr_t skip[$]);
  /* verilator no_inline_task */
  probe_word_t now[$];
  int          shown;
  bit          skipped;
  probe_snapshot(now);
  shown = 0;
  if (now.size() != saved.size()) begin
    fail($sformatf("snapshot %s holds %0d words, expected %0d", when, now.size(), saved.size()));
    return;
  end
  foreach (now[i]) begin
    skipped = 1'b0;
    foreach (skip[k]) if (skip[k] == now[i].addr) skipped = 1'b1;
    if (skipped) continue;
    if (now[i].value != saved[i].value) begin
      if (shown < 10)
        fail($sformatf("%04h reads %08h %s, expected %08h", now[i].addr, now[i].value, when, saved[i].value));
      shown++;
    end
  end
  if (shown > 10) fail($sformatf("%0d words changed %s", shown, when));
endtask

// irq holds one value for a number of cycles
task automatic probe_irq_steady(input bit expected, input int cycles, input string when);
  /* verilator no_inline_task */
  for (int n = 0; n < cycles; n++) begin
    if (irq !== expected) begin
      fail($sformatf("irq is %b %0d cycles into %s, expected %b", irq, n, when, expected));
      return;
    end
    next_cycle();
  end
endtask

// A register write that changes irq. irq is registered from the values that
// IRQ_STATUS and IRQ_MASK take at an edge, so it changes at the edge of the
// write.
task automatic probe_irq_write(input addr_t addr, input bit [31:0] data, input bit old_value,
                               input bit after, input string what, input bit [3:0] strb = 4'hF);
  /* verilator no_inline_task */
  if (irq !== old_value) fail($sformatf("irq is %b before %s, expected %b", irq, what, old_value));
  reg_write(addr, data, 1'b0, strb);
  if (irq !== after) fail($sformatf("irq is %b at the edge of %s, expected %b", irq, what, after));
  next_cycle();
  if (irq !== after) fail($sformatf("irq is %b one cycle after %s, expected %b", irq, what, after));
endtask

// ----------------------------------------------------------------------------
// probe_apb_sweep
// ----------------------------------------------------------------------------
// Every word address is read with random low address bits and random pprot:
// listed addresses answer without pslverr, every other address returns
// pslverr and 0. Writes of all ones to every unlisted address, and writes
// with no byte strobe to unlisted and read-only addresses, return pslverr
// and change nothing. The alarm, counter and log clears honour the strobe of
// byte 0 and bit 0, reads have no side effect, and SH_ROI is checked on its
// fields alone.
task automatic test_probe_apb_sweep();
  reg_desc_t   table_rows[$];
  probe_word_t saved[$];
  addr_t       none[$];
  addr_t       addr;
  bit [31:0]   value;
  bit          err;
  int          unlisted;
  int          bad;

  reset_dut();
  wait_cycles(1400);
  register_table(LATENT, RAD_HARD, table_rows);

  // a restart with nothing in flight: IRQ_STATUS bit 5, one count, one entry
  reg_write(A_COMMAND, 32'h1);
  wait_cycles(50);
  reg_check(A_IRQ_STATUS, 32'h20, "IRQ_STATUS after an idle restart");
  counter_check(C_RESTARTS, 1);
  log_count_check(1);
  log_check(0, LOG_RESTART, 0, 0);

  // read sweep
  unlisted = 0;
  bad      = 0;
  for (int w = 0; w < 2048; w++) begin
    addr          = addr_t'(4 * w) | addr_t'($urandom_range(3));
    u_apb.pprot   = 3'($urandom_range(7));
    u_apb.read(addr, value, err);
    if (u_apb.wait_states != 0) fail($sformatf("read %04h took %0d wait states", addr, u_apb.wait_states));
    if (probe_listed(addr)) begin
      if (err) begin
        if (bad < 10) fail($sformatf("read of listed address %04h returned pslverr", addr));
        bad++;
      end
    end else begin
      unlisted++;
      if (!err || value != 32'h0) begin
        if (bad < 10)
          fail($sformatf("read of unlisted address %04h: pslverr %0b, data %08h, expected pslverr and 0",
                         addr, err, value));
        bad++;
      end
    end
  end
  u_apb.pprot = 3'b000;
  $display("read sweep: %0d unlisted word addresses, %0d faults", unlisted, bad);
  foreach (table_rows[i]) begin
    if (table_rows[i].addr == A_IRQ_STATUS) reg_check(table_rows[i].addr, 32'h20, table_rows[i].name);
    else if (table_rows[i].addr == A_LOG_STATUS) reg_check(table_rows[i].addr, 32'h1, table_rows[i].name);
    else reg_check(table_rows[i].addr, table_rows[i].reset, {table_rows[i].name, " after the read sweep"});
  end

  // reads have no side effect
  probe_snapshot(saved);
  for (int n = 0; n < 4; n++) begin
    reg_check(A_IRQ_STATUS, 32'h20, "IRQ_STATUS read again");
    reg_check(A_LOG_STATUS, 32'h1, "LOG_STATUS read again");
    counter_check(C_RESTARTS, 1);
  end

  // write sweep over the unlisted addresses, then writes without strobes
  bad = 0;
  for (int w = 0; w < 2048; w++) begin
    addr = addr_t'(4 * w);
    if (probe_listed(addr)) continue;
    u_apb.pprot = 3'($urandom_range(7));
    u_apb.write(addr | addr_t'($urandom_range(3)), 32'hFFFF_FFFF, err, 4'hF);
    if (!err) begin
      if (bad < 10) fail($sformatf("write of unlisted address %04h returned no pslverr", addr));
      bad++;
    end
  end
  u_apb.pprot = 3'b000;
  reg_write(13'h0024, 32'hFFFF_FFFF, 1'b1, 4'h0);
  reg_write(13'h0400, 32'hFFFF_FFFF, 1'b1, 4'h0);
  reg_write(13'h07FC, 32'hFFFF_FFFF, 1'b1, 4'h0);
  reg_write(13'h1C00, 32'hFFFF_FFFF, 1'b1, 4'h0);
  reg_write(13'h1FFC, 32'hFFFF_FFFF, 1'b1, 4'h0);
  foreach (table_rows[i]) begin
    if (table_rows[i].access == ACC_RO) reg_write(table_rows[i].addr, ~table_rows[i].reset, 1'b1, 4'h0);
  end
  reg_write(A_COUNTER + addr_t'(4 * C_RESTARTS), 32'h0, 1'b1, 4'h0);
  reg_write(A_LOG, 32'h0, 1'b1, 4'h0);
  reg_write(set_word_addr(200, 1'b1), 32'h0, 1'b1, 4'h0);
  reg_write(set_word_addr(IDX_W2 + 100, 1'b1), 32'h0, 1'b1, 4'h0);
  reg_write(A_ACT_W_SHIFT + addr_t'(40), 32'h0, 1'b1, 4'h0);
  reg_write(A_SH_W_CRC, 32'h0, 1'b1, 4'h0);
  probe_snapshot_compare(saved, "after writes to unlisted and read-only addresses", none);

  // the alarm and the clears need the strobe of byte 0 and bit 0
  reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 1'b0, 4'b1110);
  reg_check(A_IRQ_STATUS, 32'h20, "IRQ_STATUS after W1C without the strobe of byte 0");
  reg_write(A_IRQ_STATUS, 32'hFFFF_FF5F);
  reg_check(A_IRQ_STATUS, 32'h20, "IRQ_STATUS after W1C of every bit but bit 5");
  reg_write(A_COUNTER_CLEAR, 32'hFFFF_FFFF, 1'b0, 4'b1110);
  reg_write(A_COUNTER_CLEAR, 32'hFFFF_FFFE);
  counter_check(C_RESTARTS, 1);
  reg_write(A_LOG_CLEAR, 32'hFFFF_FFFF, 1'b0, 4'b1110);
  reg_write(A_LOG_CLEAR, 32'hFFFF_FFFE);
  log_count_check(1);
  log_check(0, LOG_RESTART, 0, 0);
  probe_snapshot_compare(saved, "after clears without bit 0 or its strobe", none);

  // byte 0 alone does it
  reg_write(A_IRQ_STATUS, 32'h0000_0020, 1'b0, 4'b0001);
  reg_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C of bit 5 with the strobe of byte 0");
  reg_write(A_COUNTER_CLEAR, 32'h0000_0001, 1'b0, 4'b0001);
  counter_check(C_RESTARTS, 0);
  reg_write(A_LOG_CLEAR, 32'h0000_0001, 1'b0, 4'b0001);
  reg_check(A_LOG_STATUS, 32'h0, "LOG_STATUS after LOG_CLEAR with the strobe of byte 0");

  // paddr[1:0] is ignored on writes as well
  reg_write(A_SH_RC_T7 | addr_t'('h3), 32'h0000_0123);
  reg_check(A_SH_RC_T7, 32'h0000_0123, "SH_RC_T7 written at address 057");
  reg_write(A_IRQ_MASK | addr_t'('h1), 32'h0000_0055);
  reg_check(A_IRQ_MASK | addr_t'('h2), 32'h0000_0055, "IRQ_MASK written at 185, read at 186");
  reg_write(set_word_addr(31) + addr_t'(2), 32'h0102_0304);
  reg_check(set_word_addr(31), LATENT ? 32'h0102_0304 : 32'h0, "SH_W1[31] written at an unaligned address");
  reg_write(set_word_addr(31), default_set_word(31));
  reg_write(set_word_addr(IDX_W2 + 127) + addr_t'(3), 32'h0102_0304);
  reg_check(set_word_addr(IDX_W2 + 127), LATENT ? 32'h0102_0304 : 32'h0, "SH_W2[127] written at an unaligned address");
  reg_write(set_word_addr(IDX_W2 + 127), default_set_word(IDX_W2 + 127));
  reg_write(A_SH_W_NORM_LIMITS | addr_t'('h1), 32'h0102_0304);
  reg_check(A_SH_W_NORM_LIMITS, LATENT ? 32'h0102_0304 : 32'h0, "SH_W_NORM_LIMITS written at 135");
  reg_write(A_SH_W_NORM_LIMITS, 32'h0);
  reg_write(A_IRQ_MASK, 32'h7);
  reg_write(A_SH_RC_T7, 32'h0000_07D0);

  // SH_ROI: bits outside the fields are ignored, the fields are checked
  reg_write(A_SH_ROI, 32'hFE10_FE40);
  reg_check(A_SH_ROI, 32'h0010_0040, "SH_ROI after 0xFE10_FE40 (64 x 16)");
  reg_write(A_SH_ROI, 32'h0010_0200, 1'b1);
  reg_check(A_SH_ROI, 32'h0010_0040, "SH_ROI after a width field of 0 with bit 9 set");
  reg_write(A_SH_ROI, 32'h0200_0040, 1'b1);
  reg_check(A_SH_ROI, 32'h0010_0040, "SH_ROI after a height field of 0 with bit 25 set");
  reg_write(A_SH_ROI, 32'h0010_0101, 1'b1);
  reg_check(A_SH_ROI, 32'h0010_0040, "SH_ROI after a width of 257");
  reg_write(A_SH_ROI, 32'h0008_00F8);
  reg_check(A_SH_ROI, 32'h0008_00F8, "SH_ROI 248 x 8");
  reg_write(A_SH_ROI, 32'h0100_0008);
  reg_check(A_SH_ROI, 32'h0100_0008, "SH_ROI 8 x 256");

  // strobed SH_ROI writes, checked on the value after the strobes merge
  reg_write(A_SH_ROI, 32'h0100_0100);
  reg_write(A_SH_ROI, 32'h0000_0000, 1'b0, 4'b0001);
  reg_check(A_SH_ROI, 32'h0100_0100, "SH_ROI 256 x 256 after byte 0 alone written with 0");
  reg_write(A_SH_ROI, 32'h0010_0018);
  reg_write(A_SH_ROI, 32'h0000_0100, 1'b1, 4'b0010);
  reg_check(A_SH_ROI, 32'h0010_0018, "SH_ROI 24 x 16 after byte 1 alone written with 1 (width 280)");
  reg_write(A_SH_ROI, 32'h0010_0040);
  reg_write(A_SH_ROI, 32'h0010_0018, 1'b0, 4'b0001);
  reg_check(A_SH_ROI, 32'h0010_0018, "SH_ROI after width 24 in byte 0 alone");
  reg_write(A_SH_ROI, 32'h0020_0018, 1'b0, 4'b0100);
  reg_check(A_SH_ROI, 32'h0020_0018, "SH_ROI after height 32 in byte 2 alone");
  reg_write(A_SH_ROI, 32'h0020_0013, 1'b1, 4'b0001);
  reg_check(A_SH_ROI, 32'h0020_0018, "SH_ROI after width 19 in byte 0 alone");
  reg_write(A_SH_ROI, 32'h0100_0100);
  reg_check(A_SH_ROI, 32'h0100_0100, "SH_ROI restored");

  // still nothing else moved, and the block still codes. SH_CODING is a
  // shadow register, refused with the swap pending in every build.
  reg_check(A_STATUS, 32'h0, "STATUS at the end of the sweep");
  set_roi(32, 32);
  reg_write(A_SH_CODING, 32'h2, 1'b1);
  reg_check(A_SH_CODING, LATENT ? 32'h1 : 32'h0, "SH_CODING after a write refused with the swap pending");
  send_workload(PM_WL_BEAMLINE, 0, 2, 32, 32);
  drain(2);
  report_stats();
  check_clean_run(2);
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);
endtask

// ----------------------------------------------------------------------------
// probe_irq_causes
// ----------------------------------------------------------------------------
// Every IRQ_STATUS bit is set by its own cause in one run, with exact
// counters and log entries. The reset mask 0x7 keeps bits 3 to 6 off irq.
// Then IRQ_MASK is walked through every bit with all causes set, and the
// bits are cleared one at a time, irq following each write one cycle
// later.
task automatic test_probe_irq_causes();
  frame_c f;
  int     base_headers;
  int     frames;
  int     degraded;
  int     masks[11] = '{'h00, 'h01, 'h02, 'h04, 'h08, 'h10, 'h20, 'h40, 'h7F, 'h00, 'h7F};
  bit     irq_before;

  setup(64, 64, 64, 2000);
  reg_check(A_IRQ_MASK, 32'h7, "IRQ_MASK reset value");
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  drain(1);
  reg_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clean frame");

  // bit 5, masked by default
  reg_write(A_COMMAND, 32'h1);
  wait_restart_done();
  reg_check(A_IRQ_STATUS, 32'h20, "IRQ_STATUS after the restart");
  probe_irq_steady(1'b0, 50, "RESTART_DONE under the reset mask");

  // the first frame after the restart refreshes every row, so reference
  // errors are planted after it
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 1, 64, 64));
  drain(2);

  // bit 6: one corrected reference word
  ref_flip(2 * 8 + 1, 3, 5);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 2, 64, 64));
  drain(3);
  counter_check(C_REF_CORRECTED, 1);
  reg_check(A_IRQ_STATUS, 32'h60, "IRQ_STATUS after a corrected reference word");
  probe_irq_steady(1'b0, 20, "SEU_CORRECTED under the reset mask");

  // bit 1: one uncorrectable reference word in block (1, 5)
  ref_uncorrectable(1 * 8 + 4, 5);
  pm_note_ref_ded(1, 5);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 3, 64, 64));
  drain(4);
  counter_check(C_REF_UNCORRECTABLE, 1);
  reg_check(A_IRQ_STATUS, 32'h62, "IRQ_STATUS after an uncorrectable reference word");
  probe_irq_steady(1'b1, 20, "MEM_UNCORRECTABLE under the reset mask");

  // bits 0 and 4: 17 bad rows, 14 of them logged
  f = workload_frame(PM_WL_BEAMLINE, 4, 64, 64);
  for (int row = 0; row < 17; row++) f.row_fault[row] = ROW_BAD_CRC;
  u_source.send_frame(f);
  drain(5);
  reg_check(A_IRQ_STATUS, 32'h73, "IRQ_STATUS after 17 bad rows");
  log_count_check(16, 1'b1);

  // bit 3: every threshold 0, so every slice is at level 7
  reg_write(A_SH_RC_T12, 32'h0);
  reg_write(A_SH_RC_T34, 32'h0);
  reg_write(A_SH_RC_T56, 32'h0);
  reg_write(A_SH_RC_T7, 32'h0);
  reg_write(A_COMMAND, 32'h2);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 5, 64, 64));
  drain(6);
  reg_check(A_ACT_RC_T12, 32'h0, "ACT_RC_T12 after the swap");
  reg_check(A_ACT_RC_T7, 32'h0, "ACT_RC_T7 after the swap");
  check_value("degraded slices of a frame with every threshold 0", model_stat(PM_STAT_DEGRADED), 8);
  counter_check(C_DEGRADED_SLICES, 8);
  reg_check(A_IRQ_STATUS, 32'h7B, "IRQ_STATUS after degraded slices");

  // bit 2: a core stall, with irq on the watchdog bit alone
  reg_write(A_WDOG_LIMIT, 32'(WDOG_TEST_LIMIT));
  reg_write(A_CTRL, 32'h0);
  probe_irq_write(A_IRQ_MASK, 32'h04, 1'b1, 1'b0, "IRQ_MASK = 0x04 without a watchdog expiry");
  base_headers = int'(headers_accepted);
  fork
    send_workload(PM_WL_BEAMLINE, 6, 2, 64, 64);
  join_none
  wait (headers_accepted >= base_headers + 1 && u_source.frame_row >= 16);
  next_cycle();
  stall_core(WDOG_TEST_LIMIT);
  wait_expiry(WDOG_TEST_LIMIT);
  release_core();
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(8);
  frames = 8;
  report_stats();
  check_clean_run(frames);
  reg_check(A_IRQ_STATUS, 32'h7F, "IRQ_STATUS with every cause set");

  // counters and log
  degraded = int'(model_stat(PM_STAT_DEGRADED));
  check_value("degraded slices, three frames at level 7", degraded, 24);
  counter_check(C_DEGRADED_SLICES, degraded);
  counter_check(C_ROW_CRC_ERRORS, 17);
  counter_check(C_REF_CORRECTED, 1);
  counter_check(C_REF_UNCORRECTABLE, 1);
  counter_check(C_RESTARTS, 1);
  counter_check(C_WATCHDOG_EXPIRIES, 1);
  error_counters_zero((32'(1) << C_ROW_CRC_ERRORS) | (32'(1) << C_REF_CORRECTED) |
                      (32'(1) << C_REF_UNCORRECTABLE) | (32'(1) << C_RESTARTS) |
                      (32'(1) << C_WATCHDOG_EXPIRIES));
  log_count_check(16, 1'b1);
  log_check(0, LOG_RESTART, 0, 0);
  log_check(1, LOG_REF_UNCORR, 1 | (5 << 5), 3);
  for (int n = 2; n < 16; n++) log_check(n, LOG_ROW_CRC, n - 2, 4);

  // mask walk with every cause set
  irq_before = 1'b1;
  foreach (masks[i]) begin
    probe_irq_write(A_IRQ_MASK, 32'(masks[i]), irq_before, masks[i] != 0,
                    $sformatf("IRQ_MASK = %02h with IRQ_STATUS 7F", masks[i]));
    probe_irq_steady(masks[i] != 0, 8, $sformatf("IRQ_MASK %02h", masks[i]));
    irq_before = (masks[i] != 0);
  end
  reg_check(A_IRQ_MASK, 32'h7F, "IRQ_MASK after the walk");

  // W1C one bit at a time, lowest first, with the strobes of the upper bytes
  // only first
  reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 1'b0, 4'b1110);
  reg_check(A_IRQ_STATUS, 32'h7F, "IRQ_STATUS after W1C without the strobe of byte 0");
  for (int b = 0; b < 7; b++) begin
    probe_irq_write(A_IRQ_STATUS, 32'(1) << b, 1'b1, b < 6, $sformatf("W1C of IRQ_STATUS bit %0d", b));
    reg_check(A_IRQ_STATUS, 32'h7F & ~((32'(2) << b) - 1), $sformatf("IRQ_STATUS after W1C of bit %0d", b));
  end
  probe_irq_steady(1'b0, 50, "every cause cleared");
  reg_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS at the end");
endtask

// ----------------------------------------------------------------------------
// probe_swap_meet
// ----------------------------------------------------------------------------
// A swap request in the cycle of a header is taken by the next header, and
// a second request in the cycle in which a header takes the pending one has
// no effect. A swap exchanges the banks, so the shadow registers then read
// the set that was active, while the shadow configuration is copied and
// kept.
task automatic probe_header_meets_write(input frame_c f, input addr_t addr, input bit [31:0] data,
                                        input string what);
  bit     err;
  longint write_edge;
  longint beat_edge;
  fork
    begin
      u_apb.write(addr, data, err);
      write_edge = u_apb.done_cycle;
    end
    begin
      next_cycle();
      u_source.send_header(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
  check(!err, $sformatf("%s returned pslverr", what));
  check_value($sformatf("cycle of the header against %s", what), beat_edge, write_edge);
endtask

task automatic test_probe_swap_meet();
  wset_t     set_default;
  wset_t     set_a;
  wset_t     set_b;
  bit [31:0] value;
  frame_c    f;
  int        polls;
  int        crc_misses;
  int        sets[5] = '{0, 0, 8'h11, 8'h22, 8'h22};
  int        es[5]   = '{1, 1, 2, 2, 2};

  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  setup();
  default_set(set_default);
  scaled_set(8'h11, set_a);
  renamed_default_set(8'h22, set_b);
  reg_write(A_SH_ROI, (32'd32 << 16) | 32'd32);
  reg_write(A_COMMAND, 32'h2);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 32, 32));
  drain(1);
  reg_check(A_STATUS, 32'h1, "STATUS after the first swap", 32'hF);

  // shadow bank 0 gets set A, E 2 and T7 0x7CF
  load_shadow_set(set_a, "set A");
  reg_write(A_SH_CODING, 32'h2);
  reg_write(A_SH_RC_T7, 32'h0000_07CF);

  // swap request in the cycle of frame 1's header: frame 1 keeps the old set
  f = workload_frame(PM_WL_BEAMLINE, 1, 32, 32);
  probe_header_meets_write(f, A_COMMAND, 32'h2, "COMMAND.SWAP write");
  reg_check(A_COMMAND, 32'h2, "COMMAND.SWAP after a header in the cycle of the request");
  reg_check(A_STATUS, 32'h9, "STATUS after a header in the cycle of the request", 32'hD);
  reg_check(A_ACT_W_SET_ID, 32'h0, "ACT_W_SET_ID after a header in the cycle of the request");
  reg_check(A_ACT_CODING, 32'h1, "ACT_CODING after a header in the cycle of the request");
  reg_write(A_SH_RC_T7, 32'h0000_0111, 1'b1);
  reg_write(set_word_addr(40), 32'h0, 1'b1);
  reg_write(set_word_addr(IDX_W2 + 40), 32'h0, 1'b1);
  u_source.send_rows(f, 0, 31);
  u_source.send_trailer(f);

  // frame 2's header takes it
  f = workload_frame(PM_WL_BEAMLINE, 2, 32, 32);
  u_source.send_header(f);
  crc_misses = 0;
  for (int n = 0; n < 100; n++) begin
    reg_read(A_ACT_W_CRC, value);
    if (value != set_crc(set_a)) crc_misses++;
    reg_read(A_SH_W_CRC, value);
    if (value != set_crc(set_default)) crc_misses++;
  end
  check_value("reads of ACT_W_CRC and SH_W_CRC in the 400 cycles after the swap naming the other set",
              crc_misses, 0);
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP after frame 2's header");
  reg_check(A_STATUS, 32'h0, "STATUS after frame 2's header", 32'hD);
  u_source.send_rows(f, 0, 31);
  u_source.send_trailer(f);
  drain(3);
  check_active_set(set_a, "set A");
  reg_check(A_ACT_CODING, 32'h2, "ACT_CODING after the swap");
  reg_check(A_ACT_RC_T7, 32'h0000_07CF, "ACT_RC_T7 after the swap");
  reg_check(A_ACT_ROI, (32'd32 << 16) | 32'd32, "ACT_ROI after the swap");
  reg_check(A_SH_CODING, 32'h2, "SH_CODING kept by the swap");
  reg_check(A_SH_RC_T7, 32'h0000_07CF, "SH_RC_T7 kept by the swap");
  for (int n = 0; n < SET_WORDS; n += (n < IDX_SHIFT) ? 17 : 1) begin
    reg_check(set_word_addr(n), set_default[n], {set_word_name(n), ", the set that was active"});
    reg_check(set_word_addr(n, 1'b1), set_a[n], {set_word_name(n, 1'b1), " of set A"});
  end
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, set_crc(set_default), "SH_W_CRC, the set that was active");
  reg_check(A_ACT_W_CRC, set_crc(set_a), "ACT_W_CRC of set A");

  // set B in bank 1, swap pending, and a second request in the cycle in
  // which frame 3's header takes it
  polls = 0;
  do begin
    reg_read(A_BANK_COUNT, value);
    polls++;
  end while (value != 0 && polls < 2000);
  check_value("BANK_COUNT before set B is written", value, 0);
  load_shadow_set(set_b, "set B");
  reg_write(A_COMMAND, 32'h2);
  f = workload_frame(PM_WL_BEAMLINE, 3, 32, 32);
  probe_header_meets_write(f, A_COMMAND, 32'h2, "second COMMAND.SWAP write");
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP after a request in the cycle the header took the swap");
  reg_check(A_STATUS, 32'h1, "STATUS after frame 3's header", 32'hD);
  reg_check(A_ACT_W_SET_ID, 32'h22, "ACT_W_SET_ID after frame 3's header");
  reg_write(A_SH_RC_T7, 32'h0000_07CF);
  u_source.send_rows(f, 0, 31);
  u_source.send_trailer(f);

  // frame 4 takes no swap
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 4, 32, 32));
  drain(5);
  reg_check(A_STATUS, 32'h1, "STATUS after frame 4", 32'hF);
  reg_check(A_COMMAND, 32'h0, "COMMAND after frame 4");
  check_active_set(set_b, "set B");
  reg_check(A_SH_W_SHIFT, set_a[IDX_SHIFT], "SH_W_SHIFT[0] holds set A again");
  reg_check(A_SH_W_SET_ID, set_a[IDX_SET_ID], "SH_W_SET_ID holds set A again");
  report_stats();
  latent_report();
  check_clean_run(5);
  error_counters_zero();
  log_count_check(0);
  for (int n = 0; n < 5; n++) begin
    frame_note_t note;
    note = frame_note(n);
    check_value($sformatf("frame number of frame header %0d", n), note.frame_number, n);
    check_value($sformatf("weight-set ID of frame %0d", n), note.set_id, sets[n]);
    check_value($sformatf("E of frame %0d", n), note.e, es[n]);
  end
endtask

// ----------------------------------------------------------------------------
// probe_bank_count
// ----------------------------------------------------------------------------
// BANK_COUNT counts a frame from its header until its end is coded, and the
// input holds a header with four frames in the block or the slice queue full
// (interface specification, sections 3.5 and 12.5).
//
// With the coder's credit held low no record is issued, so the 8-entry slice
// queue binds first. Frame 1 (one slice) and frame 2 (no rows) take three
// entries each, frame 3's header the seventh, and its trailer, before its
// last row, closes it: its missing slice takes the eighth and its end waits,
// so the frame stays closing, STATUS bit 1 stays set and frame 4's header
// waits. Frames 1 and 2 use bank 1, a swap puts frame 3 on bank 0, so
// BANK_COUNT reads 0x0201, and the shadow bank refuses every weight write
// while the shadow configuration takes writes. Released, bank 1's frames end
// before bank 0's.
//
// With the link held instead, records wait in the coder FIFO once the output
// buffer is full, so the queue drains and the four-frame limit binds: noise
// frames fill the buffer until a header waits, and BANK_COUNT then holds
// exactly four frames, never more.
task automatic test_probe_bank_count();
  frame_c    f[6];
  wset_t     set_default;
  bit [31:0] value;
  bit [31:0] last;
  int        base_headers;
  int        polls;
  int        bank0_held;
  int        frames;
  int        most;
  int        still;
  longint    frames_out;

  setup(8, 8);
  reg_write(A_WDOG_LIMIT, 32'h0);
  default_set(set_default);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 8, 8));
  drain(1);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after frame 0");
  reg_check(A_STATUS, 32'h1, "STATUS after the ROI swap", 32'hF);
  for (int n = 1; n < 6; n++) f[n] = workload_frame(PM_WL_BEAMLINE, n, 8, 8);

  stall_core(0);
  base_headers = int'(headers_accepted);
  u_source.send_frame(f[1]);
  u_source.idle(20);
  u_source.send_header(f[2]);
  u_source.send_trailer(f[2]);
  u_source.idle(20);
  reg_check(A_BANK_COUNT, 32'h0000_0200, "BANK_COUNT with two frames on bank 1");
  reg_write(A_COMMAND, 32'h2);
  fork
    begin
      u_source.send_header(f[3]);
      u_source.send_trailer(f[3]);
      u_source.idle(20);
      u_source.send_header(f[4]);
      u_source.send_trailer(f[4]);
      u_source.send_frame(f[5]);
    end
  join_none
  wait_cycles(1400);
  reg_read(A_BANK_COUNT, value);
  $display("BANK_COUNT %08h with %0d headers accepted since the stall, source jobs %0d of %0d",
           value, headers_accepted - base_headers, u_source.jobs_done, u_source.jobs_submitted);
  check_value("headers accepted with the coder stalled and the slice queue full", headers_accepted - base_headers, 3);
  check(s_axis_tvalid === 1'b1 && s_axis_tuser === 2'd1 && s_axis_tready === 1'b0,
        "frame 4's header is not held with the slice queue full");
  check_value("BANK_COUNT with frames 1 to 3 held", value, 32'h0000_0201);
  reg_check(A_STATUS, 32'h2, "STATUS with frame 3 closing and bank 0 active", 32'hB);
  counter_check(C_FRAMES_IN, 4);
  counter_check(C_FRAMES_OUT, 1);

  // bank 1 is the shadow bank and holds two frames
  shadow_writes_refused(set_default, "while the shadow bank holds two frames");
  reg_write(A_SH_RC_T7, 32'h0000_07D1);
  reg_check(A_SH_RC_T7, 32'h0000_07D1, "SH_RC_T7 written with the shadow bank held");
  reg_write(A_SH_ROI, (32'd8 << 16) | 32'd8);
  reg_write(A_SH_RC_T7, 32'h0000_07D0);

  // release: bank 1's count never rises, and bank 0's frames cannot end
  // before bank 1's
  reg_read(A_BANK_COUNT, last);
  bank0_held = int'(last[3:0]);
  release_core();
  polls = 0;
  do begin
    reg_read(A_BANK_COUNT, value);
    polls++;
    if (value[11:8] > last[11:8] || (value & ~32'h0000_0F0F) != 0)
      fail($sformatf("BANK_COUNT reads %08h after %08h while the frames drain", value, last));
    if (value[11:8] != 0 && int'(value[3:0]) < bank0_held)
      fail($sformatf("BANK_COUNT reads %08h: a bank 0 frame ended before the bank 1 frames", value));
    last = value;
  end while (value != 0 && polls < 4000);
  check_value("BANK_COUNT once the frames have drained", value, 0);
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(6);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the stalled frames");

  // bank 1 takes weight writes again
  reg_write(A_SH_W_SET_ID, 32'h44);
  reg_check(A_SH_W_SET_ID, 32'h44, "SH_W_SET_ID once bank 1 is free");
  reg_write(A_SH_W_SET_ID, 32'h0);
  check_clean_run(6);
  counter_check(C_TRUNCATED_FRAMES, 3);
  counter_check(C_MISSING_SLICES, 3);
  log_count_check(3);
  for (int n = 0; n < 3; n++) log_check(n, LOG_TRUNCATED, 0 | (TRUNC_TRAILER << 9), n + 2);

  // the link held: noise frames until a header waits
  u_sink.mode = READY_HOLD;
  base_headers = int'(headers_accepted);
  fork
    for (int n = 0; n < 200 && u_sink.mode == READY_HOLD; n++)
      u_source.send_frame(workload_frame(PM_WL_NOISE, n, 8, 8));
  join_none
  most  = 0;
  still = 0;
  polls = 0;
  while (still < 300 && polls < 20_000) begin
    int before_read;
    before_read = int'(headers_accepted);
    reg_read(A_BANK_COUNT, value);
    polls++;
    if (int'(value[3:0]) + int'(value[11:8]) > most) most = int'(value[3:0]) + int'(value[11:8]);
    if (int'(value[3:0]) + int'(value[11:8]) > 4)
      fail($sformatf("BANK_COUNT reads %08h, more than four frames in the block", value));
    if (int'(headers_accepted) == before_read && s_axis_tvalid === 1'b1 && s_axis_tuser === 2'd1 &&
        s_axis_tready === 1'b0) still++;
    else still = 0;
  end
  frames = int'(headers_accepted) - base_headers;
  reg_read(A_BANK_COUNT, value);
  read_counter(C_FRAMES_OUT, frames_out);
  $display("link held: %0d noise frames accepted, %0d frames out, BANK_COUNT %08h, at most %0d frames counted, occupancy %0d",
           frames, frames_out, value, most, link_occupancy());
  check(still >= 300, "no header waited with the link held");
  check_value("frames in the block with a header waiting behind the held link",
              int'(value[3:0]) + int'(value[11:8]), 4);
  check_value("frames accepted less frames ended, against BANK_COUNT", 6 + frames - frames_out,
              int'(value[3:0]) + int'(value[11:8]));
  u_sink.mode = READY_ALWAYS;
  wait (u_source.jobs_done == u_source.jobs_submitted);
  frames = int'(headers_accepted) - base_headers;
  drain(6 + frames);
  report_stats();
  check_clean_run(6 + frames);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT at the end");
  counter_check(C_TRUNCATED_FRAMES, 3);
  counter_check(C_MISSING_SLICES, 3);
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_SLICES));
  log_count_check(3);
  irq_status_check(7'h01);
endtask

// ----------------------------------------------------------------------------
// probe_restart_discard
// ----------------------------------------------------------------------------
// With the coder's credit held low, frame 1 (one slice) uses bank 1 and
// frames 2 (empty) and 3 (header only) use bank 0 after a swap. A restart
// then discards every frame whose first record has not been issued, which
// drops its bank count (interface specification, sections 10.3 and 12.5),
// so bank 1 takes weight writes again once its frame is gone. A restart
// that completes while the coder is still stalled had no frame to abort,
// so every count is 0 then.
task automatic test_probe_restart_discard();
  frame_c    f[5];
  bit [31:0] value;
  bit [31:0] count;
  bit        err;
  longint    write_edge;
  longint    skipped;
  int        polls;
  int        closed_beats;

  setup(8, 8);
  reg_write(A_WDOG_LIMIT, 32'h0);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 8, 8));
  drain(1);
  for (int n = 1; n < 5; n++) f[n] = workload_frame(PM_WL_BEAMLINE, n, 8, 8);

  stall_core(0);
  u_source.send_frame(f[1]);
  u_source.idle(20);
  reg_write(A_COMMAND, 32'h2);
  u_source.send_header(f[2]);
  u_source.send_trailer(f[2]);
  u_source.idle(20);
  u_source.send_header(f[3]);
  u_source.send_rows(f[3], 0, 3);
  u_source.idle(20);
  reg_check(A_BANK_COUNT, 32'h0000_0102, "BANK_COUNT with frames 1 to 3 held");
  reg_check(A_STATUS, 32'h2, "STATUS with frame 3 open and bank 0 active", 32'hF);
  reg_write(A_SH_W_SET_ID, 32'h55, 1'b1);

  // restart with the coder stalled, beats of frame 3 offered meanwhile
  fork
    u_source.send_rows(f[3], 4, 7);
  join_none
  u_apb.write(A_COMMAND, 32'h1, err);
  write_edge = u_apb.done_cycle;
  check(!err, "COMMAND.RESTART write returned pslverr");
  closed_beats = 0;
  polls        = 0;
  do begin
    reg_read(A_COMMAND, value);
    polls++;
    if (value[0] && s_axis_tready === 1'b1) closed_beats++;
  end while (value[0] && polls < 200);
  reg_read(A_BANK_COUNT, count);
  $display("restart written at cycle %0d: COMMAND %08h and BANK_COUNT %08h after %0d polls with the coder stalled",
           write_edge, value, count, polls);
  check_value("cycles with s_axis_tready high while COMMAND.RESTART read 1", closed_beats, 0);
  if (!value[0]) begin
    check_value("BANK_COUNT after a restart that completed with the coder stalled", count, 0);
    reg_write(A_SH_W_SET_ID, 32'h55);
    reg_check(A_SH_W_SET_ID, 32'h55, "SH_W_SET_ID once bank 1's frame was discarded");
    reg_write(A_SH_W_SET_ID, 32'h0);
  end else begin
    check(count[3:0] == 0, $sformatf("BANK_COUNT %08h counts a frame of bank 0 discarded by the restart", count));
  end

  release_core();
  wait_restart_done();
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain();
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the restart and the drain");
  reg_write(A_SH_W_SET_ID, 32'h66);
  reg_check(A_SH_W_SET_ID, 32'h66, "SH_W_SET_ID after the drain");
  reg_write(A_SH_W_SET_ID, 32'h0);

  // the next frame is decoded
  u_source.send_frame(f[4]);
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain();
  report_stats();
  skipped = model_stat(PM_STAT_FRAMES_SKIPPED);
  $display("frames skipped %0d, aborted %0d, decoded %0d", skipped, model_stat(PM_STAT_ABORTED),
           pm_frames_decoded());
  check(model_stat(PM_STAT_ABORTED) <= 1, "more than one aborted frame");
  check(skipped >= 2, $sformatf("%0d frames discarded, expected frames 2 and 3 at least", skipped));
  check(pm_frame_decoded(4) == 1, "frame 4 after the restart was not decoded");
  counter_check(C_FRAMES_IN, 5);
  counter_check(C_FRAMES_OUT, 5 - skipped);
  counter_check(C_RESTARTS, 1);
  counter_check(C_PACKETS, u_sink.packets);
  check_sequence(0);
  reg_check(A_COMMAND, 32'h0, "COMMAND at the end");
endtask

// ----------------------------------------------------------------------------
// probe_idle_timeout_edge
// ----------------------------------------------------------------------------
// IDLE_TIMEOUT 50: a trailer after 49 idle cycles still closes its frame,
// one after 50 finds the frame closed and is dropped. A frame whose rows all
// arrived is not truncated by the timeout, one that stopped in row 30 is.
// IDLE_TIMEOUT 0 keeps a frame open through 20,000 idle cycles.
localparam int PROBE_IDLE_LIMIT = 50;

task automatic probe_frame_then_idle(input frame_c f, input int rows, input int idle_cycles,
                                     input bit trailer);
  /* verilator no_inline_task */
  u_source.send_header(f);
  if (rows > 0) u_source.send_rows(f, 0, rows - 1);
  u_source.idle(idle_cycles);
  if (trailer) u_source.send_trailer(f);
endtask

task automatic test_probe_idle_timeout_edge();
  frame_c    f;
  bit [31:0] status;

  setup(16, 16, 64, PROBE_IDLE_LIMIT);
  reg_check(A_IDLE_TIMEOUT, 32'(PROBE_IDLE_LIMIT), "IDLE_TIMEOUT");

  // frame 0: trailer after 49 idle cycles
  probe_frame_then_idle(workload_frame(PM_WL_BEAMLINE, 0, 16, 16), 16, PROBE_IDLE_LIMIT - 1, 1'b1);
  u_source.idle(10);
  check_value("idle timeouts seen after 49 idle cycles", timeouts_seen, 0);
  counter_check(C_DROPPED_BEATS, 0);

  // frame 1: trailer after 50 idle cycles, every row in
  probe_frame_then_idle(workload_frame(PM_WL_BEAMLINE, 1, 16, 16), 16, PROBE_IDLE_LIMIT, 1'b1);
  u_source.idle(10);
  check_value("idle timeouts seen after 50 idle cycles", timeouts_seen, 1);
  counter_check(C_DROPPED_BEATS, 1);
  counter_check(C_TRUNCATED_FRAMES, 0);

  // frame 2: stops in row 10 for 50 cycles, then the rest arrives out of
  // frame
  f = workload_frame(PM_WL_BEAMLINE, 2, 16, 16);
  probe_frame_then_idle(f, 10, PROBE_IDLE_LIMIT, 1'b0);
  u_source.send_rows(f, 10, 15);
  u_source.send_trailer(f);
  check_value("idle timeouts seen after frame 2", timeouts_seen, 2);
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_DROPPED_BEATS, 1 + 6 * 3 + 1);

  // IDLE_TIMEOUT 0: frame 3 stays open
  reg_write(A_IDLE_TIMEOUT, 32'h0);
  f = workload_frame(PM_WL_BEAMLINE, 3, 16, 16);
  probe_frame_then_idle(f, 16, 20_000, 1'b0);
  reg_read(A_STATUS, status);
  check(status[1] == 1'b1, "STATUS.frame open is clear after 20,000 idle cycles with IDLE_TIMEOUT 0");
  u_source.send_trailer(f);
  u_source.idle(10);
  reg_read(A_STATUS, status);
  check(status[1] == 1'b0, "STATUS.frame open is set after the trailer");
  check_value("idle timeouts seen with IDLE_TIMEOUT 0", timeouts_seen, 2);

  // the largest limit
  reg_write(A_IDLE_TIMEOUT, 32'hFFFF_FFFF);
  reg_check(A_IDLE_TIMEOUT, 32'h00FF_FFFF, "IDLE_TIMEOUT after writing all ones");
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 4, 16, 16));
  drain(5);
  report_stats();
  check_clean_run(5);
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_MISSING_ROWS, 6);
  counter_check(C_DROPPED_BEATS, model_stat(PM_STAT_DROPPED_BEATS));
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS) |
                      (32'(1) << C_DROPPED_BEATS));
  log_count_check(1);
  log_check(0, LOG_TRUNCATED, 10 | (TRUNC_IDLE << 9), 2);
endtask

// ----------------------------------------------------------------------------
// probe_log_late_block
// ----------------------------------------------------------------------------
// Two words of block (1, 0) of frame 2 are uncorrectable. The coder's credit
// is held low until frame 3's header has been accepted, so the block is read
// after it: the log entry, one for the block, names frame 3, the last header
// accepted (interface specification, section 12.4), and REF_UNCORRECTABLE
// counts both words.
task automatic test_probe_log_late_block();
  frame_c f;
  int     base_headers;
  int     waited;

  setup(8, 16);
  reg_write(A_WDOG_LIMIT, 32'h0);
  send_workload(PM_WL_BEAMLINE, 0, 2, 8, 16);
  drain(2);
  error_counters_zero();

  // frame 2's refresh row is 0, so block row 1 is coded from the reference
  ref_uncorrectable(8 + 2, 0);
  ref_uncorrectable(8 + 6, 0);
  pm_note_ref_ded(1, 0);
  stall_core(0);
  base_headers = int'(headers_accepted);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 2, 8, 16));
  f = workload_frame(PM_WL_BEAMLINE, 3, 8, 16);
  fork
    u_source.send_frame(f);
  join_none
  waited = 0;
  while (headers_accepted < base_headers + 2 && waited < 2000) begin
    next_cycle();
    waited++;
  end
  check_value("headers accepted with the coder stalled", headers_accepted - base_headers, 2);
  wait_cycles(20);
  counter_check(C_REF_UNCORRECTABLE, 0);
  log_count_check(0);
  release_core();
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(4);
  report_stats();
  check_clean_run(4);
  counter_check(C_REF_UNCORRECTABLE, 2);
  error_counters_zero(32'(1) << C_REF_UNCORRECTABLE);
  log_count_check(1);
  log_check(0, LOG_REF_UNCORR, 1 | (0 << 5), 3);
  irq_status_check(7'h02);
endtask

// ----------------------------------------------------------------------------
// probe_weight_repair_rh0
// ----------------------------------------------------------------------------
// A parity flip in weight byte (5, 1) of the active bank of the RAD_HARD=0
// build, between frames. It is counted and logged once, STATUS shows the
// bank in error and the next frame on the bank has no LATENT block. The
// repair of section 11 swaps in a correct set, then works on the flagged
// bank, now the shadow: a second flip that makes the parity good again does
// not clear the error and is not reported, a third one is reported again, a
// write of the word without the byte's strobe does not clear it, and a write
// of the byte does. Swapped back in, the bank gives LATENT blocks again.
task automatic probe_wait_banks_free();
  bit [31:0] value;
  int        polls;
  polls = 0;
  do begin
    reg_read(A_BANK_COUNT, value);
    polls++;
  end while (value != 0 && polls < 3000);
  check_value("BANK_COUNT before the bank is written", value, 0);
endtask

task automatic test_probe_weight_repair();
  wset_t       set_x;
  wset_t       set_y;
  bit [31:0]   flipped;
  frame_note_t note;
  int          bank_x;
  bit [31:0]   value;

  if (RAD_HARD) begin
    fail("the weight repair test needs the RAD_HARD=0 build");
    return;
  end
  latent_setup(32, 32, 1);
  renamed_default_set(8'h21, set_x);
  renamed_default_set(8'h32, set_y);
  load_shadow_set(set_x, "set X");
  request_swap();
  u_source.send_frame(flat_frame(40, 32, 32));
  drain(1);
  check_active_set(set_x, "set X");
  reg_read(A_STATUS, value);
  bank_x = int'(value[0]);
  check_value("STATUS bank error bits before the flip", value[5:4], 0);
  load_shadow_set(set_y, "set Y");
  flipped = set_x[WEIGHT_UPSET_WORD] ^ (32'(1) << (8 * WEIGHT_UPSET_BYTE + WEIGHT_UPSET_BIT));

  // first flip, in the active bank between frames
  weight_upset_bank = bank_x;
  -> weight_upset;
  pm_note_weight_upset(8'h21, 1);
  wait_cycles(20);
  check_value("weight upsets deposited", weight_upsets, 1);
  reg_read(A_STATUS, value);
  check_value("STATUS bank error bits after the flip", value[5:4], 2'b01 << bank_x);
  reg_check(set_word_addr(WEIGHT_UPSET_WORD, 1'b1), flipped, "ACT_W1 word holding the flip");
  counter_check(C_TMR_CORRECTIONS, 1);
  log_count_check(1);
  log_check(0, LOG_REG_PARITY, 0, 0);
  irq_status_check(7'h02);

  // frame 1 uses the flagged bank: no LATENT block
  u_source.send_frame(flat_frame(47, 32, 32));
  drain(2);
  note = frame_note(1);
  check_value("weight-set ID of frame 1", note.set_id, 8'h21);
  check_value("LATENT blocks of frame 1 on the flagged bank", note.latent, 0);

  // step 1: set Y swapped in
  request_swap();
  u_source.send_frame(flat_frame(40, 32, 32));
  drain(3);
  check_active_set(set_y, "set Y");
  reg_check(A_COMMAND, 32'h0, "COMMAND after the swap to set Y");
  probe_wait_banks_free();
  reg_read(A_STATUS, value);
  check_value("STATUS bank error bits with the flagged bank in the shadow", value[5:4], 2'b01 << bank_x);
  reg_check(set_word_addr(WEIGHT_UPSET_WORD), flipped, "SH_W1 word holding the flip");

  // a second flip makes the parity good again: still in error, not reported
  -> weight_upset;
  wait_cycles(20);
  reg_check(set_word_addr(WEIGHT_UPSET_WORD), set_x[WEIGHT_UPSET_WORD], "SH_W1 word after the second flip");
  reg_read(A_STATUS, value);
  check_value("STATUS bank error bits after a second flip restored the parity", value[5:4], 2'b01 << bank_x);
  counter_check(C_TMR_CORRECTIONS, 1);
  log_count_check(1);

  // a third flip is a new parity error
  -> weight_upset;
  wait_cycles(20);
  check_value("weight upsets deposited", weight_upsets, 3);
  counter_check(C_TMR_CORRECTIONS, 2);
  log_count_check(2);
  log_check(1, LOG_REG_PARITY, 0, 2);
  reg_read(A_STATUS, value);
  check_value("STATUS bank error bits after the third flip", value[5:4], 2'b01 << bank_x);

  // the word without the byte's strobe leaves the error, the byte clears it
  reg_write(set_word_addr(WEIGHT_UPSET_WORD), set_x[WEIGHT_UPSET_WORD], 1'b0, 4'b1101);
  wait_cycles(5);
  reg_read(A_STATUS, value);
  check_value("STATUS bank error bits after a write without the byte's strobe", value[5:4], 2'b01 << bank_x);
  reg_check(set_word_addr(WEIGHT_UPSET_WORD), flipped, "SH_W1 word after a write without the byte's strobe");
  reg_write(set_word_addr(WEIGHT_UPSET_WORD), set_x[WEIGHT_UPSET_WORD], 1'b0,
            4'(1) << WEIGHT_UPSET_BYTE);
  pm_weight_word(8'h21, WEIGHT_UPSET_WORD, set_x[WEIGHT_UPSET_WORD]);
  wait_cycles(5);
  reg_read(A_STATUS, value);
  check_value("STATUS bank error bits after the byte was written", value[5:4], 0);
  reg_check(set_word_addr(WEIGHT_UPSET_WORD), set_x[WEIGHT_UPSET_WORD], "SH_W1 word after the repair");
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, set_crc(set_x), "SH_W_CRC of the repaired set X");
  counter_check(C_TMR_CORRECTIONS, 2);

  // set X swapped back in: LATENT blocks again
  request_swap();
  u_source.send_frame(flat_frame(47, 32, 32));
  u_source.send_frame(flat_frame(40, 32, 32));
  drain(5);
  check_active_set(set_x, "repaired set X");
  note = frame_note(3);
  check_value("weight-set ID of frame 3", note.set_id, 8'h21);
  check(note.latent > 0, "no LATENT block in frame 3 on the repaired bank");
  report_stats();
  latent_report();
  check_clean_run(5);
  counter_check(C_TMR_CORRECTIONS, 2);
  error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  log_count_check(2);
  irq_status_check(7'h02);

  // A flip in the shadow bank's byte (5, 1) k cycles before the edge of a
  // write of that byte: the byte is written after, or in the cycle of, its
  // parity error, so it is not in error afterwards (section 12.6). With
  // k = 0 the flip follows the write, and the byte is in error until it is
  // written again.
  reg_read(A_STATUS, value);
  weight_upset_bank = 1 - int'(value[0]);
  for (int k = 4; k >= 0; k--) begin
    bit     err;
    longint write_edge;
    longint flip_cycle;
    fork
      begin
        wait_cycles(3);
        u_apb.write(set_word_addr(WEIGHT_UPSET_WORD), set_y[WEIGHT_UPSET_WORD], err,
                    4'(1) << WEIGHT_UPSET_BYTE);
        write_edge = u_apb.done_cycle;
      end
      begin
        if (k == 0) wait_cycles(8);
        else wait_cycles(5 - k);
        -> weight_upset;
        flip_cycle = cycle - 1;
      end
    join
    wait_cycles(5);
    check(!err, $sformatf("shadow byte write with a flip %0d cycles before its edge returned pslverr", k));
    if (k > 0) check_value("edges between the flip and the byte write", write_edge - flip_cycle, k);
    else check(flip_cycle > write_edge, "the flip did not follow the byte write");
    reg_read(A_STATUS, value);
    if (k > 0) begin
      check_value($sformatf("STATUS bank error bits after a byte write %0d cycles after the flip", k),
                  value[5:4], 0);
      reg_check(set_word_addr(WEIGHT_UPSET_WORD), set_y[WEIGHT_UPSET_WORD],
                $sformatf("SH_W1 word after a byte write %0d cycles after the flip", k));
    end else begin
      check_value("STATUS bank error bits after a flip that follows the byte write", value[5:4],
                  2'b01 << weight_upset_bank);
      reg_write(set_word_addr(WEIGHT_UPSET_WORD), set_y[WEIGHT_UPSET_WORD], 1'b0,
                4'(1) << WEIGHT_UPSET_BYTE);
      wait_cycles(5);
      reg_read(A_STATUS, value);
      check_value("STATUS bank error bits after the byte was written again", value[5:4], 0);
    end
  end
endtask

// ----------------------------------------------------------------------------
// probe_rc_threshold_count
// ----------------------------------------------------------------------------
// The level L of a slice is the number of thresholds T1 to T7 that the
// occupancy reaches, whatever their order (interface specification, section
// 7.3). With the link always ready the occupancy stays far below 4,095, so
// with one threshold at 0 and the others at 4,095 every slice is at level 1
// whichever threshold is the one at 0. The same frames are sent from reset
// with T1, T4 and T7 alone at 0: block modes and payload words must be the
// same in the three runs, and every slice degraded. A run with the default
// thresholds (level 0) must differ, so that the comparison can see a level.
typedef struct {
  longint intra;
  longint raw;
  longint skip;
  longint latent;
  longint payload;
  longint slices;
  longint degraded;
} probe_rc_stats_t;

task automatic probe_rc_run(input int zero_threshold, output probe_rc_stats_t stats);
  bit [31:0] t[8];
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  for (int n = 1; n <= 7; n++) t[n] = (n == zero_threshold) ? 32'h0 : 32'hFFF;
  if (zero_threshold > 0) begin
    reg_write(A_SH_RC_T12, (t[2] << 16) | t[1]);
    reg_write(A_SH_RC_T34, (t[4] << 16) | t[3]);
    reg_write(A_SH_RC_T56, (t[6] << 16) | t[5]);
    reg_write(A_SH_RC_T7, t[7]);
  end
  set_roi(64, 64);
  send_workload(PM_WL_BEAMLINE, 0, 3, 64, 64);
  drain(3);
  if (zero_threshold > 0) begin
    reg_check(A_ACT_RC_T12, (t[2] << 16) | t[1], "ACT_RC_T12");
    reg_check(A_ACT_RC_T34, (t[4] << 16) | t[3], "ACT_RC_T34");
    reg_check(A_ACT_RC_T56, (t[6] << 16) | t[5], "ACT_RC_T56");
    reg_check(A_ACT_RC_T7, t[7], "ACT_RC_T7");
  end
  report_stats();
  latent_report();
  check_clean_run(3);
  stats.intra    = model_stat(PM_STAT_BLK_INTRA);
  stats.raw      = model_stat(PM_STAT_BLK_RAW);
  stats.skip     = model_stat(PM_STAT_BLK_SKIP);
  stats.latent   = model_stat(PM_STAT_BLK_LATENT);
  stats.payload  = model_stat(PM_STAT_PAYLOAD_WORDS);
  stats.slices   = model_stat(PM_STAT_SLICES);
  stats.degraded = model_stat(PM_STAT_DEGRADED);
  counter_check(C_DEGRADED_SLICES, stats.degraded);
  irq_status_check(7'h00);
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches with threshold %0d at 0", pm_errors(), zero_threshold));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end
endtask

task automatic test_probe_rc_threshold_count();
  probe_rc_stats_t level0;
  probe_rc_stats_t level1;
  probe_rc_stats_t other;
  int              zero[2] = '{4, 7};
  probe_rc_run(0, level0);
  check_value("degraded slices with the default thresholds", level0.degraded, 0);
  probe_rc_run(1, level1);
  check_value("degraded slices with T1 alone at 0", level1.degraded, level1.slices);
  check(level1.payload != level0.payload, "level 1 and level 0 give the same payload, the runs cannot tell levels apart");
  foreach (zero[i]) begin
    string what;
    probe_rc_run(zero[i], other);
    what = $sformatf("with T%0d alone at 0, against T1 alone", zero[i]);
    check_value({"degraded slices ", what}, other.degraded, other.slices);
    check_value({"INTRA blocks ", what}, other.intra, level1.intra);
    check_value({"RAW blocks ", what}, other.raw, level1.raw);
    check_value({"SKIP blocks ", what}, other.skip, level1.skip);
    check_value({"LATENT blocks ", what}, other.latent, level1.latent);
    check_value({"payload words ", what}, other.payload, level1.payload);
  end
endtask

// ----------------------------------------------------------------------------
// probe_irq_w1c_meet
// ----------------------------------------------------------------------------
// A W1C of IRQ_STATUS bit 2 one cycle before, in and one cycle after the
// cycle in which a watchdog expiry sets it. The cause set in the cycle of
// the W1C stays set (section 12.4), so only the W1C after it clears the bit.
// irq is enabled for bit 2 alone and follows the register at the same edge,
// as the mask write of the first run checks, so its rise marks the edge at
// which the bit is set. Each run starts from reset with the same
// stimulus, the first without a W1C to measure the expiry's delay.
task automatic probe_w1c_run(input int delay, input int offset, output longint set_edge,
                             output longint write_edge, output bit final_bit);
  int        target;
  bit [31:0] value;
  setup(64, 64);
  reg_write(A_WDOG_LIMIT, 32'(WDOG_TEST_LIMIT));
  reg_write(A_CTRL, 32'h0);
  reg_write(A_IRQ_MASK, 32'h04);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  drain(1);
  fork
    send_workload(PM_WL_BEAMLINE, 1, 2, 64, 64);
  join_none
  wait (headers_accepted >= 2 && u_source.frame_row >= 16);
  next_cycle();
  stall_core(WDOG_TEST_LIMIT);
  write_edge = -1;
  if (delay >= 0) begin
    // the write completes two edges after its request
    target = WDOG_TEST_LIMIT + delay + offset - 2;
    while (stall_run < target) next_cycle();
    check_value("stall cycles at the W1C request", stall_run, target);
    reg_write(A_IRQ_STATUS, 32'h4);
    write_edge = u_apb.done_cycle;
  end
  wait_expiry(WDOG_TEST_LIMIT);
  // irq_rise is the first edge that samples irq high, one after its change
  set_edge = irq_rise - 1;
  release_core();
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(3);
  counter_check(C_WATCHDOG_EXPIRIES, 1);
  reg_read(A_IRQ_STATUS, value);
  final_bit = value[2];
  if (delay < 0) begin
    // irq follows IRQ_MASK at the edge of the write, which the timing of
    // the later runs rests on
    check(irq === 1'b1, "irq low with WATCHDOG set and enabled");
    reg_write(A_IRQ_MASK, 32'h0);
    check(irq === 1'b0, "irq does not follow IRQ_MASK at the edge of the write, so its rise does not mark the set");
  end
  report_stats();
  check_clean_run(3);
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches", pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end
endtask

task automatic test_probe_irq_w1c_meet();
  longint set_edge;
  longint write_edge;
  longint reached;
  bit     final_bit;
  int     delay;
  int     offsets[3] = '{-1, 0, 1};

  probe_w1c_run(-1, 0, set_edge, write_edge, final_bit);
  delay = int'(set_edge - stall_reached);
  $display("expiry sets IRQ_STATUS.WATCHDOG %0d cycles after the stall reached WDOG_LIMIT", delay);
  check(final_bit, "IRQ_STATUS.WATCHDOG not set without a W1C");
  foreach (offsets[i]) begin
    probe_w1c_run(delay, offsets[i], set_edge, write_edge, final_bit);
    reached = stall_reached;
    $display("W1C at edge %0d, bit set at edge %0d: IRQ_STATUS.WATCHDOG %0b afterwards",
             write_edge, set_edge, final_bit);
    check_value("delay of the expiry in this run", set_edge - reached, delay);
    check_value("edges from the bit's set to the W1C", write_edge - set_edge, offsets[i]);
    check_value($sformatf("IRQ_STATUS.WATCHDOG after a W1C %0d cycles from its cause", offsets[i]),
                final_bit, (write_edge <= set_edge) ? 1 : 0);
  end
endtask

// ----------------------------------------------------------------------------
// probe_restart_reset_state
// ----------------------------------------------------------------------------
// Every writable register and both weight banks hold values of their own,
// the log and counters hold entries. A restart keeps all of it, the words
// held in the output buffer behind a held link and a pending swap request,
// which the next header takes. rst_n under traffic
// then brings back every reset value, with an APB read held through reset
// completing at edge 4, and the next frames are not checked for a gap.
task automatic test_probe_restart_reset_state();
  reg_desc_t   table_rows[$];
  probe_word_t saved[$];
  addr_t       skip[$];
  wset_t       set_a;
  wset_t       set_b;
  wset_t       set_default;
  bit [31:0]   value;
  bit [31:0]   occupancy;
  bit [31:0]   read_value;
  bit          read_err;
  bit          read_done;
  longint      read_edge;
  longint      edge4;
  frame_c      f;
  int          polls;

  setup();
  register_table(LATENT, RAD_HARD, table_rows);
  default_set(set_default);
  scaled_set(8'h5C, set_a);
  renamed_default_set(8'h3D, set_b);

  // limits that measure every frame on set A and flag none, so that a
  // snapshot is held when the restart comes
  set_a[IDX_NORM_LIMITS] = (32'd1024 << 16) | 32'd40;

  // own values everywhere, CTRL cleared since its reset value is 1
  reg_write(A_CTRL, 32'h0);
  reg_write(A_IDLE_TIMEOUT, 32'h0000_3A5C);
  reg_write(A_FLUSH_TIMEOUT, 32'h0000_0050);
  flush_cycles = 'h50;
  reg_write(A_WDOG_LIMIT, 32'h00AB_CDEF);
  reg_write(A_SH_ROI, (32'd64 << 16) | 32'd64);
  reg_write(A_SH_CODING, 32'h3);
  reg_write(A_SH_RC_T12, 32'h0901_0900);
  reg_write(A_SH_RC_T34, 32'h0903_0902);
  reg_write(A_SH_RC_T56, 32'h0905_0904);
  reg_write(A_SH_RC_T7, 32'h0000_0906);
  reg_write(A_IRQ_MASK, 32'h0000_005A);
  if (LATENT) load_shadow_set(set_a, "set A");
  reg_write(A_COMMAND, 32'h2);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  drain(1);
  if (LATENT) load_shadow_set(set_b, "set B");

  // a bad row: entry 0, IRQ bit 0, which the mask leaves off irq
  f = workload_frame(PM_WL_BEAMLINE, 1, 64, 64);
  f.row_fault[9] = ROW_BAD_CRC;
  u_source.send_frame(f);
  drain(2);
  reg_check(A_ACT_CODING, LATENT ? 32'h3 : 32'h0, "ACT_CODING after the swap");
  reg_check(A_ACT_RC_T34, 32'h0903_0902, "ACT_RC_T34 after the swap");
  reg_check(A_IRQ_STATUS, 32'h1, "IRQ_STATUS after the bad row");
  check(irq === 1'b0, "irq high with INPUT_ERROR masked");

  // frame 2 waits in the output buffer behind the held link
  u_sink.mode = READY_HOLD;
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 2, 64, 64));
  polls = 0;
  do begin
    reg_read(A_COUNTER + addr_t'(4 * C_FRAMES_OUT), value);
    polls++;
  end while (value != 3 && polls < 5000);
  check_value("FRAMES_OUT with frame 2 coded behind the held link", value, 3);
  wait_cycles(200);
  reg_read(A_STATUS, occupancy);
  $display("output-buffer occupancy %0d with frame 2 held", occupancy[27:16]);
  check(occupancy[27:16] != 0, "STATUS shows an empty output buffer with frame 2 held");
  reg_write(A_COMMAND, 32'h2);
  reg_read(A_STATUS, occupancy);
  check(occupancy[3] == 1'b1, "STATUS shows no swap pending after the request");
  if (LATENT) begin
    reg_read(A_NORM_SNAP_COUNT, value);
    check(value[31] && !value[16], $sformatf("NORM_SNAP_COUNT reads %08h with frame 2 coded, expected valid and not flagged", value));
    reg_check(A_NORM_SNAP_FRAME, 32'd2, "NORM_SNAP_FRAME with frame 2 coded");
  end
  probe_snapshot(saved);

  // restart: nothing of it is lost
  reg_write(A_COMMAND, 32'h1);
  wait_restart_done();
  reg_check(A_STATUS, occupancy, "STATUS after the restart, output buffer kept");
  skip = '{A_IRQ_STATUS, A_LOG_STATUS, A_LOG + addr_t'('h8), A_LOG + addr_t'('hC), A_COUNTER + addr_t'(4 * C_RESTARTS)};
  probe_snapshot_compare(saved, "after a restart", skip);
  reg_check(A_IRQ_STATUS, 32'h21, "IRQ_STATUS after the restart");
  counter_check(C_RESTARTS, 1);
  log_count_check(2);
  log_check(0, LOG_ROW_CRC, 9, 1);
  log_check(1, LOG_RESTART, 0, 2);
  // the swap request survived the restart, and frame 3 takes it
  u_sink.mode = READY_ALWAYS;
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 3, 64, 64));
  drain(4);
  report_stats();
  check_clean_run(4);
  reg_check(A_COMMAND, 32'h0, "COMMAND after frame 3 took the swap kept by the restart");
  reg_check(A_STATUS, occupancy ^ 32'h9, "STATUS after frame 3 took the swap", 32'h9);
  if (LATENT) begin
    frame_note_t note;
    int          measured;
    int          flag;
    int          count;
    int          sum;
    check_active_set(set_b, "set B after the swap kept by the restart");
    note = frame_note(3);
    check_value("weight-set ID of frame 3", note.set_id, 8'h3D);

    // frame 3, the first after the restart, is not measured, so the
    // snapshot of frame 2 stays
    check(pm_frame_norm_by_number(2, measured, flag, count, sum) != -1, "the model holds no result of frame 2");
    check(measured != 0, "the model does not measure frame 2");
    reg_check(A_NORM_SNAP_COUNT, 32'h8000_0000 | (32'(flag & 1) << 16) | 32'(count & 32'h7FF),
              "NORM_SNAP_COUNT of frame 2 after the restart", (count < 0) ? 32'hFFFF_F800 : 32'hFFFF_FFFF);
    if (sum >= 0) reg_check(A_NORM_SNAP_SUM, 32'(sum), "NORM_SNAP_SUM of frame 2 after the restart");
    reg_check(A_NORM_SNAP_FRAME, 32'd2, "NORM_SNAP_FRAME after the restart");
  end

  // rst_n in frame 4 with traffic and irq high, an APB read of IRQ_MASK
  // held through it
  probe_irq_write(A_IRQ_MASK, 32'h0000_005B, 1'b0, 1'b1, "IRQ_MASK = 0x5B with INPUT_ERROR set");
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 70;
  fork
    begin
      f = workload_frame(PM_WL_BEAMLINE, 4, 64, 64);
      f.gap_percent = 5;
      u_source.send_frame(f);
    end
    begin
      wait (headers_accepted >= 5 && u_source.frame_row >= 20);
      check(irq === 1'b1, "irq low before rst_n with INPUT_ERROR set and enabled");
      assert_reset();
      u_source.abort = 1'b1;
    end
  join
  u_source.abort = 1'b0;
  u_sink.mode    = READY_ALWAYS;
  u_sink.clear_stats();
  read_done = 1'b0;
  fork
    begin
      u_apb.read(A_IRQ_MASK, read_value, read_err);
      read_edge = u_apb.done_cycle;
      read_done = 1'b1;
    end
  join_none
  repeat (6) begin
    @(posedge clk);
    check_ports_closed("with rst_n low and an APB read offered");
  end
  check(!read_done, "an APB read completed while rst_n was low");
  release_reset();
  for (int edge_number = 1; edge_number <= 3; edge_number++) begin
    @(posedge clk);
    check_ports_closed($sformatf("at edge %0d after rst_n rose, an APB read offered", edge_number));
  end
  @(posedge clk);
  #1;
  edge4 = cycle - 1;
  @(negedge clk);
  check(read_done, "the APB read held through reset did not complete at edge 4");
  if (read_done) begin
    check_value("cycle of the APB read after reset", read_edge, edge4);
    check(!read_err, "the APB read after reset returned pslverr");
    check_value("IRQ_MASK read at edge 4 after reset", read_value, 32'h7);
  end
  wait (read_done);
  next_cycle();

  // every reset value
  foreach (table_rows[i]) reg_check(table_rows[i].addr, table_rows[i].reset, {table_rows[i].name, " after rst_n"});
  for (int n = 0; n < NUM_COUNTERS; n++) begin
    if (n inside {C_IDLE_WORDS, C_IN_STALL_CYCLES, C_OUT_STALL_CYCLES}) continue;
    counter_check(n, 0);
  end
  for (int n = 0; n < 2 * LOG_ENTRIES; n++) reg_check(A_LOG + addr_t'(4 * n), 32'h0, $sformatf("LOG word %0d after rst_n", n));
  bank_check(set_default, 1'b0, "after rst_n");
  bank_check(set_default, 1'b1, "after rst_n");
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, set_crc(set_default), "SH_W_CRC after rst_n");
  reg_check(A_ACT_W_CRC, set_crc(set_default), "ACT_W_CRC after rst_n");
  check(irq === 1'b0, "irq high after rst_n");

  // frames 100 and 101: no gap after reset, the stream starts again
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  set_roi(64, 64);
  next_number = 100;
  send_workload(PM_WL_BEAMLINE, 10, 2, 64, 64);
  drain(2);
  report_stats();
  check_clean_run(2);
  counter_check(C_FORCED_INTRA_BLOCKS, 64 + 8);
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);
endtask

// ----------------------------------------------------------------------------
// probe_flush_occupancy
// ----------------------------------------------------------------------------
// FLUSH_TIMEOUT 0 holds a partial packet back however long the link idles.
// STATUS then shows the words held, and once a timeout is written they leave
// as one packet whose payload length is that count.
task automatic test_probe_flush_occupancy();
  bit [31:0] value;
  bit [31:0] status;
  longint    packets_before;
  int        held;
  int        first_word;
  int        waited;

  setup(32, 32);
  reg_write(A_FLUSH_TIMEOUT, 32'h0);
  u_sink.recorded.delete();
  u_sink.record = 1'b1;
  send_workload(PM_WL_BEAMLINE, 0, 2, 32, 32);
  waited = 0;
  do begin
    reg_read(A_COUNTER + addr_t'(4 * C_FRAMES_OUT), value);
    waited++;
  end while (value != 2 && waited < 5000);
  check_value("FRAMES_OUT with the flush timeout off", value, 2);
  wait_cycles(1000);
  packets_before = u_sink.packets;
  reg_read(A_STATUS, status);
  held = int'(status[27:16]);
  $display("%0d packets sent, %0d words held with the flush timeout off", packets_before, held);
  check(held > 0 && held < 253, $sformatf("STATUS shows %0d words held, expected 1 to 252", held));
  check(!u_sink.in_packet, "a packet is in progress with the flush timeout off");

  // nothing leaves while the timeout is off
  wait_cycles(5000);
  check_value("packets sent in 5000 idle cycles with the flush timeout off", u_sink.packets, packets_before);
  reg_check(A_STATUS, status, "STATUS after 5000 idle cycles with the flush timeout off");

  // a timeout sends them in one partial packet
  reg_write(A_FLUSH_TIMEOUT, 32'd100);
  waited = 0;
  while (u_sink.packets == packets_before && waited < 1000) begin
    next_cycle();
    waited++;
  end
  check(u_sink.packets == packets_before + 1,
        $sformatf("no packet within 1000 cycles of FLUSH_TIMEOUT = 100 (%0d sent)", u_sink.packets));
  first_word = int'(packets_before) * PACKET_WORDS;
  if (u_sink.recorded.size() >= first_word + PACKET_WORDS) begin
    check_value("payload length of the flushed packet", u_sink.recorded[first_word + 1] & 32'hFFFF, held);
    for (int n = 2 + held; n < PACKET_WORDS - 1; n++) begin
      if (u_sink.recorded[first_word + n] != 0) begin
        fail($sformatf("word %0d of the flushed packet is %08h, expected 0", n, u_sink.recorded[first_word + n]));
        break;
      end
    end
  end else begin
    fail("the flushed packet was not recorded");
  end
  wait_cycles(50);
  reg_check(A_STATUS, 32'h0, "STATUS once the partial packet has left", 32'h0FFF_0000);
  flush_cycles = 100;
  drain(2);
  u_sink.record = 1'b0;
  report_stats();
  check_clean_run(2);
  check_value("partial packets", model_stat(PM_STAT_PARTIAL_PACKETS), 1);
  error_counters_zero();
endtask

// ----------------------------------------------------------------------------
// probe_log_fields
// ----------------------------------------------------------------------------
// Log details at the edges of their fields on an 8 x 256 ROI: row positions
// 0 and 255, 32-bit frame and trailer numbers, rows with more than one fault
// (one counter and one entry each, the first fault of the list), exactly 16
// entries without overflow, the 17th error setting it, LOG_CLEAR emptying
// the log and its overflow bit but not IRQ_STATUS, and frame numbers
// wrapping from 0xFFFF_FFFF to 0 without a gap.
task automatic probe_row_end(input frame_c f, input int row, input int index, input bit bad_crc);
  /* verilator no_inline_task */
  bit [127:0] beat;
  beat        = '0;
  beat[7:0]   = 8'(index);
  beat[63:32] = ~u_source.row_crc ^ (bad_crc ? 32'h0001_0000 : 32'h0);
  u_source.send_beat(2, beat);
endtask

task automatic test_probe_log_fields();
  frame_c f;
  int     gap_number;
  int     trailer_number;
  int     rows_completed;

  setup(8, 256, 64, 2000);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 8, 256));
  drain(1);

  // frame 1: six faulty rows
  f = workload_frame(PM_WL_BEAMLINE, 1, 8, 256);
  u_source.send_header(f);
  u_source.send_row_data(f, 0, 1);
  probe_row_end(f, 0, 0, 1'b1);                       // CRC
  u_source.send_rows(f, 1, 4);
  u_source.send_row_data(f, 5, 0);
  probe_row_end(f, 5, 77, 1'b1);                      // length, index, CRC
  u_source.send_row_data(f, 6, 1);
  probe_row_end(f, 6, 200, 1'b1);                     // index, CRC
  u_source.send_row_data(f, 7, 300);
  probe_row_end(f, 7, 3, 1'b0);                       // length (300 beats), index
  u_source.send_rows(f, 8, 99);
  u_source.send_row_data(f, 100, 1);
  probe_row_end(f, 100, 100, 1'b1);                   // CRC
  u_source.send_rows(f, 101, 254);
  u_source.send_row_data(f, 255, 1);
  probe_row_end(f, 255, 255, 1'b1);                   // CRC
  u_source.send_trailer(f);
  drain(2);
  counter_check(C_ROW_CRC_ERRORS, 3);
  counter_check(C_ROW_LENGTH_ERRORS, 2);
  counter_check(C_ROW_INDEX_ERRORS, 1);
  counter_check(C_DROPPED_BEATS, 299);
  log_count_check(6);
  log_check(0, LOG_ROW_CRC, 0, 1);
  log_check(1, LOG_ROW_LENGTH, 5 | (0 << 8), 1);
  log_check(2, LOG_ROW_INDEX, 6 | (200 << 8), 1);
  log_check(3, LOG_ROW_LENGTH, 7 | (300 << 8), 1);
  log_check(4, LOG_ROW_CRC, 100, 1);
  log_check(5, LOG_ROW_CRC, 255, 1);

  // frame 0x8765_4321: gap and trailer mismatch, then frame 0x8765_4322
  // truncated after 250 rows
  gap_number     = 32'h8765_4321;
  trailer_number = 32'hFEDC_BA98;
  next_number    = gap_number;
  f = workload_frame(PM_WL_BEAMLINE, 2, 8, 256);
  f.trailer_number = trailer_number;
  u_source.send_frame(f);
  rows_completed = 250;
  f = workload_frame(PM_WL_BEAMLINE, 3, 8, 256);
  f.rows = rows_completed;
  u_source.send_frame(f);
  drain(4);
  counter_check(C_FRAME_GAPS, 1);
  counter_check(C_TRAILER_MISMATCHES, 1);
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_MISSING_ROWS, 6);
  log_count_check(9);
  log_check(6, LOG_FRAME_GAP, gap_number & 32'hFF_FFFF, gap_number);
  log_check(7, LOG_TRAILER_MISMATCH, trailer_number & 32'hFF_FFFF, gap_number);
  log_check(8, LOG_TRUNCATED, rows_completed | (TRUNC_TRAILER << 9), gap_number + 1);
  reg_check(A_IRQ_STATUS, 32'h01, "IRQ_STATUS with nine entries");

  // seven bad rows fill the log to exactly 16 entries
  f = workload_frame(PM_WL_BEAMLINE, 4, 8, 256);
  for (int n = 0; n < 7; n++) f.row_fault[30 * n + 3] = ROW_BAD_CRC;
  u_source.send_frame(f);
  drain(5);
  log_count_check(16);
  for (int n = 0; n < 7; n++) log_check(9 + n, LOG_ROW_CRC, 30 * n + 3, gap_number + 2);
  reg_check(A_IRQ_STATUS, 32'h01, "IRQ_STATUS with the log full and no overflow");

  // the 17th error sets the overflow and changes no entry
  f = workload_frame(PM_WL_BEAMLINE, 5, 8, 256);
  f.row_fault[17] = ROW_WRONG_INDEX;
  u_source.send_frame(f);
  drain(6);
  counter_check(C_ROW_INDEX_ERRORS, 2);
  log_count_check(16, 1'b1);
  log_check(0, LOG_ROW_CRC, 0, 1);
  log_check(15, LOG_ROW_CRC, 30 * 6 + 3, gap_number + 2);
  reg_check(A_IRQ_STATUS, 32'h11, "IRQ_STATUS after the overflow");

  // LOG_CLEAR empties the log and its overflow bit, IRQ_STATUS keeps bit 4
  reg_write(A_LOG_CLEAR, 32'h1);
  reg_check(A_LOG_STATUS, 32'h0, "LOG_STATUS after LOG_CLEAR of a log that overflowed");
  reg_check(A_IRQ_STATUS, 32'h11, "IRQ_STATUS after LOG_CLEAR");
  f = workload_frame(PM_WL_BEAMLINE, 6, 8, 256);
  f.row_fault[9] = ROW_SHORT;
  u_source.send_frame(f);
  drain(7);
  log_count_check(1);
  log_check(0, LOG_ROW_LENGTH, 9 | (0 << 8), gap_number + 4);

  // frame numbers wrap: 0xFFFF_FFFF is a gap, 0 after it is not
  next_number = 32'hFFFF_FFFF;
  send_workload(PM_WL_BEAMLINE, 7, 2, 8, 256);
  drain(9);
  counter_check(C_FRAME_GAPS, 2);
  log_count_check(2);
  log_check(1, LOG_FRAME_GAP, 24'hFF_FFFF, 32'hFFFF_FFFF);

  report_stats();
  check_frames_decoded(9);
  check_sequence(0);
  counter_check(C_FRAMES_IN, 9);
  counter_check(C_FRAMES_OUT, 9);
  counter_check(C_ROW_CRC_ERRORS, 10);
  counter_check(C_ROW_LENGTH_ERRORS, 3);
  error_counters_zero((32'(1) << C_ROW_CRC_ERRORS) | (32'(1) << C_ROW_LENGTH_ERRORS) |
                      (32'(1) << C_ROW_INDEX_ERRORS) | (32'(1) << C_DROPPED_BEATS) |
                      (32'(1) << C_FRAME_GAPS) | (32'(1) << C_TRAILER_MISMATCHES) |
                      (32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS));
  counter_check(C_DROPPED_BEATS, model_stat(PM_STAT_DROPPED_BEATS));
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_probe_regs(output bit found);
  found = 1'b1;
  case (base_name)
    "probe_apb_sweep":           fork test_probe_apb_sweep(); join
    "probe_irq_causes":          fork test_probe_irq_causes(); join
    "probe_swap_meet":           fork test_probe_swap_meet(); join
    "probe_bank_count":          fork test_probe_bank_count(); join
    "probe_restart_reset_state": fork test_probe_restart_reset_state(); join
    "probe_flush_occupancy":     fork test_probe_flush_occupancy(); join
    "probe_log_fields":          fork test_probe_log_fields(); join
    "probe_restart_discard":     fork test_probe_restart_discard(); join
    "probe_idle_timeout_edge":   fork test_probe_idle_timeout_edge(); join
    "probe_log_late_block":      fork test_probe_log_late_block(); join
    "probe_weight_repair":       fork test_probe_weight_repair(); join
    "probe_rc_threshold_count":  fork test_probe_rc_threshold_count(); join
    "probe_irq_w1c_meet":        fork test_probe_irq_w1c_meet(); join
    default: found = 1'b0;
  endcase
endtask
