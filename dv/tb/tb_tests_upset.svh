// ============================================================================
// tb_tests_upset.svh : upset-injection campaign
// ============================================================================

// ----------------------------------------------------------------------------
// Campaign settings
// ----------------------------------------------------------------------------
localparam int UPSET_TOTAL         = 1000;
localparam int UPSET_ALLOWED       = 10;   // upsets of the total that may change the output
localparam int UPSET_ROI           = 32;
localparam int UPSET_FRAMES        = 3;
localparam int UPSET_FLUSH         = 64;
localparam int UPSET_READY_PERCENT = 80;
localparam int UPSET_QUIET         = 200;  // quiet cycles past the flush timeout that end a run

// Upsets of the weight slice registers, drawn on top of the total. Each must
// veto LATENT for its block and is checked by the model, not against the
// upset-free run.
localparam int UPSET_SLICE_TOTAL   = 40;

// Bits of one weight bank: W1, W2, 81 shifts of 4 bits, the set ID and the
// latent-norm limits
localparam int UPSET_BANK_BITS     = 512 * 32 + 128 * 32 + 81 * 4 + 8 + 23;

// Latent-norm limits of the campaign's set, so that frames 1 and 2 are
// measured and the accumulators and the snapshot hold live state
localparam int UPSET_NORM_BLOCK_LIMIT = 16;
localparam int UPSET_NORM_FRAME_LIMIT = 4;

// ----------------------------------------------------------------------------
// Classes
// ----------------------------------------------------------------------------
// Classes up to UC_OUTPUT_RAM must exist and be hit. The others take what no
// named class holds.
localparam int UC_WEIGHTS     = 0;
localparam int UC_CONFIG      = 1;
localparam int UC_SEQ         = 2;
localparam int UC_PARSER      = 3;
localparam int UC_PACKER      = 4;
localparam int UC_PACKETIZER  = 5;
localparam int UC_CREDITS     = 6;
localparam int UC_POINTERS    = 7;
localparam int UC_POISON      = 8;
localparam int UC_OWED_FRESH  = 9;
localparam int UC_RESET_SYNC  = 10;
localparam int UC_LINE_RAM    = 11;
localparam int UC_REF_RAM     = 12;
localparam int UC_CODER_RAM   = 13;
localparam int UC_OUTPUT_RAM  = 14;
localparam int UC_MONITOR     = 15;
localparam int UC_MODE        = 16;
localparam int UC_OTHER       = 17;
localparam int UPSET_CLASSES  = 18;
localparam int UPSET_REQUIRED = 15;

localparam string UPSET_CLASS_NAMES[UPSET_CLASSES] = '{
    "weight copies",
    "configuration copies",
    "sequencer state",
    "parser state",
    "packer state",
    "packetizer state",
    "credit counts",
    "FIFO and buffer pointers",
    "poison map",
    "owed and fresh row bits",
    "reset synchronizer chains",
    "line-buffer words",
    "reference words",
    "coder-FIFO words",
    "output-buffer words",
    "monitor state",
    "mode state",
    "other triplicated state"
};

// One class's share of a site: a bit range of a register, or a whole RAM
typedef struct {
  int     site;
  int     lsb;
  int     width;
  int     klass;
  longint bits;
} upset_segment_t;

typedef struct {
  int     klass;
  int     segment;
  int     copy;
  int     bit_index;
  longint pick;
  longint at;      // cycle after the run start
} upset_t;

upset_segment_t upset_segments[$];
longint         upset_class_bits[UPSET_CLASSES];
int             upset_class_drawn[UPSET_CLASSES];
upset_t         upset_plan[$];

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------
// Own generator, so that both simulators draw the same campaign
longint unsigned upset_rng_state = 0;

function automatic longint unsigned upset_mix(input longint unsigned value);
  /* verilator no_inline_task */
  longint unsigned z;
  z = value + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

function automatic longint upset_below(input longint limit);
  /* verilator no_inline_task */
  upset_rng_state = upset_mix(upset_rng_state);
  return longint'(upset_rng_state % 64'(limit));
endfunction

// ----------------------------------------------------------------------------
// Site classes
// ----------------------------------------------------------------------------
function automatic bit path_has(input string path, input string part);
  /* verilator no_inline_task */
  for (int i = 0; i + part.len() <= path.len(); i++) begin
    if (path.substr(i, i + part.len() - 1) == part) return 1'b1;
  end
  return 1'b0;
endfunction

// Register path without the injector's own scopes
function automatic string site_name(input string path);
  /* verilator no_inline_task */
  for (int i = 0; i + 8 <= path.len(); i++) begin
    if (path.substr(i, i + 7) == ".u_upset") return path.substr(0, i - 1);
  end
  return path;
endfunction

function automatic int upset_ram_class(input string path);
  if (path_has(path, "u_blockscan")) return UC_LINE_RAM;
  if (path_has(path, "u_refstore")) return UC_REF_RAM;
  if (path_has(path, "u_bcode")) return UC_CODER_RAM;
  if (path_has(path, "u_link")) return UC_OUTPUT_RAM;
  return UC_OTHER;
endfunction

function automatic int upset_register_class(input string path);
  if (path_has(path, "u_rst_sync")) return UC_RESET_SYNC;
  if (path_has(path, "u_wstore.g_bank")) return UC_WEIGHTS;
  if (path_has(path, "u_wstore")) return UC_CONFIG;
  if (path_has(path, "u_refstore")) return UC_POISON;
  if (path_has(path, "u_mon")) return UC_MONITOR;
  if (path_has(path, "_ptr") || path_has(path, "pointers") || path_has(path, "u_bcode.u_fifo.u_line_reg"))
    return UC_POINTERS;
  if (path_has(path, "credit") || path_has(path, "u_occupancy") || path_has(path, "u_space") ||
      path_has(path, "u_level") || path_has(path, "col_free"))
    return UC_CREDITS;
  if (path_has(path, "u_seq")) return UC_SEQ;
  if (path_has(path, "u_ingest")) return UC_PARSER;
  if (path_has(path, "u_bcode")) return UC_PACKER;
  if (path_has(path, "u_link")) return UC_PACKETIZER;
  if (path_has(path, "u_mode")) return UC_MODE;
  return UC_OTHER;
endfunction

function automatic void add_segment(input int site, input int lsb, input int width, input int klass);
  /* verilator no_inline_task */
  upset_segment_t segment;
  tb_upset_pkg::site_t s;
  s               = tb_upset_pkg::sites[site];
  segment.site    = site;
  segment.lsb     = lsb;
  segment.width   = width;
  segment.klass   = klass;
  segment.bits    = longint'(width) * longint'(s.copies) * longint'(s.depth);
  upset_class_bits[klass] += segment.bits;
  upset_segments.push_back(segment);
endfunction

// Segments in path order, so that the draw does not depend on the order in
// which a simulator started the injectors
function automatic void build_segments();
  string paths[$];
  int    site_of[string];
  int    history_bits;
  int    owed_fresh_bits;
  history_bits    = $bits(u_dut.u_seq.state_q.history);
  owed_fresh_bits = 2 * pag_pkg::MAX_BLOCKS;
  foreach (tb_upset_pkg::sites[i]) begin
    paths.push_back(tb_upset_pkg::sites[i].path);
    site_of[tb_upset_pkg::sites[i].path] = i;
  end
  paths.sort();
  foreach (upset_class_bits[k]) upset_class_bits[k] = 0;
  foreach (paths[n]) begin
    int    site;
    string name;
    tb_upset_pkg::site_t s;
    site = site_of[paths[n]];
    s    = tb_upset_pkg::sites[site];
    name = site_name(s.path);
    if (s.kind == tb_upset_pkg::SITE_RAM) begin
      add_segment(site, 0, s.width, upset_ram_class(name));
    end else if (path_has(name, "u_seq.u_state")) begin
      // fresh and owed sit just above the history, the last field
      add_segment(site, 0, history_bits, UC_SEQ);
      add_segment(site, history_bits, owed_fresh_bits, UC_OWED_FRESH);
      add_segment(site, history_bits + owed_fresh_bits, s.width - history_bits - owed_fresh_bits, UC_SEQ);
    end else begin
      add_segment(site, 0, s.width, upset_register_class(name));
    end
  end
endfunction

