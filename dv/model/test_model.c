// ============================================================================
// test_model.c : reference model self-test
// ============================================================================

#ifdef PAG_MODEL_SELFTEST

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pag_model_int.h"

static int passed;
static int failed;

static void check(int ok, const char* fmt, ...) {
  va_list args;
  if (ok) {
    passed++;
    return;
  }
  failed++;
  printf("FAILED: ");
  va_start(args, fmt);
  vprintf(fmt, args);
  va_end(args);
  printf("\n");
}

static void show_errors(int limit) {
  int n = pm_errors();
  for (int k = 0; k < n && k < limit; k++) printf("  model: %s\n", pm_error_text(k));
}

// ----------------------------------------------------------------------------
// Hand vectors
// ----------------------------------------------------------------------------
static void bits_to_text(const pmi_bw* bw, char* text) {
  int n = 0;
  for (int k = 0; k < bw->n; k++) {
    for (int b = 31; b >= 0; b--) text[n++] = (char)('0' + ((bw->words[k] >> b) & 1));
  }
  for (int b = bw->fill - 1; b >= 0; b--) text[n++] = (char)('0' + ((bw->acc >> b) & 1));
  text[n] = 0;
}

static void test_bcode(void) {
  static const char* words[8] = {"00", "01", "1000", "1001", "1100", "1101", "101000", "101001"};
  for (unsigned k = 0; k < 8; k++) {
    pmi_bw   bw;
    char     text[64];
    pmi_br   br;
    unsigned back = 99;
    pmi_bw_init(&bw);
    pmi_bw_ub(&bw, k);
    bits_to_text(&bw, text);
    check(strcmp(text, words[k]) == 0, "B-Code word of %u is %s, table %s", k, text, words[k]);
    check(pmi_ub_len(k) == (int)strlen(words[k]), "ub_len(%u) = %d", k, pmi_ub_len(k));
    pmi_bw_align(&bw);
    br.w     = bw.words;
    br.nbits = 32;
    br.pos   = 0;
    check(pmi_br_ub(&br, &back) == 0 && back == k, "B-Code word of %u reads back as %u", k, back);
    pmi_bw_free(&bw);
  }

  // longest word and the reader's need for more bits
  {
    pmi_bw bw;
    pmi_br br;
    int    v = 0;
    pmi_bw_init(&bw);
    pmi_bw_sb(&bw, 767);
    check(bw.fill == 20 && pmi_sb_len(767) == 20, "+767 takes 20 bits");
    pmi_bw_align(&bw);
    br.w     = bw.words;
    br.nbits = 18;
    br.pos   = 0;
    check(pmi_br_sb(&br, &v) == PMI_MORE, "reader asks for more bits inside a word");
    br.nbits = 32;
    br.pos   = 0;
    check(pmi_br_sb(&br, &v) == 0 && v == 767, "+767 reads back");
    pmi_bw_free(&bw);
  }
}

static void test_signed(void) {
  static const int      values[] = {0, -1, 1, -2, 2, -3, 3, -4};
  static const unsigned index[]  = {0, 1, 2, 3, 4, 5, 6, 7};
  for (int k = 0; k < 8; k++) {
    check(pmi_sindex(values[k]) == index[k], "signed %d maps to %u", values[k], pmi_sindex(values[k]));
  }

  // grouping of the reference document's intra DC table
  for (int v = -1278; v <= 1278; v++) {
    int mag    = v >= 0 ? v : -v - 1;
    int expect = 2;
    while (mag >= (1 << (expect / 2)) - 1) expect += 2;
    if (pmi_sb_len(v) != expect) {
      check(0, "sb_len(%d) = %d, table %d", v, pmi_sb_len(v), expect);
      return;
    }
  }
  check(pmi_sb_len(0) == 2 && pmi_sb_len(-1) == 2 && pmi_sb_len(2) == 4 && pmi_sb_len(-3) == 4 &&
            pmi_sb_len(3) == 6 && pmi_sb_len(-7) == 6 && pmi_sb_len(7) == 8,
        "signed word lengths by group");
}

static void test_pairs(void) {
  int seen[PMI_RANKS] = {0};
  int distinct        = 1;
  for (int a = -3; a <= 3; a++) {
    for (int b = -3; b <= 3; b++) {
      int r = pmi_pair_rank(a, b);
      int a2, b2;
      if (r == PMI_ESCAPE || r < 0 || r >= PMI_RANKS || seen[r]) distinct = 0;
      else seen[r] = 1;
      if (pmi_rank_pair(r, &a2, &b2) || a2 != a || b2 != b) distinct = 0;
    }
  }
  check(distinct, "49 pairs take distinct ranks 0 to 49 around the escape");
  check(pmi_pair_rank(0, 0) == 0 && pmi_pair_rank(0, -1) == 1 && pmi_pair_rank(1, 0) == 3 &&
            pmi_pair_rank(-1, 2) == 20 && pmi_pair_rank(0, -3) == 22 && pmi_pair_rank(3, 3) == 47 &&
            pmi_pair_rank(-3, 3) == 49,
        "pair ranks from the table");
  check(pmi_pair_rank(4, 0) == PMI_ESCAPE && pmi_pair_rank(0, -4) == PMI_ESCAPE, "pairs outside -3..3 escape");
  check(pmi_pair_len(0, 0) == 2 && pmi_pair_len(1, 1) == 6 && pmi_pair_len(-3, 3) == 10,
        "pair lengths 2, 6 and 10");
  // escape 8 bits, sb(4) 6 bits, sb(0) 2 bits
  check(pmi_pair_len(4, 0) == 16, "escaped pair (4, 0) takes 16 bits, got %d", pmi_pair_len(4, 0));
}

static void test_crc(void) {
  const char* text = "123456789";
  uint32_t    a    = 0xFFFFFFFFu;
  uint32_t    b    = 0xFFFFFFFFu;
  for (const char* p = text; *p; p++) {
    a = pm_crc32(a, (unsigned char)*p);
    b = pmi_crc_byte(b, (unsigned char)*p);
  }
  check(~a == 0xCBF43926u, "CRC-32(\"123456789\") = 0x%08x", ~a);
  check(~b == 0xCBF43926u, "table CRC-32(\"123456789\") = 0x%08x", ~b);
}

static void test_compander(void) {
  static const int p[]   = {0, 255, 256, 257, 258, 511, 512, 515, 516, 1023, 1024, 1031, 1032,
                            2047, 2048, 2063, 2064, 4095, 4096, 65535};
  static const int idx[] = {0, 255, 256, 256, 257, 383, 384, 384, 385, 511, 512, 512, 513,
                            639, 640, 640, 641, 767, 767, 767};
  for (size_t k = 0; k < sizeof p / sizeof p[0]; k++) {
    check(pm_compand(p[k]) == idx[k], "compand(%d) = %d, expected %d", p[k], pm_compand(p[k]), idx[k]);
  }
}

static void test_quantizer(void) {
  check(pmi_quant(3, 1) == 2 && pmi_quant(-3, 1) == -1 && pmi_quant(-1, 1) == 0 &&
            pmi_quant(-2, 1) == -1 && pmi_quant(5, 2) == 1 && pmi_quant(6, 2) == 2 &&
            pmi_quant(-6, 2) == -1 && pmi_quant(-7, 2) == -2,
        "rounded quantizer with floor shift");
  check(pmi_slice_bound(1, 0) == 1 && pmi_slice_bound(1, 1) == 1 && pmi_slice_bound(1, 2) == 2 &&
            pmi_slice_bound(3, 3) == 4 && pmi_slice_bound(3, 2) == 3 && pmi_slice_bound(0, 0) == 0,
        "slice bound");
}

static void test_weights(void) {
  pmi_weights w;
  int         sums = 1;
  int         dc   = 1;
  pmi_weights_default(&w);

  for (int i = 0; i < 64; i++) dc &= w.w1[0][i] == 64;
  check(dc, "unit 0 weights are all 64");
  for (int k = 1; k < 16; k++) {
    int s = 0;
    for (int i = 0; i < 64; i++) s += w.w1[k][i];
    sums &= s == 0;
  }
  check(sums, "units 1 to 15 have zero-sum weights");

  // scan position 1 is vertical frequency 1: 512 x 0.5 x sqrt(1/8) x cos(pi/16) = 88.8
  check(w.w1[1][0] == 89 && w.w1[1][7] == 89 && w.w1[1][56] == -89, "W1 row 1, got %d %d %d",
        w.w1[1][0], w.w1[1][7], w.w1[1][56]);
  // scan position 2 is horizontal frequency 1
  check(w.w1[2][0] == 89 && w.w1[2][7] == -89 && w.w1[2][56] == 89, "W1 row 2, got %d %d %d",
        w.w1[2][0], w.w1[2][7], w.w1[2][56]);
  // scan position 5 is (1, 1): 512 x 0.25 x cos(pi/16)^2 = 123.1
  check(w.w1[5][0] == 123 && w.w1[5][63] == 123 && w.w1[5][7] == -123, "W1 row 5, got %d %d %d",
        w.w1[5][0], w.w1[5][63], w.w1[5][7]);
  // scan position 3 is vertical frequency 2: 512 x 0.5 x sqrt(1/8) x cos(pi/8) = 83.6
  check(w.w1[3][0] == 84 && w.w1[3][8] == 35, "W1 row 3, got %d %d", w.w1[3][0], w.w1[3][8]);
  check(w.w1[21][0] == -123 && w.w1[17][56] == 89, "W1 rows 16 to 31 negated, got %d %d",
        w.w1[21][0], w.w1[17][56]);
  check(w.s1[0] == 9 && w.s1[31] == 9 && w.s2[0] == 0 && w.s3[31] == 0 && w.t == 9,
        "default shifts");
  check(w.w2[3][3] == 1 && w.w2[3][19] == -1 && w.w2[3][4] == 0 && w.w2[15][31] == -1,
        "default W2 is [I, -I]");
}

static void test_blocks(void) {
  pmi_weights w;
  uint16_t    x[64];
  uint16_t    ref[64];
  pmi_block   b;
  pmi_weights_default(&w);

  // Hand count of one INTRA block, x = 100 + c on every line, L = 0:
  //   line 0 values 100 1 1 1 1 1 1 1: (100, 1) escape 8 + 14 + 4 = 26, three (1, 1) at 6 = 18
  //   lines 1 to 7 values 0 1 1 1 1 1 1 1: (0, 1) rank 2 at 4, three (1, 1) at 6 = 22, 7 lines 154
  //   mode word 2, total 2 + 44 + 154 = 200 bits
  for (int i = 0; i < 64; i++) x[i] = (uint16_t)(100 + (i & 7));
  for (int i = 0; i < 64; i++) ref[i] = (uint16_t)(x[i] - 1);
  pmi_block_decide(x, ref, 0, 0, 1, 0, 0, &w, &b);
  check(b.mode == PM_MODE_INTRA && b.bits == 200, "forced INTRA block: %d bits, hand count 200", b.bits);
  {
    pmi_bw bw;
    pmi_bw_init(&bw);
    pmi_put_blocks(&bw, &b, 1);
    check(32 * bw.n + bw.fill == 200, "INTRA block writes 200 bits, wrote %d", 32 * bw.n + bw.fill);
    pmi_bw_free(&bw);
  }

  // RAW 194 bits (every residual 1, (1, 1) at 6 bits), INTRA wins by the bias:
  // 128 x 200 = 25,600 <= 134 x 194 = 25,996
  pmi_block_decide(x, ref, 0, 0, 0, 0, 0, &w, &b);
  check(b.bits_raw == 194 && b.bits_intra == 200 && b.mode == PM_MODE_INTRA,
        "biased RAW/INTRA choice: RAW %d INTRA %d mode %d", b.bits_raw, b.bits_intra, b.mode);

  // SKIP at E = 1
  pmi_block_decide(x, ref, 1, 0, 0, 0, 0, &w, &b);
  check(b.mode == PM_MODE_SKIP, "residual 1 is SKIP at E = 1");

  // RAW wins: one residual of 1 on a busy block costs 2 + 31 x 2 + 4 = 68 bits
  for (int i = 0; i < 64; i++) x[i] = (uint16_t)(100 + 37 * ((i * 7) % 11));
  memcpy(ref, x, sizeof ref);
  ref[10] = (uint16_t)(x[10] - 1);
  pmi_block_decide(x, ref, 0, 0, 0, 0, 0, &w, &b);
  check(b.mode == PM_MODE_RAW && b.bits == 68, "single residual RAW block: mode %d bits %d", b.mode, b.bits);

  // LATENT of a flat residual of 2:
  //   a0 = 2 x 64 x 64 = 8,192, h0 = (8,192 + 256) >> 9 = 16, h16 = 0, l0 = 16
  //   g0 = 16, b = 16 x 64 = 1,024, e = (1,024 + 256) >> 9 = 2, exact
  //   bits 4 + sb(16) 10 + 15 x 2 = 44 against RAW 2 + 32 x 8 = 258
  for (int i = 0; i < 64; i++) {
    x[i]   = (uint16_t)(300 + 5 * (i % 13));
    ref[i] = (uint16_t)(x[i] - 2);
  }
  pmi_block_decide(x, ref, 0, 0, 0, 0, 1, &w, &b);
  check(b.mode == PM_MODE_LATENT && b.bits == 44 && b.val[0] == 16 && b.bits_raw == 258,
        "flat residual LATENT: mode %d bits %d l0 %d raw %d", b.mode, b.bits, b.val[0], b.bits_raw);
  for (int i = 0; i < 64; i++) ref[i] = (uint16_t)(x[i] + 2);
  pmi_block_decide(x, ref, 0, 0, 0, 0, 1, &w, &b);
  check(b.mode == PM_MODE_LATENT && b.val[0] == -16 && b.rec[0] == x[0],
        "negative flat residual: l0 %d from unit 16, rec exact", b.val[0]);

  // saturation of latents
  {
    int d[64];
    int l[16];
    for (int i = 0; i < 64; i++) d[i] = 767;
    pmi_latents(d, &w, l);
    check(l[0] == 127, "latent saturates at +127, got %d", l[0]);
    for (int i = 0; i < 64; i++) d[i] = -767;
    pmi_latents(d, &w, l);
    check(l[0] == -128, "latent saturates at -128, got %d", l[0]);
  }

  // INTRA at L = 2: y = (x + 2) >> 2, rec = y << 2, error at most 2
  {
    int worst = 0;
    for (int i = 0; i < 64; i++) x[i] = (uint16_t)(i * 12);
    pmi_block_decide(x, ref, pmi_slice_bound(0, 2), 2, 1, 0, 0, &w, &b);
    for (int i = 0; i < 64; i++) {
      int e = abs((int)b.rec[i] - (int)x[i]);
      if (e > worst) worst = e;
    }
    check(worst <= 2 && b.rec[63] == 756, "INTRA at L = 2 within 2, rec[63] %d", b.rec[63]);
  }
}

