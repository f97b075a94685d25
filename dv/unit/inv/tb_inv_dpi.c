/* ============================================================================
 * tb_inv_dpi.c  Bundles, expected beats and checks for the inverter test
 * ============================================================================
 */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "dv/numerics/nkr_inv_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  double re;
  double im;
} cplx_t;

static cplx_t cx(double re, double im) {
  cplx_t c;
  c.re = re;
  c.im = im;
  return c;
}
static cplx_t cadd(cplx_t a, cplx_t b) { return cx(a.re + b.re, a.im + b.im); }
static cplx_t csub(cplx_t a, cplx_t b) { return cx(a.re - b.re, a.im - b.im); }
static cplx_t cmul(cplx_t a, cplx_t b) {
  return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}
static cplx_t cconj(cplx_t a) { return cx(a.re, -a.im); }
static cplx_t cscale(cplx_t a, double s) { return cx(a.re * s, a.im * s); }
static double cabs2(cplx_t a) { return sqrt(a.re * a.re + a.im * a.im); }
static cplx_t cdiv(cplx_t a, cplx_t b) {
  double d = b.re * b.re + b.im * b.im;
  return cx((a.re * b.re + a.im * b.im) / d, (a.im * b.re - a.re * b.im) / d);
}

#define TB_ANT 64
#define TB_MAX_BEATS 128
#define TB_QUEUE 64

/* ----------------------------------------------------------------------------
 * Random numbers on the seed of the run
 * ------------------------------------------------------------------------- */
static uint64_t tb_rng = 1;

static uint64_t tb_next(void) {
  tb_rng ^= tb_rng >> 12;
  tb_rng ^= tb_rng << 25;
  tb_rng ^= tb_rng >> 27;
  return tb_rng * 0x2545F4914F6CDD1Dull;
}

static double tb_unit(void) { return ((tb_next() >> 11) + 0.5) / 9007199254740992.0; }

static double tb_gauss(void) {
  return sqrt(-2.0 * log(tb_unit())) * cos(2.0 * M_PI * tb_unit());
}

/* ----------------------------------------------------------------------------
 * Bundles in flight, in the order they were sent
 * ------------------------------------------------------------------------- */
typedef struct {
  nkr_inv_in_t in;
  nkr_inv_out_t out;
  int nbeats;
  uint32_t beats[TB_MAX_BEATS][8];
  int seen;
  int errors;
  double worst_resid;
  double worst_herm;
} tb_bundle_t;

static int tb_n = 16;
static tb_bundle_t tb_make;             /* bundle being built and sent */
static uint32_t tb_gram[TB_MAX_BEATS][8];
static int tb_gram_n;
static tb_bundle_t *tb_queue[TB_QUEUE];
static int tb_q_head, tb_q_tail;
static double tb_resid_max, tb_herm_max;
static char tb_msg[256];

/* Elimination steps of the last bundles through the stages, for +trace */
#define TB_STEPS 32
static nkr_nf_t tb_steps[TB_STEPS][NKR_INV_MAX_N + 1][NKR_INV_MAX_N][NKR_INV_MAX_N];
static int tb_steps_ok[TB_STEPS];
static int tb_steps_seq;

void tb_inv_init(int n, int seed) {
  tb_n = n;
  tb_rng = 0x9E3779B97F4A7C15ull * (uint64_t)(seed + 1) + 12345;
  nkr_inv_ref_set_mant_w(24);
  nkr_inv_ref_set_mu_w(20);
  tb_q_head = tb_q_tail = 0;
  tb_resid_max = 0.0;
  tb_herm_max = 0.0;
}

static int entry_index(int n, int i, int j) { return i * n - i * (i - 1) / 2 + (j - i); }

/* ----------------------------------------------------------------------------
 * Channels and Gram matrices
 * ------------------------------------------------------------------------- */
enum {
  TB_RAYLEIGH = 0,
  TB_KRON = 1,
  TB_TWINS = 2,
  TB_ZERO_ANT = 3,
  TB_ZERO_GRAM = 4,
  TB_MAX_MAG = 5,
  TB_IMBALANCE = 6,
  TB_NEAR_ZERO_COL = 7
};

static void gram_of(int k, cplx_t h[TB_ANT][16], cplx_t g[16][16]) {
  int i, j, a;
  for (i = 0; i < k; i++) {
    for (j = 0; j < k; j++) {
      cplx_t s = cx(0, 0);
      for (a = 0; a < TB_ANT; a++) s = cadd(s, cmul(cconj(h[a][i]), h[a][j]));
      g[i][j] = s;
    }
  }
}

