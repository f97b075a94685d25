/* ============================================================================
 * nkr_numerics.c  Inverter numerics study against double precision
 * ============================================================================
 */
#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nkr_inv_ref.h"

typedef double complex cplx;

#define MAX_ANT 256
#define MAX_K 16
#define N_LAYERS 16
#define BUNDLE_SC 24
#define COVER_L 4
#define DATA_RE 192
#define BOUND_D 16

/* ----------------------------------------------------------------------------
 * Random numbers, fixed seeds
 * ------------------------------------------------------------------------- */
static uint64_t rng_state = 1;

static void rng_seed(uint64_t s) { rng_state = s * 0x9E3779B97F4A7C15ull + 1; }

static uint64_t rng_next(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 0x2545F4914F6CDD1Dull;
}

static double rng_unit(void) {
  return ((rng_next() >> 11) + 0.5) / 9007199254740992.0;
}

static double rng_gauss(void) {
  return sqrt(-2.0 * log(rng_unit())) * cos(2.0 * M_PI * rng_unit());
}

static cplx rng_cgauss(void) {
  return (rng_gauss() + I * rng_gauss()) * M_SQRT1_2;
}

/* ----------------------------------------------------------------------------
 * Small dense complex algebra
 * ------------------------------------------------------------------------- */
/* Eigenvalues of a Hermitian matrix by cyclic Jacobi, for condition numbers */
static void heig(int n, cplx a0[MAX_K][MAX_K], double *lmin, double *lmax) {
  cplx a[MAX_K][MAX_K];
  int i, j, p, q, sweep;
  memcpy(a, a0, sizeof(a));
  for (sweep = 0; sweep < 60; sweep++) {
    double off = 0.0;
    for (p = 0; p < n; p++) {
      for (q = p + 1; q < n; q++) off += cabs(a[p][q]) * cabs(a[p][q]);
    }
    if (off < 1e-26) break;
    for (p = 0; p < n; p++) {
      for (q = p + 1; q < n; q++) {
        double app = creal(a[p][p]), aqq = creal(a[q][q]);
        double apq = cabs(a[p][q]), theta, c, s;
        cplx ph;
        if (apq < 1e-300) continue;
        ph = a[p][q] / apq;
        theta = 0.5 * atan2(2.0 * apq, aqq - app);
        c = cos(theta);
        s = sin(theta);
        for (i = 0; i < n; i++) {
          cplx aip = a[i][p], aiq = a[i][q];
          a[i][p] = c * aip - s * conj(ph) * aiq;
          a[i][q] = s * ph * aip + c * aiq;
        }
        for (j = 0; j < n; j++) {
          cplx apj = a[p][j], aqj = a[q][j];
          a[p][j] = c * apj - s * ph * aqj;
          a[q][j] = s * conj(ph) * apj + c * aqj;
        }
      }
    }
  }
  *lmin = 1e300;
  *lmax = -1e300;
  for (i = 0; i < n; i++) {
    double v = creal(a[i][i]);
    if (v < *lmin) *lmin = v;
    if (v > *lmax) *lmax = v;
  }
}

/* ----------------------------------------------------------------------------
 * Channels
 * ------------------------------------------------------------------------- */
enum { CH_RAYLEIGH, CH_KRON, CH_TWINS, CH_DEAD_ANT, CH_IMBALANCE };

static const char *channel_name[] = {"Rayleigh", "Kronecker", "two identical",
                                     "zero antenna", "imbalance 30 dB"};

typedef struct {
  int ant;
  int k;
  int channel;
  double cond_db;  /* Kronecker target */
  double dbfs;
  double snr_db;
  int zf;
  int f_min;
  int floor_code;
  int mmse_thr;   /* 0 means the reset value 2.0 */
} case_t;

static double gram_cond_db(int na, int k, cplx h[MAX_ANT][MAX_K]) {
  cplx g[MAX_K][MAX_K];
  double lmin, lmax;
  int i, j, a;
  if (k == 1) return 0.0;
  for (i = 0; i < k; i++) {
    for (j = 0; j < k; j++) {
      cplx s = 0;
      for (a = 0; a < na; a++) s += conj(h[a][i]) * h[a][j];
      g[i][j] = s;
    }
  }
  heig(k, g, &lmin, &lmax);
  if (lmin <= 0) return 400.0;
  return 10.0 * log10(lmax / lmin);
}

/* Kronecker channel with exponential correlation, receive 0.5, transmit rt */
static void kron_channel(int na, int k, double rt, cplx hw[MAX_ANT][MAX_K],
                         cplx h[MAX_ANT][MAX_K]) {
  static double lr[MAX_ANT][MAX_ANT];
  double lt[MAX_K][MAX_K];
  cplx tmp[MAX_ANT][MAX_K];
  int i, j, a;
  /* Cholesky factors of rho^|i-j| have a closed form */
  for (i = 0; i < na; i++) {
    for (j = 0; j < na; j++) {
      lr[i][j] = (j > i) ? 0.0
                 : (j == 0) ? pow(0.5, i)
                            : pow(0.5, i - j) * sqrt(1.0 - 0.25);
    }
  }
  for (i = 0; i < k; i++) {
    for (j = 0; j < k; j++) {
      lt[i][j] = (j > i) ? 0.0
                 : (j == 0) ? pow(rt, i)
                            : pow(rt, i - j) * sqrt(1.0 - rt * rt);
    }
  }
  for (a = 0; a < na; a++) {
    for (j = 0; j < k; j++) {
      cplx s = 0;
      for (i = 0; i <= a; i++) s += lr[a][i] * hw[i][j];
      tmp[a][j] = s;
    }
  }
  for (a = 0; a < na; a++) {
    for (j = 0; j < k; j++) {
      cplx s = 0;
      for (i = 0; i <= j; i++) s += tmp[a][i] * lt[j][i];
      h[a][j] = s;
    }
  }
}

