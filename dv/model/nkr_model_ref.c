/* ============================================================================
 * nkr_model_ref.c  Double-precision detector of the same algorithm
 * ============================================================================
 */
#include <math.h>
#include <string.h>

#include "nkr_model.h"

#define NL NKR_M_MAX_LAYERS

static nkr_cd_t cmul(nkr_cd_t a, nkr_cd_t b)
{
  nkr_cd_t r;
  r.re = a.re * b.re - a.im * b.im;
  r.im = a.re * b.im + a.im * b.re;
  return r;
}

static nkr_cd_t cconj(nkr_cd_t a)
{
  a.im = -a.im;
  return a;
}

/* ============================================================================
 * Dense solver, Gaussian elimination with partial pivoting
 * ========================================================================= */
int nkr_ref_solve(int n, int m, nkr_cd_t *a, nkr_cd_t *b)
{
  for (int k = 0; k < n; k++) {
    int piv = k;
    double best = hypot(a[k * n + k].re, a[k * n + k].im);
    for (int i = k + 1; i < n; i++) {
      double v = hypot(a[i * n + k].re, a[i * n + k].im);
      if (v > best) {
        best = v;
        piv = i;
      }
    }
    if (best == 0.0) return -1;
    if (piv != k) {
      for (int j = 0; j < n; j++) {
        nkr_cd_t t = a[k * n + j];
        a[k * n + j] = a[piv * n + j];
        a[piv * n + j] = t;
      }
      for (int j = 0; j < m; j++) {
        nkr_cd_t t = b[k * m + j];
        b[k * m + j] = b[piv * m + j];
        b[piv * m + j] = t;
      }
    }
    nkr_cd_t d = a[k * n + k];
    double dd = d.re * d.re + d.im * d.im;
    nkr_cd_t inv = {d.re / dd, -d.im / dd};
    for (int i = k + 1; i < n; i++) {
      nkr_cd_t fct = cmul(a[i * n + k], inv);
      for (int j = k; j < n; j++) {
        nkr_cd_t p = cmul(fct, a[k * n + j]);
        a[i * n + j].re -= p.re;
        a[i * n + j].im -= p.im;
      }
      for (int j = 0; j < m; j++) {
        nkr_cd_t p = cmul(fct, b[k * m + j]);
        b[i * m + j].re -= p.re;
        b[i * m + j].im -= p.im;
      }
    }
  }
  for (int k = n - 1; k >= 0; k--) {
    nkr_cd_t d = a[k * n + k];
    double dd = d.re * d.re + d.im * d.im;
    nkr_cd_t inv = {d.re / dd, -d.im / dd};
    for (int j = 0; j < m; j++) {
      nkr_cd_t acc = b[k * m + j];
      for (int i = k + 1; i < n; i++) {
        nkr_cd_t p = cmul(a[k * n + i], b[i * m + j]);
        acc.re -= p.re;
        acc.im -= p.im;
      }
      b[k * m + j] = cmul(acc, inv);
    }
  }
  return 0;
}

/* Largest eigenvalue of a Hermitian matrix by power iteration */
static double power_max(int n, const nkr_cd_t *g)
{
  nkr_cd_t v[NL];
  nkr_cd_t w[NL];
  double lam = 0.0;
  for (int i = 0; i < n; i++) {
    v[i].re = 1.0 + 0.01 * i;
    v[i].im = 0.003 * i;
  }
  for (int it = 0; it < 500; it++) {
    double norm = 0.0;
    for (int i = 0; i < n; i++) {
      nkr_cd_t acc = {0.0, 0.0};
      for (int j = 0; j < n; j++) {
        nkr_cd_t p = cmul(g[i * n + j], v[j]);
        acc.re += p.re;
        acc.im += p.im;
      }
      w[i] = acc;
      norm += acc.re * acc.re + acc.im * acc.im;
    }
    norm = sqrt(norm);
    if (norm == 0.0) return 0.0;
    double prev = lam;
    lam = norm;
    for (int i = 0; i < n; i++) {
      v[i].re = w[i].re / norm;
      v[i].im = w[i].im / norm;
    }
    if (it > 20 && fabs(lam - prev) <= 1e-13 * lam) break;
  }
  return lam;
}

/* 10 log10 of the ratio of the extreme eigenvalues, 999 when singular */
double nkr_ref_cond_db(int n, const nkr_cd_t *g)
{
  nkr_cd_t a[NL * NL];
  nkr_cd_t inv[NL * NL];
  double lmax = power_max(n, g);
  if (lmax <= 0.0) return 999.0;
  memcpy(a, g, sizeof(nkr_cd_t) * n * n);
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      inv[i * n + j].re = i == j ? 1.0 : 0.0;
      inv[i * n + j].im = 0.0;
    }
  }
  if (nkr_ref_solve(n, n, a, inv) != 0) return 999.0;
  double linv = power_max(n, inv);
  if (!(linv > 0.0) || !isfinite(linv)) return 999.0;
  double c = 10.0 * log10(lmax * linv);
  return c > 999.0 ? 999.0 : c;
}

/* ============================================================================
 * Weights
 * ========================================================================= */
/* The inverse is taken by LDL^H with the pivot rules of the bit-exact path:
 * a ZF pivot below zf_th * 2^-16 of its diagonal and an MMSE pivot below the
 * regularization are raised, so a rank-deficient channel stays finite. */
