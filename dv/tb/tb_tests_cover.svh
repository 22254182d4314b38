// ============================================================================
// tb_tests_cover.svh : tests written for the test plan's cover points
// ============================================================================

// ----------------------------------------------------------------------------
// roi_change_sizes
// ----------------------------------------------------------------------------
// One block, the full picture and a non-square ROI, each changed to each of
// the other two at a frame boundary by a swap. Every frame after a change is
// all INTRA, and the model decodes every frame.
task automatic test_roi_change_sizes();
  int widths[7]  = '{8, 256, 64, 8, 64, 256, 8};
  int heights[7] = '{8, 256, 24, 8, 24, 256, 8};
  setup(widths[0], heights[0]);
  for (int n = 0; n < 7; n++) begin
    if (n > 0) set_roi(widths[n], heights[n]);
    u_source.send_frame(workload_frame(PM_WL_BEAMLINE, n, widths[n], heights[n]));
  end
  drain(7);
  report_stats();
  check_clean_run(7);
  reg_check(A_ACT_ROI, (32'd8 << 16) | 32'd8, "ACT_ROI");
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);
endtask

// ----------------------------------------------------------------------------
// poison_flip_rh0
// ----------------------------------------------------------------------------
// A flip in the single-copy poison map sets the bit of block (5, 3) between
// frames. The register parity error is reported once, and the block is forced
// INTRA at its next admission, which rewrites the map.
localparam int POISON_ROW = 5;
localparam int POISON_COL = 3;

event poison_upset;
int   poison_upsets = 0;

if (!RAD_HARD) begin : g_poison_upset
  always @(poison_upset) begin
    u_dut.u_refstore.u_poison.g_parity.copy0_q[POISON_ROW*32+POISON_COL] =
        ~u_dut.u_refstore.u_poison.g_parity.copy0_q[POISON_ROW*32+POISON_COL];
    poison_upsets++;
  end
end

