// ============================================================================
// tb_tests_probe_hidden.svh : random hidden-layer weight sets at the top level
// ============================================================================

// ----------------------------------------------------------------------------
// Network for stimulus
// ----------------------------------------------------------------------------
// The tests shape their residual blocks with their own copy of the network
// of the specification, so that LATENT is valid and exact for most blocks.
// It only steers the stimulus. Every check is made by the model.
typedef struct {
  int w1[32][64];
  int w2[16][32];
  int s1[32];
  int s2[16];
  int s3[32];
  int t;
} probe_net_t;

// Values that a clamp or a saturation changed, over the blocks shaped
typedef struct {
  longint enc_low;
  longint enc_high;
  longint latent_low;
  longint latent_high;
  longint dec_low;
  longint dec_high;
  longint residual_low;
  longint residual_high;
  longint enc_sum_max;
  longint latent_sum_max;
  longint dec_sum_max;
  longint residual_sum_max;
  longint blocks_exact;
  longint blocks_sure;
  longint blocks_invalid;
  longint blocks_unsure;
} probe_tally_t;

probe_tally_t probe_tally;

// Reference as the stimulus expects it, by picture position
int probe_track[256 * 256];

// Networks of the sets in use, by slot. The stimulus functions take a slot
// rather than a reference argument, because the other simulator cannot
// compile a task with a reference argument that it does not inline when the
// task reads module variables.
localparam int PROBE_SLOTS      = 8;
localparam int PROBE_TRIAL_SLOT = PROBE_SLOTS - 1;
probe_net_t probe_nets[PROBE_SLOTS];

function automatic void probe_net_from_set(const ref wset_t words, output probe_net_t net);
  /* verilator no_inline_task */
  for (int j = 0; j < 32; j++) begin
    for (int p = 0; p < 64; p++) net.w1[j][p] = get_w1(words, j, p);
    net.s1[j] = get_shift(words, SHIFT_S1 + j);
    net.s3[j] = get_shift(words, SHIFT_S3 + j);
  end
  for (int k = 0; k < 16; k++) begin
    for (int j = 0; j < 32; j++) net.w2[k][j] = get_w2(words, k, j);
    net.s2[k] = get_shift(words, SHIFT_S2 + k);
  end
  net.t = get_shift(words, SHIFT_T);
endfunction