// ----------------------------------------------------------------------------
// Register header against the map
// ----------------------------------------------------------------------------
// Reset values and fields of the map that software needs beyond the
// addresses, which the register test of the testbench checks
static void test_regs_header(void) {
  static const struct {
    const char* name;
    long long   value;
  } expected[] = {
    {"VERSION_MAJOR", 0xFFFF},         {"VERSION_MAJOR_VALUE", 2},
    {"VERSION_RESET", 0x00020003},     {"ROI_WIDTH", 0x1FF},
    {"ROI_HEIGHT", 0x1FF},             {"RC_LOW", 0xFFF},
    {"RC_HIGH", 0xFFF},                {"SH_ROI_RESET", 0x01000100},
    {"SH_CODING_RESET", 0x1},          {"SH_RC_T12_RESET", 0x05000400},
    {"SH_RC_T34_RESET", 0x068005C0},   {"SH_RC_T56_RESET", 0x07800700},
    {"SH_RC_T7_RESET", 0x000007D0},    {"W_SHIFT_RESET(0)", 0x99999999},
    {"W_SHIFT_RESET(3)", 0x99999999},  {"W_SHIFT_RESET(4)", 0},
    {"W_SHIFT_RESET(9)", 0},           {"W_SHIFT_RESET(10)", 0x9},
    {"W_SET_ID_RESET", 0},             {"W_CRC_RESET", 0x777778F5},
    {"SET_WORDS", 653},                {"W_SHIFT_INDEX(0)", 640},
    {"W_SHIFT_INDEX(10)", 650},        {"W_SET_ID_INDEX", 651},
    {"W_NORM_LIMITS_INDEX", 652},      {"W_NORM_LIMITS_RESET", 0},
    {"SH_W_NORM_LIMITS", 0x134},       {"ACT_W_NORM_LIMITS", 0x174},
    {"NORM_LIMITS(200,3)", 0x000300C8}, {"NORM_BLOCK_LIMIT", 0xFFF},
    {"NORM_FRAME_LIMIT", 0x7FF},       {"NORM_LIMITS_MASK", 0x07FF0FFF},
    {"IRQ_ALL", 0xFF},                 {"IRQ_MASK_RESET", 0x7},
    {"IRQ_NORM_FLAG", 0x80},           {"COUNTER(31)", 0x27C},
    {"CNT_NORM_FLAGGED_FRAMES", 31},   {"NUM_COUNTERS", 32},
    {"NORM_SNAP_COUNT", 0x190},        {"NORM_SNAP_SUM", 0x194},
    {"NORM_SNAP_FRAME", 0x198},        {"NORM_SNAP_C", 0x7FF},
    {"NORM_SNAP_FLAG", 0x10000},       {"NORM_SNAP_VALID", 0x80000000},
    {"NORM_SNAP_S", 0x3FFFFF},         {"EOF_TAG", 0xFF},
    {"EOF_TAG_VALUE", 0xE0},           {"EOF_NOT_MEASURED", 0x80000},
    {"EOF_NORM_FLAG", 0x40000},        {"EOF_ABORTED", 0x20000},
    {"EOF_TRUNCATED", 0x10000},        {"EOF_FRAME", 0xFFFF},
    {"LOG_ROW", 0xFF},                 {"LOG_BEATS", 0xFFFF},
    {"LOG_INDEX", 0xFF},               {"LOG_ROWS_DONE", 0x1FF},
    {"LOG_CLOSE", 0x7},                {"LOG_CLOSE_HEADER", 1},
    {"LOG_CLOSE_IDLE", 2},             {"LOG_CLOSE_TRAILER", 3},
    {"LOG_OB_ADDRESS", 0x7FF},         {"LOG_BY_WATCHDOG", 0x1},
  };
  int missing = 0;
  int wrong   = 0;

  for (size_t k = 0; k < sizeof expected / sizeof expected[0]; k++) {
    long long value = pm_regs_value(expected[k].name);
    if (value < 0) {
      if (!missing++) printf("  the register header has no PAG_%s\n", expected[k].name);
    } else if (value != expected[k].value) {
      if (!wrong++) printf("  PAG_%s is 0x%llx, the map 0x%llx\n", expected[k].name, value, expected[k].value);
    }
  }
  check(missing == 0 && wrong == 0, "register header reset values and fields: %d missing, %d wrong",
        missing, wrong);
}

// ----------------------------------------------------------------------------
// Network: release 1.0 table and a plain two-layer implementation
// ----------------------------------------------------------------------------
static uint64_t net_state;

static void net_seed(uint64_t seed) {
  net_state = seed * 0x9E3779B97F4A7C15ull + 1;
}

