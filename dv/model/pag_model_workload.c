// ============================================================================
// pag_model_workload.c : synthetic beamline workload generator
// ============================================================================

#include <string.h>

#include "pag_model_int.h"

#define PEAKS          20
#define BEAM_OFF_FRAME 100
#define SATURATED      150

static uint16_t frame_buffer[PMI_PIXELS];

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------
static uint64_t splitmix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

typedef struct {
  uint64_t s;
} prng;

static void prng_seed(prng* p, uint64_t a, uint64_t b) {
  p->s = splitmix64(splitmix64(a) ^ (b * 0xD1B54A32D192ED03ull));
  if (!p->s) p->s = 1;
}

// xorshift64*
static uint64_t prng_next(prng* p) {
  p->s ^= p->s >> 12;
  p->s ^= p->s << 25;
  p->s ^= p->s >> 27;
  return p->s * 0x2545F4914F6CDD1Dull;
}

static double prng_unit(prng* p) {
  return (double)(prng_next(p) >> 11) * (1.0 / 9007199254740992.0);
}

// ----------------------------------------------------------------------------
// Arithmetic without the maths library
// ----------------------------------------------------------------------------
static double exp_neg(double x) {
  const double ln2 = 0.69314718055994530942;
  double       r;
  double       term = 1.0;
  double       sum  = 1.0;
  int          k;

  if (x > 0) x = 0;
  if (x < -700.0) return 0.0;
  k = (int)(x / ln2 - 0.5);
  r = x - k * ln2;
  for (int n = 1; n < 20; n++) {
    term *= r / n;
    sum += term;
  }
  for (; k < 0; k++) sum *= 0.5;
  return sum;
}

static double root(double v) {
  double x = v > 1.0 ? v : 1.0;
  if (v <= 0) return 0;
  for (int n = 0; n < 40; n++) x = 0.5 * (x + v / x);
  return x;
}

static int poisson(prng* p, double mean, double zero_probability) {
  double u        = prng_unit(p);
  double term     = zero_probability;
  double cumulate = term;
  int    k        = 0;
  while (u > cumulate && k < 64) {
    k++;
    term *= mean / k;
    cumulate += term;
  }
  return k;
}

static double normal(prng* p) {
  double s = 0;
  for (int k = 0; k < 12; k++) s += prng_unit(p);
  return s - 6.0;
}

// ----------------------------------------------------------------------------
// Beamline scene
// ----------------------------------------------------------------------------
static double reflect(double v, double lo, double hi) {
  double span = hi - lo;
  double t    = v - lo;
  long   n;
  if (t < 0) t = -t;
  n = (long)(t / (2 * span));
  t -= (double)n * 2 * span;
  if (t > span) t = 2 * span - t;
  return lo + t;
}

static void beamline(int seed, int index) {
  prng   p;
  double mean;
  double zero;
  static double counts[PMI_PIXELS];

  prng_seed(&p, (uint64_t)(uint32_t)seed, 0x1000000ull + (uint64_t)(uint32_t)index);
  mean = 0.3 + 0.2 * prng_unit(&p);
  zero = exp_neg(-mean);

  // background
  for (int i = 0; i < PMI_PIXELS; i++) counts[i] = poisson(&p, mean, zero);

  // Bragg peaks, drifting by at most a quarter pixel per frame
  for (int j = 0; j < PEAKS; j++) {
    prng   q;
    double y0, x0, vy, vx, yc, xc, amplitude, sigma;
    int    reach;

    prng_seed(&q, (uint64_t)(uint32_t)seed, 0x2000000ull + (uint64_t)j);
    y0        = 12.0 + 232.0 * prng_unit(&q);
    x0        = 12.0 + 232.0 * prng_unit(&q);
    vy        = 0.5 * prng_unit(&q) - 0.25;
    vx        = 0.5 * prng_unit(&q) - 0.25;
    amplitude = j == 0 ? 4000.0 : 300.0 + 3700.0 * prng_unit(&q);
    sigma     = 1.0 + (double)(j % 3);
    yc        = reflect(y0 + vy * index, 6.0, 250.0);
    xc        = reflect(x0 + vx * index, 6.0, 250.0);
    reach     = (int)(4.0 * sigma) + 1;

    for (int y = (int)yc - reach; y <= (int)yc + reach; y++) {
      for (int x = (int)xc - reach; x <= (int)xc + reach; x++) {
        double dy, dx, m;
        if (y < 0 || y >= PMI_PIC || x < 0 || x >= PMI_PIC) continue;
        dy = y - yc;
        dx = x - xc;
        m  = amplitude * exp_neg(-(dy * dy + dx * dx) / (2.0 * sigma * sigma));
        if (m < 0.05) continue;
        m += root(m) * normal(&p);
        if (m > 0) counts[y * PMI_PIC + x] += (double)(long)(m + 0.5);
      }
    }
  }

  for (int i = 0; i < PMI_PIXELS; i++) {
    double c = counts[i];
    frame_buffer[i] = (uint16_t)(c > 65535.0 ? 65535 : (int)c);
  }
}

// ----------------------------------------------------------------------------
// Entry points
// ----------------------------------------------------------------------------
void pm_wl_frame(int kind, int seed, int index, int width, int height) {
  prng p;
  (void)width;
  (void)height;

  prng_seed(&p, (uint64_t)(uint32_t)seed, (uint64_t)(uint32_t)index);
  switch (kind) {
    case 0:
      if (index == BEAM_OFF_FRAME) {
        memset(frame_buffer, 0, sizeof frame_buffer);
      } else if (index == SATURATED) {
        for (int i = 0; i < PMI_PIXELS; i++) frame_buffer[i] = 4095;
      } else {
        beamline(seed, index);
      }
      break;

    case 1:
      for (int i = 0; i < PMI_PIXELS; i++) frame_buffer[i] = (uint16_t)(prng_next(&p) >> 52);
      break;

    case 2: {
      uint16_t level = (uint16_t)(100 + splitmix64((uint64_t)(uint32_t)seed) % 3000);
      for (int i = 0; i < PMI_PIXELS; i++) frame_buffer[i] = level;
      break;
    }

    default: {
      int base = (int)(splitmix64((uint64_t)(uint32_t)seed) % 1000);
      for (int y = 0; y < PMI_PIC; y++) {
        for (int x = 0; x < PMI_PIC; x++) {
          frame_buffer[y * PMI_PIC + x] = (uint16_t)(base + (x + y) / 2 + (index & 7));
        }
      }
      break;
    }
  }
}

int pm_wl_container(int y, int x) {
  if (y < 0 || y >= PMI_PIC || x < 0 || x >= PMI_PIC) return 0;
  return frame_buffer[y * PMI_PIC + x];
}
