// ============================================================================
// tb_tests_hidden.svh : hidden-layer weight sets, swaps and register builds
// ============================================================================

// ----------------------------------------------------------------------------
// Weight sets
// ----------------------------------------------------------------------------
// Model statistic of hidden values clipped by the ReLU or at 255, encoder and
// decoder, over the LATENT candidates of decoded blocks
localparam int HIDDEN_CLIPPED_STAT = 36;

// The default set with a few entries changed, each of which keeps LATENT
// cheap:
//   units 0 and 16 shift by 8 and latent 0 by 1, so the encoder's hidden
//   values of latent 0 reach 255 at half the residual of the default set
//   W2 rows 1 and 2 hold +-2, with s2 1 and s3 1 on their units
//   W2[14][30] is 0, so latent 14 carries the positive part of its
//   projection only, and its negative part is always clipped
//   t is 9 and W1 is the carried DCT table
function automatic void clip_set(input int set_id, output wset_t words);
  /* verilator no_inline_task */
  default_set(words);
  set_shift(words, SHIFT_S1 + 0, 8);
  set_shift(words, SHIFT_S1 + 16, 8);
  set_shift(words, SHIFT_S2 + 0, 1);
  for (int k = 1; k <= 2; k++) begin
    set_w2(words, k, k, 2);
    set_w2(words, k, 16 + k, -2);
    set_shift(words, SHIFT_S2 + k, 1);
    set_shift(words, SHIFT_S3 + k, 1);
    set_shift(words, SHIFT_S3 + 16 + k, 1);
  end
  set_w2(words, 14, 30, 0);
  words[IDX_SET_ID] = 32'(set_id & 8'hFF);
endfunction

// The scaled set carried over, with every W2 entry doubled and halved
// again by s2 1 and s3 1, so that it codes as the scaled set does while
// its W2 and shift words differ from the default set's
function automatic void doubled_scaled_set(input int set_id, output wset_t words);
  scaled_set(set_id, words);
  for (int k = 0; k < 16; k++) begin
    set_w2(words, k, k, 2);
    set_w2(words, k, 16 + k, -2);
    set_shift(words, SHIFT_S2 + k, 1);
  end
  for (int j = 0; j < NUM_HIDDEN; j++) set_shift(words, SHIFT_S3 + j, 1);
endfunction

// The clip set with the sign of DCT function 3 reversed on units 3 and 19,
// which gives the same reconstruction with latent 3 negated
function automatic void flipped_clip_set(input int set_id, output wset_t words);
  clip_set(set_id, words);
  for (int p = 0; p < 64; p++) begin
    set_w1(words, 3, p, -get_w1(words, 3, p));
    set_w1(words, 19, p, -get_w1(words, 19, p));
  end
endfunction

