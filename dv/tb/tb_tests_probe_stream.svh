// ============================================================================
// tb_tests_probe_stream.svh : random stream, framing and link probes
// ============================================================================

// ----------------------------------------------------------------------------
// Stream walker
// ----------------------------------------------------------------------------
// Reads the recorded packets apart from the model: payload words in order,
// then frame headers, slice headers and block codes down to the word
// boundary of each slice.
typedef struct {
  int number;
  int set_id;
  int e;
  int causes;
  int width_blocks;
  int height_blocks;
  int first_slice;
  int slices;
  bit ended;
  int end_word;
} probe_frame_t;

typedef struct {
  int frame;
  int word;
  int index;
  int level;
  bit degraded;
  bit missing;
  bit owed;
  bit bad;
  int mask;
  int modes[5];
} probe_slice_t;

probe_frame_t probe_frames[$];
probe_slice_t probe_slices[$];
int unsigned  probe_payload[$];
int           probe_packet_lengths[$];
longint       probe_pos  = 0;
bit           probe_over = 1'b0;
int           probe_walk_errors = 0;

function automatic void probe_walk_error(input string text);
  /* verilator no_inline_task */
  probe_walk_errors++;
  if (probe_walk_errors <= 5) fail({"stream walk: ", text});
endfunction

function automatic int probe_bit();
  /* verilator no_inline_task */
  int        word;
  int        place;
  bit [31:0] value;
  word  = int'(probe_pos / 32);
  place = 31 - int'(probe_pos % 32);
  if (word >= probe_payload.size()) begin
    probe_over = 1'b1;
    return 0;
  end
  value = probe_payload[word];
  probe_pos++;
  return int'(value[place]);
endfunction

// B-Code word: pairs of continuation and information bit
function automatic int probe_ub();
  /* verilator no_inline_task */
  int value;
  int pairs;
  int more;
  value = 1;
  pairs = 0;
  do begin
    more  = probe_bit();
    value = (value << 1) | probe_bit();
    pairs++;
  end while (more == 1 && pairs < 12 && !probe_over);
  if (more == 1) probe_over = 1'b1;
  return value - 2;
endfunction

function automatic void probe_pairs();
  /* verilator no_inline_task */
  for (int j = 0; j < 32 && !probe_over; j++) begin
    int rank;
    rank = probe_ub();
    if (rank == 21) begin
      void'(probe_ub());
      void'(probe_ub());
    end else if (rank > 49) begin
      probe_over = 1'b1;
    end
  end
endfunction

function automatic void probe_blocks(input int width_blocks, inout probe_slice_t s);
  /* verilator no_inline_task */
  int block;
  block = 0;
  while (block < width_blocks && !probe_over) begin
    int mode;
    mode = probe_ub();
    case (mode)
      0, 1: begin
        probe_pairs();
        block++;
      end
      2: begin
        int run;
        run = probe_ub() + 1;
        if (run > width_blocks - block) probe_over = 1'b1;
        block += run;
      end
      3: begin
        for (int k = 0; k < 16; k++) void'(probe_ub());
        block++;
      end
      4: begin
        void'(probe_ub());
        probe_pairs();
        block++;
      end
      default: probe_over = 1'b1;
    endcase
    if (mode >= 0 && mode <= 4) s.modes[mode]++;
  end
  probe_pos = ((probe_pos + 31) / 32) * 32;
endfunction

// Payload of the recorded packets. Only complete packets are taken.
function automatic void probe_collect();
  /* verilator no_inline_task */
  int packets;
  probe_payload.delete();
  probe_packet_lengths.delete();
  packets = u_sink.recorded.size() / PACKET_WORDS;
  for (int p = 0; p < packets; p++) begin
    int length;
    length = int'(u_sink.recorded[p*PACKET_WORDS+1] & 32'hFFFF);
    probe_packet_lengths.push_back(length);
    if (length < 1 || length > 253) begin
      probe_walk_error($sformatf("packet %0d has payload length %0d", p, length));
      continue;
    end
    for (int k = 0; k < length; k++) probe_payload.push_back(u_sink.recorded[p*PACKET_WORDS+2+k]);
  end
endfunction