// Sites of the latent-norm state, found by name, and with +upset_list_sites
// every site of the draw
function automatic void upset_sites_report();
  int     norm_sites;
  longint norm_bits;
  bit     list_all;
  list_all   = $test$plusargs("upset_list_sites");
  norm_sites = 0;
  norm_bits  = 0;
  foreach (upset_segments[s]) begin
    tb_upset_pkg::site_t site;
    string               name;
    string               lower;
    site  = tb_upset_pkg::sites[upset_segments[s].site];
    name  = site_name(site.path);
    lower = name.tolower();
    if (list_all)
      $display("upset site %s bits %0d to %0d of %0d, copies %0d, depth %0d, class %s", name, upset_segments[s].lsb,
               upset_segments[s].lsb + upset_segments[s].width - 1, site.width, site.copies, site.depth,
               UPSET_CLASS_NAMES[upset_segments[s].klass]);
    if (path_has(lower, "norm") || path_has(lower, "snap") || path_has(name, "g_word[652]")) begin
      $display("latent-norm site: %s, %0d bits, %0d copies, class %s", name, upset_segments[s].width, site.copies,
               UPSET_CLASS_NAMES[upset_segments[s].klass]);
      norm_sites++;
      norm_bits += upset_segments[s].bits;
    end
  end
  $display("upset draw list: %0d sites in %0d segments, of which %0d latent-norm sites with %0d bits",
           tb_upset_pkg::sites.size(), upset_segments.size(), norm_sites, norm_bits);
endfunction

// ----------------------------------------------------------------------------
// Draw
// ----------------------------------------------------------------------------
// Each class gets upsets in proportion to its bits, at least one, by largest
// remainder. Every upset falls at a cycle between the first input beat and
// the last packet word of the upset-free run.
function automatic void draw_campaign(input longint first_cycle, input longint last_cycle);
  longint total_bits;
  real    remainder[UPSET_CLASSES];
  int     drawn;
  upset_rng_state = upset_mix(64'(seed) ^ 64'h5550_5345_5400_0000);
  total_bits = 0;
  foreach (upset_class_bits[k]) total_bits += upset_class_bits[k];
  drawn = 0;
  foreach (upset_class_drawn[k]) begin
    real exact;
    exact = real'(upset_class_bits[k]) * real'(UPSET_TOTAL) / real'(total_bits);
    upset_class_drawn[k] = int'($floor(exact));
    remainder[k] = exact - real'(upset_class_drawn[k]);
    if (upset_class_bits[k] > 0 && upset_class_drawn[k] == 0) begin
      upset_class_drawn[k] = 1;
      remainder[k]         = -1.0;
    end
    drawn += upset_class_drawn[k];
  end
  while (drawn < UPSET_TOTAL) begin
    int best;
    best = 0;
    foreach (remainder[k]) if (remainder[k] > remainder[best]) best = k;
    upset_class_drawn[best]++;
    remainder[best] -= 1.0;
    drawn++;
  end
  while (drawn > UPSET_TOTAL) begin
    int best;
    best = 0;
    foreach (upset_class_drawn[k]) if (upset_class_drawn[k] > upset_class_drawn[best]) best = k;
    upset_class_drawn[best]--;
    drawn--;
  end

  upset_plan.delete();
  foreach (upset_class_drawn[k]) begin
    for (int n = 0; n < upset_class_drawn[k]; n++) begin
      upset_t u;
      longint offset;
      offset = upset_below(upset_class_bits[k]);
      foreach (upset_segments[s]) begin
        if (upset_segments[s].klass != k) continue;
        if (offset < upset_segments[s].bits) begin
          tb_upset_pkg::site_t site;
          site      = tb_upset_pkg::sites[upset_segments[s].site];
          u.klass   = k;
          u.segment = s;
          if (site.kind == tb_upset_pkg::SITE_RAM) begin
            u.copy      = 0;
            u.bit_index = int'(offset % longint'(site.width));
          end else begin
            u.copy      = int'(offset % 3);
            u.bit_index = upset_segments[s].lsb + int'((offset / 3) % longint'(upset_segments[s].width));
          end
          break;
        end
        offset -= upset_segments[s].bits;
      end
      u.pick = upset_below(64'h7FFF_FFFF_FFFF_FFFF);
      u.at   = first_cycle + upset_below(last_cycle - first_cycle + 1);
      upset_plan.push_back(u);
    end
  end

  // classes mixed across the shares
  for (int i = UPSET_TOTAL - 1; i > 0; i--) begin
    int     j;
    upset_t swap;
    j             = int'(upset_below(i + 1));
    swap          = upset_plan[i];
    upset_plan[i] = upset_plan[j];
    upset_plan[j] = swap;
  end
endfunction

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
bit       upset_running     = 1'b0;
bit       upset_sender_done = 1'b0;
longint   upset_run_start   = 0;
longint   upset_first_beat  = -1;
longint   upset_run_cycles  = 0;
logic [32:0] upset_words[$];
longint      upset_word_cycles[$];
logic [32:0] upset_golden_words[$];
longint      upset_golden_cycles[$];

// accepted output words, idle fill included
always @(posedge clk) begin
  if (upset_running) begin
    if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      upset_words.push_back({m_axis_tlast, m_axis_tdata});
      upset_word_cycles.push_back(cycle - upset_run_start);
    end
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && upset_first_beat < 0)
      upset_first_beat = cycle - upset_run_start;
  end
end