// ----------------------------------------------------------------------------
// hidden_clip_weights
// ----------------------------------------------------------------------------
// The clip set is written over APB at full ROI and E = 2. Six beamline
// frames follow, then a flat frame and a flat step of 7. Every word of the
// stream and every pixel of the on-chip reference are checked by the model,
// which also counts the hidden values clipped on the way. A beamline frame
// can hold a container above 4,095, so SATURATED_PIXELS is checked against
// the containers sent.
task automatic test_hidden_clip_weights();
  wset_t       words;
  frame_note_t total;
  frame_c      frames[$];
  longint      clipped;
  longint      saturated;
  int          latent_beamline;
  int          latent_flat;
  max_cycles = 400_000;

  latent_setup(256, 256, 2);
  clip_set(8'h5D, words);
  load_shadow_set(words, "the clip set");
  request_swap();
  for (int i = 0; i < 6; i++) frames.push_back(workload_frame(PM_WL_BEAMLINE, i, 256, 256));
  frames.push_back(flat_frame(40, 256, 256));
  frames.push_back(flat_frame(47, 256, 256));

  // count each frame while the source is between frames
  saturated = 0;
  foreach (frames[i]) begin
    saturated += count_saturated(frames[i]);
    u_source.send_frame(frames[i]);
  end
  drain(8);
  latent_report();

  check_clean_run(8);
  check_active_set(words, "the clip set");
  model_coverage_check(8 * 32 * 32);
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), 8 * 256 * 256);
  check_value("frame headers decoded", model_stat(PM_STAT_FRAME_HEADERS), 8);
  latent_beamline = notes_check(0, 5, 8'h5D, 2);
  latent_flat     = notes_check(6, 7, 8'h5D, 2);
  total           = notes_total(0, 7);
  clipped         = model_stat(HIDDEN_CLIPPED_STAT);
  $display("clip set: LATENT blocks %0d of %0d in the beamline frames, %0d of %0d in the flat frames, %0d saturated, hidden values clipped %0d, containers above 4,095 %0d",
           latent_beamline, 6 * 32 * 32, latent_flat, 2 * 32 * 32, total.saturated, clipped, saturated);
  check(latent_beamline > 0, "no LATENT block in the beamline frames with the clip set");
  check(latent_flat > 0, "no LATENT block in the flat step with the clip set");
  check_value("LATENT blocks in the stream against the frame notes", model_stat(PM_STAT_BLK_LATENT),
              latent_beamline + latent_flat);
  check(clipped > 0, "the model counted no clipped hidden value");
  check_value("degraded slices in the stream", model_stat(PM_STAT_DEGRADED), 0);
  counter_check(C_SATURATED_PIXELS, saturated);
  error_counters_zero(32'(1) << C_SATURATED_PIXELS);
  irq_status_check(7'h00);
endtask

// ----------------------------------------------------------------------------
// hidden_swap_last_cycle
// ----------------------------------------------------------------------------
// Two swaps, each requested in the cycle of a frame's trailer behind a held
// link, with an upset in one copy of the shadow bank's SET_ID and of a W1
// byte in the same cycle in the upset run. The first swap brings in set A,
// the second set B, each written in all 652 words. The frame of each
// trailer is still coded on the old set when the next header takes the
// swap, so the old bank is the shadow with a frame count above 0, and every
// kind of shadow write to it is refused. Both runs must send the same
// packets.
task automatic hidden_swap_step(input bit upset, input int index, const ref wset_t old_set,
                                input int old_id);
  frame_c    f;
  bit        err;
  bit [31:0] value;
  bit [31:0] count;
  longint    write_edge;
  longint    beat_edge;
  int        old_bank;

  reg_read(A_STATUS, value);
  old_bank          = int'(value[0]);
  shadow_upset_bank = 1 - old_bank;
  u_sink.mode       = READY_HOLD;
  f = workload_frame(PM_WL_BEAMLINE, index, 64, 64);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 63);
  fork
    begin
      u_apb.write(A_COMMAND, 32'h2, err);
      write_edge = u_apb.done_cycle;
      if (upset) -> shadow_upset;
    end
    begin
      next_cycle();
      u_source.send_trailer(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
  check(!err, $sformatf("COMMAND.SWAP write in frame %0d's trailer cycle returned pslverr", f.number));
  check_value($sformatf("cycle of frame %0d's trailer against the swap request", f.number), beat_edge, write_edge);

  // the next header takes the swap while the frame is held
  f = workload_frame(PM_WL_BEAMLINE, index + 1, 64, 64);
  u_source.send_header(f);
  reg_check(A_COMMAND, 32'h0, $sformatf("COMMAND.SWAP after frame %0d's header", f.number));
  reg_check(A_STATUS, 32'(1 - old_bank), $sformatf("STATUS.active bank after frame %0d's header", f.number),
            32'h1);
  reg_read(A_BANK_COUNT, count);
  $display("BANK_COUNT %08h after frame %0d's header, set %02h on bank %0d", count, f.number, old_id, old_bank);
  check(count[8*old_bank+:4] != 4'h0,
        $sformatf("no frame counted on the bank of set %02h after frame %0d's header", old_id, f.number));
  reg_check(A_SH_W_SET_ID, 32'(old_id), "SH_W_SET_ID, the set that was active");
  shadow_writes_refused(old_set, $sformatf("with frame %0d on the bank", f.number - 1));
  reg_read(A_BANK_COUNT, count);
  check(count[8*old_bank+:4] != 4'h0, "the old bank's count fell to 0 during the refused writes");

  u_sink.mode = READY_ALWAYS;
  u_source.send_rows(f, 0, 63);
  u_source.send_trailer(f);
  drain(index + 2);
  reg_check(A_BANK_COUNT, 32'h0, $sformatf("BANK_COUNT after frame %0d", f.number));
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, set_crc(old_set), "SH_W_CRC of the old set after the refused writes");
endtask

task automatic hidden_swap_run(input bit upset, output int unsigned stream[$]);
  wset_t     set_default;
  wset_t     set_a;
  wset_t     set_b;
  longint    corrections;
  int        latent[7];

  latent_setup(64, 64, 2);
  default_set(set_default);
  doubled_scaled_set(8'hA1, set_a);
  flipped_clip_set(8'hB2, set_b);
  check(set_crc(set_a) != set_crc(set_b), "sets A and B have one CRC");
  request_swap();
  u_sink.recorded.delete();
  u_sink.record = 1'b1;
  shadow_upsets = 0;
  send_workload(PM_WL_BEAMLINE, 0, 2, 64, 64);
  drain(2);

  // swap to A in frame 2's trailer cycle, frame 3 on A
  load_shadow_set(set_a, "set A");
  hidden_swap_step(upset, 2, set_default, 0);
  check_active_set(set_a, "set A");

  // swap to B in frame 4's trailer cycle, frame 5 on B
  load_shadow_set(set_b, "set B");
  hidden_swap_step(upset, 4, set_a, 8'hA1);
  check_active_set(set_b, "set B");
  send_workload(PM_WL_BEAMLINE, 6, 1, 64, 64);
  drain(7);
  latent_report();

  check_clean_run(7);
  model_coverage_check(7 * 64);
  check_value("frame headers decoded", model_stat(PM_STAT_FRAME_HEADERS), 7);
  for (int n = 0; n < 7; n++) latent[n] = notes_check(n, n, (n < 3) ? 0 : (n < 5) ? 8'hA1 : 8'hB2, 2);
  $display("LATENT blocks per frame %p, frames 0 to 2 on the default set, 3 and 4 on set A, 5 and 6 on set B",
           latent);
  check(latent[2] > 0, "no LATENT block in frame 2, the last on the default set");
  check(latent[4] > 0, "no LATENT block in frame 4, the last on set A");
  check(latent[3] > 0, "no LATENT block in frame 3, the first on set A");
  check(latent[5] + latent[6] > 0, "no LATENT block on set B");
  read_counter(C_TMR_CORRECTIONS, corrections);
  if (upset) begin
    check_value("upsets deposited", shadow_upsets, 2);
    check(corrections >= 2, $sformatf("TMR_CORRECTIONS %0d after two upsets", corrections));
    error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  end else begin
    error_counters_zero();
  end
  u_sink.record = 1'b0;
  stream = u_sink.recorded;
endtask

task automatic test_hidden_swap_last_cycle();
  int unsigned clean[$];
  int unsigned upset[$];
  max_cycles = 400_000;
  if (!RAD_HARD) fail("the shadow upset needs the RAD_HARD=1 build");
  hidden_swap_run(1'b0, clean);

  // the next reset starts the model afresh, so its findings are taken now
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches in the run without the upset", pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end

  hidden_swap_run(1'b1, upset);
  check(clean.size() > 0, "no packet words were recorded");
  check_value("packet words with the upsets against without", upset.size(), clean.size());
  foreach (clean[i]) begin
    if (i >= upset.size()) break;
    if (upset[i] != clean[i]) begin
      fail($sformatf("packet word %0d is %08h with the upsets, %08h without", i, upset[i], clean[i]));
      break;
    end
  end
endtask

// ----------------------------------------------------------------------------
// reg_first_access
// ----------------------------------------------------------------------------
// On every build, rst_n is asserted five times: from the start, with the
// block idle, under input and link traffic, with a frame held behind the
// link, and with an APB write in flight. After each, one APB transfer is
// started in the first cycle in which rst_n is high (after edge 1), and must
// complete at edge 4 and no earlier (section 10.1). The five transfers read
// and write mapped and unmapped words of the 8 KB map, among them the
// weight window of the 4 KB map and the quarter above ACT_W2. LATENT=0
// builds take the weight writes and read 0 in every weight word but the set
// ID and in both CRC registers.
typedef struct {
  bit        write;
  addr_t     addr;
  bit [31:0] data;
  bit        err;
} first_access_t;

task automatic first_access_after_release(input first_access_t access, input string when);
  bit [31:0] read_value;
  bit        read_err;
  bit        done;
  longint    done_edge;
  longint    edge4;

  release_reset();
  @(posedge clk);
  #1;
  done = 1'b0;
  fork
    begin
      u_apb.transfer(access.write, access.addr, access.data, 4'hF, read_value, read_err);
      done_edge = u_apb.done_cycle;
      done      = 1'b1;
    end
  join_none
  repeat (2) @(posedge clk);
  #1;
  check(!done, $sformatf("APB transfer to %04h %s completed before edge 4", access.addr, when));
  @(posedge clk);
  #1;
  edge4 = cycle - 1;
  wait (done);
  check_value($sformatf("edge of the first transfer to %04h %s", access.addr, when), done_edge, edge4);
  check_value($sformatf("pslverr of the first transfer to %04h %s", access.addr, when), read_err, access.err);
  if (!access.write)
    check_value($sformatf("data of the first read of %04h %s", access.addr, when), read_value, access.data);
  next_cycle();
endtask

task automatic reset_for_access(input int low_cycles);
  u_source.abort = 1'b1;
  assert_reset();
  u_source.idle(1);
  u_source.abort = 1'b0;
  u_sink.clear_stats();
  repeat (low_cycles) @(posedge clk);
  next_number = 0;
endtask

task automatic test_reg_first_access();
  reg_desc_t     table_rows[$];
  first_access_t access;
  wset_t         words;
  bit [31:0]     value;
  bit [31:0]     version;
  frame_c        f;
  max_cycles = 300_000;

  register_table(LATENT, RAD_HARD, table_rows);
  version = 32'h0002_0000 | (32'(RAD_HARD) << 1) | 32'(LATENT);
  default_set(words);

  // 1: power-up reset, VERSION of this build
  repeat (4) @(posedge clk);
  access = '{1'b0, A_VERSION, version, 1'b0};
  first_access_after_release(access, "after the power-up reset");
  foreach (table_rows[i]) reg_check(table_rows[i].addr, table_rows[i].reset, {table_rows[i].name, " after reset"});
  counter_check(C_SLICE_PARITY, 0);
  reg_check(A_COUNTER + addr_t'(4 * C_SLICE_PARITY), 32'h0, "COUNTER[30] after reset");
  reg_check(A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES), 32'h0, "COUNTER[31] after reset");

  // 2: idle reset, a read of the old weight window
  reset_for_access(8);
  access = '{1'b0, 13'h0400 + addr_t'(4 * 77), 32'h0, 1'b1};
  first_access_after_release(access, "after an idle reset");
  bank_check(words, 1'b0, "after the idle reset");
  bank_check(words, 1'b1, "after the idle reset");
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, readable_crc(words), "SH_W_CRC after the idle reset");
  reg_check(A_ACT_W_CRC, readable_crc(words), "ACT_W_CRC after the idle reset");

  // every unmapped quarter and gap of the 8 KB map
  begin
    addr_t unmapped[$] = '{13'h0024, 13'h0138, 13'h013C, 13'h0178, 13'h017C, 13'h0188, 13'h019C, 13'h0284,
                           13'h0400, 13'h0404, 13'h0600, 13'h07FC, 13'h1C00, 13'h1C04, 13'h1D80, 13'h1FFC};
    foreach (unmapped[i]) begin
      bit err;
      check(!is_mapped(unmapped[i]), $sformatf("address %04h listed as unmapped is in the map", unmapped[i]));
      for (int low = 0; low < 4; low += 3) begin
        u_apb.read(unmapped[i] | addr_t'(low), value, err);
        check(err && value == 32'h0,
              $sformatf("read of unmapped %04h: pslverr %0b, data %08h", unmapped[i] | addr_t'(low), err, value));
        reg_write(unmapped[i] | addr_t'(low), 32'hFFFF_FFFF, 1'b1);
      end
    end
  end
  foreach (table_rows[i]) reg_check(table_rows[i].addr, table_rows[i].reset,
                                    {table_rows[i].name, " after writes to unmapped addresses"});
  bank_check(words, 1'b0, "after writes to unmapped addresses");
  bank_check(words, 1'b1, "after writes to unmapped addresses");
  reg_check(A_COUNTER + addr_t'(4 * C_SLICE_PARITY), 32'h0, "COUNTER[30]");
  reg_check(A_COUNTER + addr_t'(4 * C_NORM_FLAGGED_FRAMES), 32'h0, "COUNTER[31]");
  reg_check(A_ACT_W2 + addr_t'(4 * 127), readable_word(words, IDX_SHIFT - 1), "ACT_W2[127], the last mapped word");

  // 3: reset under traffic, a write of the last shadow W2 word
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  flush_cycles = 64;
  set_roi(64, 64);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 50;
  fork
    u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  join_none
  wait (u_source.frame_row >= 30);
  reset_for_access(5);
  u_sink.mode = READY_ALWAYS;
  access = '{1'b1, set_word_addr(IDX_SHIFT - 1), 32'h0102_03FE, 1'b0};
  first_access_after_release(access, "after a reset under traffic");
  reg_check(set_word_addr(IDX_SHIFT - 1), LATENT ? 32'h0102_03FE : 32'h0, "SH_W2[127] written in the first transfer");
  reg_check(A_ACT_ROI, 32'h0100_0100, "ACT_ROI after the reset under traffic");
  counter_check(C_FRAMES_IN, 0);

  // 4: reset with a frame held behind the link, a read of the top word
  setup(64, 64);
  u_sink.mode = READY_HOLD;
  fork
    u_source.send_frame(workload_frame(PM_WL_NOISE, 0, 64, 64));
  join_none
  wait_cycles(3000);
  reg_read(A_STATUS, value);
  $display("occupancy %0d before the reset with the link held", value[27:16]);
  reset_for_access(3);
  u_sink.mode = READY_ALWAYS;
  access = '{1'b0, 13'h1FFC, 32'h0, 1'b1};
  first_access_after_release(access, "after a reset with the link held");
  reg_check(A_STATUS, 32'h0, "STATUS after the reset with the link held");
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT after the reset with the link held");

  // 5: a write of SH_W1[0] started while rst_n is low and held through the
  // release, which must complete at edge 4
  begin
    bit     err;
    bit     done;
    longint done_edge;
    longint edge4;
    reset_for_access(2);
    done = 1'b0;
    fork
      begin
        u_apb.write(set_word_addr(0), 32'hA5A5_A5A5, err);
        done_edge = u_apb.done_cycle;
        done      = 1'b1;
      end
    join_none
    repeat (6) @(posedge clk);
    check(!done, "an APB write completed while rst_n was low");
    release_reset();
    repeat (3) @(posedge clk);
    #1;
    check(!done, "the APB write held through reset completed before edge 4");
    @(posedge clk);
    #1;
    edge4 = cycle - 1;
    wait (done);
    check_value("edge of the write held through reset", done_edge, edge4);
    check(!err, "the write of SH_W1[0] held through reset returned pslverr");
    next_cycle();
  end
  reg_check(set_word_addr(0), LATENT ? 32'hA5A5_A5A5 : 32'h0, "SH_W1[0] written at edge 4");
  reg_write(set_word_addr(0), words[0]);

  // the stream starts again from reset on this build
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  set_roi(64, 64);
  send_workload(PM_WL_BEAMLINE, 0, 2, 64, 64);
  drain(2);
  report_stats();
  check_clean_run(2);
  error_counters_zero();
  counter_check(C_SLICE_PARITY, 0);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_hidden(output bit found);
  found = 1'b1;
  case (base_name)
    "hidden_clip_weights":    fork test_hidden_clip_weights(); join
    "hidden_swap_last_cycle": fork test_hidden_swap_last_cycle(); join
    "reg_first_access":       fork test_reg_first_access(); join
    default: found = 1'b0;
  endcase
endtask