function automatic longint probe_rnd(input longint a, input int s);
  /* verilator no_inline_task */
  if (s == 0) return a;
  return (a + (longint'(1) << (s - 1))) >>> s;
endfunction

function automatic int probe_limit(input longint v, input int low, input int high, inout longint low_count,
                                   inout longint high_count);
  /* verilator no_inline_task */
  if (v < low) begin
    low_count++;
    return low;
  end
  if (v > high) begin
    high_count++;
    return high;
  end
  return int'(v);
endfunction

// Residual rebuilt from a residual block, with the clamps counted in tally
function automatic void probe_net_run(const ref probe_net_t net, input int d[64], output int e[64],
                                      output int z[16], inout probe_tally_t tally);
  /* verilator no_inline_task */
  int     h[32];
  int     g[32];
  longint acc;
  for (int j = 0; j < 32; j++) begin
    acc = 0;
    for (int p = 0; p < 64; p++) acc += longint'(net.w1[j][p]) * d[p];
    if (acc > tally.enc_sum_max) tally.enc_sum_max = acc;
    if (-acc > tally.enc_sum_max) tally.enc_sum_max = -acc;
    h[j] = probe_limit(probe_rnd(acc, net.s1[j]), 0, 255, tally.enc_low, tally.enc_high);
  end
  for (int k = 0; k < 16; k++) begin
    acc = 0;
    for (int j = 0; j < 32; j++) acc += longint'(net.w2[k][j]) * h[j];
    if (acc > tally.latent_sum_max) tally.latent_sum_max = acc;
    if (-acc > tally.latent_sum_max) tally.latent_sum_max = -acc;
    z[k] = probe_limit(probe_rnd(acc, net.s2[k]), -128, 127, tally.latent_low, tally.latent_high);
  end
  for (int j = 0; j < 32; j++) begin
    acc = 0;
    for (int k = 0; k < 16; k++) acc += longint'(net.w2[k][j]) * z[k];
    if (acc > tally.dec_sum_max) tally.dec_sum_max = acc;
    if (-acc > tally.dec_sum_max) tally.dec_sum_max = -acc;
    g[j] = probe_limit(probe_rnd(acc, net.s3[j]), 0, 255, tally.dec_low, tally.dec_high);
  end
  for (int p = 0; p < 64; p++) begin
    acc = 0;
    for (int j = 0; j < 32; j++) acc += longint'(net.w1[j][p]) * g[j];
    if (acc > tally.residual_sum_max) tally.residual_sum_max = acc;
    if (-acc > tally.residual_sum_max) tally.residual_sum_max = -acc;
    e[p] = probe_limit(probe_rnd(acc, net.t), -1024, 1023, tally.residual_low, tally.residual_high);
  end
endfunction

function automatic int probe_clamp_index(input int v);
  /* verilator no_inline_task */
  return (v < 0) ? 0 : (v > 767) ? 767 : v;
endfunction

// A container that compands to the index, anywhere in its step
function automatic int probe_container(input int index);
  /* verilator no_inline_task */
  if (index < 256) return index;
  if (index < 384) return 256 + 2 * (index - 256) + $urandom_range(1);
  if (index < 512) return 512 + 4 * (index - 384) + $urandom_range(3);
  if (index < 640) return 1024 + 8 * (index - 512) + $urandom_range(7);
  return 2048 + 16 * (index - 640) + $urandom_range(15);
endfunction

// ----------------------------------------------------------------------------
// Bit counts
// ----------------------------------------------------------------------------
function automatic int probe_sb_len(input int v);
  /* verilator no_inline_task */
  int k;
  int n;
  k = (v >= 0) ? 2 * v : -2 * v - 1;
  n = 0;
  for (int m = k + 2; m > 1; m = m >> 1) n++;
  return 2 * n;
endfunction

// Fewest bits that 32 pairs of the values can take (section 5.6)
function automatic int probe_pairs_floor(input int values[64]);
  /* verilator no_inline_task */
  int bits;
  bits = 2;
  for (int j = 0; j < 32; j++) begin
    int a;
    int b;
    a = values[2*j];
    b = values[2*j+1];
    if (a >= -3 && a <= 3 && b >= -3 && b <= 3) bits += 2;
    else bits += 8 + probe_sb_len(a) + probe_sb_len(b);
  end
  return bits;
endfunction

// LATENT certainly wins an unforced level-0 block that it rebuilds within
// the bound and that is not SKIP, when its bits are below the fewest that
// RAW and INTRA can take
function automatic bit probe_latent_sure(input int ref_block[64], input int x_block[64], input int z[16]);
  /* verilator no_inline_task */
  int raw[64];
  int intra[64];
  int latent_bits;
  for (int p = 0; p < 64; p++) begin
    raw[p]   = x_block[p] - ref_block[p];
    intra[p] = (p == 0) ? x_block[0] : (p % 8 == 0) ? x_block[p] - x_block[p-8] : x_block[p] - x_block[p-1];
  end
  latent_bits = 4;
  for (int k = 0; k < 16; k++) latent_bits += probe_sb_len(z[k]);
  return latent_bits < probe_pairs_floor(raw) && latent_bits < probe_pairs_floor(intra);
endfunction

// ----------------------------------------------------------------------------
// Block shaping
// ----------------------------------------------------------------------------
// A start residual in one of six shapes, the last toward the far end of
// the index range at every pixel, kept inside the index range
function automatic void probe_start(input int ref_block[64], output int d[64]);
  /* verilator no_inline_task */
  int amplitudes[6] = '{4, 12, 40, 128, 400, 767};
  int amplitude;
  int shape;
  int a;
  int b;
  int mask;
  amplitude = amplitudes[$urandom_range(5)];
  shape     = $urandom_range(5);
  mask      = $urandom_range(63);
  a         = $urandom_range(2 * amplitude) - amplitude;
  b         = $urandom_range(2 * amplitude) - amplitude;
  for (int p = 0; p < 64; p++) begin
    int v;
    case (shape)
      0:       v = $urandom_range(2 * amplitude) - amplitude;
      1:       v = $urandom_range(1) ? amplitude : -amplitude;
      2:       v = (a * (p / 8) + b * (p % 8)) / 7;
      3:       v = (p % 2 == (p / 8) % 2) ? a : b;
      4:       v = $countones(p & mask) % 2 ? -amplitude : amplitude;
      default: v = (ref_block[p] < 384) ? 767 : -767;
    endcase
    d[p] = probe_clamp_index(ref_block[p] + v) - ref_block[p];
  end
endfunction

// Iterates d -> clamp(ref + e(d)) - ref from random starts. A fixed point
// with a pixel past the bound is a block whose LATENT candidate is valid and
// rebuilds the input exactly. Failing that, a block whose LATENT candidate
// is invalid and that cannot be SKIP. In both cases every other mode
// rebuilds the input exactly at level 0, so the reference that follows is
// the input. Returns 0 for the first kind, 1 for the second, 2 when neither
// was found and the block's reference is not known.
function automatic int probe_shape_block(input int slot, input int ref_block[64], input int bound,
                                         output int x_block[64]);
  /* verilator no_inline_task */
  int           d[64];
  int           e[64];
  int           z[16];
  int           next_d[64];
  probe_tally_t scratch;

  for (int attempt = 0; attempt < 6; attempt++) begin
    probe_start(ref_block, d);
    for (int step = 0; step < 10; step++) begin
      bit same;
      bit past;
      scratch = '{default: 0};
      probe_net_run(probe_nets[slot], d, e, z, scratch);
      same = 1'b1;
      past = 1'b0;
      for (int p = 0; p < 64; p++) begin
        next_d[p] = probe_clamp_index(ref_block[p] + e[p]) - ref_block[p];
        if (next_d[p] != d[p]) same = 1'b0;
        if (next_d[p] > bound || next_d[p] < -bound) past = 1'b1;
      end
      if (same && past) begin
        for (int p = 0; p < 64; p++) x_block[p] = ref_block[p] + d[p];
        probe_tally.enc_low       += scratch.enc_low;
        probe_tally.enc_high      += scratch.enc_high;
        probe_tally.latent_low    += scratch.latent_low;
        probe_tally.latent_high   += scratch.latent_high;
        probe_tally.dec_low       += scratch.dec_low;
        probe_tally.dec_high      += scratch.dec_high;
        probe_tally.residual_low  += scratch.residual_low;
        probe_tally.residual_high += scratch.residual_high;
        if (scratch.enc_sum_max > probe_tally.enc_sum_max) probe_tally.enc_sum_max = scratch.enc_sum_max;
        if (scratch.latent_sum_max > probe_tally.latent_sum_max) probe_tally.latent_sum_max = scratch.latent_sum_max;
        if (scratch.dec_sum_max > probe_tally.dec_sum_max) probe_tally.dec_sum_max = scratch.dec_sum_max;
        if (scratch.residual_sum_max > probe_tally.residual_sum_max)
          probe_tally.residual_sum_max = scratch.residual_sum_max;
        probe_tally.blocks_exact++;
        if (probe_latent_sure(ref_block, x_block, z)) probe_tally.blocks_sure++;
        return 0;
      end
      if (same) break;
      d = next_d;
    end
  end

  for (int attempt = 0; attempt < 8; attempt++) begin
    bit valid;
    bit past;
    probe_start(ref_block, d);
    scratch = '{default: 0};
    probe_net_run(probe_nets[slot], d, e, z, scratch);
    valid = 1'b1;
    past  = 1'b0;
    for (int p = 0; p < 64; p++) begin
      int rebuilt;
      rebuilt = probe_clamp_index(ref_block[p] + e[p]);
      if (rebuilt - ref_block[p] - d[p] > bound || ref_block[p] + d[p] - rebuilt > bound) valid = 1'b0;
      if (d[p] > bound || d[p] < -bound) past = 1'b1;
    end
    if (!valid && past) begin
      for (int p = 0; p < 64; p++) x_block[p] = ref_block[p] + d[p];
      probe_tally.blocks_invalid++;
      return 1;
    end
  end

  for (int p = 0; p < 64; p++) x_block[p] = ref_block[p] + d[p];
  probe_tally.blocks_unsure++;
  return 2;
endfunction

// A frame of random indices, coded all INTRA after a reset or an ROI change
function automatic frame_c probe_noise_frame(input int width, input int height);
  /* verilator no_inline_task */
  frame_c f;
  f         = new(width, height, next_number);
  f.content = CONTENT_ZERO;
  next_number++;
  for (int y = 0; y < height; y++) begin
    for (int x = 0; x < width; x++) begin
      int index;
      index = ($urandom_range(3) == 0) ? ($urandom_range(1) ? 767 : 0) : $urandom_range(767);
      probe_track[y * 256 + x]        = index;
      f.pixel_override[y * 256 + x]   = probe_container(index);
    end
  end
  return f;
endfunction

// A frame coded all INTRA whose blocks hold 0 and 767 in the sign pattern
// of a random W1 row, so that a residual toward the far ends sums to the
// largest value that the row can give
function automatic frame_c probe_pattern_frame(input int slot, input int width, input int height);
  /* verilator no_inline_task */
  frame_c f;
  f         = new(width, height, next_number);
  f.content = CONTENT_ZERO;
  next_number++;
  for (int by = 0; by < height / 8; by++) begin
    for (int bx = 0; bx < width / 8; bx++) begin
      int j;
      j = $urandom_range(31);
      for (int p = 0; p < 64; p++) begin
        int key;
        int index;
        key   = (8 * by + p / 8) * 256 + 8 * bx + p % 8;
        index = (probe_nets[slot].w1[j][p] < 0) ? 767 : 0;
        probe_track[key]      = index;
        f.pixel_override[key] = probe_container(index);
      end
    end
  end
  return f;
endfunction

// A frame shaped block by block against the tracked reference. The
// tracked reference becomes the frame's input, or unknown (-1) for a block
// that could not be shaped. Blocks after a block row's unknown block are
// still shaped against the tracked values.
function automatic frame_c probe_shaped_frame(input int slot, input int width, input int height,
                                              input int bound, output int unsure);
  /* verilator no_inline_task */
  frame_c f;
  f         = new(width, height, next_number);
  f.content = CONTENT_ZERO;
  next_number++;
  unsure = 0;
  for (int by = 0; by < height / 8; by++) begin
    for (int bx = 0; bx < width / 8; bx++) begin
      int ref_block[64];
      int x_block[64];
      int kind;
      bit known;
      known = 1'b1;
      for (int p = 0; p < 64; p++) begin
        ref_block[p] = probe_track[(8 * by + p / 8) * 256 + 8 * bx + p % 8];
        if (ref_block[p] < 0) known = 1'b0;
        if (ref_block[p] < 0) ref_block[p] = 0;
      end
      kind = probe_shape_block(slot, ref_block, bound, x_block);
      if (kind == 2 || !known) unsure++;
      for (int p = 0; p < 64; p++) begin
        int key;
        key = (8 * by + p / 8) * 256 + 8 * bx + p % 8;
        f.pixel_override[key] = probe_container(x_block[p]);
        probe_track[key]      = (kind == 2 || !known) ? -1 : x_block[p];
      end
    end
  end
  return f;
endfunction

// Compares the tracked reference with the model's decoder reference. A
// difference is a fault of the stimulus, not of the design, and is only
// reported, because the model checks the design on its own.
function automatic int probe_track_compare(input int width, input int height);
  /* verilator no_inline_task */
  int differ;
  differ = 0;
  for (int y = 0; y < height; y++) begin
    for (int x = 0; x < width; x++) begin
      if (probe_track[y * 256 + x] >= 0 && pm_ref_pixel(y, x) != probe_track[y * 256 + x]) differ++;
    end
  end
  return differ;
endfunction

// ----------------------------------------------------------------------------
// Random sets
// ----------------------------------------------------------------------------
typedef enum int {
  PROBE_SET_UNIFORM,    // every shift uniform over 0 to 15
  PROBE_SET_CLIPPING,   // small shifts, so the ReLU and the latents clip hard
  PROBE_SET_SPARSE,     // a few nonzero weights per row, larger shifts
  PROBE_SET_CARRIED,    // the default set perturbed, with gains that cancel
  PROBE_SET_WIDE        // full-scale Walsh rows, so the sums come near their limits
} probe_set_e;

// W1 rows k and 16 + k hold +-127 and -128 in the sign pattern of Walsh
// function k of the block, so a full-scale residual of that pattern sums
// to 64 x 128 x 767 in a hidden unit, which s1 of 14 or 15 keeps below 255.
// W2 holds a gain of 64 to 127 or -128 per latent, with random entries
// in a quarter of the other places. t is set by the caller.
function automatic void probe_wide_set(input int set_id, output wset_t words);
  /* verilator no_inline_task */
  int masks[16];
  default_set(words);
  for (int k = 0; k < 16; k++) masks[k] = (k == 0) ? 0 : $urandom_range(63, 1);
  for (int k = 0; k < 16; k++) begin
    int gain;
    for (int p = 0; p < 64; p++) begin
      bit negative;
      negative = $countones(p & masks[k]) % 2;
      set_w1(words, k, p, negative ? -128 : 127);
      set_w1(words, 16 + k, p, negative ? 127 : -128);
    end
    gain = $urandom_range(4) == 0 ? -128 : $urandom_range(127, 64);
    for (int j = 0; j < 32; j++) set_w2(words, k, j, ($urandom_range(3) == 0) ? int'($signed(8'($urandom()))) : 0);
    set_w2(words, k, k, gain);
    set_w2(words, k, 16 + k, -gain);
    set_shift(words, SHIFT_S1 + k, 14 + $urandom_range(1));
    set_shift(words, SHIFT_S1 + 16 + k, 14 + $urandom_range(1));
    set_shift(words, SHIFT_S2 + k, 7 + $urandom_range(2));
  end
  for (int j = 0; j < 32; j++) set_shift(words, SHIFT_S3 + j, 5 + $urandom_range(3));
  words[IDX_SET_ID] = 32'(set_id & 8'hFF);
