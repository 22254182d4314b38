// ============================================================================
// latent_ref.c : network arithmetic for the pag_enc and pag_dec bench
// ============================================================================

#include <math.h>
#include <string.h>

#include "../../model/pag_model_int.h"

#define HIDDEN  32
#define LATENTS 16
#define PIXELS  64

// ----------------------------------------------------------------------------
// Corner flags of the last block
// ----------------------------------------------------------------------------
enum {
  LC_ENC_CLAMP_LOW,
  LC_ENC_CLAMP_HIGH,
  LC_DEC_CLAMP_LOW,
  LC_DEC_CLAMP_HIGH,
  LC_LATENT_MIN,
  LC_LATENT_MAX,
  LC_RESIDUAL_SAT_LOW,
  LC_RESIDUAL_SAT_HIGH,
  LC_HALF_ENC_HIDDEN_POS,
  LC_HALF_ENC_HIDDEN_NEG,
  LC_HALF_LATENT_POS,
  LC_HALF_LATENT_NEG,
  LC_HALF_DEC_HIDDEN_POS,
  LC_HALF_DEC_HIDDEN_NEG,
  LC_HALF_RESIDUAL_POS,
  LC_HALF_RESIDUAL_NEG,
  LC_S1_ZERO,
  LC_S1_MAX,
  LC_S2_ZERO,
  LC_S2_MAX,
  LC_S3_ZERO,
  LC_S3_MAX,
  LC_T_ZERO,
  LC_T_MAX,
  LC_REC_CLAMP_LOW,
  LC_REC_CLAMP_HIGH,
  LC_BOUND_MET,
  LC_BOUND_MISSED,
  LC_COUNT
};

typedef struct {
  int w1[HIDDEN][PIXELS];
  int w2[LATENTS][HIDDEN];
  int s1[HIDDEN];
  int s2[LATENTS];
  int s3[HIDDEN];
  int t;
} weight_set;

static weight_set bank[2];

static int cur[PIXELS];
static int refv[PIXELS];
static int hidden[HIDDEN];
static int latent[LATENTS];
static int dec_hidden[HIDDEN];
static int residual[PIXELS];
static int rec[PIXELS];
static int flags[LC_COUNT];
static int model_mismatches;

// ----------------------------------------------------------------------------
// Weight banks
// ----------------------------------------------------------------------------
void lat_w1(int b, int j, int p, int w) { bank[b & 1].w1[j & 31][p & 63] = w; }
void lat_w2(int b, int k, int j, int w) { bank[b & 1].w2[k & 15][j & 31] = w; }
void lat_s1(int b, int j, int s) { bank[b & 1].s1[j & 31] = s & 15; }
void lat_s2(int b, int k, int s) { bank[b & 1].s2[k & 15] = s & 15; }
void lat_s3(int b, int j, int s) { bank[b & 1].s3[j & 31] = s & 15; }
void lat_t(int b, int t) { bank[b & 1].t = t & 15; }

// 8 x 8 DCT-II basis function k of the zigzag scan, scaled by 512 and
// rounded half away from zero
int lat_dct(int k, int p) {
  const double pi = 3.14159265358979323846;
  int          v  = 0;
  int          u  = 0;
  int          n  = 0;
  double       f;
  double       s;

  for (int diagonal = 0; diagonal < 15 && n <= k; diagonal++) {
    for (int i = 0; i <= diagonal && n <= k; i++) {
      int a = (diagonal % 2) ? i : diagonal - i;
      int b = diagonal - a;
      if (a > 7 || b > 7) continue;
      v = a;
      u = b;
      n++;
    }
  }
  f = (v ? 0.5 : sqrt(0.125)) * (u ? 0.5 : sqrt(0.125)) * cos((2 * (p / 8) + 1) * v * pi / 16) *
      cos((2 * (p % 8) + 1) * u * pi / 16);
  s = 512.0 * f;
  return s >= 0 ? (int)(s + 0.5) : -(int)(-s + 0.5);
}

// ----------------------------------------------------------------------------
// Arithmetic
// ----------------------------------------------------------------------------
static long long floor_shift(long long a, int s) {
  long long step = 1LL << s;
  return a >= 0 ? a / step : -((-a + step - 1) / step);
}

// rnd(a, s), noting an exact half at the stage's flags
static long long rnd(long long a, int s, int half_pos, int half_neg) {
  if (s == 0) return a;
  if ((a - floor_shift(a, s) * (1LL << s)) == (1LL << (s - 1))) flags[a > 0 ? half_pos : half_neg]++;
  return floor_shift(a + (1LL << (s - 1)), s);
}

static int limit(long long v, int low, int high, int flag_low, int flag_high) {
  if (v < low) {
    if (flag_low >= 0) flags[flag_low]++;
    return low;
  }
  if (v > high) {
    if (flag_high >= 0) flags[flag_high]++;
    return high;
  }
  return (int)v;
}

void lat_pixel(int p, int x, int r) {
  cur[p & 63]  = x;
  refv[p & 63] = r;
}

