// ============================================================================
// tb_tests_latent.svh : LATENT mode, weights and error bound
// ============================================================================

// ----------------------------------------------------------------------------
// Weight sets
// ----------------------------------------------------------------------------
// Default single-layer table with the weights of every latent in halve_mask
// halved and rounded half away from zero
function automatic void halved_table(input bit [15:0] halve_mask, output int table_out[16][64]);
  /* verilator no_inline_task */
  for (int k = 0; k < 16; k++) begin
    for (int p = 0; p < 64; p++) begin
      int weight;
      weight = default_weight(k, p);
      if (halve_mask[k]) weight = (weight >= 0) ? (weight + 1) / 2 : -((1 - weight) / 2);
      table_out[k][p] = weight;
    end
  end
endfunction

// Even latents carry halved weights with shift 8, odd latents the default
// weights with shift 10, and the decoder shifts by 8. Every latent then
// adds to the reconstruction at the scale of the default set. The table is
// carried over to the hidden layer.
function automatic void scaled_set(input int set_id, output wset_t words);
  /* verilator no_inline_task */
  int table_in[16][64];
  int shifts[16];
  halved_table(16'h5555, table_in);
  for (int k = 0; k < 16; k++) shifts[k] = (k % 2 == 0) ? 8 : 10;
  carried_set(table_in, shifts, 8, set_id, words);
endfunction

// Latent 0 weighs every pixel +127 with shift 4, so any flat residual
// saturates its hidden unit at 255 and the latent at +127 or -128. With
// decoder shift 13 a saturated latent 0 rebuilds +2 or -2, which codes a
// flat step of 3 within E = 1.
function automatic void saturating_set(input int set_id, output wset_t words);
  int table_in[16][64];
  int shifts[16];
  halved_table(16'h0000, table_in);
  for (int p = 0; p < 64; p++) table_in[0][p] = 127;
  for (int k = 0; k < 16; k++) shifts[k] = (k == 0) ? 4 : 9;
  carried_set(table_in, shifts, 13, set_id, words);
endfunction

// Default set under a set ID of its own
function automatic void renamed_default_set(input int set_id, output wset_t words);
  /* verilator no_inline_task */
  default_set(words);
  words[IDX_SET_ID] = 32'(set_id);
endfunction

// Writes a set into the shadow bank and tells the model. The bank must be
// free, so every write is expected to succeed.
task automatic load_shadow_set(const ref wset_t words, input string name);
  /* verilator no_inline_task */
  for (int n = 0; n < SET_WORDS; n++) reg_write(set_word_addr(n), words[n]);
  model_set(words);
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, set_crc(words), {"SH_W_CRC of ", name});
endtask

task automatic check_active_set(const ref wset_t words, input string name);
  /* verilator no_inline_task */
  bank_check(words, 1'b1, {"with ", name});
  reg_check(A_ACT_W_CRC, set_crc(words), {"ACT_W_CRC with ", name});
endtask

// Shadow writes of every kind while the shadow bank holds a frame. Each
// must be refused and leave the set as it was.
localparam int REFUSED_WORDS[9] = '{0, 77, 511, IDX_W2, IDX_W2 + 127, IDX_SHIFT, IDX_SHIFT + 4,
                                    IDX_SHIFT + 10, IDX_SET_ID};

task automatic shadow_writes_refused(const ref wset_t words, input string when);
  /* verilator no_inline_task */
  foreach (REFUSED_WORDS[i]) begin
    int n;
    n = REFUSED_WORDS[i];
    reg_write(set_word_addr(n), ~words[n], 1'b1, (i % 3 == 2) ? 4'b0100 : 4'b1111);
  end
  foreach (REFUSED_WORDS[i])
    reg_check(set_word_addr(REFUSED_WORDS[i]), words[REFUSED_WORDS[i]],
              {set_word_name(REFUSED_WORDS[i]), " after a write refused ", when});
endtask

// ----------------------------------------------------------------------------
// Setup and stream checks
// ----------------------------------------------------------------------------
// ROI and E go into the shadow configuration. The test requests the swap
// once its weight set is loaded, and the first header takes it.
task automatic latent_setup(input int width, input int height, input int e);
  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  setup();
  reg_write(A_SH_ROI, (32'(height) << 16) | 32'(width));
  reg_write(A_SH_CODING, 32'(e));
  reg_check(A_SH_CODING, 32'(e), "SH_CODING");
endtask

task automatic request_swap();
  reg_write(A_COMMAND, 32'h2);
  reg_check(A_COMMAND, 32'h2, "COMMAND.SWAP after the request");
endtask

typedef struct {
  int frame_number;
  int set_id;
  int e;
  int latent;
  int latent_degraded;
  int saturated;
} frame_note_t;

function automatic frame_note_t frame_note(input int n);
  /* verilator no_inline_task */
  frame_note_t note;
  if (pm_frame_note(n, note.frame_number, note.set_id, note.e, note.latent, note.latent_degraded,
                    note.saturated) != 0) begin
    fail($sformatf("the model holds no frame header %0d", n));
    note = '{-1, -1, -1, 0, 0, 0};
  end
  return note;
endfunction

// Sums of the LATENT counts of frame headers first to last
function automatic frame_note_t notes_total(input int first, input int last);
  /* verilator no_inline_task */
  frame_note_t total;
  total = '{-1, -1, -1, 0, 0, 0};
  for (int n = first; n <= last; n++) begin
    frame_note_t note;
    note = frame_note(n);
    total.latent          += note.latent;
    total.latent_degraded += note.latent_degraded;
    total.saturated       += note.saturated;
  end
  return total;
endfunction

// Frame headers first to last carry their own frame number, the set ID and
// E. Returns their LATENT blocks.
function automatic int notes_check(input int first, input int last, input int set_id, input int e);
  /* verilator no_inline_task */
  int total;
  total = 0;
  for (int n = first; n <= last; n++) begin
    frame_note_t note;
    note = frame_note(n);
    check_value($sformatf("frame number of frame header %0d", n), note.frame_number, n);
    check_value($sformatf("weight-set ID of frame %0d", n), note.set_id, set_id);
    check_value($sformatf("E of frame %0d", n), note.e, e);
    total += note.latent;
  end
  return total;
endfunction

// Every present slice and every block was compared with the model's own
// coding, so agreement is not vacuous.
task automatic model_coverage_check(input int blocks);
  /* verilator no_inline_task */
  check_value("slices compared bit for bit", model_stat(PM_STAT_SLICES_EXACT),
              model_stat(PM_STAT_SLICES) - model_stat(PM_STAT_MISSING));
  check_value("blocks compared with the model", model_stat(PM_STAT_BLOCKS_CHECKED), blocks);
endtask

function automatic void latent_report();
  /* verilator no_inline_task */
  $display("model: frames %0d, slices %0d exact %0d degraded %0d, blocks INTRA %0d RAW %0d SKIP %0d LATENT %0d (above level 0 %0d, saturated %0d), reference pixels %0d",
           model_stat(PM_STAT_FRAMES), model_stat(PM_STAT_SLICES), model_stat(PM_STAT_SLICES_EXACT),
           model_stat(PM_STAT_DEGRADED), model_stat(PM_STAT_BLK_INTRA), model_stat(PM_STAT_BLK_RAW),
           model_stat(PM_STAT_BLK_SKIP), model_stat(PM_STAT_BLK_LATENT),
           model_stat(PM_STAT_LATENT_DEGRADED), model_stat(PM_STAT_LATENT_SATURATED),
           model_stat(PM_STAT_REF_PIXELS));
endfunction

// ----------------------------------------------------------------------------
// latent_e0, latent_e1, latent_e2, latent_e3
// ----------------------------------------------------------------------------
// Six beamline frames, then a flat frame and a flat step of 7, which the
// default set codes exactly as LATENT at any E.
task automatic test_latent_e(input int e);
  int latent_beamline;
  int latent_step;
  latent_setup(128, 128, e);
  request_swap();
  send_workload(PM_WL_BEAMLINE, 0, 6, 128, 128);
  u_source.send_frame(flat_frame(40, 128, 128));
  u_source.send_frame(flat_frame(47, 128, 128));
  drain(8);
  latent_report();

  check_clean_run(8);
  model_coverage_check(8 * 16 * 16);
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), 8 * 128 * 128);
  reg_check(A_ACT_CODING, 32'(e), "ACT_CODING");
  check_value("frame headers decoded", model_stat(PM_STAT_FRAME_HEADERS), 8);
  latent_beamline = notes_check(0, 5, 0, e);
  latent_step     = notes_check(6, 7, 0, e);
  $display("E %0d: LATENT blocks %0d in the beamline frames, %0d in the flat frames", e, latent_beamline,
           latent_step);
  if (e >= 2) check(latent_beamline > 0, $sformatf("no LATENT block in the beamline frames at E = %0d", e));
  check(latent_step > 0, "no LATENT block in the flat step");
  check_value("degraded slices in the stream", model_stat(PM_STAT_DEGRADED), 0);
  error_counters_zero();
  irq_status_check(7'h00);
endtask

// ----------------------------------------------------------------------------
// latent_custom_weights
// ----------------------------------------------------------------------------
// The scaled set codes beamline frames at E = 2. The saturating set codes
// alternating flat frames at E = 1, where every LATENT block saturates.
task automatic test_latent_custom_weights();
  wset_t       scaled;
  wset_t       saturating;
  int          latent_scaled;
  int          latent_saturating;
  frame_note_t total;
  latent_setup(64, 64, 2);
  scaled_set(8'h3C, scaled);
  load_shadow_set(scaled, "the scaled set");
  request_swap();
  send_workload(PM_WL_BEAMLINE, 0, 5, 64, 64);
  drain(5);
  check_active_set(scaled, "the scaled set");
  reg_check(A_ACT_CODING, 32'h2, "ACT_CODING with the scaled set");

  // bank 0 is the shadow and has held no frame
  reg_check(A_BANK_COUNT, 32'h0, "BANK_COUNT before the saturating set");
  saturating_set(8'hC5, saturating);
  load_shadow_set(saturating, "the saturating set");
  reg_write(A_SH_CODING, 32'h1);
  request_swap();
  u_source.send_frame(flat_frame(40, 64, 64));
  for (int i = 0; i < 5; i++) u_source.send_frame(flat_frame((i % 2 == 0) ? 43 : 40, 64, 64));
  drain(11);
  check_active_set(saturating, "the saturating set");
  latent_report();

  check_clean_run(11);
  model_coverage_check(11 * 64);
  check_value("frame headers decoded", model_stat(PM_STAT_FRAME_HEADERS), 11);
  latent_scaled     = notes_check(0, 4, 8'h3C, 2);
  latent_saturating = notes_check(5, 10, 8'hC5, 1);
  total             = notes_total(5, 10);
  $display("LATENT blocks %0d with the scaled set, %0d with the saturating set of which %0d saturated",
           latent_scaled, latent_saturating, total.saturated);
  check(latent_scaled > 0, "no LATENT block coded with the scaled set");
  check(latent_saturating > 0, "no LATENT block coded with the saturating set");
  check(total.saturated > 0, "no LATENT block with a saturated latent");
  check_value("saturated LATENT blocks against the model's count", model_stat(PM_STAT_LATENT_SATURATED),
              total.saturated);
  error_counters_zero();
endtask

// ----------------------------------------------------------------------------
// latent_swap_in_flight
// ----------------------------------------------------------------------------
// Frame 2 is coded with set X behind a held link. Three noise slices fill
// the output buffer, and the link trickles only until frame 3's header has
// taken the swap to set Y, so frame 2's last slices, rich in LATENT blocks,
// are still waiting when the bank holding X becomes the shadow. Writes to it
// must be refused until frame 2 has ended, and every block of frame 2 must
// decode with X.
task automatic test_latent_swap_in_flight();
  wset_t     set_x;
  wset_t     set_y;
  wset_t     set_z;
  bit [31:0] value;
  bit [31:0] count_before;
  bit [31:0] count_after;
  frame_c    f2;
  frame_c    f3;
  longint    headers_base;
  int        bank_x;
  int        polls;
  int        latent_x;
  int        latent_2;
  int        latent_3;
  bit        trickled;
  max_cycles = 300_000;

  latent_setup(128, 128, 2);
  reg_write(A_SH_RC_T12, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T34, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T56, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T7, 32'h0000_0FFF);
  renamed_default_set(8'h21, set_x);
  load_shadow_set(set_x, "set X");
  request_swap();
  send_workload(PM_WL_BEAMLINE, 0, 2, 128, 128);
  drain(2);
  reg_read(A_STATUS, value);
  bank_x = int'(value[0]);
  check_active_set(set_x, "set X");
  scaled_set(8'h42, set_y);
  load_shadow_set(set_y, "set Y");

  // frame 2 behind the held link, noise in slices 11 to 13
  f2 = workload_frame(PM_WL_BEAMLINE, 2, 128, 128);
  for (int y = 88; y < 112; y++) begin
    for (int x = 0; x < 128; x++) f2.pixel_override[y * 256 + x] = $urandom_range(4095);
  end
  f3 = workload_frame(PM_WL_BEAMLINE, 3, 128, 128);
  headers_base = headers_accepted;
  trickled     = 1'b0;
  u_sink.mode  = READY_HOLD;
  fork
    begin
      u_source.send_frame(f2);
      u_source.send_header(f3);
    end
    begin
      wait (headers_accepted > headers_base);
      next_cycle();
      request_swap();
    end
    begin
      longint beats;
      int     still;
      still = 0;
      beats = input_beats;
      while (headers_accepted < headers_base + 2) begin
        next_cycle();
        if (input_beats != beats) still = 0;
        else still++;
        beats = input_beats;
        if (still == 400 && !trickled) begin
          u_sink.mode          = READY_RANDOM;
          u_sink.ready_percent = 20;
          trickled             = 1'b1;
        end
      end
      u_sink.mode = READY_HOLD;
    end
  join
  $display("frame 3's header accepted at cycle %0d with the link %s", cycle,
           trickled ? "trickled" : "held");

  // swap taken, frame 2 still on the bank of X
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP after frame 3's header");
  reg_check(A_STATUS, 32'(1 - bank_x), "STATUS.active bank after the swap", 32'h1);
  reg_read(A_BANK_COUNT, count_before);
  $display("BANK_COUNT %08h after frame 3's header, bank %0d holds set X", count_before, bank_x);
  check(count_before[8*bank_x+:4] != 4'h0, "frame 2 no longer holds the bank of set X after frame 3's header");
  shadow_writes_refused(set_x, "with frame 2 on the bank");
  reg_read(A_BANK_COUNT, count_after);
  check(count_after[8*bank_x+:4] != 4'h0, "frame 2 left the bank of set X during the refused writes");
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, set_crc(set_x), "SH_W_CRC of set X after the refused writes");

  // release, then the bank takes set Z once frame 2 has ended
  u_sink.mode = READY_ALWAYS;
  u_source.send_rows(f3, 0, 127);
  u_source.send_trailer(f3);
  polls = 0;
  do begin
    reg_read(A_BANK_COUNT, value);
    polls++;
  end while (value[8*bank_x+:4] != 4'h0 && polls < 5000);
  check(value[8*bank_x+:4] == 4'h0, "the bank of set X never returns to a count of 0");
  saturating_set(8'h63, set_z);
  load_shadow_set(set_z, "set Z");
  request_swap();
  send_workload(PM_WL_BEAMLINE, 4, 2, 128, 128);
  drain(6);
  check_active_set(set_z, "set Z");
  latent_report();

  check_clean_run(6);
  model_coverage_check(6 * 16 * 16);
  check_value("frame headers decoded", model_stat(PM_STAT_FRAME_HEADERS), 6);
  latent_x = notes_check(0, 2, 8'h21, 2);
  latent_2 = notes_check(2, 2, 8'h21, 2);
  latent_3 = notes_check(3, 3, 8'h42, 2);
  void'(notes_check(4, 5, 8'h63, 2));
  $display("LATENT blocks: frames 0 to 2 %0d with set X of which frame 2 %0d, frame 3 %0d with set Y",
           latent_x, latent_2, latent_3);
  check(latent_2 > 0, "no LATENT block in frame 2");
  check(latent_3 > 0, "no LATENT block in frame 3");
  check_value("degraded slices in the stream", model_stat(PM_STAT_DEGRADED), 0);
  error_counters_zero();
endtask

// ----------------------------------------------------------------------------
// latent_swap_upset
// ----------------------------------------------------------------------------
// The swap to a new set is requested in the cycle of frame 2's trailer, and
// in the upset run one copy of the shadow bank's SET_ID and of one weight
// byte of latent 0 flips at once. Frames on both sides carry LATENT blocks,
// and both runs must send the same packets.
task automatic latent_swap_upset_run(input bit upset, output int unsigned stream[$]);
  wset_t     words;
  bit [31:0] value;
  frame_c    f;
  bit        err;
  longint    write_edge;
  longint    beat_edge;
  longint    corrections;
  int        latent_frame_2;
  int        latent_after;

  latent_setup(64, 64, 2);
  request_swap();
  u_sink.recorded.delete();
  u_sink.record = 1'b1;
  shadow_upsets = 0;
  send_workload(PM_WL_BEAMLINE, 0, 2, 64, 64);
  drain(2);
  reg_read(A_STATUS, value);
  shadow_upset_bank = 1 - int'(value[0]);
  scaled_set(8'h71, words);
  load_shadow_set(words, "the new set");

  // swap request and upset in the trailer's cycle
  u_sink.mode = READY_HOLD;
  f = workload_frame(PM_WL_BEAMLINE, 2, 64, 64);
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
  check(!err, "COMMAND.SWAP write returned pslverr");
  check_value("cycle of the trailer against the swap request", beat_edge, write_edge);
  send_workload(PM_WL_BEAMLINE, 3, 1, 64, 64);
  u_sink.mode = READY_ALWAYS;
  send_workload(PM_WL_BEAMLINE, 4, 1, 64, 64);
  drain(5);
  latent_report();

  check_clean_run(5);
  model_coverage_check(5 * 64);
  check_active_set(words, "the new set");
  void'(notes_check(0, 1, 0, 2));
  latent_frame_2 = notes_check(2, 2, 0, 2);
  latent_after   = notes_check(3, 4, 8'h71, 2);
  $display("LATENT blocks: frame 2 %0d with the old set, frames 3 and 4 %0d with the new set",
           latent_frame_2, latent_after);
  check(latent_frame_2 > 0, "no LATENT block in frame 2, the last before the swap");
  check(latent_after > 0, "no LATENT block after the swap");
  read_counter(C_TMR_CORRECTIONS, corrections);
  if (upset) begin
    check_value("upsets deposited", shadow_upsets, 1);
    check(corrections >= 1, "TMR_CORRECTIONS did not count the upset");
    error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  end else begin
    error_counters_zero();
  end
  u_sink.record = 1'b0;
  stream = u_sink.recorded;
endtask

task automatic test_latent_swap_upset();
  int unsigned clean[$];
  int unsigned upset[$];
  if (!RAD_HARD) fail("the shadow upset needs the RAD_HARD=1 build");
  latent_swap_upset_run(1'b0, clean);

  // the next reset starts the model afresh, so its findings are taken now
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches in the run without the upset", pm_errors()));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end

  latent_swap_upset_run(1'b1, upset);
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
// latent_degraded
// ----------------------------------------------------------------------------
// T1 of 8 words puts nearly every slice above level 0, and bursts of link
// backpressure push some higher. At E = 2 and level 1 the bound stays 2, so
// LATENT blocks remain cheap. The model checks max(E, 2^(L-1)) on every pixel.
task automatic test_latent_degraded();
  longint      degraded;
  bit [31:0]   status;
  int          latent_degraded;
  frame_note_t total;
  max_cycles = 300_000;
  latent_setup(128, 128, 2);
  reg_write(A_SH_RC_T12, (32'd600 << 16) | 32'd8);
  reg_write(A_SH_RC_T34, (32'd1200 << 16) | 32'd900);
  reg_write(A_SH_RC_T56, (32'd1800 << 16) | 32'd1500);
  reg_write(A_SH_RC_T7, 32'd2000);
  request_swap();
  u_sink.mode       = READY_BURSTS;
  u_sink.burst_low  = 400;
  u_sink.burst_high = 300;
  send_workload(PM_WL_BEAMLINE, 0, 8, 128, 128);
  drain(8);
  latent_report();

  read_counter(C_DEGRADED_SLICES, degraded);
  total = notes_total(0, 7);
  latent_degraded = total.latent_degraded;
  $display("degraded slices %0d of %0d, LATENT blocks above level 0 %0d", degraded,
           model_stat(PM_STAT_SLICES), latent_degraded);
  check(degraded > 0, "no slice was coded above level 0");
  check_value("DEGRADED_SLICES against the stream", degraded, model_stat(PM_STAT_DEGRADED));
  check(latent_degraded > 0, "no LATENT block was coded above level 0");
  check_value("LATENT blocks above level 0 against the model's count", model_stat(PM_STAT_LATENT_DEGRADED),
              latent_degraded);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_DEGRADED] == 1'b1, "IRQ_STATUS.DEGRADED not set");
  check_clean_run(8);
  model_coverage_check(8 * 16 * 16);
  void'(notes_check(0, 7, 0, 2));
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_latent(output bit found);
  found = 1'b1;
  case (base_name)
    "latent_e0":             fork test_latent_e(0); join
    "latent_e1":             fork test_latent_e(1); join
    "latent_e2":             fork test_latent_e(2); join
    "latent_e3":             fork test_latent_e(3); join
    "latent_custom_weights": fork test_latent_custom_weights(); join
    "latent_swap_in_flight": fork test_latent_swap_in_flight(); join
    "latent_swap_upset":     fork test_latent_swap_upset(); join
    "latent_degraded":       fork test_latent_degraded(); join
    default: found = 1'b0;
  endcase
endtask