static void make_channel(const case_t *c, cplx h[MAX_ANT][MAX_K]) {
  static cplx hw[MAX_ANT][MAX_K];
  int a, l;
  for (a = 0; a < c->ant; a++) {
    for (l = 0; l < c->k; l++) hw[a][l] = rng_cgauss();
  }
  if (c->channel == CH_KRON && c->k > 1) {
    double lo = 0.0, hi = 0.99999;
    int it;
    for (it = 0; it < 50; it++) {
      double mid = 0.5 * (lo + hi);
      kron_channel(c->ant, c->k, mid, hw, h);
      if (gram_cond_db(c->ant, c->k, h) < c->cond_db)
        lo = mid;
      else
        hi = mid;
    }
    kron_channel(c->ant, c->k, hi, hw, h);
  } else {
    for (a = 0; a < c->ant; a++) {
      for (l = 0; l < c->k; l++) h[a][l] = hw[a][l];
    }
  }
  if (c->channel == CH_TWINS && c->k > 1) {
    for (a = 0; a < c->ant; a++) h[a][1] = h[a][0];
  }
  if (c->channel == CH_DEAD_ANT) {
    for (l = 0; l < c->k; l++) h[5][l] = 0;
  }
  if (c->channel == CH_IMBALANCE && c->k > 1) {
    for (a = 0; a < c->ant; a++) h[a][c->k - 1] *= pow(10.0, -1.5);
  }
}

/* ----------------------------------------------------------------------------
 * Fixed-point blocks, architecture section 3
 * ------------------------------------------------------------------------- */
static int64_t rnd_s(int64_t x, int s) {
  if (s <= 0) return x << (-s);
  return (x + (1ll << (s - 1))) >> s;
}

static int64_t sat_s(int64_t x, int w) {
  int64_t m = (1ll << (w - 1)) - 1;
  return x > m ? m : (x < -m ? -m : x);
}

static int64_t wrap_s(int64_t x, int w) {
  int64_t m = 1ll << w;
  x &= m - 1;
  return (x >= (m >> 1)) ? x - m : x;
}

static int bitlen64(uint64_t x) {
  int n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

static int walsh(int c, int i) { return __builtin_popcount(c & i) & 1 ? -1 : 1; }

/* The estimate scale rule from the measured mean input power per sample */
static int f_rule(double pin, int f_min) {
  int f = (int)floor(15.0 - 0.5 * log2(pin > 1.0 ? pin : 1.0));
  if (f < f_min) f = f_min;
  if (f > 6) f = 6;
  return f;
}

/* Double-precision inverse by the sweep, with the ZF pivot clamp of the
 * algorithm so that rank-deficient ZF bundles have a defined reference. The
 * clamp never acts on a regular matrix. */
static void ref_inverse(int n, cplx a[MAX_K][MAX_K], int zf, int f,
                        cplx g[MAX_K][MAX_K]) {
  int i, j, k;
  (void)f;
  for (k = 0; k < n; k++) {
    double p = creal(a[k][k]);
    if (zf) {
      double gkk = creal(g[k][k]) * ldexp(1.0, 2 * f);
      int pk = gkk > 0 ? (bitlen64((uint64_t)llround(gkk)) + 1) / 2 : 0;
      double lo = 16.0 * ldexp(1.0, 2 * pk - 16 - 2 * f);
      if (p < lo) p = lo;
    } else if (p <= 0) {
      p = 1e-300;
    }
    for (i = 0; i < n; i++) {
      if (i == k) continue;
      for (j = 0; j < n; j++) {
        if (j == k) continue;
        a[i][j] -= a[i][k] * a[k][j] / p;
      }
    }
    for (i = 0; i < n; i++) {
      if (i == k) continue;
      a[i][k] /= p;
      a[k][i] /= p;
    }
    a[k][k] = -1.0 / p;
  }
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) a[i][j] = -a[i][j];
}

/* ----------------------------------------------------------------------------
 * One bundle through the fixed-point chain and the double reference
 * ------------------------------------------------------------------------- */
typedef struct {
  double err_worst_db;   /* worst layer, bias-free output error */
  double err_mean;       /* mean over layers, linear */
  double est_worst_db;   /* worst layer with estimate rounding only */
  double flt_worst_db;   /* worst layer with the unrounded float D */
  double sinr_err_db;    /* worst |error| for reference SINR <= 30 dB */
  double resid_ratio;    /* residual over the stated bound */
  double herm_ratio;     /* Hermitian deviation over its bound */
  int est_sat;
  int weight_sat;
  int out_sat;
  int flags;
  int f;
  double cond_db;
} result_t;

