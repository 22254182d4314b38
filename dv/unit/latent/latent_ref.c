// ============================================================================
// latent_ref.c : LATENT arithmetic of the reference model for tb_latent
// ============================================================================

#include <string.h>

#include "../../model/pag_model_int.h"

static pmi_weights bank[2];
static pmi_weights default_set;
static int         default_ready;

static int cur[64];
static int refv[64];
static int latent[16];
static int error[64];
static int rec[64];
static int sum_enc[16];
static int sum_dec[64];

// ----------------------------------------------------------------------------
// Weight banks
// ----------------------------------------------------------------------------
void lat_ref_weight(int b, int k, int i, int w) {
  bank[b & 1].w[k & 15][i & 63] = (int8_t)w;
}

void lat_ref_shift(int b, int k, int s) {
  bank[b & 1].s[k & 15] = (uint8_t)(s & 15);
}

void lat_ref_dec_shift(int b, int t) {
  bank[b & 1].t = (uint8_t)(t & 15);
}

static const pmi_weights* defaults(void) {
  if (!default_ready) {
    memset(&default_set, 0, sizeof default_set);
    pmi_weights_default(&default_set);
    default_ready = 1;
  }
  return &default_set;
}

void lat_ref_default(int b) {
  bank[b & 1] = *defaults();
}

int lat_ref_default_weight(int k, int i) {
  return defaults()->w[k & 15][i & 63];
}

int lat_ref_default_shift(int k) {
  return defaults()->s[k & 15];
}

int lat_ref_default_dec_shift(void) {
  return defaults()->t;
}

// ----------------------------------------------------------------------------
// One block
// ----------------------------------------------------------------------------
void lat_ref_pixel(int i, int x, int r) {
  cur[i & 63]  = x;
  refv[i & 63] = r;
}

// Returns 1 when the reconstruction is within the bound at every pixel. The
// reconstruction is the model's own receiver rebuild of a LATENT block.
int lat_ref_block(int b, int bound) {
  const pmi_weights* w = &bank[b & 1];
  int                d[64];
  uint16_t           ref16[64];
  pmi_block          blk;
  int                ok = 1;

  for (int i = 0; i < 64; i++) {
    d[i]     = cur[i] - refv[i];
    ref16[i] = (uint16_t)refv[i];
  }
  pmi_latents(d, w, latent);
  pmi_latent_error(latent, w, error);

  memset(&blk, 0, sizeof blk);
  blk.mode = PM_MODE_LATENT;
  for (int k = 0; k < 16; k++) blk.val[k] = (int16_t)latent[k];
  pmi_block_rebuild(&blk, ref16, 0, w);
  for (int i = 0; i < 64; i++) {
    int diff;
    rec[i] = blk.rec[i];
    diff   = rec[i] - cur[i];
    if (diff > bound || diff < -bound) ok = 0;
  }

  // sums before rounding, for the bench's coverage only
  for (int k = 0; k < 16; k++) {
    long a = 0;
    for (int i = 0; i < 64; i++) a += (long)d[i] * w->w[k][i];
    sum_enc[k] = (int)a;
  }
  for (int i = 0; i < 64; i++) {
    long s = 0;
    for (int k = 0; k < 16; k++) s += (long)latent[k] * w->w[k][i];
    sum_dec[i] = (int)s;
  }
  return ok;
}

int lat_ref_latent(int k) {
  return latent[k & 15];
}

int lat_ref_error(int i) {
  return error[i & 63];
}

int lat_ref_rec(int i) {
  return rec[i & 63];
}

int lat_ref_enc_sum(int k) {
  return sum_enc[k & 15];
}

int lat_ref_dec_sum(int i) {
  return sum_dec[i & 63];
}
