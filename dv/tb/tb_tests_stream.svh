// ============================================================================
// tb_tests_stream.svh : streaming, ROI, refresh and rate-control tests
// ============================================================================

// ----------------------------------------------------------------------------
// Shared checks
// ----------------------------------------------------------------------------
task automatic check_clean_run(input int frames);
  /* verilator no_inline_task */
  check_frames_decoded(frames);
`ifndef PAG_NETLIST
  check_value("snapshots of the on-chip reference", snapshots_taken, frames);
`endif
  counter_check(C_FRAMES_IN, frames);
  counter_check(C_FRAMES_OUT, frames);
  counter_check(C_PACKETS, u_sink.packets);
  check_sequence(0);
endtask

function automatic void report_stats();
  /* verilator no_inline_task */
  $display("model: packets %0d, frames %0d, slices %0d exact %0d, blocks INTRA %0d RAW %0d SKIP %0d subst %0d, reference pixels %0d",
           model_stat(PM_STAT_PACKETS), model_stat(PM_STAT_FRAMES), model_stat(PM_STAT_SLICES),
           model_stat(PM_STAT_SLICES_EXACT), model_stat(PM_STAT_BLK_INTRA), model_stat(PM_STAT_BLK_RAW),
           model_stat(PM_STAT_BLK_SKIP), model_stat(PM_STAT_BLK_SUBST), model_stat(PM_STAT_REF_PIXELS));
endfunction

