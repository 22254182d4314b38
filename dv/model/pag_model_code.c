// ============================================================================
// pag_model_code.c : compander, B-Code words and block coding
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "pag_model_int.h"

// ----------------------------------------------------------------------------
// Compander and CRC
// ----------------------------------------------------------------------------
int pmi_compand(unsigned container) {
  unsigned p = container > 4095u ? 4095u : container;

  if (p < 256u) return (int)p;
  if (p < 512u) return (int)(256u + (p - 256u) / 2u);
  if (p < 1024u) return (int)(384u + (p - 512u) / 4u);
  if (p < 2048u) return (int)(512u + (p - 1024u) / 8u);
  return (int)(640u + (p - 2048u) / 16u);
}

int pm_compand(int container) {
  return pmi_compand((unsigned)container & 0xFFFFu);
}

static uint32_t crc_table[256];
static int      crc_table_ready;

static void crc_table_fill(void) {
  for (unsigned n = 0; n < 256; n++) {
    uint32_t c = n;
    for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xEDB88320u & (0u - (c & 1u)));
    crc_table[n] = c;
  }
  crc_table_ready = 1;
}

uint32_t pmi_crc_byte(uint32_t crc, unsigned byte) {
  if (!crc_table_ready) crc_table_fill();
  return (crc >> 8) ^ crc_table[(crc ^ byte) & 0xFFu];
}

uint32_t pmi_crc_word(uint32_t crc, uint32_t word) {
  for (int b = 0; b < 4; b++) crc = pmi_crc_byte(crc, (word >> (8 * b)) & 0xFFu);
  return crc;
}

// Bitwise form, kept apart from the table so the two check each other.
unsigned int pm_crc32(unsigned int crc, unsigned int byte) {
  uint32_t c = (uint32_t)crc ^ (byte & 0xFFu);
  for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xEDB88320u & (0u - (c & 1u)));
  return c;
}

// ----------------------------------------------------------------------------
// B-Code lengths and pair ranks
// ----------------------------------------------------------------------------
int pmi_ub_len(unsigned k) {
  unsigned v = k + 2u;
  int      n = 0;
  while (v > 1u) {
    v >>= 1;
    n++;
  }
  return 2 * n;
}

unsigned pmi_sindex(int v) {
  return v >= 0 ? 2u * (unsigned)v : (unsigned)(-2 * v - 1);
}

int pmi_sb_len(int v) {
  return pmi_ub_len(pmi_sindex(v));
}

// rank: (a, b), escape at 21
static const int8_t rank_pair_table[PMI_RANKS][2] = {
  { 0,  0}, { 0, -1}, { 0,  1}, { 1,  0}, {-1,  0},
  { 1, -1}, { 1,  1}, {-1, -1}, {-1,  1}, { 0, -2},
  { 0,  2}, { 2,  0}, {-2,  0}, { 1, -2}, { 1,  2},
  { 2, -1}, { 2,  1}, {-2, -1}, {-2,  1}, {-1, -2},
  {-1,  2}, { 9,  9}, { 0, -3}, { 0,  3}, { 3,  0},
  {-3,  0}, { 2, -2}, { 2,  2}, {-2, -2}, {-2,  2},
  { 1, -3}, { 1,  3}, { 3, -1}, { 3,  1}, {-3, -1},
  {-3,  1}, {-1, -3}, {-1,  3}, { 2, -3}, { 2,  3},
  { 3, -2}, { 3,  2}, {-3, -2}, {-3,  2}, {-2, -3},
  {-2,  3}, { 3, -3}, { 3,  3}, {-3, -3}, {-3,  3},
};

static int8_t pair_rank_table[7][7];
static int    pair_rank_ready;

static void pair_rank_fill(void) {
  memset(pair_rank_table, PMI_ESCAPE, sizeof pair_rank_table);
  for (int r = 0; r < PMI_RANKS; r++) {
    if (r == PMI_ESCAPE) continue;
    pair_rank_table[rank_pair_table[r][0] + 3][rank_pair_table[r][1] + 3] = (int8_t)r;
  }
  pair_rank_ready = 1;
}