/* Condition number of a small Hermitian matrix by power iterations */
static double cond_db(int k, cplx_t g[16][16]) {
  cplx_t v[16], w[16], inv[16][16], m[16][32];
  double lmax = 0.0, imax = 0.0;
  int i, j, it, c;
  if (k == 1) return 0.0;
  for (i = 0; i < k; i++) {
    for (j = 0; j < k; j++) {
      m[i][j] = g[i][j];
      m[i][k + j] = cx(i == j, 0);
    }
  }
  for (c = 0; c < k; c++) {
    int p = c;
    cplx_t t;
    for (i = c + 1; i < k; i++)
      if (cabs2(m[i][c]) > cabs2(m[p][c])) p = i;
    if (cabs2(m[p][c]) == 0.0) return 400.0;
    for (j = 0; j < 2 * k; j++) {
      t = m[c][j];
      m[c][j] = m[p][j];
      m[p][j] = t;
    }
    t = cdiv(cx(1, 0), m[c][c]);
    for (j = 0; j < 2 * k; j++) m[c][j] = cmul(m[c][j], t);
    for (i = 0; i < k; i++) {
      if (i == c) continue;
      t = m[i][c];
      for (j = 0; j < 2 * k; j++) m[i][j] = csub(m[i][j], cmul(t, m[c][j]));
    }
  }
  for (i = 0; i < k; i++)
    for (j = 0; j < k; j++) inv[i][j] = m[i][k + j];
  for (c = 0; c < 2; c++) {
    double nrm = 0.0;
    for (i = 0; i < k; i++) v[i] = cx(1.0 + 0.1 * i, 0.05 * i);
    for (it = 0; it < 200; it++) {
      nrm = 0.0;
      for (i = 0; i < k; i++) {
        w[i] = cx(0, 0);
        for (j = 0; j < k; j++) w[i] = cadd(w[i], cmul(c ? inv[i][j] : g[i][j], v[j]));
        nrm += w[i].re * w[i].re + w[i].im * w[i].im;
      }
      nrm = sqrt(nrm);
      if (nrm == 0.0) return 400.0;
      for (i = 0; i < k; i++) v[i] = cscale(w[i], 1.0 / nrm);
    }
    if (c) imax = nrm; else lmax = nrm;
  }
  return 10.0 * log10(lmax * imax);
}

static void kron(int k, double rt, cplx_t hw[TB_ANT][16], cplx_t h[TB_ANT][16]) {
  int a, i, j;
  for (a = 0; a < TB_ANT; a++) {
    for (j = 0; j < k; j++) {
      cplx_t s = cx(0, 0);
      for (i = 0; i <= j; i++) {
        double l = (i == 0) ? pow(rt, j) : pow(rt, j - i) * sqrt(1.0 - rt * rt);
        s = cadd(s, cscale(hw[a][i], l));
      }
      h[a][j] = s;
    }
  }
}