static uint32_t net_rand(void) {
  uint64_t z = (net_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return (uint32_t)((z ^ (z >> 31)) >> 32);
}

static int net_range(int low, int high) {
  return low + (int)(net_rand() % (uint32_t)(high - low + 1));
}

// (vertical, horizontal) frequency of luminance intra scan positions 0 to 15
static const int scan_frequency[16][2] = {
  {0, 0}, {1, 0}, {0, 1}, {2, 0}, {3, 0}, {1, 1}, {0, 2}, {2, 1},
  {4, 0}, {5, 0}, {3, 1}, {1, 2}, {0, 3}, {2, 2}, {4, 1}, {6, 0},
};

static double series_cos(double x) {
  const double pi   = 3.14159265358979323846;
  double       term = 1.0;
  double       sum  = 1.0;
  while (x > pi) x -= 2.0 * pi;
  for (int n = 1; n < 30; n++) {
    term *= -x * x / ((2.0 * n - 1.0) * (2.0 * n));
    sum += term;
  }
  return sum;
}

static int table_d[16][64];

static void build_table_d(void) {
  const double pi = 3.14159265358979323846;
  for (int k = 0; k < 16; k++) {
    int    v  = scan_frequency[k][0];
    int    u  = scan_frequency[k][1];
    double cv = v ? 0.5 : 0.35355339059327376220;
    double cu = u ? 0.5 : 0.35355339059327376220;
    for (int p = 0; p < 64; p++) {
      double f = 512.0 * cv * cu * series_cos((2 * (p / 8) + 1) * v * pi / 16.0) *
                 series_cos((2 * (p % 8) + 1) * u * pi / 16.0);
      table_d[k][p] = f < 0 ? -(int)(0.5 - f) : (int)(f + 0.5);
    }
  }
}

static long long floor_div(long long a, long long b) {
  long long q = a / b;
  if (a % b != 0 && (a < 0) != (b < 0)) q--;
  return q;
}

static long long plain_rnd(long long a, int s) {
  long long unit = 1;
  if (s == 0) return a;
  for (int i = 0; i < s; i++) unit *= 2;
  return floor_div(a + unit / 2, unit);
}

static int plain_limit(long long v, int low, int high) {
  if (v < low) return low;
  if (v > high) return high;
  return (int)v;
}

// release 1.0 latent and residual from the table
static long long release_sum(const int d[64], int k) {
  long long a = 0;
  for (int p = 63; p >= 0; p--) a += (long long)table_d[k][p] * d[p];
  return a;
}

static void release_residual(const int z[16], int e[64]) {
  for (int p = 0; p < 64; p++) {
    long long b = 0;
    for (int k = 0; k < 16; k++) b += (long long)z[k] * table_d[k][p];
    e[p] = plain_limit(plain_rnd(b, 9), -1024, 1023);
  }
}

// A set in the register layout of the bank, kept beside its plain arrays
typedef struct {
  int      w1[32][64];
  int      w2[16][32];
  int      shift[81];            // s1 of the units, s2 of the latents, s3, t
  int      block_limit;          // NORM_BLOCK_LIMIT and NORM_FRAME_LIMIT
  int      frame_limit;
  uint32_t words[653];
} plain_set;

static void plain_pack(plain_set* ps, int set_id) {
  memset(ps->words, 0, sizeof ps->words);
  for (int n = 0; n < 512; n++) {
    for (int m = 0; m < 4; m++) {
      ps->words[n] |= (uint32_t)(ps->w1[n / 16][4 * (n % 16) + m] & 0xFF) << (8 * m);
    }
  }
  for (int n = 0; n < 128; n++) {
    for (int m = 0; m < 4; m++) {
      ps->words[512 + n] |= (uint32_t)(ps->w2[n / 8][4 * (n % 8) + m] & 0xFF) << (8 * m);
    }
  }
  for (int q = 0; q < 81; q++) ps->words[640 + q / 8] |= (uint32_t)ps->shift[q] << (4 * (q % 8));
  ps->words[651] = (uint32_t)set_id;
  ps->words[652] = ((uint32_t)ps->frame_limit << 16) | (uint32_t)ps->block_limit;
}

static void plain_load(const plain_set* ps, int set_id) {
  for (int n = 0; n < PM_SET_WORDS; n++) pm_weight_word(set_id, n, ps->words[n]);
}

static void plain_default(plain_set* ps) {
  memset(ps, 0, sizeof *ps);
  for (int k = 0; k < 16; k++) {
    for (int p = 0; p < 64; p++) {
      ps->w1[k][p]      = table_d[k][p];
      ps->w1[16 + k][p] = -table_d[k][p];
    }
    ps->w2[k][k]      = 1;
    ps->w2[k][16 + k] = -1;
  }
  for (int j = 0; j < 32; j++) ps->shift[j] = 9;
  ps->shift[80] = 9;
  plain_pack(ps, 0);
}

// Corner counts of the network tests. Every named count must be reached.
enum {
  NC_H_ZERO, NC_H_FULL, NC_H_INSIDE, NC_Z_LOW, NC_Z_HIGH, NC_G_ZERO, NC_G_FULL, NC_E_LOW,
  NC_E_HIGH, NC_S1_0, NC_S1_15, NC_S2_0, NC_S2_15, NC_S3_0, NC_S3_15, NC_T_0, NC_T_15,
  NC_COUNT
};

static const char* corner_names[NC_COUNT] = {
  "hidden clipped at 0", "hidden clamped at 255", "hidden not clamped", "latent sat at -128",
  "latent sat at +127", "decoder hidden clipped at 0", "decoder hidden clamped at 255",
  "residual sat at -1024", "residual sat at +1023", "units with s1 = 0", "units with s1 = 15",
  "latents with s2 = 0", "latents with s2 = 15", "units with s3 = 0", "units with s3 = 15",
  "blocks with t = 0", "blocks with t = 15",
};

static long long corners[NC_COUNT];

static void plain_encode(const plain_set* ps, const int d[64], int z[16]) {
  long long sum[32] = {0};
  int       h[32];

  for (int p = 0; p < 64; p++) {
    for (int j = 0; j < 32; j++) sum[j] += (long long)ps->w1[j][p] * d[p];
  }
  for (int j = 0; j < 32; j++) {
    long long v = plain_rnd(sum[j], ps->shift[j]);
    h[j] = plain_limit(v, 0, 255);
    corners[v < 0 ? NC_H_ZERO : v > 255 ? NC_H_FULL : NC_H_INSIDE]++;
    corners[NC_S1_0] += ps->shift[j] == 0;
    corners[NC_S1_15] += ps->shift[j] == 15;
  }
  for (int k = 0; k < 16; k++) {
    long long a = 0;
    long long v;
    for (int j = 31; j >= 0; j--) a += (long long)ps->w2[k][j] * h[j];
    v    = plain_rnd(a, ps->shift[32 + k]);
    z[k] = plain_limit(v, -128, 127);
    corners[NC_Z_LOW] += v < -128;
    corners[NC_Z_HIGH] += v > 127;
    corners[NC_S2_0] += ps->shift[32 + k] == 0;
    corners[NC_S2_15] += ps->shift[32 + k] == 15;
  }
}

static void plain_decode(const plain_set* ps, const int z[16], int e[64]) {
  long long sum[64] = {0};
  int       g[32];

  for (int j = 0; j < 32; j++) {
    long long a = 0;
    long long v;
    for (int k = 15; k >= 0; k--) a += (long long)ps->w2[k][j] * z[k];
    v    = plain_rnd(a, ps->shift[48 + j]);
    g[j] = plain_limit(v, 0, 255);
    corners[NC_G_ZERO] += v < 0;
    corners[NC_G_FULL] += v > 255;
    corners[NC_S3_0] += ps->shift[48 + j] == 0;
    corners[NC_S3_15] += ps->shift[48 + j] == 15;
  }
  for (int j = 0; j < 32; j++) {
    for (int p = 0; p < 64; p++) sum[p] += (long long)g[j] * ps->w1[j][p];
  }
  for (int p = 0; p < 64; p++) {
    long long v = plain_rnd(sum[p], ps->shift[80]);
    e[p] = plain_limit(v, -1024, 1023);
    corners[NC_E_LOW] += v < -1024;
    corners[NC_E_HIGH] += v > 1023;
  }
  corners[NC_T_0] += ps->shift[80] == 0;
  corners[NC_T_15] += ps->shift[80] == 15;
}

// ----------------------------------------------------------------------------
// Default set against release 1.0
// ----------------------------------------------------------------------------
static int compare_decoder_release(const pmi_weights* w, const int z[16]) {
  int e_model[64];
  int e_release[64];
  pmi_latent_error(z, w, e_model);
  release_residual(z, e_release);
  return memcmp(e_model, e_release, sizeof e_model) == 0;
}

typedef struct {
  long long blocks;
  long long positive_halves;
  long long negative_halves;
  long long rounded_away;        // negative halves where the latent differs
  long long saturated_low;
  long long saturated_high;
  long long hidden_clamped;      // |rnd(a, 9)| above 255
  long long hidden_clipped;      // unit k or 16 + k clipped at 0
  long long mismatches;
} release_counts;

static void compare_encoder_release(const pmi_weights* w, const int d[64], release_counts* rc) {
  int l[16];
  int bad = 0;

  pmi_latents(d, w, l);
  rc->blocks++;
  for (int k = 0; k < 16; k++) {
    long long a        = release_sum(d, k);
    long long r        = plain_rnd(a, 9);
    int       release  = plain_limit(r, -128, 127);
    int       half     = floor_div(a, 512) * 512 + 256 == a;
    int       expected = release;
    if (half && a < 0) {
      expected = plain_limit(r - 1, -128, 127);
      rc->negative_halves++;
      rc->rounded_away += expected != release;
    } else if (half) {
      rc->positive_halves++;
    }
    rc->saturated_low += r < -128;
    rc->saturated_high += r > 127;
    rc->hidden_clamped += r > 255 || plain_rnd(-a, 9) > 255;
    rc->hidden_clipped += r < 0 || plain_rnd(-a, 9) < 0;
    if (l[k] != expected && !bad) {
      bad = 1;
      printf("  latent %d is %d, release 1.0 %d, expected %d (sum %lld)\n", k, l[k], release,
             expected, a);
    }
  }
  rc->mismatches += bad;
}

static int search_half(int k, long long low, long long high, int d[64]) {
  for (int attempt = 0; attempt < 400000; attempt++) {
    long long target = low + (long long)(net_rand() % (uint32_t)(high - low + 1));
    double    alpha  = (double)target / 262144.0;
    long long a;
    for (int p = 0; p < 64; p++) {
      double v = alpha * table_d[k][p] + net_range(-3, 3);
      int    q = v < 0 ? -(int)(0.5 - v) : (int)(v + 0.5);
      d[p]     = plain_limit(q, -767, 767);
    }
    a = release_sum(d, k);
    if (floor_div(a, 512) * 512 + 256 == a && a >= low && a <= high) return 1;
  }
  return 0;
}

static void test_network_release(void) {
  pmi_weights     model_default;
  plain_set       spec_default;
  int             in_range = 1;
  int             z[16];
  int             d[64];
  long long       vectors = 0;
  long long       vector_mismatches = 0;
  release_counts  rc;
  long long       targets_missed = 0;

  build_table_d();
  for (int k = 0; k < 16; k++) {
    for (int p = 0; p < 64; p++) in_range &= table_d[k][p] >= -127 && table_d[k][p] <= 127;
  }
  check(in_range, "every entry of D lies in -127 to +127");

  // default set of the model against the specification's, through the bank words
  plain_default(&spec_default);
  check(spec_default.words[640] == 0x99999999u && spec_default.words[643] == 0x99999999u &&
            spec_default.words[644] == 0 && spec_default.words[649] == 0 &&
            spec_default.words[650] == 9 && spec_default.words[651] == 0 &&
            spec_default.words[652] == 0,
        "default shift words 0x9999_9999, 0 and 9, limits word 0");
  {
    uint32_t crc = 0xFFFFFFFFu;
    uint32_t bitwise = 0xFFFFFFFFu;
    for (int n = 0; n < PM_SET_WORDS; n++) {
      crc = pmi_crc_word(crc, spec_default.words[n]);
      for (int b = 0; b < 4; b++) bitwise = pm_crc32(bitwise, (spec_default.words[n] >> (8 * b)) & 0xFFu);
    }
    check(PM_SET_WORDS == 653 && PM_NORM_LIMITS_INDEX == 652, "a set is 653 words, limits at 652");
    check(~crc == 0x777778F5u && ~bitwise == 0x777778F5u,
          "CRC-32 of the 653 words of the default set 0x%08x (bitwise 0x%08x), specification 0x777778f5",
          ~crc, ~bitwise);
  }
  pm_init(1, 1);
  plain_load(&spec_default, 0x42);
  pmi_weights_default(&model_default);
  check(memcmp(pmi_weight_set(0x42), &model_default, sizeof model_default) == 0,
        "model default set equals the set built from D and loaded by bank index");
  check(memcmp(pmi_weight_set(0), &model_default, sizeof model_default) == 0,
        "set ID 0 holds the default set after pm_init");

  // decoder: single latents over the whole range, extremes in every position
  for (int k = 0; k < 16; k++) {
    for (int v = -128; v <= 127; v++) {
      memset(z, 0, sizeof z);
      z[k] = v;
      vectors++;
      vector_mismatches += !compare_decoder_release(&model_default, z);
    }
  }
  for (int pattern = 0; pattern < 4; pattern++) {
    for (int k = 0; k < 16; k++) z[k] = pattern == 0 ? -128 : pattern == 1 ? 127 :
                                        ((k ^ pattern) & 1) ? 127 : -128;
    vectors++;
    vector_mismatches += !compare_decoder_release(&model_default, z);
  }
  net_seed(2);
  for (int n = 0; n < 100000; n++) {
    for (int k = 0; k < 16; k++) z[k] = net_range(-128, 127);
    z[n % 16] = n & 16 ? 127 : -128;
    vectors++;
    vector_mismatches += !compare_decoder_release(&model_default, z);
  }
  printf("network H2: decoder, %lld latent vectors against release 1.0, %lld mismatches\n",
         vectors, vector_mismatches);
  check(vector_mismatches == 0, "default decoder equals release 1.0 on %lld of %lld vectors",
        vectors - vector_mismatches, vectors);

  // encoder: halves of latent 0 by the sum of the block, searched halves of
  // every latent near 0, near saturation and past the hidden clamp, random
  memset(&rc, 0, sizeof rc);
  for (int n = -132; n <= 131; n++) {
    int total = 8 * n + 4;
    for (int p = 0; p < 64; p++) d[p] = floor_div(total, 64) + (p < total - 64 * floor_div(total, 64));
    compare_encoder_release(&model_default, d, &rc);
  }
  net_seed(3);
  for (int k = 0; k < 16; k++) {
    static const long long bands[6][2] = {
      {256, 2048}, {-2048, -256}, {120 * 512, 136 * 512}, {-136 * 512, -120 * 512},
      {256 * 512, 300 * 512}, {-300 * 512, -256 * 512},
    };
    for (int b = 0; b < 6; b++) {
      if (search_half(k, bands[b][0], bands[b][1], d)) {
        compare_encoder_release(&model_default, d, &rc);
      } else {
        targets_missed++;
      }
    }
  }
  check(targets_missed == 0, "%lld searched exact halves not found", targets_missed);
  for (int n = 0; n < 200000; n++) {
    int spread = n % 3 == 0 ? 767 : n % 3 == 1 ? 40 : 4;
    for (int p = 0; p < 64; p++) d[p] = net_range(-spread, spread);
    compare_encoder_release(&model_default, d, &rc);
  }
  printf("network H2: encoder, %lld blocks: %lld positive halves, %lld negative halves "
         "(%lld rounded away from zero), %lld hidden clips at 0, %lld hidden clamps at 255, "
         "%lld sat low, %lld sat high, %lld mismatches\n", rc.blocks, rc.positive_halves,
         rc.negative_halves, rc.rounded_away, rc.hidden_clipped, rc.hidden_clamped,
         rc.saturated_low, rc.saturated_high, rc.mismatches);
  check(rc.mismatches == 0, "default encoder equals release 1.0 outside negative halves, %lld blocks differ",
        rc.mismatches);
  check(rc.positive_halves > 0 && rc.negative_halves > 0 && rc.rounded_away > 0 &&
            rc.hidden_clamped > 0 && rc.hidden_clipped > 0 && rc.saturated_low > 0 &&
            rc.saturated_high > 0,
        "every H2 encoder corner reached");
}

// ----------------------------------------------------------------------------
// Random sets against the plain implementation
// ----------------------------------------------------------------------------
static int random_shift(int n) {
  int r = net_range(0, 7);
  if (n == 0) return 0;
  if (n == 1) return 15;
  return r == 0 ? 0 : r == 1 ? 15 : net_range(6, 13);
}

static void random_set(plain_set* ps, int index, int set_id) {
  for (int j = 0; j < 32; j++) {
    for (int p = 0; p < 64; p++) ps->w1[j][p] = net_range(-128, 127);
  }
  for (int k = 0; k < 16; k++) {
    for (int j = 0; j < 32; j++) ps->w2[k][j] = net_range(-128, 127);
  }
  for (int q = 0; q < 80; q++) ps->shift[q] = random_shift(q % 11 == 0 ? index % 2 : 2);
  ps->shift[80] = index % 4 == 0 ? 0 : index % 4 == 1 ? 15 : net_range(8, 14);
  plain_pack(ps, set_id);
}

static void test_network_random(void) {
  plain_set set;
  long long blocks = 0;
  long long enc_bad = 0;
  long long dec_bad = 0;
  long long reached = 0;
  long long layout_bad = 0;

  memset(corners, 0, sizeof corners);
  pm_init(1, 1);
  for (int index = 0; index < 24; index++) {
    const pmi_weights* w;
    int                set_id = 100 + index;

    net_seed(1000 + (uint64_t)index);
    random_set(&set, index, set_id);
    plain_load(&set, set_id);
    w = pmi_weight_set(set_id);
    for (int j = 0; j < 32; j++) {
      for (int p = 0; p < 64; p++) layout_bad += w->w1[j][p] != set.w1[j][p];
      layout_bad += w->s1[j] != set.shift[j] || w->s3[j] != set.shift[48 + j];
    }
    for (int k = 0; k < 16; k++) {
      for (int j = 0; j < 32; j++) layout_bad += w->w2[k][j] != set.w2[k][j];
      layout_bad += w->s2[k] != set.shift[32 + k];
    }
    layout_bad += w->t != set.shift[80];

    for (int n = 0; n < 300; n++) {
      int d[64];
      int z_model[16];
      int z_plain[16];
      int e_model[64];
      int e_plain[64];
      int spread = n % 3 == 0 ? 767 : n % 3 == 1 ? 60 : 6;

      for (int p = 0; p < 64; p++) d[p] = net_range(-spread, spread);
      pmi_latents(d, w, z_model);
      plain_encode(&set, d, z_plain);
      enc_bad += memcmp(z_model, z_plain, sizeof z_model) != 0;

      // decoder on the encoder's latents and on independent ones
      for (int pass = 0; pass < 2; pass++) {
        if (pass == 1) {
          for (int k = 0; k < 16; k++) {
            int r      = net_range(0, 5);
            z_plain[k] = r == 0 ? -128 : r == 1 ? 127 : net_range(-128, 127);
          }
        }
        pmi_latent_error(z_plain, w, e_model);
        plain_decode(&set, z_plain, e_plain);
        dec_bad += memcmp(e_model, e_plain, sizeof e_model) != 0;
      }
      blocks++;
    }
  }

  printf("network random sets: 24 sets, %lld blocks, %lld encoder and %lld decoder mismatches\n",
         blocks, enc_bad, dec_bad);
  for (int c = 0; c < NC_COUNT; c++) {
    printf("  %-32s %lld\n", corner_names[c], corners[c]);
    reached += corners[c] > 0;
  }
  check(layout_bad == 0, "random sets read back from the bank words, %lld fields differ", layout_bad);
  check(enc_bad == 0, "encoder equals the plain implementation, %lld blocks differ", enc_bad);
  check(dec_bad == 0, "decoder equals the plain implementation, %lld vectors differ", dec_bad);
  check(reached == NC_COUNT, "%lld of %d network corners reached", reached, NC_COUNT);
}

// ----------------------------------------------------------------------------
// Round-trip harness
// ----------------------------------------------------------------------------
#define FAULT_NONE   0
#define FAULT_CRC    1
#define FAULT_SHORT  2
#define FAULT_LONG   3
#define FAULT_INDEX  4

typedef struct {
  uint32_t fn;
  uint64_t ts;
  int      width;
  int      height;
  uint8_t  fault[256];
  int      rows_sent;
  int      partial_beats;
  int      close;               // PMI_CLOSE_TRAILER, _HEADER, _TIMEOUT or _RESTART
  int      trailer_delta;
  int      extra_rows;
  int      stray_beats;         // beats before the header, out of frame
} feed_spec;

static pmi_enc   enc;
static uint16_t  current[PMI_PIXELS];
static uint64_t  test_rng = 1;
static int       kinds_returned[16];
static uint16_t* picture;          // hand-made containers, NULL for the workload

static int container(int y, int x) {
  return picture ? picture[y * PMI_PIC + x] : pm_wl_container(y, x);
}

static uint32_t rnd(void) {
  test_rng ^= test_rng << 13;
  test_rng ^= test_rng >> 7;
  test_rng ^= test_rng << 17;
  return (uint32_t)(test_rng >> 16);
}

static void beat(int kind, uint32_t d0, uint32_t d1, uint32_t d2, uint32_t d3) {
  svBitVecVal v[4];
  v[0] = d0;
  v[1] = d1;
  v[2] = d2;
  v[3] = d3;
  pm_in_beat(kind, v);
}

static void feed_row(const feed_spec* fs, int row, int beats, int fault) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int j = 0; j < beats; j++) {
    uint32_t d[4];
    for (int k = 0; k < 4; k++) {
      int x = 8 * j + 2 * k;
      int a = x < fs->width ? container(row, x) : 0x1234;
      int b = x + 1 < fs->width ? container(row, x + 1) : 0x4321;
      d[k]  = (uint32_t)a | ((uint32_t)b << 16);
      crc   = pmi_crc_word(crc, d[k]);
    }
    beat(PM_BEAT_DATA, d[0], d[1], d[2], d[3]);
  }
  if (fault == FAULT_CRC) crc ^= 0x00010000u;
  beat(PM_BEAT_ROW_END, (uint32_t)(fault == FAULT_INDEX ? row + 1 : row) & 0xFFu, ~crc,
       0xDEADBEEFu, 0);
}