endfunction

// The default table with every weight moved by up to 6, pairs of hidden
// units that stay [w; -w], and a W2 gain of 2^g per latent. s1 takes 8 to
// 10 and s2 + s3 = 9 + 2g - s1, so the gain of each latent stays near 1
// and LATENT codes natural content without saturating.
function automatic void probe_carried_set(input int set_id, output wset_t words);
  /* verilator no_inline_task */
  default_set(words);
  for (int k = 0; k < 16; k++) begin
    int gain;
    int s2;
    int s1;
    for (int p = 0; p < 64; p++) begin
      int w;
      w = default_weight(k, p) + $urandom_range(12) - 6;
      w = (w > 127) ? 127 : (w < -127) ? -127 : w;
      set_w1(words, k, p, w);
      set_w1(words, 16 + k, p, -w);
    end
    gain = $urandom_range(3);
    s1   = 8 + $urandom_range((gain == 0) ? 1 : 2);
    s2   = $urandom_range(9 + 2 * gain - s1);
    set_w2(words, k, k, 1 << gain);
    set_w2(words, k, 16 + k, -(1 << gain));
    set_shift(words, SHIFT_S1 + k, s1);
    set_shift(words, SHIFT_S1 + 16 + k, s1);
    set_shift(words, SHIFT_S2 + k, s2);
    set_shift(words, SHIFT_S3 + k, 9 + 2 * gain - s1 - s2);
    set_shift(words, SHIFT_S3 + 16 + k, 9 + 2 * gain - s1 - s2);
  end
  set_shift(words, SHIFT_T, 9);
  words[IDX_SET_ID] = 32'(set_id & 8'hFF);