/* Builds one bundle: channel model, layers, mode, scale, level and noise */
int tb_inv_make_bundle(int model, int k, int zf, int f, double level, double cond,
                       double snr_db, int flags, int floor_code, int zf_thr,
                       int mmse_thr, int gen, int bundle) {
  static cplx_t hw[TB_ANT][16], hc[TB_ANT][16];
  cplx_t g[16][16];
  nkr_inv_in_t *in = &tb_make.in;
  int a, i, j, n = tb_n;
  double sig = 0.0, sigma2;

  memset(&tb_make, 0, sizeof(tb_make));
  if (k > n) k = n;
  for (a = 0; a < TB_ANT; a++)
    for (j = 0; j < 16; j++) hw[a][j] = cx(tb_gauss() * M_SQRT1_2, tb_gauss() * M_SQRT1_2);
  if (model == TB_KRON && k > 1) {
    double lo = 0.0, hi = 0.99999;
    int it;
    for (it = 0; it < 40; it++) {
      double mid = 0.5 * (lo + hi);
      kron(k, mid, hw, hc);
      gram_of(k, hc, g);
      if (cond_db(k, g) < cond) lo = mid; else hi = mid;
    }
    kron(k, hi, hw, hc);
  } else {
    memcpy(hc, hw, sizeof(hc));
  }
  if (model == TB_TWINS && k > 1)
    for (a = 0; a < TB_ANT; a++) hc[a][1] = hc[a][0];
  if (model == TB_ZERO_ANT)
    for (j = 0; j < k; j++) hc[7][j] = cx(0, 0);
  if (model == TB_IMBALANCE && k > 1)
    for (a = 0; a < TB_ANT; a++) hc[a][k - 1] = cscale(hc[a][k - 1], 0.0316);
  if (model == TB_NEAR_ZERO_COL)
    for (a = 0; a < TB_ANT; a++) hc[a][k - 1] = cscale(hc[a][k - 1], (a == 0) ? 1e-4 : 0.0);

  /* 18-bit estimates at the requested rms level */
  in->n = n;
  for (a = 0; a < TB_ANT; a++) {
    for (j = 0; j < k; j++) {
      double re = hc[a][j].re * level, im = hc[a][j].im * level;
      if (model == TB_ZERO_GRAM) re = im = 0.0;
      if (model == TB_MAX_MAG) {
        re = ((tb_next() & 1) ? 131071.0 : -131071.0);
        im = ((tb_next() & 1) ? 131071.0 : -131071.0);
      }
      if (re > 131071.0) re = 131071.0;
      if (re < -131071.0) re = -131071.0;
      if (im > 131071.0) im = 131071.0;
      if (im < -131071.0) im = -131071.0;
      hc[a][j] = cx(round(re), round(im));
      sig += hc[a][j].re * hc[a][j].re + hc[a][j].im * hc[a][j].im;
    }
  }
  gram_of(k, hc, g);
  for (i = 0; i < n; i++) {
    for (j = i; j < n; j++) {
      int ix = entry_index(n, i, j);
      in->g_re[ix] = (i < k && j < k) ? (int64_t)llround(g[i][j].re) : 0;
      in->g_im[ix] = (i < k && j < k && i != j) ? (int64_t)llround(g[i][j].im) : 0;
    }
  }

  /* Noise variance in input LSB^2 from the SNR per estimate entry */
  sig = (k > 0) ? sig / ((double)TB_ANT * k) : 0.0;
  sigma2 = sig * ldexp(1.0, -2 * f) * pow(10.0, -snr_db / 10.0);
  in->dof = (uint32_t)(TB_ANT * (24 - (k < 24 ? k : 23)));
  in->resid = (int64_t)llround(sigma2 * 16.0 * in->dof);
  if (snr_db > 200.0) in->resid = 0;
  if (in->resid > (1ll << (NKR_INV_RESID_W - 1)) - 1) in->resid = (1ll << (NKR_INV_RESID_W - 1)) - 1;
  in->gen = (uint32_t)gen & 0x7FFFF;
  in->bundle = (uint32_t)bundle & 0xFF;
  in->snap = (uint64_t)(k & 31) | (4ull << 5) | (2ull << 8) | ((uint64_t)(f & 7) << 11) |
             ((uint64_t)(zf & 1) << 14) | ((uint64_t)(bundle & 0x1FF) << 24);
  in->flags = (uint32_t)flags & 0xFFFF;
  in->cfg_noise_floor = (uint32_t)floor_code & 0xFFFF;
  in->cfg_zf_thresh = (uint32_t)zf_thr & 0xFFFF;
  in->cfg_mmse_thresh = (uint32_t)mmse_thr & 0xFFFF;

  nkr_inv_ref_run(in, &tb_make.out);
  if (getenv("TB_INV_TRACE")) {
    printf("bundle %d: model %d K %d %s F %d resid %lld dof %u floor %04x zf %04x mmse %04x "
           "noise %04x flags %x\n",
           bundle, model, k, zf ? "ZF" : "MMSE", f, (long long)in->resid, in->dof,
           in->cfg_noise_floor, in->cfg_zf_thresh, in->cfg_mmse_thresh, tb_make.out.noise,
           tb_make.out.flags);
  }
  tb_make.nbeats = nkr_inv_ref_beats(&tb_make.out, n, tb_make.beats, TB_MAX_BEATS);
  tb_gram_n = nkr_inv_ref_gram_beats(in, tb_gram, TB_MAX_BEATS);
  return tb_gram_n;
}

/* Overrides the Gram beat count, for framing errors */
int tb_inv_gram_count(void) { return tb_gram_n; }

void tb_inv_gram_beat(int idx, svBitVecVal *beat) {
  int w;
  for (w = 0; w < 8; w++) beat[w] = tb_gram[idx][w];
}