static void run_bundle(const case_t *c, result_t *res) {
  static cplx hch[MAX_ANT][MAX_K];
  static int16_t yp_i[BUNDLE_SC][MAX_ANT], yp_q[BUNDLE_SC][MAX_ANT];
  static int16_t yd_i[DATA_RE][MAX_ANT], yd_q[DATA_RE][MAX_ANT];
  static cplx xd[DATA_RE][MAX_K];
  static int32_t pil_i[BUNDLE_SC], pil_q[BUNDLE_SC];
  static int64_t h_i[MAX_ANT][N_LAYERS], h_q[MAX_ANT][N_LAYERS];
  static cplx hd[MAX_ANT][MAX_K];
  static int64_t a_i[N_LAYERS][MAX_ANT], a_q[N_LAYERS][MAX_ANT];
  static nkr_inv_in_t in;
  static nkr_inv_out_t out;
  int na = c->ant, k = c->k;
  int groups = (k + COVER_L - 1) / COVER_L, blocks = BUNDLE_SC / COVER_L;
  int ng[MAX_K], recip_n[MAX_K];
  double sig_pow = 0.0, noise_var, scale, pin = 0.0;
  int a, l, sc, re, j, f;
  int64_t resid = 0;
  uint32_t dof;
  double sigma2_d;
  cplx gd[MAX_K][MAX_K], dd[MAX_K][MAX_K], dn[MAX_K][MAX_K];
  double mu_d[MAX_K], sinr_d[MAX_K];

  memset(res, 0, sizeof(*res));
  make_channel(c, hch);
  res->cond_db = gram_cond_db(na, k, hch);

  /* Scale channel and noise to the target input level and SNR */
  for (a = 0; a < na; a++) {
    for (l = 0; l < k; l++) sig_pow += creal(hch[a][l] * conj(hch[a][l]));
  }
  sig_pow /= na;
  noise_var = sig_pow * pow(10.0, -c->snr_db / 10.0);
  scale = 32767.0 * pow(10.0, c->dbfs / 20.0) / sqrt(sig_pow + noise_var);

  /* Pilot symbol, QPSK pilot values in Q1.14 */
  for (sc = 0; sc < BUNDLE_SC; sc++) {
    int q = (int)(rng_next() & 3);
    pil_i[sc] = (q & 1) ? -11585 : 11585;
    pil_q[sc] = (q & 2) ? -11585 : 11585;
  }
  for (sc = 0; sc < BUNDLE_SC; sc++) {
    int blk = sc / COVER_L, i = sc % COVER_L, g = blk % groups;
    cplx pv = (pil_i[sc] + I * pil_q[sc]) / 16384.0;
    for (a = 0; a < na; a++) {
      cplx y = 0;
      for (l = g * COVER_L; l < (g + 1) * COVER_L && l < k; l++) {
        y += hch[a][l] * pv * walsh(l - g * COVER_L, i);
      }
      y = scale * (y + sqrt(noise_var) * rng_cgauss());
      if (c->channel == CH_DEAD_ANT && a == 5) y = 0;
      yp_i[sc][a] = (int16_t)sat_s(llround(creal(y)), 16);
      yp_q[sc][a] = (int16_t)sat_s(llround(cimag(y)), 16);
    }
  }

  /* Data REs */
  for (re = 0; re < DATA_RE; re++) {
    for (l = 0; l < k; l++) {
      xd[re][l] = (((rng_next() & 1) ? 1.0 : -1.0) +
                   I * ((rng_next() & 1) ? 1.0 : -1.0)) * M_SQRT1_2;
    }
    for (a = 0; a < na; a++) {
      cplx y = 0;
      for (l = 0; l < k; l++) y += hch[a][l] * xd[re][l];
      y = scale * (y + sqrt(noise_var) * rng_cgauss());
      if (c->channel == CH_DEAD_ANT && a == 5) y = 0;
      yd_i[re][a] = (int16_t)sat_s(llround(creal(y)), 16);
      yd_q[re][a] = (int16_t)sat_s(llround(cimag(y)), 16);
      pin += (double)yd_i[re][a] * yd_i[re][a] +
             (double)yd_q[re][a] * yd_q[re][a];
    }
  }
  pin /= (double)DATA_RE * na;
  f = f_rule(pin, c->f_min);
  res->f = f;

  /* Estimation, section 3.2 */
  for (l = 0; l < k; l++) {
    int g = l / COVER_L, blk;
    ng[l] = 0;
    for (blk = 0; blk < blocks; blk++) ng[l] += (blk % groups == g);
    recip_n[l] = (int)floor(16777216.0 / (COVER_L * ng[l]) + 0.5);
  }
  for (a = 0; a < na; a++) {
    int64_t zsum = 0;
    for (sc = 0; sc < BUNDLE_SC; sc++) {
      int64_t zi = sat_s(rnd_s((int64_t)pil_i[sc] * yp_i[sc][a] +
                                   (int64_t)pil_q[sc] * yp_q[sc][a], 12), 19);
      int64_t zq = sat_s(rnd_s((int64_t)pil_i[sc] * yp_q[sc][a] -
                                   (int64_t)pil_q[sc] * yp_i[sc][a], 12), 19);
      zsum += zi * zi + zq * zq;
    }
    resid += zsum;
    for (l = 0; l < N_LAYERS; l++) {
      h_i[a][l] = 0;
      h_q[a][l] = 0;
    }
    for (l = 0; l < k; l++) {
      int g = l / COVER_L, cc = l % COVER_L;
      int64_t si = 0, sq = 0;
      double complex sd = 0;
      for (sc = 0; sc < BUNDLE_SC; sc++) {
        int blk = sc / COVER_L, i = sc % COVER_L;
        int64_t zi, zq;
        cplx pv;
        if (blk % groups != g) continue;
        zi = sat_s(rnd_s((int64_t)pil_i[sc] * yp_i[sc][a] +
                             (int64_t)pil_q[sc] * yp_q[sc][a], 12), 19);
        zq = sat_s(rnd_s((int64_t)pil_i[sc] * yp_q[sc][a] -
                             (int64_t)pil_q[sc] * yp_i[sc][a], 12), 19);
        si += walsh(cc, i) * zi;
        sq += walsh(cc, i) * zq;
        pv = (pil_i[sc] + I * pil_q[sc]) / 16384.0;
        sd += walsh(cc, i) * conj(pv) * (yp_i[sc][a] + I * yp_q[sc][a]);
      }
      {
        int64_t hi = rnd_s(si * recip_n[l], 26 - f);
        int64_t hq = rnd_s(sq * recip_n[l], 26 - f);
        if (hi > 131071 || hi < -131071 || hq > 131071 || hq < -131071) {
          res->est_sat++;
        }
        h_i[a][l] = sat_s(hi, 18);
        h_q[a][l] = sat_s(hq, 18);
        /* |S|^2 * RECIP reaches 2^68 at full scale, beyond 64 bits */
        resid -= (int64_t)((((__int128)(si * si + sq * sq)) * recip_n[l] +
                            ((__int128)1 << 23)) >> 24);
      }
      hd[a][l] = sd / (COVER_L * ng[l]);
    }
  }
  dof = (uint32_t)(na * (BUNDLE_SC - k));

  /* Double noise variance, from the sums before any twin copy */
  sigma2_d = 0.0;
  {
    double zz = 0.0, ss = 0.0, fl = nkr_uf16_value((uint32_t)c->floor_code, 0);
    for (a = 0; a < na; a++) {
      for (sc = 0; sc < BUNDLE_SC; sc++) {
        cplx pv = (pil_i[sc] + I * pil_q[sc]) / 16384.0;
        cplx z = conj(pv) * (yp_i[sc][a] + I * yp_q[sc][a]);
        zz += creal(z * conj(z));
      }
      for (l = 0; l < k; l++) {
        ss += creal(hd[a][l] * conj(hd[a][l])) * COVER_L * ng[l];
      }
    }
    sigma2_d = dof ? (zz - ss) / dof : 0.0;
    if (sigma2_d < fl) sigma2_d = fl;
  }
  if (c->channel == CH_TWINS && k > 1) {
    for (a = 0; a < na; a++) {
      h_i[a][1] = h_i[a][0];
      h_q[a][1] = h_q[a][0];
      hd[a][1] = hd[a][0];
    }
  }

  /* Gram, section 3.3, and the inverter */
  memset(&in, 0, sizeof(in));
  in.n = N_LAYERS;
  in.snap = (uint64_t)k | ((uint64_t)COVER_L << 5) | (2ull << 8) |
            ((uint64_t)f << 11) | ((uint64_t)c->zf << 14);
  in.resid = resid;
  in.dof = dof;
  in.cfg_noise_floor = (uint32_t)c->floor_code;
  in.cfg_zf_thresh = 0x0010;
  in.cfg_mmse_thresh = c->mmse_thr ? (uint32_t)c->mmse_thr : 0x0200;
  {
    int i, ix = 0;
    for (i = 0; i < N_LAYERS; i++) {
      for (j = i; j < N_LAYERS; j++) {
        int64_t gr = 0, gi = 0;
        for (a = 0; a < na; a++) {
          gr += h_i[a][i] * h_i[a][j] + h_q[a][i] * h_q[a][j];
          gi += h_i[a][i] * h_q[a][j] - h_q[a][i] * h_i[a][j];
        }
        in.g_re[ix] = gr;
        in.g_im[ix] = gi;
        ix++;
      }
    }
  }
  nkr_inv_ref_run(&in, &out);
  res->flags = (int)out.flags;

  /* Weight generation, section 3.5 */
  for (l = 0; l < N_LAYERS; l++) {
    for (a = 0; a < na; a++) {
      int64_t ti = 0, tq = 0;
      for (j = 0; j < N_LAYERS; j++) {
        int64_t ui = sat_s(h_i[a][j] << out.csh[j], 18);
        int64_t uq = sat_s((-h_q[a][j]) << out.csh[j], 18);
        ti += (int64_t)out.mu_re[l][j] * ui - (int64_t)out.mu_im[l][j] * uq;
        tq += (int64_t)out.mu_re[l][j] * uq + (int64_t)out.mu_im[l][j] * ui;
      }
      {
        int64_t ri = rnd_s(ti, (int)out.gsh[l]), rq = rnd_s(tq, (int)out.gsh[l]);
        if (ri > 131071 || ri < -131071 || rq > 131071 || rq < -131071) {
          res->weight_sat++;
        }
        a_i[l][a] = sat_s(ri, 18);
        a_q[l][a] = sat_s(rq, 18);
      }
    }
  }

  /* Double reference on the same quantized input */
  for (l = 0; l < k; l++) {
    for (j = 0; j < k; j++) {
      cplx s = 0;
      for (a = 0; a < na; a++) s += conj(hd[a][l]) * hd[a][j];
      gd[l][j] = s + ((l == j && !c->zf) ? sigma2_d : 0.0);
    }
  }
  memcpy(dd, gd, sizeof(dd));
  ref_inverse(k, dd, c->zf, f, gd);
  for (l = 0; l < k; l++) {
    double dll = creal(dd[l][l]);
    if (c->zf) {
      mu_d[l] = 1.0;
      sinr_d[l] = 1.0 / (sigma2_d * dll);
    } else {
      mu_d[l] = 1.0 - sigma2_d * dll;
      sinr_d[l] = 1.0 / (sigma2_d * dll) - 1.0;
    }
  }

  /* Same weights from the rounded estimate, in double: estimate error only */
  {
    double gh[MAX_K][MAX_K];
    (void)gh;
    for (l = 0; l < k; l++) {
      for (j = 0; j < k; j++) {
        cplx s = 0;
        for (a = 0; a < na; a++) {
          cplx hl = (h_i[a][l] + I * h_q[a][l]) * ldexp(1.0, -f);
          cplx hj = (h_i[a][j] + I * h_q[a][j]) * ldexp(1.0, -f);
          s += conj(hl) * hj;
        }
        dn[l][j] = s + ((l == j && !c->zf)
                            ? nkr_uf16_value(out.noise, 0)
                            : 0.0);
      }
    }
    {
      cplx g0[MAX_K][MAX_K];
      memcpy(g0, dn, sizeof(g0));
      ref_inverse(k, dn, c->zf, f, g0);
    }
  }

  /* Detection and output, sections 3.6 and 3.7, against the reference */
  {
    double err[MAX_K] = {0}, eest[MAX_K] = {0}, eflt[MAX_K] = {0};
    double s2q = nkr_uf16_value(out.noise, 0);
    double mu_q[MAX_K], mu_f[MAX_K];
    static cplx wf[MAX_K][MAX_ANT];
    double ssig = nkr_nf_to_double_re(out.s_sigma);
    for (l = 0; l < k; l++) {
      mu_q[l] = c->zf ? 1.0 : 1.0 - s2q * creal(dn[l][l]);
      mu_f[l] = c->zf ? 1.0 : 1.0 - ssig * nkr_nf_to_double_re(out.d[l][l]);
      for (a = 0; a < na; a++) {
        cplx sacc = 0;
        for (j = 0; j < k; j++) {
          cplx dlj = nkr_nf_to_double_re(out.d[l][j]) +
                     I * nkr_nf_to_double_im(out.d[l][j]);
          sacc += dlj * (h_i[a][j] - I * h_q[a][j]);
        }
        wf[l][a] = sacc * ldexp(1.0, f);
      }
    }
    for (re = 0; re < DATA_RE; re++) {
      int64_t p_i[N_LAYERS], p_q[N_LAYERS];
      int64_t q_i[N_LAYERS], q_q[N_LAYERS];
      int e_blk = 0, be[N_LAYERS];
      for (l = 0; l < N_LAYERS; l++) {
        int b;
        p_i[l] = 0;
        p_q[l] = 0;
        for (b = 0; b < (na + 15) / 16; b++) {
          int64_t si = 0, sq = 0;
          for (a = 16 * b; a < 16 * b + 16 && a < na; a++) {
            si += a_i[l][a] * yd_i[re][a] - a_q[l][a] * yd_q[re][a];
            sq += a_i[l][a] * yd_q[re][a] + a_q[l][a] * yd_i[re][a];
          }
          p_i[l] = wrap_s(p_i[l] + wrap_s(rnd_s(si, (int)out.wsh[l]), 24), 24);
          p_q[l] = wrap_s(p_q[l] + wrap_s(rnd_s(sq, (int)out.wsh[l]), 24), 24);
        }
      }
      for (l = 0; l < k; l++) {
        uint32_t m = out.bias[l] & 0x3FFFF;
        int e = (int)((out.bias[l] >> 18) & 63), nb, el;
        q_i[l] = p_i[l] * m;
        q_q[l] = p_q[l] * m;
        be[l] = e;
        nb = bitlen64((uint64_t)llabs(q_i[l]));
        if (bitlen64((uint64_t)llabs(q_q[l])) > nb) nb = bitlen64((uint64_t)llabs(q_q[l]));
        el = nb - e - 18;
        if (el > e_blk) e_blk = el;
      }
      if (e_blk > 15) e_blk = 15;
      for (l = 0; l < k; l++) {
        int64_t oi = rnd_s(q_i[l], e_blk + 3 + be[l]);
        int64_t oq = rnd_s(q_q[l], e_blk + 3 + be[l]);
        cplx xo, xr, xe, xf, yv;
        if (oi > 32767 || oi < -32767 || oq > 32767 || oq < -32767) res->out_sat++;
        oi = sat_s(oi, 16);
        oq = sat_s(oq, 16);
        xo = (oi + I * oq) * ldexp(1.0, e_blk - 15);
        xr = 0;
        xe = 0;
        xf = 0;
        for (a = 0; a < na; a++) {
          cplx wr = 0, we = 0;
          yv = yd_i[re][a] + I * yd_q[re][a];
          xf += wf[l][a] * yv;
          for (j = 0; j < k; j++) {
            wr += dd[l][j] * conj(hd[a][j]);
            we += dn[l][j] * conj((h_i[a][j] + I * h_q[a][j]) * ldexp(1.0, -f));
          }
          xr += wr * yv;
          xe += we * yv;
        }
        xr /= mu_d[l];
        xe /= mu_q[l];
        xf /= mu_f[l];
        err[l] += creal((xo - xr) * conj(xo - xr));
        eest[l] += creal((xe - xr) * conj(xe - xr));
        eflt[l] += creal((xf - xr) * conj(xf - xr));
      }
    }
    res->err_worst_db = -400.0;
    res->est_worst_db = -400.0;
    res->flt_worst_db = -400.0;
    res->err_mean = 0.0;
    for (l = 0; l < k; l++) {
      double e = 10.0 * log10(err[l] / DATA_RE + 1e-40);
      double ee = 10.0 * log10(eest[l] / DATA_RE + 1e-40);
      double ef = 10.0 * log10(eflt[l] / DATA_RE + 1e-40);
      if (c->channel == CH_TWINS && l < 2) continue;
      if (e > res->err_worst_db) res->err_worst_db = e;
      if (ee > res->est_worst_db) res->est_worst_db = ee;
      if (ef > res->flt_worst_db) res->flt_worst_db = ef;
      res->err_mean += err[l] / DATA_RE;
    }
    res->err_mean /= k;
  }

  /* SINR against the reference */
  res->sinr_err_db = 0.0;
  for (l = 0; l < k; l++) {
    double sd = 10.0 * log10(sinr_d[l]);
    double sh = 10.0 * log10(nkr_uf16_value(out.sinr[l], 15) + 1e-300);
    if (c->channel == CH_TWINS && l < 2) continue;
    if (sinr_d[l] <= 0.0 || sd > 30.0) continue;
    if (fabs(sh - sd) > res->sinr_err_db) res->sinr_err_db = fabs(sh - sd);
  }

  /* Stated bounds on the stream values, section 2 */
  {
    double s = c->zf ? 0.0 : nkr_nf_to_double_re(out.s);
    int i, m;
    double zt = (in.cfg_zf_thresh > 0 ? in.cfg_zf_thresh : 1);
    res->resid_ratio = 0.0;
    res->herm_ratio = 0.0;
    for (l = 0; l < k; l++) {
      for (j = 0; j < k; j++) {
        cplx acc = 0, dlj;
        double bound = 0.0, lo = 0.0;
        int rl = -(f + 18 + (int)out.gsh[l] + (int)out.wsh[l]);
        int rj = -(f + 18 + (int)out.gsh[j] + (int)out.wsh[j]);
        dlj = (out.mu_re[l][j] + I * out.mu_im[l][j]) * ldexp(1.0, rl + (int)out.csh[j]);
        {
          cplx djl = (out.mu_re[j][l] + I * out.mu_im[j][l]) *
                     ldexp(1.0, rj + (int)out.csh[l]);
          double hb = ldexp(1.0, rl + (int)out.csh[j]) + ldexp(1.0, rj + (int)out.csh[l]);
          double dev = fmax(fabs(creal(dlj - conj(djl))), fabs(cimag(dlj - conj(djl))));
          if (dev / hb > res->herm_ratio) res->herm_ratio = dev / hb;
        }
        for (m = 0; m < k; m++) {
          int ix = 0, a0 = m < j ? m : j, b0 = m < j ? j : m;
          cplx g, dlm;
          for (i = 0; i < a0; i++) ix += N_LAYERS - i;
          ix += b0 - a0;
          g = in.g_re[ix] + I * in.g_im[ix];
          if (m > j) g = conj(g);
          if (m == j) g = in.g_re[ix] + s;
          dlm = (out.mu_re[l][m] + I * out.mu_im[l][m]) * ldexp(1.0, rl + (int)out.csh[m]);
          acc += dlm * g;
          bound += (ldexp(1.0, rl + (int)out.csh[m]) + ldexp(cabs(dlm), -BOUND_D)) * cabs(g);
        }
        if (c->zf) {
          int ixj = 0, pj;
          for (i = 0; i < j; i++) ixj += N_LAYERS - i;
          pj = in.g_re[ixj] > 0 ? (bitlen64((uint64_t)in.g_re[ixj]) + 1) / 2 : 0;
          lo = zt * ldexp(1.0, 2 * pj - 16);
        }
        acc -= (l == j);
        bound += lo * cabs(dlj);
        if (cabs(acc) / bound > res->resid_ratio) res->resid_ratio = cabs(acc) / bound;
      }
    }
  }
}