int pmi_pair_rank(int a, int b) {
  if (a < -3 || a > 3 || b < -3 || b > 3) return PMI_ESCAPE;
  if (!pair_rank_ready) pair_rank_fill();
  return pair_rank_table[a + 3][b + 3];
}

int pmi_rank_pair(int rank, int* a, int* b) {
  if (rank < 0 || rank >= PMI_RANKS || rank == PMI_ESCAPE) return -1;
  *a = rank_pair_table[rank][0];
  *b = rank_pair_table[rank][1];
  return 0;
}

int pmi_pair_len(int a, int b) {
  int rank = pmi_pair_rank(a, b);
  if (rank != PMI_ESCAPE) return pmi_ub_len((unsigned)rank);
  return pmi_ub_len(PMI_ESCAPE) + pmi_sb_len(a) + pmi_sb_len(b);
}

static int pairs_len(const int16_t v[64]) {
  int bits = 0;
  for (int j = 0; j < 32; j++) bits += pmi_pair_len(v[2 * j], v[2 * j + 1]);
  return bits;
}

// ----------------------------------------------------------------------------
// Quantizer and bound
// ----------------------------------------------------------------------------
long pmi_asr(long v, int s) {
  if (s <= 0) return v;
  if (v >= 0) return v >> s;
  return -((-v - 1) >> s) - 1;
}

int pmi_quant(int v, int level) {
  if (level == 0) return v;
  return (int)pmi_asr((long)v + (1L << (level - 1)), level);
}

int pmi_slice_bound(int e, int level) {
  int half;
  if (level == 0) return e;
  half = 1 << (level - 1);
  return e > half ? e : half;
}

// ----------------------------------------------------------------------------
// Default weights
// ----------------------------------------------------------------------------
// Luminance intra scan of the reference document: row v, column u gives the
// scan position of the basis function (v, u).
static const uint8_t luma_intra_scan[8][8] = {
  { 0,  2,  6, 12, 20, 28, 36, 44},
  { 1,  5, 11, 19, 27, 35, 43, 51},
  { 3,  7, 13, 21, 29, 37, 45, 52},
  { 4, 10, 18, 26, 34, 42, 50, 57},
  { 8, 14, 22, 30, 38, 46, 53, 58},
  { 9, 17, 25, 33, 41, 49, 56, 61},
  {15, 23, 31, 39, 47, 54, 59, 62},
  {16, 24, 32, 40, 48, 55, 60, 63},
};

// cos(m pi / 16) for m = 0 to 8, so no maths library is needed
static const double cos16[9] = {
  1.0,
  0.98078528040323044913,
  0.92387953251128675613,
  0.83146961230254523708,
  0.70710678118654752440,
  0.55557023301960222474,
  0.38268343236508977173,
  0.19509032201612826785,
  0.0,
};

static double cos_pi16(int m) {
  m %= 32;
  if (m > 16) m = 32 - m;
  if (m > 8) return -cos16[16 - m];
  return cos16[m];
}

// D[k][p] = round(512 f_k(r, c)) with halves away from zero, for the first
// 16 basis functions in scan order
static void dct_table(int8_t table[16][64]) {
  const double c0 = 0.35355339059327376220;  // sqrt(1/8)

  for (int v = 0; v < 8; v++) {
    for (int u = 0; u < 8; u++) {
      int k = luma_intra_scan[v][u];
      if (k >= 16) continue;
      for (int r = 0; r < 8; r++) {
        for (int c = 0; c < 8; c++) {
          double f = (v ? 0.5 : c0) * (u ? 0.5 : c0) * cos_pi16((2 * r + 1) * v) *
                     cos_pi16((2 * c + 1) * u);
          double s = 512.0 * f;
          int    q = s >= 0 ? (int)(s + 0.5) : -(int)(-s + 0.5);
          table[k][8 * r + c] = (int8_t)q;
        }
      }
    }
  }
}

