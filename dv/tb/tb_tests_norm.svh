// ============================================================================
// tb_tests_norm.svh : latent-norm flag, limits and exclusions
// ============================================================================

// ----------------------------------------------------------------------------
// Limits word
// ----------------------------------------------------------------------------
localparam bit [31:0] FLAG_LIMITS_FIELDS = 32'h07FF_0FFF;
localparam int        FLAG_BLOCK_MAX     = 4095;  // no norm reaches it

function automatic bit [31:0] flag_limits(input int block_limit, input int frame_limit);
  /* verilator no_inline_task */
  return ((32'(frame_limit) & 32'h7FF) << 16) | (32'(block_limit) & 32'hFFF);
endfunction

// ============================================================================
// End-of-frame words at the link
// ============================================================================
// The payload of every packet is walked word by word and code by code, so
// that each frame header and end-of-frame word is found at the port. The
// walk is on only while flag_watch is set, because other tests corrupt the
// stream on purpose.
typedef struct {
  int        frame_number;
  int        causes;
  int        set_id;
  int        width_blocks;
  int        height_blocks;
  bit        ended;
  bit [31:0] end_word;
} flag_frame_t;

localparam int WALK_FRAME = 0;
localparam int WALK_SLICE = 1;
localparam int WALK_BLOCK = 2;
localparam int WALK_END   = 3;

bit          flag_watch        = 1'b0;
bit          flag_broken       = 1'b0;
flag_frame_t flag_frames[$];
int unsigned flag_words[$];           // payload words not yet walked
int          flag_bit          = 0;   // bits of flag_words[0] already walked
int          flag_state        = WALK_FRAME;
int          flag_slices_left  = 0;
int          flag_blocks_left  = 0;
bit          flag_in_packet    = 1'b0;
int          flag_packet_index = 0;
int          flag_packet_length = 0;

// frames checked against the model and their totals
int          flag_checked      = 0;
int          flag_flagged[$];         // frame numbers with bit 18 set
int          flag_unmeasured   = 0;
int          flag_measured     = 0;
int          flag_count_min    = -1;
int          flag_count_max    = -1;
int          flag_sum_min      = -1;
int          flag_sum_max      = -1;
bit          flag_verbose      = 1'b1;
int          flag_frames_sent  = 0;

// read position of the unit being walked
int          flag_rd_pos       = 0;
int          flag_rd_bit       = 0;
bit          flag_short        = 1'b0;
string       flag_syntax       = "";

function automatic int unsigned flag_word();
  /* verilator no_inline_task */
  if (flag_rd_pos >= flag_words.size()) begin
    flag_short = 1'b1;
    return 0;
  end
  flag_rd_pos++;
  return flag_words[flag_rd_pos-1];
endfunction

// Every code of a slice body is made of pairs that start on an even bit, so
// a pair never straddles two words.
function automatic int flag_pair();
  /* verilator no_inline_task */
  int unsigned w;
  int          p;
  if (flag_rd_pos >= flag_words.size()) begin
    flag_short = 1'b1;
    return 0;
  end
  w = flag_words[flag_rd_pos];
  p = int'((w >> (30 - flag_rd_bit)) & 32'h3);
  flag_rd_bit += 2;
  if (flag_rd_bit == 32) begin
    flag_rd_pos++;
    flag_rd_bit = 0;
  end
  return p;
endfunction

function automatic int flag_unsigned();
  /* verilator no_inline_task */
  int info;
  int pairs;
  int p;
  info  = 0;
  pairs = 0;
  do begin
    p = flag_pair();
    if (flag_short) return 0;
    info = (info << 1) | (p & 1);
    pairs++;
    if (pairs > 16) begin
      flag_syntax = "a B-Code word of more than 16 pairs";
      return 0;
    end
  end while (p[1]);
  return ((1 << pairs) | info) - 2;
endfunction

function automatic void flag_pair_codes(input int count);
  /* verilator no_inline_task */
  for (int j = 0; j < count; j++) begin
    int rank;
    rank = flag_unsigned();
    if (flag_short || flag_syntax != "") return;
    if (rank == 21) begin
      void'(flag_unsigned());
      void'(flag_unsigned());
    end else if (rank > 49) begin
      flag_syntax = $sformatf("pair rank %0d", rank);
      return;
    end
  end
endfunction