/* ----------------------------------------------------------------------------
 * Sweeps and tables
 * ------------------------------------------------------------------------- */
typedef struct {
  double err_worst_db;
  double err_p99_db;
  double est_worst_db;
  double flt_worst_db;
  double sinr_err_db;
  double resid_ratio;
  double herm_ratio;
  int est_sat;
  int weight_sat;
  int out_sat;
  int flagged;
  int bundles;
  int f;
  double cond_mean_db;
} summary_t;

static int cmp_double(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return (x > y) - (x < y);
}

static void run_case(const case_t *c, int trials, uint64_t seed,
                     summary_t *s) {
  result_t r;
  double errs[1024];
  int t;
  memset(s, 0, sizeof(*s));
  s->err_worst_db = -400.0;
  s->est_worst_db = -400.0;
  s->flt_worst_db = -400.0;
  rng_seed(seed);
  for (t = 0; t < trials; t++) {
    run_bundle(c, &r);
    errs[t] = r.err_worst_db;
    if (r.err_worst_db > s->err_worst_db) s->err_worst_db = r.err_worst_db;
    if (r.est_worst_db > s->est_worst_db) s->est_worst_db = r.est_worst_db;
    if (r.flt_worst_db > s->flt_worst_db) s->flt_worst_db = r.flt_worst_db;
    s->out_sat += r.out_sat;
    if (r.sinr_err_db > s->sinr_err_db) s->sinr_err_db = r.sinr_err_db;
    if (r.resid_ratio > s->resid_ratio) s->resid_ratio = r.resid_ratio;
    if (r.herm_ratio > s->herm_ratio) s->herm_ratio = r.herm_ratio;
    s->est_sat += r.est_sat;
    s->weight_sat += r.weight_sat;
    s->flagged += (r.flags & 0x18) != 0;
    s->f = r.f;
    s->cond_mean_db += r.cond_db / trials;
  }
  qsort(errs, (size_t)trials, sizeof(double), cmp_double);
  s->err_p99_db = errs[(int)floor(0.99 * (trials - 1))];
  s->bundles = trials;
}