void pmi_weights_default(pmi_weights* w) {
  int8_t table[16][64];

  memset(w, 0, sizeof *w);
  dct_table(table);
  for (int k = 0; k < 16; k++) {
    for (int p = 0; p < 64; p++) {
      w->w1[k][p]      = table[k][p];
      w->w1[16 + k][p] = (int8_t)-table[k][p];
    }
    w->w2[k][k]      = 1;
    w->w2[k][16 + k] = -1;
  }
  memset(w->s1, 9, sizeof w->s1);
  w->t = 9;
}

// One register word of a set by its bank index
void pmi_weights_word(pmi_weights* w, int index, uint32_t word) {
  if (index < 0) return;
  if (index < 512) {
    for (int m = 0; m < 4; m++) w->w1[index / 16][4 * (index % 16) + m] = (int8_t)(word >> (8 * m));
  } else if (index < 640) {
    int j = index - 512;
    for (int m = 0; m < 4; m++) w->w2[j / 8][4 * (j % 8) + m] = (int8_t)(word >> (8 * m));
  } else if (index < 651) {
    for (int m = 0; m < 8; m++) {
      int     q     = 8 * (index - 640) + m;
      uint8_t shift = (uint8_t)((word >> (4 * m)) & 0xFu);
      if (q < 32) w->s1[q] = shift;
      else if (q < 48) w->s2[q - 32] = shift;
      else if (q < 80) w->s3[q - 48] = shift;
      else if (q == 80) w->t = shift;
    }
  } else if (index == 652) {
    w->norm_block_limit = (int)(word & 0xFFFu);
    w->norm_frame_limit = (int)((word >> 16) & 0x7FFu);
  }
}

// ----------------------------------------------------------------------------
// LATENT arithmetic
// ----------------------------------------------------------------------------
static int64_t round_shift(int64_t a, int s) {
  int64_t v;
  if (s == 0) return a;
  v = a + ((int64_t)1 << (s - 1));
  return v >= 0 ? v >> s : -((-v - 1) >> s) - 1;
}

static int limit(int64_t v, int low, int high) {
  return v < low ? low : v > high ? high : (int)v;
}

// Returns the number of latents that sat clamped.
int pmi_latents(const int d[64], const pmi_weights* w, int l[16]) {
  int h[32];
  int saturated = 0;

  for (int j = 0; j < 32; j++) {
    int64_t a = 0;
    for (int p = 0; p < 64; p++) a += (int64_t)w->w1[j][p] * d[p];
    h[j] = limit(round_shift(a, w->s1[j]), 0, 255);
  }
  for (int k = 0; k < 16; k++) {
    int64_t a = 0;
    int64_t v;
    for (int j = 0; j < 32; j++) a += (int64_t)w->w2[k][j] * h[j];
    v    = round_shift(a, w->s2[k]);
    l[k] = limit(v, -128, 127);
    saturated += v != l[k];
  }
  return saturated;
}

// Encoder hidden values that the clamp to 0..255 changed
int pmi_hidden_clipped(const int d[64], const pmi_weights* w) {
  int clipped = 0;

  for (int j = 0; j < 32; j++) {
    int64_t a = 0;
    int64_t v;
    for (int p = 0; p < 64; p++) a += (int64_t)w->w1[j][p] * d[p];
    v = round_shift(a, w->s1[j]);
    clipped += v != limit(v, 0, 255);
  }
  return clipped;
}

// Latent norm, 0 to 2,048
int pmi_latent_norm(const int l[16]) {
  int n = 0;
  for (int k = 0; k < 16; k++) n += l[k] < 0 ? -l[k] : l[k];
  return n;
}

int pmi_block_norm(const uint16_t x[64], const uint16_t ref[64], const pmi_weights* w) {
  int d[64];
  int l[16];
  for (int i = 0; i < 64; i++) d[i] = (int)x[i] - (int)ref[i];
  pmi_latents(d, w, l);
  return pmi_latent_norm(l);
}