// ----------------------------------------------------------------------------
// smoke
// ----------------------------------------------------------------------------
// Three small frames from a random start state: stream, reference and a
// clean error state (no ECC event from never-written reference words).
task automatic test_smoke();
  setup(64, 64);
  send_workload(PM_WL_BEAMLINE, 0, 3, 64, 64);
  drain(3);
  report_stats();
  check_clean_run(3);
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), 3 * 64 * 64);
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);
  check(irq === 1'b0, "irq is set after a clean run");
endtask

// ----------------------------------------------------------------------------
// smoke_backpressure
// ----------------------------------------------------------------------------
// The smoke stimulus at 32 x 32 with the sink ready in about half the cycles.
// It is short enough to run on the netlist.
task automatic test_smoke_backpressure();
  longint stalls;
  setup(32, 32);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 50;
  stalls               = out_stall_total;
  send_workload(PM_WL_BEAMLINE, 0, 3, 32, 32);
  drain(3, 1'b1);
  report_stats();
  check_clean_run(3);
`ifndef PAG_NETLIST
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), 3 * 32 * 32);
`endif
  check(out_stall_total > stalls, "the sink never held a word back");
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);
  check(irq === 1'b0, "irq is set after a clean run");
endtask

// ----------------------------------------------------------------------------
// workload_200, workload_20
// ----------------------------------------------------------------------------
// Latent-norm limits recommended for the default set
localparam int WORKLOAD_NORM_BLOCK_LIMIT = 800;
localparam int WORKLOAD_NORM_FRAME_LIMIT = 16;
localparam int WORKLOAD_BEAM_OFF_FRAME   = 100;
localparam int WORKLOAD_SATURATED_FRAME  = 150;
localparam int WORKLOAD_SNAPSHOT_PERIOD  = 3000;

task automatic test_workload(input int frames);
  longint    degraded;
  real       ratio16;
  real       ratio12;
  bit [31:0] limits;
  bit        sent;
  setup();

  // the default set with its limits, swapped in by the first header
  limits = (32'(WORKLOAD_NORM_FRAME_LIMIT) << 16) | 32'(WORKLOAD_NORM_BLOCK_LIMIT);
  reg_write(A_SH_W_NORM_LIMITS, limits);
  pm_weight_word(0, IDX_NORM_LIMITS, limits);
  request_swap();
  flag_watch   = 1'b1;
  flag_verbose = 1'b0;
  flag_totals_clear();
  flag_polls.delete();

  measure_start();
  sent = 1'b0;
  fork
    begin
      send_workload(PM_WL_BEAMLINE, 0, frames, 256, 256);
      sent = 1'b1;
    end
    while (!sent) begin
      wait_cycles(WORKLOAD_SNAPSHOT_PERIOD);
      if (!sent) flag_poll_snapshot();
    end
  join
  drain(frames);
  measuring = 1'b0;
  report_stats();

  ratio16 = 16.0 * frames * 65536.0 / (real'(PACKET_BITS) * real'(u_sink.packets));
  ratio12 = 12.0 * frames * 65536.0 / (real'(PACKET_BITS) * real'(u_sink.packets));
  read_counter(C_DEGRADED_SLICES, degraded);
  $display("measured: frames %0d, packets %0d, ratio %.3f : 1 (12-bit %.3f : 1), input stall cycles %0d, degraded slices %0d (model %0d), peak output-buffer occupancy %0d",
           frames, u_sink.packets, ratio16, ratio12, measure_in_stall, degraded,
           model_stat(PM_STAT_DEGRADED), peak_occupancy);

  if (LATENT) begin
    longint blocks;
    blocks = model_stat(PM_STAT_BLK_INTRA) + model_stat(PM_STAT_BLK_RAW) + model_stat(PM_STAT_BLK_SKIP) +
             model_stat(PM_STAT_BLK_LATENT) + model_stat(PM_STAT_BLK_SUBST);
    $display("full build: frames %0d, ratio %.3f : 1, input stall cycles %0d, degraded slices %0d, model mismatches %0d (bound E = 1 on every pixel), LATENT blocks %0d of %0d",
             frames, ratio16, measure_in_stall, degraded, pm_errors(), model_stat(PM_STAT_BLK_LATENT), blocks);
    check(model_stat(PM_STAT_BLK_LATENT) > 0, "no LATENT block on the LATENT=1 build");
  end
  check_clean_run(frames);
  check_value("input stall cycles after the first header", measure_in_stall, 0);
  check_value("DEGRADED_SLICES", degraded, 0);
  check_value("degraded slices in the stream", model_stat(PM_STAT_DEGRADED), 0);
  if (frames >= 200) begin
    if (ratio16 < 4.5) fail($sformatf("compression ratio %.3f : 1 is below the 4.5 : 1 target", ratio16));
  end else begin
    $display("note: the 4.5 : 1 target applies to the 200-frame run");
  end

  // latent-norm flag of every frame against the model
  reg_check(A_ACT_W_NORM_LIMITS, LATENT ? limits : 32'h0, "ACT_W_NORM_LIMITS");
  $display("latent-norm limits: block %0d, frame %0d", WORKLOAD_NORM_BLOCK_LIMIT, WORKLOAD_NORM_FRAME_LIMIT);
  flag_final_check("latent-norm");
  flag_snapshot_check("after the last frame");
  flag_polls_check("latent-norm");
  check_value("end-of-frame words checked for the latent-norm bits", flag_checked, frames);
  if (LATENT && frames > WORKLOAD_SATURATED_FRAME) begin
    check(WORKLOAD_BEAM_OFF_FRAME inside {flag_flagged}, "the beam-off frame is not flagged");
    check(WORKLOAD_SATURATED_FRAME inside {flag_flagged}, "the saturated frame is not flagged");
  end
endtask

// ----------------------------------------------------------------------------
// flush_single_frame
// ----------------------------------------------------------------------------
// One frame, then silence. Its last packet must leave after the flush
// timeout: core time of the frame, the pipeline, the timeout and one packet.
task automatic test_flush_single_frame();
  longint last_beat;
  longint limit;
  longint packets;
  setup(64, 64);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));
  last_beat = cycle;
  limit     = 64 * 8 + 100 + flush_cycles + PACKET_WORDS + 200;
  while (pm_frames_decoded() < 1 && cycle < last_beat + limit) next_cycle();
  if (pm_frames_decoded() < 1)
    fail($sformatf("frame not decoded %0d cycles after its last input beat", limit));
  else
    $display("frame decoded %0d cycles after its last input beat", cycle - last_beat);
  check(model_stat(PM_STAT_PARTIAL_PACKETS) >= 1, "no partial packet closed the frame");
  packets = u_sink.packets;
  wait_cycles(4000);
  check_value("packets sent during the silence", u_sink.packets - packets, 0);
  check_clean_run(1);
endtask

// ----------------------------------------------------------------------------
// roi_one_block
// ----------------------------------------------------------------------------
// Every frame is one block, so each frame reads the block the previous one
// has just written.
task automatic test_roi_one_block();
  setup(8, 8);
  send_workload(PM_WL_BEAMLINE, 0, 6, 8, 8);
  for (int i = 0; i < 4; i++) u_source.send_frame(flat_frame(40 + (i % 2) * 9, 8, 8));
  drain(10);
  report_stats();
  check_clean_run(10);
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), 10 * 64);
endtask

