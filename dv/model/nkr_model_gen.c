/* ============================================================================
 * nkr_model_gen.c  Channels, noise, symbols and pilots for the tests
 * ============================================================================
 */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "nkr_model.h"

#define NL NKR_M_MAX_LAYERS
#define NA NKR_M_MAX_ANT
#define NB NKR_M_MAX_BUNDLES

/* Scenario knobs: name, default. Channel types: 0 Rayleigh, 1 Kronecker. */
typedef struct {
  const char *name;
  double value;
} knob_t;

static const knob_t knob_defaults[] = {
    {"k", 4},            {"l", 4},           {"p", 2},           {"prb_first", 0},
    {"prb_count", 4},    {"chan", 0},        {"cond_db", 0},     {"rho_rx", 0.5},
    {"rho_tx", 0.3},     {"snr_db", 20},     {"rms_dbfs", -18},  {"mod", 4},
    {"twin_a", -1},      {"twin_b", -1},     {"sat_ant", -1},    {"sat_count", 0},
    {"sat_db", 30},      {"zero_ant", -1},   {"gain_mode", 0},   {"gain_ref", 0},
    {"weak_layer", -1},  {"weak_db", 0},     {"same_bundles", 0}, {"data_sat", 0},
};

#define KNOBS ((int)(sizeof(knob_defaults) / sizeof(knob_defaults[0])))

struct nkr_gen {
  int antennas;
  int layers;
  uint64_t rng[4];
  double knob[KNOBS];

  /* Slot state */
  nkr_cd_t *h;        /* [bundle][antenna][layer] */
  int nb;
  double alpha;
  double pilot_power;
  double cond_worst;
  int gain[NKR_M_LANES];
  uint32_t pilot[NKR_M_PILOTS];
  int pilot_ready;
};

/* ============================================================================
 * Random numbers (xoshiro256**)
 * ========================================================================= */
static uint64_t rotl(uint64_t x, int k)
{
  return (x << k) | (x >> (64 - k));
}