/* The bundle now sent is expected at the output next in order */
void tb_inv_expect(int expect_body) {
  tb_bundle_t *b = (tb_bundle_t *)malloc(sizeof(tb_bundle_t));
  memcpy(b, &tb_make, sizeof(tb_bundle_t));
  if (!expect_body) {
    /* A malformed Gram stream gives a tag beat with INVALID and no noise */
    b->out.body = 0;
    b->out.flags = b->in.flags | 1u;
    b->out.noise = 0;
    b->nbeats = nkr_inv_ref_beats(&b->out, tb_n, b->beats, TB_MAX_BEATS);
  }
  tb_queue[tb_q_tail] = b;
  tb_q_tail = (tb_q_tail + 1) % TB_QUEUE;
  if (!(b->in.flags & 3u) && tb_gram_n > 1) {
    memcpy(tb_steps[tb_steps_seq % TB_STEPS], tb_make.out.step, sizeof(tb_steps[0]));
    tb_steps_ok[tb_steps_seq % TB_STEPS] = expect_body;
    tb_steps_seq++;
  }
}

int tb_inv_pending(void) { return (tb_q_tail - tb_q_head + TB_QUEUE) % TB_QUEUE; }

/* Drops every expected bundle, after a reset */
void tb_inv_flush(void) {
  tb_steps_seq = 0;
  while (tb_q_head != tb_q_tail) {
    free(tb_queue[tb_q_head]);
    tb_q_head = (tb_q_head + 1) % TB_QUEUE;
  }
}

const char *tb_inv_message(void) { return tb_msg; }

/* ----------------------------------------------------------------------------
 * Checks of the observed stream
 * ------------------------------------------------------------------------- */
static int64_t field(const uint32_t *beat, int lsb, int width, int is_signed) {
  uint64_t v = 0;
  int b;
  for (b = 0; b < width; b++) {
    int pos = lsb + b;
    v |= (uint64_t)((beat[pos >> 5] >> (pos & 31)) & 1u) << b;
  }
  if (is_signed && width < 64 && ((v >> (width - 1)) & 1u)) v |= ~0ull << width;
  return (int64_t)v;
}

/* Invariants on the observed body: Hermitian D and the residual bound */
static int check_bounds(tb_bundle_t *b, uint32_t obs[][8]) {
  int n = tb_n, mu_w = nkr_inv_ref_mu_w(), word_w = 2 * mu_w, words = 256 / word_w;
  int fb = (n + 2) / 3, rb = (n + words - 1) / words;
  int k = b->out.k_eff, f = b->out.f_scale, zf = b->out.zf;
  int csh[16], r[16], pj[16], l, j, m, wsat = (b->out.flags >> 5) & 1;
  cplx_t d[16][16];
  double s = zf ? 0.0 : nkr_nf_to_double_re(b->out.s);
  double zt = (b->in.cfg_zf_thresh & 0xFFFF) ? (b->in.cfg_zf_thresh & 0xFFFF) : 1.0;
  int errors = 0;

  for (l = 0; l < n; l++) {
    const uint32_t *beat = obs[1 + l / 3];
    int base = 85 * (l % 3);
    csh[l] = (int)field(beat, base + 0, 5, 0);
    r[l] = -(f + 18 + (int)field(beat, base + 5, 7, 0) + (int)field(beat, base + 12, 6, 0));
  }
  for (l = 0; l < n; l++) {
    for (j = 0; j < n; j++) {
      const uint32_t *beat = obs[1 + fb + l * rb + j / words];
      int base = word_w * (j % words);
      double re = (double)field(beat, base, mu_w, 1);
      double im = (double)field(beat, base + mu_w, mu_w, 1);
      d[l][j] = cscale(cx(re, im), ldexp(1.0, r[l] + csh[j]));
    }
  }
  for (j = 0; j < k; j++) {
    int64_t gjj = b->in.g_re[entry_index(n, j, j)];
    int bl = 0;
    while (bl < 63 && gjj > 0 && (gjj >> bl)) bl++;
    pj[j] = (bl + 1) / 2;
  }
  for (l = 0; l < k; l++) {
    for (j = 0; j < k; j++) {
      double hb = ldexp(1.0, r[l] + csh[j]) + ldexp(1.0, r[j] + csh[l]);
      cplx_t dev = csub(d[l][j], cconj(d[j][l]));
      double hr = fmax(fabs(dev.re), fabs(dev.im)) / hb;
      cplx_t acc = cx(0, 0);
      double bound = 0.0, lo = 0.0;
      if (hr > tb_herm_max && !wsat) tb_herm_max = hr;
      if (hr > 1.0 && !wsat) {
        snprintf(tb_msg, sizeof(tb_msg), "Hermitian bound exceeded at (%d,%d) by %.3f", l, j, hr);
        errors++;
      }
      for (m = 0; m < k; m++) {
        int a0 = m < j ? m : j, b0 = m < j ? j : m;
        int ix = entry_index(n, a0, b0);
        cplx_t g = cx((double)b->in.g_re[ix], (double)b->in.g_im[ix]);
        if (m > j) g = cconj(g);
        if (m == j) g = cx((double)b->in.g_re[ix] + s, 0.0);
        acc = cadd(acc, cmul(d[l][m], g));
        bound += (ldexp(1.0, r[l] + csh[m]) + ldexp(cabs2(d[l][m]), -16)) * cabs2(g);
      }
      if (zf) lo = zt * ldexp(1.0, 2 * pj[j] - 16);
      else if (s == 0.0) lo = ldexp(1.0, 2 * pj[j] - 16);
      acc = csub(acc, cx(l == j, 0));
      bound = 2.0 * (bound + lo * cabs2(d[l][j]));
      if (cabs2(acc) / bound > tb_resid_max && !wsat) tb_resid_max = cabs2(acc) / bound;
      if (cabs2(acc) > bound && !wsat) {
        snprintf(tb_msg, sizeof(tb_msg), "residual bound exceeded at (%d,%d) by %.3f", l, j,
                 cabs2(acc) / bound);
        errors++;
      }
    }
  }
  return errors;
}