void pmi_latent_error(const int l[16], const pmi_weights* w, int e[64]) {
  int g[32];

  for (int j = 0; j < 32; j++) {
    int64_t a = 0;
    for (int k = 0; k < 16; k++) a += (int64_t)w->w2[k][j] * l[k];
    g[j] = limit(round_shift(a, w->s3[j]), 0, 255);
  }
  for (int p = 0; p < 64; p++) {
    int64_t a = 0;
    for (int j = 0; j < 32; j++) a += (int64_t)w->w1[j][p] * g[j];
    e[p] = limit(round_shift(a, w->t), -1024, 1023);
  }
}

static int clamp_index(int v) {
  return v < 0 ? 0 : v > PMI_IDX_MAX ? PMI_IDX_MAX : v;
}

// ----------------------------------------------------------------------------
// Block values
// ----------------------------------------------------------------------------
static void intra_values(const uint16_t x[64], int level, int16_t val[64], uint16_t rec[64]) {
  int y[64];
  for (int i = 0; i < 64; i++) {
    int r;
    y[i]   = pmi_quant(x[i], level);
    r      = y[i] << level;
    rec[i] = (uint16_t)(r > PMI_IDX_MAX ? PMI_IDX_MAX : r);
  }
  for (int i = 0; i < 64; i++) {
    if (i == 0) val[i] = (int16_t)y[0];
    else if ((i & 7) == 0) val[i] = (int16_t)(y[i] - y[i - 8]);
    else val[i] = (int16_t)(y[i] - y[i - 1]);
  }
}

static void raw_values(const uint16_t x[64], const uint16_t ref[64], int level, int16_t val[64],
                       uint16_t rec[64]) {
  for (int i = 0; i < 64; i++) {
    int v  = pmi_quant((int)x[i] - (int)ref[i], level);
    val[i] = (int16_t)v;
    rec[i] = (uint16_t)clamp_index(ref[i] + v * (1 << level));
  }
}

// ----------------------------------------------------------------------------
// Mode decision
// ----------------------------------------------------------------------------
void pmi_block_decide(const uint16_t x[64], const uint16_t ref[64], int bound, int level,
                      int forced, int subst, int latent, const pmi_weights* w,
                      pmi_block* b) {
  int16_t  raw[64];
  uint16_t raw_rec[64];
  int      winner;

  memset(b, 0, sizeof *b);

  // INTRA, always needed
  intra_values(x, level, b->val, b->rec);
  b->bits_intra = 2 + pairs_len(b->val);

  if (subst) {
    b->mode  = PM_MODE_SUBST;
    b->subst = subst & 0xFF;
    b->bits  = 4 + pmi_ub_len((unsigned)b->subst) + pairs_len(b->val);
    return;
  }
  if (forced) {
    b->mode = PM_MODE_INTRA;
    b->bits = b->bits_intra;
    return;
  }

  // SKIP
  b->skip_valid = 1;
  for (int i = 0; i < 64; i++) {
    if (abs((int)x[i] - (int)ref[i]) > bound) b->skip_valid = 0;
  }
  if (b->skip_valid) {
    b->mode = PM_MODE_SKIP;
    b->bits = 0;
    memcpy(b->rec, ref, sizeof b->rec);
    return;
  }

  // RAW against INTRA
  raw_values(x, ref, level, raw, raw_rec);
  b->bits_raw = 2 + pairs_len(raw);
  winner      = 128 * b->bits_intra <= 134 * b->bits_raw ? PM_MODE_INTRA : PM_MODE_RAW;
  if (winner == PM_MODE_RAW) {
    memcpy(b->val, raw, sizeof raw);
    memcpy(b->rec, raw_rec, sizeof raw_rec);
    b->bits = b->bits_raw;
  } else {
    b->bits = b->bits_intra;
  }
  b->mode = winner;

  // LATENT
  if (latent) {
    int d[64];
    int l[16];
    int e[64];
    uint16_t lrec[64];

    for (int i = 0; i < 64; i++) d[i] = (int)x[i] - (int)ref[i];
    pmi_latents(d, w, l);
    pmi_latent_error(l, w, e);
    b->latent_valid = 1;
    b->bits_latent  = 4;
    for (int k = 0; k < 16; k++) b->bits_latent += pmi_sb_len(l[k]);
    for (int i = 0; i < 64; i++) {
      lrec[i] = (uint16_t)clamp_index(ref[i] + e[i]);
      if (abs((int)lrec[i] - (int)x[i]) > bound) b->latent_valid = 0;
    }
    if (b->latent_valid && b->bits_latent < b->bits) {
      b->mode = PM_MODE_LATENT;
      b->bits = b->bits_latent;
      memset(b->val, 0, sizeof b->val);
      for (int k = 0; k < 16; k++) b->val[k] = (int16_t)l[k];
      memcpy(b->rec, lrec, sizeof lrec);
    }
  }
}