static uint64_t rng_next(nkr_gen_t *g)
{
  uint64_t *s = g->rng;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double rng_uniform(nkr_gen_t *g)
{
  return ((double)(rng_next(g) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double rng_gauss(nkr_gen_t *g)
{
  double u1 = rng_uniform(g);
  double u2 = rng_uniform(g);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* Complex normal with unit variance */
static nkr_cd_t rng_cn(nkr_gen_t *g)
{
  nkr_cd_t c;
  c.re = rng_gauss(g) * M_SQRT1_2;
  c.im = rng_gauss(g) * M_SQRT1_2;
  return c;
}

static void rng_seed(nkr_gen_t *g, uint64_t seed)
{
  uint64_t z = seed + 0x9E3779B97F4A7C15ull;
  for (int i = 0; i < 4; i++) {
    z += 0x9E3779B97F4A7C15ull;
    uint64_t x = z;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    g->rng[i] = x ^ (x >> 31);
  }
}

/* ============================================================================
 * Knobs
 * ========================================================================= */
static int knob_index(const char *key)
{
  for (int i = 0; i < KNOBS; i++) {
    if (strcmp(knob_defaults[i].name, key) == 0) return i;
  }
  return -1;
}

#define KNOB(g, name) ((g)->knob[knob_index(name)])

int nkr_gen_set(nkr_gen_t *g, const char *key, double value)
{
  int i = knob_index(key);
  if (i < 0) return -1;
  g->knob[i] = value;
  return 0;
}

double nkr_gen_get(const nkr_gen_t *g, const char *key)
{
  if (strcmp(key, "pilot_power") == 0) return g->pilot_power;
  if (strcmp(key, "alpha") == 0) return g->alpha;

  /* Noise variance of a sample with its lane gain at the reference,
   * quantization included */
  if (strcmp(key, "noise_power") == 0)
    return g->alpha * g->alpha * pow(10.0, -KNOB(g, "snr_db") / 10.0) + 1.0 / 6.0;
  if (strcmp(key, "cond_db") == 0 && g->h) return g->cond_worst;
  int i = knob_index(key);
  return i < 0 ? 0.0 : g->knob[i];
}

double nkr_gen_pilot_power(const nkr_gen_t *g)
{
  return g->pilot_power;
}

double nkr_gen_slot_cond_db(const nkr_gen_t *g)
{
  return g->cond_worst;
}

nkr_gen_t *nkr_gen_new(int antennas, int layers, uint32_t seed)
{
  nkr_gen_t *g = (nkr_gen_t *)calloc(1, sizeof(nkr_gen_t));
  g->antennas = antennas;
  g->layers = layers;
  for (int i = 0; i < KNOBS; i++) g->knob[i] = knob_defaults[i].value;
  rng_seed(g, seed);
  return g;
}

void nkr_gen_free(nkr_gen_t *g)
{
  if (!g) return;
  free(g->h);
  free(g);
}

/* ============================================================================
 * Pilots
 * ========================================================================= */
static void pilots_draw(nkr_gen_t *g)
{
  for (int k = 0; k < NKR_M_PILOTS; k++) {
    double th = 2.0 * M_PI * rng_uniform(g);
    int32_t pr = (int32_t)lround(16384.0 * cos(th));
    int32_t pi = (int32_t)lround(16384.0 * sin(th));
    g->pilot[k] = ((uint32_t)(uint16_t)pi << 16) | (uint32_t)(uint16_t)pr;
  }
  g->pilot_ready = 1;
}

uint32_t nkr_gen_pilot(nkr_gen_t *g, int sc)
{
  if (!g->pilot_ready) pilots_draw(g);
  return g->pilot[sc & (NKR_M_PILOTS - 1)];
}

/* ============================================================================
 * Channels
 * ========================================================================= */
static nkr_cd_t *h_at(nkr_gen_t *g, int b, int a, int l)
{
  return &g->h[((size_t)b * NA + a) * NL + l];
}

/* Columns of x (rows x cols, leading dimension ld) made orthonormal */
static void orthonormalize(nkr_cd_t *x, int rows, int cols, int ld)
{
  for (int c = 0; c < cols; c++) {
    for (int p = 0; p < c; p++) {
      nkr_cd_t dot = {0.0, 0.0};
      for (int r = 0; r < rows; r++) {
        nkr_cd_t u = x[r * ld + p], v = x[r * ld + c];
        dot.re += u.re * v.re + u.im * v.im;
        dot.im += u.re * v.im - u.im * v.re;
      }
      for (int r = 0; r < rows; r++) {
        nkr_cd_t u = x[r * ld + p];
        x[r * ld + c].re -= dot.re * u.re - dot.im * u.im;
        x[r * ld + c].im -= dot.re * u.im + dot.im * u.re;
      }
    }
    double n = 0.0;
    for (int r = 0; r < rows; r++) n += x[r * ld + c].re * x[r * ld + c].re + x[r * ld + c].im * x[r * ld + c].im;
    n = sqrt(n);
    for (int r = 0; r < rows; r++) {
      x[r * ld + c].re /= n;
      x[r * ld + c].im /= n;
    }
  }
}

/* Lower Cholesky factor of the exponential correlation rho^|i-j| */
static void exp_corr_factor(double rho, int n, double *lf)
{
  memset(lf, 0, sizeof(double) * n * n);
  for (int j = 0; j < n; j++) {
    double s = 1.0;
    for (int k = 0; k < j; k++) s -= lf[j * n + k] * lf[j * n + k];
    lf[j * n + j] = sqrt(s > 0.0 ? s : 0.0);
    for (int i = j + 1; i < n; i++) {
      double v = pow(rho, i - j);
      for (int k = 0; k < j; k++) v -= lf[i * n + k] * lf[j * n + k];
      lf[i * n + j] = lf[j * n + j] > 0.0 ? v / lf[j * n + j] : 0.0;
    }
  }
}

static void channel_draw(nkr_gen_t *g, int b, int k)
{
  const int na = g->antennas;
  static nkr_cd_t w[NA * NL];
  static nkr_cd_t t[NA * NL];
  static double lr[NA * NA];
  double lt[NL * NL];

  for (int a = 0; a < na; a++) {
    for (int l = 0; l < k; l++) w[a * NL + l] = rng_cn(g);
  }

  /* Kronecker: Lr * Hw * Lt^T with exponential correlation */
  if ((int)KNOB(g, "chan") == 1) {
    exp_corr_factor(KNOB(g, "rho_rx"), na, lr);
    exp_corr_factor(KNOB(g, "rho_tx"), k, lt);
    for (int a = 0; a < na; a++) {
      for (int l = 0; l < k; l++) {
        nkr_cd_t acc = {0.0, 0.0};
        for (int r = 0; r <= a; r++) {
          acc.re += lr[a * na + r] * w[r * NL + l].re;
          acc.im += lr[a * na + r] * w[r * NL + l].im;
        }
        t[a * NL + l] = acc;
      }
    }
    for (int a = 0; a < na; a++) {
      for (int l = 0; l < k; l++) {
        nkr_cd_t acc = {0.0, 0.0};
        for (int m = 0; m <= l; m++) {
          acc.re += t[a * NL + m].re * lt[l * k + m];
          acc.im += t[a * NL + m].im * lt[l * k + m];
        }
        w[a * NL + l] = acc;
      }
    }
  }

  /* Target Gram condition number: H = U S V^H with U from the channel */
  double cond = KNOB(g, "cond_db");
  if (cond > 0.0 && k > 1) {
    nkr_cd_t v[NL * NL];
    double sv[NL];
    orthonormalize(w, na, k, NL);
    for (int i = 0; i < k * k; i++) v[i] = rng_cn(g);
    orthonormalize(v, k, k, k);
    double total = 0.0;
    for (int i = 0; i < k; i++) {
      sv[i] = pow(10.0, -cond / 20.0 * i / (k - 1));
      total += sv[i] * sv[i];
    }
    double scale = sqrt((double)na * k / total);
    for (int a = 0; a < na; a++) {
      for (int l = 0; l < k; l++) {
        nkr_cd_t acc = {0.0, 0.0};
        for (int i = 0; i < k; i++) {
          nkr_cd_t u = w[a * NL + i];
          nkr_cd_t vc = v[l * k + i];
          vc.im = -vc.im;
          acc.re += sv[i] * (u.re * vc.re - u.im * vc.im);
          acc.im += sv[i] * (u.re * vc.im + u.im * vc.re);
        }
        t[a * NL + l].re = acc.re * scale;
        t[a * NL + l].im = acc.im * scale;
      }
    }
    memcpy(w, t, sizeof(w[0]) * na * NL);
  }

  /* Identical users and a weak layer */
  int ta = (int)KNOB(g, "twin_a"), tb = (int)KNOB(g, "twin_b");
  if (ta >= 0 && tb >= 0 && ta < k && tb < k) {
    for (int a = 0; a < na; a++) w[a * NL + tb] = w[a * NL + ta];
  }
  int wl = (int)KNOB(g, "weak_layer");
  if (wl >= 0 && wl < k) {
    double s = pow(10.0, -KNOB(g, "weak_db") / 20.0);
    for (int a = 0; a < na; a++) {
      w[a * NL + wl].re *= s;
      w[a * NL + wl].im *= s;
    }
  }

  for (int a = 0; a < na; a++) {
    for (int l = 0; l < NL; l++) {
      nkr_cd_t z = {0.0, 0.0};
      *h_at(g, b, a, l) = l < k ? w[a * NL + l] : z;
    }
  }

  /* Condition number of the drawn Gram */
  nkr_cd_t gram[NL * NL];
  for (int i = 0; i < k; i++) {
    for (int j = 0; j < k; j++) {
      nkr_cd_t acc = {0.0, 0.0};
      for (int a = 0; a < na; a++) {
        nkr_cd_t x = w[a * NL + i], y = w[a * NL + j];
        acc.re += x.re * y.re + x.im * y.im;
        acc.im += x.re * y.im - x.im * y.re;
      }
      gram[i * k + j] = acc;
    }
  }
  double c = nkr_ref_cond_db(k, gram);
  if (c > g->cond_worst) g->cond_worst = c;
}

void nkr_gen_new_slot(nkr_gen_t *g)
{
  const int na = g->antennas;
  const int k = (int)KNOB(g, "k");
  const int l_cov = (int)KNOB(g, "l");
  const int p = (int)KNOB(g, "p");
  const int count = (int)KNOB(g, "prb_count");
  int nb = count / p;
  if (nb < 1) nb = 1;

  if (!g->pilot_ready) pilots_draw(g);
  free(g->h);
  g->h = (nkr_cd_t *)calloc((size_t)nb * NA * NL, sizeof(nkr_cd_t));
  g->nb = nb;
  g->cond_worst = 0.0;
  for (int b = 0; b < nb; b++) {
    if (b > 0 && KNOB(g, "same_bundles") != 0.0) {
      memcpy(h_at(g, b, 0, 0), h_at(g, 0, 0, 0), sizeof(nkr_cd_t) * NA * NL);
      continue;
    }
    channel_draw(g, b, k);
  }

  /* Amplitude for the target data RMS, and the pilot power it gives */
  double n0 = pow(10.0, -KNOB(g, "snr_db") / 10.0);
  double sig = 0.0;
  double pil = 0.0;
  int groups = (k + l_cov - 1) / l_cov;
  for (int b = 0; b < nb; b++) {
    for (int a = 0; a < na; a++) {
      for (int l = 0; l < k; l++) {
        nkr_cd_t v = *h_at(g, b, a, l);
        sig += v.re * v.re + v.im * v.im;
        pil += (v.re * v.re + v.im * v.im) / groups;
      }
    }
  }
  sig /= (double)nb * na;
  pil /= (double)nb * na;
  double target = 32768.0 * 32768.0 * pow(10.0, KNOB(g, "rms_dbfs") / 10.0);
  g->alpha = sqrt(target / (sig + n0));
  g->pilot_power = g->alpha * g->alpha * (pil + n0);

  /* Lane gain exponents */
  int gref = (int)KNOB(g, "gain_ref");
  for (int i = 0; i < NKR_M_LANES; i++) {
    if (KNOB(g, "gain_mode") != 0.0) {
      int v = gref + (int)(rng_next(g) % 6) - 2;
      if (v < 0) v = 0;
      if (v > 15) v = 15;
      g->gain[i] = v;
    } else {
      g->gain[i] = gref;
    }
  }
}

/* ============================================================================
 * Samples
 * ========================================================================= */
static double qam_level(nkr_gen_t *g, int bits)
{
  int side = 1 << (bits / 2);
  int v = (int)(rng_next(g) % (uint64_t)side);
  return 2.0 * v - (side - 1);
}

static int32_t quantize(double v)
{
  double r = floor(v + 0.5);
  if (r > 32767.0) r = 32767.0;
  if (r < -32768.0) r = -32768.0;
  return (int32_t)r;
}

int nkr_gen_re(nkr_gen_t *g, uint32_t tag, int pilot, uint32_t beats[][NKR_M_DATA_WORDS],
               uint32_t *user)
{
  const int na = g->antennas;
  const int k = (int)KNOB(g, "k");
  const int l_cov = (int)KNOB(g, "l");
  const int p = (int)KNOB(g, "p");
  const int first = (int)KNOB(g, "prb_first");
  const int count = (int)KNOB(g, "prb_count");
  const int bits = (int)KNOB(g, "mod");
  const int nbeats = na / NKR_M_LANES;
  int sc = (int)(tag >> 19);

  if (!g->h) nkr_gen_new_slot(g);

  /* Bundle and cover position, clamped for subcarriers outside the range */
  int lo = first * 12;
  int rel = sc - lo;
  if (rel < 0) rel = 0;
  if (rel >= count * 12) rel = count * 12 - 1;
  int b = rel / (12 * p);
  if (b >= g->nb) b = g->nb - 1;
  int pos = rel - b * 12 * p;
  int groups = (k + l_cov - 1) / l_cov;
  int blk = pos / l_cov;
  int i = pos % l_cov;
  int grp = blk % groups;

  /* Transmitted vector */
  nkr_cd_t x[NL];
  double qam_scale = 1.0 / sqrt(2.0 * ((1 << bits) - 1) / 3.0);
  uint32_t pv = nkr_gen_pilot(g, sc);
  double p_re = (int16_t)(pv & 0xFFFFu) / 16384.0;
  double p_im = (int16_t)(pv >> 16) / 16384.0;
  for (int l = 0; l < NL; l++) {
    x[l].re = 0.0;
    x[l].im = 0.0;
    if (l >= k) continue;
    if (pilot) {
      int c = l % l_cov;
      if (l / l_cov != grp) continue;
      double w = (__builtin_popcount((unsigned)(c & i)) & 1) ? -1.0 : 1.0;
      x[l].re = w * p_re;
      x[l].im = w * p_im;
    } else {
      x[l].re = qam_level(g, bits) * qam_scale;
      x[l].im = qam_level(g, bits) * qam_scale;
    }
  }

  /* Received samples, raw before the lane gain */
  double n_sd = sqrt(pow(10.0, -KNOB(g, "snr_db") / 10.0));
  int sat_ant = (int)KNOB(g, "sat_ant");
  int sat_cnt = (int)KNOB(g, "sat_count");
  int data_sat = KNOB(g, "data_sat") != 0.0;
  double sat_gain = pow(10.0, KNOB(g, "sat_db") / 20.0);
  int gref = (int)KNOB(g, "gain_ref");
  memset(beats, 0, sizeof(uint32_t) * NKR_M_DATA_WORDS * nbeats);
  for (int a = 0; a < na; a++) {
    nkr_cd_t acc = {0.0, 0.0};
    for (int l = 0; l < k; l++) {
      nkr_cd_t h = *h_at(g, b, a, l);
      acc.re += h.re * x[l].re - h.im * x[l].im;
      acc.im += h.re * x[l].im + h.im * x[l].re;
    }
    nkr_cd_t n = rng_cn(g);
    acc.re = g->alpha * (acc.re + n_sd * n.re);
    acc.im = g->alpha * (acc.im + n_sd * n.im);
    if (sat_ant >= 0 && a >= sat_ant && a < sat_ant + sat_cnt && (pilot || data_sat)) {
      acc.re *= sat_gain;
      acc.im *= sat_gain;
    }
    if (a == (int)KNOB(g, "zero_ant")) {
      acc.re = 0.0;
      acc.im = 0.0;
    }
    int lane = a % NKR_M_LANES;
    double scale = ldexp(1.0, gref - g->gain[lane]);
    int32_t ri = quantize(acc.re * scale);
    int32_t rq = quantize(acc.im * scale);
    beats[a / NKR_M_LANES][lane] = ((uint32_t)(uint16_t)rq << 16) | (uint32_t)(uint16_t)ri;
  }

  memset(user, 0, sizeof(uint32_t) * NKR_M_IN_WORDS);
  user[0] = tag & 0x7FFFFFFFu;
  for (int lane = 0; lane < NKR_M_LANES; lane++) {
    user[1 + lane / 8] |= (uint32_t)(g->gain[lane] & 15) << (4 * (lane % 8));
  }
  return nbeats;
}