static const double dbfs_list[] = {-6, -12, -18, -24, -30, -36, -42};
#define N_DBFS 7

static double g_worst_resid = 0.0, g_worst_herm = 0.0;

static void note_bounds(const summary_t *s) {
  if (s->resid_ratio > g_worst_resid) g_worst_resid = s->resid_ratio;
  if (s->herm_ratio > g_worst_herm) g_worst_herm = s->herm_ratio;
}

static void rule(int cols, const int *w) {
  int i, j;
  for (i = 0; i < cols; i++) {
    for (j = 0; j < w[i]; j++) putchar('=');
    putchar(i + 1 < cols ? ' ' : '\n');
    if (i + 1 < cols) putchar(' ');
  }
}

/* Table A: worst-layer output error against input level and channel */
static void table_levels(int zf, int k, double snr, int trials, int f_min,
                         int floor_code) {
  static const int chans[][2] = {{CH_RAYLEIGH, 0}, {CH_KRON, 10},
                                 {CH_KRON, 20},    {CH_KRON, 30},
                                 {CH_KRON, 40}};
  int w[] = {6, 3, 10, 10, 10, 10, 10};
  int i, d;
  printf("\n%s, K = %d, 64 antennas, SNR %.0f dB, F at least %d, worst-layer "
         "bias-free output error in dB (maximum over %d bundles)\n\n",
         zf ? "ZF" : "MMSE", k, snr, f_min, trials);
  rule(7, w);
  printf("%-6s  %-3s  %-10s  %-10s  %-10s  %-10s  %-10s\n", "dBFS", "F",
         "Rayleigh", "10 dB", "20 dB", "30 dB", "40 dB");
  rule(7, w);
  for (d = 0; d < N_DBFS; d++) {
    char cell[5][32];
    int fcase = 0;
    for (i = 0; i < 5; i++) {
      case_t c = {64, k, chans[i][0], chans[i][1], dbfs_list[d], snr, zf,
                  f_min, floor_code, 0};
      summary_t s;
      run_case(&c, trials, 1000 + 17 * d + 101 * i + 7 * k + zf, &s);
      note_bounds(&s);
      fcase = s.f;
      if (s.est_sat)
        snprintf(cell[i], sizeof(cell[i]), "%.1f s", s.err_worst_db);
      else
        snprintf(cell[i], sizeof(cell[i]), "%.1f", s.err_worst_db);
    }
    printf("%-6.0f  %-3d  %-10s  %-10s  %-10s  %-10s  %-10s\n", dbfs_list[d],
           fcase, cell[0], cell[1], cell[2], cell[3], cell[4]);
  }
  rule(7, w);
}