// Rebuilds rec from the mode and values as a receiver does. Returns -1 when
// an INTRA index or a value lies outside what an encoder can produce.
int pmi_block_rebuild(pmi_block* b, const uint16_t ref[64], int level, const pmi_weights* w) {
  int ymax = pmi_quant(PMI_IDX_MAX, level);
  int vmax = pmi_quant(PMI_IDX_MAX, level);
  int vmin = pmi_quant(-PMI_IDX_MAX, level);
  int status = 0;

  switch (b->mode) {
    case PM_MODE_SKIP:
      memcpy(b->rec, ref, sizeof b->rec);
      break;

    case PM_MODE_INTRA:
    case PM_MODE_SUBST: {
      int y[64];
      for (int i = 0; i < 64; i++) {
        int r;
        if (i == 0) y[i] = b->val[0];
        else if ((i & 7) == 0) y[i] = y[i - 8] + b->val[i];
        else y[i] = y[i - 1] + b->val[i];
        if (y[i] < 0 || y[i] > ymax) status = -1;
        r = y[i] < 0 ? 0 : y[i] << level;
        b->rec[i] = (uint16_t)(r > PMI_IDX_MAX ? PMI_IDX_MAX : r);
      }
      break;
    }

    case PM_MODE_RAW:
      for (int i = 0; i < 64; i++) {
        if (b->val[i] < vmin || b->val[i] > vmax) status = -1;
        b->rec[i] = (uint16_t)clamp_index(ref[i] + b->val[i] * (1 << level));
      }
      break;

    case PM_MODE_LATENT: {
      int l[16];
      int e[64];
      for (int k = 0; k < 16; k++) l[k] = b->val[k];
      pmi_latent_error(l, w, e);
      for (int i = 0; i < 64; i++) b->rec[i] = (uint16_t)clamp_index(ref[i] + e[i]);
      break;
    }

    default:
      status = -1;
      break;
  }
  return status;
}

// ----------------------------------------------------------------------------
// Bit writer
// ----------------------------------------------------------------------------
void pmi_bw_init(pmi_bw* bw) {
  memset(bw, 0, sizeof *bw);
}

void pmi_bw_free(pmi_bw* bw) {
  free(bw->words);
  memset(bw, 0, sizeof *bw);
}

static void bw_push(pmi_bw* bw, uint32_t word) {
  if (bw->n == bw->cap) {
    bw->cap   = bw->cap ? 2 * bw->cap : 256;
    bw->words = (uint32_t*)realloc(bw->words, (size_t)bw->cap * sizeof *bw->words);
  }
  bw->words[bw->n++] = word;
}

void pmi_bw_put(pmi_bw* bw, uint32_t value, int nbits) {
  if (nbits <= 0) return;
  bw->acc = (bw->acc << nbits) | (value & (nbits == 32 ? 0xFFFFFFFFu : ((1u << nbits) - 1u)));
  bw->fill += nbits;
  if (bw->fill >= 32) {
    bw->fill -= 32;
    bw_push(bw, (uint32_t)(bw->acc >> bw->fill));
    bw->acc &= (1ull << bw->fill) - 1ull;
  }
}

