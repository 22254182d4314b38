// ============================================================================
// tb_tests_regs.svh : register map, weight banks, counters and alarm
// ============================================================================

// ----------------------------------------------------------------------------
// Weight sets
// ----------------------------------------------------------------------------
// Tells the model every word of a set loaded into the shadow bank
function automatic void model_set(const ref wset_t words);
  for (int n = 0; n < SET_WORDS; n++) pm_weight_word(int'(words[IDX_SET_ID][7:0]), n, words[n]);
endfunction

// A set word as the build reads it back. LATENT=0 builds keep the set ID
// alone, and their CRC registers read 0.
function automatic bit [31:0] readable_word(const ref wset_t words, input int n);
  /* verilator no_inline_task */
  return (LATENT || n == IDX_SET_ID) ? words[n] : 32'h0;
endfunction

function automatic bit [31:0] readable_crc(const ref wset_t words);
  /* verilator no_inline_task */
  return LATENT ? set_crc(words) : 32'h0;
endfunction

// Shadow words that a LATENT=0 build accepts and ignores
function automatic bit write_ignored(input addr_t addr);
  /* verilator no_inline_task */
  addr_t word;
  word = {addr[12:2], 2'b00};
  if (LATENT) return 1'b0;
  return word == A_SH_CODING || (word >= A_SH_W_SHIFT && word < A_SH_W_SET_ID) || word == A_SH_W_NORM_LIMITS
      || (word >= A_SH_W1 && word < A_ACT_W1) || (word >= A_SH_W2 && word < A_ACT_W2);
endfunction

// Every word of one bank against a set
task automatic bank_check(const ref wset_t words, input bit active, input string when);
  /* verilator no_inline_task */
  for (int n = 0; n < SET_WORDS; n++)
    reg_check(set_word_addr(n, active), readable_word(words, n), {set_word_name(n, active), " ", when});
endtask

// ----------------------------------------------------------------------------
// Software register header
// ----------------------------------------------------------------------------
function automatic void header_expect(input string name, input longint value);
  /* verilator no_inline_task */
  longint actual;
  actual = pm_regs_value(name);
  if (actual < 0) fail($sformatf("the register header has no PAG_%s", name));
  else if (actual != value)
    fail($sformatf("the register header gives PAG_%s = 0x%0h, the map 0x%0h", name, actual, value));
endfunction

// Every symbol of the header against the map of the specification
function automatic void header_check(input reg_desc_t table_rows[$]);
  string log_names[$];
  int    log_codes[$];
  // the header's shift words are taken at both ends of their range
  foreach (table_rows[i]) begin
    string name;
    name = table_rows[i].name;
    if (name.len() > 3 && name.substr(name.len() - 3, name.len() - 1) != "(0)" &&
        name.substr(name.len() - 4, name.len() - 1) != "(10)" && name[name.len() - 1] == ")") continue;
    header_expect(table_rows[i].name, table_rows[i].addr);
    if (table_rows[i].addr inside {A_CTRL, A_IDLE_TIMEOUT, A_FLUSH_TIMEOUT, A_WDOG_LIMIT})
      header_expect({table_rows[i].name, "_RESET"}, table_rows[i].reset);
  end
  header_expect("SH_W_CRC", A_SH_W_CRC);
  header_expect("ACT_W_CRC", A_ACT_W_CRC);
  header_expect("ACT_W_SET_ID", A_ACT_W_SET_ID);
  header_expect("SH_W1(0)", A_SH_W1);
  header_expect("SH_W1(511)", A_SH_W1 + 4 * 511);
  header_expect("ACT_W1(0)", A_ACT_W1);
  header_expect("ACT_W1(511)", A_ACT_W1 + 4 * 511);
  header_expect("SH_W2(0)", A_SH_W2);
  header_expect("SH_W2(127)", A_SH_W2 + 4 * 127);
  header_expect("ACT_W2(0)", A_ACT_W2);
  header_expect("ACT_W2(127)", A_ACT_W2 + 4 * 127);
  header_expect("W1_WORDS", W1_WORDS);
  header_expect("W2_WORDS", W2_WORDS);
  header_expect("W_SHIFT_WORDS", SHIFT_WORDS);
  header_expect("SET_WORDS", SET_WORDS);
  header_expect("W1_WORD(0,0)", 0);
  header_expect("W1_WORD(31,63)", 511);
  header_expect("W2_WORD(0,0)", 0);
  header_expect("W2_WORD(15,31)", 127);
  header_expect("SHIFT_S1(0)", SHIFT_S1);
  header_expect("SHIFT_S1(31)", SHIFT_S1 + 31);
  header_expect("SHIFT_S2(0)", SHIFT_S2);
  header_expect("SHIFT_S2(15)", SHIFT_S2 + 15);
  header_expect("SHIFT_S3(0)", SHIFT_S3);
  header_expect("SHIFT_S3(31)", SHIFT_S3 + 31);
  header_expect("SHIFT_T", SHIFT_T);
  header_expect("NUM_SHIFTS", NUM_SHIFTS);
  header_expect("W_SHIFT_WORD(0)", 0);
  header_expect("W_SHIFT_WORD(80)", 10);
  header_expect("COUNTER(0)", A_COUNTER);
  header_expect("COUNTER(30)", A_COUNTER + 4 * 30);
  header_expect("COUNTER(31)", A_COUNTER + 4 * 31);
  header_expect("LOG_WORD0(0)", A_LOG);
  header_expect("LOG_WORD0(15)", A_LOG + 8 * 15);
  header_expect("LOG_WORD1(0)", A_LOG + 4);
  header_expect("LOG_WORD1(15)", A_LOG + 8 * 15 + 4);
  header_expect("LOG_ENTRIES", LOG_ENTRIES);

  // fields
  header_expect("ID_VALUE", 32'h5041_4145);
  header_expect("VERSION_LATENT", 32'h1);
  header_expect("VERSION_RAD_HARD", 32'h2);
  header_expect("VERSION_MAJOR_SHIFT", 16);
  header_expect("CTRL_WDOG_RESTART_EN", 32'h1);
  header_expect("COMMAND_RESTART", 32'h1);
  header_expect("COMMAND_SWAP", 32'h2);
  header_expect("STATUS_ACTIVE_BANK", 32'h1);
  header_expect("STATUS_FRAME_OPEN", 32'h2);
  header_expect("STATUS_RESTART_BUSY", 32'h4);
  header_expect("STATUS_SWAP_PENDING", 32'h8);
  header_expect("STATUS_BANK0_ERROR", 32'h10);
  header_expect("STATUS_BANK1_ERROR", 32'h20);
  header_expect("STATUS_OCCUPANCY", 32'hFFF);
  header_expect("BANK_COUNT_BANK0", 32'hF);
  header_expect("BANK_COUNT_BANK1", 32'hF);
  header_expect("ROI(24,16)", (32'd16 << 16) | 32'd24);
  header_expect("RC_PAIR(1024,1280)", 32'h0500_0400);
  header_expect("IRQ_INPUT_ERROR", 32'(1) << IRQ_INPUT_ERROR);
  header_expect("IRQ_MEM_UNCORRECTABLE", 32'(1) << IRQ_MEM_UNCORRECTABLE);
  header_expect("IRQ_WATCHDOG", 32'(1) << IRQ_WATCHDOG);
  header_expect("IRQ_DEGRADED", 32'(1) << IRQ_DEGRADED);
  header_expect("IRQ_LOG_OVERFLOW", 32'(1) << IRQ_LOG_OVERFLOW);
  header_expect("IRQ_RESTART_DONE", 32'(1) << IRQ_RESTART_DONE);
  header_expect("IRQ_SEU_CORRECTED", 32'(1) << IRQ_SEU_CORRECTED);
  header_expect("IRQ_NORM_FLAG", 32'(1) << IRQ_NORM_FLAG);
  header_expect("IRQ_ALL", 32'hFF);
  header_expect("IRQ_MASK_RESET", 32'h7);
  header_expect("W_CRC_RESET", 32'h7777_78F5);
  header_expect("W_NORM_LIMITS_RESET", 32'h0);
  header_expect("NORM_LIMITS(200,3)", 32'h0003_00C8);
  header_expect("NORM_LIMITS_MASK", 32'h07FF_0FFF);
  header_expect("NORM_BLOCK_LIMIT", 32'hFFF);
  header_expect("NORM_FRAME_LIMIT", 32'h7FF);
  header_expect("NORM_SNAP_C", 32'h7FF);
  header_expect("NORM_SNAP_S", 32'h3F_FFFF);
  header_expect("NORM_SNAP_FLAG", 32'h0001_0000);
  header_expect("NORM_SNAP_VALID", 32'h8000_0000);
  header_expect("EOF_NOT_MEASURED", 32'h0008_0000);
  header_expect("EOF_NORM_FLAG", 32'h0004_0000);
  header_expect("LOG_CODE", 32'hFF);
  header_expect("LOG_DETAIL", 32'hFF_FFFF);
  header_expect("LOG_COUNT", 32'h1F);
  header_expect("LOG_OVERFLOW", 32'h100);
  header_expect("LOG_BLOCK_ROW", 32'h1F);
  header_expect("LOG_BLOCK_COL", 32'h1F);
  header_expect("LOG_LINES", 32'hFF);
  header_expect("LOG_SLICE_ENC", 32'h400);
  header_expect("LOG_SLICE_DEC", 32'h800);
  header_expect("LOG_CLEAR_ALL", 32'h1);
  header_expect("COUNTER_CLEAR_ALL", 32'h1);
  header_expect("IDLE_TIMEOUT_MASK", 32'h00FF_FFFF);
  header_expect("FLUSH_TIMEOUT_MASK", 32'h0000_FFFF);
  header_expect("WDOG_LIMIT_MASK", 32'h00FF_FFFF);
  header_expect("WDOG_LIMIT_MIN", 1200);
  header_expect("CODING_E", 32'h3);
  header_expect("W_SHIFT(0x87654321,2)", 32'h3);
  header_expect("W_SHIFT(0x87654321,15)", 32'h8);
  header_expect("W_SET_ID_MASK", 32'hFF);

  // counters and log codes
  for (int n = 0; n < NUM_COUNTERS; n++) header_expect({"CNT_", COUNTER_NAMES[n]}, n);
  header_expect("NUM_COUNTERS", NUM_COUNTERS);
  log_names = '{"ROW_CRC", "ROW_LENGTH", "ROW_INDEX", "TRUNCATED", "FRAME_GAP", "TRAILER_MISMATCH",
                "LB_UNCORRECTABLE", "REF_UNCORRECTABLE", "OB_UNCORRECTABLE", "WATCHDOG", "RESTART",
                "REG_PARITY", "CF_UNCORRECTABLE", "SLICE_PARITY"};
  log_codes = '{LOG_ROW_CRC, LOG_ROW_LENGTH, LOG_ROW_INDEX, LOG_TRUNCATED, LOG_FRAME_GAP,
                LOG_TRAILER_MISMATCH, LOG_LB_UNCORR, LOG_REF_UNCORR, LOG_OB_UNCORR, LOG_WATCHDOG,
                LOG_RESTART, LOG_REG_PARITY, LOG_CF_UNCORR, LOG_SLICE_PARITY};
  foreach (log_names[i]) header_expect({"LOG_", log_names[i]}, log_codes[i]);
endfunction

// ----------------------------------------------------------------------------
// registers
// ----------------------------------------------------------------------------
task automatic test_registers();
  reg_desc_t table_rows[$];
  bit [31:0] value;
  bit [31:0] pattern;
  bit [31:0] expected;
  wset_t     words;
  wset_t     shadow_words;
  addr_t     unmapped[$];
  bit        err;

  reset_dut();
  wait_cycles(1400);

  // reset values
  register_table(LATENT, RAD_HARD, table_rows);
  header_check(table_rows);
  foreach (table_rows[i]) reg_check(table_rows[i].addr, table_rows[i].reset, table_rows[i].name);
  for (int n = 0; n < NUM_COUNTERS; n++) begin
    if (n inside {C_IDLE_WORDS, C_IN_STALL_CYCLES, C_OUT_STALL_CYCLES}) live_counter_check(n);
    else counter_check(n, 0);
  end
  for (int n = 0; n < 2 * LOG_ENTRIES; n++) reg_check(A_LOG + addr_t'(4 * n), 32'h0, $sformatf("LOG word %0d", n));
  default_set(words);
  bank_check(words, 1'b0, "after reset");
  bank_check(words, 1'b1, "after reset");
  reg_check(A_SH_W_CRC, readable_crc(words), "SH_W_CRC of the default set");
  reg_check(A_ACT_W_CRC, readable_crc(words), "ACT_W_CRC of the default set");
  if (LATENT) check_value("CRC of the default set", set_crc(words), 32'h7777_78F5);

  // paddr[1:0] ignored
  for (int low = 1; low < 4; low++) reg_check(A_ID | addr_t'(low), 32'h5041_4145, "ID at an unaligned address");
  for (int low = 1; low < 4; low++)
    reg_check(A_ACT_W2 + addr_t'(4 * 127 + low), readable_word(words, IDX_SHIFT - 1), "ACT_W2[127] at an unaligned address");

  // read-only registers refuse writes
  foreach (table_rows[i]) begin
    if (table_rows[i].access != ACC_RO) continue;
    reg_write(table_rows[i].addr, ~table_rows[i].reset, 1'b1);
    reg_check(table_rows[i].addr, table_rows[i].reset, {table_rows[i].name, " after a refused write"});
  end
  reg_write(A_SH_W_CRC, 32'h0, 1'b1);
  reg_write(A_ACT_W_CRC, 32'h0, 1'b1);
  reg_write(A_COUNTER + addr_t'(4 * C_ROW_CRC_ERRORS), 32'h5, 1'b1);
  counter_check(C_ROW_CRC_ERRORS, 0);
  reg_write(A_COUNTER + addr_t'(4 * C_SLICE_PARITY), 32'h5, 1'b1);
  counter_check(C_SLICE_PARITY, 0);
  reg_write(A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES), 32'h5, 1'b1);
  counter_check(C_NORM_FLAGGED_FRAMES, 0);
  reg_write(A_LOG + addr_t'(8), 32'h1234, 1'b1);
  reg_check(A_LOG + addr_t'(8), 32'h0, "LOG word 2 after a refused write");
  reg_write(set_word_addr(4, 1'b1), 32'h0102_0304, 1'b1);
  reg_check(set_word_addr(4, 1'b1), readable_word(words, 4), "ACT_W1[4] after a refused write");
  reg_write(set_word_addr(511, 1'b1), 32'h0102_0304, 1'b1);
  reg_check(set_word_addr(511, 1'b1), readable_word(words, 511), "ACT_W1[511] after a refused write");
  reg_write(set_word_addr(IDX_W2, 1'b1), 32'h0102_0304, 1'b1);
  reg_check(set_word_addr(IDX_W2, 1'b1), readable_word(words, IDX_W2), "ACT_W2[0] after a refused write");
  reg_write(set_word_addr(IDX_SHIFT - 1, 1'b1), 32'h0102_0304, 1'b1);
  reg_check(set_word_addr(IDX_SHIFT - 1, 1'b1), readable_word(words, IDX_SHIFT - 1), "ACT_W2[127] after a refused write");
  reg_write(A_ACT_W_NORM_LIMITS, 32'h07FF_0FFF, 1'b1);
  reg_check(A_ACT_W_NORM_LIMITS, 32'h0, "ACT_W_NORM_LIMITS after a refused write");

  // read-write registers: fields, byte strobes, restore
  foreach (table_rows[i]) begin
    if (table_rows[i].access != ACC_RW || table_rows[i].addr == A_SH_ROI) continue;
    expected = write_ignored(table_rows[i].addr) ? 32'h0 : table_rows[i].fields;
    reg_write(table_rows[i].addr, 32'hFFFF_FFFF);
    reg_check(table_rows[i].addr, expected, {table_rows[i].name, " after writing all ones"});
    pattern  = 32'hA5C3_3C5A;
    reg_write(table_rows[i].addr, 32'h0);
    reg_write(table_rows[i].addr, pattern, 1'b0, 4'b0101);
    expected = write_ignored(table_rows[i].addr) ? 32'h0 :
               (pattern & 32'h00FF_00FF & table_rows[i].fields);
    reg_check(table_rows[i].addr, expected, {table_rows[i].name, " after a write with strobes 0101"});
    reg_write(table_rows[i].addr, table_rows[i].reset);
    reg_check(table_rows[i].addr, table_rows[i].reset, {table_rows[i].name, " restored"});
  end

  // SH_ROI accepts multiples of 8 from 8 to 256 only
  reg_write(A_SH_ROI, (32'd16 << 16) | 32'd24);
  reg_check(A_SH_ROI, (32'd16 << 16) | 32'd24, "SH_ROI 24 x 16");
  begin
    int bad_width[6]  = '{0, 264, 12, 24, 24, 24};
    int bad_height[6] = '{16, 16, 16, 0, 264, 20};
    for (int n = 0; n < 6; n++) begin
      reg_write(A_SH_ROI, (32'(bad_height[n]) << 16) | 32'(bad_width[n]), 1'b1);
      reg_check(A_SH_ROI, (32'd16 << 16) | 32'd24,
                $sformatf("SH_ROI after refused %0d x %0d", bad_width[n], bad_height[n]));
    end
  end
  reg_write(A_SH_ROI, (32'd256 << 16) | 32'd256);
  reg_check(A_SH_ROI, 32'h0100_0100, "SH_ROI 256 x 256");

  // unmapped addresses, among them the weight window of the 4 KB map and
  // the quarter above ACT_W2
  unmapped = '{13'h0024, 13'h003C, 13'h0058, 13'h005C, 13'h0078, 13'h00FC, 13'h0138, 13'h013C,
               13'h0178, 13'h017C, 13'h0188, 13'h018C, 13'h019C, 13'h01A0, 13'h01FC, 13'h0284,
               13'h02FC, 13'h0388, 13'h03FC, 13'h0400, 13'h0404, 13'h05A8, 13'h07FC, 13'h1C00,
               13'h1C04, 13'h1E00, 13'h1FFC};
  foreach (unmapped[i]) begin
    check(!is_mapped(unmapped[i]), $sformatf("address %04h listed as unmapped is in the map", unmapped[i]));
    u_apb.read(unmapped[i], value, err);
    check(err == 1'b1, $sformatf("read of unmapped %04h returned no pslverr", unmapped[i]));
    check(value == 32'h0, $sformatf("read of unmapped %04h returned %08h", unmapped[i], value));
    reg_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
  end
  foreach (table_rows[i]) reg_check(table_rows[i].addr, table_rows[i].reset,
                                    {table_rows[i].name, " after writes to unmapped addresses"});
  bank_check(words, 1'b0, "after writes to unmapped addresses");
  bank_check(words, 1'b1, "after writes to unmapped addresses");

  // shadow weights and their CRC
  words[0]              = 32'h7F80_0102;
  words[77]             = 32'hDEAD_BEEF;
  words[511]            = 32'h0000_0001;
  words[IDX_W2]         = 32'h8001_7F02;
  words[IDX_W2 + 127]   = 32'h0403_0201;
  words[IDX_SHIFT + 1]  = 32'h1234_5678;
  words[IDX_SHIFT + 10] = 32'h0000_0007;
  words[IDX_SET_ID]     = 32'h0000_00A7;
  words[IDX_NORM_LIMITS] = 32'h0123_0456;
  foreach (words[n]) begin
    if (n inside {0, 77, 511, IDX_W2, IDX_W2 + 127, IDX_SHIFT + 1, IDX_SHIFT + 10, IDX_SET_ID})
      reg_write(set_word_addr(n), words[n]);
  end
  // bits 31:27 and 15:12 of the limits word read 0 and ignore writes
  reg_write(A_SH_W_NORM_LIMITS, 32'hF923_F456);
  model_set(words);
  wait_cycles(1400);
  reg_check(set_word_addr(77), readable_word(words, 77), "SH_W1[77]");
  reg_check(set_word_addr(IDX_W2), readable_word(words, IDX_W2), "SH_W2[0]");
  reg_check(A_SH_W_NORM_LIMITS, readable_word(words, IDX_NORM_LIMITS), "SH_W_NORM_LIMITS");
  reg_write(A_SH_W_NORM_LIMITS, 32'h0000_0000, 1'b0, 4'b0000);
  reg_check(A_SH_W_NORM_LIMITS, readable_word(words, IDX_NORM_LIMITS), "SH_W_NORM_LIMITS after a write without strobes");
  reg_check(A_SH_W_SET_ID, 32'h0000_00A7, "SH_W_SET_ID");
  reg_check(A_SH_W_CRC, readable_crc(words), "SH_W_CRC after shadow writes");
  shadow_words = words;
  default_set(words);
  reg_check(A_ACT_W_CRC, readable_crc(words), "ACT_W_CRC after shadow writes");
  reg_check(A_ACT_W_NORM_LIMITS, 32'h0, "ACT_W_NORM_LIMITS after shadow writes");

  // write-one-to-set with nothing to do, and without the strobe of its byte
  reg_write(A_COMMAND, 32'h0);
  reg_check(A_COMMAND, 32'h0, "COMMAND after writing 0");
  reg_write(A_COMMAND, 32'h3, 1'b0, 4'b1110);
  reg_check(A_COMMAND, 32'h0, "COMMAND after writing RESTART and SWAP without the strobe of byte 0");
  reg_check(A_STATUS, 32'h0, "STATUS after writing COMMAND without the strobe of byte 0", 32'hF);
  counter_check(C_RESTARTS, 0);
  clear_counters();
  reg_check(A_COUNTER_CLEAR, 32'h0, "COUNTER_CLEAR");
  reg_write(A_LOG_CLEAR, 32'h1);
  reg_check(A_LOG_CLEAR, 32'h0, "LOG_CLEAR");
  reg_write(A_IRQ_STATUS, 32'hFF);
  irq_status_check(8'h00);

  // swap: the shadow set is complete before the request, a second request
  // adds nothing, and every shadow write is refused until a header takes it
  reg_write(A_SH_ROI, (32'd32 << 16) | 32'd64);
  reg_write(A_SH_CODING, 32'h0000_0002);
  reg_check(A_SH_CODING, LATENT ? 32'h2 : 32'h0, "SH_CODING after writing E = 2");
  reg_write(A_SH_RC_T7, 32'h0000_0123);
  reg_write(A_COMMAND, 32'h2);
  reg_check(A_COMMAND, 32'h2, "COMMAND.SWAP pending");
  reg_check(A_STATUS, 32'h8, "STATUS with a swap pending");
  reg_write(A_COMMAND, 32'h2);

  // both ends of every shadow range, and a register outside them
  reg_write(A_SH_ROI, (32'd64 << 16) | 32'd128, 1'b1);
  reg_write(A_SH_RC_T7, 32'h0000_0456, 1'b1);
  reg_write(A_SH_W_SHIFT, 32'h1111_1111, 1'b1);
  reg_write(A_SH_W_SHIFT + addr_t'(40), 32'h0000_0003, 1'b1);
  reg_write(A_SH_W_SET_ID, 32'h0000_00B3, 1'b1);
  reg_write(set_word_addr(0), 32'h0102_0304, 1'b1);
  reg_write(set_word_addr(77), 32'h0506_0708, 1'b1, 4'b0010);
  reg_write(set_word_addr(511), 32'h0000_0000, 1'b1);
  reg_write(set_word_addr(IDX_W2), 32'h0000_0000, 1'b1);
  reg_write(set_word_addr(IDX_W2 + 127), 32'h1111_1111, 1'b1, 4'b1000);
  reg_write(A_SH_W_NORM_LIMITS, 32'h0000_0000, 1'b1);
  reg_write(A_SH_W_NORM_LIMITS, 32'h0000_0000, 1'b1, 4'b0000);
  reg_write(A_IRQ_MASK, 32'h0000_0007);
  reg_check(A_SH_ROI, (32'd32 << 16) | 32'd64, "SH_ROI after a write refused with the swap pending");
  reg_check(A_SH_RC_T7, 32'h0000_0123, "SH_RC_T7 after a write refused with the swap pending");
  foreach (shadow_words[n]) begin
    if (n inside {0, 77, 511, IDX_W2, IDX_W2 + 127, IDX_SHIFT, IDX_SHIFT + 10, IDX_SET_ID, IDX_NORM_LIMITS})
      reg_check(set_word_addr(n), readable_word(shadow_words, n),
                {set_word_name(n), " after a write refused with the swap pending"});
  end
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, readable_crc(shadow_words), "SH_W_CRC after writes refused with the swap pending");
  reg_check(A_COMMAND, 32'h2, "COMMAND.SWAP still pending");

  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 32));
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 1, 64, 32));
  drain(2);
  reg_check(A_COMMAND, 32'h0, "COMMAND after the swap");
  reg_check(A_STATUS, 32'h1, "STATUS with bank 1 active");
  reg_check(A_ACT_ROI, (32'd32 << 16) | 32'd64, "ACT_ROI after the swap");
  reg_check(A_ACT_RC_T7, 32'h0000_0123, "ACT_RC_T7 after the swap");
  reg_check(A_ACT_CODING, LATENT ? 32'h2 : 32'h0, "ACT_CODING after the swap");
  reg_check(A_ACT_W_SHIFT + addr_t'(40), LATENT ? 32'h0000_0007 : 32'h0, "ACT_W_SHIFT[10] after the swap");
  reg_check(A_SH_RC_T7, 32'h0000_0123, "SH_RC_T7 after the swap copied it");
  reg_check(A_ACT_W_SET_ID, 32'hA7, "ACT_W_SET_ID after the swap");
  reg_check(A_ACT_W_SHIFT, readable_word(shadow_words, IDX_SHIFT), "ACT_W_SHIFT[0] after the swap");
  reg_check(A_ACT_W_SHIFT + addr_t'(4), LATENT ? 32'h1234_5678 : 32'h0, "ACT_W_SHIFT[1] after the swap");
  reg_check(A_ACT_W_NORM_LIMITS, LATENT ? 32'h0123_0456 : 32'h0, "ACT_W_NORM_LIMITS after the swap");
  bank_check(shadow_words, 1'b1, "after the swap");
  bank_check(words, 1'b0, "after the swap");
  reg_check(A_ACT_W_CRC, readable_crc(shadow_words), "ACT_W_CRC after the swap");
  reg_check(A_SH_W_SET_ID, 32'h0, "SH_W_SET_ID after the swap");
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the frames");
  counter_check(C_FRAMES_IN, 2);

  // the swap has been taken, so shadow writes are accepted again
  reg_write(A_SH_RC_T7, 32'h0000_0456);
  reg_check(A_SH_RC_T7, 32'h0000_0456, "SH_RC_T7 written after the swap");
  reg_write(A_SH_W_SET_ID, 32'h0000_00B3);
  reg_check(A_SH_W_SET_ID, 32'h0000_00B3, "SH_W_SET_ID written after the swap");
  reg_write(set_word_addr(77), 32'h0506_0708, 1'b0, 4'b0010);
  reg_check(set_word_addr(77), LATENT ? ((words[77] & 32'hFFFF_00FF) | 32'h0000_0700) : 32'h0,
            "SH_W1[77] written after the swap with strobes 0010");
  reg_write(set_word_addr(IDX_W2 + 64), 32'h0506_0708, 1'b0, 4'b1000);
  reg_check(set_word_addr(IDX_W2 + 64), LATENT ? ((words[IDX_W2 + 64] & 32'h00FF_FFFF) | 32'h0500_0000) : 32'h0,
            "SH_W2[64] written after the swap with strobes 1000");
  reg_write(A_SH_W_NORM_LIMITS, 32'h0506_0708, 1'b0, 4'b0100);
  reg_check(A_SH_W_NORM_LIMITS, LATENT ? 32'h0006_0000 : 32'h0, "SH_W_NORM_LIMITS written after the swap with strobes 0100");

  // restart with nothing in flight completes at once
  reg_write(A_COMMAND, 32'h1);
  wait_cycles(20);
  reg_check(A_COMMAND, 32'h0, "COMMAND after an idle restart");
  counter_check(C_RESTARTS, 1);
  log_count_check(1);
  log_check(0, LOG_RESTART, 0, 1);
  irq_status_check(7'h20);
  check_frames_decoded(2);
endtask

// ----------------------------------------------------------------------------
// swap_lock
// ----------------------------------------------------------------------------
// The swap request lands in the cycle of frame 1's trailer with the link
// held. Shadow writes are refused while it is pending, up to and including
// the cycle in which frame 2's header takes it. Frame 1 then holds bank 1,
// now the shadow bank, which refuses writes until frame 1 has ended. The run
// is made twice from reset, the second time with an upset in one copy of two
// registers of the new shadow set, and both runs must send the same packets.
task automatic swap_lock_run(input bit upset, output int unsigned stream[$]);
  frame_c    f;
  bit        err;
  bit [31:0] value;
  wset_t     words;
  bit [31:0] shadow_crc;
  longint    write_edge;
  longint    beat_edge;
  longint    corrections;
  longint    corrections_later;
  int        polls;
  int        crc_misses;

  setup(64, 64);
  u_sink.recorded.delete();
  u_sink.record = 1'b1;
  shadow_upsets = 0;
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  drain(1);
  reg_check(A_STATUS, 32'h1, "STATUS.active bank after the first swap", 32'h1);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT with no frame in flight");

  // new shadow set in bank 0
  default_set(words);
  words[UPSET_WEIGHT_WORD] = 32'h1122_3344;
  words[IDX_SET_ID]        = 32'h5A;
  reg_write(set_word_addr(UPSET_WEIGHT_WORD), words[UPSET_WEIGHT_WORD]);
  reg_write(A_SH_W_SET_ID, 32'h5A);
  model_set(words);
  shadow_crc = set_crc(words);
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, shadow_crc, "SH_W_CRC of the new shadow set");

  // upset in one copy, then the same reads in both runs to keep their timing
  if (upset) begin
    if (!RAD_HARD) fail("the register upset needs the RAD_HARD=1 build");
    shadow_upset_bank = 0;
    -> shadow_upset;
  end
  reg_check(A_SH_W_SET_ID, 32'h5A, "SH_W_SET_ID after the upset window");
  reg_check(set_word_addr(UPSET_WEIGHT_WORD), words[UPSET_WEIGHT_WORD],
            {set_word_name(UPSET_WEIGHT_WORD), " after the upset window"});

  // 700 reads span more than one CRC pass of 1,400 cycles
  crc_misses = 0;
  for (int n = 0; n < 700; n++) begin
    reg_read(A_SH_W_CRC, value);
    if (value != shadow_crc) begin
      if (crc_misses == 0) fail($sformatf("SH_W_CRC reads %08h in read %0d after the upset window, expected %08h",
                                          value, n, shadow_crc));
      crc_misses++;
    end
  end
  read_counter(C_TMR_CORRECTIONS, corrections);
  wait_cycles(100);
  read_counter(C_TMR_CORRECTIONS, corrections_later);
  if (upset) begin
    $display("TMR_CORRECTIONS %0d after the upset", corrections);
    check_value("upsets deposited", shadow_upsets, 1);
    check(corrections >= 1, "TMR_CORRECTIONS did not count the upset");
    check_value("TMR_CORRECTIONS 100 cycles later, with the copy rewritten", corrections_later, corrections);
    irq_status_check(7'h40);
  end else begin
    check_value("TMR_CORRECTIONS without an upset", corrections, 0);
    check_value("TMR_CORRECTIONS 100 cycles later without an upset", corrections_later, 0);
    irq_status_check(7'h00);
  end

  // swap request in the trailer's cycle
  u_sink.mode = READY_HOLD;
  f = workload_frame(PM_WL_BEAMLINE, 1, 64, 64);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 63);
  fork
    begin
      u_apb.write(A_COMMAND, 32'h2, err);
      write_edge = u_apb.done_cycle;
    end
    begin
      next_cycle();
      u_source.send_trailer(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
  check(!err, "COMMAND.SWAP write returned pslverr");
  check_value("cycle of the trailer against the swap request", beat_edge, write_edge);

  // every shadow range refuses writes while the swap is pending
  reg_write(A_SH_W_SET_ID, 32'h66, 1'b1);
  reg_write(set_word_addr(9), 32'hCAFE_F00D, 1'b1);
  reg_write(set_word_addr(IDX_W2 + 9), 32'hCAFE_F00D, 1'b1);
  reg_write(A_SH_W_SHIFT + addr_t'(4 * 5), 32'h0000_0001, 1'b1);
  reg_write(A_SH_RC_T7, 32'h0000_0456, 1'b1);
  reg_write(A_SH_W_NORM_LIMITS, 32'h0001_0001, 1'b1);
  reg_check(A_COMMAND, 32'h2, "COMMAND.SWAP pending after the trailer");
  reg_check(A_SH_W_SET_ID, 32'h5A, "SH_W_SET_ID after a write refused with the swap pending");
  reg_check(set_word_addr(9), words[9], "SH_W1[9] after a write refused with the swap pending");
  reg_check(set_word_addr(IDX_W2 + 9), words[IDX_W2 + 9], "SH_W2[9] after a write refused with the swap pending");
  reg_check(A_SH_W_SHIFT + addr_t'(4 * 5), words[IDX_SHIFT + 5],
            "SH_W_SHIFT[5] after a write refused with the swap pending");
  reg_check(A_SH_RC_T7, 32'h0000_07D0, "SH_RC_T7 after a write refused with the swap pending");
  reg_check(A_SH_W_NORM_LIMITS, 32'h0, "SH_W_NORM_LIMITS after a write refused with the swap pending");

  // header takes the swap in the cycle of a shadow write, which is refused
  f = workload_frame(PM_WL_BEAMLINE, 2, 64, 64);
  fork
    begin
      u_apb.write(A_SH_W_SET_ID, 32'h77, err);
      write_edge = u_apb.done_cycle;
    end
    begin
      next_cycle();
      u_source.send_header(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
  check(err, "shadow write in the cycle the header took the swap returned no pslverr");
  check_value("cycle of the header against the shadow write", beat_edge, write_edge);
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP after frame 2's header");

  // bank 1 holds frame 1 and is now the shadow bank
  reg_read(A_BANK_COUNT, value);
  $display("BANK_COUNT %08h after frame 2's header", value);
  check(value[11:8] != 4'h0, "BANK_COUNT shows no frame on bank 1 while frame 1 is coded");
  check(value[3:0] != 4'h0, "BANK_COUNT shows no frame on bank 0 after frame 2's header");
  reg_write(set_word_addr(9), 32'hCAFE_F00D, 1'b1);
  reg_write(set_word_addr(IDX_W2 + 127), 32'hCAFE_F00D, 1'b1);
  reg_write(A_SH_W_SHIFT + addr_t'(4 * 10), 32'h0000_0001, 1'b1);
  reg_write(A_SH_W_SET_ID, 32'h33, 1'b1);
  reg_write(A_SH_W_NORM_LIMITS, 32'h0001_0001, 1'b1);
  reg_check(A_SH_W_SET_ID, 32'h0, "SH_W_SET_ID after a refused write");
  reg_check(A_SH_W_NORM_LIMITS, 32'h0, "SH_W_NORM_LIMITS of bank 1 after a refused write");
  reg_check(set_word_addr(9), words[9], "SH_W1[9] of bank 1 after a refused write");
  reg_check(set_word_addr(IDX_W2 + 127), words[IDX_W2 + 127], "SH_W2[127] of bank 1 after a refused write");
  reg_check(A_SH_W_SHIFT + addr_t'(4 * 10), words[IDX_SHIFT + 10], "SH_W_SHIFT[10] of bank 1 after a refused write");
  reg_check(A_ACT_W_SET_ID, 32'h5A, "ACT_W_SET_ID after the swap");
  reg_check(A_ACT_RC_T7, 32'h0000_07D0, "ACT_RC_T7 after the swap");
  reg_check(A_STATUS, 32'h0, "STATUS.active bank after the second swap", 32'h9);

  // shadow configuration is not under the bank lock
  reg_write(A_SH_RC_T7, 32'h0000_0456);
  reg_check(A_SH_RC_T7, 32'h0000_0456, "SH_RC_T7 written after the swap was taken");

  // release the link and let frame 1 end
  u_sink.mode = READY_ALWAYS;
  polls = 0;
  do begin
    reg_read(A_BANK_COUNT, value);
    polls++;
  end while (value[11:8] != 4'h0 && polls < 2000);
  check(value[11:8] == 4'h0, "bank 1 count does not return to 0");
  reg_write(A_SH_W_SET_ID, 32'h33);
  reg_check(A_SH_W_SET_ID, 32'h33, "SH_W_SET_ID written after frame 1 ended");

  u_source.send_rows(f, 0, 63);
  u_source.send_trailer(f);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 3, 64, 64));
  drain(4);
  report_stats();
  check_clean_run(4);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the run");
  reg_check(A_ACT_W_CRC, shadow_crc, "ACT_W_CRC of the new active set");
  if (upset) begin
    counter_check(C_TMR_CORRECTIONS, corrections);
    error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
    irq_status_check(7'h40);
  end else begin
    error_counters_zero();
    irq_status_check(7'h00);
  end
  u_sink.record = 1'b0;
  stream = u_sink.recorded;
endtask

task automatic test_swap_lock();
  int unsigned clean[$];
  int unsigned upset[$];
  swap_lock_run(1'b0, clean);

  // the next reset starts the model afresh, so its findings are taken now
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches in the run without the upset", pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end

  swap_lock_run(1'b1, upset);
  check(clean.size() > 0, "no packet words were recorded");
  check_value("packet words with the upset against without", upset.size(), clean.size());
  foreach (clean[i]) begin
    if (i >= upset.size()) break;
    if (upset[i] != clean[i]) begin
      fail($sformatf("packet word %0d is %08h with the upset, %08h without", i, upset[i], clean[i]));
      break;
    end
  end
endtask

// ----------------------------------------------------------------------------
// bank_count_empty_frame
// ----------------------------------------------------------------------------
// A header with no rows ends by the idle timeout. Its bank count must return
// to 0, so the bank accepts shadow writes once a swap makes it the shadow.
task automatic test_bank_count_empty_frame();
  frame_c f;
  setup(64, 64, 64, 500);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  drain(1);

  f = workload_frame(PM_WL_BEAMLINE, 1, 64, 64);
  u_source.send_header(f);
  u_source.idle(100);
  reg_check(A_BANK_COUNT, 32'h0000_0100, "BANK_COUNT with the empty frame open");
  u_source.idle(1000);
  check_value("idle timeouts seen by the testbench", timeouts_seen, 1);
  drain(2);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the empty frame");

  reg_write(A_COMMAND, 32'h2);
  f = workload_frame(PM_WL_BEAMLINE, 2, 64, 64);
  u_source.send_header(f);
  reg_check(A_STATUS, 32'h0, "STATUS.active bank after the swap", 32'h1);
  reg_write(A_SH_W_SET_ID, 32'h42);
  reg_check(A_SH_W_SET_ID, 32'h42, "SH_W_SET_ID of the bank the empty frame used");
  u_source.send_rows(f, 0, 63);
  u_source.send_trailer(f);
  drain(3);
  report_stats();
  check_clean_run(3);
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the run");
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_MISSING_SLICES, 8);
  error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_SLICES));
  log_count_check(1);
  log_check(0, LOG_TRUNCATED, 0 | (TRUNC_IDLE << 9), 1);
endtask

// ----------------------------------------------------------------------------
// counters_irq
// ----------------------------------------------------------------------------
task automatic test_counters_irq();
  frame_c f;
  setup(64, 64);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 60;

  // beats before the first header
  u_source.send_beat(0, {8{16'h0011}});
  u_source.send_beat(2, 128'h0);
  u_source.send_beat(3, 128'h0);

  // frame 0: five containers above 4,095
  f = workload_frame(PM_WL_BEAMLINE, 0, 64, 64);
  f.pixel_override[0]  = 16'h1000;
  f.pixel_override[1]  = 16'hFFFF;
  f.pixel_override[2]  = 16'h8000;
  f.pixel_override[9]  = 16'h0FFF;
  f.pixel_override[10] = 5000;
  f.pixel_override[63] = 4097;
  u_source.send_frame(f);

  // frame 1: bad CRC in row 5
  f = workload_frame(PM_WL_BEAMLINE, 1, 64, 64);
  f.row_fault[5] = ROW_BAD_CRC;
  u_source.send_frame(f);

  // frame 3 after frame 1: gap
  next_number++;
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 2, 64, 64));

  // frame 4: trailer number 99
  f = workload_frame(PM_WL_BEAMLINE, 3, 64, 64);
  f.trailer_number = 99;
  u_source.send_frame(f);

  // frame 5: a row past the ROI
  f = workload_frame(PM_WL_BEAMLINE, 4, 64, 64);
  f.extra_rows = 1;
  u_source.send_frame(f);

  // frame 6: trailer after row 59
  f = workload_frame(PM_WL_BEAMLINE, 5, 64, 64);
  f.rows = 60;
  u_source.send_frame(f);
  drain(6);
  u_sink.mode = READY_HOLD;
  wait_cycles(50);

  counter_check(C_ROW_CRC_ERRORS, 1);
  counter_check(C_ROW_LENGTH_ERRORS, 0);
  counter_check(C_ROW_INDEX_ERRORS, 0);
  counter_check(C_MISSING_ROWS, 4);
  counter_check(C_FRAME_GAPS, 1);
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_TRAILER_MISMATCHES, 1);
  counter_check(C_DROPPED_BEATS, 3 + 9);
  counter_check(C_SATURATED_PIXELS, 5);
  counter_check(C_FRAMES_IN, 6);
  counter_check(C_FRAMES_OUT, 6);
  counter_check(C_MISSING_SLICES, 0);
  counter_check(C_DEGRADED_SLICES, model_stat(PM_STAT_DEGRADED));
  counter_check(C_SUBSTITUTED_BLOCKS, 0);
  counter_check(C_PACKETS, u_sink.packets);
  live_counter_check(C_IDLE_WORDS);
  live_counter_check(C_IN_STALL_CYCLES);
  live_counter_check(C_OUT_STALL_CYCLES);
  counter_check(C_RESTARTS, 0);
  counter_check(C_WATCHDOG_EXPIRIES, 0);
  check_value("frames decoded", pm_frames_decoded(), 6);

  log_count_check(4);
  log_check(0, LOG_ROW_CRC, 5, 1);
  log_check(1, LOG_FRAME_GAP, 3, 3);
  log_check(2, LOG_TRAILER_MISMATCH, 99, 4);
  log_check(3, LOG_TRUNCATED, 60 | (TRUNC_TRAILER << 9), 6);

  // alarm, W1C and mask
  irq_status_check(7'h01);
  check(irq === 1'b1, "irq low with INPUT_ERROR set and enabled");
  reg_write(A_IRQ_STATUS, 32'h0);
  irq_status_check(7'h01);
  reg_write(A_IRQ_STATUS, 32'h1);
  irq_status_check(7'h00);
  wait_cycles(2);
  check(irq === 1'b0, "irq high after IRQ_STATUS was cleared");
  reg_write(A_IRQ_MASK, 32'h0);
  u_sink.mode = READY_ALWAYS;
  f = workload_frame(PM_WL_BEAMLINE, 6, 64, 64);
  f.row_fault[2] = ROW_BAD_CRC;
  u_source.send_frame(f);
  drain(7);
  irq_status_check(7'h01);
  check(irq === 1'b0, "irq high with every cause masked");
  reg_write(A_IRQ_MASK, 32'h1);
  wait_cycles(2);
  check(irq === 1'b1, "irq low after INPUT_ERROR was enabled");
  reg_write(A_IRQ_STATUS, 32'h1);
  wait_cycles(2);
  check(irq === 1'b0, "irq high after IRQ_STATUS was cleared");
  reg_write(A_IRQ_MASK, 32'h7);

  // clears
  clear_counters();
  for (int n = 0; n < NUM_COUNTERS; n++) begin
    if (n inside {C_IDLE_WORDS, C_IN_STALL_CYCLES, C_OUT_STALL_CYCLES}) live_counter_check(n);
    else counter_check(n, 0);
  end
  reg_write(A_LOG_CLEAR, 32'h1);
  log_count_check(0);

  // overflow: 17 bad rows
  f = workload_frame(PM_WL_BEAMLINE, 7, 64, 64);
  for (int row = 0; row < 17; row++) f.row_fault[row] = ROW_BAD_CRC;
  u_source.send_frame(f);
  drain(8);
  counter_check(C_ROW_CRC_ERRORS, 17);
  log_count_check(16, 1'b1);
  for (int n = 0; n < 16; n++) log_check(n, LOG_ROW_CRC, n, f.number);
  irq_status_check(7'h11);
  reg_write(A_LOG_CLEAR, 32'h1);
  reg_check(A_LOG_STATUS, 32'h0, "LOG_STATUS entries after LOG_CLEAR", 32'h1F);
  check_sequence(0);
endtask