endfunction

// W1 and W2 random over the full INT8 range, with -128 and +127 present in
// both. Every shift kind holds 0 and 15 in two random units. t is given.
function automatic void probe_random_set(input probe_set_e kind, input int set_id, input int t,
                                         output wset_t words);
  /* verilator no_inline_task */
  int low;
  int high;
  if (kind == PROBE_SET_CARRIED) begin
    probe_carried_set(set_id, words);
    return;
  end
  if (kind == PROBE_SET_WIDE) begin
    probe_wide_set(set_id, words);
    set_shift(words, SHIFT_T, t);
    return;
  end
  default_set(words);
  for (int j = 0; j < 32; j++) begin
    for (int p = 0; p < 64; p++) begin
      int w;
      w = int'($signed(8'($urandom())));
      if (kind == PROBE_SET_SPARSE && $urandom_range(7) != 0) w = 0;
      set_w1(words, j, p, w);
    end
  end
  for (int k = 0; k < 16; k++) begin
    for (int j = 0; j < 32; j++) begin
      int w;
      w = int'($signed(8'($urandom())));
      if (kind == PROBE_SET_SPARSE && $urandom_range(3) != 0) w = 0;
      set_w2(words, k, j, w);
    end
  end
  set_w1(words, $urandom_range(31), $urandom_range(63), -128);
  set_w1(words, $urandom_range(31), $urandom_range(63), 127);
  set_w2(words, $urandom_range(15), $urandom_range(31), -128);
  set_w2(words, $urandom_range(15), $urandom_range(31), 127);

  case (kind)
    PROBE_SET_CLIPPING: begin
      low  = 0;
      high = 3;
    end
    PROBE_SET_SPARSE: begin
      low  = 4;
      high = 15;
    end
    default: begin
      low  = 0;
      high = 15;
    end
  endcase
  for (int q = 0; q < SHIFT_T; q++) set_shift(words, q, $urandom_range(high, low));
  begin
    int first;
    int second;
    first  = $urandom_range(31);
    second = (first + 1 + $urandom_range(30)) % 32;
    set_shift(words, SHIFT_S1 + first, 0);
    set_shift(words, SHIFT_S1 + second, 15);
    first  = $urandom_range(31);
    second = (first + 1 + $urandom_range(30)) % 32;
    set_shift(words, SHIFT_S3 + first, 0);
    set_shift(words, SHIFT_S3 + second, 15);
    first  = $urandom_range(15);
    second = (first + 1 + $urandom_range(14)) % 16;
    set_shift(words, SHIFT_S2 + first, 0);
    set_shift(words, SHIFT_S2 + second, 15);
  end
  set_shift(words, SHIFT_T, t);
  words[IDX_SET_ID] = 32'(set_id & 8'hFF);