// Sends one frame's beats and fills what the encoder must be told.
static void feed_frame(const feed_spec* fs, pmi_enc_frame* ef) {
  int wbeats = fs->width / 8;

  for (int k = 0; k < fs->stray_beats; k++) beat(k & 1 ? PM_BEAT_ROW_END : PM_BEAT_DATA, 1, 2, 3, 4);
  beat(PM_BEAT_HEADER, fs->fn, (uint32_t)fs->ts, (uint32_t)(fs->ts >> 32) & 0xFFFFu, 0x77777777u);

  memset(current, 0, sizeof current);
  memset(ef->present, 0, sizeof ef->present);
  memset(ef->bad_mask, 0, sizeof ef->bad_mask);
  for (int row = 0; row < fs->rows_sent; row++) {
    int fault = fs->fault[row];
    int beats = fault == FAULT_SHORT ? wbeats - 1 : fault == FAULT_LONG ? wbeats + 1 : wbeats;
    feed_row(fs, row, beats, fault);
    ef->present[row / 8] = 1;
    if (fault) {
      ef->bad_mask[row / 8] |= (uint8_t)(1u << (row % 8));
    } else {
      for (int x = 0; x < fs->width; x++) current[row * PMI_PIC + x] = (uint16_t)pm_compand(container(row, x));
    }
  }
  if (fs->rows_sent < fs->height && fs->partial_beats > 0) {
    int row = fs->rows_sent;
    for (int j = 0; j < fs->partial_beats; j++) beat(PM_BEAT_DATA, 5, 6, 7, 8);
    ef->present[row / 8] = 1;
  }
  for (int s = 0; s < fs->height / 8; s++) {
    if (!ef->present[s]) continue;
    for (int r = 0; r < 8; r++) {
      if (8 * s + r >= fs->rows_sent) ef->bad_mask[s] |= (uint8_t)(1u << r);
    }
  }
  for (int k = 0; k < fs->extra_rows; k++) feed_row(fs, fs->height + k, wbeats, FAULT_NONE);

  switch (fs->close) {
    case PMI_CLOSE_TRAILER: beat(PM_BEAT_TRAILER, fs->fn + (uint32_t)fs->trailer_delta, 0, 0, 0); break;
    case PMI_CLOSE_TIMEOUT: pm_in_timeout(); break;
    case PMI_CLOSE_RESTART: pm_in_restart(); break;
    default: break;
  }

  ef->frame_number = fs->fn;
  ef->timestamp    = fs->ts;
  ef->width        = fs->width;
  ef->height       = fs->height;
  ef->x            = current;
  ef->truncated    = fs->close == PMI_CLOSE_RESTART ? 0 : fs->rows_sent < fs->height;
}

static void note_return(int code) {
  if (code < 0 && code > -16) kinds_returned[-code] = 1;
}

static void send_word(uint32_t w) {
  note_return(pm_out_word(w));
}

// Packets with idle words between them. Optional faults on packet `target`
// counted from the start of the call.
#define PKT_DROP     1
#define PKT_BADCRC   2
#define PKT_INVCRC   3
#define PKT_FLIP     4
#define PKT_SILENT   5
#define PKT_DROP_HDR 6   // first packet holding a frame header after word 0

static int holds_frame_header(void) {
  int n = enc.nwords < PMI_PAYLOAD ? enc.nwords : PMI_PAYLOAD;
  for (int k = 1; k < n; k++) {
    if (enc.header_start[k] && (enc.words[k] >> 24) == PMI_TAG_FRAME) return 1;
  }
  return 0;
}

static int drain(int flush, int target, int fault) {
  uint32_t pkt[PMI_PACKET];
  int      count = 0;
  for (;;) {
    int idle     = rnd() % 4 == 0 ? (int)(rnd() % 40) : 0;
    int has_hdr  = holds_frame_header();
    if (!pmi_enc_packet(&enc, flush, pkt)) break;
    if (fault == PKT_DROP_HDR && has_hdr) {
      pm_out_dropped_packet();
      fault = 0;
      count++;
      continue;
    }
    for (int k = 0; k < idle; k++) send_word(PMI_IDLE);
    if (count == target) {
      if (fault == PKT_DROP) {
        pm_out_dropped_packet();
        count++;
        continue;
      }
      if (fault == PKT_SILENT) {
        count++;
        continue;
      }
      if (fault == PKT_BADCRC) pkt[PMI_PACKET - 1] ^= 0x100u;
      if (fault == PKT_INVCRC) pkt[PMI_PACKET - 1] = ~pkt[PMI_PACKET - 1];
      if (fault == PKT_FLIP) {
        uint32_t crc = 0xFFFFFFFFu;
        int      len = (int)(pkt[1] & 0xFFFFu);
        pkt[2 + len / 2] ^= 0x00400000u;
        for (int k = 0; k < PMI_PACKET - 1; k++) crc = pmi_crc_word(crc, pkt[k]);
        pkt[PMI_PACKET - 1] = ~crc;
      }
    }
    for (int k = 0; k < PMI_PACKET; k++) send_word(pkt[k]);
    count++;
  }
  return count;
}

static void snapshot(uint32_t fn, int width, int height, int corrupt) {
  for (int y = 0; y < height; y++) {
    for (int xb = 0; xb < width / 8; xb++) {
      svBitVecVal w[3] = {0, 0, 0};
      for (int c = 0; c < 8; c++) {
        uint32_t v   = enc.ref[y * PMI_PIC + 8 * xb + c];
        int      bit = 10 * c;
        if (corrupt && y == 3 && xb == 1 && c == 2) v ^= 1;
        w[bit / 32] |= v << (bit % 32);
        if (bit % 32 > 22) w[bit / 32 + 1] |= v >> (32 - bit % 32);
      }
      pm_chip_ref_word((int)fn, y, xb, w);
    }
  }
}

typedef struct {
  int      kind;
  int      seed;
  int      width;
  int      height;
  int      e;
  int      latent;
  int      set_id;
  int      random_levels;
  int      first_causes;
} run_config;

static void frame_defaults(pmi_enc_frame* ef, const run_config* rc) {
  memset(ef, 0, sizeof *ef);
  ef->e           = rc->e;
  ef->latent      = rc->latent;
  ef->set_id      = rc->set_id;
  ef->w           = pmi_weight_set(rc->set_id);
  ef->abort_slice = -1;
}

static void spec_defaults(feed_spec* fs, uint32_t fn, const run_config* rc) {
  memset(fs, 0, sizeof *fs);
  fs->fn        = fn;
  fs->ts        = 0x123400000000ull + 1000ull * fn;
  fs->width     = rc->width;
  fs->height    = rc->height;
  fs->rows_sent = rc->height;
  fs->close     = PMI_CLOSE_TRAILER;
}

// Clean run of `frames` frames, all packets delivered. Without input the
// model only decodes, and snapshots go in before or after the frame's decode.
static void clean_run(const char* name, const run_config* rc, int frames, int with_input) {
  pmi_enc_frame ef;
  feed_spec     fs;
  long long     v;

  pm_init(rc->latent, 1);
  pmi_enc_init(&enc);
  memset(kinds_returned, 0, sizeof kinds_returned);
  for (int i = 0; i < frames; i++) {
    uint32_t fn = 1000u + (uint32_t)i;
    pm_wl_frame(rc->kind, rc->seed, i, rc->width, rc->height);
    spec_defaults(&fs, fn, rc);
    frame_defaults(&ef, rc);
    if (with_input) {
      feed_frame(&fs, &ef);
    } else {
      for (int y = 0; y < rc->height; y++) {
        for (int x = 0; x < rc->width; x++) current[y * PMI_PIC + x] = (uint16_t)pm_compand(pm_wl_container(y, x));
      }
      for (int s = 0; s < rc->height / 8; s++) ef.present[s] = 1;
      ef.frame_number = fn;
      ef.width        = rc->width;
      ef.height       = rc->height;
      ef.x            = current;
    }
    ef.causes = i == 0 ? PMI_CAUSE_RESET : 0;
    for (int s = 0; s < rc->height / 8; s++) ef.level[s] = rc->random_levels ? (uint8_t)(rnd() % 4) : 0;
    pmi_enc_code_frame(&enc, &ef);
    if (with_input || i % 2) {
      snapshot(fn, rc->width, rc->height, 0);
      drain(rnd() % 3 == 0, -1, 0);
    } else {
      drain(1, -1, 0);
      snapshot(fn, rc->width, rc->height, 0);
    }
  }
  drain(1, -1, 0);
  check(pm_errors() == 0, "%s: %d model errors", name, pm_errors());
  if (pm_errors()) show_errors(5);
  check(pm_frames_decoded() == frames, "%s: %d of %d frames decoded", name, pm_frames_decoded(), frames);
  pm_stat(PM_STAT_SLICES_EXACT, &v);
  check(with_input ? v > 0 : v == 0, "%s: %lld slices compared bit for bit", name, v);
  pm_stat(PM_STAT_REF_PIXELS, &v);
  check(v == (long long)frames * rc->width * rc->height, "%s: %lld reference pixels compared", name, v);
  pm_stat(PM_STAT_UNKNOWN_PIXELS, &v);
  check(v == 0, "%s: %lld reference pixels unknown at the end", name, v);
  pmi_enc_free(&enc);
}