// Walks whole units (a frame header, a slice header, one block code, an end
// word) as far as the words go. A unit cut by the end of the words is walked
// again once more words are in.
function automatic void flag_walk();
  /* verilator no_inline_task */
  while (!flag_broken) begin
    int          state;
    int          slices_left;
    int          blocks_left;
    int unsigned w;
    flag_rd_pos = 0;
    flag_rd_bit = flag_bit;
    flag_short  = 1'b0;
    flag_syntax = "";
    state       = flag_state;
    slices_left = flag_slices_left;
    blocks_left = flag_blocks_left;
    if (flag_words.size() == 0) return;

    case (state)
      WALK_FRAME: begin
        int unsigned header[4];
        for (int i = 0; i < 4; i++) header[i] = flag_word();
        if (!flag_short) begin
          if (header[0][31:24] != 8'hF5) begin
            flag_syntax = $sformatf("word %08h where a frame header was due", header[0]);
          end else begin
            flag_frame_t f;
            f.frame_number  = int'(header[1]);
            f.causes        = int'(header[0][11:8]);
            f.set_id        = int'(header[0][23:16]);
            f.width_blocks  = int'(header[3][15:10]);
            f.height_blocks = int'(header[3][9:4]);
            f.ended         = 1'b0;
            f.end_word      = '0;
            flag_frames.push_back(f);
            slices_left = f.height_blocks;
            state       = (slices_left > 0) ? WALK_SLICE : WALK_END;
          end
        end
      end
      WALK_SLICE: begin
        w = flag_word();
        if (!flag_short) begin
          if (w[31:28] != 4'hC) begin
            flag_syntax = $sformatf("word %08h where a slice header was due", w);
          end else if (w[14]) begin
            slices_left--;
            state = (slices_left > 0) ? WALK_SLICE : WALK_END;
          end else begin
            blocks_left = flag_frames[flag_frames.size()-1].width_blocks;
            state       = WALK_BLOCK;
          end
        end
      end
      WALK_BLOCK: begin
        int mode;
        int run;
        mode = flag_unsigned();
        run  = 1;
        case (mode)
          0, 1: flag_pair_codes(32);
          2: run = flag_unsigned() + 1;
          3: for (int k = 0; k < 16; k++) void'(flag_unsigned());
          4: begin
            void'(flag_unsigned());
            flag_pair_codes(32);
          end
          default: if (!flag_short) flag_syntax = $sformatf("mode word %0d", mode);
        endcase
        if (!flag_short && flag_syntax == "") begin
          blocks_left -= run;
          if (blocks_left < 0) begin
            flag_syntax = "a skip run past the end of the slice";
          end else if (blocks_left == 0) begin
            // slice padding to the next word boundary
            if (flag_rd_bit != 0) begin
              flag_rd_pos++;
              flag_rd_bit = 0;
            end
            slices_left--;
            state = (slices_left > 0) ? WALK_SLICE : WALK_END;
          end
        end
      end
      default: begin
        w = flag_word();
        if (!flag_short) begin
          if (w[31:24] != 8'hE0) begin
            flag_syntax = $sformatf("word %08h where an end-of-frame word was due", w);
          end else begin
            flag_frames[flag_frames.size()-1].ended    = 1'b1;
            flag_frames[flag_frames.size()-1].end_word = w;
            state = WALK_FRAME;
          end
        end
      end
    endcase

    if (flag_syntax != "") begin
      flag_broken = 1'b1;
      fail($sformatf("the stream at the link does not parse after %0d frame headers: %s", flag_frames.size(),
                     flag_syntax));
      return;
    end
    if (flag_short) return;
    for (int i = 0; i < flag_rd_pos; i++) void'(flag_words.pop_front());
    flag_bit         = flag_rd_bit;
    flag_state       = state;
    flag_slices_left = slices_left;
    flag_blocks_left = blocks_left;
  end
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    flag_frames.delete();
    flag_words.delete();
    flag_bit         = 0;
    flag_state       = WALK_FRAME;
    flag_slices_left = 0;
    flag_blocks_left = 0;
    flag_broken      = 1'b0;
    flag_in_packet   = 1'b0;
    flag_checked     = 0;
  end else if (flag_watch) begin
    if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (flag_in_packet || m_axis_tdata !== IDLE_WORD || m_axis_tlast === 1'b1) begin
        if (!flag_in_packet) begin
          flag_in_packet    = 1'b1;
          flag_packet_index = 0;
        end
        if (flag_packet_index == 1) flag_packet_length = int'(m_axis_tdata[15:0]);
        else if (flag_packet_index >= 2 && flag_packet_index < 255 && flag_packet_index < 2 + flag_packet_length)
          flag_words.push_back(m_axis_tdata);
        flag_packet_index++;
        if (m_axis_tlast === 1'b1) flag_in_packet = 1'b0;
      end
      if (flag_words.size() >= 64) flag_walk();
    end

    // snapshot reads must never return an unknown bit
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b0 &&
        paddr[12:2] inside {A_NORM_SNAP_COUNT[12:2], A_NORM_SNAP_SUM[12:2], A_NORM_SNAP_FRAME[12:2]} &&
        $isunknown(prdata))
      fail($sformatf("snapshot read of %04h returned %08h", paddr, prdata));
  end
end

// ============================================================================
// Checks against the model
// ============================================================================
function automatic void flag_totals_clear();
  /* verilator no_inline_task */
  flag_flagged.delete();
  flag_unmeasured = 0;
  flag_measured   = 0;
  flag_count_min  = -1;
  flag_count_max  = -1;
  flag_sum_min    = -1;
  flag_sum_max    = -1;
endfunction

typedef struct {
  int result;
  int measured;
  int flag;
  int count;
  int sum;
} flag_model_t;

function automatic flag_model_t flag_model(input int n);
  /* verilator no_inline_task */
  flag_model_t m;
  m.result = pm_frame_norm(n, m.measured, m.flag, m.count, m.sum);
  return m;
endfunction

function automatic string flag_text(input int value);
  /* verilator no_inline_task */
  return (value < 0) ? "any" : $sformatf("%0d", value);
endfunction

// Bits 18 and 19 of every end-of-frame word seen since the last call
function automatic void flag_check_ended();
  /* verilator no_inline_task */
  flag_walk();
  while (flag_checked < flag_frames.size() && flag_frames[flag_checked].ended) begin
    int          n;
    flag_frame_t f;
    flag_model_t m;
    bit          flag_bit;
    bit          unmeasured_bit;
    n              = flag_checked;
    f              = flag_frames[n];
    m              = flag_model(n);
    flag_bit       = f.end_word[18];
    unmeasured_bit = f.end_word[19];
    flag_checked++;

    if (f.end_word[15:0] != 16'(f.frame_number))
      fail($sformatf("end-of-frame word %08h of frame %0d carries another frame number", f.end_word,
                     f.frame_number));
    if (m.result < 0) begin
      fail($sformatf("the model holds no ended frame header %0d (frame %0d)", n, f.frame_number));
      continue;
    end
    if (m.measured == 0) begin
      if (!unmeasured_bit || flag_bit)
        fail($sformatf("frame %0d: end-of-frame word %08h, bits 19:18 %0b%0b, expected 10 (not measured)",
                       f.frame_number, f.end_word, unmeasured_bit, flag_bit));
    end else if (m.measured == 1) begin
      if (unmeasured_bit || (m.flag >= 0 && flag_bit != m.flag[0]))
        fail($sformatf("frame %0d: end-of-frame word %08h, bits 19:18 %0b%0b, expected 0%s (measured, C %s, S %s)",
                       f.frame_number, f.end_word, unmeasured_bit, flag_bit, flag_text(m.flag), flag_text(m.count),
                       flag_text(m.sum)));
    end else begin
      if (unmeasured_bit && flag_bit)
        fail($sformatf("frame %0d: end-of-frame word %08h has both bit 19 and bit 18 set", f.frame_number,
                       f.end_word));
      else if (!unmeasured_bit && m.flag >= 0 && flag_bit != m.flag[0])
        fail($sformatf("frame %0d: end-of-frame word %08h, flag %0b, expected %0d", f.frame_number, f.end_word,
                       flag_bit, m.flag));
    end

    if (flag_bit) flag_flagged.push_back(f.frame_number);
    if (unmeasured_bit) flag_unmeasured++;
    else flag_measured++;
    if (!unmeasured_bit && m.measured != 0 && m.count >= 0) begin
      if (flag_count_min < 0 || m.count < flag_count_min) flag_count_min = m.count;
      if (m.count > flag_count_max) flag_count_max = m.count;
    end
    if (!unmeasured_bit && m.measured != 0 && m.sum >= 0) begin
      if (flag_sum_min < 0 || m.sum < flag_sum_min) flag_sum_min = m.sum;
      if (m.sum > flag_sum_max) flag_sum_max = m.sum;
    end
    if (flag_verbose)
      $display("frame %0d (header %0d, set %02h, causes %04b): end word %08h, bits 19:18 %0b%0b; model measured %s flag %s C %s S %s",
               f.frame_number, n, f.set_id, f.causes[3:0], f.end_word, unmeasured_bit, flag_bit, flag_text(m.measured),
               flag_text(m.flag), flag_text(m.count), flag_text(m.sum));
  end
endfunction

// The snapshot registers hold the last frame whose end-of-frame word says
// measured, or 0 when no frame has been measured since reset.
task automatic flag_snapshot_check(input string when);
  /* verilator no_inline_task */
  bit [31:0]   count_word;
  bit [31:0]   sum_word;
  bit [31:0]   frame_word;
  int          last;
  flag_model_t m;
  flag_check_ended();
  reg_read(A_NORM_SNAP_COUNT, count_word);
  reg_read(A_NORM_SNAP_SUM, sum_word);
  reg_read(A_NORM_SNAP_FRAME, frame_word);
  last = -1;
  for (int n = 0; n < flag_checked; n++) if (!flag_frames[n].end_word[19]) last = n;
  if (last < 0) begin
    if (count_word != 0 || sum_word != 0 || frame_word != 0)
      fail($sformatf("snapshot %08h %08h %08h %s, with no measured frame since reset", count_word, sum_word,
                     frame_word, when));
    return;
  end
  m = flag_model(last);
  if (count_word[31] != 1'b1 || count_word[30:17] != 0 || count_word[15:11] != 0 || sum_word[31:22] != 0)
    fail($sformatf("NORM_SNAP_COUNT %08h NORM_SNAP_SUM %08h %s: valid clear or a reserved bit set", count_word,
                   sum_word, when));
  if (frame_word != 32'(flag_frames[last].frame_number))
    fail($sformatf("NORM_SNAP_FRAME %0d %s, the last measured frame is %0d", frame_word, when,
                   flag_frames[last].frame_number));
  if (count_word[16] != flag_frames[last].end_word[18])
    fail($sformatf("snapshot flag %0b %s, frame %0d's end-of-frame word %08h", count_word[16], when,
                   flag_frames[last].frame_number, flag_frames[last].end_word));
  if (m.count >= 0 && int'(count_word[10:0]) != m.count)
    fail($sformatf("snapshot C %0d of frame %0d %s, the model counts %0d", count_word[10:0],
                   flag_frames[last].frame_number, when, m.count));
  if (m.sum >= 0 && int'(sum_word[21:0]) != m.sum)
    fail($sformatf("snapshot S %0d of frame %0d %s, the model sums %0d", sum_word[21:0],
                   flag_frames[last].frame_number, when, m.sum));
  if (flag_verbose)
    $display("snapshot %s: frame %0d, C %0d, flag %0b, S %0d", when, frame_word, count_word[10:0], count_word[16],
             sum_word[21:0]);
endtask

function automatic string flag_list_text(input int numbers[$]);
  /* verilator no_inline_task */
  string text;
  text = "";
  foreach (numbers[i]) text = {text, (i == 0) ? ": " : ", ", $sformatf("%0d", numbers[i])};
  return text;
endfunction

// Counter, alarm cause and the lines of the summary
task automatic flag_final_check(input string label);
  /* verilator no_inline_task */
  longint    flagged_count;
  bit [31:0] status;
  flag_check_ended();
  check(flag_words.size() == 0 && flag_state == WALK_FRAME,
        $sformatf("%0d stream words after the last end-of-frame word", flag_words.size()));
  read_counter(C_NORM_FLAGGED_FRAMES, flagged_count);
  check_value("NORM_FLAGGED_FRAMES", flagged_count, flag_flagged.size());
  check_value("flagged end-of-frame words counted by the model", model_stat(PM_STAT_NORM_FLAGGED),
              flag_flagged.size());
  check_value("not-measured end-of-frame words counted by the model", model_stat(PM_STAT_NORM_UNMEASURED),
              flag_unmeasured);
  reg_read(A_IRQ_STATUS, status);
  check_value("IRQ_STATUS.NORM_FLAG", status[IRQ_NORM_FLAG], flag_flagged.size() > 0);
  $display("%s: %0d frames, %0d measured, %0d not measured, %0d flagged%s", label, flag_checked, flag_measured,
           flag_unmeasured, flag_flagged.size(), flag_list_text(flag_flagged));
  if (flag_count_min < 0 && flag_sum_min < 0)
    $display("%s: no measured frame with a known C or S", label);
  else
    $display("%s: C from %s to %s, S from %s to %s over the measured frames", label, flag_text(flag_count_min),
             flag_text(flag_count_max), flag_text(flag_sum_min), flag_text(flag_sum_max));
endtask

// Model findings of a pass are taken before the next reset starts the model
// afresh
function automatic void flag_pass_end(input string label);
  /* verilator no_inline_task */
  if (pm_errors() != 0) begin
    fail($sformatf("the model found %0d mismatches in %s", pm_errors(), label));
    for (int n = 0; n < pm_errors() && n < 10; n++) $display("  model: %s", pm_error_text(n));
  end
endfunction

typedef struct {
  int measured_blocks;
  int max_norm;
  int min_norm;
} flag_blocks_t;

function automatic flag_blocks_t flag_block_stats(input int n);
  /* verilator no_inline_task */
  flag_blocks_t b;
  if (pm_norm_block_stats(n, b.measured_blocks, b.max_norm, b.min_norm) < 0) begin
    fail($sformatf("the model holds no block statistics of frame header %0d", n));
    b = '{-1, -1, -1};
  end
  return b;
endfunction

// Snapshot reads taken while frames stream, each checked once the run has
// ended against the frame that it names
typedef struct {
  bit [31:0] count_word;
  bit [31:0] sum_word;
  bit [31:0] frame_word;
} flag_snapshot_t;

flag_snapshot_t flag_polls[$];

task automatic flag_poll_snapshot();
  /* verilator no_inline_task */
  flag_snapshot_t s;
  reg_read(A_NORM_SNAP_COUNT, s.count_word);
  reg_read(A_NORM_SNAP_SUM, s.sum_word);
  reg_read(A_NORM_SNAP_FRAME, s.frame_word);
  flag_polls.push_back(s);
endtask

function automatic void flag_polls_check(input string label);
  /* verilator no_inline_task */
  bit frames_seen[int];
  int invalid;
  invalid = 0;
  foreach (flag_polls[i]) begin
    flag_snapshot_t s;
    flag_model_t    m;
    s = flag_polls[i];
    if (!s.count_word[31]) begin
      invalid++;
      if (s.count_word != 0 || s.sum_word != 0 || s.frame_word != 0)
        fail($sformatf("snapshot read %0d: %08h %08h %08h without the valid bit", i, s.count_word, s.sum_word,
                       s.frame_word));
      continue;
    end
    frames_seen[int'(s.frame_word)] = 1'b1;
    m.result = pm_frame_norm_by_number(s.frame_word, m.measured, m.flag, m.count, m.sum);
    if (m.result < 0) fail($sformatf("snapshot read %0d names frame %0d, which the model has not decoded", i,
                                     s.frame_word));
    else if (m.measured == 0) fail($sformatf("snapshot read %0d names frame %0d, which is not measured", i,
                                             s.frame_word));
    else if ((m.flag >= 0 && s.count_word[16] != m.flag[0]) || (m.count >= 0 && int'(s.count_word[10:0]) != m.count) ||
             (m.sum >= 0 && int'(s.sum_word[21:0]) != m.sum))
      fail($sformatf("snapshot read %0d of frame %0d: C %0d flag %0b S %0d, the model gives C %s flag %s S %s", i,
                     s.frame_word, s.count_word[10:0], s.count_word[16], s.sum_word[21:0], flag_text(m.count),
                     flag_text(m.flag), flag_text(m.sum)));
  end
  $display("%s: %0d snapshot reads while frames streamed, %0d before the first snapshot, %0d frames named",
           label, flag_polls.size(), invalid, frames_seen.num());
endfunction

// ============================================================================
// Limits and sets
// ============================================================================
// Every set of these tests is the default set under its own set ID, because
// the model takes a frame's limits from the set named in its header. The
// shadow bank holds the default weights, so only SET_ID and NORM_LIMITS are
// written.
task automatic flag_load_limits(input int set_id, input bit [31:0] limits);
  /* verilator no_inline_task */
  reg_write(A_SH_W_SET_ID, 32'(set_id));
  reg_write(A_SH_W_NORM_LIMITS, limits);
  reg_check(A_SH_W_NORM_LIMITS, limits & FLAG_LIMITS_FIELDS, "SH_W_NORM_LIMITS");
  pm_weight_word(set_id, IDX_SET_ID, 32'(set_id));
  pm_weight_word(set_id, IDX_NORM_LIMITS, limits);
endtask

// CRC of a set of 652 words followed by its NORM_LIMITS word
function automatic bit [31:0] flag_set_crc(const ref wset_t words, input bit [31:0] limits);
  /* verilator no_inline_task */
  crc32_c    crc;
  bit [31:0] value;
  crc   = new();
  value = 32'hFFFF_FFFF;
  for (int n = 0; n <= IDX_SET_ID; n++) value = crc.add_word(value, words[n]);
  value = crc.add_word(value, limits & FLAG_LIMITS_FIELDS);
  return ~value;
endfunction

// All 653 words of a set with every strobe, for the repair of a bank
task automatic flag_load_full_set(const ref wset_t words, input bit [31:0] limits, input string name);
  /* verilator no_inline_task */
  int set_id;
  set_id = int'(words[IDX_SET_ID][7:0]);
  for (int n = 0; n <= IDX_SET_ID; n++) begin
    reg_write(set_word_addr(n), words[n]);
    pm_weight_word(set_id, n, words[n]);
  end
  reg_write(A_SH_W_NORM_LIMITS, limits);
  pm_weight_word(set_id, IDX_NORM_LIMITS, limits);
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, flag_set_crc(words, limits), {"SH_W_CRC of ", name});
endtask

task automatic flag_setup(input int width, input int height, input int e, input int set_id,
                          input bit [31:0] limits, input int idle_timeout = 16384);
  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  setup(256, 256, 64, idle_timeout);
  reg_write(A_SH_ROI, (32'(height) << 16) | 32'(width));
  reg_write(A_SH_CODING, 32'(e));
  flag_load_limits(set_id, limits);
  request_swap();
  flag_watch   = 1'b1;
  flag_verbose = 1'b1;
  flag_totals_clear();
endtask

// One frame, then the link drained and every check of its end
task automatic flag_send(input frame_c f);
  u_source.send_frame(f);
  flag_frames_sent++;
  drain(flag_frames_sent);
  flag_snapshot_check($sformatf("after frame %0d", f.number));
endtask

// A frame on a set of its own, swapped in at its header
task automatic flag_send_on(input frame_c f, input int set_id, input bit [31:0] limits);
  flag_load_limits(set_id, limits);
  request_swap();
  flag_send(f);
  reg_check(A_ACT_W_NORM_LIMITS, limits & FLAG_LIMITS_FIELDS, $sformatf("ACT_W_NORM_LIMITS after frame %0d", f.number));
endtask

// The model's view of frame header n against what the test built it for
function automatic void flag_expect(input int n, input int measured, input int flag, input int count = -1,
                                    input string why = "");
  /* verilator no_inline_task */
  flag_model_t m;
  m = flag_model(n);
  if (m.result < 0) begin
    fail($sformatf("the model holds no ended frame header %0d (%s)", n, why));
    return;
  end
  if (m.measured != measured || (measured == 1 && m.flag != flag) || (count >= 0 && m.count != count))
    fail($sformatf("frame header %0d (%s): the model gives measured %0d flag %0d C %0d, the test built it for measured %0d flag %0d C %s",
                   n, why, m.measured, m.flag, m.count, measured, flag, flag_text(count)));
endfunction

function automatic int flag_model_count(input int n);
  /* verilator no_inline_task */
  flag_model_t m;
  m = flag_model(n);
  return m.count;
endfunction

function automatic int flag_measured_blocks(input int n);
  /* verilator no_inline_task */
  flag_blocks_t b;
  b = flag_block_stats(n);
  return b.measured_blocks;
endfunction

// The end-of-frame bits of frame header n at the link
function automatic bit [1:0] flag_end_bits(input int n);
  /* verilator no_inline_task */
  flag_check_ended();
  if (n >= flag_frames.size() || !flag_frames[n].ended) begin
    fail($sformatf("no end-of-frame word of frame header %0d at the link", n));
    return 2'bxx;
  end
  return flag_frames[n].end_word[19:18];
endfunction

// ============================================================================
// Stimulus
// ============================================================================
// Pixels of a block where a residual of -767 drives every one of the 16
// default latents to -128: the sum of D[k][p] over them is at least 168 for
// every k, and 767 x 168 / 512 is above 128.
localparam bit [63:0] FLAG_SATURATING_MASK = 64'h8330_3211_A190_03AF;

function automatic frame_c flag_beamline(input int index, input int width, input int height);
  /* verilator no_inline_task */
  return workload_frame(PM_WL_BEAMLINE, index, width, height);
endfunction

// Containers 4,095 (index 767) everywhere but at the mask's pixels, which
// are 0
function automatic frame_c flag_saturating_frame(input int width, input int height);
  /* verilator no_inline_task */
  frame_c f;
  f = flat_frame(4095, width, height);
  for (int y = 0; y < height; y++) begin
    for (int x = 0; x < width; x++) begin
      if (FLAG_SATURATING_MASK[8 * (y % 8) + (x % 8)]) f.pixel_override[y * 256 + x] = 0;
    end
  end
  return f;
endfunction

// ============================================================================
// norm_limits_directed
// ============================================================================
// Eleven frames at 64 x 64 and E = 1, each on a set of its own, three times
// from reset. The first pass learns the largest and smallest block norm of
// every frame, the second the count C of frames 3 and 4 at a block limit
// between them, and the third sets the limits from those figures:
//   frame 1  block limit at the largest norm, no block outlying
//   frame 2  block limit one below it, flagged at frame limit 1
//   frame 3  frame limit equal to C, flagged
//   frame 4  frame limit C + 1, not flagged
//   frame 6  every latent at -128 (n = 2,048) against block limit 2,047,
//            all 64 blocks outlying and frame limit 64
//   frame 8  the same frame against block limit 2,048
//   frame 9  frame limit 0, not measured
//   frame 10 block limit 0, flagged
// Frames 5 and 7 are flat at 4,095, so frames 6 and 8 see a residual of
// -767 at the mask's pixels. The alarm cause is enabled in the third pass.
localparam int FLAG_DIRECTED_FRAMES = 11;
localparam int FLAG_DIRECTED_ROI    = 64;

function automatic frame_c flag_directed_frame(input int k);
  /* verilator no_inline_task */
  frame_c f;
  case (k)
    5, 7:    f = flat_frame(4095, FLAG_DIRECTED_ROI, FLAG_DIRECTED_ROI);
    6, 8:    f = flag_saturating_frame(FLAG_DIRECTED_ROI, FLAG_DIRECTED_ROI);
    9, 10:   f = flag_beamline(k - 4, FLAG_DIRECTED_ROI, FLAG_DIRECTED_ROI);
    default: f = flag_beamline(k, FLAG_DIRECTED_ROI, FLAG_DIRECTED_ROI);
  endcase
  return f;
endfunction

task automatic flag_directed_pass(input string label, input bit [31:0] limits[FLAG_DIRECTED_FRAMES],
                                  input bit alarm = 1'b0);
  flag_setup(FLAG_DIRECTED_ROI, FLAG_DIRECTED_ROI, 1, 8'h40, limits[0]);
  if (alarm) reg_write(A_IRQ_MASK, 32'h07 | (32'(1) << IRQ_NORM_FLAG));
  flag_frames_sent = 0;
  for (int k = 0; k < FLAG_DIRECTED_FRAMES; k++) begin
    frame_c f;
    f = flag_directed_frame(k);
    if (k == 0) flag_send(f);
    else flag_send_on(f, 8'h40 + k, limits[k]);
  end
  latent_report();
  check_clean_run(FLAG_DIRECTED_FRAMES);
  flag_final_check(label);
endtask

task automatic test_norm_limits_directed();
  bit [31:0]    limits[FLAG_DIRECTED_FRAMES];
  flag_blocks_t stats[FLAG_DIRECTED_FRAMES];
  int           middle[FLAG_DIRECTED_FRAMES];
  int           count3;
  int           count4;
  bit [31:0]    status;
  max_cycles = 600_000;

  // pass 1: nothing outlying, every frame measured
  foreach (limits[k]) limits[k] = flag_limits(FLAG_BLOCK_MAX, 1);
  flag_directed_pass("pass 1", limits);
  for (int k = 1; k < FLAG_DIRECTED_FRAMES; k++) begin
    stats[k]  = flag_block_stats(k);
    middle[k] = (stats[k].max_norm + stats[k].min_norm) / 2;
    $display("pass 1 frame %0d: %0d blocks measured, norms %0d to %0d", k, stats[k].measured_blocks,
             stats[k].min_norm, stats[k].max_norm);
    flag_expect(k, 1, 0, 0, "pass 1");
  end
  for (int k = 6; k <= 8; k += 2) begin
    check_value($sformatf("pass 1 frame %0d: smallest norm of the saturating frame", k), stats[k].min_norm, 2048);
    check_value($sformatf("pass 1 frame %0d: largest norm of the saturating frame", k), stats[k].max_norm, 2048);
    check_value($sformatf("pass 1 frame %0d: measured blocks", k), stats[k].measured_blocks, 64);
  end
  for (int k = 3; k <= 4; k++)
    check(stats[k].max_norm > stats[k].min_norm, $sformatf("pass 1 frame %0d: every block has one norm", k));
  check(stats[2].max_norm > 0, "pass 1 frame 2: every norm is 0");
  flag_pass_end("pass 1");

  // pass 2: C of frames 3 and 4 between their extremes
  limits[3] = flag_limits(middle[3], 1);
  limits[4] = flag_limits(middle[4], 1);
  flag_directed_pass("pass 2", limits);
  count3 = flag_model_count(3);
  count4 = flag_model_count(4);
  $display("pass 2: frame 3 C %0d at block limit %0d, frame 4 C %0d at block limit %0d", count3, middle[3], count4,
           middle[4]);
  check(count3 >= 1 && count4 >= 0, "pass 2: no count for frames 3 and 4");
  flag_pass_end("pass 2");

  // pass 3: the limits at and around the model's figures
  limits[1]  = flag_limits(stats[1].max_norm, 1);
  limits[2]  = flag_limits(stats[2].max_norm - 1, 1);
  limits[3]  = flag_limits(middle[3], count3);
  limits[4]  = flag_limits(middle[4], count4 + 1);
  limits[5]  = flag_limits(FLAG_BLOCK_MAX, 1);
  limits[6]  = flag_limits(2047, 64);
  limits[7]  = flag_limits(FLAG_BLOCK_MAX, 1);
  limits[8]  = flag_limits(2048, 1);
  limits[9]  = flag_limits(5, 0);
  limits[10] = flag_limits(0, 1);
  flag_directed_pass("pass 3", limits, 1'b1);
  flag_expect(1, 1, 0, 0, "block limit at the largest norm");
  flag_expect(2, 1, 1, -1, "block limit one below the largest norm");
  flag_expect(3, 1, 1, count3, "frame limit at C");
  flag_expect(4, 1, 0, count4, "frame limit C + 1");
  flag_expect(6, 1, 1, 64, "n = 2,048 above block limit 2,047");
  flag_expect(8, 1, 0, 0, "n = 2,048 at block limit 2,048");
  flag_expect(9, 0, 0, -1, "frame limit 0");
  check(flag_end_bits(0) == 2'b10, "frame 0, first after reset, is not marked not measured at the link");
  check(flag_end_bits(6) == 2'b01, "frame 6 is not flagged at the link");
  check(flag_end_bits(8) == 2'b00, "frame 8 is not measured and unflagged at the link");
  check(flag_end_bits(9) == 2'b10, "frame 9 at frame limit 0 is not marked not measured at the link");

  // alarm cause, enabled in this pass
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_NORM_FLAG] == 1'b1, "IRQ_STATUS.NORM_FLAG clear after flagged frames");
  wait_cycles(2);
  check(irq === 1'b1, "irq low with IRQ_STATUS.NORM_FLAG set and enabled");
  reg_write(A_IRQ_STATUS, 32'(1) << IRQ_NORM_FLAG);
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_NORM_FLAG] == 1'b0, "IRQ_STATUS.NORM_FLAG still set after its W1C");
  wait_cycles(2);
  check(irq === 1'b0, "irq high after IRQ_STATUS.NORM_FLAG was cleared");
  error_counters_zero();
  log_count_check(0);
endtask

// ============================================================================
// norm_a1_fresh
// ============================================================================
// Design review A1. After reset, frame 0 delivers three of its 16 slices
// and the idle timeout closes it, so rows 3 to 15 stay fresh and frame 1
// measures the 24 blocks of rows 0 to 2 alone. Frame 2 measures all 128.
// The ROI then grows to 64 x 256, whose frame (cause 10) delivers its first
// 16 slices and is closed by the next header. The frame after it measures
// rows 0 to 15 alone, and the one after all 256 blocks. The rows that stay
// fresh hold a reference never written since reset, so their latents would
// swing C and S if they were counted; the limits flag a frame with 25
// outlying blocks, more than any legal count of frame 1.
localparam int FLAG_A1_WIDTH   = 64;
localparam int FLAG_A1_TIMEOUT = 1000;

task automatic test_norm_a1_fresh();
  frame_c    f;
  bit [31:0] limits;
  max_cycles = 400_000;
  limits     = flag_limits(255, 25);
  flag_setup(FLAG_A1_WIDTH, 128, 1, 8'h51, limits, FLAG_A1_TIMEOUT);
  flag_frames_sent = 0;

  // frame 0, three slices and the idle timeout
  f = flag_beamline(0, FLAG_A1_WIDTH, 128);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 23);
  u_source.idle(FLAG_A1_TIMEOUT + 200);
  check_value("idle timeouts seen by the testbench", timeouts_seen, 1);
  flag_frames_sent++;
  drain(flag_frames_sent);
  flag_snapshot_check("after frame 0, truncated");
  for (int i = 1; i <= 3; i++) flag_send(flag_beamline(i, FLAG_A1_WIDTH, 128));

  check(flag_end_bits(0) == 2'b10, "frame 0 (cause 8) is not marked not measured at the link");
  check_value("causes of frame 0", flag_frames[0].causes, 1);
  for (int n = 1; n <= 3; n++) begin
    check(flag_end_bits(n) == 2'b00, $sformatf("frame %0d is not measured and unflagged at the link", n));
    check_value($sformatf("causes of frame %0d", n), flag_frames[n].causes, 0);
  end
  check_value("measured blocks of frame 1, rows 0 to 2", flag_measured_blocks(1), 24);
  check_value("measured blocks of frame 2", flag_measured_blocks(2), 128);
  counter_check(C_TRUNCATED_FRAMES, 1);

  // ROI growth, first frame closed by the next header after 16 slices
  flag_load_limits(8'h52, limits);
  reg_write(A_SH_ROI, (32'd256 << 16) | 32'(FLAG_A1_WIDTH));
  request_swap();
  f = flag_beamline(4, FLAG_A1_WIDTH, 256);
  f.rows    = 128;
  f.trailer = 1'b0;
  u_source.send_frame(f);
  flag_frames_sent++;
  for (int i = 5; i <= 7; i++) flag_send(flag_beamline(i, FLAG_A1_WIDTH, 256));

  check(flag_end_bits(4) == 2'b10, "frame 4 (cause 10) is not marked not measured at the link");
  check_value("causes of frame 4", flag_frames[4].causes, 4);
  for (int n = 5; n <= 7; n++) begin
    check(flag_end_bits(n) == 2'b00, $sformatf("frame %0d is not measured and unflagged at the link", n));
    check_value($sformatf("causes of frame %0d", n), flag_frames[n].causes, 0);
  end
  check_value("measured blocks of frame 5, rows 0 to 15", flag_measured_blocks(5), 128);
  check_value("measured blocks of frame 6", flag_measured_blocks(6), 256);
  for (int n = 0; n <= 7; n++) flag_expect(n, (n == 0 || n == 4) ? 0 : 1, 0, -1, "no flag expected");

  latent_report();
  check_clean_run(8);
  counter_check(C_TRUNCATED_FRAMES, 2);
  counter_check(C_REF_UNCORRECTABLE, 0);
  counter_check(C_REF_CORRECTED, 0);
  log_count_check(2);
  flag_final_check("norm_a1_fresh");
endtask

// ============================================================================
// norm_a2_bank_error
// ============================================================================
// Design review A2 on the RAD_HARD=0 build. Bit 3 of s1 of hidden unit 0
// flips in the active bank in the middle of frame 3 (9 becomes 1), which
// makes the DC latent of every rising block saturate at 127. Flat frames
// alternate between 40 and 47, whose blocks have a norm near 56 on the
// default weights. Set X (limits 100 and 9) flags none of them. From the
// flip until the bank is rewritten, every block that step 5 of the decision
// reaches is left out. The eight forced blocks of the refresh row do not
// reach step 5 and may still be measured, with latents from the flipped
// weights, so the frame limit of 9 lies above them: a frame is flagged only
// if the LATENT candidates were measured. Set Y (limits 40 and 9) then flags
// every frame, the flagged bank is repaired in the order of the
// specification, and set X, swapped back, measures again without a flag.
// The model takes the norms of the blocks that may be measured from the
// true weights, so no snapshot of a rising frame on the bank in error is
// compared.
localparam int FLAG_A2_ROI        = 64;
localparam int FLAG_A2_FLIP_FRAME = 3;
localparam int FLAG_A2_FLIP_WORD  = 640;  // SH_W_SHIFT[0], s1 of units 0 to 7
localparam int FLAG_A2_FLIP_BIT   = 3;

event flag_weight_flip;
int   flag_weight_flip_bank = 0;
int   flag_weight_flips     = 0;

`ifndef PAG_NETLIST
if (!RAD_HARD && LATENT) begin : g_flag_weight_flip
  always @(flag_weight_flip) begin
    if (flag_weight_flip_bank == 0) begin
      u_dut.u_wstore.g_bank[0].u_bank.g_parity.g_word[FLAG_A2_FLIP_WORD].copy0_q[FLAG_A2_FLIP_BIT] =
          ~u_dut.u_wstore.g_bank[0].u_bank.g_parity.g_word[FLAG_A2_FLIP_WORD].copy0_q[FLAG_A2_FLIP_BIT];
    end else begin
      u_dut.u_wstore.g_bank[1].u_bank.g_parity.g_word[FLAG_A2_FLIP_WORD].copy0_q[FLAG_A2_FLIP_BIT] =
          ~u_dut.u_wstore.g_bank[1].u_bank.g_parity.g_word[FLAG_A2_FLIP_WORD].copy0_q[FLAG_A2_FLIP_BIT];
    end
    flag_weight_flips++;
  end
end
`endif

function automatic frame_c flag_step_frame(input int n);
  /* verilator no_inline_task */
  return flat_frame((n % 2 == 1) ? 47 : 40, FLAG_A2_ROI, FLAG_A2_ROI);
endfunction

task automatic test_norm_a2_bank_error();
  wset_t     set_x;
  bit [31:0] limits_x;
  bit [31:0] limits_y;
  bit [31:0] value;
  int        bank_x;
  int        polls;
  if (RAD_HARD) begin
    fail("norm_a2_bank_error needs the RAD_HARD=0 build");
    return;
  end
  max_cycles = 300_000;
  limits_x   = flag_limits(100, 9);
  limits_y   = flag_limits(40, 9);
  renamed_default_set(8'h21, set_x);
  flag_setup(FLAG_A2_ROI, FLAG_A2_ROI, 1, 8'h21, limits_x);
  flag_frames_sent = 0;
  flag_send(flag_step_frame(0));
  reg_read(A_STATUS, value);
  bank_x = int'(value[0]);
  flag_weight_flip_bank = bank_x;

  // frames 1 to 6 on X, the flip in frame 3
  fork
    for (int n = 1; n <= 6; n++) u_source.send_frame(flag_step_frame(n));
    begin
      wait (headers_accepted >= FLAG_A2_FLIP_FRAME + 1 && u_source.frame_row >= FLAG_A2_ROI / 2);
      @(negedge clk);
      -> flag_weight_flip;
      pm_note_weight_upset(8'h21, FLAG_A2_FLIP_FRAME);
      $display("s1 of unit 0 in bank %0d flipped at bit %0d in frame %0d, cycle %0d", bank_x, FLAG_A2_FLIP_BIT,
               FLAG_A2_FLIP_FRAME, cycle);
    end
  join
  flag_frames_sent += 6;
  drain(flag_frames_sent);
  flag_snapshot_check("after frame 6, the bank in error");
  check_value("weight flips deposited", flag_weight_flips, 1);
  reg_read(A_STATUS, value);
  check(value[4 + bank_x] == 1'b1, $sformatf("STATUS bit %0d clear with bank %0d in error", 4 + bank_x, bank_x));

  // repair: Y in, then the flagged bank rewritten, then X back in
  flag_load_limits(8'h22, limits_y);
  request_swap();
  flag_send(flag_step_frame(7));
  flag_send(flag_step_frame(8));
  polls = 0;
  do begin
    reg_read(A_BANK_COUNT, value);
    polls++;
  end while (value[8*bank_x+:4] != 4'h0 && polls < 1000);
  check(value[8*bank_x+:4] == 4'h0, "the flagged bank never returns to a count of 0");
  flag_load_full_set(set_x, limits_x, "set X rewritten");
  reg_read(A_STATUS, value);
  check(value[5:4] == 2'b00, $sformatf("STATUS %08h after the flagged bank was rewritten", value));
  request_swap();
  flag_send(flag_step_frame(9));
  flag_send(flag_step_frame(10));
  latent_report();

  // the model's view against the design of the test
  for (int n = 1; n < FLAG_A2_FLIP_FRAME; n++) flag_expect(n, 1, 0, 0, "set X before the flip");
  for (int n = 7; n <= 8; n++) flag_expect(n, 1, 1, -1, "set Y");
  for (int n = 9; n <= 10; n++) flag_expect(n, 1, 0, 0, "set X rewritten");
  for (int n = FLAG_A2_FLIP_FRAME; n <= 6; n++)
    check(flag_end_bits(n) != 2'b01, $sformatf("frame %0d flagged with its bank in error", n));

  check_clean_run(11);
  counter_check(C_TMR_CORRECTIONS, 1);
  error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  log_count_check(1);
  log_check(0, LOG_REG_PARITY, 0, FLAG_A2_FLIP_FRAME);
  flag_final_check("norm_a2_bank_error");
endtask

// ============================================================================
// norm_a3_unmeasured
// ============================================================================
// Design review A3 at 64 x 256. Three frames at the reset limits (0), then
// set 0x31 (block limit 0, frame limit 1), under which a frame with any
// block of a norm above 0 is flagged: a clean frame, a frame with every row
// CRC bad, a header closed by its trailer and a header closed by the next
// header (32 missing slices each), a clean frame, and two frames of set
// 0x32 (block limit 5, frame limit 0). The frames that measure nothing
// publish no snapshot.
localparam int FLAG_A3_WIDTH  = 64;
localparam int FLAG_A3_HEIGHT = 256;

task automatic test_norm_a3_unmeasured();
  frame_c f;
  max_cycles = 400_000;
  if (!LATENT) fail($sformatf("%s needs the LATENT=1 build", test_name));
  setup(FLAG_A3_WIDTH, FLAG_A3_HEIGHT);
  flag_watch   = 1'b1;
  flag_verbose = 1'b1;
  flag_totals_clear();
  flag_frames_sent = 0;
  reg_check(A_SH_W_NORM_LIMITS, 32'h0, "SH_W_NORM_LIMITS after reset");
  reg_check(A_ACT_W_NORM_LIMITS, 32'h0, "ACT_W_NORM_LIMITS after reset");

  // reset limits
  for (int i = 0; i < 3; i++) flag_send(flag_beamline(i, FLAG_A3_WIDTH, FLAG_A3_HEIGHT));
  for (int n = 0; n < 3; n++) begin
    flag_expect(n, 0, 0, -1, "reset limits");
    check(flag_end_bits(n) == 2'b10, $sformatf("frame %0d at the reset limits is measured at the link", n));
  end

  // set 0x31
  flag_send_on(flag_beamline(3, FLAG_A3_WIDTH, FLAG_A3_HEIGHT), 8'h31, flag_limits(0, 1));
  f = flag_beamline(4, FLAG_A3_WIDTH, FLAG_A3_HEIGHT);
  for (int row = 0; row < FLAG_A3_HEIGHT; row++) f.row_fault[row] = ROW_BAD_CRC;
  flag_send(f);
  f = flag_beamline(5, FLAG_A3_WIDTH, FLAG_A3_HEIGHT);
  f.rows = 0;
  flag_send(f);
  f = flag_beamline(6, FLAG_A3_WIDTH, FLAG_A3_HEIGHT);
  f.rows    = 0;
  f.trailer = 1'b0;
  u_source.send_frame(f);
  flag_frames_sent++;
  flag_send(flag_beamline(7, FLAG_A3_WIDTH, FLAG_A3_HEIGHT));

  // set 0x32, frame limit 0
  flag_send_on(flag_beamline(8, FLAG_A3_WIDTH, FLAG_A3_HEIGHT), 8'h32, flag_limits(5, 0));
  flag_send(flag_beamline(9, FLAG_A3_WIDTH, FLAG_A3_HEIGHT));
  latent_report();

  flag_expect(3, 1, 1, -1, "block limit 0");
  flag_expect(7, 1, 1, -1, "block limit 0");
  for (int n = 4; n <= 6; n++) begin
    flag_expect(n, 0, 0, -1, "no block measured");
    check(flag_end_bits(n) == 2'b10, $sformatf("frame %0d with no block measured is measured at the link", n));
  end
  for (int n = 8; n <= 9; n++) begin
    flag_expect(n, 0, 0, -1, "frame limit 0");
    check(flag_end_bits(n) == 2'b10, $sformatf("frame %0d at frame limit 0 is measured at the link", n));
  end
  check_value("measured blocks of frame 4, every row bad", flag_measured_blocks(4), 0);
  check_value("measured blocks of frame 5, every slice missing", flag_measured_blocks(5), 0);

  check_clean_run(10);
  counter_check(C_ROW_CRC_ERRORS, FLAG_A3_HEIGHT);
  counter_check(C_MISSING_SLICES, 2 * FLAG_A3_HEIGHT / 8);
  counter_check(C_TRUNCATED_FRAMES, 2);
  flag_final_check("norm_a3_unmeasured");
endtask

// ============================================================================
// norm_a5_swap
// ============================================================================
// Design review A5. Set A (block limit 0, frame limit 1) flags every frame
// with a block of a norm above 0, and set B (block limit 4,095) flags none.
// Beamline frames 1 to 8 alternate between them, each on the bank that the
// swap before its header brought back. The swaps before frames 3 and 6 are
// requested in the cycle of the previous frame's trailer with the link held,
// with an upset in one copy of the shadow bank's SET_ID and of a W1 byte.
localparam int FLAG_A5_ROI    = 64;
localparam int FLAG_A5_FRAMES = 9;

task automatic flag_a5_trailer_swap(input frame_c f, input int next_index, output frame_c next);
  bit        err;
  bit [31:0] value;
  longint    write_edge;
  longint    beat_edge;
  reg_read(A_STATUS, value);
  shadow_upset_bank = 1 - int'(value[0]);
  u_sink.mode       = READY_HOLD;
  u_source.send_header(f);
  u_source.send_rows(f, 0, FLAG_A5_ROI - 1);
  fork
    begin
      u_apb.write(A_COMMAND, 32'h2, err);
      write_edge = u_apb.done_cycle;
      if (RAD_HARD) -> shadow_upset;
    end
    begin
      next_cycle();
      u_source.send_trailer(f);
      beat_edge = u_source.last_accept_cycle;
    end
  join
  check(!err, $sformatf("COMMAND.SWAP write in frame %0d's trailer cycle returned pslverr", f.number));
  check_value($sformatf("cycle of frame %0d's trailer against the swap request", f.number), beat_edge, write_edge);
  next = flag_beamline(next_index, FLAG_A5_ROI, FLAG_A5_ROI);
  u_source.send_header(next);
  reg_check(A_COMMAND, 32'h0, $sformatf("COMMAND.SWAP after frame %0d's header", next.number));
  u_sink.mode = READY_ALWAYS;
  u_source.send_rows(next, 0, FLAG_A5_ROI - 1);
  u_source.send_trailer(next);
  flag_frames_sent += 2;
  drain(flag_frames_sent);
  flag_snapshot_check($sformatf("after frame %0d", next.number));
endtask

task automatic test_norm_a5_swap();
  bit [31:0] limits_a;
  bit [31:0] limits_b;
  bit [31:0] value;
  int        set_of[FLAG_A5_FRAMES];
  longint    corrections;
  frame_c    f;
  max_cycles = 300_000;
  limits_a   = flag_limits(0, 1);
  limits_b   = flag_limits(FLAG_BLOCK_MAX, 1);
  flag_setup(FLAG_A5_ROI, FLAG_A5_ROI, 1, 8'hA1, limits_a);
  flag_frames_sent = 0;
  shadow_upsets    = 0;
  flag_send(flag_beamline(0, FLAG_A5_ROI, FLAG_A5_ROI));
  reg_check(A_COMMAND, 32'h0, "COMMAND.SWAP after frame 0");
  flag_load_limits(8'hB2, limits_b);

  // odd frames on B, even on A
  for (int n = 0; n < FLAG_A5_FRAMES; n++) set_of[n] = (n % 2 == 1) ? 8'hB2 : 8'hA1;
  request_swap();
  flag_send(flag_beamline(1, FLAG_A5_ROI, FLAG_A5_ROI));
  f = flag_beamline(2, FLAG_A5_ROI, FLAG_A5_ROI);
  request_swap();
  flag_a5_trailer_swap(f, 3, f);
  reg_check(A_ACT_W_NORM_LIMITS, limits_b, "ACT_W_NORM_LIMITS with frame 3 on set B");
  request_swap();
  flag_send(flag_beamline(4, FLAG_A5_ROI, FLAG_A5_ROI));
  f = flag_beamline(5, FLAG_A5_ROI, FLAG_A5_ROI);
  request_swap();
  flag_a5_trailer_swap(f, 6, f);
  reg_check(A_ACT_W_NORM_LIMITS, limits_a, "ACT_W_NORM_LIMITS with frame 6 on set A");

  // frame 8's swap requested while frame 7 streams in
  request_swap();
  fork
    for (int n = 7; n < FLAG_A5_FRAMES; n++) u_source.send_frame(flag_beamline(n, FLAG_A5_ROI, FLAG_A5_ROI));
    begin
      wait (headers_accepted >= 8);
      wait (u_source.frame_row >= FLAG_A5_ROI / 2);
      request_swap();
    end
  join
  flag_frames_sent += 2;
  drain(flag_frames_sent);
  latent_report();

  for (int n = 0; n < FLAG_A5_FRAMES; n++)
    check_value($sformatf("set ID of frame %0d at the link", n), flag_frames[n].set_id, set_of[n]);
  for (int n = 1; n < FLAG_A5_FRAMES; n++) begin
    if (set_of[n] == 8'hB2) begin
      flag_expect(n, 1, 0, 0, "set B");
      check(flag_end_bits(n) == 2'b00, $sformatf("frame %0d on set B is not measured and unflagged", n));
    end else begin
      flag_expect(n, 1, 1, -1, "set A");
      check(flag_end_bits(n) == 2'b01, $sformatf("frame %0d on set A is not flagged", n));
    end
  end

  check_clean_run(FLAG_A5_FRAMES);
  read_counter(C_TMR_CORRECTIONS, corrections);
  if (RAD_HARD) begin
    check_value("shadow upsets deposited", shadow_upsets, 2);
    check(corrections >= 2, $sformatf("TMR_CORRECTIONS %0d after two upsets", corrections));
    error_counters_zero(32'(1) << C_TMR_CORRECTIONS);
  end else begin
    error_counters_zero();
  end
  flag_final_check("norm_a5_swap");
endtask

// ============================================================================
// norm_exclusions
// ============================================================================
// Set 0x61 (block limit 0, frame limit 1) counts every measured block with a
// norm above 0, so each exclusion moves C by one block and S by its norm,
// which the snapshot after every frame shows. At 64 x 64 and E = 1:
//   frame 0  cause 8, not measured
//   frame 1  clean
//   frame 2  row 13 CRC bad, slice 1 left out
//   frame 3  double error in line 2 of block (5, 3) of the reference
//   frame 4  flips in an encoder slice of block (2, 6) and a decoder slice
//            of block (5, 1)
//   frame 5  double error in line 3 of block column 4 of slice 2 in the
//            line buffer, block (2, 4) substituted
//   frame 6  restart in row 40, filler blocks for the rest
//   frame 7  cause 9, not measured
//   frame 8  clean
//   frame 9  frame-number gap (cause 11), measured
//   frame 10 ROI change to 64 x 32 (cause 10), not measured
//   frame 11 clean at 64 x 32
localparam int FLAG_EX_ROI = 64;

// At block limit 0 every measured block with a norm above 0 is outlying, so
// the snapshot's C of frame header n counts the blocks that the model
// measures for certain, where the model leaves C open
task automatic flag_blocks_count_check(input int n);
  /* verilator no_inline_task */
  flag_blocks_t b;
  bit [31:0]    word;
  b = flag_block_stats(n);
  reg_read(A_NORM_SNAP_COUNT, word);
  if (b.min_norm > 0)
    check_value($sformatf("snapshot C of frame header %0d against its measured blocks", n), word[10:0],
                b.measured_blocks);
endtask

`ifndef PAG_NETLIST

task automatic test_norm_exclusions();
  frame_c    f;
  bit [31:0] limits;
  bit [31:0] value;
  bit        err;
  int        polls;
  int        expected_blocks[int];
  max_cycles = 400_000;
  limits     = flag_limits(0, 1);
  flag_setup(FLAG_EX_ROI, FLAG_EX_ROI, 1, 8'h61, limits);
  flag_frames_sent = 0;
  slice_plan.delete();
  slice_noted.delete();
  slice_flips = 0;

  flag_send(flag_beamline(0, FLAG_EX_ROI, FLAG_EX_ROI));
  flag_send(flag_beamline(1, FLAG_EX_ROI, FLAG_EX_ROI));
  expected_blocks[1] = 64;

  // bad row
  f = flag_beamline(2, FLAG_EX_ROI, FLAG_EX_ROI);
  f.row_fault[13] = ROW_BAD_CRC;
  flag_send(f);
  expected_blocks[2] = 56;
  flag_blocks_count_check(2);

  // reference double error, read in frame 3
  ref_uncorrectable(5 * 8 + 2, 3);
  pm_note_ref_ded(5, 3);
  flag_send(flag_beamline(3, FLAG_EX_ROI, FLAG_EX_ROI));
  expected_blocks[3] = 63;
  flag_blocks_count_check(3);

  // weight slice parity
  slice_plan_add(4, 2, 6, SLICE_ENC_L1, 3);
  slice_plan_add(4, 5, 1, SLICE_DEC_L2, 5);
  slice_watch = 1'b1;
  flag_send(flag_beamline(4, FLAG_EX_ROI, FLAG_EX_ROI));
  slice_watch = 1'b0;
  check_value("slice flips deposited", slice_flips, 2);
  expected_blocks[4] = 62;
  flag_blocks_count_check(4);

  // line-buffer double error
  f = flag_beamline(5, FLAG_EX_ROI, FLAG_EX_ROI);
  pm_note_lb_ded(f.number, 2, 3, 4);
  u_source.send_header(f);
  u_source.send_rows(f, 0, 22);
  u_source.send_row_data(f, 23, f.data_beats(23));
  u_source.idle(400);
  for (int half = 0; half < 2; half++) lb_flip(half, 3, 4, 5, RAD_HARD ? 61 : -1);
  u_source.send_row_end(f, 23);
  u_source.send_rows(f, 24, FLAG_EX_ROI - 1);
  u_source.send_trailer(f);
  flag_frames_sent++;
  drain(flag_frames_sent);
  flag_snapshot_check("after frame 5");
  expected_blocks[5] = 63;
  flag_blocks_count_check(5);

  // restart in mid-frame
  fork
    u_source.send_frame(flag_beamline(6, FLAG_EX_ROI, FLAG_EX_ROI));
    begin
      wait (headers_accepted >= 7 && u_source.frame_row >= 40);
      next_cycle();
      u_apb.write(A_COMMAND, 32'h1, err);
      check(!err, "COMMAND.RESTART write returned pslverr");
      polls = 0;
      do begin
        reg_read(A_COMMAND, value);
        polls++;
      end while (value[0] && polls < 5000);
      check(!value[0], "the restart did not complete in 5000 polls");
    end
  join
  flag_frames_sent++;
  drain(flag_frames_sent);
  flag_snapshot_check("after frame 6, aborted");
  flag_send(flag_beamline(7, FLAG_EX_ROI, FLAG_EX_ROI));
  flag_send(flag_beamline(8, FLAG_EX_ROI, FLAG_EX_ROI));
  expected_blocks[8] = 64;

  // frame-number gap
  next_number += 3;
  flag_send(flag_beamline(9, FLAG_EX_ROI, FLAG_EX_ROI));
  expected_blocks[9] = 64;

  // ROI change, the shadow bank taking the limits too
  flag_load_limits(8'h62, limits);
  reg_write(A_SH_ROI, (32'd32 << 16) | 32'(FLAG_EX_ROI));
  request_swap();
  flag_send(flag_beamline(10, FLAG_EX_ROI, 32));
  flag_send(flag_beamline(11, FLAG_EX_ROI, 32));
  expected_blocks[11] = 32;
  latent_report();

  // causes at the link and the model's view
  check_value("causes of frame 0", flag_frames[0].causes, 1);
  check_value("causes of frame 7", flag_frames[7].causes, 2);
  check_value("causes of frame 9", flag_frames[9].causes, 8);
  check_value("causes of frame 10", flag_frames[10].causes, 4);
  check(flag_frames[6].end_word[17] == 1'b1, "frame 6 does not carry the aborted bit");
  foreach (flag_frames[n]) begin
    if (n == 0 || n == 7 || n == 10) begin
      flag_expect(n, 0, 0, -1, "cause 8, 9 or 10");
      check(flag_end_bits(n) == 2'b10, $sformatf("frame %0d with causes %04b is measured at the link", n,
                                                 flag_frames[n].causes));
    end else if (n != 6) begin
      flag_expect(n, 1, 1, -1, "block limit 0");
    end
  end
  foreach (expected_blocks[n])
    check_value($sformatf("measured blocks of frame %0d", n), flag_measured_blocks(n),
                expected_blocks[n]);
  $display("aborted frame 6: %0d blocks measured", flag_measured_blocks(6));
  check(flag_measured_blocks(6) < 64, "every block of the aborted frame 6 measured");
  check_value("vetoed blocks met by the model", model_stat(PM_STAT_VETOES_MET), 2);

  check_frames_decoded(12);
  counter_check(C_FRAMES_OUT, 12);
  counter_check(C_REF_UNCORRECTABLE, 1);
  counter_check(C_LB_UNCORRECTABLE, 1);
  counter_check(C_SUBSTITUTED_BLOCKS, 1);
  counter_check(C_SLICE_PARITY, 2);
  counter_check(C_ROW_CRC_ERRORS, 1);
  counter_check(C_RESTARTS, 1);
  counter_check(C_FRAME_GAPS, 1);
  flag_final_check("norm_exclusions");
endtask
`endif

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_norm(output bit found);
  found = 1'b1;
  case (base_name)
    "norm_limits_directed": fork test_norm_limits_directed(); join
    "norm_a1_fresh":        fork test_norm_a1_fresh(); join
    "norm_a2_bank_error":   fork test_norm_a2_bank_error(); join
    "norm_a3_unmeasured":   fork test_norm_a3_unmeasured(); join
    "norm_a5_swap":         fork test_norm_a5_swap(); join
`ifndef PAG_NETLIST
    "norm_exclusions":      fork test_norm_exclusions(); join
`endif
    default: found = 1'b0;
  endcase
endtask