void nkr_ref_weights(nkr_ref_bundle_t *b, uint32_t zf_th)
{
  const int k = b->k;
  const int na = b->antennas;
  nkr_cd_t g[NL * NL];
  nkr_cd_t l[NL * NL];
  double d[NL];
  nkr_cd_t inv[NL * NL];
  double s = b->zf ? 0.0 : b->sigma2;
  double zt = zf_th > 0 ? (double)zf_th : 1.0;

  /* Gram */
  for (int i = 0; i < k; i++) {
    for (int j = 0; j < k; j++) {
      nkr_cd_t acc = {0.0, 0.0};
      for (int a = 0; a < na; a++) {
        nkr_cd_t p = cmul(cconj(b->h[a][i]), b->h[a][j]);
        acc.re += p.re;
        acc.im += p.im;
      }
      g[i * k + j] = acc;
    }
  }
  b->cond_db = k > 0 ? nkr_ref_cond_db(k, g) : 0.0;

  /* LDL^H of G + s I */
  memset(l, 0, sizeof(l));
  for (int j = 0; j < k; j++) {
    double dj = g[j * k + j].re + s;
    for (int m = 0; m < j; m++) {
      nkr_cd_t v = l[j * k + m];
      dj -= (v.re * v.re + v.im * v.im) * d[m];
    }
    double diag = g[j * k + j].re;
    b->clamped[j] = 0;
    if (b->zf) {
      double lo = zt * ldexp(1.0, -16) * diag;
      if (!(dj >= lo) || dj <= 0.0) {
        dj = lo > 0.0 ? lo : ldexp(1.0, -16);
        b->clamped[j] = 1;
      }
    } else if (s > 0.0) {
      if (dj < s) dj = s;
    } else {
      double lo = ldexp(1.0, -16) * diag;
      if (!(dj >= lo) || dj <= 0.0) {
        dj = lo > 0.0 ? lo : ldexp(1.0, -16);
        b->clamped[j] = 1;
      }
    }
    d[j] = dj;
    l[j * k + j].re = 1.0;
    l[j * k + j].im = 0.0;
    for (int i = j + 1; i < k; i++) {
      nkr_cd_t acc = g[i * k + j];
      for (int m = 0; m < j; m++) {
        nkr_cd_t p = cmul(l[i * k + m], cconj(l[j * k + m]));
        acc.re -= p.re * d[m];
        acc.im -= p.im * d[m];
      }
      l[i * k + j].re = acc.re / dj;
      l[i * k + j].im = acc.im / dj;
    }
  }

  /* Inverse = L^-H D^-1 L^-1, column by column */
  for (int c = 0; c < k; c++) {
    nkr_cd_t y[NL];
    for (int i = 0; i < k; i++) {
      nkr_cd_t acc;
      acc.re = i == c ? 1.0 : 0.0;
      acc.im = 0.0;
      for (int m = 0; m < i; m++) {
        nkr_cd_t p = cmul(l[i * k + m], y[m]);
        acc.re -= p.re;
        acc.im -= p.im;
      }
      y[i] = acc;
    }
    for (int i = 0; i < k; i++) {
      y[i].re /= d[i];
      y[i].im /= d[i];
    }
    for (int i = k - 1; i >= 0; i--) {
      nkr_cd_t acc = y[i];
      for (int m = i + 1; m < k; m++) {
        nkr_cd_t p = cmul(cconj(l[m * k + i]), y[m]);
        acc.re -= p.re;
        acc.im -= p.im;
      }
      y[i] = acc;
    }
    for (int i = 0; i < k; i++) inv[i * k + c] = y[i];
  }

  /* W = inv * H^H */
  for (int i = 0; i < k; i++) {
    for (int a = 0; a < na; a++) {
      nkr_cd_t acc = {0.0, 0.0};
      for (int j = 0; j < k; j++) {
        nkr_cd_t p = cmul(inv[i * k + j], cconj(b->h[a][j]));
        acc.re += p.re;
        acc.im += p.im;
      }
      b->w[i][a] = acc;
    }
  }

  /* Bias and SINR */
  for (int i = 0; i < k; i++) {
    double dii = inv[i * k + i].re;
    if (b->zf) {
      b->bias[i] = 1.0;
      b->sinr[i] = b->sigma2 > 0.0 ? 1.0 / (b->sigma2 * dii) : INFINITY;
    } else {
      nkr_cd_t acc = {0.0, 0.0};
      for (int a = 0; a < na; a++) {
        nkr_cd_t p = cmul(b->w[i][a], b->h[a][i]);
        acc.re += p.re;
        acc.im += p.im;
      }
      b->bias[i] = acc.re;
      b->sinr[i] = s > 0.0 ? 1.0 / (s * dii) - 1.0 : INFINITY;
    }
  }
}

void nkr_ref_detect(const nkr_ref_bundle_t *b, const nkr_cd_t *y, nkr_cd_t *x)
{
  for (int i = 0; i < b->k; i++) {
    nkr_cd_t acc = {0.0, 0.0};
    for (int a = 0; a < b->antennas; a++) {
      nkr_cd_t p = cmul(b->w[i][a], y[a]);
      acc.re += p.re;
      acc.im += p.im;
    }
    x[i].re = acc.re / b->bias[i];
    x[i].im = acc.im / b->bias[i];
  }
}