// ----------------------------------------------------------------------------
// Error scenarios, every one expected to pass the checker
// ----------------------------------------------------------------------------
static void error_run(void) {
  run_config    rc = {0, 7, 64, 64, 1, 1, 0, 0, 0};
  pmi_enc_frame ef;
  feed_spec     fs;
  uint32_t      fn = 50;
  long long     v;
  int           frame = 0;

  pm_init(1, 1);
  pmi_enc_init(&enc);
  memset(kinds_returned, 0, sizeof kinds_returned);

#define NEXT_FRAME()                                      \
  do {                                                    \
    pm_wl_frame(rc.kind, rc.seed, frame, rc.width, rc.height); \
    spec_defaults(&fs, fn, &rc);                          \
    frame_defaults(&ef, &rc);                             \
  } while (0)

  // 1 clean first frame after reset, stray beats before it
  NEXT_FRAME();
  fs.stray_beats = 3;
  feed_frame(&fs, &ef);
  ef.causes = PMI_CAUSE_RESET;
  pmi_enc_code_frame(&enc, &ef);
  snapshot(fn, rc.width, rc.height, 0);
  drain(1, -1, 0);
  fn++, frame++;

  // 2 bad rows of every kind, extra rows past the ROI, random levels
  NEXT_FRAME();
  fs.fault[3]  = FAULT_CRC;
  fs.fault[12] = FAULT_SHORT;
  fs.fault[13] = FAULT_LONG;
  fs.fault[40] = FAULT_INDEX;
  fs.extra_rows = 2;
  feed_frame(&fs, &ef);
  for (int s = 0; s < 8; s++) ef.level[s] = (uint8_t)(s % 4);
  pmi_enc_code_frame(&enc, &ef);
  snapshot(fn, rc.width, rc.height, 0);
  drain(0, -1, 0);
  fn++, frame++;

  // 3 truncated by the idle timeout inside slice 3, trailer mismatch later
  NEXT_FRAME();
  fs.rows_sent     = 27;
  fs.partial_beats = 3;
  fs.close         = PMI_CLOSE_TIMEOUT;
  feed_frame(&fs, &ef);
  pmi_enc_code_frame(&enc, &ef);
  snapshot(fn, rc.width, rc.height, 0);
  drain(0, -1, 0);
  fn++, frame++;

  // 4 trailer with the wrong frame number, rows missing at the end
  NEXT_FRAME();
  fs.rows_sent     = 60;
  fs.trailer_delta = 5;
  feed_frame(&fs, &ef);
  pmi_enc_code_frame(&enc, &ef);
  drain(0, -1, 0);
  fn++, frame++;

  // 5 frame-number gap, closed by the next header (output held until then)
  fn += 3;
  NEXT_FRAME();
  fs.rows_sent = 33;
  fs.close     = PMI_CLOSE_HEADER;
  feed_frame(&fs, &ef);
  ef.causes = PMI_CAUSE_GAP;
  pmi_enc_code_frame(&enc, &ef);
  fn++, frame++;

  // 5b closed inside slice 2 by a header that is held, so the partly
  // received slice is decoded before that header is accepted
  NEXT_FRAME();
  fs.rows_sent     = 21;
  fs.partial_beats = 2;
  fs.close         = PMI_CLOSE_HEADER;
  feed_frame(&fs, &ef);
  pm_in_header_held();
  pmi_enc_code_frame(&enc, &ef);
  drain(1, -1, 0);
  fn++, frame++;

  // 6 line-buffer and reference double errors; ROI change
  rc.width  = 48;
  rc.height = 40;
  NEXT_FRAME();
  feed_frame(&fs, &ef);
  drain(0, -1, 0);
  ef.causes = PMI_CAUSE_ROI;
  pm_note_lb_ded((int)fn, 2, 5, 3);
  pm_note_lb_ded((int)fn, 2, 6, 3);
  pm_note_lb_ded((int)fn, 4, 0, 0);
  ef.subst[2][3] = 0x60;
  ef.subst[4][0] = 0x01;
  pmi_enc_code_frame(&enc, &ef);
  snapshot(fn, rc.width, rc.height, 0);
  drain(1, -1, 0);
  fn++, frame++;

  NEXT_FRAME();
  feed_frame(&fs, &ef);
  pm_note_ref_ded(1, 2);
  ef.ref_ded[1][2] = 1;
  pmi_enc_code_frame(&enc, &ef);
  snapshot(fn, rc.width, rc.height, 0);
  drain(1, -1, 0);
  fn++, frame++;

  // 7 custom weight set and E = 2
  // a release 1.0 set carried over, finer shifts on the first eight latents
  {
    plain_set carried;
    plain_default(&carried);
    for (int k = 0; k < 8; k++) carried.shift[k] = carried.shift[16 + k] = 8;
    carried.shift[80] = 10;
    for (int k = 0; k < 16; k++) carried.shift[32 + k] = k < 8 ? 0 : 1;
    for (int k = 8; k < 16; k++) {
      carried.w2[k][k]      = 2;
      carried.w2[k][16 + k] = -2;
    }
    plain_pack(&carried, 9);
    plain_load(&carried, 9);
  }
  rc.set_id = 9;
  rc.e      = 2;
  for (int k = 0; k < 3; k++) {
    NEXT_FRAME();
    feed_frame(&fs, &ef);
    pmi_enc_code_frame(&enc, &ef);
    snapshot(fn, rc.width, rc.height, 0);
    drain(0, -1, 0);
    fn++, frame++;
  }
  drain(1, -1, 0);

  // 8 restart: frame A in flight and aborted in slice 2 block 3, frame B
  // open at the input and discarded, frame C first after restart
  NEXT_FRAME();
  feed_frame(&fs, &ef);
  ef.abort_slice = 2;
  ef.abort_block = 3;
  {
    static uint16_t held[PMI_PIXELS];
    pmi_enc_frame   hold = ef;
    memcpy(held, current, sizeof held);
    hold.x = held;
    fn++, frame++;
    NEXT_FRAME();
    fs.rows_sent = 12;
    fs.close     = PMI_CLOSE_RESTART;
    feed_frame(&fs, &ef);
    pmi_enc_code_frame(&enc, &hold);
  }
  drain(1, -1, 0);
  fn++, frame++;

  NEXT_FRAME();
  feed_frame(&fs, &ef);
  ef.causes = PMI_CAUSE_RESTART;
  pmi_enc_code_frame(&enc, &ef);
  snapshot(fn, rc.width, rc.height, 0);
  drain(1, -1, 0);
  fn++, frame++;

  // 9 restart with the open frame aborted between slices
  NEXT_FRAME();
  fs.rows_sent = 20;
  fs.close     = PMI_CLOSE_RESTART;
  feed_frame(&fs, &ef);
  ef.abort_slice = 1;
  ef.abort_block = 0;
  pmi_enc_code_frame(&enc, &ef);
  drain(1, -1, 0);
  fn++, frame++;
  NEXT_FRAME();
  feed_frame(&fs, &ef);
  ef.causes = PMI_CAUSE_RESTART;
  pmi_enc_code_frame(&enc, &ef);
  drain(1, -1, 0);
  fn++, frame++;

  // 10 lost packets: a dropped one and an inverted CRC, across larger frames
  rc.width  = 128;
  rc.height = 128;
  rc.kind   = 1;
  {
    int announced = 0;
    for (int k = 0; k < 6; k++) {
      NEXT_FRAME();
      feed_frame(&fs, &ef);
      ef.causes = k == 0 ? PMI_CAUSE_ROI : 0;
      pmi_enc_code_frame(&enc, &ef);
      snapshot(fn, rc.width, rc.height, 0);
      if (k == 1) {
        drain(0, 2, PKT_DROP);
      } else if (k == 3) {
        pm_note_ob_ded();
        announced = 1;
        drain(0, 1, PKT_INVCRC);
      } else {
        drain(0, -1, 0);
      }
      fn++, frame++;
    }
    drain(1, -1, 0);
    (void)announced;
  }
  // a frame header lost with its packet: provisional decode, then relearned
  // refresh row and owed rows
  for (int k = 0; k < 4; k++) {
    NEXT_FRAME();
    feed_frame(&fs, &ef);
    pmi_enc_code_frame(&enc, &ef);
    snapshot(fn, rc.width, rc.height, 0);
    drain(0, -1, k == 1 ? PKT_DROP_HDR : 0);
    fn++, frame++;
  }

  // coder FIFO double error: the row owes its refresh to the next frame
  NEXT_FRAME();
  feed_frame(&fs, &ef);
  pm_note_cf_ded((int)fn, 3, 4);
  ef.cf_ded[3][4] = 1;
  pmi_enc_code_frame(&enc, &ef);
  snapshot(fn, rc.width, rc.height, 0);
  drain(1, -1, 0);
  fn++, frame++;

  // the refresh period brings every row back
  rc.kind = 0;
  for (int k = 0; k < 18; k++) {
    NEXT_FRAME();
    feed_frame(&fs, &ef);
    pmi_enc_code_frame(&enc, &ef);
    snapshot(fn, rc.width, rc.height, 0);
    drain(k % 4 == 0, -1, 0);
    fn++, frame++;
  }
  drain(1, -1, 0);

  check(pm_errors() == 0, "error scenarios: %d model errors", pm_errors());
  if (pm_errors()) show_errors(10);
  pm_stat(PM_STAT_ABORTED, &v);
  check(v == 2, "error scenarios: %lld aborted frames, 2 sent", v);
  pm_stat(PM_STAT_TRUNCATED, &v);
  check(v == 4, "error scenarios: %lld truncated frames, 4 sent", v);
  pm_stat(PM_STAT_BLK_SUBST, &v);
  check(v == 2, "error scenarios: %lld substituted blocks, 2 planted", v);
  pm_stat(PM_STAT_SEQ_GAPS, &v);
  check(v == 2, "error scenarios: %lld sequence gaps, 2 dropped", v);
  pm_stat(PM_STAT_INVERTED_CRC, &v);
  check(v == 1, "error scenarios: %lld inverted CRCs, 1 planted", v);
  pm_stat(PM_STAT_FRAMES_SKIPPED, &v);
  check(v >= 1, "error scenarios: %lld input frames never decoded", v);
  pm_stat(PM_STAT_MISSING, &v);
  check(v > 0, "error scenarios: %lld missing slices", v);
  pm_stat(PM_STAT_UNKNOWN_PIXELS, &v);
  check(v == 0, "error scenarios: %lld pixels unknown after the refresh period", v);
  pm_stat(PM_STAT_NOT_COMPARABLE, &v);
  check(v >= 2, "error scenarios: %lld frames touched by lost packets", v);
  pmi_enc_free(&enc);
#undef NEXT_FRAME
}

// ----------------------------------------------------------------------------
// Faults the checker must find
// ----------------------------------------------------------------------------
typedef enum {
  BREAK_FLIP,
  BREAK_CRC,
  BREAK_SEQUENCE,
  BREAK_GARBAGE,
  BREAK_REFERENCE,
  BREAK_MASK,
  BREAK_PIXEL,
  BREAK_LATENT,
  BREAK_OWED,
  BREAK_CAUSE,
  BREAK_TRUNCATED,
  BREAK_CF_UNNOTED,
  BREAK_CF_NOT_OWED,
  BREAK_EARLY,
} break_kind;

static void broken_run(break_kind what, const char* name, int expect_code) {
  run_config    rc = {0, 3, 64, 64, 1, 1, 0, 0, 0};
  pmi_enc_frame ef;
  feed_spec     fs;

  pm_init(1, 1);
  pmi_enc_init(&enc);
  memset(kinds_returned, 0, sizeof kinds_returned);
  for (int i = 0; i < 4; i++) {
    uint32_t fn = 10u + (uint32_t)i;
    pm_wl_frame(rc.kind, rc.seed, i, rc.width, rc.height);
    spec_defaults(&fs, fn, &rc);
    frame_defaults(&ef, &rc);
    if (i == 2 && what == BREAK_MASK) fs.fault[9] = FAULT_CRC;
    if (i == 2 && what == BREAK_TRUNCATED) fs.rows_sent = 40;
    if (i == 2 && what == BREAK_EARLY) {
      fs.rows_sent     = 21;
      fs.partial_beats = 2;
      fs.close         = PMI_CLOSE_HEADER;
    }
    feed_frame(&fs, &ef);
    ef.causes = i == 0 ? PMI_CAUSE_RESET : 0;
    if (i == 2 && what == BREAK_MASK) ef.bad_mask[1] = 0;
    if (i == 2 && what == BREAK_PIXEL) current[20 * PMI_PIC + 17] ^= 0x40;
    if (i == 2 && what == BREAK_LATENT) ef.latent = 0;
    if (i == 2 && what == BREAK_OWED) enc.owed[5] = 1;
    if (i == 2 && what == BREAK_CAUSE) ef.causes = PMI_CAUSE_GAP;
    if (i == 2 && what == BREAK_TRUNCATED) ef.truncated = 0;
    if (i == 2 && (what == BREAK_CF_UNNOTED || what == BREAK_CF_NOT_OWED)) ef.cf_ded[2][3] = 1;
    if (i == 2 && what == BREAK_CF_NOT_OWED) pm_note_cf_ded((int)fn, 2, 3);
    pmi_enc_code_frame(&enc, &ef);
    if (i == 2 && what == BREAK_CF_NOT_OWED) enc.owed[2] = 0;
    snapshot(fn, rc.width, rc.height, i == 2 && what == BREAK_REFERENCE);
    if (i == 2 && what == BREAK_GARBAGE) send_word(0x12345678u);
    if (i == 2 && what == BREAK_FLIP) drain(1, 0, PKT_FLIP);
    else if (i == 2 && what == BREAK_CRC) drain(1, 0, PKT_BADCRC);
    else if (i == 2 && what == BREAK_SEQUENCE) drain(1, 0, PKT_SILENT);
    else drain(1, -1, 0);
  }
  check(pm_errors() > 0, "%s: found (%d errors)", name, pm_errors());
  if (expect_code) {
    int found = 0;
    for (int k = 0; k < 16; k++) found |= kinds_returned[k] && -k == expect_code;
    check(found, "%s: pm_out_word returned code %d", name, expect_code);
  }
  pmi_enc_free(&enc);
}