endfunction

// Draws sets of one kind until one codes at least 4 of 16 trial blocks as
// LATENT for certain, so that LATENT is seen on every set of a run. Gives
// up after 12 draws and keeps the last.
function automatic void probe_draw_set(input probe_set_e kind, input int set_id, input int t,
                                       output wset_t words);
  /* verilator no_inline_task */
  probe_tally_t kept;
  int           draws;
  kept = probe_tally;
  for (draws = 1; draws <= 12; draws++) begin
    probe_random_set(kind, set_id, t, words);
    probe_net_from_set(words, probe_nets[PROBE_TRIAL_SLOT]);
    probe_tally = '{default: 0};
    for (int trial = 0; trial < 16; trial++) begin
      int ref_block[64];
      int x_block[64];
      for (int p = 0; p < 64; p++)
        ref_block[p] = ($urandom_range(3) == 0) ? ($urandom_range(1) ? 767 : 0) : $urandom_range(767);
      void'(probe_shape_block(PROBE_TRIAL_SLOT, ref_block, $urandom_range(3), x_block));
    end
    if (probe_tally.blocks_sure >= 4) break;
  end
  $display("set %02h of kind %0d taken at draw %0d, LATENT certain in %0d of 16 trial blocks", set_id, kind,
           (draws > 12) ? 12 : draws, probe_tally.blocks_sure);
  probe_tally = kept;