task automatic test_poison_flip();
  if (RAD_HARD) begin
    fail("the poison map flip needs the RAD_HARD=0 build");
    return;
  end
  setup(ERR_WIDTH, ERR_HEIGHT);
  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  drain(2);
  error_counters_zero();
  log_count_check(0);

  -> poison_upset;
  pm_note_ref_ded(POISON_ROW, POISON_COL);
  wait_cycles(100);
  check_value("poison map flips deposited", poison_upsets, 1);
  counter_check(C_TMR_CORRECTIONS, 1);
  log_count_check(1);
  log_check(0, LOG_REG_PARITY, 0, 1);
  irq_status_check(7'h02);

  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  drain(3);
  u_source.send_frame(flat_frame(100, ERR_WIDTH, ERR_HEIGHT));
  drain(4);
  report_stats();
  check_clean_run(4);
  counter_check(C_TMR_CORRECTIONS, 1);
  error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  // forced: frame 0 all, then the refresh row of each frame and block (5, 3)
  counter_check(C_FORCED_INTRA_BLOCKS, 64 + 8 + 9 + 8);
  log_count_check(1);
endtask

// ----------------------------------------------------------------------------
// latent_cover_clamps
// ----------------------------------------------------------------------------
// The default set with W2[0][0] = 3 and W2[0][16] = -3. A flat step of 40
// takes the encoder's hidden unit 0 or 16 past 255 and the other below 0,
// latent 0 to its limit, and the decoder's units 0 and 16 past 255 and
// below 0. Four such frames on the new set's bank are followed, after a
// second swap, by a flat step of 7 on the other bank, which still holds the
// default set. Every slice port then changes bank between two consecutive
// blocks. The model checks every word and the reference.
localparam int CLAMP_ROI    = 64;
localparam int CLAMP_FRAMES = 6;

task automatic test_latent_cover_clamps();
  wset_t words;
  int    blocks;
  latent_setup(CLAMP_ROI, CLAMP_ROI, 1);
  default_set(words);
  set_w2(words, 0, 0, 3);
  set_w2(words, 0, 16, -3);
  words[IDX_SET_ID] = 32'h3A;
  load_shadow_set(words, "the clamp set");
  request_swap();
  for (int f = 0; f < 4; f++) u_source.send_frame(flat_frame((f % 2 == 0) ? 40 : 80, CLAMP_ROI, CLAMP_ROI));
  request_swap();
  u_source.send_frame(flat_frame(40, CLAMP_ROI, CLAMP_ROI));
  u_source.send_frame(flat_frame(47, CLAMP_ROI, CLAMP_ROI));
  drain(CLAMP_FRAMES);
  latent_report();

  blocks = (CLAMP_ROI / 8) * (CLAMP_ROI / 8);
  check_clean_run(CLAMP_FRAMES);
  model_coverage_check(CLAMP_FRAMES * blocks);
  void'(notes_check(0, 3, 8'h3A, 1));
  check(notes_check(4, 5, 0, 1) > 0, "no LATENT block in the flat step on the default set");
  error_counters_zero();
  irq_status_check(7'h00);

  // the cover points this test is written for
  for (int n = 0; n < 4; n++) begin
    check(u_cover.tally_clamp[n] > 0, $sformatf("hidden clamp %0d of cp_hidden_clamp not reached", n));
    check(u_cover.tally_bank_change[n] > 0, $sformatf("no bank change on slice port %0d", n));
  end
  $display("hidden clamps %p, bank changes by port %p", u_cover.tally_clamp, u_cover.tally_bank_change);
endtask

// ----------------------------------------------------------------------------
// norm_cover_exclusions, norm_cover_exclusions_rh0
// ----------------------------------------------------------------------------
// Flat frames at 128 x 32 with limits 0 and 1, so that every frame after the
// first is judged. Frame 2 reads an uncorrectable reference word in block
// (1, 5) and has a bad row in slice 3, frame 3 takes a slice parity error in
// block (2, 3), and a restart while frame 4 issues its first slice closes it
// with filler blocks. The RAD_HARD=0 build then flips a weight of the active
// bank, which STATUS shows in error, and frames 7 and 8 are coded on it.
// The model checks every end-of-frame word.
localparam int NCE_WIDTH  = 128;
localparam int NCE_HEIGHT = 32;
localparam int NCE_SET_ID = 8'h7A;

task automatic test_norm_cover_exclusions();
  frame_c    f;
  bit [31:0] value;
  int        frames;
  int        base_headers;
  int        targets[$];

  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  max_cycles = 300_000;
  reset_dut();
  flush_cycles = 64;
  reg_write(A_FLUSH_TIMEOUT, 32'd64);
  norm_load_limits(NCE_SET_ID, 0, 1);
  set_roi(NCE_WIDTH, NCE_HEIGHT);
  u_source.send_frame(flat_frame(40, NCE_WIDTH, NCE_HEIGHT));
  u_source.send_frame(flat_frame(47, NCE_WIDTH, NCE_HEIGHT));
  drain(2);

  // uncorrectable reference and a bad row
  ref_uncorrectable(1 * 8 + 4, 5);
  pm_note_ref_ded(1, 5);
  f = flat_frame(40, NCE_WIDTH, NCE_HEIGHT);
  f.row_fault[26] = ROW_BAD_CRC;
  u_source.send_frame(f);
  drain(3);

  // slice parity
  slice_watch = 1'b1;
  slice_plan_add(3, 2, 3, SLICE_ENC_L1, 2);
  u_source.send_frame(flat_frame(47, NCE_WIDTH, NCE_HEIGHT));
  drain(4);
  slice_watch = 1'b0;
  check_value("slice flips deposited", slice_flips, 1);

  // filler blocks
  base_headers = int'(headers_accepted);
  fork
    u_source.send_frame(flat_frame(40, NCE_WIDTH, NCE_HEIGHT));
    begin
      wait (int'(headers_accepted) > base_headers && u_source.frame_row >= 12);
      wait_cycles(40);
      reg_write(A_COMMAND, 32'h1);
      wait_restart_done();
    end
  join
  u_source.send_frame(flat_frame(47, NCE_WIDTH, NCE_HEIGHT));
  u_source.send_frame(flat_frame(40, NCE_WIDTH, NCE_HEIGHT));
  drain(7);
  frames = 7;
  check_value("aborted end-of-frame words", model_stat(PM_STAT_ABORTED), 1);

  // bank in error
  if (!RAD_HARD) begin
    reg_read(A_STATUS, value);
    weight_upset_bank = int'(value[0]);
    -> weight_upset;
    pm_note_weight_upset(NCE_SET_ID, frames);
    wait_cycles(20);
    reg_read(A_STATUS, value);
    check_value("STATUS bank error bits after the flip", value[5:4], 2'b01 << weight_upset_bank);
    u_source.send_frame(flat_frame(47, NCE_WIDTH, NCE_HEIGHT));
    u_source.send_frame(flat_frame(40, NCE_WIDTH, NCE_HEIGHT));
    drain(frames + 2);
    frames += 2;
    counter_check(C_TMR_CORRECTIONS, 1);
  end

  report_stats();
  latent_report();
  check_clean_run(frames);
  norm_counter_check(0, 0, "after the run");
  counter_check(C_REF_UNCORRECTABLE, 1);
  counter_check(C_ROW_CRC_ERRORS, 1);
  counter_check(C_SLICE_PARITY, 1);
  counter_check(C_RESTARTS, 1);
  error_counters_zero((32'(1) << C_REF_UNCORRECTABLE) | (32'(1) << C_ROW_CRC_ERRORS) |
                      (32'(1) << C_SLICE_PARITY) | (32'(1) << C_RESTARTS) | (32'(1) << C_DROPPED_BEATS) |
                      (32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS) |
                      (32'(1) << C_MISSING_SLICES) | (32'(1) << C_TMR_CORRECTIONS));

  // the exclusions this test is written for
  targets = '{u_cover.EXCL_SUBSTITUTED, u_cover.EXCL_REFERENCE, u_cover.EXCL_SLICE, u_cover.EXCL_FILLER};
  if (!RAD_HARD) targets.push_back(u_cover.EXCL_BANK);
  foreach (targets[i])
    check(u_cover.tally_norm_exclusion[targets[i]] > 0, $sformatf("exclusion %0d of cp_norm_exclusion not reached", targets[i]));
  $display("latent-norm exclusions reached %p, frame outcomes %p", u_cover.tally_norm_exclusion,
           u_cover.tally_norm_frame);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_cover(output bit found);
  found = 1'b1;
  case (base_name)
    "roi_change_sizes": fork test_roi_change_sizes(); join
    "poison_flip":      fork test_poison_flip(); join
    "latent_cover_clamps": fork test_latent_cover_clamps(); join
    "norm_cover_exclusions": fork test_norm_cover_exclusions(); join
    default: found = 1'b0;
  endcase
endtask