// Returns 1 when the reconstruction meets the bound at every pixel
int lat_block(int b, int bound) {
  const weight_set* w = &bank[b & 1];
  int               d[PIXELS];
  int               worst = 0;

  memset(flags, 0, sizeof flags);
  model_mismatches = 0;
  for (int p = 0; p < PIXELS; p++) d[p] = cur[p] - refv[p];

  for (int j = 0; j < HIDDEN; j++) {
    long long a = 0;
    for (int p = 0; p < PIXELS; p++) a += (long long)w->w1[j][p] * d[p];
    hidden[j] = limit(rnd(a, w->s1[j], LC_HALF_ENC_HIDDEN_POS, LC_HALF_ENC_HIDDEN_NEG), 0, 255,
                      LC_ENC_CLAMP_LOW, LC_ENC_CLAMP_HIGH);
    if (w->s1[j] == 0) flags[LC_S1_ZERO]++;
    if (w->s1[j] == 15) flags[LC_S1_MAX]++;
  }

  for (int k = 0; k < LATENTS; k++) {
    long long a = 0;
    for (int j = 0; j < HIDDEN; j++) a += (long long)w->w2[k][j] * hidden[j];
    latent[k] = limit(rnd(a, w->s2[k], LC_HALF_LATENT_POS, LC_HALF_LATENT_NEG), -128, 127, -1, -1);
    if (latent[k] == -128) flags[LC_LATENT_MIN]++;
    if (latent[k] == 127) flags[LC_LATENT_MAX]++;
    if (w->s2[k] == 0) flags[LC_S2_ZERO]++;
    if (w->s2[k] == 15) flags[LC_S2_MAX]++;
  }

  for (int j = 0; j < HIDDEN; j++) {
    long long a = 0;
    for (int k = 0; k < LATENTS; k++) a += (long long)w->w2[k][j] * latent[k];
    dec_hidden[j] = limit(rnd(a, w->s3[j], LC_HALF_DEC_HIDDEN_POS, LC_HALF_DEC_HIDDEN_NEG), 0, 255,
                          LC_DEC_CLAMP_LOW, LC_DEC_CLAMP_HIGH);
    if (w->s3[j] == 0) flags[LC_S3_ZERO]++;
    if (w->s3[j] == 15) flags[LC_S3_MAX]++;
  }

  if (w->t == 0) flags[LC_T_ZERO]++;
  if (w->t == 15) flags[LC_T_MAX]++;
  for (int p = 0; p < PIXELS; p++) {
    long long a = 0;
    int       miss;
    for (int j = 0; j < HIDDEN; j++) a += (long long)w->w1[j][p] * dec_hidden[j];
    residual[p] = limit(rnd(a, w->t, LC_HALF_RESIDUAL_POS, LC_HALF_RESIDUAL_NEG), -1024, 1023,
                        LC_RESIDUAL_SAT_LOW, LC_RESIDUAL_SAT_HIGH);
    rec[p] = limit((long long)refv[p] + residual[p], 0, 767, LC_REC_CLAMP_LOW, LC_REC_CLAMP_HIGH);
    miss   = rec[p] > cur[p] ? rec[p] - cur[p] : cur[p] - rec[p];
    if (miss > worst) worst = miss;
  }

  // the reference model's own network on the same block
  {
    pmi_weights mw;
    int         ml[LATENTS];
    int         me[PIXELS];
    memset(&mw, 0, sizeof mw);
    for (int j = 0; j < HIDDEN; j++) {
      for (int p = 0; p < PIXELS; p++) mw.w1[j][p] = (int8_t)w->w1[j][p];
      mw.s1[j] = (uint8_t)w->s1[j];
      mw.s3[j] = (uint8_t)w->s3[j];
    }
    for (int k = 0; k < LATENTS; k++) {
      for (int j = 0; j < HIDDEN; j++) mw.w2[k][j] = (int8_t)w->w2[k][j];
      mw.s2[k] = (uint8_t)w->s2[k];
    }
    mw.t = (uint8_t)w->t;
    pmi_latents(d, &mw, ml);
    pmi_latent_error(ml, &mw, me);
    for (int k = 0; k < LATENTS; k++) model_mismatches += ml[k] != latent[k];
    for (int p = 0; p < PIXELS; p++) model_mismatches += me[p] != residual[p];
  }

  if (worst == bound) flags[LC_BOUND_MET]++;
  if (worst == bound + 1) flags[LC_BOUND_MISSED]++;
  return worst <= bound;
}

int lat_latent(int k) { return latent[k & 15]; }
int lat_hidden(int j) { return hidden[j & 31]; }
int lat_dec_hidden(int j) { return dec_hidden[j & 31]; }
int lat_residual(int p) { return residual[p & 63]; }
int lat_rec(int p) { return rec[p & 63]; }
int lat_flag(int n) { return (n >= 0 && n < LC_COUNT) ? flags[n] : 0; }
int lat_flag_count(void) { return LC_COUNT; }

// values of the last block on which the model's network disagrees
int lat_model_mismatches(void) { return model_mismatches; }
