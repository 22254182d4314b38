// ============================================================================
// tb_tests_probe_wset.svh : weight-set window, CRC and lock probes
// ============================================================================

// ----------------------------------------------------------------------------
// Shared pieces
// ----------------------------------------------------------------------------
// State shared with forked processes. Verilator aborted on a wait for an
// automatic variable that a join_none process writes, so such state is
// kept in the module.
bit     wset_stop     = 1'b0;
bit     wset_busy     = 1'b0;
bit     wset_err      = 1'b0;
int     wset_written  = 0;
int     wset_reset_at = 0;
longint wset_base     = 0;
wset_t  wset_words;

// Bits that a set word holds: SH_W_SHIFT[10] keeps t alone, SET_ID its low
// byte and NORM_LIMITS its two limits
function automatic bit [31:0] wset_word_mask(input int n);
  /* verilator no_inline_task */
  if (n == IDX_SHIFT + SHIFT_WORDS - 1) return 32'h0000_000F;
  if (n == IDX_SET_ID) return 32'h0000_00FF;
  if (n == IDX_NORM_LIMITS) return 32'h07FF_0FFF;
  return 32'hFFFF_FFFF;
endfunction

// A set word and a set CRC as this build reads them. LATENT=0 builds keep
// the set ID alone and read 0 in every other word and in both CRCs.
function automatic bit [31:0] wset_readable(input int n, input bit [31:0] value);
  /* verilator no_inline_task */
  return (LATENT || n == IDX_SET_ID) ? value : 32'h0;
endfunction

function automatic bit [31:0] wset_strobe_mask(input bit [3:0] strb);
  /* verilator no_inline_task */
  bit [31:0] mask;
  for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
  return mask;
endfunction

function automatic bit [31:0] wset_merge(input int n, input bit [31:0] old_value, input bit [31:0] data,
                                         input bit [3:0] strb);
  /* verilator no_inline_task */
  bit [31:0] mask;
  mask = wset_strobe_mask(strb);
  return ((old_value & ~mask) | (data & mask)) & wset_word_mask(n);
endfunction

// CRC-32 of IEEE 802.3 bit by bit, least significant byte of each word first
function automatic bit [31:0] wset_crc_bytes(input bit [31:0] crc, input bit [7:0] value);
  bit [31:0] c;
  c = crc ^ 32'(value);
  for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
  return c;
endfunction

function automatic bit [31:0] wset_crc(const ref wset_t words);
  /* verilator no_inline_task */
  bit [31:0] c;
  c = 32'hFFFF_FFFF;
  for (int n = 0; n < SET_WORDS; n++) begin
    for (int b = 0; b < 4; b++) c = wset_crc_bytes(c, words[n][8*b+:8]);
  end
  return ~c;
endfunction

function automatic bit [31:0] wset_crc_read(const ref wset_t words);
  /* verilator no_inline_task */
  return LATENT ? wset_crc(words) : 32'h0;
endfunction

function automatic void wset_crc_self_check();
  bit [31:0] c;
  string     digits;
  digits = "123456789";
  c = 32'hFFFF_FFFF;
  for (int i = 0; i < digits.len(); i++) c = wset_crc_bytes(c, digits[i]);
  if (~c != 32'hCBF4_3926) fail($sformatf("the test's CRC-32 of 123456789 is %08h", ~c));
endfunction

// A set of random bytes, shifts and ID
function automatic void wset_random(input int set_id, output wset_t words);
  /* verilator no_inline_task */
  for (int n = 0; n < SET_WORDS; n++) words[n] = $urandom() & wset_word_mask(n);
  words[IDX_SET_ID] = 32'(set_id & 8'hFF);
endfunction

function automatic int wset_frame_id(input int n);
  /* verilator no_inline_task */
  frame_note_t note;
  note = frame_note(n);
  return note.set_id;
endfunction