// Ready for the cycle after the present one, from the seed and the cycle
// alone, so that every replay sees the same backpressure
task automatic upset_backpressure();
  /* verilator no_inline_task */
  while (upset_running) begin
    longint unsigned draw;
    draw        = upset_mix((64'(seed) << 32) ^ 64'(cycle - upset_run_start));
    u_sink.mode = (draw % 100 < UPSET_READY_PERCENT) ? READY_ALWAYS : READY_HOLD;
    next_cycle();
  end
  u_sink.mode = READY_ALWAYS;
endtask

// Reset as in every test, with the RAMs scrubbed while it is held, so that
// no run reads what an earlier one left behind
task automatic upset_reset();
  u_source.abort = 1'b1;
  assert_reset();
  ->tb_upset_pkg::scrub;
  u_source.idle(1);
  u_source.abort = 1'b0;
  u_sink.clear_stats();
  repeat (8) @(posedge clk);
  release_reset();
  wait_cycles(4);
  next_number = 0;
endtask

task automatic upset_strike_site(input int site, input int copy, input int bit_index, input longint pick);
  tb_upset_pkg::strike_site = site;
  tb_upset_pkg::strike_copy = copy;
  tb_upset_pkg::strike_bit  = bit_index;
  tb_upset_pkg::strike_pick = pick;
  tb_upset_pkg::struck_word = -1;
  ->tb_upset_pkg::strike;
  #0;
endtask

// Forked processes take their arguments from module variables, because a
// fork inside a loop loses the automatic variables it captures in one of the
// simulators.
int upset_strike_index = 0;

task automatic upset_strike();
  upset_t u;
  u = upset_plan[upset_strike_index];
  while (cycle - upset_run_start < u.at) next_cycle();
  upset_strike_site(upset_segments[u.segment].site, u.copy, u.bit_index, u.pick);
endtask

// Two copies of bit 0 of the packet sequence number, before the first packet
int upset_control_site = -1;

task automatic upset_strike_control();
  while (cycle - upset_run_start < 1) next_cycle();
  upset_strike_site(upset_control_site, 0, 0, 0);
  upset_strike_site(upset_control_site, 1, 0, 0);
endtask

// One run from reset, with upset index when it is not negative and the
// double upset of the control run when it is UPSET_CONTROL. The run without
// a length is the upset-free run, checked by the model, which ends once the
// link has been quiet and sets the length of every replay.
localparam int UPSET_NONE    = -1;
localparam int UPSET_CONTROL = -2;

task automatic upset_run(input int index, input longint run_cycles);
  upset_reset();
  u_sink.deliver  = (run_cycles < 0);
  snapshot_enable = (run_cycles < 0);
  flush_cycles    = UPSET_FLUSH;
  reg_write(A_FLUSH_TIMEOUT, 32'(UPSET_FLUSH));
  reg_write(A_SH_W_NORM_LIMITS, (32'(UPSET_NORM_FRAME_LIMIT) << 16) | 32'(UPSET_NORM_BLOCK_LIMIT));
  pm_weight_word(0, IDX_NORM_LIMITS, (32'(UPSET_NORM_FRAME_LIMIT) << 16) | 32'(UPSET_NORM_BLOCK_LIMIT));
  set_roi(UPSET_ROI, UPSET_ROI);
  upset_words.delete();
  upset_word_cycles.delete();
  upset_first_beat  = -1;
  upset_sender_done = 1'b0;
  upset_run_start   = cycle;
  upset_running     = 1'b1;
  fork
    begin
      for (int f = 0; f < UPSET_FRAMES; f++)
        u_source.send_frame(workload_frame(PM_WL_BEAMLINE, f, UPSET_ROI, UPSET_ROI));
      upset_sender_done = 1'b1;
    end
    upset_backpressure();
  join_none
  if (index >= 0) begin
    upset_strike_index = index;
    fork
      upset_strike();
    join_none
  end else if (index == UPSET_CONTROL) begin
    fork
      upset_strike_control();
    join_none
  end
  if (run_cycles < 0) begin
    int quiet;
    wait (upset_sender_done);
    quiet = 0;
    while (quiet < UPSET_FLUSH + UPSET_QUIET && cycle - upset_run_start < 100_000) begin
      @(posedge clk);
      if (int'(u_dut.link_core_occupancy) == 0 && !u_sink.in_packet) quiet++;
      else quiet = 0;
    end
    #1;
  end else begin
    while (cycle - upset_run_start < run_cycles) next_cycle();
  end
  upset_run_cycles = cycle - upset_run_start;
  upset_running    = 1'b0;
  u_source.abort = 1'b1;
  wait (upset_sender_done);
  next_cycle();
endtask

function automatic bit upset_is_idle(input logic [32:0] word, input bit in_packet);
  /* verilator no_inline_task */
  return !in_packet && word[31:0] === IDLE_WORD && word[32] === 1'b0;
endfunction

// Packet words alone, without the idle fill
function automatic void packet_words(input logic [32:0] words[$], output logic [32:0] packets[$]);
  /* verilator no_inline_task */
  bit in_packet;
  in_packet = 1'b0;
  packets.delete();
  foreach (words[i]) begin
    if (upset_is_idle(words[i], in_packet)) continue;
    packets.push_back(words[i]);
    in_packet = (words[i][32] !== 1'b1);
  end
endfunction

function automatic bit same_words(input logic [32:0] a[$], input logic [32:0] b[$]);
  /* verilator no_inline_task */
  if (a.size() != b.size()) return 1'b0;
  foreach (a[i]) if (a[i] !== b[i]) return 1'b0;
  return 1'b1;
endfunction

// Describes the first difference from the upset-free run; empty when none
function automatic string upset_difference();
  /* verilator no_inline_task */
  logic [32:0] golden_packets[$];
  logic [32:0] packets[$];
  int          n;
  string       kind;
  n = (upset_words.size() < upset_golden_words.size()) ? upset_words.size() : upset_golden_words.size();
  for (int i = 0; i <= n; i++) begin
    if (i == n && upset_words.size() == upset_golden_words.size()) return "";
    if (i < n && upset_words[i] === upset_golden_words[i]) continue;
    packet_words(upset_golden_words, golden_packets);
    packet_words(upset_words, packets);
    if (packets.size() < golden_packets.size()) kind = "packet words lost";
    else if (packets.size() > golden_packets.size()) kind = "packet words added";
    else if (!same_words(packets, golden_packets)) kind = "packet contents";
    else kind = "idle fill only";
    if (i == n) begin
      return $sformatf("%0d words accepted, expected %0d (%s)", upset_words.size(),
                       upset_golden_words.size(), kind);
    end
    return $sformatf("word %0d at cycle %0d is %09h, expected %09h (%s)", i, upset_word_cycles[i],
                     upset_words[i], upset_golden_words[i], kind);
  end
  return "";
endfunction

function automatic string upset_target(input int index);
  upset_t              u;
  upset_segment_t      segment;
  tb_upset_pkg::site_t site;
  string               text;
  u       = upset_plan[index];
  segment = upset_segments[u.segment];
  site    = tb_upset_pkg::sites[segment.site];
  text    = site_name(site.path);
  case (site.kind)
    tb_upset_pkg::SITE_TMR:   text = $sformatf("%s copy %0d bit %0d", text, u.copy, u.bit_index);
    tb_upset_pkg::SITE_CHAIN: text = $sformatf("%s chain %0d stage %0d", text, u.copy, u.bit_index);
    default: text = $sformatf("%s word %0d bit %0d", text, tb_upset_pkg::struck_word, u.bit_index);
  endcase
  return text;
endfunction

// ----------------------------------------------------------------------------
// Weight slice registers
// ----------------------------------------------------------------------------
// The upset-free run records every block admission and every block's mode.
// A slice upset strikes one admitted block at the cycle in which its register
// serves that block. Every other upset takes a block coded LATENT, when
// there is one, and the rest any block.
typedef struct {
  longint at;
  int     frame_number;
  int     brow;
  int     bcol;
} upset_admission_t;

typedef struct {
  int kind;
  int index;
  int bit_index;
  int block;
} upset_slice_t;

upset_admission_t upset_admissions[$];
int               upset_block_mode[int];
bit               upset_recording = 1'b0;
upset_slice_t     upset_slice_plan[$];

always @(posedge clk) begin
  if (upset_recording && upset_running) begin
    if (u_dut.seq_core_rec.valid === 1'b1 && u_dut.seq_core_rec.kind == pag_pkg::REC_BLOCK) begin
      upset_admission_t a;
      a.at           = cycle - upset_run_start;
      a.frame_number = int'(u_dut.seq_core_desc[u_dut.seq_core_rec.tag].frame_number);
      a.brow         = int'(u_dut.seq_core_rec.brow);
      a.bcol         = int'(u_dut.seq_core_rec.bcol);
      upset_admissions.push_back(a);
    end
    if (u_dut.mode_bcode_hdr_valid === 1'b1 && u_dut.mode_bcode_hdr.kind == pag_pkg::REC_BLOCK)
      upset_block_mode[slice_block_key(int'(u_dut.seq_core_desc[u_dut.mode_bcode_hdr.tag].frame_number),
                                       int'(u_dut.mode_bcode_hdr.brow), int'(u_dut.mode_bcode_hdr.bcol))] =
          int'(u_dut.mode_bcode_hdr.mode);
  end
end

// Registers in proportion to their bits, then a line or pair and a bit
function automatic void draw_slice_upsets();
  int candidates[$];
  int any_block[$];
  int total_bits;
  upset_rng_state = upset_mix(64'(seed) ^ 64'h534C_4943_4500_0000);
  foreach (upset_admissions[i]) begin
    upset_admission_t a;
    a = upset_admissions[i];
    if (upset_block_mode.exists(slice_block_key(a.frame_number, a.brow, a.bcol)) &&
        upset_block_mode[slice_block_key(a.frame_number, a.brow, a.bcol)] == int'(pag_pkg::MODE_LATENT))
      candidates.push_back(i);
  end
  if (candidates.size() == 0) foreach (upset_admissions[i]) candidates.push_back(i);
  foreach (upset_admissions[i]) any_block.push_back(i);
  total_bits = 0;
  for (int k = 0; k < SLICE_KINDS; k++) total_bits += slice_width(k);
  upset_slice_plan.delete();
  for (int n = 0; n < UPSET_SLICE_TOTAL; n++) begin
    upset_slice_t u;
    int           offset;
    int           pick;
    offset = int'(upset_below(total_bits));
    u.kind = 0;
    while (offset >= slice_width(u.kind)) begin
      offset -= slice_width(u.kind);
      u.kind++;
    end
    u.bit_index = offset;
    u.index     = int'(upset_below(8));
    if (n % 2 == 0) begin
      pick    = int'(upset_below(candidates.size()));
      u.block = candidates[pick];
    end else begin
      pick    = int'(upset_below(any_block.size()));
      u.block = any_block[pick];
    end
    upset_slice_plan.push_back(u);
  end
  $display("slice upsets drawn alternately on %0d blocks coded LATENT and on all %0d admitted",
           candidates.size() < upset_admissions.size() ? candidates.size() : 0, upset_admissions.size());
endfunction

// One slice upset in a run checked by the model. Returns an empty verdict
// when the block was vetoed and everything else stayed exact.
task automatic upset_slice_run(input int n, output string verdict, output bit decisive);
  upset_slice_t     u;
  upset_admission_t a;
  longint           count;
  bit [31:0]        entries;
  bit [31:0]        word0;
  int               detail;
  u = upset_slice_plan[n];
  a = upset_admissions[u.block];
  slice_plan.delete();
  slice_noted.delete();
  slice_flips = 0;
  slice_plan_add(a.frame_number, a.brow, a.bcol, u.kind, u.index);
  slice_plan[0].bit_index = u.bit_index;
  slice_watch = 1'b1;
  upset_run(UPSET_NONE, -1);
  slice_watch = 1'b0;

  read_counter(C_SLICE_PARITY, count);
  reg_read(A_LOG_STATUS, entries);
  reg_read(A_LOG, word0);
  detail = a.brow | (a.bcol << 5) | ((u.kind <= SLICE_ENC_L2) ? (1 << 10) : (1 << 11));
  decisive = model_stat(PM_STAT_VETOES_DECISIVE) > 0;
  if (slice_flips != 1) verdict = "the flip was not made, no admission of the block was seen";
  else if (pm_errors() != 0) verdict = $sformatf("%0d model mismatches, first: %s", pm_errors(), pm_error_text(0));
  else if (pm_frames_decoded() != UPSET_FRAMES)
    verdict = $sformatf("%0d frames decoded, expected %0d", pm_frames_decoded(), UPSET_FRAMES);
  else if (model_stat(PM_STAT_VETOES_MET) != 1)
    verdict = $sformatf("the model met %0d vetoed blocks, expected 1", model_stat(PM_STAT_VETOES_MET));
  else if (count != 1) verdict = $sformatf("SLICE_PARITY is %0d, expected 1", count);
  else if (entries[4:0] != 5'd1 || word0[31:24] != LOG_SLICE_PARITY || word0[23:0] != 24'(detail))
    verdict = $sformatf("log holds %0d entries, the first %08h, expected code %02h detail %06h", entries[4:0], word0,
                        LOG_SLICE_PARITY, detail);
  else verdict = "";
endtask

// ----------------------------------------------------------------------------
// upset_campaign_N
// ----------------------------------------------------------------------------
// Upsets +upset_first to +upset_first + +upset_count - 1 of the campaign.
// Each is compared word for word with the upset-free run of the same
// stimulus and backpressure. A share may change the output in no more upsets
// than its part of UPSET_ALLOWED, rounded down, so that shares that pass
// together meet the campaign's limit.
task automatic test_upset_campaign();
  int      first;
  int      count;
  int      allowed;
  int      unchanged;
  int      changed;
  int      share_drawn[UPSET_CLASSES];
  int      share_changed[UPSET_CLASSES];
  longint  golden_cycles;
  longint  last_packet;
  longint  live_total;
  int      ram_strikes;
  string   difference;
  logic [32:0] golden_packets[$];

  if (!RAD_HARD) begin
    fail("the upset campaign needs the RAD_HARD build");
    return;
  end
  if (!$value$plusargs("upset_first=%d", first)) first = 0;
  if (!$value$plusargs("upset_count=%d", count)) count = UPSET_TOTAL;
  if (first < 0 || count <= 0 || first + count > UPSET_TOTAL) begin
    fail($sformatf("upsets %0d to %0d are outside the campaign of %0d", first, first + count - 1, UPSET_TOTAL));
    return;
  end
  allowed = UPSET_ALLOWED * count / UPSET_TOTAL;

  build_segments();
  upset_sites_report();
  for (int k = 0; k < UPSET_REQUIRED; k++)
    check(upset_class_bits[k] > 0, $sformatf("no site found for class %s", UPSET_CLASS_NAMES[k]));
  check(upset_class_bits[UC_WEIGHTS] >= longint'(2 * 3 * UPSET_BANK_BITS),
        $sformatf("the weight copies hold %0d bits, fewer than three copies of two banks of %0d",
                  upset_class_bits[UC_WEIGHTS], UPSET_BANK_BITS));

  // upset-free run, checked by the model, and a replay that must match it
  upset_admissions.delete();
  upset_block_mode.delete();
  upset_recording = 1'b1;
  upset_run(UPSET_NONE, -1);
  upset_recording = 1'b0;
  check_frames_decoded(UPSET_FRAMES);
  check_value("model mismatches in the upset-free run", pm_errors(), 0);
  upset_golden_words  = upset_words;
  upset_golden_cycles = upset_word_cycles;
  golden_cycles       = upset_run_cycles;
  packet_words(upset_golden_words, golden_packets);
  last_packet = -1;
  begin
    bit in_packet;
    in_packet = 1'b0;
    foreach (upset_golden_words[i]) begin
      if (upset_is_idle(upset_golden_words[i], in_packet)) continue;
      last_packet = upset_golden_cycles[i];
      in_packet   = (upset_golden_words[i][32] !== 1'b1);
    end
  end
  $display("upset-free run: %0d cycles, %0d words, %0d packet words, first input beat at cycle %0d, last packet word at cycle %0d",
           golden_cycles, upset_golden_words.size(), golden_packets.size(), upset_first_beat, last_packet);
  $display("upset-free run blocks: INTRA %0d, RAW %0d, SKIP %0d, LATENT %0d", model_stat(PM_STAT_BLK_INTRA),
           model_stat(PM_STAT_BLK_RAW), model_stat(PM_STAT_BLK_SKIP), model_stat(PM_STAT_BLK_LATENT));
  $display("upset-free run end-of-frame words: %0d with the latent-norm flag, %0d not measured, of %0d",
           model_stat(PM_STAT_NORM_FLAGGED), model_stat(PM_STAT_NORM_UNMEASURED), model_stat(PM_STAT_FRAMES));
  if (golden_packets.size() == 0 || upset_first_beat < 0) begin
    fail("the upset-free run sent no packet");
    return;
  end
  draw_campaign(upset_first_beat, last_packet);
  if (upset_admissions.size() == 0) begin
    fail("the upset-free run admitted no block");
    return;
  end
  draw_slice_upsets();
  max_cycles = cycle + longint'(count + 2 + UPSET_SLICE_TOTAL) * (golden_cycles + 1000);

  upset_run(UPSET_NONE, golden_cycles);
  difference = upset_difference();
  if (difference != "") begin
    fail($sformatf("a replay without an upset differs from the upset-free run: %s", difference));
    return;
  end

  // a double upset that the comparison must see
  foreach (upset_segments[s]) begin
    if (path_has(site_name(tb_upset_pkg::sites[upset_segments[s].site].path), "u_link.u_pack.u_seq"))
      upset_control_site = upset_segments[s].site;
  end
  if (upset_control_site < 0) begin
    fail("the packet sequence-number register of the control run is not found");
    return;
  end
  // The double upset breaks the link checker's sequence step on purpose
  $assertoff(0, u_dut.u_link);
  upset_run(UPSET_CONTROL, golden_cycles);
  $asserton(0, u_dut.u_link);
  difference = upset_difference();
  if (difference == "") begin
    fail("two upset copies of the packet sequence number left the output unchanged");
    return;
  end
  $display("control run, two copies of a sequence-number bit upset: %s", difference);

  // the share
  foreach (share_drawn[k]) begin
    share_drawn[k]   = 0;
    share_changed[k] = 0;
  end
  unchanged   = 0;
  changed     = 0;
  live_total  = 0;
  ram_strikes = 0;
  for (int index = first; index < first + count; index++) begin
    int strikes_before;
    tb_upset_pkg::site_t site;
    site = tb_upset_pkg::sites[upset_segments[upset_plan[index].segment].site];
    strikes_before = tb_upset_pkg::strikes;
    upset_run(index, golden_cycles);
    share_drawn[upset_plan[index].klass]++;
    if (tb_upset_pkg::strikes != strikes_before + 1) begin
      fail($sformatf("upset %0d reached %0d injectors: %s", index, tb_upset_pkg::strikes - strikes_before,
                     upset_target(index)));
      continue;
    end
    if (site.kind == tb_upset_pkg::SITE_RAM) begin
      ram_strikes++;
      live_total += tb_upset_pkg::live_words;
    end
    difference = upset_difference();
    if (difference == "") begin
      unchanged++;
    end else begin
      changed++;
      share_changed[upset_plan[index].klass]++;
      $display("upset %0d changed the output: %s (%s) at cycle %0d; %s", index, upset_target(index),
               UPSET_CLASS_NAMES[upset_plan[index].klass], upset_plan[index].at, difference);
    end
  end

  // report
  $display("upset classes (bits, upsets drawn of %0d, in this share, changing the output):", UPSET_TOTAL);
  foreach (upset_class_bits[k]) begin
    if (upset_class_bits[k] == 0) continue;
    $display("  %-28s %9d %5d %5d %5d", UPSET_CLASS_NAMES[k], upset_class_bits[k], upset_class_drawn[k],
             share_drawn[k], share_changed[k]);
  end
  if (ram_strikes > 0)
    $display("RAM upsets: %0d, each among %0.1f words written in its run on average", ram_strikes,
             real'(live_total) / real'(ram_strikes));
  $display("upset share %0d to %0d: %0d injected, %0d changed no output bit, %0d changed the output (at most %0d allowed)",
           first, first + count - 1, count, unchanged, changed, allowed);
  if (changed > allowed)
    fail($sformatf("%0d upsets of %0d changed the output, more than the %0d allowed", changed, count, allowed));

  // the share's slice upsets, each in a run checked by the model
  begin
    int slice_first;
    int slice_last;
    int slice_decisive;
    slice_first    = first * UPSET_SLICE_TOTAL / UPSET_TOTAL;
    slice_last     = (first + count) * UPSET_SLICE_TOTAL / UPSET_TOTAL;
    slice_decisive = 0;
    for (int n = slice_first; n < slice_last; n++) begin
      string verdict;
      bit    decisive;
      upset_slice_run(n, verdict, decisive);
      slice_decisive += int'(decisive);
      if (verdict != "")
        fail($sformatf("slice upset %0d: %s bit %0d, index %0d, frame %0d block (%0d, %0d): %s", n,
                       SLICE_REGISTER_NAMES[upset_slice_plan[n].kind], upset_slice_plan[n].bit_index,
                       upset_slice_plan[n].index, upset_admissions[upset_slice_plan[n].block].frame_number,
                       upset_admissions[upset_slice_plan[n].block].brow,
                       upset_admissions[upset_slice_plan[n].block].bcol, verdict));
    end
    $display("slice upsets %0d to %0d: %0d injected, %0d of them on blocks that LATENT would have won",
             slice_first, slice_last - 1, slice_last - slice_first, slice_decisive);
  end
endtask

// ----------------------------------------------------------------------------
// Unprotected flip-flops
// ----------------------------------------------------------------------------
localparam int SOFT_UPSETS    = 50;
localparam int SOFT_FRAMES    = 12;
localparam int SOFT_ROI       = 32;
localparam int SOFT_REFRESH   = SOFT_ROI / 8;  // frames, one block row each
localparam int SOFT_MASK_W    = 4096;
localparam int SOFT_RUN_LIMIT = 40_000;

// Pipeline and datapath registers with no protection. A call returns the
// width of a register, with its name, and flips one bit of it when asked.
`define SOFT_TARGET(N, SIGNAL) \
  N: begin \
    name = `"SIGNAL`"; \
    if (flip) begin \
      logic [SOFT_MASK_W-1:0] mask; \
      mask   = SOFT_MASK_W'(1) << bit_index; \
      SIGNAL = SIGNAL ^ mask[$bits(SIGNAL)-1:0]; \
    end \
    return $bits(SIGNAL); \
  end

// Output registers of the MAC arrays, in the full build alone. Their inner
// pipeline registers are not named here, so that a change inside the arrays
// leaves the list valid. Both branches declare the same block, so that the
// calls elaborate in either build.
if (LATENT) begin : g_soft_latent
  function automatic int target(input int index, input bit flip, input int bit_index, output string name);
    name = "";
    case (index)
      `SOFT_TARGET(0, u_dut.g_latent.u_enc.enc_dec_pair)
      `SOFT_TARGET(1, u_dut.g_latent.u_dec.dec_mode_result)
      `SOFT_TARGET(2, u_dut.g_latent.u_dec.dec_mode_rec)
      default: return 0;
    endcase
  endfunction

  task automatic checkers(input bit on);
    if (on) $asserton(0, u_dut.g_latent.u_enc.u_assert, u_dut.g_latent.u_dec.u_assert);
    else $assertoff(0, u_dut.g_latent.u_enc.u_assert, u_dut.g_latent.u_dec.u_assert);
  endtask
end else begin : g_soft_latent
  function automatic int target(input int index, input bit flip, input int bit_index, output string name);
    name = "";
    return 0;
  endfunction

  task automatic checkers(input bit on);
  endtask
end

localparam int SOFT_CORE_TARGETS = 43;
localparam int SOFT_TARGETS      = SOFT_CORE_TARGETS + (LATENT ? 3 : 0);

function automatic int soft_target(input int target, input bit flip, input int bit_index,
                                   output string name);
  name = "";
  case (target)
    `SOFT_TARGET(0, u_dut.u_mode.ctx_s3)
    `SOFT_TARGET(1, u_dut.u_mode.ctx_s11)
    `SOFT_TARGET(2, u_dut.u_mode.ctx_s19)
    `SOFT_TARGET(3, u_dut.u_mode.ctx_s27)
    `SOFT_TARGET(4, u_dut.u_mode.e_s3)
    `SOFT_TARGET(5, u_dut.u_mode.bound_s4)
    `SOFT_TARGET(6, u_dut.u_mode.block_q)
    `SOFT_TARGET(7, u_dut.u_mode.u_count.raw_len_s1)
    `SOFT_TARGET(8, u_dut.u_mode.u_count.intra_len_s1)
    `SOFT_TARGET(9, u_dut.u_mode.u_count.tag_s2)
    `SOFT_TARGET(10, u_dut.u_mode.u_count.raw_line_s2)
    `SOFT_TARGET(11, u_dut.u_mode.u_count.intra_line_s2)
    `SOFT_TARGET(12, u_dut.u_mode.u_count.raw_bits_s3)
    `SOFT_TARGET(13, u_dut.u_mode.u_count.intra_bits_s3)
    `SOFT_TARGET(14, u_dut.u_mode.u_count.skip_ok_s3)
    `SOFT_TARGET(15, u_dut.u_mode.u_count.zeroed_s3)
    `SOFT_TARGET(16, u_dut.u_mode.u_decide.raw_bits_s1)
    `SOFT_TARGET(17, u_dut.u_mode.u_decide.intra_bits_s1)
    `SOFT_TARGET(18, u_dut.u_mode.u_decide.raw_scaled_s2)
    `SOFT_TARGET(19, u_dut.u_mode.u_decide.intra_scaled_s2)
    `SOFT_TARGET(20, u_dut.u_mode.u_decide.intra_wins_s3)
    `SOFT_TARGET(21, u_dut.u_mode.u_decide.skip_ok_s3)
    `SOFT_TARGET(22, u_dut.u_mode.u_decide.zeroed_s3)
    `SOFT_TARGET(23, u_dut.u_mode.u_decide.subst_lines_s4)
    `SOFT_TARGET(24, u_dut.u_mode.u_decide.forced_s4)
    `SOFT_TARGET(25, u_dut.u_mode.u_count_values.diff_s1)
    `SOFT_TARGET(26, u_dut.u_mode.u_count_values.ref_s1)
    `SOFT_TARGET(27, u_dut.u_mode.u_count_values.quant_s2)
    `SOFT_TARGET(28, u_dut.u_mode.u_count_values.ref_s2)
    `SOFT_TARGET(29, u_dut.u_mode.u_count_values.quant_s3)
    `SOFT_TARGET(30, u_dut.u_mode.u_count_values.raw_s3)
    `SOFT_TARGET(31, u_dut.u_mode.u_out_values.diff_s1)
    `SOFT_TARGET(32, u_dut.u_mode.u_out_values.ref_s1)
    `SOFT_TARGET(33, u_dut.u_mode.u_out_values.quant_s2)
    `SOFT_TARGET(34, u_dut.u_mode.u_out_values.quant_s3)
    `SOFT_TARGET(35, u_dut.u_mode.u_out_values.raw_s3)
    `SOFT_TARGET(36, u_dut.u_mode.u_out_values.intra_s3)
    `SOFT_TARGET(37, u_dut.u_bcode.u_words.words_q)
    `SOFT_TARGET(38, u_dut.u_bcode.u_words.parts_q)
    `SOFT_TARGET(39, u_dut.u_bcode.u_concat.body_q)
    `SOFT_TARGET(40, u_dut.u_bcode.u_pack.acc_q)
    `SOFT_TARGET(41, u_dut.u_bcode.u_pack.fill_q)
    `SOFT_TARGET(42, u_dut.u_bcode.u_pack.hdr_flags_q)
    default: return g_soft_latent.target(target - SOFT_CORE_TARGETS, flip, bit_index, name);
  endcase
endfunction

`undef SOFT_TARGET

// Frames the model did not decode, and those it found wrong, by the frame
// number its error text begins with. An error that names no frame of the run
// (a packet error, or a frame number the upset garbled) is charged to the
// frame named last before it, or to the frame before the upset.
int soft_wrong_frames[$];

function automatic void soft_collect_wrong_frames(input int upset_frame);
  int frame_number;
  int last_frame;
  bit wrong[int];
  soft_wrong_frames.delete();
  last_frame = (upset_frame > 0) ? upset_frame - 1 : 0;
  for (int n = 0; n < pm_errors(); n++) begin
    string text;
    text = pm_error_text(n);
    if (text.len() > 6 && text.substr(0, 5) == "frame " && $sscanf(text.substr(6, text.len() - 1), "%d",
                                                                 frame_number) == 1 &&
        frame_number >= 0 && frame_number < SOFT_FRAMES) begin
      last_frame = frame_number;
    end
    wrong[last_frame] = 1'b1;
  end
  for (int f = 0; f < SOFT_FRAMES; f++) if (pm_frame_decoded(f) != 1) wrong[f] = 1'b1;
  foreach (wrong[f]) soft_wrong_frames.push_back(f);
  soft_wrong_frames.sort();
endfunction

int     soft_target_index = 0;
int     soft_bit          = 0;
int     soft_delay        = 0;
int     soft_first_header = 0;
int     soft_frame        = -1;
longint soft_struck       = 0;

task automatic soft_strike();
  string name;
  wait (headers_accepted >= soft_first_header + 2);
  wait_cycles(soft_delay);
  soft_frame  = int'(headers_accepted) - soft_first_header - 1;
  soft_struck = cycle - upset_run_start;
  void'(soft_target(soft_target_index, 1'b1, soft_bit, name));
endtask

// Reset and register writes of every run, with the link ready in 80 % of
// cycles
task automatic soft_start_run();
  upset_reset();
  u_sink.deliver       = 1'b1;
  u_sink.model_rejects = 0;
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = UPSET_READY_PERCENT;
  flush_cycles         = UPSET_FLUSH;
  reg_write(A_FLUSH_TIMEOUT, 32'(UPSET_FLUSH));
  set_roi(SOFT_ROI, SOFT_ROI);
  upset_run_start   = cycle;
  upset_sender_done = 1'b0;
  soft_first_header = int'(headers_accepted);
  soft_frame        = -1;
endtask

// Waits for the last frame or the run limit, then drains the link. Returns
// whether the source had sent every frame by then.
task automatic soft_finish_run(output bit input_done);
  while (pm_frame_decoded(SOFT_FRAMES - 1) != 1 && cycle - upset_run_start < SOFT_RUN_LIMIT) next_cycle();
  input_done     = upset_sender_done || pm_frame_decoded(SOFT_FRAMES - 1) == 1;
  u_source.abort = 1'b1;
  wait (upset_sender_done);
  u_sink.mode = READY_ALWAYS;
  drain(-1, 1'b1);
endtask

// Empty when no frame is wrong, "recovered" when the wrong frames lie within
// the refresh period plus one frame and the last two are right
function automatic string soft_verdict(input int upset_frame, input bit input_done);
  int last_wrong;
  soft_collect_wrong_frames(upset_frame);
  last_wrong = soft_wrong_frames.size() > 0 ? soft_wrong_frames[soft_wrong_frames.size()-1] : -1;
  if (!input_done) return $sformatf("input stalled, not every frame sent after %0d cycles", SOFT_RUN_LIMIT);
  if (pm_errors() > 100) return $sformatf("%0d model mismatches, more than the model records", pm_errors());
  if (soft_wrong_frames.size() == 0) return "";
  if (last_wrong - soft_wrong_frames[0] + 1 > SOFT_REFRESH + 1)
    return $sformatf("frames %0d to %0d wrong or lost, more than %0d", soft_wrong_frames[0], last_wrong,
                     SOFT_REFRESH + 1);
  if (last_wrong >= SOFT_FRAMES - 2) return $sformatf("frame %0d wrong or lost, too late to see recovery", last_wrong);
  return "recovered";
endfunction

// ----------------------------------------------------------------------------
// upset_unprotected
// ----------------------------------------------------------------------------
// One upset per run into a pipeline or datapath flip-flop, drawn bit by bit
// over the registers above, in the three frames after the first. The model
// decodes every frame. Frames with a model mismatch must lie within the
// refresh period plus one frame, every frame must be decoded with no reset
// or register write, and the last frames must be clean.
task automatic test_upset_unprotected();
  int     widths[SOFT_TARGETS];
  int     total_bits;
  int     clean;
  int     recovered;
  int     failed;
  int     count;
  string  name;

  if (!RAD_HARD) begin
    fail("the unprotected upsets need the RAD_HARD build");
    return;
  end
  if (!$value$plusargs("upset_count=%d", count)) count = SOFT_UPSETS;
  total_bits = 0;
  for (int t = 0; t < SOFT_TARGETS; t++) begin
    widths[t] = soft_target(t, 1'b0, 0, name);
    check(widths[t] > 0 && widths[t] <= SOFT_MASK_W, $sformatf("register %s is %0d bits wide", name, widths[t]));
    total_bits += widths[t];
  end
  $display("unprotected upsets: %0d registers, %0d bits", SOFT_TARGETS, total_bits);
  upset_rng_state = upset_mix(64'(seed) ^ 64'h534F_4654_0000_0000);

  // The checkers of the struck units state fault-free behaviour and would
  // fire on the upsets themselves. The testbench's own protocol checks and
  // the model stay on.
  $assertoff(0, u_dut.u_mode.u_assert, u_dut.u_bcode.u_assert);
  g_soft_latent.checkers(1'b0);
  max_cycles      = cycle + longint'(count + 1) * (SOFT_RUN_LIMIT + 1000);

  clean     = 0;
  recovered = 0;
  failed    = 0;
  for (int n = 0; n < count; n++) begin
    int     offset;
    int     target;
    int     bit_index;
    int     delay;
    int     upset_frame;
    int     last_wrong;
    bit     input_done;
    longint struck;
    string  verdict;
    offset    = int'(upset_below(total_bits));
    target    = 0;
    while (offset >= widths[target]) begin
      offset -= widths[target];
      target++;
    end
    bit_index = offset;
    void'(soft_target(target, 1'b0, 0, name));
    delay     = int'(upset_below(3 * SOFT_ROI * SOFT_ROI / 8));

    soft_start_run();
    soft_target_index = target;
    soft_bit          = bit_index;
    soft_delay        = delay;
    fork
      begin
        for (int f = 0; f < SOFT_FRAMES; f++)
          u_source.send_frame(workload_frame(PM_WL_BEAMLINE, f, SOFT_ROI, SOFT_ROI));
        upset_sender_done = 1'b1;
      end
      soft_strike();
    join_none
    soft_finish_run(input_done);
    upset_frame = soft_frame;
    struck      = soft_struck;
    if (upset_frame < 0) begin
      fail($sformatf("unprotected upset %0d was never injected", n));
      continue;
    end

    verdict    = soft_verdict(upset_frame, input_done);
    last_wrong = soft_wrong_frames.size() > 0 ? soft_wrong_frames[soft_wrong_frames.size()-1] : -1;

    if (verdict == "") begin
      clean++;
    end else if (verdict == "recovered") begin
      recovered++;
      $display("unprotected upset %0d: %s bit %0d at cycle %0d in frame %0d, frames %0d to %0d wrong or lost (%0d decoded), first mismatch: %s",
               n, name, bit_index, struck, upset_frame, soft_wrong_frames[0], last_wrong, pm_frames_decoded(),
               pm_error_text(0));
    end else begin
      failed++;
      fail($sformatf("unprotected upset %0d: %s bit %0d at cycle %0d in frame %0d: %s; first mismatch: %s",
                     n, name, bit_index, struck, upset_frame, verdict, pm_error_text(0)));
    end
  end

  // leave a clean model behind for the end-of-test checks
  upset_reset();
  $asserton(0, u_dut.u_mode.u_assert, u_dut.u_bcode.u_assert);
  g_soft_latent.checkers(1'b1);
  u_sink.model_rejects = 0;
  $display("unprotected upsets: %0d injected, %0d changed no decoded frame, %0d recovered within %0d frames, %0d did not",
           count, clean, recovered, SOFT_REFRESH + 1, failed);
endtask

// ----------------------------------------------------------------------------
// Single-copy paths of the decoder and the mode line ring
// ----------------------------------------------------------------------------
localparam int PATH_CLASSES    = 8;
localparam int PATH_UPSETS     = 4;     // per class
localparam int PATH_MASK_W     = 8192;
localparam int PATH_LIVE_LIMIT = 2000;  // cycles to wait for the register to hold a block
localparam int PATH_LEVEL      = 40;    // flat container level of frame 0
localparam int PATH_STEP       = 7;     // coded exactly as LATENT by the default set

localparam int PC_LATENTS = 0;
localparam int PC_ACC     = 1;
localparam int PC_HIDDEN  = 2;
localparam int PC_SHIFT   = 3;
localparam int PC_REQUEST = 4;
localparam int PC_HELD    = 5;
localparam int PC_RING    = 6;
localparam int PC_VALID   = 7;

localparam string PATH_CLASS_NAMES[PATH_CLASSES] = '{
    "stream copy of the latents",
    "decoder accumulators",
    "decoder hidden values",
    "decoder shift copies",
    "decoder request fields",
    "decoder held lines",
    "mode line ring entries",
    "mode line ring valid bits"
};

`define PATH_TARGET(N, CLASS, SIGNAL) \
  N: begin \
    name  = `"SIGNAL`"; \
    klass = CLASS; \
    if (flip) begin \
      logic [PATH_MASK_W-1:0] mask; \
      mask   = PATH_MASK_W'(1) << bit_index; \
      SIGNAL = SIGNAL ^ mask[$bits(SIGNAL)-1:0]; \
    end \
    return $bits(SIGNAL); \
  end

// A register is live while it holds a value that a later stage still reads.
// Striking it then, rather than at a free cycle, makes every upset count.
if (LATENT) begin : g_path_latent
  function automatic int target(input int index, input bit flip, input int bit_index, output string name,
                                output int klass);
    name  = "";
    klass = 0;
    case (index)
      `PATH_TARGET(0, PC_LATENTS, u_dut.g_latent.u_dec.latent_p2)
      `PATH_TARGET(1, PC_LATENTS, u_dut.g_latent.u_dec.latent_g)
      `PATH_TARGET(2, PC_LATENTS, u_dut.g_latent.u_dec.latent_l2)
      `PATH_TARGET(3, PC_ACC, u_dut.g_latent.u_dec.acc_p2)
      `PATH_TARGET(4, PC_HIDDEN, u_dut.g_latent.u_dec.hidden_g)
      `PATH_TARGET(5, PC_SHIFT, u_dut.g_latent.u_dec.shift_p2)
      `PATH_TARGET(6, PC_SHIFT, u_dut.g_latent.u_dec.shift_l2)
      `PATH_TARGET(7, PC_SHIFT, u_dut.g_latent.u_dec.shift_l3)
      `PATH_TARGET(8, PC_REQUEST, u_dut.g_latent.u_dec.request_valid_q)
      `PATH_TARGET(9, PC_REQUEST, u_dut.g_latent.u_dec.request_line_q)
      `PATH_TARGET(10, PC_REQUEST, u_dut.g_latent.u_dec.request_bank_q)
      `PATH_TARGET(11, PC_HELD, u_dut.g_latent.u_dec.u_held.data_q)
      `PATH_TARGET(12, PC_RING, u_dut.u_mode.u_ring.data_q)
      `PATH_TARGET(13, PC_VALID, u_dut.u_mode.u_ring.valid_q)
      default: return 0;
    endcase
  endfunction

  function automatic bit live(input int index, input int bit_index);
    case (index)
      0: return u_dut.g_latent.u_dec.hidden_load;
      1, 4: return u_dut.g_latent.u_dec.valid_l1;
      2:
      return (u_dut.g_latent.u_dec.valid_l2 && u_dut.g_latent.u_dec.line_l2 == 3'd7) ||
             (u_dut.g_latent.u_dec.valid_l3 && u_dut.g_latent.u_dec.line_l3 == 3'd7) ||
             (u_dut.g_latent.u_dec.valid_l4 && u_dut.g_latent.u_dec.line_l4 == 3'd7);
      3, 5:
      return (u_dut.g_latent.u_dec.valid_p1 && !u_dut.g_latent.u_dec.first_p1) ||
             u_dut.g_latent.u_dec.hidden_load;
      6: return u_dut.g_latent.u_dec.valid_l2;
      7: return u_dut.g_latent.u_dec.valid_l3;
      8, 9, 10: return u_dut.g_latent.u_dec.request_valid_q;
      11:
      return u_dut.g_latent.u_dec.u_held.valid_q[bit_index / $bits(u_dut.g_latent.u_dec.u_held.data_q[0])];
      12: return u_dut.u_mode.u_ring.valid_q[bit_index / $bits(u_dut.u_mode.u_ring.data_q[0])];
      default: return 1'b1;
    endcase
  endfunction
end else begin : g_path_latent
  function automatic int target(input int index, input bit flip, input int bit_index, output string name,
                                output int klass);
    name  = "";
    klass = 0;
    return 0;
  endfunction

  function automatic bit live(input int index, input int bit_index);
    return 1'b0;
  endfunction
end

`undef PATH_TARGET

localparam int PATH_TARGETS = 14;

int path_target_index = 0;
int path_bit          = 0;
int path_delay        = 0;

// Waits for a block to reach the register, then flips the bit. The window
// opens at the third header, because the core is still coding the all-INTRA
// first frame well after the second header.
task automatic path_strike();
  string name;
  int    klass;
  int    waited;
  wait (headers_accepted >= soft_first_header + 3);
  wait_cycles(path_delay);
  waited = 0;
  while (!g_path_latent.live(path_target_index, path_bit) && waited < PATH_LIVE_LIMIT) begin
    next_cycle();
    waited++;
  end
  if (waited >= PATH_LIVE_LIMIT) return;
  soft_frame  = int'(headers_accepted) - soft_first_header - 1;
  soft_struck = cycle - upset_run_start;
  void'(g_path_latent.target(path_target_index, 1'b1, path_bit, name, klass));
endtask

// Refstore schedule as its checker sees it, counted while the checker is
// off for a strike into the mode line ring. A ring valid bit has one copy
// and steers the reference write-back, so such a strike can move a
// write-back line off its slot and onto a bank that is being read. Sampled
// at the falling edge, where the values are those the checker samples at
// the next rising edge.
bit     ring_watch      = 1'b0;
longint ring_off_slot   = 0;  // write-back lines off their slot
longint ring_collisions = 0;  // cycles with a read and a write in one bank

always @(negedge clk) begin
  if (ring_watch && rst_n === 1'b1 && u_dut.u_refstore.u_assert.in_reset === 1'b0) begin
    if (u_dut.u_refstore.u_assert.mode_refstore_wb.valid === 1'b1) begin
      int line;
      line = int'(u_dut.u_refstore.u_assert.mode_refstore_wb.line);
      if (u_dut.u_refstore.u_assert.admit_history_q[pag_pkg::LAT_WB+line-1].writes !== 1'b1 ||
          u_dut.u_refstore.u_assert.admit_history_q[pag_pkg::LAT_WB+line-1].brow !==
              u_dut.u_refstore.u_assert.mode_refstore_wb.brow ||
          u_dut.u_refstore.u_assert.admit_history_q[pag_pkg::LAT_WB+line-1].bcol !==
              u_dut.u_refstore.u_assert.mode_refstore_wb.bcol)
        ring_off_slot++;
    end
    if ((u_dut.u_refstore.u_assert.bank_read_en & u_dut.u_refstore.u_assert.bank_write_en) != 2'b00)
      ring_collisions++;
  end
end

// Model errors that found the on-chip reference different from the
// receiver's, which only a wrong reconstruction or a wrong stream leaves
function automatic int path_reference_errors();
  int count;
  count = 0;
  for (int n = 0; n < pm_errors(); n++) count += int'(path_has(pm_error_text(n), "on-chip reference"));
  return count;
endfunction

// Flat frames stepping by PATH_STEP up and down, so that every block of a
// frame after the first is LATENT except in the refresh row
function automatic int path_level(input int f);
  case (f % 4)
    0: return PATH_LEVEL;
    2: return PATH_LEVEL + 2 * PATH_STEP;
    default: return PATH_LEVEL + PATH_STEP;
  endcase
endfunction

// ----------------------------------------------------------------------------
// upset_unprotected_latent
// ----------------------------------------------------------------------------
// One upset per run, PATH_UPSETS in each class, drawn bit by bit over the
// class's registers, in the three frames after the second and at a cycle in
// which the register holds a block. Judged as upset_unprotected.
task automatic test_upset_unprotected_latent();
  int     widths[PATH_TARGETS];
  int     target_class[PATH_TARGETS];
  int     class_bits[PATH_CLASSES];
  int     class_clean[PATH_CLASSES];
  int     class_recovered[PATH_CLASSES];
  int     class_failed[PATH_CLASSES];
  int     class_span[PATH_CLASSES];
  int     class_reference[PATH_CLASSES];
  longint latent_blocks;
  longint all_blocks;
  int     ring_strikes;
  int     ring_off_slot_strikes;
  int     ring_collision_strikes;
  int     ring_either_strikes;
  string  name;

  if (!RAD_HARD || !LATENT) begin
    fail("the decoder upsets need the full build (LATENT=1, RAD_HARD=1)");
    return;
  end
  foreach (class_bits[k]) begin
    class_bits[k]      = 0;
    class_clean[k]     = 0;
    class_recovered[k] = 0;
    class_failed[k]    = 0;
    class_span[k]      = 0;
    class_reference[k] = 0;
  end
  for (int t = 0; t < PATH_TARGETS; t++) begin
    widths[t] = g_path_latent.target(t, 1'b0, 0, name, target_class[t]);
    check(widths[t] > 0 && widths[t] <= PATH_MASK_W, $sformatf("register %s is %0d bits wide", name, widths[t]));
    class_bits[target_class[t]] += widths[t];
  end
  foreach (class_bits[k]) $display("decoder upsets: class %-28s %6d bits", PATH_CLASS_NAMES[k], class_bits[k]);
  upset_rng_state = upset_mix(64'(seed) ^ 64'h4445_4350_4154_4800);

  $assertoff(0, u_dut.u_mode.u_assert, u_dut.u_bcode.u_assert);
  g_soft_latent.checkers(1'b0);
  max_cycles    = cycle + longint'(PATH_CLASSES * PATH_UPSETS + 1) * (SOFT_RUN_LIMIT + PATH_LIVE_LIMIT + 1000);
  latent_blocks          = 0;
  all_blocks             = 0;
  ring_strikes           = 0;
  ring_off_slot_strikes  = 0;
  ring_collision_strikes = 0;
  ring_either_strikes    = 0;

  for (int n = 0; n < PATH_CLASSES * PATH_UPSETS; n++) begin
    int     klass;
    int     offset;
    int     target;
    int     bit_index;
    int     upset_frame;
    int     span;
    int     reference_errors;
    bit     input_done;
    bit     ring_run;
    longint off_slot;
    longint collisions;
    string  verdict;
    klass  = n / PATH_UPSETS;
    offset = int'(upset_below(class_bits[klass]));
    target = 0;
    while (target_class[target] != klass || offset >= widths[target]) begin
      if (target_class[target] == klass) offset -= widths[target];
      target++;
    end
    bit_index = offset;
    void'(g_path_latent.target(target, 1'b0, 0, name, klass));

    soft_start_run();

    // The ring classes come last, so the refstore checker stays off from
    // the first ring run to the end of the test.
    ring_run = klass == PC_RING || klass == PC_VALID;
    if (ring_run) $assertoff(0, u_dut.u_refstore.u_assert);
    ring_off_slot     = 0;
    ring_collisions   = 0;
    ring_watch        = ring_run;

    path_target_index = target;
    path_bit          = bit_index;
    path_delay        = int'(upset_below(3 * SOFT_ROI * SOFT_ROI / 8));
    fork
      begin
        for (int f = 0; f < SOFT_FRAMES; f++) u_source.send_frame(flat_frame(path_level(f), SOFT_ROI, SOFT_ROI));
        upset_sender_done = 1'b1;
      end
      path_strike();
    join_none
    soft_finish_run(input_done);
    ring_watch = 1'b0;
    off_slot   = ring_off_slot;
    collisions = ring_collisions;
    if (ring_run) begin
      ring_strikes++;
      ring_off_slot_strikes  += int'(off_slot > 0);
      ring_collision_strikes += int'(collisions > 0);
      ring_either_strikes    += int'(off_slot > 0 || collisions > 0);
      if (off_slot > 0 || collisions > 0)
        $display("decoder upset %0d: %s bit %0d, refstore schedule broken: %0d write-back lines off their slot, %0d cycles with a read and a write in one bank",
                 n, name, bit_index, off_slot, collisions);
    end
    upset_frame    = soft_frame;
    latent_blocks += model_stat(PM_STAT_BLK_LATENT);
    all_blocks    += model_stat(PM_STAT_BLK_LATENT) + model_stat(PM_STAT_BLK_INTRA) +
                     model_stat(PM_STAT_BLK_RAW) + model_stat(PM_STAT_BLK_SKIP);
    if (upset_frame < 0) begin
      class_failed[klass]++;
      fail($sformatf("decoder upset %0d: %s bit %0d never held a block in %0d cycles", n, name, bit_index,
                     PATH_LIVE_LIMIT));
      continue;
    end

    verdict          = soft_verdict(upset_frame, input_done);
    span             = 0;
    if (soft_wrong_frames.size() > 0) span = soft_wrong_frames[soft_wrong_frames.size()-1] - soft_wrong_frames[0] + 1;
    reference_errors = path_reference_errors();
    if (span > class_span[klass]) class_span[klass] = span;
    if (reference_errors > 0) class_reference[klass]++;
    if (verdict == "") begin
      class_clean[klass]++;
      $display("decoder upset %0d: %s bit %0d at cycle %0d in frame %0d, every frame right", n, name, bit_index,
               soft_struck, upset_frame);
    end else if (verdict == "recovered") begin
      class_recovered[klass]++;
      $display("decoder upset %0d: %s bit %0d at cycle %0d in frame %0d, frames %0d to %0d wrong or lost (%0d decoded), %0d reference mismatches, first mismatch: %s",
               n, name, bit_index, soft_struck, upset_frame, soft_wrong_frames[0],
               soft_wrong_frames[soft_wrong_frames.size()-1], pm_frames_decoded(), reference_errors,
               pm_error_text(0));
    end else begin
      class_failed[klass]++;
      fail($sformatf("decoder upset %0d: %s bit %0d at cycle %0d in frame %0d: %s; first mismatch: %s", n, name,
                     bit_index, soft_struck, upset_frame, verdict, pm_error_text(0)));
    end
  end

  upset_reset();
  $asserton(0, u_dut.u_mode.u_assert, u_dut.u_bcode.u_assert, u_dut.u_refstore.u_assert);
  g_soft_latent.checkers(1'b1);
  u_sink.model_rejects = 0;

  $display("mode line ring strikes: %0d, %0d with a write-back off its slot, %0d with a read and a write in one bank, %0d with either",
           ring_strikes, ring_off_slot_strikes, ring_collision_strikes, ring_either_strikes);

  // The stream must be LATENT-rich, or the decoder upsets prove nothing
  $display("decoder upsets: %0d of %0d blocks LATENT", latent_blocks, all_blocks);
  check(2 * latent_blocks >= all_blocks, "fewer than half the blocks of the runs were LATENT");
  $display("decoder upsets by class (injected, no frame wrong, recovered, not recovered, reference differed, longest span):");
  foreach (class_bits[k]) begin
    $display("  %-28s %3d %3d %3d %3d %3d %3d", PATH_CLASS_NAMES[k], PATH_UPSETS, class_clean[k],
             class_recovered[k], class_failed[k], class_reference[k], class_span[k]);
  end
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_upset(output bit found);
  found = 1'b1;
  if (base_name.len() > 15 && base_name.substr(0, 14) == "upset_campaign_") begin
    fork test_upset_campaign(); join
    return;
  end
  case (base_name)
    "upset_unprotected": fork test_upset_unprotected(); join
    "upset_unprotected_latent": fork test_upset_unprotected_latent(); join
    default: found = 1'b0;
  endcase
endtask