/* One observed beat. Returns 0, or 1 on a mismatch with tb_inv_message set. */
static uint32_t tb_obs[TB_MAX_BEATS][8];

int tb_inv_check_beat(const svBitVecVal *beat, int last) {
  tb_bundle_t *b;
  int w, err = 0;
  if (tb_q_head == tb_q_tail) {
    snprintf(tb_msg, sizeof(tb_msg), "beat with no bundle expected");
    return 1;
  }
  b = tb_queue[tb_q_head];
  if (b->seen >= b->nbeats) {
    snprintf(tb_msg, sizeof(tb_msg), "bundle %u: beat %d beyond %d", b->in.bundle, b->seen,
             b->nbeats);
    err = 1;
  } else {
    for (w = 0; w < 8; w++) {
      tb_obs[b->seen][w] = beat[w];
      if (beat[w] != b->beats[b->seen][w]) {
        int bit;
        for (bit = 0; bit < 32 && !((beat[w] ^ b->beats[b->seen][w]) >> bit & 1u); bit++) {
        }
        snprintf(tb_msg, sizeof(tb_msg),
                 "bundle %u beat %d: bit %d is %u, expected %u (word %08x, expected %08x)",
                 b->in.bundle, b->seen, 32 * w + bit, (beat[w] >> bit) & 1u,
                 (b->beats[b->seen][w] >> bit) & 1u, beat[w], b->beats[b->seen][w]);
        err = 1;
        break;
      }
    }
  }
  if ((b->seen == b->nbeats - 1) != (last != 0) && !err) {
    snprintf(tb_msg, sizeof(tb_msg), "bundle %u beat %d: last is %d", b->in.bundle, b->seen,
             last);
    err = 1;
  }
  b->seen++;
  b->errors += err;
  if (last) {
    if (!b->errors && b->out.body && b->nbeats > 1) err |= check_bounds(b, tb_obs);
    free(b);
    tb_q_head = (tb_q_head + 1) % TB_QUEUE;
  }
  return err;
}

double tb_inv_resid_max(void) { return tb_resid_max; }
double tb_inv_herm_max(void) { return tb_herm_max; }
int tb_inv_last_flags(void) { return (int)tb_make.out.flags; }

/* Entry (row, col) at the input of step k of the bundle built last */
void tb_inv_step_entry(int seq, int k, int row, int col, int *re, int *im, int *e) {
  nkr_nf_t x = tb_steps[seq % TB_STEPS][k][row][col];
  /* A malformed stream has no model steps to compare */
  if (!tb_steps_ok[seq % TB_STEPS]) x.e = 1 << 20;
  *re = (int)x.re;
  *im = (int)x.im;
  *e = x.e;
}

#ifdef __cplusplus
}
#endif