function automatic void probe_walk();
  /* verilator no_inline_task */
  int word;
  probe_frames.delete();
  probe_slices.delete();
  probe_collect();
  word       = 0;
  probe_over = 1'b0;
  while (word < probe_payload.size()) begin
    probe_frame_t f;
    bit [31:0]    w0;
    bit [31:0]    w3;
    w0 = probe_payload[word];
    if (w0[31:24] != 8'hF5) begin
      probe_walk_error($sformatf("payload word %0d is %08h where a frame header was expected", word, w0));
      return;
    end
    if (word + 4 > probe_payload.size()) return;
    w3              = probe_payload[word+3];
    f.number        = int'(probe_payload[word+1]);
    f.set_id        = int'(w0[23:16]);
    f.e             = int'(w0[15:14]);
    f.causes        = int'(w0[11:8]);
    f.width_blocks  = int'(w3[15:10]);
    f.height_blocks = int'(w3[9:4]);
    f.first_slice   = probe_slices.size();
    f.slices        = 0;
    f.ended         = 1'b0;
    f.end_word      = 0;
    word += 4;
    while (f.slices < f.height_blocks && word < probe_payload.size()) begin
      probe_slice_t s;
      bit [31:0]    h;
      h = probe_payload[word];
      if (h[31:28] != 4'hC) begin
        probe_walk_error($sformatf("frame %0d: payload word %0d is %08h where slice header %0d was expected",
                                   f.number, word, h, f.slices));
        return;
      end
      s.frame    = probe_frames.size();
      s.word     = word;
      s.index    = int'(h[23:19]);
      s.level    = int'(h[18:16]);
      s.degraded = h[15];
      s.missing  = h[14];
      s.owed     = h[13];
      s.bad      = h[12];
      s.mask     = int'(h[7:0]);
      s.modes    = '{0, 0, 0, 0, 0};
      word++;
      if (!s.missing) begin
        probe_pos = 32 * longint'(word);
        probe_blocks(f.width_blocks, s);
        if (probe_over) break;
        word = int'(probe_pos / 32);
      end
      probe_slices.push_back(s);
      f.slices++;
    end
    if (probe_over || f.slices < f.height_blocks || word >= probe_payload.size()) begin
      probe_frames.push_back(f);
      return;
    end
    w0         = probe_payload[word];
    f.end_word = int'(w0);
    if (w0[31:24] != 8'hE0)
      probe_walk_error($sformatf("frame %0d: payload word %0d is %08h where the end word was expected",
                                 f.number, word, w0));
    f.ended = 1'b1;
    word++;
    probe_frames.push_back(f);
  end
endfunction

function automatic int probe_ended_frames();
  /* verilator no_inline_task */
  int n;
  n = 0;
  foreach (probe_frames[i]) n += probe_frames[i].ended;
  return n;
endfunction

// Counters that follow from the walked stream alone: every block of a slice
// with the owed or bad-row flag is forced INTRA.
task automatic probe_stream_counters();
  /* verilator no_inline_task */
  longint forced;
  longint missing;
  longint degraded;
  forced   = 0;
  missing  = 0;
  degraded = 0;
  foreach (probe_slices[i]) begin
    probe_slice_t s;
    s = probe_slices[i];
    missing  += s.missing;
    degraded += s.level > 0;
    if (s.missing || !(s.owed || s.bad)) continue;
    forced += probe_frames[s.frame].width_blocks;
    if (s.modes[0] != probe_frames[s.frame].width_blocks)
      fail($sformatf("frame %0d slice %0d: forced slice with %0d INTRA mode words for %0d blocks",
                     probe_frames[s.frame].number, s.index, s.modes[0], probe_frames[s.frame].width_blocks));
  end
  counter_check(C_FORCED_INTRA_BLOCKS, forced);
  counter_check(C_MISSING_SLICES, missing);
  counter_check(C_DEGRADED_SLICES, degraded);
  counter_check(C_FRAMES_OUT, probe_ended_frames());
endtask

task automatic probe_record_start();
  u_sink.recorded.delete();
  u_sink.record = 1'b1;
endtask

// ----------------------------------------------------------------------------
// Frames with counted containers
// ----------------------------------------------------------------------------
// The beamline workload can hold a container above 4,095, which counts in
// SATURATED_PIXELS, so the containers of every frame sent are counted first.
// Saturated containers sent
longint probe_saturated_sent = 0;

task automatic probe_send(input frame_c f);
  /* verilator no_inline_task */
  probe_saturated_sent += count_saturated(f);
  u_source.send_frame(f);
endtask

// Every error counter is 0 but for those in the mask and SATURATED_PIXELS,
// which must equal the count of the frames sent.
task automatic probe_errors_zero(input bit [31:0] except = 32'h0);
  /* verilator no_inline_task */
  counter_check(C_SATURATED_PIXELS, probe_saturated_sent);
  error_counters_zero(except | (32'(1) << C_SATURATED_PIXELS));
endtask

// ----------------------------------------------------------------------------
// Output port monitor
// ----------------------------------------------------------------------------
// Once the ports are open the link always offers a word, an idle word when
// no packet is ready.
bit     probe_valid_watch = 1'b0;
longint probe_valid_low   = 0;
longint probe_valid_first = -1;

always @(posedge clk) begin
  if (probe_valid_watch && rst_n === 1'b1 && m_axis_tvalid !== 1'b1) begin
    if (probe_valid_low == 0) probe_valid_first = cycle;
    probe_valid_low++;
  end
end

function automatic void probe_valid_check();
  if (probe_valid_low != 0)
    fail($sformatf("m_axis_tvalid low in %0d cycles after the ports opened, first at cycle %0d",
                   probe_valid_low, probe_valid_first));
endfunction

// ----------------------------------------------------------------------------
// Input tlast noise
// ----------------------------------------------------------------------------
// The parser ignores s_axis_tlast, so it is driven at random on every beat.
bit probe_tlast_noise = 1'b0;

always @(negedge clk) begin
  if (probe_tlast_noise) u_source.s_axis_tlast = 1'($urandom_range(1));
end

// ----------------------------------------------------------------------------
// Link ready patterns
// ----------------------------------------------------------------------------
localparam int PR_ALWAYS     = 0;
localparam int PR_PULSES     = 1;  // single low cycles
localparam int PR_AT_LAST    = 2;  // held on word 255
localparam int PR_AFTER_LAST = 3;  // held on the word after word 255
localparam int PR_LONG       = 4;  // holds of thousands of cycles
localparam int PR_TOGGLE     = 5;
localparam int PR_MIXED      = 6;
localparam int PR_IDLE_HOLD  = 7;  // idle words held, so packets become ready behind them

int probe_ready_pattern = PR_ALWAYS;
bit probe_ready_run     = 1'b0;
int probe_boundary_holds = 0;
int probe_idle_then_sync = 0;  // sync words taken right after an idle word that was held

// The sink takes its mode at the next edge, so the hold decision is made
// one cycle ahead from the word that will be offered then.
task automatic probe_ready_driver();
  int hold;
  int toggle;
  bit idle_held;
  bit after_held_idle;
  hold            = 0;
  toggle          = 0;
  idle_held       = 1'b0;
  after_held_idle = 1'b0;
  while (probe_ready_run) begin
    int  offered;
    int  next_offered;
    bit  taken;
    int  pattern;
    @(posedge clk);
    #1;
    taken = (m_axis_tvalid === 1'b1) && (m_axis_tready === 1'b1);
    if (u_sink.in_packet) offered = u_sink.packet_index;
    else if (m_axis_tvalid === 1'b1 && m_axis_tdata[31:16] == 16'h1ACF) offered = 0;
    else offered = -1;
    if (taken) begin
      if (offered == 0 && after_held_idle) probe_idle_then_sync++;
      after_held_idle = (offered == -1) && idle_held;
      idle_held       = 1'b0;
    end else if (m_axis_tvalid === 1'b1 && offered == -1) begin
      idle_held = 1'b1;
    end
    if (!taken) next_offered = offered;
    else if (offered == 255) next_offered = 256;
    else if (offered >= 0) next_offered = offered + 1;
    else next_offered = -1;

    pattern = probe_ready_pattern;
    if (pattern == PR_MIXED) pattern = ($urandom_range(5) == 5) ? PR_IDLE_HOLD : 1 + $urandom_range(4);
    if (hold > 0) begin
      hold--;
    end else begin
      case (pattern)
        PR_PULSES: if ($urandom_range(99) < 25) hold = 1;
        PR_AT_LAST:
          if (next_offered == 255) begin
            hold = 1 + $urandom_range(30);
            probe_boundary_holds++;
          end
        PR_AFTER_LAST:
          if (next_offered == 256) begin
            hold = 1 + $urandom_range(30);
            probe_boundary_holds++;
          end
        PR_LONG:   if ($urandom_range(9999) < 3) hold = 2000 + $urandom_range(3000);
        PR_TOGGLE: begin
          toggle = 1 - toggle;
          hold   = toggle;
        end
        PR_IDLE_HOLD:
          if (next_offered == -1 && $urandom_range(99) < 30) hold = 1 + $urandom_range(6);
        default: hold = 0;
      endcase
    end
    u_sink.mode = (hold > 0) ? READY_HOLD : READY_ALWAYS;
  end
  u_sink.mode = READY_ALWAYS;
endtask

// ----------------------------------------------------------------------------
// Frame of random input beats
// ----------------------------------------------------------------------------
localparam int PF_OK        = 0;
localparam int PF_BAD_CRC   = 1;
localparam int PF_SHORT     = 2;
localparam int PF_LONG      = 3;
localparam int PF_INDEX     = 4;

localparam int PC_TRAILER   = 0;   // closed by its trailer
localparam int PC_HEADER    = 1;   // closed by the next header
localparam int PC_TIMEOUT   = 2;   // closed by the idle timeout

typedef struct {
  longint crc;
  longint length;
  longint index;
  longint missing_rows;
  longint missing_slices;
  longint truncated;
  longint gaps;
  longint trailer_mismatches;
  longint dropped;
  longint saturated;
  longint headers;
  longint logged;
  longint log_collisions;
} probe_counts_t;

probe_counts_t probe_expect;
crc32_c        probe_crc = new();

function automatic void probe_counts_clear();
  probe_expect = '{default: 0};
endfunction

function automatic bit [127:0] probe_data_beat(input int y, input int j, input int width,
                                               input int saturate_lane);
  /* verilator no_inline_task */
  bit [127:0] beat;
  for (int i = 0; i < 8; i++) begin
    int x;
    int value;
    x = 8 * j + i;
    // only the lanes drawn below carry containers above 4,095
    if (x < width && y < 256) value = pm_wl_container(y, x);
    else value = $urandom_range(4095);
    if (value > 4095) value = 4095;
    if (i == saturate_lane) value = 4096 + $urandom_range(61439);
    beat[16*i+:16] = 16'(value);
  end
  return beat;
endfunction

// One row at position y: data beats, then its row end unless partial
task automatic probe_row(input int y, input int width, input int beats, input int fault,
                         input bit row_end, input bit may_saturate, input int gap);
  /* verilator no_inline_task */
  bit [31:0]  crc;
  bit [127:0] beat;
  crc = 32'hFFFF_FFFF;
  for (int j = 0; j < beats; j++) begin
    int lane;
    lane = -1;
    if (may_saturate && fault == PF_OK && row_end && j < width / 8 && $urandom_range(99) < 3) begin
      lane = $urandom_range(7);
      probe_expect.saturated++;
    end
    beat = probe_data_beat(y, j, width, lane);
    crc  = probe_crc.add_beat(crc, beat);
    u_source.send_beat(0, beat, gap);
  end
  if (!row_end) return;
  crc  = ~crc;
  beat        = {$urandom, $urandom, $urandom, $urandom};
  beat[7:0]   = 8'((fault == PF_INDEX) ? (y + 1 + $urandom_range(200)) % 256 : y);
  beat[63:32] = (fault == PF_BAD_CRC) ? crc ^ (32'h1 << $urandom_range(31)) : crc;
  u_source.send_beat(2, beat, gap);
endtask

// A random frame at the given ROI. The expected counts follow section 3.4
// of the specification: rows are counted by arrival, a slice with any beat
// is present, its rows not completed are missing.
task automatic probe_random_frame(input int width, input int height, input int index,
                                  input int idle_timeout, inout int timeouts_left,
                                  inout int previous_number, input bit first_frame,
                                  output int close, input bit next_follows);
  bit [127:0] beat;
  int         number;
  int         rows;
  int         partial;
  int         extra_rows;
  int         gap;
  int         draw;
  int         row_beats;
  bit         slice_touched[32];
  bit         truncated;
  bit         last_row_bad;
  int         fault_percent;
  int         tail_beats;

  // frame number and gap
  // The first number lies close below the 32-bit wrap on odd seeds.
  if (first_frame) number = (seed % 2) ? -1 - $urandom_range(20) : $urandom;
  else number = previous_number + 1;
  if (!first_frame && $urandom_range(99) < 12) begin
    number += 1 + $urandom_range(4);
    probe_expect.gaps++;
    probe_expect.logged++;
  end
  previous_number = number;
  probe_expect.headers++;

  // shape
  rows       = height;
  partial    = 0;
  extra_rows = 0;
  close      = PC_TRAILER;
  draw       = $urandom_range(99);
  row_beats  = width / 8;
  if (draw < 12) begin
    rows    = $urandom_range(height - 1);
    partial = ($urandom_range(1) == 1) ? $urandom_range(row_beats) : 0;
  end else if (draw < 24 && next_follows) begin
    close   = PC_HEADER;
    rows    = $urandom_range(height);
    partial = (rows < height && $urandom_range(1) == 1) ? $urandom_range(row_beats) : 0;
  end else if (draw < 30 && timeouts_left > 0) begin
    close   = PC_TIMEOUT;
    rows    = $urandom_range(height - 1);
    partial = ($urandom_range(1) == 1) ? 1 + $urandom_range(row_beats - 1) : 0;
    timeouts_left--;
  end else if (draw < 40) begin
    extra_rows = 1 + $urandom_range(1);
  end
  gap = ($urandom_range(3) == 0) ? 0 : 4 * $urandom_range(6);

  fault_percent = ($urandom_range(2) == 0) ? 0 : 2 + $urandom_range(8);
  pm_wl_frame(($urandom_range(9) == 0) ? PM_WL_NOISE : PM_WL_BEAMLINE, seed, index, width, height);
  beat        = '0;
  beat[31:0]  = 32'(number);
  beat[79:32] = {$urandom, 16'(index)};
  beat[127:80] = {$urandom, 16'(index)};
  u_source.send_beat(1, beat, gap);

  foreach (slice_touched[s]) slice_touched[s] = 1'b0;
  last_row_bad = 1'b0;

  // complete rows, some of them bad
  for (int y = 0; y < rows; y++) begin
    int fault;
    int beats;
    fault = PF_OK;
    if ($urandom_range(99) < fault_percent) fault = 1 + $urandom_range(3);
    case (fault)
      PF_SHORT: beats = $urandom_range(row_beats - 1);
      PF_LONG:  beats = row_beats + 1 + $urandom_range(2);
      default:  beats = row_beats;
    endcase
    case (fault)
      PF_BAD_CRC: probe_expect.crc++;
      PF_SHORT:   probe_expect.length++;
      PF_LONG:    probe_expect.length++;
      PF_INDEX:   probe_expect.index++;
      default: ;
    endcase
    if (fault != PF_OK) probe_expect.logged++;
    last_row_bad = (fault != PF_OK) && (y == rows - 1) && partial == 0 && extra_rows == 0;
    if (beats > row_beats) probe_expect.dropped += beats - row_beats;
    slice_touched[y/8] = 1'b1;
    probe_row(y, width, beats, fault, 1'b1, 1'b1, gap);
  end

  // beats of the next row, no row end
  if (partial > 0) begin
    slice_touched[rows/8] = 1'b1;
    probe_row(rows, width, partial, PF_OK, 1'b0, 1'b0, gap);
  end

  // rows past the ROI height are dropped whole, also a last one without
  // its row end
  for (int r = 0; r < extra_rows; r++) begin
    probe_expect.dropped += row_beats + 1;
    probe_row(height + r, width, row_beats, PF_OK, 1'b1, 1'b0, gap);
  end
  if (rows == height && close != PC_HEADER && $urandom_range(9) == 0) begin
    tail_beats = 1 + $urandom_range(row_beats);
    probe_expect.dropped += tail_beats;
    probe_row(height + extra_rows, width, tail_beats, PF_OK, 1'b0, 1'b0, gap);
  end

  // missing rows and slices at the close
  truncated = rows < height;
  if (truncated) begin
    probe_expect.truncated++;
    probe_expect.logged++;
  end
  for (int s = 0; s < height / 8; s++) begin
    if (!slice_touched[s]) begin
      probe_expect.missing_slices++;
      continue;
    end
    for (int r = 8 * s; r < 8 * s + 8; r++) if (r >= rows) probe_expect.missing_rows++;
  end

  case (close)
    PC_TRAILER: begin
      beat       = {$urandom, $urandom, $urandom, $urandom};
      beat[31:0] = 32'(number);
      if ($urandom_range(99) < 15) begin
        beat[31:0] = 32'(number) ^ (32'h1 << $urandom_range(31));
        probe_expect.trailer_mismatches++;
        probe_expect.logged++;
      end
      u_source.send_beat(3, beat, gap);
      if (truncated && beat[31:0] != 32'(number)) probe_expect.log_collisions++;
      if (last_row_bad && (truncated || beat[31:0] != 32'(number))) probe_expect.log_collisions++;

      // stray beats out of frame
      if ($urandom_range(99) < 20) begin
        int stray;
        int stray_kinds[3] = '{0, 2, 3};
        stray = 1 + $urandom_range(2);
        for (int k = 0; k < stray; k++) begin
          beat = {$urandom, $urandom, $urandom, $urandom};
          u_source.send_beat(stray_kinds[$urandom_range(2)], beat, gap);
        end
        probe_expect.dropped += stray;
      end
    end
    PC_TIMEOUT: begin
      u_source.idle(idle_timeout + 40);
      if ($urandom_range(1) == 0) begin
        u_source.send_beat(0, {$urandom, $urandom, $urandom, $urandom}, gap);
        probe_expect.dropped++;
      end
    end
    default: ;
  endcase

  // The next header closes the frame and may report its gap in the same
  // cycle, as may a bad row just before it.
  if (close == PC_HEADER) probe_expect.log_collisions += truncated + last_row_bad;
endtask

// ----------------------------------------------------------------------------
// probe_framing
// ----------------------------------------------------------------------------
// Seeded random frames at a random small ROI: short, long, bad-CRC and
// wrong-index rows, zero-beat rows, frames ended early by trailer, header or
// idle timeout, rows past the ROI height, stray beats, trailer and
// frame-number faults, saturated containers, input gaps and random link
// backpressure. The model checks every output word, and the counters are
// compared with counts kept by the generator.
localparam int PROBE_IDLE_TIMEOUT = 300;

task automatic test_probe_framing();
  int            width;
  int            height;
  int            frames;
  int            timeouts_left;
  int            previous_number;
  int            close;
  bit [31:0]     status;
  bit [31:0]     log_status;
  longint        logged_low;
  longint        logged_high;
  longint        expected_entries_low;
  longint        expected_entries_high;
  bit            input_error;

  width  = 8 * (1 + $urandom_range(7));
  height = 8 * (1 + $urandom_range(5));
  frames = 40;
  $display("probe_framing: ROI %0d x %0d, %0d frames", width, height, frames);
  setup(width, height, 64, PROBE_IDLE_TIMEOUT);
  probe_counts_clear();
  probe_record_start();
  probe_valid_watch = 1'b1;
  probe_tlast_noise = 1'b1;
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 40 + $urandom_range(60);

  // beats before the first header
  for (int k = 0; k < 2; k++) u_source.send_beat($urandom_range(1) * 2, {4{$urandom}});
  probe_expect.dropped += 2;

  timeouts_left   = 2;
  previous_number = 0;
  for (int i = 0; i < frames; i++) begin
    probe_random_frame(width, height, i, PROBE_IDLE_TIMEOUT, timeouts_left, previous_number,
                       i == 0, close, i < frames - 1);
  end
  u_source.idle(PROBE_IDLE_TIMEOUT + 40);
  probe_tlast_noise = 1'b0;
  drain(int'(probe_expect.headers));
  probe_valid_watch = 1'b0;
  report_stats();
  $display("probe_framing: expected CRC %0d, length %0d, index %0d, missing rows %0d, missing slices %0d, truncated %0d, gaps %0d, trailer mismatches %0d, dropped %0d, saturated %0d",
           probe_expect.crc, probe_expect.length, probe_expect.index, probe_expect.missing_rows,
           probe_expect.missing_slices, probe_expect.truncated, probe_expect.gaps,
           probe_expect.trailer_mismatches, probe_expect.dropped, probe_expect.saturated);

  check_frames_decoded(int'(probe_expect.headers));
  check_sequence(0);
  counter_check(C_FRAMES_IN, probe_expect.headers);
  counter_check(C_FRAMES_OUT, probe_expect.headers);
  counter_check(C_PACKETS, u_sink.packets);
  counter_check(C_ROW_CRC_ERRORS, probe_expect.crc);
  counter_check(C_ROW_LENGTH_ERRORS, probe_expect.length);
  counter_check(C_ROW_INDEX_ERRORS, probe_expect.index);
  counter_check(C_MISSING_ROWS, probe_expect.missing_rows);
  counter_check(C_MISSING_SLICES, probe_expect.missing_slices);
  counter_check(C_TRUNCATED_FRAMES, probe_expect.truncated);
  counter_check(C_FRAME_GAPS, probe_expect.gaps);
  counter_check(C_TRAILER_MISMATCHES, probe_expect.trailer_mismatches);
  counter_check(C_DROPPED_BEATS, probe_expect.dropped);
  counter_check(C_SATURATED_PIXELS, probe_expect.saturated);
  error_counters_zero((32'(1) << C_ROW_CRC_ERRORS) | (32'(1) << C_ROW_LENGTH_ERRORS) |
                      (32'(1) << C_ROW_INDEX_ERRORS) | (32'(1) << C_MISSING_ROWS) |
                      (32'(1) << C_FRAME_GAPS) | (32'(1) << C_TRUNCATED_FRAMES) |
                      (32'(1) << C_TRAILER_MISMATCHES) | (32'(1) << C_DROPPED_BEATS) |
                      (32'(1) << C_SATURATED_PIXELS) | (32'(1) << C_MISSING_SLICES));
  probe_valid_check();
  probe_walk();
  check_value("frames walked", probe_ended_frames(), probe_expect.headers);
  probe_stream_counters();

  // log fill and alarm bits
  logged_low            = probe_expect.logged - probe_expect.log_collisions;
  logged_high           = probe_expect.logged;
  expected_entries_low  = (logged_low > LOG_ENTRIES) ? LOG_ENTRIES : logged_low;
  expected_entries_high = (logged_high > LOG_ENTRIES) ? LOG_ENTRIES : logged_high;
  reg_read(A_LOG_STATUS, log_status);
  if (longint'(log_status[4:0]) < expected_entries_low || longint'(log_status[4:0]) > expected_entries_high)
    fail($sformatf("LOG_STATUS holds %0d entries, expected %0d to %0d", log_status[4:0],
                   expected_entries_low, expected_entries_high));
  if (logged_low > LOG_ENTRIES && log_status[8] !== 1'b1) fail("LOG_STATUS overflow clear with more errors than entries");
  if (logged_high <= LOG_ENTRIES && log_status[8] !== 1'b0) fail("LOG_STATUS overflow set with no more errors than entries");
  input_error = probe_expect.logged > 0;
  reg_read(A_IRQ_STATUS, status);
  check_value("IRQ_STATUS.INPUT_ERROR", status[IRQ_INPUT_ERROR], input_error);
  check_value("IRQ_STATUS.LOG_OVERFLOW", status[IRQ_LOG_OVERFLOW], log_status[8]);
  check_value("IRQ_STATUS.DEGRADED", status[IRQ_DEGRADED], model_stat(PM_STAT_DEGRADED) > 0);
  check_value("IRQ_STATUS other bits", status & 32'h66, 0);
endtask

// ----------------------------------------------------------------------------
// probe_idle_random
// ----------------------------------------------------------------------------
// An idle timeout of a few cycles against random input gaps closes frames
// at random places: after the header, inside rows, between rows and before
// the trailer. The testbench closes its copy of the frame at the same edge,
// so the model checks every closure to the cycle.
task automatic test_probe_idle_random();
  int     timeout;
  int     frames;
  int     gap_base[4] = '{7, 16, 26, 34};  // about half the frames closed early
  longint dropped;
  longint truncated;
  timeout = 2 + $urandom_range(3);
  frames  = 30;
  max_cycles = 200_000;
  setup(32, 32, 64, timeout);
  probe_record_start();
  probe_valid_watch    = 1'b1;
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 80;
  for (int i = 0; i < frames; i++) begin
    frame_c f;
    f = workload_frame(PM_WL_BEAMLINE, i, 32, 32);
    f.gap_percent = gap_base[timeout-2] - 3 + $urandom_range(6);
    u_source.send_frame(f);
  end
  u_source.idle(timeout + 10);
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  $display("idle timeout %0d cycles: %0d closures, %0d truncated frames, %0d dropped beats", timeout, timeouts_seen,
           model_stat(PM_STAT_TRUNCATED), model_stat(PM_STAT_DROPPED_BEATS));
  check(timeouts_seen >= 5, "fewer than five frames closed by the idle timeout");
  check_frames_decoded(frames);
  check_sequence(0);
  counter_check(C_FRAMES_IN, frames);
  read_counter(C_TRUNCATED_FRAMES, truncated);
  check_value("TRUNCATED_FRAMES against the end words", truncated, model_stat(PM_STAT_TRUNCATED));
  read_counter(C_DROPPED_BEATS, dropped);
  check_value("DROPPED_BEATS against the model's parser", dropped, model_stat(PM_STAT_DROPPED_BEATS));
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_rate_levels
// ----------------------------------------------------------------------------
// Thresholds of 0 and 4,095 make the level independent of the occupancy,
// which never exceeds the 2,048 words of the output buffer: L is the number
// of thresholds at 0, in any order. E changes with each set, so the slice
// bound max(E, 2^(L-1)) takes both sides.
task automatic test_probe_rate_levels();
  localparam int SETS = 9;
  bit [6:0] zero_sets[SETS] = '{7'b0000000, 7'b0000001, 7'b0000111, 7'b1111111, 7'b1000000,
                                7'b1111110, 7'b1010101, 7'b0110000, 7'b0011110};
  int       expected_level[int];
  int       expected_e[int];
  int       width;
  int       height;
  int       frames;
  int       degraded;
  int       checked;
  bit [31:0] status;

  width  = 128;
  height = 32;
  max_cycles = 200_000;
  setup();
  probe_record_start();
  probe_valid_watch = 1'b1;
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 70;
  frames = 0;
  for (int n = 0; n < SETS; n++) begin
    bit [11:0] t[7];
    int        level;
    int        e;
    level = 0;
    for (int k = 0; k < 7; k++) begin
      t[k] = zero_sets[n][k] ? 12'd0 : 12'd4095;
      level += zero_sets[n][k];
    end
    e = LATENT ? $urandom_range(3) : 0;
    if (n == 0) reg_write(A_SH_ROI, (32'(height) << 16) | 32'(width));
    reg_write(A_SH_CODING, 32'(e));
    reg_write(A_SH_RC_T12, {4'h0, t[1], 4'h0, t[0]});
    reg_write(A_SH_RC_T34, {4'h0, t[3], 4'h0, t[2]});
    reg_write(A_SH_RC_T56, {4'h0, t[5], 4'h0, t[4]});
    reg_write(A_SH_RC_T7, {20'h0, t[6]});
    reg_write(A_COMMAND, 32'h2);
    for (int i = 0; i < 3; i++) begin
      frame_c f;
      if (i < 2 || n % 3 == 0) f = workload_frame(PM_WL_BEAMLINE, 3 * n + i, width, height);
      else if (n % 3 == 1) f = flat_frame(4095, width, height);
      else f = workload_frame(PM_WL_NOISE, 3 * n + i, width, height);
      expected_level[f.number] = level;
      expected_e[f.number]     = e;
      u_source.send_frame(f);
      frames++;
    end
    $display("threshold set %0d: zero mask %07b, level %0d, E %0d", n, zero_sets[n], level, e);
  end
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  $display("LATENT blocks %0d, of them above level 0 %0d", model_stat(PM_STAT_BLK_LATENT),
           model_stat(PM_STAT_LATENT_DEGRADED));
  check_clean_run(frames);

  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  degraded = 0;
  checked  = 0;
  foreach (probe_slices[i]) begin
    probe_slice_t s;
    probe_frame_t f;
    s = probe_slices[i];
    f = probe_frames[s.frame];
    if (!expected_level.exists(f.number)) begin
      fail($sformatf("frame %0d in the stream was not sent", f.number));
      continue;
    end
    degraded += s.level > 0;
    if (s.missing) continue;
    checked++;
    if (s.level != expected_level[f.number])
      fail($sformatf("frame %0d slice %0d: level %0d, expected %0d", f.number, s.index, s.level,
                     expected_level[f.number]));
  end
  foreach (probe_frames[i]) begin
    if (expected_e.exists(probe_frames[i].number))
      check_value($sformatf("E in the header of frame %0d", probe_frames[i].number), probe_frames[i].e,
                  expected_e[probe_frames[i].number]);
  end
  check_value("slices checked", checked, frames * height / 8);
  counter_check(C_DEGRADED_SLICES, degraded);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_DEGRADED] == 1'b1, "IRQ_STATUS.DEGRADED not set");
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_rate_held
// ----------------------------------------------------------------------------
// The link is held from an empty output buffer until the buffer has filled,
// so the occupancy when a slice is admitted is at most the number of stream
// words ahead of its header since the buffer was empty. Thresholds above
// the 2,048 words of the buffer, whose low 11 bits alone would be reached,
// must never count. Monotone thresholds must give no level above the
// thresholds that the words ahead of the slice reach.
task automatic probe_set_thresholds(input bit [11:0] t[7]);
  /* verilator no_inline_task */
  reg_write(A_SH_RC_T12, {4'h0, t[1], 4'h0, t[0]});
  reg_write(A_SH_RC_T34, {4'h0, t[3], 4'h0, t[2]});
  reg_write(A_SH_RC_T56, {4'h0, t[5], 4'h0, t[4]});
  reg_write(A_SH_RC_T7, {20'h0, t[6]});
endtask

task automatic probe_hold_until_full(input int frames_first, input int frames, input int index);
  bit [31:0] status;
  int        waited;
  u_sink.mode = READY_HOLD;
  fork
    for (int i = 0; i < frames; i++)
      probe_send(workload_frame((i % 2) ? PM_WL_BEAMLINE : PM_WL_NOISE, index + i, 128, 128));
  join_none
  waited = 0;
  do begin
    wait_cycles(500);
    waited += 500;
    reg_read(A_STATUS, status);
  end while (status[27:16] < 12'd2000 && waited < 60000);
  $display("output buffer holds %0d words after %0d cycles with the link held", status[27:16], waited);
  check(status[27:16] >= 12'd2000, "the output buffer did not fill behind the held link");
  wait_cycles(3000);
  u_sink.mode = READY_ALWAYS;
  wait (u_source.jobs_done == u_source.jobs_submitted);
  drain(frames_first + frames);
endtask

task automatic test_probe_rate_held();
  bit [11:0] high[7] = '{12'd2049, 12'd2560, 12'd3072, 12'd3584, 12'd4000, 12'd4095, 12'd4095};
  bit [11:0] steps[7] = '{12'd256, 12'd512, 12'd768, 12'd1024, 12'd1280, 12'd1536, 12'd1792};
  int        frames_a;
  int        frames_b;
  int        first_b;
  int        start_b;
  int        top_level;
  int        checked;
  max_cycles = 400_000;
  setup();
  probe_record_start();
  probe_valid_watch = 1'b1;

  // thresholds above the buffer size
  reg_write(A_SH_ROI, (32'd128 << 16) | 32'd128);
  probe_set_thresholds(high);
  reg_write(A_COMMAND, 32'h2);
  frames_a = 3;
  probe_hold_until_full(0, frames_a, 0);

  // monotone thresholds
  probe_set_thresholds(steps);
  reg_write(A_COMMAND, 32'h2);
  first_b  = next_number;
  frames_b = 3;
  probe_hold_until_full(frames_a, frames_b, 10);
  probe_valid_watch = 1'b0;
  report_stats();
  check_clean_run(frames_a + frames_b);
  probe_errors_zero();

  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames_a + frames_b);
  probe_stream_counters();
  start_b   = -1;
  top_level = 0;
  checked   = 0;
  foreach (probe_frames[i]) begin
    if (probe_frames[i].number == first_b) start_b = probe_slices[probe_frames[i].first_slice].word - 4;
  end
  if (start_b < 0) fail($sformatf("frame %0d not found in the stream", first_b));
  foreach (probe_slices[i]) begin
    probe_slice_t s;
    int           number;
    int           ahead;
    int           bound;
    s      = probe_slices[i];
    number = probe_frames[s.frame].number;
    if (number < first_b) begin
      if (s.level != 0)
        fail($sformatf("frame %0d slice %0d: level %0d with every threshold above 2,048", number, s.index,
                       s.level));
      continue;
    end
    ahead = s.word - start_b;
    if (ahead > 1900 || start_b < 0) continue;
    bound = 0;
    foreach (steps[k]) bound += (ahead >= int'(steps[k]));
    if (s.level > bound)
      fail($sformatf("frame %0d slice %0d: level %0d with %0d stream words ahead since the buffer was empty, at most %0d",
                     number, s.index, s.level, ahead, bound));
    if (s.level > top_level) top_level = s.level;
    checked++;
  end
  $display("slices checked against the occupancy bound %0d, highest level %0d", checked, top_level);
  check(checked > 0, "no slice was admitted with the link held");
  check(top_level >= 3, "no slice above level 2 with the link held");
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_flush_race
// ----------------------------------------------------------------------------
// Flush timeouts of one to a few cycles start partial packets while the
// coder is still writing, under light link backpressure and input gaps.
// Every packet's length, offset, padding and CRC is checked by the model.
task automatic test_probe_flush_race();
  int timeouts[4] = '{1, 2, 5, 13};
  int frames;
  max_cycles = 300_000;
  setup(64, 64, 1);
  probe_record_start();
  probe_valid_watch = 1'b1;
  u_sink.mode          = READY_RANDOM;
  frames = 0;
  foreach (timeouts[n]) begin
    reg_write(A_FLUSH_TIMEOUT, 32'(timeouts[n]));
    u_sink.ready_percent = 100 - 10 * (n % 2);
    if (n == 2) begin
      probe_ready_pattern = PR_AT_LAST;
      probe_ready_run     = 1'b1;
      fork
        probe_ready_driver();
      join_none
    end
    if (n == 3) probe_ready_pattern = PR_IDLE_HOLD;
    for (int i = 0; i < 3; i++) begin
      frame_c f;
      f = workload_frame(PM_WL_BEAMLINE, frames, 64, 64);
      f.gap_percent = 30 * i;
      probe_send(f);
      frames++;
    end
  end
  probe_ready_run = 1'b0;
  wait_cycles(2);
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  $display("partial packets %0d of %0d, holds on word 255 %0d, sync words taken after a held idle word %0d",
           model_stat(PM_STAT_PARTIAL_PACKETS), model_stat(PM_STAT_PACKETS), probe_boundary_holds,
           probe_idle_then_sync);
  check(probe_idle_then_sync > 0, "no packet started behind a held idle word");

  check(model_stat(PM_STAT_PARTIAL_PACKETS) > 10, "ten or fewer partial packets");
  check_clean_run(frames);
  probe_errors_zero();
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_roi_stall
// ----------------------------------------------------------------------------
// A new ROI for every frame, wide after narrow and short after tall, with
// the link held for long stretches, so that the rows of a frame wait in the
// line buffer behind a stalled frame of another shape.
task automatic test_probe_roi_stall();
  int widths[8]  = '{256, 8, 128, 24, 248, 64, 8, 200};
  int heights[8] = '{16, 64, 8, 96, 40, 8, 8, 24};
  int frames;
  max_cycles = 400_000;
  setup(widths[0], heights[0]);
  probe_record_start();
  probe_valid_watch = 1'b1;
  probe_ready_run   = 1'b1;
  probe_ready_pattern = PR_LONG;
  fork
    probe_ready_driver();
  join_none
  frames = 0;
  for (int round = 0; round < 2; round++) begin
    for (int n = 0; n < 8; n++) begin
      frame_c f;
      if (frames > 0) set_roi(widths[n], heights[n]);
      f = workload_frame((n % 4 == 1) ? PM_WL_NOISE : PM_WL_BEAMLINE, frames, widths[n], heights[n]);
      f.gap_percent = (n % 2) ? 0 : 10;
      probe_send(f);
      frames++;
    end
    probe_ready_pattern = PR_MIXED;
  end
  probe_ready_run = 1'b0;
  wait_cycles(2);
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  check_clean_run(frames);
  probe_errors_zero();
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_partial_slices
// ----------------------------------------------------------------------------
// Full-ROI frames alternate with frames closed early, by the next header
// and in the last case by a trailer before the last row, back to back with
// the link always ready. Section 3.5 of the specification bounds two
// stalls: a partly received slice holds data beats for at most ROI-width
// cycles, and the header after a frame closed early waits at most
// 3 x ROI-width + 8 x M cycles for M missing slices of that frame.
longint probe_header_stall[16];
int     probe_header_index;
longint probe_data_stall = 0;
bit     probe_stall_watch = 1'b0;

always @(posedge clk) begin
  if (probe_stall_watch && s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1) begin
    if (s_axis_tuser == 2'd1) begin
      probe_header_index = int'(headers_accepted);
      if (probe_header_index < 16) probe_header_stall[probe_header_index]++;
    end
    else probe_data_stall++;
  end
end

task automatic test_probe_partial_slices();
  localparam int WIDTH = 256;
  int     rows[5]  = '{96, 100, 251, 4, 96};
  int     beats[5] = '{0, 0, 17, 9, 0};
  int     frames;
  int     partial_slices;
  max_cycles = 300_000;
  setup(WIDTH, 256, 64);
  frames         = 0;
  partial_slices = 0;
  for (int n = 0; n < 16; n++) probe_header_stall[n] = 0;
  probe_data_stall  = 0;
  probe_stall_watch = 1'b1;
  measure_start();
  for (int n = 0; n < 11; n++) begin
    frame_c f;
    f = workload_frame(PM_WL_BEAMLINE, n, WIDTH, 256);
    if (n % 2 == 1) begin
      f.rows          = rows[n/2];
      f.partial_beats = beats[n/2];
      f.trailer       = (n == 9);
      if (f.rows % 8 != 0 || f.partial_beats != 0) partial_slices++;
    end
    u_source.send_frame(f);
    frames++;
  end
  drain(frames);
  measuring         = 1'b0;
  probe_stall_watch = 1'b0;
  report_stats();
  for (int n = 1; n < 11; n += 2) begin
    int present;
    int missing;
    int bound;
    present = (rows[n/2] + ((beats[n/2] > 0) ? 1 : 0) + 7) / 8;
    missing = 32 - present;
    bound   = 3 * WIDTH + 8 * missing;
    $display("frame %0d closed by %s after %0d rows and %0d beats: header of frame %0d held %0d cycles, at most %0d",
             n, (n == 9) ? "a trailer" : "the next header", rows[n/2], beats[n/2], n + 1,
             probe_header_stall[n+1], bound);
    if (probe_header_stall[n+1] > bound)
      fail($sformatf("header of frame %0d held %0d cycles after frame %0d closed early with %0d missing slices, at most %0d",
                     n + 1, probe_header_stall[n+1], n, missing, bound));
  end
  $display("data beats stalled %0d cycles, at most %0d for %0d partly received slices", probe_data_stall,
           WIDTH * partial_slices, partial_slices);
  check(probe_data_stall <= WIDTH * partial_slices,
        $sformatf("data beats stalled %0d cycles, above %0d for %0d partly received slices", probe_data_stall,
                  WIDTH * partial_slices, partial_slices));
  check_value("cycles the header of frame 0 was held", probe_header_stall[0], 0);
  for (int n = 0; n < 10; n += 2)
    check_value($sformatf("cycles the header of frame %0d was held after a complete frame", n + 1),
                probe_header_stall[n+1], 0);
  check_clean_run(frames);
  counter_check(C_TRUNCATED_FRAMES, 5);
endtask

// ----------------------------------------------------------------------------
// probe_swap_header_cycle
// ----------------------------------------------------------------------------
// A swap request that completes in the cycle of a header leaves that frame
// on the old ROI and E, and the next header takes it. A request one cycle
// before a header is taken by that header (sections 12.5 and 12.6).
task automatic probe_header_against_swap(input frame_c f, input int offset, output longint write_edge,
                                         output longint beat_edge);
  bit err;
  fork
    begin
      u_apb.write(A_COMMAND, 32'h2, err);
      write_edge = u_apb.done_cycle;
    end
    begin
      wait_cycles(1 + offset);
      u_source.send_header(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
  check(!err, "COMMAND.SWAP write returned pslverr");
endtask

task automatic test_probe_swap_header_cycle();
  frame_c    f;
  longint    write_edge;
  longint    beat_edge;
  int        expected_w[5] = '{8, 8, 4, 5, 5};
  int        expected_h[5] = '{8, 8, 6, 2, 2};
  int        expected_e[5];
  int        expected_roi[5] = '{-1, 0, 1, 1, 0};
  expected_e = '{1, 1, 3, 0, 0};
  if (!LATENT) expected_e = '{0, 0, 0, 0, 0};
  setup(64, 64);
  probe_record_start();
  probe_send(workload_frame(PM_WL_BEAMLINE, 0, 64, 64));

  // request in the header's cycle
  reg_write(A_SH_ROI, (32'd48 << 16) | 32'd32);
  reg_write(A_SH_CODING, 32'd3);
  f = workload_frame(PM_WL_BEAMLINE, 1, 64, 64);
  probe_saturated_sent += count_saturated(f);
  probe_header_against_swap(f, 0, write_edge, beat_edge);
  check_value("cycle of frame 1's header against the swap request", beat_edge, write_edge);
  reg_check(A_COMMAND, 32'h2, "COMMAND.SWAP after a header in the request's cycle");
  u_source.send_rows(f, 0, 63);
  u_source.send_trailer(f);
  probe_send(workload_frame(PM_WL_BEAMLINE, 2, 32, 48));
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP after the next header");

  // request one cycle ahead of the header
  reg_write(A_SH_ROI, (32'd16 << 16) | 32'd40);
  reg_write(A_SH_CODING, 32'd0);
  f = workload_frame(PM_WL_BEAMLINE, 3, 40, 16);
  probe_saturated_sent += count_saturated(f);
  probe_header_against_swap(f, 1, write_edge, beat_edge);
  check_value("cycle of frame 3's header after the swap request", beat_edge, write_edge + 1);
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP after a header one cycle after the request");
  u_source.send_rows(f, 0, 15);
  u_source.send_trailer(f);
  probe_send(workload_frame(PM_WL_BEAMLINE, 4, 40, 16));
  drain(5);
  report_stats();
  check_clean_run(5);
  probe_errors_zero();

  probe_walk();
  check_value("frames walked", probe_ended_frames(), 5);
  probe_stream_counters();
  foreach (probe_frames[i]) begin
    probe_frame_t g;
    g = probe_frames[i];
    if (i >= 5) break;
    if (g.width_blocks != expected_w[i] || g.height_blocks != expected_h[i])
      fail($sformatf("frame %0d: header ROI %0d x %0d blocks, expected %0d x %0d", g.number, g.width_blocks,
                     g.height_blocks, expected_w[i], expected_h[i]));
    check_value($sformatf("E of frame %0d", g.number), g.e, expected_e[i]);
    if (expected_roi[i] >= 0) check_value($sformatf("ROI-change cause of frame %0d", g.number), g.causes[2], expected_roi[i]);
  end
  reg_check(A_ACT_ROI, (32'd16 << 16) | 32'd40, "ACT_ROI");
endtask

// ----------------------------------------------------------------------------
// probe_extreme_blocks
// ----------------------------------------------------------------------------
// Checkerboards, stripes and their inverses of 0 and 4,095, ramps, full-range
// random containers, and flat 0 and 4,095, at every rate-control level set
// by thresholds of 0 and 4,095 and a random E. These give the longest
// INTRA and RAW codes (escapes of +767 and -767), clamped reconstructions
// and saturated containers, each checked by the model.
function automatic int probe_pattern(input int pattern, input int y, input int x);
  case (pattern)
    0:       return ((x + y) % 2) ? 4095 : 0;
    1:       return ((x + y) % 2) ? 0 : 4095;
    2:       return (x % 2) ? 4095 : 0;
    3:       return (y % 2) ? 4095 : 0;
    4:       return (x * 64 + y * 7) % 4096;
    5:       return $urandom_range(65535);
    6:       return 4095;
    default: return 0;
  endcase
endfunction

task automatic test_probe_extreme_blocks();
  localparam int WIDTH    = 64;
  localparam int HEIGHT   = 16;
  localparam int PATTERNS = 8;
  int     frames;
  longint saturated;
  int     expected_level[int];
  max_cycles = 400_000;
  setup();
  probe_record_start();
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 85;
  reg_write(A_SH_ROI, (32'(HEIGHT) << 16) | 32'(WIDTH));
  frames    = 0;
  saturated = 0;
  for (int level = 0; level < 8; level++) begin
    bit [11:0] t[7];
    for (int k = 0; k < 7; k++) t[k] = (k < level) ? 12'd0 : 12'd4095;
    reg_write(A_SH_CODING, LATENT ? 32'($urandom_range(3)) : 32'd0);
    probe_set_thresholds(t);
    reg_write(A_COMMAND, 32'h2);
    for (int p = 0; p < PATTERNS; p++) begin
      frame_c f;
      f = workload_frame(PM_WL_BEAMLINE, frames, WIDTH, HEIGHT);
      for (int y = 0; y < HEIGHT; y++) begin
        for (int x = 0; x < WIDTH; x++) begin
          int value;
          value = probe_pattern(p, y, x);
          if (value > 4095) saturated++;
          f.pixel_override[y*256+x] = value;
        end
      end
      expected_level[f.number] = level;
      u_source.send_frame(f);
      frames++;
    end
  end
  drain(frames);
  report_stats();
  $display("LATENT blocks %0d, escapes and clamps checked by the model, saturated containers %0d",
           model_stat(PM_STAT_BLK_LATENT), saturated);
  check_clean_run(frames);
  counter_check(C_SATURATED_PIXELS, saturated);
  error_counters_zero(32'(1) << C_SATURATED_PIXELS);
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  foreach (probe_slices[i]) begin
    int number;
    number = probe_frames[probe_slices[i].frame].number;
    if (expected_level.exists(number) && probe_slices[i].level != expected_level[number])
      fail($sformatf("frame %0d slice %0d: level %0d, expected %0d", number, probe_slices[i].index,
                     probe_slices[i].level, expected_level[number]));
  end
endtask

// ----------------------------------------------------------------------------
// probe_roi_walk
// ----------------------------------------------------------------------------
// Random ROIs from one block to the full picture, odd block counts, 248 and
// 256 included, each held for two frames and reached by a swap, some swaps
// with the ROI unchanged and only E changed. Every frame header must give
// the ROI, E and the ROI-change cause of its own descriptor.
task automatic test_probe_roi_walk();
  localparam int SEGMENTS = 10;
  int widths[SEGMENTS];
  int heights[SEGMENTS];
  int es[SEGMENTS];
  int expected_w[int];
  int expected_h[int];
  int expected_e[int];
  int expected_roi_cause[int];
  int frames;
  int last_w;
  int last_h;

  // the corners first, then random odd widths
  widths[0] = 8;   heights[0] = 8;
  widths[1] = 256; heights[1] = 8;
  widths[2] = 8;   heights[2] = 248;
  widths[3] = 248; heights[3] = 24;
  for (int n = 4; n < SEGMENTS; n++) begin
    if (n == 6 || n == 8) begin
      widths[n]  = widths[n-1];
      heights[n] = heights[n-1];
    end else begin
      widths[n]  = 8 * (1 + 2 * $urandom_range(15));
      heights[n] = 8 * (1 + $urandom_range(20));
    end
  end
  widths[SEGMENTS-1] = 256;
  heights[SEGMENTS-1] = 256;
  foreach (es[n]) es[n] = LATENT ? $urandom_range(3) : 0;

  max_cycles = 400_000;
  setup();
  probe_record_start();
  probe_valid_watch = 1'b1;
  u_sink.mode       = READY_BURSTS;
  u_sink.burst_low  = 60;
  u_sink.burst_high = 200;
  frames = 0;
  last_w = 256;
  last_h = 256;
  for (int n = 0; n < SEGMENTS; n++) begin
    reg_write(A_SH_ROI, (32'(heights[n]) << 16) | 32'(widths[n]));
    reg_write(A_SH_CODING, 32'(es[n]));
    reg_write(A_COMMAND, 32'h2);
    $display("segment %0d: ROI %0d x %0d, E %0d", n, widths[n], heights[n], es[n]);
    for (int i = 0; i < 2; i++) begin
      frame_c f;
      f = workload_frame(PM_WL_BEAMLINE, frames, widths[n], heights[n]);
      f.gap_percent = (n % 2) ? 10 : 0;
      expected_w[f.number]         = widths[n] / 8;
      expected_h[f.number]         = heights[n] / 8;
      expected_e[f.number]         = es[n];
      expected_roi_cause[f.number] = (frames == 0) ? -1 : int'(widths[n] != last_w || heights[n] != last_h);
      last_w = widths[n];
      last_h = heights[n];
      probe_send(f);
      frames++;
    end
  end
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  check_clean_run(frames);
  probe_errors_zero();

  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  foreach (probe_frames[i]) begin
    probe_frame_t f;
    f = probe_frames[i];
    if (!expected_w.exists(f.number)) begin
      fail($sformatf("frame %0d in the stream was not sent", f.number));
      continue;
    end
    if (f.width_blocks != expected_w[f.number] || f.height_blocks != expected_h[f.number])
      fail($sformatf("frame %0d: header ROI %0d x %0d blocks, expected %0d x %0d", f.number,
                     f.width_blocks, f.height_blocks, expected_w[f.number], expected_h[f.number]));
    if (f.e != expected_e[f.number])
      fail($sformatf("frame %0d: header E %0d, expected %0d", f.number, f.e, expected_e[f.number]));
    if (expected_roi_cause[f.number] >= 0 && f.causes[2] != expected_roi_cause[f.number])
      fail($sformatf("frame %0d: ROI-change cause %0d, expected %0d", f.number, f.causes[2],
                     expected_roi_cause[f.number]));
  end
  reg_check(A_ACT_ROI, (32'd256 << 16) | 32'd256, "ACT_ROI");
  reg_check(A_ACT_CODING, 32'(es[SEGMENTS-1]), "ACT_CODING");
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_link_patterns
// ----------------------------------------------------------------------------
// Full-ROI frames, noise among them for many packets, under link ready
// patterns in turn: single low cycles, holds on word 255 and on the word
// after it, holds of thousands of cycles that fill the output buffer and
// stall the input, a ready toggling every cycle and a mix. The input has
// gaps in some frames.
task automatic test_probe_link_patterns();
  int     patterns[6] = '{PR_PULSES, PR_AT_LAST, PR_AFTER_LAST, PR_LONG, PR_TOGGLE, PR_MIXED};
  int     frames;
  longint in_stalls;
  longint degraded;
  max_cycles = 500_000;
  setup(256, 256, 64);
  probe_record_start();
  probe_valid_watch = 1'b1;
  probe_ready_run   = 1'b1;
  frames            = 0;
  fork
    probe_ready_driver();
  join_none
  foreach (patterns[n]) begin
    frame_c f;
    probe_ready_pattern = patterns[n];
    f = workload_frame((n % 3 == 0) ? PM_WL_NOISE : PM_WL_BEAMLINE, n, 256, 256);
    f.gap_percent = (n % 3 == 2) ? 15 : 0;
    probe_send(f);
    frames++;
  end
  wait_cycles(20000);
  probe_ready_run = 1'b0;
  wait_cycles(2);
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  $display("probe_link_patterns: holds at packet boundaries %0d, output stall cycles %0d, input stall cycles %0d",
           probe_boundary_holds, out_stall_total, in_stall_total);
  check_clean_run(frames);
  check(probe_boundary_holds >= 20, "fewer than 20 holds at packet boundaries");
  check(in_stall_total > 0, "the input never stalled behind the link");
  probe_errors_zero();
  live_counter_check(C_OUT_STALL_CYCLES);
  live_counter_check(C_IN_STALL_CYCLES);
  live_counter_check(C_IDLE_WORDS);
  read_counter(C_DEGRADED_SLICES, degraded);
  check_value("DEGRADED_SLICES against the stream", degraded, model_stat(PM_STAT_DEGRADED));
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_flush
// ----------------------------------------------------------------------------
// FLUSH_TIMEOUT 0 keeps a partial packet in the output buffer for good.
// Enabling the timeout sends it with the payload length that STATUS gave as
// occupancy. A later frame's partial packet may not start before the
// timeout has run from the frame's last input beat.
task automatic test_probe_flush();
  bit [31:0] status;
  int        occupancy;
  longint    packets;
  longint    last_beat;
  longint    partial_start;
  int        lengths;
  int        flush;
  setup(64, 64, 0);
  probe_record_start();
  probe_valid_watch = 1'b1;
  send_workload(PM_WL_BEAMLINE, 0, 3, 64, 64);
  wait_cycles(3000);
  packets = u_sink.packets;
  wait_cycles(4000);
  check_value("packets sent with the flush timeout disabled after the frames", u_sink.packets - packets, 0);
  check_value("partial packets with the flush timeout disabled", model_stat(PM_STAT_PARTIAL_PACKETS), 0);
  reg_read(A_STATUS, status);
  occupancy = int'(status[27:16]);
  $display("probe_flush: %0d packets, occupancy %0d with the flush timeout disabled", u_sink.packets, occupancy);
  check(occupancy > 0 && occupancy < 253, $sformatf("occupancy %0d, expected a partial packet's worth", occupancy));
  check(pm_frames_decoded() < 3, "the last frame was decoded without its tail");

  // enable the timeout
  reg_write(A_FLUSH_TIMEOUT, 32'd100);
  flush_cycles = 100;
  wait_cycles(700);
  check_frames_decoded(3);
  probe_collect();
  lengths = probe_packet_lengths.size();
  if (lengths == 0) fail("no packet recorded");
  else check_value("payload length of the flushed packet", probe_packet_lengths[lengths-1], occupancy);
  reg_read(A_STATUS, status);
  check_value("occupancy after the flush", status[27:16], 0);

  // lower bound of the partial packet's start
  flush = 2500;
  reg_write(A_FLUSH_TIMEOUT, 32'(flush));
  flush_cycles = flush;
  packets = u_sink.packets;
  u_source.send_frame(workload_frame(PM_WL_BEAMLINE, 3, 64, 64));
  last_beat     = u_source.last_accept_cycle;
  partial_start = -1;
  while (pm_frames_decoded() < 4 && cycle < last_beat + flush + 3000) begin
    longint seen;
    seen = u_sink.sequence_numbers.size();
    next_cycle();
    if (u_sink.sequence_numbers.size() > seen) partial_start = cycle;
  end
  check_frames_decoded(4);
  $display("probe_flush: last packet of frame 3 started %0d cycles after its last input beat", partial_start - last_beat);
  check(partial_start >= last_beat + flush,
        $sformatf("partial packet started %0d cycles after the last input beat, under the timeout of %0d",
                  partial_start - last_beat, flush));
  check(partial_start <= last_beat + flush + 1500,
        $sformatf("partial packet started %0d cycles after the last input beat, timeout %0d",
                  partial_start - last_beat, flush));
  probe_valid_watch = 1'b0;
  check_clean_run(4);
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// probe_tiny_frames
// ----------------------------------------------------------------------------
// Many frames of one to a few blocks back to back, with no gap between
// trailer and header, under link bursts. The frame queue fills, so header
// admission and the drain wait of small ROIs are exercised.
task automatic test_probe_tiny_frames();
  int widths[5]  = '{8, 16, 8, 24, 256};
  int heights[5] = '{8, 8, 16, 56, 16};
  int frames;
  int skip_runs;
  max_cycles = 300_000;
  setup(widths[0], heights[0]);
  probe_record_start();
  probe_valid_watch = 1'b1;
  u_sink.mode       = READY_BURSTS;
  u_sink.burst_low  = 300;
  u_sink.burst_high = 100;
  frames = 0;
  for (int n = 0; n < 5; n++) begin
    if (n > 0) set_roi(widths[n], heights[n]);
    for (int i = 0; i < 12; i++) begin
      frame_c f;
      if (n == 4) f = flat_frame(90 + (i / 3), widths[n], heights[n]);
      else if (i % 4 == 3) f = flat_frame(60 + i, widths[n], heights[n]);
      else f = workload_frame((i % 4 == 2) ? PM_WL_NOISE : PM_WL_BEAMLINE, frames, widths[n], heights[n]);
      probe_send(f);
      frames++;
    end
  end
  drain(frames);
  probe_valid_watch = 1'b0;
  report_stats();
  check_clean_run(frames);
  probe_errors_zero();
  probe_walk();
  check_value("frames walked", probe_ended_frames(), frames);
  probe_stream_counters();
  probe_valid_check();

  // flat 256 x 16 frames: the row that is not refreshed is one SKIP run of 32
  skip_runs = 0;
  foreach (probe_slices[i]) begin
    probe_frame_t g;
    g = probe_frames[probe_slices[i].frame];
    if (g.width_blocks == 32 && !probe_slices[i].owed && probe_slices[i].modes[2] == 1 &&
        probe_slices[i].modes[0] + probe_slices[i].modes[1] + probe_slices[i].modes[3] == 0)
      skip_runs++;
  end
  $display("slices of 32 blocks coded as one SKIP run: %0d", skip_runs);
  check(skip_runs >= 4, "fewer than four slices of 32 blocks coded as one SKIP run");
endtask

// ----------------------------------------------------------------------------
// probe_frame_numbers
// ----------------------------------------------------------------------------
// Frame numbers across the 32-bit wrap, gaps and trailer mismatches that
// differ from the expected number only in bits 31:24 or 23:0, so that every
// one of the 32 bits takes part in the comparisons.
task automatic test_probe_frame_numbers();
  int numbers[9]  = '{32'hFFFF_FFFE, 32'hFFFF_FFFF, 32'h0000_0000, 32'h0000_0001, 32'h8000_0001,
                      32'h8100_0002, 32'h8100_0003, 32'h8100_0004, 32'h8100_0005};
  int trailers[9] = '{32'hFFFF_FFFE, 32'hFFFF_FFFF, 32'h0000_0000, 32'h0000_0001, 32'h8000_0001,
                      32'h8100_0002, 32'h0100_0003, 32'h8100_0004, 32'h8101_0005};
  setup(16, 16);
  for (int i = 0; i < 9; i++) begin
    frame_c f;
    f                = new(16, 16, numbers[i]);
    f.kind           = PM_WL_BEAMLINE;
    f.seed           = seed;
    f.index          = i;
    f.trailer_number = trailers[i];
    probe_send(f);
  end
  drain(9);
  report_stats();
  check_frames_decoded(9);
  check_sequence(0);
  counter_check(C_FRAMES_IN, 9);
  counter_check(C_FRAMES_OUT, 9);
  counter_check(C_FRAME_GAPS, 2);
  counter_check(C_TRAILER_MISMATCHES, 2);
  probe_errors_zero((32'(1) << C_FRAME_GAPS) | (32'(1) << C_TRAILER_MISMATCHES));
  log_count_check(4);
  log_check(0, LOG_FRAME_GAP, 24'h00_0001, 32'h8000_0001);
  log_check(1, LOG_FRAME_GAP, 24'h00_0002, 32'h8100_0002);
  log_check(2, LOG_TRAILER_MISMATCH, 24'h00_0003, 32'h8100_0003);
  log_check(3, LOG_TRAILER_MISMATCH, 24'h01_0005, 32'h8100_0005);
  irq_status_check(7'h01);
endtask

// ----------------------------------------------------------------------------
// probe_idle_edge
// ----------------------------------------------------------------------------
// Input idle runs of exactly IDLE_TIMEOUT - 1 and IDLE_TIMEOUT cycles inside
// a frame, the smallest timeout of one cycle and a disabled timeout. Beats
// after a frame closed by the timeout are out of frame and dropped.
// The containers of the rows that a frame takes in are counted, and those of
// the dropped row apart, because the specification does not say whether a
// dropped container above 4,095 counts.
function automatic longint probe_count_rows(input frame_c f, input int rows);
  /* verilator no_inline_task */
  int     kept;
  longint n;
  kept   = f.rows;
  f.rows = rows;
  n      = count_saturated(f);
  f.rows = kept;
  return n;
endfunction

task automatic test_probe_idle_edge();
  localparam int TIMEOUT = 50;
  frame_c f;
  longint dropped_saturated;
  setup(32, 16, 64, TIMEOUT);

  // one cycle short of the timeout: the frame goes on
  f = workload_frame(PM_WL_BEAMLINE, 0, 32, 16);
  probe_saturated_sent += probe_count_rows(f, 16);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 5);
  u_source.idle(TIMEOUT - 1);
  u_source.send_rows(f, 6, 15);
  u_source.send_trailer(f);

  // exactly the timeout: closed after row 3, the rest is dropped
  f = workload_frame(PM_WL_BEAMLINE, 1, 32, 16);
  probe_saturated_sent += probe_count_rows(f, 4);
  dropped_saturated = probe_count_rows(f, 5) - probe_count_rows(f, 4);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 3);
  u_source.idle(TIMEOUT);
  u_source.send_row_data(f, 4, 4);
  u_source.send_row_end(f, 4);
  u_source.send_trailer(f);

  probe_send(workload_frame(PM_WL_BEAMLINE, 2, 32, 16));
  u_source.idle(20);

  // a timeout of one cycle
  reg_write(A_IDLE_TIMEOUT, 32'd1);
  f = workload_frame(PM_WL_BEAMLINE, 3, 32, 16);
  probe_saturated_sent += probe_count_rows(f, 8);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 7);
  u_source.idle(1);
  probe_send(workload_frame(PM_WL_BEAMLINE, 4, 32, 16));
  u_source.idle(20);

  // disabled
  reg_write(A_IDLE_TIMEOUT, 32'd0);
  f = workload_frame(PM_WL_BEAMLINE, 5, 32, 16);
  probe_saturated_sent += probe_count_rows(f, 16);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 3);
  u_source.idle(3000);
  u_source.send_rows(f, 4, 15);
  u_source.send_trailer(f);
  drain(6);
  report_stats();

  check_value("idle timeouts seen by the testbench", timeouts_seen, 2);
  check_frames_decoded(6);
  check_sequence(0);
  counter_check(C_FRAMES_IN, 6);
  counter_check(C_FRAMES_OUT, 6);
  counter_check(C_TRUNCATED_FRAMES, 2);
  counter_check(C_MISSING_ROWS, 4);
  counter_check(C_MISSING_SLICES, 2);
  counter_check(C_DROPPED_BEATS, 4 + 1 + 1);
  if (dropped_saturated == 0)
    probe_errors_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS) |
                      (32'(1) << C_MISSING_SLICES) | (32'(1) << C_DROPPED_BEATS));
  else
    error_counters_zero((32'(1) << C_TRUNCATED_FRAMES) | (32'(1) << C_MISSING_ROWS) |
                        (32'(1) << C_MISSING_SLICES) | (32'(1) << C_DROPPED_BEATS) |
                        (32'(1) << C_SATURATED_PIXELS));
  log_count_check(2);
  log_check(0, LOG_TRUNCATED, 4 | (TRUNC_IDLE << 9), 1);
  log_check(1, LOG_TRUNCATED, 8 | (TRUNC_IDLE << 9), 3);
  irq_status_check(7'h01);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_probe_stream(output bit found);
  found = 1'b1;
  case (base_name)
    "probe_framing":       fork test_probe_framing(); join
    "probe_rate_levels":   fork test_probe_rate_levels(); join
    "probe_roi_walk":      fork test_probe_roi_walk(); join
    "probe_link_patterns": fork test_probe_link_patterns(); join
    "probe_flush":         fork test_probe_flush(); join
    "probe_tiny_frames":   fork test_probe_tiny_frames(); join
    "probe_frame_numbers": fork test_probe_frame_numbers(); join
    "probe_idle_edge":     fork test_probe_idle_edge(); join
    "probe_rate_held":     fork test_probe_rate_held(); join
    "probe_flush_race":    fork test_probe_flush_race(); join
    "probe_roi_stall":     fork test_probe_roi_stall(); join
    "probe_partial_slices": fork test_probe_partial_slices(); join
    "probe_swap_header_cycle": fork test_probe_swap_header_cycle(); join
    "probe_extreme_blocks": fork test_probe_extreme_blocks(); join
    "probe_idle_random":   fork test_probe_idle_random(); join
    default: found = 1'b0;
  endcase
endtask