// ----------------------------------------------------------------------------
// Aborted frames closed at the input
// ----------------------------------------------------------------------------
// Frame 12 stops after row 39 and is closed by the given event, then a
// restart aborts it in slice 4, and frame 13 is the first after the restart.
// Closed by a trailer or the idle timeout its aborted end word must keep the
// truncated bit. Cut by the restart while open, it must not carry it.
static void abort_closed_run(const char* name, int close, int sent_truncated, int expect_code) {
  run_config    rc = {0, 3, 64, 64, 1, 1, 0, 0, 0};
  pmi_enc_frame ef;
  feed_spec     fs;

  pm_init(1, 1);
  pmi_enc_init(&enc);
  memset(kinds_returned, 0, sizeof kinds_returned);
  for (int i = 0; i < 4; i++) {
    uint32_t fn = 10u + (uint32_t)i;
    pm_wl_frame(rc.kind, rc.seed, i, rc.width, rc.height);
    spec_defaults(&fs, fn, &rc);
    frame_defaults(&ef, &rc);
    if (i == 2) {
      fs.rows_sent = 40;
      fs.close     = close;
    }
    feed_frame(&fs, &ef);
    ef.causes = i == 0 ? PMI_CAUSE_RESET : i == 3 ? PMI_CAUSE_RESTART : 0;
    if (i == 2) {
      if (close != PMI_CLOSE_RESTART) pm_in_restart();
      ef.abort_slice = 4;
      ef.abort_block = 3;
      ef.truncated   = sent_truncated;
    }
    pmi_enc_code_frame(&enc, &ef);
    drain(1, -1, 0);
  }
  if (expect_code) {
    int found = 0;
    for (int k = 0; k < 16; k++) found |= kinds_returned[k] && -k == expect_code;
    check(pm_errors() > 0 && found, "%s: found with code %d (%d errors)", name, expect_code,
          pm_errors());
  } else {
    check(pm_errors() == 0, "%s: clean (%d errors%s%s)", name, pm_errors(),
          pm_errors() ? ", first: " : "", pm_error_text(0));
  }
  pmi_enc_free(&enc);
}

// Frame 12 stops in row 37 after two data beats and is closed by a header
// that is held, and a restart aborts it after its partly received slice 4,
// which was issued before the restart. The slice must be taken as present
// with rows 37 to 39 missing, and the truncated bit is free.
static void abort_held_run(const char* name, int sent_truncated) {
  run_config    rc = {0, 3, 64, 64, 1, 1, 0, 0, 0};
  pmi_enc_frame ef;
  feed_spec     fs;

  pm_init(1, 1);
  pmi_enc_init(&enc);
  for (int i = 0; i < 4; i++) {
    uint32_t fn = 10u + (uint32_t)i;
    pm_wl_frame(rc.kind, rc.seed, i, rc.width, rc.height);
    spec_defaults(&fs, fn, &rc);
    frame_defaults(&ef, &rc);
    if (i == 2) {
      fs.rows_sent     = 37;
      fs.partial_beats = 2;
      fs.close         = PMI_CLOSE_HEADER;
    }
    feed_frame(&fs, &ef);
    ef.causes = i == 0 ? PMI_CAUSE_RESET : i == 3 ? PMI_CAUSE_RESTART : 0;
    if (i == 2) {
      pm_in_header_held();
      pm_in_restart();
      ef.abort_slice = 5;
      ef.abort_block = 0;
      ef.truncated   = sent_truncated;
    }
    pmi_enc_code_frame(&enc, &ef);
    drain(1, -1, 0);
  }
  check(pm_errors() == 0, "%s: clean (%d errors%s%s)", name, pm_errors(), pm_errors() ? ", first: " : "",
        pm_error_text(0));
  pmi_enc_free(&enc);
}

// ----------------------------------------------------------------------------
// Input-side counts
// ----------------------------------------------------------------------------
static void in_beats(int kind, int count) {
  for (int k = 0; k < count; k++) beat(kind, (uint32_t)k, 0, 0, 0);
}

static void in_rows(int first, int count, int beats) {
  for (int row = first; row < first + count; row++) {
    in_beats(PM_BEAT_DATA, beats);
    beat(PM_BEAT_ROW_END, (uint32_t)row, 0, 0, 0);
  }
}

static void check_in_stat(int which, long long expected, const char* what) {
  long long value = -1;
  pm_stat(which, &value);
  check(value == expected, "input counts: %s %lld, expected %lld", what, value, expected);
}

// Frames at 32 x 64 and 32 x 8, each counted where the input closes it: by
// a trailer, a held header with a restart behind it, and the idle timeout.
// A frame cut by a restart while open is not truncated.
static void input_counts_run(void) {
  pm_init(1, 1);
  pm_in_roi(32, 64);

  // 100 whole
  beat(PM_BEAT_HEADER, 100, 0, 0, 0);
  in_rows(0, 64, 4);
  beat(PM_BEAT_TRAILER, 100, 0, 0, 0);

  // 101: 20 rows and 2 beats of row 20, trailer with a wrong number
  beat(PM_BEAT_HEADER, 101, 0, 0, 0);
  in_rows(0, 20, 4);
  in_beats(PM_BEAT_DATA, 2);
  beat(PM_BEAT_TRAILER, 107, 0, 0, 0);

  // 103 after a gap: 8 rows, closed by a held header, then a restart
  beat(PM_BEAT_HEADER, 103, 0, 0, 0);
  in_rows(0, 8, 4);
  pm_in_header_held();
  pm_in_restart();

  // 200, first after the restart: open at the next restart
  beat(PM_BEAT_HEADER, 200, 0, 0, 0);
  in_rows(0, 17, 4);
  pm_in_restart();
  beat(PM_BEAT_TRAILER, 200, 0, 0, 0);

  // 201: 3 rows and a long row 3, closed by the idle timeout
  beat(PM_BEAT_HEADER, 201, 0, 0, 0);
  in_rows(0, 3, 4);
  in_rows(3, 1, 5);
  pm_in_timeout();

  // 202 at 32 x 8 with one row past the ROI
  pm_in_roi(32, 8);
  beat(PM_BEAT_HEADER, 202, 0, 0, 0);
  in_rows(0, 9, 4);
  beat(PM_BEAT_TRAILER, 202, 0, 0, 0);

  check_in_stat(PM_STAT_FRAMES_IN, 6, "headers");
  check_in_stat(PM_STAT_IN_TRUNCATED, 3, "truncated frames");
  check_in_stat(PM_STAT_IN_MISSING_ROWS, 8, "missing rows");
  check_in_stat(PM_STAT_IN_GAPS, 1, "frame-number gaps");
  check_in_stat(PM_STAT_IN_TRAILER_MISMATCHES, 1, "trailer mismatches");
  check_in_stat(PM_STAT_IN_DROPPED_BEATS, 7, "dropped beats");
}

// ----------------------------------------------------------------------------
// LATENT veto notes
// ----------------------------------------------------------------------------
#define VETO_FRAME 2

// First block that the model codes LATENT in frame VETO_FRAME of the run
static int find_latent_block(const run_config* rc, int* slice, int* bcol) {
  pmi_enc_frame ef;
  int           found = 0;

  pmi_enc_init(&enc);
  for (int i = 0; i <= VETO_FRAME; i++) {
    pm_wl_frame(rc->kind, rc->seed, i, rc->width, rc->height);
    frame_defaults(&ef, rc);
    for (int y = 0; y < rc->height; y++) {
      for (int x = 0; x < rc->width; x++) current[y * PMI_PIC + x] = (uint16_t)pm_compand(pm_wl_container(y, x));
    }
    for (int s = 0; s < rc->height / 8; s++) ef.present[s] = 1;
    ef.frame_number = 10u + (uint32_t)i;
    ef.width        = rc->width;
    ef.height       = rc->height;
    ef.x            = current;
    ef.causes       = i == 0 ? PMI_CAUSE_RESET : 0;
    pmi_enc_code_frame(&enc, &ef);
  }
  for (int s = 0; s < rc->height / 8 && !found; s++) {
    for (int c = 0; c < rc->width / 8 && !found; c++) {
      if (enc.last_mode[s][c] != PM_MODE_LATENT) continue;
      *slice = s;
      *bcol  = c;
      found  = 1;
    }
  }
  pmi_enc_free(&enc);
  return found;
}

// note: the block is announced to the model; veto: the encoder leaves
// LATENT out for it; slice_offset moves the note off the block.
static void veto_run(const char* name, int note, int veto, int slice_offset, int expect_code) {
  run_config    rc = {0, 3, 64, 64, 1, 1, 0, 0, 0};
  pmi_enc_frame ef;
  feed_spec     fs;
  int           slice = 0;
  int           bcol  = 0;
  long long     met;
  long long     decisive;

  if (!find_latent_block(&rc, &slice, &bcol)) {
    check(0, "%s: no LATENT block in frame %d of the run", name, VETO_FRAME);
    return;
  }
  pm_init(1, 1);
  pmi_enc_init(&enc);
  memset(kinds_returned, 0, sizeof kinds_returned);
  for (int i = 0; i < 4; i++) {
    uint32_t fn = 10u + (uint32_t)i;
    pm_wl_frame(rc.kind, rc.seed, i, rc.width, rc.height);
    spec_defaults(&fs, fn, &rc);
    frame_defaults(&ef, &rc);
    feed_frame(&fs, &ef);
    ef.causes = i == 0 ? PMI_CAUSE_RESET : 0;
    if (i == VETO_FRAME && note) pm_note_latent_veto((int)fn, slice + slice_offset, bcol);
    if (i == VETO_FRAME && veto) ef.latent_veto[slice][bcol] = 1;
    pmi_enc_code_frame(&enc, &ef);
    if (i == VETO_FRAME) {
      int latent = enc.last_mode[slice][bcol] == PM_MODE_LATENT;
      check(veto ? !latent : latent, "%s: block (%d, %d) coded in mode %d", name, slice, bcol,
            enc.last_mode[slice][bcol]);
    }
    snapshot(fn, rc.width, rc.height, 0);
    drain(1, -1, 0);
  }
  pm_stat(PM_STAT_VETOES_MET, &met);
  pm_stat(PM_STAT_VETOES_DECISIVE, &decisive);
  if (expect_code == 0) {
    check(pm_errors() == 0, "%s: %d model errors", name, pm_errors());
    if (pm_errors()) show_errors(5);
    check(met == 1 && decisive == 1, "%s: %lld notes met, %lld decisive, 1 of each planted", name,
          met, decisive);
  } else {
    int found = 0;
    for (int k = 0; k < 16; k++) found |= kinds_returned[k] && -k == expect_code;
    check(pm_errors() > 0, "%s: found (%d errors)", name, pm_errors());
    check(found, "%s: pm_out_word returned code %d", name, expect_code);
  }
  pmi_enc_free(&enc);
}

// ----------------------------------------------------------------------------
// Latent-norm flag
// ----------------------------------------------------------------------------
// With the default weights a block whose pixels all move by v has the sum
// 64 x 64 x v in unit 0 (or unit 16), so z0 = 8v, every other latent is 0
// (rows 1 to 15 of D sum to 0) and the norm is 8 |v| until z0 saturates at
// +127 or -128. At E = 0 every reconstruction is exact, so the reference of
// each frame is the previous picture and the norms below follow by hand.
static void test_norm_vectors(void) {
  int l[16];
  int d[64];
  int ok = 1;
  pmi_weights w;

  for (int k = 0; k < 16; k++) l[k] = -128;
  check(pmi_latent_norm(l) == 2048, "norm of 16 latents at -128 is 2048, got %d", pmi_latent_norm(l));
  for (int k = 0; k < 16; k++) l[k] = 127;
  check(pmi_latent_norm(l) == 2032, "norm of 16 latents at +127 is 2032, got %d", pmi_latent_norm(l));
  for (int k = 0; k < 16; k++) l[k] = k % 2 ? -k : k;
  check(pmi_latent_norm(l) == 120, "norm of 0, -1, 2, ..., -15 is 120, got %d", pmi_latent_norm(l));

  pmi_weights_default(&w);
  for (int v = -20; v <= 20; v++) {
    int expect = 8 * (v < 0 ? -v : v);
    uint16_t x[64];
    uint16_t ref[64];
    if (expect > 127 && v > 0) expect = 127;
    if (expect > 128) expect = 128;
    for (int i = 0; i < 64; i++) {
      x[i]   = (uint16_t)(300 + v + (i % 5));
      ref[i] = (uint16_t)(300 + (i % 5));
    }
    if (pmi_block_norm(x, ref, &w) != expect) {
      if (ok) printf("  flat move %d: norm %d, expected %d\n", v, pmi_block_norm(x, ref, &w), expect);
      ok = 0;
    }
  }
  check(ok, "norm of flat moves -20 to +20 is 8 |v|, saturated at 127 and 128");
  for (int i = 0; i < 64; i++) d[i] = -767;
  pmi_latents(d, &w, l);
  check(pmi_latent_norm(l) == 128 && l[0] == -128, "a block at -767 has z0 -128 and norm 128");

  // limits word of a set
  pmi_weights_word(&w, 652, 0xFFFFFFFFu);
  check(w.norm_block_limit == 4095 && w.norm_frame_limit == 2047, "limits word fields 11:0 and 26:16");
  pmi_weights_word(&w, 652, 0x000300C8u);
  check(w.norm_block_limit == 200 && w.norm_frame_limit == 3, "limits word 0x000300C8 is 200 and 3");
}