void pmi_bw_ub(pmi_bw* bw, unsigned k) {
  unsigned v = k + 2u;
  int      n = pmi_ub_len(k) / 2;
  for (int p = n - 1; p >= 0; p--) pmi_bw_put(bw, ((p > 0) << 1) | ((v >> p) & 1u), 2);
}

void pmi_bw_sb(pmi_bw* bw, int v) {
  pmi_bw_ub(bw, pmi_sindex(v));
}

void pmi_bw_align(pmi_bw* bw) {
  if (bw->fill) pmi_bw_put(bw, 0, 32 - bw->fill);
}

static void put_pairs(pmi_bw* bw, const int16_t v[64]) {
  for (int j = 0; j < 32; j++) {
    int a    = v[2 * j];
    int b    = v[2 * j + 1];
    int rank = pmi_pair_rank(a, b);
    pmi_bw_ub(bw, (unsigned)rank);
    if (rank == PMI_ESCAPE) {
      pmi_bw_sb(bw, a);
      pmi_bw_sb(bw, b);
    }
  }
}

void pmi_put_blocks(pmi_bw* bw, const pmi_block* blocks, int n) {
  int i = 0;
  while (i < n) {
    const pmi_block* b = &blocks[i];
    if (b->mode == PM_MODE_SKIP) {
      int j = i;
      while (j < n && blocks[j].mode == PM_MODE_SKIP) j++;
      pmi_bw_ub(bw, PM_MODE_SKIP);
      pmi_bw_ub(bw, (unsigned)(j - i - 1));
      i = j;
      continue;
    }
    pmi_bw_ub(bw, (unsigned)b->mode);
    if (b->mode == PM_MODE_LATENT) {
      for (int k = 0; k < 16; k++) pmi_bw_sb(bw, b->val[k]);
    } else {
      if (b->mode == PM_MODE_SUBST) pmi_bw_ub(bw, (unsigned)b->subst);
      put_pairs(bw, b->val);
    }
    i++;
  }
}

// ----------------------------------------------------------------------------
// Bit reader
// ----------------------------------------------------------------------------
int pmi_br_bits(pmi_br* br, int nbits, uint32_t* value) {
  uint32_t v = 0;
  if (br->pos + nbits > br->nbits) return PMI_MORE;
  for (int k = 0; k < nbits; k++) {
    long pos = br->pos++;
    v = (v << 1) | ((br->w[pos >> 5] >> (31 - (pos & 31))) & 1u);
  }
  *value = v;
  return 0;
}

// Words longer than 24 bits never occur in a valid stream.
int pmi_br_ub(pmi_br* br, unsigned* k) {
  unsigned v = 1;
  for (int n = 0; n < 12; n++) {
    uint32_t pair;
    if (pmi_br_bits(br, 2, &pair)) return PMI_MORE;
    v = (v << 1) | (pair & 1u);
    if (!(pair & 2u)) {
      *k = v - 2u;
      return 0;
    }
  }
  return PMI_BAD_WORD;
}

int pmi_br_sb(pmi_br* br, int* v) {
  unsigned k;
  int      status = pmi_br_ub(br, &k);
  if (status) return status;
  *v = (k & 1u) ? -(int)((k + 1u) / 2u) : (int)(k / 2u);
  return 0;
}

static int get_pairs(pmi_br* br, int16_t v[64]) {
  for (int j = 0; j < 32; j++) {
    unsigned rank;
    int      a;
    int      b;
    int      status = pmi_br_ub(br, &rank);
    if (status) return status;
    if (rank == PMI_ESCAPE) {
      if ((status = pmi_br_sb(br, &a)) != 0) return status;
      if ((status = pmi_br_sb(br, &b)) != 0) return status;
      if (pmi_pair_rank(a, b) != PMI_ESCAPE) return PMI_BAD_ESCAPE;
    } else if (pmi_rank_pair((int)rank, &a, &b)) {
      return PMI_BAD_RANK;
    }
    v[2 * j]     = (int16_t)a;
    v[2 * j + 1] = (int16_t)b;
  }
  return 0;
}