endfunction

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
// Thresholds above any occupancy keep every slice at level 0
task automatic probe_level_zero();
  reg_write(A_SH_RC_T12, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T34, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T56, 32'h0FFF_0FFF);
  reg_write(A_SH_RC_T7, 32'h0000_0FFF);
endtask

// Thresholds T1 to T(level) at 0 and the rest above any occupancy put
// every slice at the level
task automatic probe_level(input int level);
  /* verilator no_inline_task */
  bit [11:0] t[8];
  for (int n = 1; n <= 7; n++) t[n] = (n <= level) ? 12'h000 : 12'hFFF;
  reg_write(A_SH_RC_T12, {4'h0, t[2], 4'h0, t[1]});
  reg_write(A_SH_RC_T34, {4'h0, t[4], 4'h0, t[3]});
  reg_write(A_SH_RC_T56, {4'h0, t[6], 4'h0, t[5]});
  reg_write(A_SH_RC_T7, {20'h0, t[7]});
endtask

// Tracked reference taken from the model's decoder
function automatic void probe_track_from_model(input int width, input int height);
  /* verilator no_inline_task */
  for (int y = 0; y < height; y++) begin
    for (int x = 0; x < width; x++) probe_track[y * 256 + x] = pm_ref_pixel(y, x);
  end
endfunction

// Waits until no swap is pending and no frame holds the shadow bank
task automatic probe_shadow_free(input string what);
  /* verilator no_inline_task */
  bit [31:0] command;
  bit [31:0] status;
  bit [31:0] count;
  int        polls;
  polls = 0;
  do begin
    reg_read(A_COMMAND, command);
    reg_read(A_STATUS, status);
    reg_read(A_BANK_COUNT, count);
    polls++;
  end while ((command[1] || count[8*(1-status[0])+:4] != 4'h0) && polls < 20000);
  if (command[1] || count[8*(1-status[0])+:4] != 4'h0) begin
    fail($sformatf("%s: the shadow bank is still locked after %0d polls (COMMAND %08h, BANK_COUNT %08h)",
                   what, polls, command, count));
    finish_test();
  end
endtask

// CRC-32 of a set in bank index order (section 12.5), bit by bit
function automatic bit [31:0] probe_set_crc(input wset_t words);
  /* verilator no_inline_task */
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int n = 0; n < SET_WORDS; n++) begin
    for (int b = 0; b < 32; b++) crc = (crc[0] ^ words[n][b]) ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  end
  return ~crc;
endfunction

// Writes a set into the free shadow bank and tells the model
task automatic probe_load_set(input wset_t words, input string name);
  /* verilator no_inline_task */
  for (int n = 0; n < SET_WORDS; n++) begin
    reg_write(set_word_addr(n), words[n]);
    pm_weight_word(int'(words[IDX_SET_ID][7:0]), n, words[n]);
  end
  wait_cycles(1400);
  reg_check(A_SH_W_CRC, probe_set_crc(words), {"SH_W_CRC of ", name});
endtask

task automatic probe_check_active(input wset_t words, input string name);
  /* verilator no_inline_task */
  for (int n = 0; n < SET_WORDS; n++)
    reg_check(set_word_addr(n, 1'b1), words[n], {set_word_name(n, 1'b1), " with ", name});
  reg_check(A_ACT_W_CRC, probe_set_crc(words), {"ACT_W_CRC with ", name});
endtask

function automatic void probe_tally_report(input string what);
  /* verilator no_inline_task */
  $display("%s: shaped blocks exact %0d (LATENT certain %0d), LATENT-invalid %0d, unsure %0d; clamps: encoder hidden at 0 %0d at 255 %0d, latents at -128 %0d at 127 %0d, decoder hidden at 0 %0d at 255 %0d, residual at -1024 %0d at 1023 %0d; largest sums %0d %0d %0d %0d",
           what, probe_tally.blocks_exact, probe_tally.blocks_sure, probe_tally.blocks_invalid, probe_tally.blocks_unsure,
           probe_tally.enc_low, probe_tally.enc_high, probe_tally.latent_low, probe_tally.latent_high,
           probe_tally.dec_low, probe_tally.dec_high, probe_tally.residual_low, probe_tally.residual_high,
           probe_tally.enc_sum_max, probe_tally.latent_sum_max, probe_tally.dec_sum_max, probe_tally.residual_sum_max);
endfunction

// Every frame of the run, one after the other, against its set ID and E.
// Returns the LATENT blocks of frames first to last.
function automatic int probe_notes(input int first, input int last, input int set_ids[$], input int es[$]);
  /* verilator no_inline_task */
  int total;
  total = 0;
  for (int n = first; n <= last; n++) total += notes_check(n, n, set_ids[n], es[n]);
  return total;
endfunction

// ----------------------------------------------------------------------------
// probe_hidden_random_sets
// ----------------------------------------------------------------------------
// Seven random sets, each swapped in with an ROI and E of its own, so its
// first frame is coded all INTRA from random indices. Two frames shaped
// against that reference and one beamline frame follow on the same set.
// The link is drained after each set. t takes 0 and 15 in two of the sets,
// and two sets are the perturbed default set, whose LATENT blocks mostly
// stay clear of the limits.
typedef struct {
  probe_set_e kind;
  int         width;
  int         height;
  int         e;
  int         t;
  int         level;
} probe_plan_t;

task automatic probe_sets_run(input probe_plan_t plan[$], input int shaped_frames, input int workload_frames,
                              input string what);
  int          set_ids[$];
  int          es[$];
  int          frames;
  int          blocks;
  int          latent_shaped;
  int          shaped_blocks;
  int          unsure_total;
  int          degraded;
  longint      pixels;
  frame_note_t total;
  longint      clipped;

  latent_setup(plan[0].width, plan[0].height, plan[0].e);
  probe_valid_watch = 1'b1;
  probe_level_zero();
  probe_tally   = '{default: 0};
  frames        = 0;
  blocks        = 0;
  latent_shaped = 0;
  shaped_blocks = 0;
  unsure_total  = 0;
  degraded      = 0;
  pixels        = 0;
  foreach (plan[i]) begin
    wset_t      words;
    int         set_id;
    int         first;
    int         differ;
    int         bound;
    set_id = 16 * (i + 1) + $urandom_range(15);
    probe_draw_set(plan[i].kind, set_id, plan[i].t, words);
    probe_net_from_set(words, probe_nets[0]);
    probe_shadow_free($sformatf("set %0d", i));
    probe_load_set(words, $sformatf("random set %0d", i));
    reg_write(A_SH_ROI, (32'(plan[i].height) << 16) | 32'(plan[i].width));
    reg_write(A_SH_CODING, 32'(plan[i].e));
    probe_level(plan[i].level);
    request_swap();
    bound = plan[i].e;
    if (plan[i].level > 0 && (1 << (plan[i].level - 1)) > bound) bound = 1 << (plan[i].level - 1);
    degraded += (plan[i].level > 0) ? (1 + shaped_frames + workload_frames) * plan[i].height / 8 : 0;

    first = frames;
    if (plan[i].kind == PROBE_SET_WIDE) u_source.send_frame(probe_pattern_frame(0, plan[i].width, plan[i].height));
    else u_source.send_frame(probe_noise_frame(plan[i].width, plan[i].height));
    set_ids.push_back(set_id);
    es.push_back(plan[i].e);
    frames++;
    blocks += (1 + shaped_frames) * plan[i].width * plan[i].height / 64;
    for (int n = 0; n < shaped_frames; n++) begin
      int unsure;
      // above level 0 RAW and INTRA are not exact, so the model gives the reference
      if (plan[i].level > 0) begin
        drain(frames);
        probe_track_from_model(plan[i].width, plan[i].height);
      end
      u_source.send_frame(probe_shaped_frame(0, plan[i].width, plan[i].height, bound, unsure));
      unsure_total += unsure;
      set_ids.push_back(set_id);
      es.push_back(plan[i].e);
      frames++;
      shaped_blocks += plan[i].width * plan[i].height / 64;
    end
    differ = 0;
    if (workload_frames > 0) begin
      drain(frames);
      differ = probe_track_compare(plan[i].width, plan[i].height);
    end
    for (int n = 0; n < workload_frames; n++) begin
      u_source.send_frame(workload_frame(PM_WL_BEAMLINE, frames, plan[i].width, plan[i].height));
      set_ids.push_back(set_id);
      es.push_back(plan[i].e);
      frames++;
    end
    blocks += workload_frames * plan[i].width * plan[i].height / 64;
    pixels += (1 + shaped_frames + workload_frames) * plan[i].width * plan[i].height;
    drain(frames);
    probe_check_active(words, $sformatf("random set %0d", i));
    if (workload_frames == 0 && plan[i].level == 0) differ = probe_track_compare(plan[i].width, plan[i].height);
    if (differ != 0) $display("note: %0d tracked reference pixels differ from the model after set %0d", differ, i);
    latent_shaped += notes_check(first + 1, frames - 1, set_id, plan[i].e);
    $display("set %0d (%02h, kind %0d, %0dx%0d, E %0d, t %0d, level %0d): LATENT blocks in its frames after the first %0d",
             i, set_id, plan[i].kind, plan[i].width, plan[i].height, plan[i].e, plan[i].t, plan[i].level,
             notes_total(first + 1, frames - 1).latent);
  end
  latent_report();
  probe_tally_report(what);

  check_clean_run(frames);
  model_coverage_check(blocks);
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), pixels);
  check_value("frame headers decoded", model_stat(PM_STAT_FRAME_HEADERS), frames);
  total = notes_total(0, frames - 1);
  check_value("LATENT blocks in the stream against the frame notes", model_stat(PM_STAT_BLK_LATENT),
              probe_notes(0, frames - 1, set_ids, es));
  check_value("LATENT blocks in the INTRA frames", total.latent - latent_shaped, 0);
  check_value("saturated LATENT blocks against the model's count", model_stat(PM_STAT_LATENT_SATURATED),
              total.saturated);
  clipped = model_stat(PM_STAT_HIDDEN_CLIPPED);
  $display("%s: LATENT blocks %0d of %0d shaped, %0d with a saturated latent, hidden values clipped %0d, unsure blocks %0d",
           what, latent_shaped, shaped_blocks, total.saturated, clipped, unsure_total);
  check(latent_shaped * 4 >= shaped_blocks, "LATENT won fewer than a quarter of the shaped blocks");
  check(clipped > 0, "the model counted no clipped hidden value");
  check_value("degraded slices in the stream", model_stat(PM_STAT_DEGRADED), degraded);
  check_value("LATENT blocks above level 0 against the frame notes", model_stat(PM_STAT_LATENT_DEGRADED),
              total.latent_degraded);
  error_counters_zero();
  probe_valid_check();
endtask

task automatic test_probe_hidden_random_sets();
  probe_plan_t plan[$];
  frame_note_t total;
  max_cycles = 400_000;
  plan.push_back('{PROBE_SET_UNIFORM, 64, 64, 0, 0, 0});
  plan.push_back('{PROBE_SET_UNIFORM, 96, 32, 1, 15, 0});
  plan.push_back('{PROBE_SET_SPARSE, 40, 88, 2, $urandom_range(15), 0});
  plan.push_back('{PROBE_SET_UNIFORM, 256, 16, 3, $urandom_range(15), 0});
  plan.push_back('{PROBE_SET_CARRIED, 128, 48, 1, 9, 0});
  plan.push_back('{PROBE_SET_SPARSE, 8, 8, $urandom_range(3), $urandom_range(15), 0});
  plan.push_back('{PROBE_SET_CARRIED, 64, 40, 2, 9, 0});
  probe_sets_run(plan, 2, 1, "random sets");
  total = notes_total(0, model_stat(PM_STAT_FRAME_HEADERS) - 1);
  check(total.latent > total.saturated, "every LATENT block had a saturated latent");
endtask

// ----------------------------------------------------------------------------
// probe_hidden_clip_extremes
// ----------------------------------------------------------------------------
// Sets with shifts of 0 to 3 clip the hidden values at 0 and 255 and
// saturate the latents at both ends. The shaped blocks must reach every
// clamp, and the model counts the saturated LATENT blocks. Two sets of
// full-scale Walsh rows follow, whose sums come near the widths of
// section 6.1.
task automatic test_probe_hidden_clip_extremes();
  probe_plan_t plan[$];
  frame_note_t total;
  max_cycles = 400_000;
  plan.push_back('{PROBE_SET_CLIPPING, 64, 64, 1, 15, 0});
  plan.push_back('{PROBE_SET_CLIPPING, 128, 32, 3, 0, 0});
  plan.push_back('{PROBE_SET_CLIPPING, 48, 48, 0, $urandom_range(15), 0});
  plan.push_back('{PROBE_SET_CLIPPING, 32, 96, 2, $urandom_range(15), 0});
  plan.push_back('{PROBE_SET_WIDE, 64, 32, 1, 2, 0});
  plan.push_back('{PROBE_SET_WIDE, 96, 40, 3, 4 + $urandom_range(2), 0});
  probe_sets_run(plan, 2, 0, "clipping sets");
  total = notes_total(0, model_stat(PM_STAT_FRAME_HEADERS) - 1);
  check(probe_tally.enc_low > 0 && probe_tally.enc_high > 0, "the shaped blocks missed an encoder clamp");
  check(probe_tally.dec_low > 0 && probe_tally.dec_high > 0, "the shaped blocks missed a decoder clamp");
  check(probe_tally.latent_low > 0 && probe_tally.latent_high > 0, "the shaped blocks missed a latent limit");
  check(total.saturated > 0, "no LATENT block with a saturated latent");
endtask

// ----------------------------------------------------------------------------
// probe_hidden_levels
// ----------------------------------------------------------------------------
// Random sets with every slice at a level from 1 to 7, set by thresholds at
// 0 and 4,095, so LATENT is judged against max(E, 2^(L-1)). The shaped
// frames are built against the model's decoder reference.
task automatic test_probe_hidden_levels();
  probe_plan_t plan[$];
  frame_note_t total;
  max_cycles = 400_000;
  plan.push_back('{PROBE_SET_CLIPPING, 64, 64, 0, $urandom_range(15), 1});
  plan.push_back('{PROBE_SET_UNIFORM, 96, 32, 1, 0, 2 + $urandom_range(1)});
  plan.push_back('{PROBE_SET_CARRIED, 64, 48, 2, 9, 1 + $urandom_range(2)});
  plan.push_back('{PROBE_SET_WIDE, 48, 40, 3, 3, 4 + $urandom_range(2)});
  plan.push_back('{PROBE_SET_CLIPPING, 32, 88, $urandom_range(3), $urandom_range(15), 7});
  probe_sets_run(plan, 2, 0, "sets above level 0");
  total = notes_total(0, model_stat(PM_STAT_FRAME_HEADERS) - 1);
  check(total.latent_degraded > 0, "no LATENT block above level 0");
endtask

// ----------------------------------------------------------------------------
// probe_hidden_swap_in_flight
// ----------------------------------------------------------------------------
// Frames run back to back under random link backpressure at one ROI. Sets
// of the clipping, uniform and perturbed default kinds follow, with t 15
// and t 0 in the first two. Each set is written into the shadow bank while frames of the set before it are
// in flight, and taken by the header of a given frame with a new E. Every
// frame after the first is shaped for the set that its header will take,
// against the reference tracked through the frames before it, so the frames
// on both sides of each swap carry LATENT blocks. The ROI is narrow and ten
// or more block rows high, so no frame start waits for the coder to drain
// and blocks of two banks meet in the pipeline.
task automatic test_probe_hidden_swap_in_flight();
  localparam int SETS      = 4;
  localparam int PER_SET   = 2;
  int         width;
  int         height;
  wset_t      words[SETS];
  int         set_ids[$];
  int         es[$];
  int         set_e[SETS];
  int         requested;
  int         loads_in_flight;
  int         unsure_total;
  int         frames;
  int         latent_per_frame[$];
  frame_note_t total;
  max_cycles = 500_000;

  width  = 8 * (2 + $urandom_range(6));
  height = 8 * (10 + $urandom_range(6));
  for (int i = 0; i < SETS; i++) begin
    probe_set_e kind;
    kind     = (i == 1) ? PROBE_SET_UNIFORM : (i == 2) ? PROBE_SET_CARRIED : PROBE_SET_CLIPPING;
    set_e[i] = $urandom_range(3);
    probe_draw_set(kind, 16 * (i + 1) + $urandom_range(15), (i == 0) ? 15 : (i == 1) ? 0 : $urandom_range(15),
                   words[i]);
    probe_net_from_set(words[i], probe_nets[i]);
  end
  frames = SETS * PER_SET;
  for (int n = 0; n < frames; n++) begin
    set_ids.push_back(int'(words[n / PER_SET][IDX_SET_ID]));
    es.push_back(set_e[n / PER_SET]);
  end
  $display("ROI %0dx%0d, E per set %p", width, height, set_e);

  latent_setup(width, height, set_e[0]);
  probe_valid_watch = 1'b1;
  probe_level_zero();
  probe_tally = '{default: 0};
  probe_load_set(words[0], "set 0");
  request_swap();
  u_sink.mode          = READY_RANDOM;
  u_sink.ready_percent = 40;
  requested            = 1;
  loads_in_flight      = 0;
  unsure_total         = 0;

  fork
    begin
      for (int n = 0; n < frames; n++) begin
        frame_c f;
        int     unsure;
        if (n % PER_SET == 0) wait (requested > n / PER_SET);
        if (n == 0) f = probe_noise_frame(width, height);
        else f = probe_shaped_frame(n / PER_SET, width, height, set_e[n / PER_SET], unsure);
        if (n != 0) unsure_total += unsure;
        u_source.send_frame(f);
      end
    end
    begin
      for (int i = 1; i < SETS; i++) begin
        // set i loads once set i - 1 is taken and set i - 2 has left
        bit [31:0] status;
        bit [31:0] count;
        probe_shadow_free($sformatf("set %0d", i));
        reg_read(A_STATUS, status);
        reg_read(A_BANK_COUNT, count);
        $display("set %0d loaded at cycle %0d with BANK_COUNT %08h, active bank %0d", i, cycle, count, status[0]);
        if (count[8*status[0]+:4] != 4'h0) loads_in_flight++;
        probe_load_set(words[i], $sformatf("set %0d", i));
        reg_write(A_SH_CODING, 32'(set_e[i]));

        // the request follows the header of the last frame on set i - 1
        wait (headers_accepted >= i * PER_SET);
        next_cycle();
        request_swap();
        requested = i + 1;
      end
    end
  join
  drain(frames);
  latent_report();
  probe_tally_report("swap in flight");

  check_clean_run(frames);
  probe_check_active(words[SETS-1], $sformatf("set %0d", SETS - 1));
  check_value("frame headers decoded", model_stat(PM_STAT_FRAME_HEADERS), frames);
  check_value("LATENT blocks in the stream against the frame notes", model_stat(PM_STAT_BLK_LATENT),
              probe_notes(0, frames - 1, set_ids, es));
  for (int n = 0; n < frames; n++) latent_per_frame.push_back(frame_note(n).latent);
  total = notes_total(0, frames - 1);
  $display("LATENT blocks per frame %p, %0d with a saturated latent, unsure blocks %0d", latent_per_frame,
           total.saturated, unsure_total);
  model_coverage_check(frames * width * height / 64);
  check_value("reference pixels compared", model_stat(PM_STAT_REF_PIXELS), frames * width * height);
  for (int i = 1; i < SETS; i++) begin
    check(latent_per_frame[i * PER_SET - 1] > 0, $sformatf("no LATENT block in frame %0d, the last on set %0d",
                                                          i * PER_SET - 1, i - 1));
    check(latent_per_frame[i * PER_SET] > 0, $sformatf("no LATENT block in frame %0d, the first on set %0d",
                                                      i * PER_SET, i));
  end
  check_value("saturated LATENT blocks against the model's count", model_stat(PM_STAT_LATENT_SATURATED),
              total.saturated);
  check(loads_in_flight > 0, "no set was loaded while frames of the active set were in flight");
  check_value("degraded slices in the stream", model_stat(PM_STAT_DEGRADED), 0);
  error_counters_zero();
  probe_valid_check();
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_probe_hidden(output bit found);
  found = 1'b1;
  case (base_name)
    "probe_hidden_random_sets":    fork test_probe_hidden_random_sets(); join
    "probe_hidden_clip_extremes":  fork test_probe_hidden_clip_extremes(); join
    "probe_hidden_swap_in_flight": fork test_probe_hidden_swap_in_flight(); join
    "probe_hidden_levels":         fork test_probe_hidden_levels(); join
    default: found = 1'b0;
  endcase
endtask