static uint16_t hand[PMI_PIXELS];
static int      norm_headers;      // frame headers decoded since pm_init

typedef struct {
  int      set_id;
  int      causes;
  int      v[8];                   // flat move of each block, slice by slice
  int      bad_rows[2];            // rows with a CRC fault, 0 for none
  int      rows_sent;              // 0 for every row, -1 for none
  int      close;
  int      ref_ded;                // block + 1 with a planted reference error
  int      bank_error;             // every block refused by its bank, 1 also notes it
  int      veto;                   // slice + 1 whose blocks take a slice parity error
  int      subst;                  // block + 1 whose line 5 is zero-filled
  uint32_t flip;                   // end-word bits flipped on the link
  int      bits;                   // expected bits 19:18 of the end word
  int      measured;
  int      flag;
  int      count;
  int      sum;
} norm_case;

static void limits_set(int set_id, int block_limit, int frame_limit) {
  static plain_set ps;
  build_table_d();
  plain_default(&ps);
  ps.block_limit = block_limit;
  ps.frame_limit = frame_limit;
  plain_pack(&ps, set_id);
  plain_load(&ps, set_id);
}

static void norm_start(int latent) {
  pm_init(latent, 1);
  pmi_enc_init(&enc);
  memset(kinds_returned, 0, sizeof kinds_returned);
  norm_headers = 0;
  picture      = hand;
  for (int i = 0; i < PMI_PIXELS; i++) hand[i] = 100;
}

static void norm_finish(void) {
  pmi_enc_free(&enc);
  picture = NULL;
}

static void hand_move(const int* v, int width, int height) {
  for (int s = 0; s < height / 8; s++) {
    for (int c = 0; c < width / 8; c++) {
      for (int r = 0; r < 8; r++) {
        for (int k = 0; k < 8; k++) hand[(8 * s + r) * PMI_PIC + 8 * c + k] += v[s * (width / 8) + c];
      }
    }
  }
}

static void norm_code(int width, int height, uint32_t fn, const norm_case* nc, int latent,
                      pmi_enc_frame* ef, feed_spec* fs) {
  run_config rc = {0, 0, width, height, 0, latent, nc->set_id, 0, 0};

  hand_move(nc->v, width, height);
  spec_defaults(fs, fn, &rc);
  frame_defaults(ef, &rc);
  if (nc->rows_sent) fs->rows_sent = nc->rows_sent < 0 ? 0 : nc->rows_sent;
  if (nc->close) fs->close = nc->close;
  for (int k = 0; k < 2; k++) {
    if (nc->bad_rows[k]) fs->fault[nc->bad_rows[k]] = FAULT_CRC;
  }
  feed_frame(fs, ef);
  ef->causes = nc->causes;
  if (nc->ref_ded) {
    int b = nc->ref_ded - 1;
    pm_note_ref_ded(b / (width / 8), b % (width / 8));
    ef->ref_ded[b / (width / 8)][b % (width / 8)] = 1;
  }
  if (nc->bank_error == 1) pm_note_weight_upset(nc->set_id, (int)fn);
  if (nc->bank_error) memset(ef->bank_error, 1, sizeof ef->bank_error);
  for (int c = 0; nc->veto && c < width / 8; c++) {
    pm_note_latent_veto((int)fn, nc->veto - 1, c);
    ef->latent_veto[nc->veto - 1][c] = 1;
  }
  if (nc->subst) {
    int b = nc->subst - 1;
    pm_note_lb_ded((int)fn, b / (width / 8), 5, b % (width / 8));
    ef->subst[b / (width / 8)][b % (width / 8)] = 1u << 5;
  }
}

static void norm_send(const char* name, int width, int height, uint32_t fn, const norm_case* nc,
                      int latent) {
  pmi_enc_frame ef;
  feed_spec     fs;
  int           measured = -9, flag = -9, count = -9, sum = -9;
  int           again[4] = {-9, -9, -9, -9};
  int           found;
  uint32_t      end;

  norm_code(width, height, fn, nc, latent, &ef, &fs);
  pmi_enc_code_frame(&enc, &ef);
  enc.words[enc.nwords - 1] ^= nc->flip;
  end = enc.words[enc.nwords - 1];
  snapshot(fn, width, height, 0);
  drain(1, -1, 0);
  norm_headers++;
  if (nc->flip) return;

  check((int)((end >> 18) & 3) == nc->bits, "%s: end word 0x%08x, bits 19:18 expected %d%d", name,
        end, nc->bits >> 1, nc->bits & 1);
  found = pm_frame_norm(norm_headers - 1, &measured, &flag, &count, &sum);
  check(found == 0 && measured == nc->measured && flag == nc->flag && count == nc->count &&
            sum == nc->sum,
        "%s: model measured %d flag %d C %d S %d, expected %d %d %d %d", name, measured, flag, count,
        sum, nc->measured, nc->flag, nc->count, nc->sum);
  found = pm_frame_norm_by_number(fn, &again[0], &again[1], &again[2], &again[3]);
  check(found == 0 && again[0] == measured && again[1] == flag && again[2] == count &&
            again[3] == sum,
        "%s: lookup by frame number %u", name, fn);
}

static long long stat_value(int which) {
  long long v = -1;
  pm_stat(which, &v);
  return v;
}

static void norm_errors(const char* name) {
  check(pm_errors() == 0, "%s: %d model errors", name, pm_errors());
  if (pm_errors()) show_errors(5);
}

// Limits, counts at and around NORM_FRAME_LIMIT, saturation, exclusions
// by bad rows, frames with nothing measured
static void norm_run_limits(void) {
  // set, causes, moves, bad rows, rows sent, close, planted reference error,
  // bank in error, slice parity, substituted, flip; expected bits 19:18,
  // measured, flag, C and S
  static const norm_case cases[] = {
    {5, PMI_CAUSE_RESET, {0, 0, 0, 0, 0, 0, 0, 0},     {0, 0}, 0,  0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0},
    {5, 0,               {6, 6, 6, 0, 0, 0, 0, 0},     {0, 0}, 0,  0, 0, 0, 0, 0, 0, 1, 1, 1, 3, 144},
    {5, 0,               {-6, -6, 0, 0, 0, 0, 0, 0},   {0, 0}, 0,  0, 0, 0, 0, 0, 0, 0, 1, 0, 2, 96},
    {6, 0,               {6, 6, 6, 6, 6, 0, 0, 0},     {0, 0}, 0,  0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 240},
    {7, 0,               {6, 6, 6, 6, 6, 6, 6, 6},     {0, 0}, 0,  0, 0, 0, 0, 0, 0, 2, 0, 0, 8, 384},
    {5, 0,               {16, -16, 15, 1, 0, 0, 0, 0}, {0, 0}, 0,  0, 0, 0, 0, 0, 0, 1, 1, 1, 3, 383},
    {5, 0,               {0, 0, 0, 0, 6, 6, 6, 6},     {3, 0}, 0,  0, 0, 0, 0, 0, 0, 1, 1, 1, 4, 192},
    {5, 0,               {6, 6, 6, 6, 6, 6, 6, 6},     {2, 9}, 0,  0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0},
    {5, 0,               {0, 0, 0, 0, 0, 0, 0, 0},     {0, 0}, -1, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0},
  };

  static const char* names[] = {
    "norm: first frame after reset",      "norm: C at NORM_FRAME_LIMIT",
    "norm: C at NORM_FRAME_LIMIT - 1",    "norm: n at NORM_BLOCK_LIMIT",
    "norm: NORM_FRAME_LIMIT 0",           "norm: saturated latents",
    "norm: slice with a bad row",         "norm: every slice with a bad row",
    "norm: every slice missing",
  };
  int blocks   = -9;
  int largest  = -9;
  int smallest = -9;

  norm_start(1);
  limits_set(5, 47, 3);
  limits_set(6, 48, 3);
  limits_set(7, 47, 0);
  for (int k = 0; k < 9; k++) norm_send(names[k], 32, 16, 300u + (uint32_t)k, &cases[k], 1);
  norm_errors("norm: limits");
  check(pm_norm_block_stats(5, &blocks, &largest, &smallest) == 0 && blocks == 8 && largest == 128 &&
            smallest == 0,
        "norm: saturated latents, %d blocks, norms %d to %d, expected 8 blocks, 0 to 128", blocks,
        smallest, largest);
  check(pm_norm_block_stats(0, &blocks, &largest, &smallest) == 0 && blocks == 0 && largest == -1 &&
            smallest == -1,
        "norm: first frame, %d blocks, norms %d to %d", blocks, smallest, largest);
  check(pm_norm_block_stats(9, &blocks, &largest, &smallest) == -1, "norm: no tenth frame header");
  check(stat_value(PM_STAT_NORM_FLAGGED) == 3 && stat_value(PM_STAT_NORM_UNMEASURED) == 4 &&
            stat_value(PM_STAT_NORM_MEASURED_BLOCKS) == 44,
        "norm: %lld flagged, %lld not measured, %lld blocks measured, expected 3, 4 and 44",
        stat_value(PM_STAT_NORM_FLAGGED), stat_value(PM_STAT_NORM_UNMEASURED),
        stat_value(PM_STAT_NORM_MEASURED_BLOCKS));
  norm_finish();
}