/* Table B: corner cases */
static void table_corners(int trials, int f_min, int floor_code) {
  static const int chans[] = {CH_TWINS, CH_DEAD_ANT, CH_IMBALANCE};
  static const int ks[] = {1, 4, 8, 16};
  int w[] = {16, 4, 4, 6, 10, 10, 10, 8};
  int ci, ki, zf, di;
  static const double lv[] = {-6, -24, -42};
  printf("\nCorner cases, 64 antennas, SNR 20 dB, worst layer over %d bundles "
         "(two identical users: layers 0 and 1 excluded)\n\n", trials);
  rule(8, w);
  printf("%-16s  %-4s  %-4s  %-6s  %-10s  %-10s  %-10s  %-8s\n", "case", "K",
         "mode", "dBFS", "error dB", "SINR dB", "flagged", "F");
  rule(8, w);
  for (ci = 0; ci < 3; ci++) {
    for (ki = 0; ki < 4; ki++) {
      for (zf = 0; zf < 2; zf++) {
        for (di = 0; di < 3; di++) {
          case_t c = {64, ks[ki], chans[ci], 0, lv[di], 20.0, zf, f_min,
                      floor_code, 0};
          summary_t s;
          if (chans[ci] != CH_DEAD_ANT && ks[ki] == 1) continue;
          run_case(&c, trials, 5000 + 31 * ci + 7 * ki + zf + 3 * di, &s);
          note_bounds(&s);
          printf("%-16s  %-4d  %-4s  %-6.0f  %-10.1f  %-10.3f  %-10d  %-8d\n",
                 channel_name[chans[ci]], ks[ki], zf ? "ZF" : "MMSE", lv[di],
                 s.err_worst_db, s.sinr_err_db, s.flagged, s.f);
        }
      }
    }
  }
  rule(8, w);
}