// ----------------------------------------------------------------------------
// roi_odd
// ----------------------------------------------------------------------------
task automatic test_roi_odd();
  int widths[3]  = '{24, 256, 8};
  int heights[3] = '{40, 8, 256};
  int pixels;
  setup(widths[0], heights[0]);
  pixels = 0;
  for (int n = 0; n < 3; n++) begin
    if (n > 0) set_roi(widths[n], heights[n]);
    send_workload(PM_WL_BEAMLINE, 3 * n, 3, widths[n], heights[n]);
    pixels += 3 * widths[n] * heights[n];
  end
  drain(9);
  report_stats();
  check_clean_run(9);
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), pixels);
  reg_check(A_ACT_ROI, (32'd256 << 16) | 32'd8, "ACT_ROI");
endtask

// ----------------------------------------------------------------------------
// roi_change
// ----------------------------------------------------------------------------
// Each change is requested while the previous frame streams in. Growing the
// ROI reads never-written reference words, which must raise no ECC event.
task automatic test_roi_change();
  int widths[4]  = '{64, 128, 32, 256};
  int heights[4] = '{64, 96, 32, 256};
  int frames;
  setup(widths[0], heights[0]);
  frames = 0;
  for (int n = 0; n < 4; n++) begin
    for (int i = 0; i < 2; i++) begin
      frame_c f;
      f = workload_frame(PM_WL_BEAMLINE, frames, widths[n], heights[n]);
      frames++;
      if (i == 1 && n < 3) begin
        fork
          u_source.send_frame(f);
          begin
            wait (u_source.frame_row >= heights[n] / 2);
            set_roi(widths[n+1], heights[n+1]);
          end
        join
      end else begin
        u_source.send_frame(f);
      end
    end
  end
  drain(frames);
  report_stats();
  check_clean_run(frames);
  reg_check(A_ACT_ROI, (32'd256 << 16) | 32'd256, "ACT_ROI");
  error_counters_zero();
  log_count_check(0);
  irq_status_check(7'h00);
endtask

// ----------------------------------------------------------------------------
// refresh_rows
// ----------------------------------------------------------------------------
// Static and moving frames, then an ROI shrink below the refresh counter.
// Each frame after the first forces exactly its refresh row.
task automatic test_refresh_rows();
  int forced_slices;
  int forced_blocks;
  setup(64, 64);
  for (int i = 0; i < 6; i++) begin
    if (i % 2 == 0) u_source.send_frame(flat_frame(30, 64, 64));
    else u_source.send_frame(workload_frame(PM_WL_BEAMLINE, i, 64, 64));
  end
  set_roi(64, 32);
  for (int i = 0; i < 6; i++) begin
    if (i % 2 == 0) u_source.send_frame(flat_frame(30, 64, 32));
    else u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 6 + i, 64, 32));
  end
  drain(12);
  report_stats();
  forced_slices = (8 + 5) + (4 + 5);
  forced_blocks = 8 * forced_slices;
  check_clean_run(12);
  check_value("forced slices in the stream", model_stat(PM_STAT_FORCED_SLICES), forced_slices);
  counter_check(C_FORCED_INTRA_BLOCKS, forced_blocks);
endtask

// ----------------------------------------------------------------------------
// rate_control
// ----------------------------------------------------------------------------
// Low thresholds and long stretches of link backpressure raise the
// occupancy, so slices are coded above level 0.
task automatic test_rate_control();
  longint degraded;
  bit [31:0] status;
  setup();
  reg_write(A_SH_RC_T12, (32'd128 << 16) | 32'd64);
  reg_write(A_SH_RC_T34, (32'd256 << 16) | 32'd192);
  reg_write(A_SH_RC_T56, (32'd384 << 16) | 32'd320);
  reg_write(A_SH_RC_T7, 32'd448);
  set_roi(128, 128);
  u_sink.mode       = READY_BURSTS;
  u_sink.burst_low  = 1500;
  u_sink.burst_high = 300;
  for (int i = 0; i < 8; i++) begin
    if (i % 3 == 1) u_source.send_frame(workload_frame(PM_WL_NOISE, i, 128, 128));
    else u_source.send_frame(workload_frame(PM_WL_BEAMLINE, i, 128, 128));
  end
  drain(8);
  report_stats();
  read_counter(C_DEGRADED_SLICES, degraded);
  $display("degraded slices %0d of %0d", degraded, model_stat(PM_STAT_SLICES));
  check(degraded > 0, "no slice was coded above level 0");
  check_value("DEGRADED_SLICES against the stream", degraded, model_stat(PM_STAT_DEGRADED));
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_DEGRADED] == 1'b1, "IRQ_STATUS.DEGRADED not set");
  check_clean_run(8);
endtask

// ----------------------------------------------------------------------------
// noise_intra_backpressure
// ----------------------------------------------------------------------------
task automatic test_noise_intra_backpressure();
  setup();
  u_sink.mode = READY_HOLD;
  fork
    u_source.send_frame(workload_frame(PM_WL_NOISE, 0, 256, 256));
    begin
      wait_cycles(30000);
      u_sink.mode          = READY_RANDOM;
      u_sink.ready_percent = 70;
    end
  join
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 1, 256, 256));
  drain(2);
  report_stats();
  check_clean_run(2);
endtask

// ----------------------------------------------------------------------------
// saturated_beam_off
// ----------------------------------------------------------------------------
// The workload's beam-off (100) and saturated (150) frames with their
// neighbours, at full ROI with the link always ready.
task automatic test_saturated_beam_off();
  int     indices[8] = '{98, 99, 100, 101, 148, 149, 150, 151};
  longint degraded;
  setup();
  measure_start();
  for (int i = 0; i < 8; i++) u_source.send_frame(workload_frame(PM_WL_BEAMLINE, indices[i], 256, 256));
  drain(8);
  measuring = 1'b0;
  report_stats();
  read_counter(C_DEGRADED_SLICES, degraded);
  $display("measured: input stall cycles %0d, degraded slices %0d, peak output-buffer occupancy %0d",
           measure_in_stall, degraded, peak_occupancy);
  check_clean_run(8);
  check_value("DEGRADED_SLICES", degraded, 0);
  check_value("degraded slices in the stream", model_stat(PM_STAT_DEGRADED), 0);
  check_value("input stall cycles after the first header", measure_in_stall, 0);
endtask

// ----------------------------------------------------------------------------
// roi_tall_missing
// ----------------------------------------------------------------------------
// ROI 8 x 256: a frame delivers only slice 0 and the next header follows at
// once, so the next frame reads block (0, 0) right after its write-back.
task automatic test_roi_tall_missing();
  frame_c f;
  setup(8, 256);
  u_source.send_frame(flat_frame(10, 8, 256));
  f = flat_frame(10, 8, 256);
  f.pixel_override[3 * 256 + 4] = 50;
  f.rows    = 8;
  f.trailer = 1'b0;
  u_source.send_frame(f);
  u_source.send_frame(flat_frame(10, 8, 256));
  u_source.send_frame(flat_frame(10, 8, 256));
  drain(4);
  report_stats();
  check_clean_run(4);
  counter_check(C_TRUNCATED_FRAMES, 1);
  counter_check(C_MISSING_SLICES, 31);
  counter_check(C_MISSING_ROWS, 0);
endtask

// ----------------------------------------------------------------------------
// refresh_missing_slice
// ----------------------------------------------------------------------------
// Frames 1 to 30 deliver slice 0 only, so their refresh rows stay owed.
// Frame 31 owes row 31 and misses its last slice, and frame 32 must code
// that slice INTRA with the owed flag.
task automatic test_refresh_missing_slice();
  frame_c f;
  setup();
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 0, 256, 256));
  for (int i = 1; i <= 30; i++) begin
    f         = workload_frame(PM_WL_BEAMLINE, i, 256, 256);
    f.rows    = 8;
    f.trailer = 1'b0;
    u_source.send_frame(f);
  end
  f      = workload_frame(PM_WL_BEAMLINE, 31, 256, 256);
  f.rows = 248;
  u_source.send_frame(f);
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 32, 256, 256));
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 33, 256, 256));
  drain(34);
  report_stats();
  check_clean_run(34);
  // forced: frame 0 all, frame 31 rows 1 to 30, frame 32 rows 0 and 31, frame 33 row 1
  check_value("forced slices in the stream", model_stat(PM_STAT_FORCED_SLICES), 32 + 30 + 2 + 1);
  counter_check(C_FORCED_INTRA_BLOCKS, 32 * (32 + 30 + 2 + 1));
  counter_check(C_MISSING_SLICES, 30 * 31 + 1);
  counter_check(C_TRUNCATED_FRAMES, 31);
endtask

// ----------------------------------------------------------------------------
// packet_drop
// ----------------------------------------------------------------------------
// The sink loses one packet. The receiver must rebuild every pixel within
// the refresh period plus one frame.
task automatic test_packet_drop();
  setup(64, 64);
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 80;
  fork
    send_workload(PM_WL_BEAMLINE, 0, 20, 64, 64);
    begin
      wait (u_sink.packets >= 5);
      u_sink.drop_next = 1'b1;
    end
  join
  drain();
  report_stats();
  check_value("packets dropped by the sink", u_sink.dropped_packets, 1);
  check_value("sequence gaps seen by the model", model_stat(PM_STAT_SEQ_GAPS), 1);
  check_value("unknown pixels of the receiver", model_stat(PM_STAT_UNKNOWN_PIXELS), 0);
  check(pm_frames_decoded() >= 18, "fewer than 18 of 20 frames decoded after one lost packet");
  counter_check(C_FRAMES_OUT, 20);
  check_sequence(0);
endtask