// Parses one mode code: a block, or a SKIP run of *count blocks. The reader
// position is left unchanged when more words are needed.
int pmi_get_code(pmi_br* br, int remaining, pmi_block* b, int* count) {
  long     start = br->pos;
  unsigned mode;
  int      status;

  memset(b, 0, sizeof *b);
  *count = 1;
  status = pmi_br_ub(br, &mode);
  if (status == 0) {
    b->mode = (int)mode;
    switch (mode) {
      case PM_MODE_SKIP: {
        unsigned run;
        status = pmi_br_ub(br, &run);
        if (status == 0) {
          if ((int)run + 1 > remaining) status = PMI_BAD_RUN;
          *count = (int)run + 1;
        }
        break;
      }
      case PM_MODE_LATENT:
        for (int k = 0; k < 16 && status == 0; k++) {
          int l = 0;
          status = pmi_br_sb(br, &l);
          if (status == 0 && (l < -128 || l > 127)) status = PMI_BAD_LATENT;
          b->val[k] = (int16_t)l;
        }
        break;
      case PM_MODE_SUBST: {
        unsigned mask;
        status = pmi_br_ub(br, &mask);
        if (status == 0 && (mask == 0 || mask > 255)) status = PMI_BAD_MASK;
        b->subst = (int)mask;
        if (status == 0) status = get_pairs(br, b->val);
        break;
      }
      case PM_MODE_INTRA:
      case PM_MODE_RAW:
        status = get_pairs(br, b->val);
        break;
      default:
        status = PMI_BAD_MODE;
        break;
    }
  }
  if (status == PMI_MORE) br->pos = start;
  return status;
}

const char* pmi_syntax_text(int code) {
  switch (code) {
    case PMI_BAD_WORD:   return "B-Code word longer than 24 bits";
    case PMI_BAD_MODE:   return "mode value above 4";
    case PMI_BAD_RUN:    return "SKIP run past the end of the slice";
    case PMI_BAD_RANK:   return "pair rank above 49";
    case PMI_BAD_ESCAPE: return "escape used for a pair inside -3 to +3";
    case PMI_BAD_MASK:   return "substituted line mask 0 or above 255";
    case PMI_BAD_LATENT: return "latent outside -128 to +127";
    default:             return "stream error";
  }
}

// ----------------------------------------------------------------------------
// Header words
// ----------------------------------------------------------------------------
uint32_t pmi_slice_header(uint32_t frame_number, int slice, int level, int missing, int owed,
                          int bad_mask) {
  return (PMI_TAG_SLICE << 28) | ((frame_number & 0xFu) << 24) | ((uint32_t)(slice & 31) << 19) |
         ((uint32_t)(level & 7) << 16) | ((uint32_t)(level > 0) << 15) |
         ((uint32_t)(missing != 0) << 14) | ((uint32_t)(owed != 0) << 13) |
         ((uint32_t)(bad_mask != 0) << 12) | (uint32_t)(bad_mask & 0xFF);
}

uint32_t pmi_end_word(uint32_t frame_number, int aborted, int truncated, int norm) {
  return (PMI_TAG_END << 24) | ((uint32_t)(norm & 3) << 18) | ((uint32_t)(aborted != 0) << 17) |
         ((uint32_t)(truncated != 0) << 16) | (frame_number & 0xFFFFu);
}

void pmi_frame_header(uint32_t out[4], int set_id, int e, int causes, uint32_t frame_number,
                      uint64_t timestamp, int wblocks, int hblocks) {
  out[0] = (PMI_TAG_FRAME << 24) | ((uint32_t)(set_id & 0xFF) << 16) | ((uint32_t)(e & 3) << 14) |
           ((uint32_t)(causes & 0xF) << 8);
  out[1] = frame_number;
  out[2] = (uint32_t)(timestamp >> 16);
  out[3] = ((uint32_t)(timestamp & 0xFFFFu) << 16) | ((uint32_t)(wblocks & 63) << 10) |
           ((uint32_t)(hblocks & 63) << 4);
}