// Every word of one bank, failing at most ten times
task automatic wset_bank_compare(input wset_t words, input bit active, input string when);
  /* verilator no_inline_task */
  bit [31:0] value;
  int        bad;
  bad = 0;
  for (int n = 0; n < SET_WORDS; n++) begin
    reg_read(set_word_addr(n, active) | addr_t'($urandom_range(3)), value);
    if (value != wset_readable(n, words[n])) begin
      if (bad < 10)
        fail($sformatf("%s (%04h) reads %08h %s, expected %08h", set_word_name(n, active),
                       set_word_addr(n, active), value, when, wset_readable(n, words[n])));
      bad++;
    end
  end
  if (bad > 10) fail($sformatf("%0d words of the %s bank differ %s", bad, active ? "active" : "shadow", when));
endtask

task automatic wset_load(input wset_t words);
  /* verilator no_inline_task */
  for (int n = 0; n < SET_WORDS; n++) reg_write(set_word_addr(n), words[n]);
  model_set(words);
endtask

task automatic wset_crc_check(input wset_t shadow, input wset_t active, input string when);
  /* verilator no_inline_task */
  reg_check(A_SH_W_CRC, wset_crc_read(shadow), {"SH_W_CRC ", when});
  reg_check(A_ACT_W_CRC, wset_crc_read(active), {"ACT_W_CRC ", when});
endtask

// A shadow write that the lock or a pending swap refuses, with its word read
// back
task automatic wset_refused(input int n, input bit [31:0] old_value, input bit [3:0] strb, input string when);
  /* verilator no_inline_task */
  reg_write(set_word_addr(n) | addr_t'($urandom_range(3)), ~old_value, 1'b1, strb);
  reg_check(set_word_addr(n), wset_readable(n, old_value), {set_word_name(n), " after a write refused ", when});
endtask

// Any word of the set but its ID
function automatic int wset_other_word();
  /* verilator no_inline_task */
  int n;
  n = $urandom_range(SET_WORDS - 2);
  return (n >= IDX_SET_ID) ? n + 1 : n;
endfunction

// Word indices of every window: both ends and a few inside
function automatic void wset_sample_words(output int words[$]);
  words = '{0, 1, 15, 16, 255, 256, 510, 511, IDX_W2, IDX_W2 + 1, IDX_W2 + 63, IDX_W2 + 64, IDX_SHIFT - 1};
  for (int i = 0; i < 4; i++) words.push_back($urandom_range(IDX_W2 - 1));
  for (int i = 0; i < 2; i++) words.push_back(IDX_W2 + $urandom_range(W2_WORDS - 1));
  for (int n = IDX_SHIFT; n < SET_WORDS; n++) words.push_back(n);
endfunction

// As the frames of the shadow bank drain, a weight write is refused only
// while BANK_COUNT read before it shows the bank in use, and a write taken
// leaves a count of zero behind it. Returns the writes refused.
task automatic wset_lock_drain(input int shadow_bank, input int n, input bit [31:0] data, output int refused);
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit        err;
  int        polls;
  refused = 0;
  polls   = 0;
  reg_read(A_BANK_COUNT, count_before);
  do begin
    u_apb.write(set_word_addr(n), data, err);
    reg_read(A_BANK_COUNT, count_after);
    if (err) begin
      refused++;
      if (count_before[8*shadow_bank+:4] == 0)
        fail($sformatf("%s write refused at cycle %0d with BANK_COUNT %08h before it", set_word_name(n), cycle,
                       count_before));
      if (count_after[8*shadow_bank+:4] > count_before[8*shadow_bank+:4])
        fail($sformatf("BANK_COUNT of the shadow bank rose from %08h to %08h", count_before, count_after));
    end else if (count_after[8*shadow_bank+:4] != 0) begin
      fail($sformatf("%s write taken at cycle %0d with BANK_COUNT %08h after it", set_word_name(n), cycle,
                     count_after));
    end
    count_before = count_after;
    polls++;
  end while (err && polls < 20_000);
  check(!err, $sformatf("bank %0d stayed locked", shadow_bank));
  reg_check(set_word_addr(n), wset_readable(n, data), {set_word_name(n), " once the shadow bank is free"});
endtask

// ----------------------------------------------------------------------------
// probe_wset_strobes
// ----------------------------------------------------------------------------
// Every pstrb pattern on words of SH_W1, SH_W2, every SH_W_SHIFT word,
// SH_W_SET_ID and SH_W_NORM_LIMITS. Each write merges the strobed bytes, the
// unused bits of SH_W_SHIFT[10], SH_W_SET_ID and SH_W_NORM_LIMITS read 0, and
// the active bank does not move (interface specification, sections 12.1 and
// 12.5). The written set is then swapped in and coded, and both windows read
// back whole. LATENT=0 builds take every write and read back the set ID
// alone.
task automatic test_probe_wset_strobes();
  wset_t     shadow;
  wset_t     active;
  int        words[$];
  bit [31:0] data;
  bit [3:0]  strb;
  frame_c    f;

  max_cycles = 300_000;
  wset_crc_self_check();
  reset_dut();
  default_set(shadow);
  default_set(active);
  wset_bank_compare(shadow, 1'b0, "after reset");
  wset_bank_compare(active, 1'b1, "after reset");
  wait_cycles(1400);
  wset_crc_check(shadow, active, "after reset");

  wset_sample_words(words);
  foreach (words[i]) begin
    int n;
    n = words[i];
    for (int s = 0; s < 16; s++) begin
      strb = 4'(s);
      data = $urandom();
      reg_write(set_word_addr(n) | addr_t'($urandom_range(3)), data, 1'b0, strb);
      shadow[n] = wset_merge(n, shadow[n], data, strb);
      reg_check(set_word_addr(n), wset_readable(n, shadow[n]),
                $sformatf("%s after %08h with strobes %04b", set_word_name(n), data, strb));
    end
    reg_check(set_word_addr(n, 1'b1), wset_readable(n, active[n]), {set_word_name(n, 1'b1), " after shadow writes"});
  end

  // unused bits of the last shift word, the set ID and the norm limits
  for (int s = 1; s < 16; s++) begin
    strb = 4'(s);
    reg_write(set_word_addr(IDX_SHIFT + 10), 32'hFFFF_FFFF, 1'b0, strb);
    shadow[IDX_SHIFT + 10] = wset_merge(IDX_SHIFT + 10, shadow[IDX_SHIFT + 10], 32'hFFFF_FFFF, strb);
    reg_check(set_word_addr(IDX_SHIFT + 10), wset_readable(IDX_SHIFT + 10, shadow[IDX_SHIFT + 10]),
              $sformatf("SH_W_SHIFT[10] after all ones with strobes %04b", strb));
    reg_write(set_word_addr(IDX_SHIFT + 10), 32'hFFFF_FFF0, 1'b0, strb);
    shadow[IDX_SHIFT + 10] = wset_merge(IDX_SHIFT + 10, shadow[IDX_SHIFT + 10], 32'hFFFF_FFF0, strb);
    reg_check(set_word_addr(IDX_SHIFT + 10), wset_readable(IDX_SHIFT + 10, shadow[IDX_SHIFT + 10]),
              $sformatf("SH_W_SHIFT[10] after 0xFFFF_FFF0 with strobes %04b", strb));
    reg_write(A_SH_W_SET_ID, 32'hFFFF_FF00 | 32'(s), 1'b0, strb);
    shadow[IDX_SET_ID] = wset_merge(IDX_SET_ID, shadow[IDX_SET_ID], 32'hFFFF_FF00 | 32'(s), strb);
    reg_check(A_SH_W_SET_ID, shadow[IDX_SET_ID], $sformatf("SH_W_SET_ID with strobes %04b", strb));
    reg_write(A_SH_W_NORM_LIMITS, 32'hFFFF_FFFF, 1'b0, strb);
    shadow[IDX_NORM_LIMITS] = wset_merge(IDX_NORM_LIMITS, shadow[IDX_NORM_LIMITS], 32'hFFFF_FFFF, strb);
    reg_check(A_SH_W_NORM_LIMITS, wset_readable(IDX_NORM_LIMITS, shadow[IDX_NORM_LIMITS]),
              $sformatf("SH_W_NORM_LIMITS after all ones with strobes %04b", strb));
    reg_write(A_SH_W_NORM_LIMITS, 32'hF800_F000, 1'b0, strb);
    shadow[IDX_NORM_LIMITS] = wset_merge(IDX_NORM_LIMITS, shadow[IDX_NORM_LIMITS], 32'hF800_F000, strb);
    reg_check(A_SH_W_NORM_LIMITS, wset_readable(IDX_NORM_LIMITS, shadow[IDX_NORM_LIMITS]),
              $sformatf("SH_W_NORM_LIMITS after 0xF800_F000 with strobes %04b", strb));
  end
  // every word of the set with two random patterns
  for (int n = 0; n < SET_WORDS; n++) begin
    for (int k = 0; k < 2; k++) begin
      strb = 4'($urandom_range(15));
      data = $urandom();
      reg_write(set_word_addr(n) | addr_t'($urandom_range(3)), data, 1'b0, strb);
      shadow[n] = wset_merge(n, shadow[n], data, strb);
    end
  end
  wset_bank_compare(shadow, 1'b0, "after random strobes on every word");
  wset_bank_compare(active, 1'b1, "after random strobes on every word");

  reg_write(set_word_addr(IDX_SHIFT + 10), 32'hA5A5_A5A7);
  shadow[IDX_SHIFT + 10] = 32'h7;
  reg_write(A_SH_W_SET_ID, 32'h1234_5673);
  shadow[IDX_SET_ID] = 32'h73;

  wset_bank_compare(shadow, 1'b0, "after the strobe walk");
  wset_bank_compare(active, 1'b1, "after the strobe walk");
  wait_cycles(1400);
  wset_crc_check(shadow, active, "1,400 cycles after the strobe walk");

  // COMMAND.SWAP and RESTART sit in byte 0, so without its strobe nothing
  // is requested
  reg_write(A_COMMAND, 32'hFFFF_FFFF, 1'b0, 4'b1110);
  reg_check(A_COMMAND, 32'h0, "COMMAND after a write without the strobe of byte 0");
  reg_check(A_STATUS, 32'h0, "STATUS after a COMMAND write without the strobe of byte 0", 32'h3F);
  reg_write(A_SH_W_SET_ID, 32'h73);
  reg_check(A_SH_W_SET_ID, 32'h73, "SH_W_SET_ID after a COMMAND write without the strobe of byte 0");
  counter_check(C_RESTARTS, 0);

  // swapped in and coded
  model_set(shadow);
  set_roi(32, 32);
  f = workload_frame(PM_WL_BEAMLINE, 0, 32, 32);
  u_source.send_frame(f);
  send_workload(PM_WL_BEAMLINE, 1, 1, 32, 32);
  drain(2);
  wset_bank_compare(shadow, 1'b1, "after the swap");
  wset_bank_compare(active, 1'b0, "after the swap");
  wset_crc_check(active, shadow, "after the swap");
  reg_check(A_STATUS, 32'h1, "STATUS after the swap", 32'h3F);
  report_stats();
  check_clean_run(2);
  for (int n = 0; n < 2; n++) check_value($sformatf("weight-set ID of frame %0d", n), wset_frame_id(n), 8'h73);
  error_counters_zero();
  log_count_check(0);
endtask

// ----------------------------------------------------------------------------
// probe_wset_unmapped
// ----------------------------------------------------------------------------
// Writes of every strobe pattern to the active windows and the CRC words
// return pslverr, and every word of every gap of the 8 KB map returns
// pslverr on read and write and reads 0 (section 12.1). Neither bank, no
// CRC and no listed register moves.
typedef struct {
  addr_t first;
  addr_t last;
} wset_gap_t;

task automatic test_probe_wset_unmapped();
  wset_t       shadow;
  wset_t       active;
  reg_desc_t   table_rows[$];
  wset_gap_t   gaps[$];
  bit [31:0]   value;
  bit          err;
  int          bad;
  int          tried;

  max_cycles = 300_000;
  reset_dut();
  default_set(active);
  wset_random(8'hC3, shadow);
  wset_load(shadow);
  register_table(LATENT, RAD_HARD, table_rows);

  // active windows and the CRC words, every strobe pattern
  bad = 0;
  for (int n = 0; n < SET_WORDS; n++) begin
    bit [3:0] strb;
    strb = 4'(n % 16);
    u_apb.write(set_word_addr(n, 1'b1) | addr_t'($urandom_range(3)), shadow[n] ^ 32'h5A5A_5A5A, err, strb);
    if (!err) begin
      if (bad < 10) fail($sformatf("write of %s with strobes %04b returned no pslverr", set_word_name(n, 1'b1), strb));
      bad++;
    end
  end
  for (int s = 0; s < 16; s++) begin
    reg_write(A_SH_W_CRC, 32'hFFFF_FFFF, 1'b1, 4'(s));
    reg_write(A_ACT_W_CRC, 32'hFFFF_FFFF, 1'b1, 4'(s));
    reg_write(A_ACT_W1, 32'h0, 1'b1, 4'(s));
    reg_write(A_ACT_W2 + addr_t'(4 * 127), 32'h0, 1'b1, 4'(s));
    reg_write(A_ACT_W_SHIFT + addr_t'(40), 32'hFFFF_FFFF, 1'b1, 4'(s));
    reg_write(A_ACT_W_SET_ID, 32'hFFFF_FFFF, 1'b1, 4'(s));
    reg_write(A_ACT_W_NORM_LIMITS, 32'hFFFF_FFFF, 1'b1, 4'(s));
    reg_write(A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES), 32'hFFFF_FFFF, 1'b1, 4'(s));
    for (addr_t a = A_NORM_SNAP_COUNT; a <= A_NORM_SNAP_FRAME; a += 4) reg_write(a, 32'hFFFF_FFFF, 1'b1, 4'(s));
  end
  reg_check(A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES), 32'h0, "COUNTER[31] after refused writes");
  wset_bank_compare(shadow, 1'b0, "after writes to the active windows");
  wset_bank_compare(active, 1'b1, "after writes to the active windows");
  wait_cycles(1400);
  wset_crc_check(shadow, active, "after writes to the active windows");

  // every gap of the map
  gaps = '{'{13'h0024, 13'h003C}, '{13'h0058, 13'h005C}, '{13'h0078, 13'h00FC},
           '{13'h0138, 13'h013C}, '{13'h0178, 13'h017C}, '{13'h0188, 13'h018C},
           '{13'h019C, 13'h01FC}, '{13'h0284, 13'h02FC}, '{13'h0388, 13'h07FC},
           '{13'h1C00, 13'h1FFC}};
  bad   = 0;
  tried = 0;
  foreach (gaps[g]) begin
    for (int a = int'(gaps[g].first); a <= int'(gaps[g].last); a += 4) begin
      addr_t addr;
      addr = addr_t'(a);
      if (is_mapped(addr)) fail($sformatf("gap word %04h is in the testbench's map", addr));
      u_apb.read(addr | addr_t'($urandom_range(3)), value, err);
      if (!err || value != 32'h0) begin
        if (bad < 10) fail($sformatf("read of unmapped %04h: pslverr %0b, data %08h", addr, err, value));
        bad++;
      end
      u_apb.write(addr | addr_t'($urandom_range(3)), $urandom(), err, 4'($urandom_range(1, 15)));
      if (!err) begin
        if (bad < 10) fail($sformatf("write of unmapped %04h returned no pslverr", addr));
        bad++;
      end
      tried++;
      if (a == int'(gaps[g].first) || a == int'(gaps[g].last)) begin
        for (int s = 0; s < 16; s++) begin
          u_apb.write(addr, 32'hFFFF_FFFF, err, 4'(s));
          if (!err) begin
            if (bad < 10) fail($sformatf("write of unmapped %04h with strobes %04b returned no pslverr", addr, 4'(s)));
            bad++;
          end
        end
      end
    end
  end
  $display("gaps: %0d unmapped words tried, %0d faults", tried, bad);
  foreach (table_rows[i]) begin
    if (table_rows[i].addr == A_STATUS) continue;
    if (table_rows[i].addr >= A_SH_W_SHIFT && table_rows[i].addr <= A_ACT_W_NORM_LIMITS) continue;
    reg_check(table_rows[i].addr, table_rows[i].reset, {table_rows[i].name, " after writes to the gaps"});
  end
  reg_check(A_STATUS, 32'h0, "STATUS after writes to the gaps");
  wset_bank_compare(shadow, 1'b0, "after writes to the gaps");
  wset_bank_compare(active, 1'b1, "after writes to the gaps");
  wait_cycles(1400);
  wset_crc_check(shadow, active, "after writes to the gaps");
  error_counters_zero();
  log_count_check(0);
  reg_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after the probe");
endtask

// ----------------------------------------------------------------------------
// probe_wset_crc
// ----------------------------------------------------------------------------
// SH_W_CRC against a CRC-32 computed here from section 12.5, and the time
// from a shadow write to the first read of the new CRC, which must be at
// most 1,400 cycles (section 12.5). Writes land at random delays so that
// they meet every phase of the CRC pass. A value that is neither the old
// nor the new CRC is counted and reported. After a swap both CRC registers
// must name the swapped sets within 1,400 cycles. LATENT=0 builds must read
// 0 in both at every access.
task automatic wset_crc_wait(input wset_t words, input bit [31:0] old_crc, input longint write_edge,
                             output longint latency, output int others);
  bit [31:0] expected;
  bit [31:0] value;
  expected = wset_crc_read(words);
  others   = 0;
  latency  = -1;
  while (cycle - write_edge < 1600) begin
    reg_read(A_SH_W_CRC, value);
    if (value == expected) begin
      latency = u_apb.done_cycle - write_edge;
      break;
    end
    if (value != old_crc) others++;
  end
endtask

task automatic test_probe_wset_crc();
  wset_t     shadow;
  wset_t     active;
  wset_t     next_set;
  bit [31:0] value;
  bit [31:0] old_crc;
  longint    write_edge;
  longint    latency;
  longint    worst;
  longint    header_edge;
  int        others;
  int        others_total;
  int        late;
  int        first_crc_ok;
  frame_c    f;

  max_cycles = 400_000;
  wset_crc_self_check();
  reset_dut();
  default_set(shadow);
  default_set(active);

  // first access after reset: the CRC of the default set (section 12.5)
  reg_read(A_SH_W_CRC, value);
  first_crc_ok = (value == wset_crc_read(shadow));
  $display("SH_W_CRC at the first access after reset: %08h, default set %08h, expected %08h", value,
           wset_crc(shadow), wset_crc_read(shadow));
  check_value("SH_W_CRC at the first access after reset", value, wset_crc_read(shadow));
  wait_cycles(1400);
  wset_crc_check(shadow, active, "1,400 cycles after reset");
  check_value("default set CRC of the testbench package against this test's", set_crc(shadow), wset_crc(shadow));

  // single writes at random phases
  worst        = 0;
  others_total = 0;
  late         = 0;
  for (int trial = 0; trial < 32; trial++) begin
    int        n;
    bit [31:0] data;
    wait_cycles($urandom_range(1500));
    n = (trial < 3) ? ((trial == 0) ? 0 : (trial == 1) ? IDX_SET_ID : IDX_SHIFT + 10)
                    : $urandom_range(SET_WORDS - 1);
    old_crc = wset_crc_read(shadow);
    data    = $urandom();
    if (wset_merge(n, shadow[n], data, 4'hF) == shadow[n]) data = ~data;
    reg_write(set_word_addr(n), data);
    write_edge = u_apb.done_cycle;
    shadow[n]  = wset_merge(n, shadow[n], data, 4'hF);
    wset_crc_wait(shadow, old_crc, write_edge, latency, others);
    others_total += others;
    if (latency < 0 || latency > 1400) begin
      late++;
      if (late <= 5)
        fail($sformatf("SH_W_CRC shows the CRC after a write of %s at cycle %0d only %s",
                       set_word_name(n), write_edge,
                       (latency < 0) ? "after more than 1,600 cycles" : $sformatf("after %0d cycles", latency)));
    end
    if (latency > worst) worst = latency;
    reg_check(A_SH_W_CRC, wset_crc_read(shadow), $sformatf("SH_W_CRC after the write of %s", set_word_name(n)));
  end
  $display("single writes: longest time to the new CRC %0d cycles, %0d late, %0d reads of other values",
           worst, late, others_total);
  if (!LATENT) check_value("reads of a CRC other than 0 in a build without weights", others_total, 0);

  // a burst of every word, timed from its last write
  wset_random(8'h3C, next_set);
  old_crc = wset_crc_read(shadow);
  for (int n = 0; n < SET_WORDS; n++) reg_write(set_word_addr(n), next_set[n]);
  write_edge = u_apb.done_cycle;
  shadow     = next_set;
  wset_crc_wait(shadow, old_crc, write_edge, latency, others);
  $display("burst of 653 words: new CRC after %0d cycles, %0d reads of other values", latency, others);
  if (latency < 0 || latency > 1400)
    fail($sformatf("SH_W_CRC shows the CRC after a burst ending at cycle %0d only after %0d cycles",
                   write_edge, latency));
  reg_check(A_ACT_W_CRC, wset_crc_read(active), "ACT_W_CRC after the shadow writes");

  // the swap: both registers name the other set within 1,400 cycles
  model_set(shadow);
  set_roi(16, 16);
  f = workload_frame(PM_WL_BEAMLINE, 0, 16, 16);
  header_edge = -1;
  wset_base   = headers_accepted;
  fork
    u_source.send_frame(f);
    begin
      bit sh_done;
      bit act_done;
      sh_done  = 1'b0;
      act_done = 1'b0;
      wait (headers_accepted > wset_base);
      header_edge = cycle;
      while ((!sh_done || !act_done) && cycle - header_edge < 1600) begin
        if (!act_done) begin
          reg_read(A_ACT_W_CRC, value);
          if (value == wset_crc_read(shadow)) begin
            act_done = 1'b1;
            $display("ACT_W_CRC names the swapped-in set %0d cycles after the header", u_apb.done_cycle - header_edge);
            check(u_apb.done_cycle - header_edge <= 1400, "ACT_W_CRC late after the swap");
          end
        end
        if (!sh_done) begin
          reg_read(A_SH_W_CRC, value);
          if (value == wset_crc_read(active)) begin
            sh_done = 1'b1;
            $display("SH_W_CRC names the swapped-out set %0d cycles after the header", u_apb.done_cycle - header_edge);
            check(u_apb.done_cycle - header_edge <= 1400, "SH_W_CRC late after the swap");
          end
        end
      end
      check(sh_done && act_done, "the CRC registers did not follow the swap within 1,600 cycles");
    end
  join
  drain(1);
  wset_crc_check(active, shadow, "after the swap");
  report_stats();
  check_clean_run(1);
  check_value("weight-set ID of frame 0", wset_frame_id(0), 8'h3C);
  error_counters_zero();
  if (!first_crc_ok) $display("note: SH_W_CRC did not hold the default set's CRC at the first access after reset");
endtask

// ----------------------------------------------------------------------------
// probe_wset_lock
// ----------------------------------------------------------------------------
// Frames are held in the block by the link alone. With four frames on the
// active bank a swap is requested, and once the waiting header takes it the
// link is held again, so the swapped-out bank keeps frames in flight. Its
// weight writes are refused in every window while its count is not zero,
// shadow configuration writes are taken, and as the frames drain each write
// is refused exactly while BANK_COUNT shows the bank in use (sections 12.1
// and 12.5).
task automatic test_probe_wset_lock();
  wset_t     set_default;
  wset_t     set_new;
  int        words[$];
  bit [31:0] value;
  int        still;
  int        polls;
  int        refused;
  longint    headers_before;
  longint    swap_header;
  int        held;

  max_cycles = 400_000;
  setup(8, 8);
  default_set(set_default);
  wset_random(8'h5A, set_new);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 8, 8));
  drain(1);
  reg_check(A_STATUS, 32'h1, "STATUS after the ROI swap", 32'h3F);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after frame 0");

  // bank 0 is the shadow bank and free
  wset_load(set_new);

  // four frames on bank 1 behind the held link
  u_sink.mode = READY_HOLD;
  wset_stop   = 1'b0;
  fork
    for (int n = 1; n < 200 && !wset_stop; n++) u_source.send_frame(workload_frame(PM_WL_NOISE, n, 8, 8));
  join_none
  still = 0;
  polls = 0;
  while (still < 200 && polls < 20_000) begin
    longint seen;
    seen = headers_accepted;
    reg_read(A_BANK_COUNT, value);
    polls++;
    if (headers_accepted == seen && s_axis_tvalid === 1'b1 && s_axis_tuser === 2'd1 && s_axis_tready === 1'b0)
      still++;
    else still = 0;
  end
  wset_stop = 1'b1;
  check(still >= 200, "no header waited behind the held link");
  reg_check(A_BANK_COUNT, 32'h0000_0400, "BANK_COUNT with four frames on bank 1");
  reg_write(set_word_addr(7), set_new[7] ^ 32'h0101_0101);
  reg_check(set_word_addr(7), wset_readable(7, set_new[7] ^ 32'h0101_0101),
            "SH_W1[7] written while bank 1 holds four frames");
  reg_write(set_word_addr(7), set_new[7]);

  // swap pending: every shadow write refused
  reg_write(A_COMMAND, 32'h2);
  reg_check(A_STATUS, 32'h9, "STATUS with the swap pending", 32'h3F);
  wset_sample_words(words);
  foreach (words[i]) wset_refused(words[i], set_new[words[i]], 4'($urandom_range(15)), "with the swap pending");
  for (int s = 0; s < 16; s++) wset_refused(IDX_SET_ID, set_new[IDX_SET_ID], 4'(s), "with the swap pending");
  reg_write(A_SH_RC_T7, 32'h0000_07CF, 1'b1);
  reg_write(A_SH_CODING, 32'h0000_0002, 1'b1);
  reg_check(A_SH_RC_T7, 32'h0000_07D0, "SH_RC_T7 after a write refused with the swap pending");
  reg_check(A_COMMAND, 32'h2, "COMMAND.SWAP pending");

  // the waiting header takes the swap, then the link is held again
  headers_before = headers_accepted;
  u_sink.mode    = READY_ALWAYS;
  wait (headers_accepted > headers_before);
  u_sink.mode = READY_HOLD;
  swap_header = headers_accepted - 1;
  next_cycle();
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP once a header took the swap");
  reg_check(A_STATUS, 32'h0, "STATUS once a header took the swap, frame-open bit aside", 32'h3D);
  reg_read(A_BANK_COUNT, value);
  $display("BANK_COUNT %08h after the swap with the link held again, header %0d took it", value, swap_header);
  check(value[3:0] == 4'd1, $sformatf("BANK_COUNT %08h: bank 0 does not hold the swapping frame alone", value));
  held = int'(value[11:8]);
  check(held > 0, $sformatf("BANK_COUNT %08h: no frame holds bank 1, so the lock is not probed", value));

  // bank 1 is the shadow bank and locked
  foreach (words[i]) begin
    for (int s = 0; s < 16; s += 5) wset_refused(words[i], set_default[words[i]], 4'(s), "while bank 1 holds frames");
  end
  for (int s = 1; s < 16; s++) wset_refused(IDX_SHIFT + 10, set_default[IDX_SHIFT + 10], 4'(s), "while bank 1 holds frames");
  reg_write(A_SH_RC_T7, 32'h0000_07CF);
  reg_check(A_SH_RC_T7, 32'h0000_07CF, "SH_RC_T7 written while bank 1 holds frames");
  reg_write(A_SH_RC_T7, 32'h0000_07D0);
  wset_bank_compare(set_default, 1'b0, "after writes refused by the lock");
  wset_bank_compare(set_new, 1'b1, "after writes refused by the lock");
  wait_cycles(1400);
  wset_crc_check(set_default, set_new, "after writes refused by the lock");
  reg_read(A_BANK_COUNT, value);
  check(value[11:8] != 0, $sformatf("BANK_COUNT %08h: bank 1 freed with the link held", value));

  // release
  u_sink.mode = READY_ALWAYS;
  wset_lock_drain(1, IDX_SET_ID, 32'h0000_0077, refused);
  $display("lock: %0d writes refused while the frames drained", refused);
  reg_write(A_SH_W_SET_ID, 32'h0);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT of bank 1 once it is free", 32'h0000_0F00);

  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(int'(headers_accepted));
  report_stats();
  check_clean_run(int'(headers_accepted));
  for (int n = 0; n < int'(headers_accepted); n++) begin
    int expected;
    expected = (n < swap_header) ? 0 : 8'h5A;
    check_value($sformatf("weight-set ID of frame %0d", n), wset_frame_id(n), expected);
  end
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT at the end");
  error_counters_zero();
  log_count_check(0);
endtask

// ----------------------------------------------------------------------------
// probe_wset_swap_consecutive
// ----------------------------------------------------------------------------
// A swap is requested right after each header of back-to-back frames, so
// every frame takes one and the banks alternate. The set IDs in the frame
// headers follow, shadow writes are refused while each request is pending,
// and both windows end as the last swap left them.
task automatic test_probe_wset_swap_consecutive();
  localparam int FRAMES = 8;
  wset_t     set_default;
  wset_t     set_a;
  bit [31:0] value;
  longint    seen;
  int        most;
  int        taken;
  int        refused;

  max_cycles = 300_000;
  setup(16, 16);
  default_set(set_default);
  wset_random(8'hA1, set_a);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 16, 16));
  drain(1);
  wset_load(set_a);
  reg_write(A_COMMAND, 32'h2);

  fork
    send_workload(PM_WL_BEAMLINE, 1, FRAMES - 1, 16, 16);
  join_none
  seen  = headers_accepted;
  most  = 0;
  taken = 0;
  for (int n = 1; n < FRAMES; n++) begin
    wait (headers_accepted > seen);
    seen = headers_accepted;
    next_cycle();
    reg_read(A_COMMAND, value);
    if (value[1]) fail($sformatf("COMMAND.SWAP reads 1 after frame %0d's header, which should have taken it", n));
    else taken++;
    if (n < FRAMES - 1) begin
      reg_write(A_COMMAND, 32'h2);
      reg_write(A_SH_W_SET_ID, 32'hEE, 1'b1);
    end
    reg_read(A_BANK_COUNT, value);
    if (int'(value[3:0]) + int'(value[11:8]) > most) most = int'(value[3:0]) + int'(value[11:8]);
    check(headers_accepted == seen, $sformatf("frame %0d's header came before the probe of frame %0d finished",
                                              n + 1, n));
  end
  // frame 6 holds bank 1, now the shadow bank, as frame 7 starts on bank 0
  wset_lock_drain(1, IDX_SET_ID, 32'h0000_00EE, refused);
  $display("consecutive swaps: %0d writes refused while bank 1 drained", refused);
  reg_write(A_SH_W_SET_ID, 32'h0);
  drain(FRAMES);
  check_value("swaps taken by consecutive headers", taken, FRAMES - 1);
  $display("consecutive swaps: at most %0d frames counted", most);
  report_stats();
  check_clean_run(FRAMES);
  for (int n = 0; n < FRAMES; n++)
    check_value($sformatf("weight-set ID of frame %0d", n), wset_frame_id(n), (n % 2 == 1) ? 8'hA1 : 0);
  // frame 7 took the last swap, onto set A in bank 0
  reg_check(A_STATUS, 32'h0, "STATUS after the last swap", 32'h3F);
  wset_bank_compare(set_a, 1'b1, "after the last swap");
  wset_bank_compare(set_default, 1'b0, "after the last swap");
  wait_cycles(1400);
  wset_crc_check(set_default, set_a, "after the last swap");
  error_counters_zero();
  log_count_check(0);
endtask

// ----------------------------------------------------------------------------
// probe_wset_reset_load
// ----------------------------------------------------------------------------
// rst_n falls in the middle of a shadow load, first between two transfers,
// then while a write waits in its access phase. Both banks return to the
// default set and their CRCs to its CRC. The write held through reset
// completes at edge 4 (section 10.1), so its word alone holds the new
// value. A set loaded after the reset is swapped in and coded.
task automatic wset_reset_during_load(input bit in_transfer, input wset_t load, output int held_word,
                                      output bit [31:0] held_value);
  wset_words    = load;
  wset_reset_at = $urandom_range(100, SET_WORDS - 100);
  wset_stop     = 1'b0;
  wset_busy     = 1'b0;
  wset_written  = 0;
  held_word     = -1;
  fork
    begin
      for (int n = 0; n < SET_WORDS && !wset_stop; n++) begin
        wset_busy = 1'b1;
        u_apb.write(set_word_addr(n), wset_words[n], wset_err);
        wset_busy    = 1'b0;
        wset_written = n + 1;
      end
    end
  join_none
  wait (wset_written >= wset_reset_at);
  if (in_transfer) begin
    // the setup phase of the next word has been driven; wait for its access
    // phase and drop rst_n before pready can complete it
    wait (psel === 1'b1 && penable === 1'b1);
    #3000;
    held_word  = wset_written;
    held_value = wset_words[held_word];
    rst_n      = 1'b0;
    wset_stop  = 1'b1;
    snapshot_enable = 1'b0;
    snapshots_taken = 0;
    header_beats.delete();
    base_from_totals();
    pm_init(int'(LATENT), int'(RAD_HARD));
  end else begin
    wset_stop = 1'b1;
    wait (!wset_busy);
    assert_reset();
  end
  u_sink.clear_stats();
  repeat (6) @(posedge clk);
  release_reset();
  wait (!wset_busy);
  wait_cycles(4);
  next_number = 0;
  $display("reset during the load after %0d words, %s", wset_written,
           in_transfer ? $sformatf("SH word %0d held through it", held_word) : "between transfers");
  if (in_transfer) check(!wset_err, "the write held through reset returned pslverr");
endtask

task automatic test_probe_wset_reset_load();
  wset_t     set_default;
  wset_t     load;
  wset_t     expected;
  wset_t     set_c;
  int        held_word;
  bit [31:0] held_value;
  frame_c    f;

  max_cycles = 300_000;
  reset_dut();
  default_set(set_default);
  for (int round = 0; round < 2; round++) begin
    wset_random(8'h90 + round, load);
    reg_write(A_SH_ROI, 32'h0010_0010);
    wset_reset_during_load(round == 1, load, held_word, held_value);
    expected = set_default;
    if (held_word >= 0) expected[held_word] = held_value;
    wset_bank_compare(expected, 1'b0, $sformatf("after reset %0d during a shadow load", round));
    wset_bank_compare(set_default, 1'b1, $sformatf("after reset %0d during a shadow load", round));
    reg_check(A_SH_ROI, 32'h0100_0100, "SH_ROI after the reset");
    reg_check(A_STATUS, 32'h0, "STATUS after the reset");
    reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the reset");
    reg_check(A_COMMAND, 32'h0, "COMMAND after the reset");
    wait_cycles(1400);
    wset_crc_check(expected, set_default, $sformatf("1,400 cycles after reset %0d", round));
  end

  // a restart in the middle of a load keeps every word, and the words
  // written while it is in progress are taken
  wset_random(8'hC5, set_c);
  for (int n = 0; n < 300; n++) reg_write(set_word_addr(n), set_c[n]);
  reg_write(A_COMMAND, 32'h1);
  for (int n = 300; n < SET_WORDS; n++) reg_write(set_word_addr(n), set_c[n]);
  model_set(set_c);
  wait_cycles(100);
  reg_check(A_COMMAND, 32'h0, "COMMAND after the restart");
  counter_check(C_RESTARTS, 1);
  wset_bank_compare(set_c, 1'b0, "after a restart in the middle of a load");
  wset_bank_compare(set_default, 1'b1, "after a restart in the middle of a load");
  wait_cycles(1400);
  wset_crc_check(set_c, set_default, "after a restart in the middle of a load");

  // the load is swapped in and coded
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  set_roi(16, 16);
  f = workload_frame(PM_WL_BEAMLINE, 0, 16, 16);
  u_source.send_frame(f);
  drain(1);
  wset_bank_compare(set_c, 1'b1, "after the load that followed the reset");
  reg_check(A_ACT_W_CRC, wset_crc_read(set_c), "ACT_W_CRC of the set loaded after the reset");
  report_stats();
  check_clean_run(1);
  check_value("weight-set ID of frame 0", wset_frame_id(0), 8'hC5);
  error_counters_zero(32'(1) << C_RESTARTS);
endtask

// ----------------------------------------------------------------------------
// probe_wset_swap_edge
// ----------------------------------------------------------------------------
// Shadow writes timed against the header that takes a pending swap, from two
// cycles before it to three after. Before the header the pending swap
// refuses them (section 12.5). After it the new shadow bank, whose frames
// have all ended, takes them, and the new active bank never moves. In the
// header's own cycle the write is refused (section 12.6), and a read of
// ACT_W_SET_ID returns the set ID of the bank active before the header.
task automatic wset_header_against_write(input frame_c f, input int offset, input bit write, input addr_t addr,
                                         input bit [31:0] data, output bit err, output bit [31:0] rdata,
                                         output longint apb_edge, output longint beat_edge);
  fork
    begin
      if (offset > 0) wait_cycles(offset);
      u_apb.transfer(write, addr, data, 4'hF, rdata, err);
      apb_edge = u_apb.done_cycle;
    end
    begin
      wait_cycles(1 + ((offset < 0) ? -offset : 0));
      u_source.send_header(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
endtask

task automatic test_probe_wset_swap_edge();
  wset_t     sets[2];
  wset_t     set_default;
  bit [31:0] rdata;
  bit        err;
  longint    apb_edge;
  longint    beat_edge;
  int        active_bank;
  int        trial;
  int        frames;
  frame_c    f;

  max_cycles = 300_000;
  setup(8, 8);
  default_set(set_default);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 8, 8));
  drain(1);
  frames      = 1;
  active_bank = 1;
  sets[1]     = set_default;
  wset_random(8'h61, sets[0]);
  wset_load(sets[0]);

  trial = 0;
  for (int offset = -2; offset <= 3; offset++) begin
    for (int kind = 0; kind < 2; kind++) begin
      int        n;
      int        shadow_bank;
      bit [31:0] marker;
      wait_cycles(20);
      reg_write(A_COMMAND, 32'h2);
      n      = (kind == 0) ? $urandom_range(SET_WORDS - 1) : IDX_SET_ID;
      marker = ~sets[1 - active_bank][n] & wset_word_mask(n);
      if (marker == sets[active_bank][n]) marker = marker ^ 32'h1;
      f = workload_frame(PM_WL_BEAMLINE, frames, 8, 8);
      wset_header_against_write(f, offset, 1'b1, set_word_addr(n), marker, err, rdata, apb_edge, beat_edge);
      check_value($sformatf("trial %0d: write edge less header edge", trial), apb_edge - beat_edge, offset);
      shadow_bank = active_bank;
      active_bank = 1 - active_bank;
      u_source.send_rows(f, 0, 7);
      u_source.send_trailer(f);
      frames++;
      drain(frames);

      // outcome
      if (offset < 0) begin
        if (!err) fail($sformatf("write of %s %0d cycles before the header that took the swap was not refused",
                                 set_word_name(n), -offset));
      end else if (offset > 0) begin
        if (err) fail($sformatf("write of %s %0d cycles after the header that took the swap was refused",
                                set_word_name(n), offset));
      end else begin
        $display("write of %s in the cycle of the header that took the swap: %s", set_word_name(n),
                 err ? "refused" : "taken");
        if (!err) fail($sformatf("write of %s in the cycle of the header that took the swap was not refused",
                                 set_word_name(n)));
      end
      if (!err) begin
        sets[shadow_bank][n] = marker;
        model_set(sets[shadow_bank]);
      end
      reg_check(set_word_addr(n), wset_readable(n, sets[shadow_bank][n]),
                $sformatf("%s after a write %0d cycles from the swapping header", set_word_name(n), offset));
      reg_check(set_word_addr(n, 1'b1), wset_readable(n, sets[active_bank][n]),
                $sformatf("%s after a shadow write %0d cycles from the swapping header", set_word_name(n, 1'b1), offset));
      trial++;
    end
  end

  // a read of the active set ID in the header's cycle
  wait_cycles(1400);
  reg_write(A_COMMAND, 32'h2);
  f = workload_frame(PM_WL_BEAMLINE, frames, 8, 8);
  wset_header_against_write(f, 0, 1'b0, A_ACT_W_SET_ID, 32'h0, err, rdata, apb_edge, beat_edge);
  check_value("read edge less header edge", apb_edge - beat_edge, 0);
  $display("ACT_W_SET_ID read in the cycle of the swapping header: %02h (old %02h, new %02h)", rdata,
           sets[active_bank][IDX_SET_ID], sets[1 - active_bank][IDX_SET_ID]);
  check(rdata == sets[active_bank][IDX_SET_ID],
        $sformatf("ACT_W_SET_ID read %08h in the cycle of the swapping header, not the set ID of the bank active before it",
                  rdata));
  active_bank = 1 - active_bank;
  u_source.send_rows(f, 0, 7);
  u_source.send_trailer(f);
  frames++;
  drain(frames);

  wset_bank_compare(sets[active_bank], 1'b1, "at the end");
  wset_bank_compare(sets[1 - active_bank], 1'b0, "at the end");
  wait_cycles(1400);
  wset_crc_check(sets[1 - active_bank], sets[active_bank], "at the end");
  reg_check(A_STATUS, 32'(active_bank), "STATUS at the end", 32'h3F);
  report_stats();
  check_clean_run(frames);
  error_counters_zero();
  log_count_check(0);
endtask

// ----------------------------------------------------------------------------
// probe_wset_crc_swap
// ----------------------------------------------------------------------------
// A shadow word is written, the swap requested and the header sent k cycles
// after the write, so that the swap meets the CRC pass of the written set at
// many phases. From 1,400 cycles after the write, ACT_W_CRC must hold the
// CRC of the written set and SH_W_CRC that of the set swapped out (section
// 12.5). The time to each is reported, with every other value read.
task automatic test_probe_wset_crc_swap();
  wset_t     sets[2];
  wset_t     set_default;
  bit [31:0] value;
  longint    write_edge;
  longint    act_time;
  longint    sh_time;
  longint    act_worst;
  longint    sh_worst;
  int        others;
  int        active_bank;
  int        frames;
  int        delays[$] = '{8, 40, 120, 300, 500, 600, 640, 650, 652, 653, 654, 656, 660, 700, 900, 1300};
  frame_c    f;

  max_cycles = 400_000;
  setup(8, 8);
  default_set(set_default);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 8, 8));
  drain(1);
  frames      = 1;
  active_bank = 1;
  sets[1]     = set_default;
  wset_random(8'h6F, sets[0]);
  wset_load(sets[0]);
  act_worst   = 0;
  sh_worst    = 0;
  others      = 0;

  foreach (delays[i]) begin
    int        n;
    int        shadow_bank;
    bit [31:0] act_expected;
    bit [31:0] sh_expected;
    bit [31:0] sh_before;
    longint    header_edge;
    shadow_bank = 1 - active_bank;
    wait_cycles(1500);
    sh_before = wset_crc_read(sets[shadow_bank]);
    n = wset_other_word();
    sets[shadow_bank][n] = (sets[shadow_bank][n] ^ $urandom_range(1, 255)) & wset_word_mask(n);
    sets[shadow_bank][IDX_SET_ID] = 32'(8'h70 + i);
    reg_write(set_word_addr(n), sets[shadow_bank][n]);
    reg_write(A_SH_W_SET_ID, sets[shadow_bank][IDX_SET_ID]);
    write_edge = u_apb.done_cycle;
    model_set(sets[shadow_bank]);
    reg_write(A_COMMAND, 32'h2);
    act_expected = wset_crc_read(sets[shadow_bank]);
    sh_expected  = wset_crc_read(sets[active_bank]);
    f = workload_frame(PM_WL_BEAMLINE, frames, 8, 8);
    header_edge = -1;
    fork
      begin
        if (cycle < write_edge + delays[i]) wait_cycles(int'(write_edge + delays[i] - cycle));
        u_source.send_header(f);
        header_edge = u_source.last_accept_cycle;
        u_source.send_rows(f, 0, 7);
        u_source.send_trailer(f);
      end
      begin
        act_time = -1;
        sh_time  = -1;
        while (cycle < write_edge + 1600) begin
          // ACT_W_CRC: the set that was active, then the written set
          reg_read(A_ACT_W_CRC, value);
          if (value == act_expected) begin
            if (act_time < 0) act_time = u_apb.done_cycle - write_edge;
          end else begin
            if (act_time >= 0 || u_apb.done_cycle - write_edge > 1400)
              fail($sformatf("header %0d cycles after the write: ACT_W_CRC reads %08h %0d cycles after the write, expected %08h",
                             delays[i], value, u_apb.done_cycle - write_edge, act_expected));
            if (value != sh_expected && value != sh_before) others++;
          end
          // SH_W_CRC: the set before the write, the written set until the
          // swap, then the set swapped out
          reg_read(A_SH_W_CRC, value);
          if (value == sh_expected && header_edge >= 0) begin
            if (sh_time < 0) sh_time = u_apb.done_cycle - write_edge;
          end else begin
            if (sh_time >= 0 || u_apb.done_cycle - write_edge > 1400)
              fail($sformatf("header %0d cycles after the write: SH_W_CRC reads %08h %0d cycles after the write, expected %08h",
                             delays[i], value, u_apb.done_cycle - write_edge, sh_expected));
            if (value != sh_before && value != act_expected) others++;
          end
        end
      end
    join
    $display("header %0d cycles after the write (at %0d): ACT_W_CRC new after %0d cycles, SH_W_CRC after %0d",
             delays[i], header_edge - write_edge, act_time, sh_time);
    if (act_time > act_worst) act_worst = act_time;
    if (sh_time > sh_worst) sh_worst = sh_time;
    active_bank = shadow_bank;
    frames++;
    drain(frames);
    reg_check(A_STATUS, 32'(active_bank), "STATUS after the swap", 32'h3F);
  end
  $display("CRC after swaps: longest %0d cycles for ACT_W_CRC, %0d for SH_W_CRC, %0d reads of values of neither set",
           act_worst, sh_worst, others);
  report_stats();
  check_clean_run(frames);
  for (int n = 1; n < frames; n++) check_value($sformatf("weight-set ID of frame %0d", n), wset_frame_id(n), 8'h70 + n - 1);
  error_counters_zero();
  log_count_check(0);
endtask

// ----------------------------------------------------------------------------
// probe_wset_crc_both
// ----------------------------------------------------------------------------
// The written set is swapped in k cycles after its write, and the set
// swapped out is then written every 250 cycles. Both sets have their own
// last write, so ACT_W_CRC must hold the CRC of the active set from 1,400
// cycles after its write whatever the shadow writes do, and SH_W_CRC that
// of the shadow set 1,400 cycles after the last of them (section 12.5).
task automatic test_probe_wset_crc_both();
  wset_t     sets[2];
  bit [31:0] value;
  int        active_bank;
  int        frames;
  int        late_reads;
  int        delays[$] = '{8, 300, 640, 700, 1000};
  frame_c    f;

  max_cycles = 400_000;
  setup(8, 8);
  default_set(sets[1]);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 8, 8));
  drain(1);
  frames      = 1;
  active_bank = 1;
  wset_random(8'h40, sets[0]);
  wset_load(sets[0]);
  late_reads  = 0;

  foreach (delays[i]) begin
    int        n;
    int        shadow_bank;
    longint    write_edge;
    longint    header_edge;
    longint    last_shadow_write;
    longint    next_write;
    longint    active_time;
    bit [31:0] active_crc;
    shadow_bank = 1 - active_bank;
    wait_cycles(1500);
    n = wset_other_word();
    sets[shadow_bank][n] = (sets[shadow_bank][n] ^ $urandom_range(1, 255)) & wset_word_mask(n);
    sets[shadow_bank][IDX_SET_ID] = 32'(8'h40 + i + 1);
    reg_write(set_word_addr(n), sets[shadow_bank][n]);
    reg_write(A_SH_W_SET_ID, sets[shadow_bank][IDX_SET_ID]);
    write_edge = u_apb.done_cycle;
    model_set(sets[shadow_bank]);
    reg_write(A_COMMAND, 32'h2);
    active_crc = wset_crc_read(sets[shadow_bank]);
    f = workload_frame(PM_WL_BEAMLINE, frames, 8, 8);
    if (cycle < write_edge + delays[i]) wait_cycles(int'(write_edge + delays[i] - cycle));
    u_source.send_header(f);
    header_edge = u_source.last_accept_cycle;
    fork
      begin
        u_source.send_rows(f, 0, 7);
        u_source.send_trailer(f);
      end
    join_none
    active_bank = shadow_bank;
    shadow_bank = 1 - active_bank;

    // shadow writes every 250 cycles, ACT_W_CRC read in between
    next_write        = cycle + 10;
    last_shadow_write = -1;
    active_time       = -1;
    while (cycle < header_edge + 1700) begin
      if (cycle >= next_write && cycle < header_edge + 1300) begin
        int m;
        m = wset_other_word();
        sets[shadow_bank][m] = (sets[shadow_bank][m] ^ $urandom_range(1, 255)) & wset_word_mask(m);
        reg_write(set_word_addr(m), sets[shadow_bank][m]);
        last_shadow_write = u_apb.done_cycle;
        next_write = cycle + 250;
      end else begin
        reg_read(A_ACT_W_CRC, value);
        if (value == active_crc) begin
          if (active_time < 0) active_time = u_apb.done_cycle - write_edge;
        end else if (u_apb.done_cycle - write_edge > 1400 || active_time >= 0) begin
          late_reads++;
          if (late_reads <= 5)
            fail($sformatf("header %0d cycles after the write: ACT_W_CRC reads %08h %0d cycles after the active set's last write, expected %08h",
                           delays[i], value, u_apb.done_cycle - write_edge, active_crc));
        end
      end
    end
    $display("header %0d cycles after the write: ACT_W_CRC new after %0d cycles with shadow writes every 250 cycles",
             delays[i], active_time);
    frames++;
    drain(frames);
    model_set(sets[shadow_bank]);
    if (cycle < last_shadow_write + 1400) wait_cycles(int'(last_shadow_write + 1400 - cycle));
    wset_crc_check(sets[shadow_bank], sets[active_bank], "1,400 cycles after the last shadow write");
  end
  check_value("late reads of ACT_W_CRC", late_reads, 0);
  wset_bank_compare(sets[active_bank], 1'b1, "at the end");
  wset_bank_compare(sets[1 - active_bank], 1'b0, "at the end");
  report_stats();
  check_clean_run(frames);
  for (int n = 1; n < frames; n++) check_value($sformatf("weight-set ID of frame %0d", n), wset_frame_id(n), 8'h40 + n);
  error_counters_zero();
  log_count_check(0);
endtask

// ----------------------------------------------------------------------------
// probe_wset_crc_race
// ----------------------------------------------------------------------------
// A second shadow write k cycles after a first, for every k around the
// length of a CRC pass, so that one of them lands in the cycle in which the
// pass started by the first write ends. SH_W_CRC must hold the CRC of both
// writes 1,400 cycles after the second and keep it (section 12.5).
task automatic test_probe_wset_crc_race();
  wset_t     shadow;
  wset_t     active;
  bit [31:0] value;
  longint    first_edge;
  longint    second_edge;
  int        wrong;

  max_cycles = 400_000;
  reset_dut();
  default_set(shadow);
  default_set(active);
  wrong = 0;
  for (int k = 640; k <= 670; k++) begin
    int n;
    int m;
    wait_cycles(20);
    n = $urandom_range(SET_WORDS - 1);
    m = $urandom_range(SET_WORDS - 1);
    shadow[n] = (shadow[n] ^ $urandom_range(1, 255)) & wset_word_mask(n);
    reg_write(set_word_addr(n), shadow[n]);
    first_edge = u_apb.done_cycle;
    wait_cycles(k - 2);
    shadow[m] = (shadow[m] ^ 32'h0000_0001) & wset_word_mask(m);
    reg_write(set_word_addr(m), shadow[m]);
    second_edge = u_apb.done_cycle;
    wait_cycles(1400);
    for (int r = 0; r < 2; r++) begin
      reg_read(A_SH_W_CRC, value);
      if (value != wset_crc_read(shadow)) begin
        wrong++;
        if (wrong <= 5)
          fail($sformatf("second write %0d cycles after the first (at cycle %0d): SH_W_CRC reads %08h %0d cycles later, expected %08h",
                         second_edge - first_edge, second_edge, value, u_apb.done_cycle - second_edge,
                         wset_crc_read(shadow)));
      end
      wait_cycles(100);
    end
  end
  check_value("reads of a stale SH_W_CRC", wrong, 0);
  reg_check(A_ACT_W_CRC, wset_crc_read(active), "ACT_W_CRC after the shadow writes");
  wset_bank_compare(shadow, 1'b0, "at the end");
endtask

// ----------------------------------------------------------------------------
// probe_wset_version
// ----------------------------------------------------------------------------
// VERSION reads version 2 with this build's RAD_HARD and LATENT bits and
// nothing else, at every low address, and refuses writes (section 12.2).
task automatic test_probe_wset_version();
  bit [31:0] expected;
  bit [31:0] value;
  bit        err;

  reset_dut();
  expected = 32'h0002_0000 | (32'(RAD_HARD) << 1) | 32'(LATENT);
  for (int low = 0; low < 4; low++) begin
    u_apb.read(A_VERSION | addr_t'(low), value, err);
    check(!err && value == expected,
          $sformatf("VERSION at %04h: pslverr %0b, %08h, expected %08h", A_VERSION | addr_t'(low), err, value, expected));
  end
  for (int s = 0; s < 16; s++) reg_write(A_VERSION, 32'hFFFF_FFFF, 1'b1, 4'(s));
  reg_check(A_VERSION, expected, "VERSION after refused writes");
  reg_check(A_ID, 32'h5041_4145, "ID");
  reg_check(A_SH_CODING, LATENT ? 32'h1 : 32'h0, "SH_CODING of this build");
  reg_check(A_ACT_CODING, LATENT ? 32'h1 : 32'h0, "ACT_CODING of this build");
  reg_check(A_STATUS, 32'h0, "STATUS of this build");
  reg_check(A_COUNTER + addr_t'(4 * C_SLICE_PARITY), 32'h0, "SLICE_PARITY of this build");
  reg_check(A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES), 32'h0, "NORM_FLAGGED_FRAMES of this build");
  if (LATENT && RAD_HARD) check_value("VERSION of the default build", expected, 32'h0002_0003);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_probe_wset(output bit found);
  found = 1'b1;
  case (base_name)
    "probe_wset_strobes":          fork test_probe_wset_strobes(); join
    "probe_wset_unmapped":         fork test_probe_wset_unmapped(); join
    "probe_wset_crc":              fork test_probe_wset_crc(); join
    "probe_wset_lock":             fork test_probe_wset_lock(); join
    "probe_wset_swap_consecutive": fork test_probe_wset_swap_consecutive(); join
    "probe_wset_reset_load":       fork test_probe_wset_reset_load(); join
    "probe_wset_version":          fork test_probe_wset_version(); join
    "probe_wset_swap_edge":        fork test_probe_wset_swap_edge(); join
    "probe_wset_crc_swap":         fork test_probe_wset_crc_swap(); join
    "probe_wset_crc_both":         fork test_probe_wset_crc_both(); join
    "probe_wset_crc_race":         fork test_probe_wset_crc_race(); join
    default:                       found = 1'b0;
  endcase
endtask