/* Table C: SINR error against SNR */
static void table_sinr(int trials, int f_min, int floor_code) {
  static const double snrs[] = {0, 10, 20, 30};
  static const int ks[] = {1, 4, 16};
  int w[] = {4, 4, 6, 10, 10, 10, 10};
  int ki, zf, si, d;
  printf("\nWorst SINR error in dB for reference SINR up to 30 dB, Kronecker "
         "30 dB channels (Rayleigh for K = 1), %d bundles\n\n", trials);
  rule(7, w);
  printf("%-4s  %-4s  %-6s  %-10s  %-10s  %-10s  %-10s\n", "K", "mode",
         "dBFS", "SNR 0", "SNR 10", "SNR 20", "SNR 30");
  rule(7, w);
  for (ki = 0; ki < 3; ki++) {
    for (zf = 0; zf < 2; zf++) {
      for (d = 0; d < N_DBFS; d += 3) {
        printf("%-4d  %-4s  %-6.0f", ks[ki], zf ? "ZF" : "MMSE", dbfs_list[d]);
        for (si = 0; si < 4; si++) {
          case_t c = {64, ks[ki], ks[ki] > 1 ? CH_KRON : CH_RAYLEIGH, 30.0,
                      dbfs_list[d], snrs[si], zf, f_min, floor_code, 0};
          summary_t s;
          run_case(&c, trials, 9000 + 13 * ki + zf + 5 * si + 101 * d, &s);
          note_bounds(&s);
          printf("  %-10.3f", s.sinr_err_db);
        }
        printf("\n");
      }
    }
  }
  rule(7, w);
}

/* Table E: flagging of two identical users against the MMSE threshold */
static void table_twins(int trials, int f_min, int floor_code) {
  static const int thr[] = {0x0200, 0x0300, 0x0400};
  static const int ks[] = {4, 8, 16};
  static const double lv[] = {-6, -24, -42};
  int w[] = {4, 6, 10, 10, 10};
  int ki, di, ti;
  printf("\nBundles flagged NEAR_SING out of %d, two identical users, MMSE, "
         "SNR 20 dB, against cfg_mmse_thresh\n\n", trials);
  rule(5, w);
  printf("%-4s  %-6s  %-10s  %-10s  %-10s\n", "K", "dBFS", "2.0", "3.0", "4.0");
  rule(5, w);
  for (ki = 0; ki < 3; ki++) {
    for (di = 0; di < 3; di++) {
      printf("%-4d  %-6.0f", ks[ki], lv[di]);
      for (ti = 0; ti < 3; ti++) {
        case_t c = {64, ks[ki], CH_TWINS, 0, lv[di], 20.0, 0, f_min, floor_code, thr[ti]};
        summary_t sm;
        run_case(&c, trials, 5100 + 7 * ki + di, &sm);
        printf("  %-10d", sm.flagged);
      }
      printf("\n");
    }
  }
  rule(5, w);
}