// A frame truncated after its first slice leaves the second row fresh, so
// the next frame measures only the first, and an ROI change is not measured.
static void norm_run_fresh(void) {
  static const norm_case first   = {8, PMI_CAUSE_RESET, {0}, {0, 0}, 8, PMI_CLOSE_TIMEOUT, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case partial = {8, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 4, 192};
  static const norm_case full    = {8, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 8, 384};
  static const norm_case roi     = {8, PMI_CAUSE_ROI, {6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case small   = {8, 0, {6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 4, 192};
  static const norm_case subst   = {8, 0, {6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 3, 0, 0, 1, 0, 3, 144};

  norm_start(1);
  limits_set(8, 47, 5);
  norm_send("norm: first frame cut after slice 0", 32, 16, 400, &first, 1);
  norm_send("norm: row 1 still fresh", 32, 16, 401, &partial, 1);
  norm_send("norm: row 1 refreshed", 32, 16, 402, &full, 1);
  norm_send("norm: ROI change", 32, 8, 403, &roi, 1);
  norm_send("norm: after the ROI change", 32, 8, 404, &small, 1);
  norm_send("norm: substituted block", 32, 8, 405, &subst, 1);
  norm_errors("norm: fresh rows");
  norm_finish();
}

// Blocks the model cannot place: the filler of an aborted frame, a planted
// reference error, a weight bank in error
static void norm_run_unknown(void) {
  static const norm_case reset  = {9, PMI_CAUSE_RESET, {0}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case after  = {9, PMI_CAUSE_RESTART, {0}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case again  = {9, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 8, 384};
  static const norm_case ded    = {10, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 5, 0, 0, 0, 0, 1, 1, 1, 7, 336};
  static const norm_case bank   = {10, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 1, 2, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case later  = {10, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 2, 1, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case healed = {10, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 8, 384};
  static const norm_case ambiguous = {10, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 1, 0, 0, 0, 2, -1, -1, -1, -1};
  static const norm_case moved  = {9, 0, {6, 6, 0, 0, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  pmi_enc_frame  aborted;
  pmi_enc_frame  discarded;
  feed_spec      fs;
  int            m = -9, f = -9, c = -9, s = -9;
  int            found;
  static uint16_t held[PMI_PIXELS];

  norm_start(1);
  limits_set(9, 47, 2);
  limits_set(10, 47, 2);
  norm_send("norm: reset", 32, 16, 500, &reset, 1);

  // aborted in slice 0 after two blocks, the next frame discarded. The
  // filler SKIP blocks 2 and 3 still match the decision, so only the end
  // word tells that they were not measured.
  norm_code(32, 16, 501, &moved, 1, &aborted, &fs);
  aborted.abort_slice = 0;
  aborted.abort_block = 2;
  memcpy(held, current, sizeof held);
  aborted.x = held;
  {
    norm_case cut = moved;
    memset(cut.v, 0, sizeof cut.v);
    cut.rows_sent = 12;
    cut.close     = PMI_CLOSE_RESTART;
    norm_code(32, 16, 502, &cut, 1, &discarded, &fs);
  }
  pmi_enc_code_frame(&enc, &aborted);
  check(enc.norm_bits == PMI_NORM_FLAG && enc.norm_count == 2, "norm: aborted frame coded with C %d",
        enc.norm_count);
  drain(1, -1, 0);
  norm_headers++;
  found = pm_frame_norm(norm_headers - 1, &m, &f, &c, &s);
  check(found == 0 && m == 1 && f == 1 && c == 2 && s == -1,
        "norm: aborted frame, model measured %d flag %d C %d S %d, expected 1 1 2 -1", m, f, c, s);
  norm_send("norm: first after restart", 32, 16, 503, &after, 1);
  norm_send("norm: after restart", 32, 16, 504, &again, 1);

  // reference error planted in block (1, 0) outside the refresh row, then a
  // bank in error for two frames until the set is loaded again. Slice parity
  // errors leave out the forced refresh row, so both frames measure nothing
  // for certain. A third bank error keeps its refresh row, which may be
  // measured or not.
  norm_send("norm: uncorrectable reference", 32, 16, 505, &ded, 1);
  norm_send("norm: bank in error", 32, 16, 506, &bank, 1);
  norm_send("norm: bank still in error", 32, 16, 507, &later, 1);
  limits_set(10, 47, 2);
  norm_send("norm: bank rewritten", 32, 16, 508, &healed, 1);
  norm_send("norm: bank in error, refresh row kept", 32, 16, 509, &ambiguous, 1);
  norm_errors("norm: blocks the model cannot place");
  norm_finish();
}

// A packet lost in the middle of a frame hides blocks, so the model accepts
// either flag for a frame whose C is at NORM_FRAME_LIMIT.
static void norm_run_loss(void) {
  run_config    rc = {0, 0, 256, 256, 0, 1, 14, 0, 0};
  pmi_enc_frame ef;
  feed_spec     fs;
  int           m = -9, f = -9, c = -9, s = -9;
  int           found;

  norm_start(1);
  limits_set(14, 47, 1024);
  for (int i = 0; i < 2; i++) {
    if (i == 1) {
      for (int k = 0; k < PMI_PIXELS; k++) hand[k] += 6;
    }
    spec_defaults(&fs, 800u + (uint32_t)i, &rc);
    frame_defaults(&ef, &rc);
    feed_frame(&fs, &ef);
    ef.causes = i == 0 ? PMI_CAUSE_RESET : 0;
    pmi_enc_code_frame(&enc, &ef);
    if (i == 1) {
      check(enc.norm_bits == PMI_NORM_FLAG && enc.norm_count == 1024, "norm: loss, frame coded with C %d",
            enc.norm_count);
      drain(1, 2, PKT_DROP);
    } else {
      drain(1, -1, 0);
    }
  }
  norm_errors("norm: packet lost");
  found = pm_frame_norm(1, &m, &f, &c, &s);
  check(found == 0 && m == 1 && f == -1 && c == -1 && s == -1,
        "norm: packet lost, model measured %d flag %d C %d S %d, expected 1 -1 -1 -1", m, f, c, s);
  check(stat_value(PM_STAT_SEQ_GAPS) == 1, "norm: packet lost, %lld sequence gaps",
        stat_value(PM_STAT_SEQ_GAPS));
  norm_finish();
}

// LATENT=0 builds measure nothing, whatever their limits word holds
static void norm_run_lite(void) {
  static const norm_case reset = {11, PMI_CAUSE_RESET, {0}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case moved = {11, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0};

  norm_start(0);
  limits_set(11, 47, 1);
  norm_send("norm: LATENT=0 reset", 32, 16, 600, &reset, 0);
  norm_send("norm: LATENT=0", 32, 16, 601, &moved, 0);
  norm_errors("norm: LATENT=0");
  norm_finish();
}

// Wrong bits 19:18 must be found
static void norm_broken(const char* name, int set_id, int index, uint32_t flip) {
  static const norm_case reset = {12, PMI_CAUSE_RESET, {0}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0};
  static const norm_case list[3] = {
    {12, 0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 8, 384},
    {12, 0, {0, 0, 0, 0, 0, 0, 0, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 1, 48},
    {0,  0, {6, 6, 6, 6, 6, 6, 6, 6}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 8, 384},
  };
  norm_case nc = list[index];
  int       found = 0;

  norm_start(1);
  limits_set(12, 47, 2);
  nc.set_id = set_id;
  nc.flip   = flip;
  norm_send(name, 32, 16, 700, &reset, 1);
  norm_send(name, 32, 16, 701, &nc, 1);
  for (int k = 0; k < 16; k++) found |= kinds_returned[k] && -k == PM_ERR_HEADER;
  check(pm_errors() > 0 && found, "%s: found (%d errors, header code %d)", name, pm_errors(), found);
  norm_finish();
}

// The beamline workload with the recommended limits, coded and decoded:
// the encoder's and the receiver's statistics agree frame by frame, the
// beam-off and saturated frames are flagged and no ordinary frame is.
static void norm_run_workload(void) {
  run_config    rc = {0, 1, 256, 256, 1, 1, 13, 0, 0};
  pmi_enc_frame ef;
  feed_spec     fs;
  int           disagree = 0;
  int           flagged_wrong = 0;
  int           ordinary_max = 0;
  int           special[4] = {-1, -1, -1, -1};
  int           flagged[200] = {0};
  long long     block_limit = pm_regs_value("NORM_BLOCK_LIMIT_RECOMMENDED");
  long long     frame_limit = pm_regs_value("NORM_FRAME_LIMIT_RECOMMENDED");

  if (block_limit <= 0 || frame_limit <= 0) {
    check(0, "norm: the register header has no recommended limits");
    return;
  }
  norm_start(1);
  picture = NULL;
  limits_set(13, (int)block_limit, (int)frame_limit);
  for (int i = 0; i < 200; i++) {
    pm_wl_frame(rc.kind, rc.seed, i, 256, 256);
    spec_defaults(&fs, (uint32_t)i, &rc);
    frame_defaults(&ef, &rc);
    feed_frame(&fs, &ef);
    ef.causes = i == 0 ? PMI_CAUSE_RESET : 0;
    pmi_enc_code_frame(&enc, &ef);
    drain(0, -1, 0);
    if (i % 20 == 19) drain(1, -1, 0);
    flagged[i] = (enc.norm_bits & PMI_NORM_FLAG) != 0;
    if (i == 100 || i == 101 || i == 150 || i == 151) {
      special[(i == 150 || i == 151) * 2 + (i & 1)] = enc.norm_count;
    } else if (i > 0) {
      if (enc.norm_count > ordinary_max) ordinary_max = enc.norm_count;
      flagged_wrong += flagged[i];
    }
  }
  drain(1, -1, 0);
  for (int i = 0; i < 200; i++) {
    int m = -9, f = -9, c = -9, s = -9;
    if (pm_frame_norm(i, &m, &f, &c, &s) || m != (i > 0) || f != flagged[i]) disagree++;
  }
  norm_errors("norm: workload");
  printf("latent norm, beamline seed 1, E=1, limits %lld and %lld: C of frames 100, 101, 150, 151 is "
         "%d %d %d %d, at most %d in any other frame\n", block_limit, frame_limit, special[0],
         special[1], special[2], special[3], ordinary_max);
  check(disagree == 0, "norm: workload, %d frames where the receiver's result differs from the encoder's",
        disagree);
  check(flagged[100] && flagged[150] && flagged_wrong == 0,
        "norm: workload, beam-off flag %d, saturated flag %d, %d ordinary frames flagged", flagged[100],
        flagged[150], flagged_wrong);
  check(stat_value(PM_STAT_NORM_MEASURED_BLOCKS) == 199 * 1024,
        "norm: workload, %lld blocks measured, 199 frames of 1,024", stat_value(PM_STAT_NORM_MEASURED_BLOCKS));
  norm_finish();
}

// ----------------------------------------------------------------------------
// Compression ratio of the beamline workload
// ----------------------------------------------------------------------------
static void ratio_run(int latent, int e, double* ratio, long long* peak_words) {
  pmi_enc_frame ef;
  run_config    rc = {0, 1, 256, 256, e, latent, 0, 0, 0};
  uint32_t      pkt[PMI_PACKET];
  long long     packets = 0;

  pmi_enc_init(&enc);
  *peak_words = 0;
  for (int i = 0; i < 200; i++) {
    int before = enc.nwords;
    pm_wl_frame(0, 1, i, 256, 256);
    frame_defaults(&ef, &rc);
    ef.width  = 256;
    ef.height = 256;
    ef.frame_number = (uint32_t)i;
    for (int y = 0; y < 256; y++) {
      for (int x = 0; x < 256; x++) current[y * PMI_PIC + x] = (uint16_t)pm_compand(pm_wl_container(y, x));
    }
    for (int s = 0; s < 32; s++) ef.present[s] = 1;
    ef.x      = current;
    ef.causes = i == 0 ? PMI_CAUSE_RESET : 0;
    pmi_enc_code_frame(&enc, &ef);
    if (enc.nwords - before > *peak_words) *peak_words = enc.nwords - before;
    while (pmi_enc_packet(&enc, 0, pkt)) packets++;
  }
  while (pmi_enc_packet(&enc, 1, pkt)) packets++;
  *ratio = 16.0 * 200.0 * 65536.0 / ((double)packets * PMI_PACKET * 32.0);
  pmi_enc_free(&enc);
}

int main(void) {
  double    ratio;
  long long peak;

  test_bcode();
  test_signed();
  test_pairs();
  test_crc();
  test_compander();
  test_quantizer();
  test_weights();
  test_blocks();
  test_regs_header();
  test_network_release();
  test_network_random();

  {
    run_config a = {0, 11, 64, 64, 1, 1, 0, 0, 0};
    run_config b = {1, 12, 256, 256, 0, 0, 0, 1, 0};
    run_config c = {0, 13, 256, 256, 1, 1, 0, 0, 0};
    run_config d = {3, 14, 136, 72, 3, 1, 0, 1, 0};
    run_config f = {2, 15, 8, 8, 1, 1, 0, 0, 0};
    clean_run("beamline 64x64, LATENT, E=1", &a, 12, 1);
    clean_run("noise 256x256, LATENT=0, random L", &b, 3, 1);
    clean_run("beamline 256x256, LATENT, E=1", &c, 6, 1);
    clean_run("gradient 136x72, E=3, random L", &d, 10, 1);
    clean_run("flat 8x8", &f, 40, 1);
    clean_run("decode only, beamline 64x64", &a, 8, 0);
  }
  error_run();

  broken_run(BREAK_FLIP, "payload bit flipped under a good CRC", 0);
  broken_run(BREAK_CRC, "corrupt CRC", PM_ERR_CRC);
  broken_run(BREAK_SEQUENCE, "silent packet loss", PM_ERR_SEQUENCE);
  broken_run(BREAK_GARBAGE, "garbage between packets", PM_ERR_LINK);
  broken_run(BREAK_REFERENCE, "on-chip reference bit flipped", PM_ERR_REFERENCE);
  broken_run(BREAK_MASK, "bad row not flagged", PM_ERR_HEADER);
  broken_run(BREAK_PIXEL, "encoder saw a wrong pixel", 0);
  broken_run(BREAK_LATENT, "encoder without LATENT", PM_ERR_CODE);
  broken_run(BREAK_OWED, "row forced INTRA without a cause", PM_ERR_HEADER);
  broken_run(BREAK_CAUSE, "gap cause without a gap", PM_ERR_HEADER);
  broken_run(BREAK_TRUNCATED, "truncated bit missing", PM_ERR_HEADER);
  broken_run(BREAK_CF_UNNOTED, "coder FIFO error not announced", 0);
  broken_run(BREAK_CF_NOT_OWED, "coder FIFO error without the owed refresh", PM_ERR_HEADER);
  broken_run(BREAK_EARLY, "partly received slice decoded while its frame is open", PM_ERR_ORDER);

  abort_closed_run("aborted after a trailer, truncated", PMI_CLOSE_TRAILER, 1, 0);
  abort_closed_run("aborted after the idle timeout, truncated", PMI_CLOSE_TIMEOUT, 1, 0);
  abort_closed_run("aborted while open, not truncated", PMI_CLOSE_RESTART, 0, 0);
  abort_closed_run("aborted after a trailer, truncated bit missing", PMI_CLOSE_TRAILER, 0,
                   PM_ERR_HEADER);
  abort_closed_run("aborted while open, truncated bit set", PMI_CLOSE_RESTART, 1, PM_ERR_HEADER);
  abort_held_run("aborted behind a held header, partly received slice issued", 1);
  abort_held_run("aborted behind a held header, truncated bit clear", 0);
  input_counts_run();

  veto_run("LATENT vetoed for a noted block", 1, 1, 0, 0);
  veto_run("LATENT kept after a veto note", 1, 0, 0, PM_ERR_CODE);
  veto_run("LATENT vetoed without a note", 0, 1, 0, PM_ERR_CODE);
  veto_run("veto note off the ROI", 1, 0, 8, PM_ERR_ORDER);

  test_norm_vectors();
  norm_run_limits();
  norm_run_fresh();
  norm_run_unknown();
  norm_run_lite();
  norm_run_loss();
  norm_broken("norm: flagged frame sent without the flag", 12, 0, 1u << 18);
  norm_broken("norm: flagged frame sent as not measured", 12, 0, 3u << 18);
  norm_broken("norm: measured frame sent as not measured", 12, 1, 2u << 18);
  norm_broken("norm: frame below NORM_FRAME_LIMIT sent flagged", 12, 1, 1u << 18);
  norm_broken("norm: flag set beside the not-measured bit", 0, 2, 1u << 18);
  norm_run_workload();

  ratio_run(0, 1, &ratio, &peak);
  printf("beamline 200 frames 256x256, E=1, LATENT off, L=0: ratio %.3f (16-bit), %.3f (12-bit), "
         "largest frame %lld words\n", ratio, ratio * 12.0 / 16.0, peak);
  ratio_run(1, 1, &ratio, &peak);
  printf("beamline 200 frames 256x256, E=1, LATENT on,  L=0: ratio %.3f (16-bit), %.3f (12-bit), "
         "largest frame %lld words\n", ratio, ratio * 12.0 / 16.0, peak);

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

#endif