/* Table D: error terms and widths */
static void table_terms(int trials, int f_min, int floor_code) {
  static const double lv[] = {-42, -24};
  static const int mus[] = {18, 20, 22};
  int w[] = {4, 6, 6, 10, 10, 10, 10, 10};
  int zf, li, ci, mi;
  printf("\nError terms, K = 16, Kronecker channels, SNR 30 dB, worst layer in "
         "dB over %d bundles: estimate rounding alone, the float D of the "
         "inverter with W = 24, and the whole chain with M-bit mu\n\n", trials);
  rule(8, w);
  printf("%-4s  %-6s  %-6s  %-10s  %-10s  %-10s  %-10s  %-10s\n", "mode",
         "dBFS", "cond", "estimate", "float D", "M = 18", "M = 20", "M = 22");
  rule(8, w);
  for (zf = 0; zf < 2; zf++) {
    for (li = 0; li < 2; li++) {
      for (ci = 0; ci < 2; ci++) {
        double e[3] = {0}, est = 0, flt = 0;
        for (mi = 0; mi < 3; mi++) {
          case_t c = {64, 16, CH_KRON, ci ? 40.0 : 30.0, lv[li], 30.0, zf,
                      f_min, floor_code, 0};
          summary_t s;
          nkr_inv_ref_set_mu_w(mus[mi]);
          run_case(&c, trials, 7000 + zf + 2 * li + 4 * ci, &s);
          if (mus[mi] == 20) note_bounds(&s);
          e[mi] = s.err_worst_db;
          est = s.est_worst_db;
          flt = s.flt_worst_db;
        }
        printf("%-4s  %-6.0f  %-6.0f  %-10.1f  %-10.1f  %-10.1f  %-10.1f  "
               "%-10.1f\n", zf ? "ZF" : "MMSE", lv[li], ci ? 40.0 : 30.0, est,
               flt, e[0], e[1], e[2]);
      }
    }
  }
  rule(8, w);
  nkr_inv_ref_set_mu_w(20);
}

static void table_width(int trials, int f_min, int floor_code) {
  static const int widths[] = {18, 20, 22, 24, 26};
  int w[] = {4, 10, 10, 10, 10};
  int wi;
  printf("\nInternal mantissa width W, MMSE, K = 16, Kronecker 40 dB, -24 dBFS, "
         "SNR 30 dB, worst layer in dB over %d bundles, float D and whole chain "
         "with M = 20 and M = 22\n\n", trials);
  rule(5, w);
  printf("%-4s  %-10s  %-10s  %-10s  %-10s\n", "W", "float D", "M = 20",
         "M = 22", "estimate");
  rule(5, w);
  for (wi = 0; wi < 5; wi++) {
    case_t c = {64, 16, CH_KRON, 40.0, -24.0, 30.0, 0, f_min, floor_code, 0};
    summary_t s, s22;
    nkr_inv_ref_set_mant_w(widths[wi]);
    run_case(&c, trials, 7100, &s);
    nkr_inv_ref_set_mu_w(22);
    run_case(&c, trials, 7100, &s22);
    nkr_inv_ref_set_mu_w(20);
    printf("%-4d  %-10.1f  %-10.1f  %-10.1f  %-10.1f\n", widths[wi],
           s.flt_worst_db, s.err_worst_db, s22.err_worst_db, s.est_worst_db);
  }
  rule(5, w);
  nkr_inv_ref_set_mant_w(24);
}

int main(int argc, char **argv) {
  int trials = 40, f_min = 1, floor_code = 0x0100, i;
  for (i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--quick")) trials = 8;
    else if (!strcmp(argv[i], "--trials") && i + 1 < argc) trials = atoi(argv[++i]);
    else if (!strcmp(argv[i], "--width") && i + 1 < argc)
      nkr_inv_ref_set_mant_w(atoi(argv[++i]));
    else if (!strcmp(argv[i], "--mu") && i + 1 < argc)
      nkr_inv_ref_set_mu_w(atoi(argv[++i]));
  }
  if (trials > 1024) trials = 1024;
  printf("Inverter numerics study, W = %d, M = %d, F from the rule with F at "
         "least %d, noise floor code 0x%04X, %d bundles a case\n",
         nkr_inv_ref_mant_w(), nkr_inv_ref_mu_w(), f_min, floor_code, trials);
  table_levels(0, 16, 30.0, trials, f_min, floor_code);
  table_levels(1, 16, 30.0, trials, f_min, floor_code);
  table_levels(0, 8, 30.0, trials, f_min, floor_code);
  table_levels(0, 4, 30.0, trials, f_min, floor_code);
  table_levels(0, 1, 30.0, trials, f_min, floor_code);
  table_levels(0, 1, 30.0, trials, 2, floor_code);
  table_corners(trials, f_min, floor_code);
  table_sinr(trials, f_min, floor_code);
  table_twins(trials, f_min, floor_code);
  table_terms(trials, f_min, floor_code);
  table_width(trials, f_min, floor_code);
  printf("\nLargest residual over its bound (factor 1) %.3f, largest Hermitian "
         "deviation over its bound %.3f\n", g_worst_resid, g_worst_herm);
  return 0;
}
