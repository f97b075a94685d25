/* ============================================================================
 * nkr_model_inv.c  Bit-exact inverter of the numerics document
 * ============================================================================
 */
#include <math.h>
#include <string.h>

#include "nkr_model.h"

#define W 24
#define M 20

typedef __int128 i128;

/* ============================================================================
 * Integer operators
 * ========================================================================= */
static int bitlen_u(unsigned __int128 x)
{
  int n = 0;
  while (x != 0) {
    n++;
    x >>= 1;
  }
  return n;
}

static int bitlen_abs(i128 x)
{
  return bitlen_u((unsigned __int128)(x < 0 ? -x : x));
}

static int sbl(i128 x)
{
  if (x >= 0) return bitlen_u((unsigned __int128)x) + 1;
  return bitlen_u((unsigned __int128)(-x - 1)) + 1;
}

/* floor((x + 2^(k-1)) / 2^k) for k > 0, exact left shift otherwise */
static i128 rnd128(i128 x, int k)
{
  if (k <= 0) return x * ((i128)1 << (-k));
  if (k >= 126) return 0;
  return (x + ((i128)1 << (k - 1))) >> k;
}

static i128 flr128(i128 x, int k)
{
  if (k <= 0) return x;
  if (k >= 126) return x < 0 ? -1 : 0;
  return x >> k;
}

int64_t nkr_m_rnd(__int128 x, int s)
{
  return (int64_t)rnd128(x, s);
}

int64_t nkr_m_sat(int64_t x, int w)
{
  int64_t max = ((int64_t)1 << (w - 1)) - 1;
  if (x > max) return max;
  if (x < -max) return -max;
  return x;
}

/* ============================================================================
 * Seed tables
 * ========================================================================= */
/* min(4095, round(4096 / (1 + (i + 1/2) / 256))) = round(2^21 / (2i + 513)) */
uint32_t nkr_m_recip_seed(uint32_t index)
{
  uint64_t den = 2u * (index & 255u) + 513u;
  uint64_t v = ((1ull << 22) + den) / (2u * den);
  return v > 4095u ? 4095u : (uint32_t)v;
}

/* The numerics document names the rsqrt table but not its contents. The seed
 * is taken as round(4096 / sqrt((1 + (i + 1/2) / 256) * 2^parity)), capped
 * at 4095, which the Newton step of section 1.6 needs. Only beta uses it. */
uint32_t nkr_m_rsqrt_seed(uint32_t index)
{
  int parity = (index >> 8) & 1;
  double x = (1.0 + ((index & 255u) + 0.5) / 256.0) * (parity ? 2.0 : 1.0);
  double v = floor(4096.0 / sqrt(x) + 0.5);
  return v > 4095.0 ? 4095u : (uint32_t)v;
}

uint32_t nkr_m_che_recip(int n)
{
  uint64_t un = (uint64_t)n;
  return (uint32_t)(((1ull << 25) + un) / (2u * un));
}

/* ============================================================================
 * Internal float
 * ========================================================================= */
static int fl_zero(nkr_m_fl_t x)
{
  return x.re == 0 && x.im == 0;
}

nkr_m_fl_t nkr_m_fl_round(i128 x_re, i128 x_im, int e)
{
  nkr_m_fl_t r;
  int b = sbl(x_re) > sbl(x_im) ? sbl(x_re) : sbl(x_im);
  int k = b - (W - 1);
  r.re = (int64_t)rnd128(x_re, k);
  r.im = (int64_t)rnd128(x_im, k);
  r.e = e + k;
  if (r.re == 0 && r.im == 0) {
    r.e = 0;
    return r;
  }
  if (r.e < -511) {
    r.re = 0;
    r.im = 0;
    r.e = 0;
  } else if (r.e > 511) {
    r.e = 511;
  }
  return r;
}

static nkr_m_fl_t nf(i128 x_re, i128 x_im, int e)
{
  return nkr_m_fl_round(x_re, x_im, e);
}

double nkr_m_fl_value_re(nkr_m_fl_t x)
{
  return ldexp((double)x.re, x.e);
}

double nkr_m_fl_value_im(nkr_m_fl_t x)
{
  return ldexp((double)x.im, x.e);
}

/* Sign of a - b for a = ma * 2^ea and b = mb * 2^eb, exactly */
static int cmp_exact(i128 ma, int ea, i128 mb, int eb)
{
  int sa = ma > 0 ? 1 : (ma < 0 ? -1 : 0);
  int sb = mb > 0 ? 1 : (mb < 0 ? -1 : 0);
  if (sa == 0) return -sb;
  if (sb == 0) return sa;
  if (sa != sb) return sa;

  i128 aa = ma < 0 ? -ma : ma;
  i128 ab = mb < 0 ? -mb : mb;
  int la = bitlen_abs(aa) + ea;
  int lb = bitlen_abs(ab) + eb;
  int mag;
  if (la != lb) {
    mag = la > lb ? 1 : -1;
  } else {
    int d = ea - eb;
    if (d >= 0) {
      aa <<= d;
    } else {
      ab <<= -d;
    }
    mag = aa > ab ? 1 : (aa < ab ? -1 : 0);
  }
  return sa * mag;
}

/* Reciprocal of a positive real float, section 1.5 */
static nkr_m_fl_t fl_rcp(nkr_m_fl_t p)
{
  i128 m = p.re;
  int e = p.e;
  if (m == ((i128)1 << (W - 2))) {
    m = (i128)1 << (W - 3);
    e += 1;
  }
  i128 y0 = nkr_m_recip_seed((uint32_t)((m >> (W - 11)) & 255));
  i128 v = m * y0;
  i128 y1 = y0 * (((i128)1 << (W + 10)) - v);
  return nf(y1, 0, -e - 2 * W - 18);
}

/* a - r * q */
static nkr_m_fl_t fl_upd(nkr_m_fl_t a, nkr_m_fl_t r, nkr_m_fl_t q, int diag)
{
  int rq = !fl_zero(r) && !fl_zero(q);
  int az = fl_zero(a);
  int e_p = r.e + q.e;
  i128 a_re, a_im, p_re, p_im;
  int e_l;

  if (rq && (az || e_p + 2 * W - 3 >= a.e + W - 2)) {
    e_l = e_p;
    p_re = (i128)r.re * q.re - (i128)r.im * q.im;
    p_im = (i128)r.re * q.im + (i128)r.im * q.re;
    if (az) {
      a_re = 0;
      a_im = 0;
    } else if (a.e >= e_p) {
      a_re = (i128)a.re << (a.e - e_p);
      a_im = (i128)a.im << (a.e - e_p);
    } else {
      int d = e_p - a.e < 2 * W ? e_p - a.e : 2 * W;
      a_re = flr128(a.re, d);
      a_im = flr128(a.im, d);
    }
  } else if (!az) {
    e_l = a.e - (W - 1);
    a_re = (i128)a.re << (W - 1);
    a_im = (i128)a.im << (W - 1);
    if (rq) {
      int d = e_l - e_p < 2 * W ? e_l - e_p : 2 * W;
      i128 q_re = flr128(q.re, d);
      i128 q_im = flr128(q.im, d);
      p_re = (i128)r.re * q_re - (i128)r.im * q_im;
      p_im = (i128)r.re * q_im + (i128)r.im * q_re;
    } else {
      p_re = 0;
      p_im = 0;
    }
  } else {
    nkr_m_fl_t z = {0, 0, 0};
    return z;
  }

  i128 x_re = a_re - p_re;
  i128 x_im = diag ? 0 : a_im - p_im;
  return nf(x_re, x_im, e_l);
}

/* ============================================================================
 * Conversions, section 1.8
 * ========================================================================= */
static uint32_t uf16_from_wide(i128 y_mant, int y_exp, int bias)
{
  if (y_mant <= 0) return 0;
  int b = bitlen_abs(y_mant);
  int ex = y_exp + b - 1 + bias;
  i128 code;
  if (ex > 31) return 0xFFFFu;
  if (ex >= 1) {
    code = (i128)ex * 2048 + rnd128(y_mant, b - 12) - 2048;
  } else {
    int k = -(y_exp + 10 + bias);
    if (k < -100) return 0xFFFFu;
    code = rnd128(y_mant, k);
  }
  if (code > 0xFFFF) return 0xFFFFu;
  return (uint32_t)code;
}

uint32_t nkr_m_uf16_from(int64_t y_mant, int y_exp, int bias)
{
  return uf16_from_wide(y_mant, y_exp, bias);
}

double nkr_m_uf16_value(uint32_t code, int bias)
{
  int ex = (code >> 11) & 31;
  int mant = code & 2047;
  if (ex == 0) return ldexp((double)mant / 2048.0, 1 - bias);
  return ldexp(1.0 + mant / 2048.0, ex - bias);
}

static uint32_t scale_from_wide(i128 y_mant, int y_exp)
{
  if (y_mant <= 0) return 0;
  int b = bitlen_abs(y_mant);
  i128 mant = rnd128(y_mant, b - 18);
  if (mant == ((i128)1 << 18)) {
    mant = (i128)1 << 17;
    b += 1;
  }
  int ex = -(y_exp + b - 18);
  if (ex < 0) {
    mant = ((i128)1 << 18) - 1;
    ex = 0;
  }
  if (ex > 63) return 0;
  return ((uint32_t)ex << 18) | (uint32_t)mant;
}

uint32_t nkr_m_scale_from(int64_t y_mant, int y_exp)
{
  return scale_from_wide(y_mant, y_exp);
}

double nkr_m_scale_value(uint32_t code)
{
  return ldexp((double)(code & 0x3FFFFu), -(int)((code >> 18) & 63));
}

/* ============================================================================
 * Noise variance, section 1.3
 * ========================================================================= */
static uint32_t noise_code(int64_t resid, uint32_t dof)
{
  if (dof == 0 || resid <= 0) return 0;
  int bd = bitlen_u(dof);
  i128 x = (i128)dof << (16 - bd);
  i128 y0 = nkr_m_recip_seed((uint32_t)((x >> 7) & 255));
  i128 v = x * y0;
  i128 y1 = y0 * (((i128)1 << 28) - v);
  i128 q = flr128(y1, 20);
  i128 p = (i128)resid * q;
  return uf16_from_wide(p, -22 - bd, 0);
}

/* ============================================================================
 * Inverter
 * ========================================================================= */
void nkr_m_inv_run(const nkr_m_inv_in_t *in, nkr_m_inv_out_t *out)
{
  const int n = in->n;
  const int ke = in->k < n ? in->k : n;
  const int f = in->f;
  nkr_m_fl_t t[NKR_M_MAX_LAYERS][NKR_M_MAX_LAYERS];
  int pk[NKR_M_MAX_LAYERS];
  int c[NKR_M_MAX_LAYERS];
  uint32_t flags = in->flags;
  nkr_m_fl_t zero = {0, 0, 0};

  memset(out, 0, sizeof(*out));
  out->ke = ke;

  /* Invalid or incomplete bundle: tag beat alone */
  if (in->flags & ((1u << NKR_M_BF_INVALID) | (1u << NKR_M_BF_INCOMPLETE))) {
    out->body = 0;
    out->flags = flags | (1u << NKR_M_BF_INVALID);
    out->noise = 0;
    return;
  }
  out->body = 1;

  /* Noise and regularization, R as its 48-bit field */
  int64_t resid = (int64_t)((uint64_t)in->resid << 10) >> 10;
  uint32_t code = noise_code(resid, in->dof & 0xFFFFu);
  uint32_t noise = code > in->floor ? code : in->floor;
  out->noise = noise;
  {
    int ex = (noise >> 11) & 31;
    int mant = noise & 2047;
    if (ex > 0) {
      out->s_sigma = nf(2048 + mant, 0, ex - 11 + 2 * f);
    } else {
      out->s_sigma = nf(mant, 0, 2 * f - 10);
    }
  }
  nkr_m_fl_t s = in->zf ? zero : out->s_sigma;
  out->s = s;

  /* Input matrix */
  for (int j = 0; j < n; j++) {
    if (j < ke && in->g_re[j][j] > 0) {
      pk[j] = (bitlen_u((unsigned __int128)in->g_re[j][j]) + 1) / 2;
    } else {
      pk[j] = 0;
    }
    c[j] = j < ke ? (17 - pk[j] > 0 ? 17 - pk[j] : 0) : 0;
  }
  for (int i = 0; i < n; i++) {
    for (int j = i; j < n; j++) {
      if (i == j && j < ke) {
        i128 g = in->g_re[j][j];
        if (fl_zero(s)) {
          t[i][j] = nf(g, 0, 0);
        } else if (s.e >= 0) {
          t[i][j] = nf(g + ((i128)s.re << s.e), 0, 0);
        } else {
          t[i][j] = nf((g << (-s.e)) + s.re, 0, s.e);
        }
      } else if (i < j && j < ke) {
        t[i][j] = nf(in->g_re[i][j], in->g_im[i][j], 0);
      } else if (i == j) {
        t[i][j] = nf(1, 0, 0);
      } else {
        t[i][j] = zero;
      }
    }
  }

  /* Elimination */
  const int zt = in->zf_th > 0 ? (int)in->zf_th : 1;
  for (int k = 0; k < n; k++) {
    nkr_m_fl_t p = t[0][0];
    p.im = 0;
    if (k < ke) {
      int below;
      if (in->zf) {
        below = fl_zero(p) || cmp_exact(p.re, p.e, zt, 2 * pk[k] - 16) < 0;
        if (below) {
          p = nf(zt, 0, 2 * pk[k] - 16);
          flags |= 1u << NKR_M_BF_ILL_COND;
        }
      } else if (!fl_zero(s)) {
        if (in->mm_th != 0) {
          below = fl_zero(p) ||
                  cmp_exact(p.re, p.e, (i128)in->mm_th * s.re, s.e - 8) < 0;
          if (below) flags |= 1u << NKR_M_BF_NEAR_SING;
        }
        below = fl_zero(p) || cmp_exact(p.re, p.e, s.re, s.e) < 0;
        if (below) p = s;
      } else {
        below = fl_zero(p) || cmp_exact(p.re, p.e, 1, 2 * pk[k] - 16) < 0;
        if (below) {
          p = nf(1, 0, 2 * pk[k] - 16);
          flags |= 1u << NKR_M_BF_NEAR_SING;
        }
      }
    }

    nkr_m_fl_t inv = fl_rcp(p);
    nkr_m_fl_t r[NKR_M_MAX_LAYERS];
    for (int i = 1; i < n; i++) {
      nkr_m_fl_t q = t[0][i];
      r[i] = nf((i128)q.re * inv.re, -(i128)q.im * inv.re, q.e + inv.e);
    }

    nkr_m_fl_t nt[NKR_M_MAX_LAYERS][NKR_M_MAX_LAYERS];
    for (int i = 1; i < n; i++) {
      for (int j = i; j < n; j++) {
        nt[i - 1][j - 1] = fl_upd(t[i][j], r[i], t[0][j], i == j);
      }
    }
    for (int i = 1; i < n; i++) nt[i - 1][n - 1] = r[i];
    nt[n - 1][n - 1].re = -inv.re;
    nt[n - 1][n - 1].im = 0;
    nt[n - 1][n - 1].e = inv.e;
    for (int i = 0; i < n; i++) {
      for (int j = i; j < n; j++) t[i][j] = nt[i][j];
    }
  }

  /* D from the array */
  for (int i = 0; i < n; i++) {
    for (int j = i; j < n; j++) {
      nkr_m_fl_t d = t[i][j];
      d.re = -d.re;
      d.im = -d.im;
      out->d[i][j] = d;
      nkr_m_fl_t dc = d;
      dc.im = -dc.im;
      out->d[j][i] = dc;
    }
  }

  /* Output fields */
  for (int l = 0; l < ke; l++) {
    int have = 0;
    int rmax = 0;
    int emax = 0;
    for (int j = 0; j < ke; j++) {
      nkr_m_fl_t d = out->d[l][j];
      if (fl_zero(d)) continue;
      if (!have || d.e - c[j] > rmax) rmax = d.e - c[j];
      if (!have || d.e > emax) emax = d.e;
      have = 1;
    }
    int rl = rmax + W - 1 - M;
    int tl = -(f + rl + 18);
    if (tl < 0) {
      rl = -(f + 18);
      tl = 0;
      flags |= 1u << NKR_M_BF_WEIGHT_SAT;
      out->t_clamped[l] = 1;
    }
    for (int j = 0; j < ke; j++) {
      nkr_m_fl_t d = out->d[l][j];
      int sh = rl + c[j] - d.e;
      if (sh < -60) sh = -60;
      out->mu_re[l][j] = (int32_t)nkr_m_sat((int64_t)rnd128(d.re, sh), M);
      out->mu_im[l][j] = (int32_t)nkr_m_sat((int64_t)rnd128(d.im, sh), M);
    }

    /* Squared row norm */
    nkr_m_fl_t dl = out->d[l][l];
    nkr_m_fl_t nl;
    if (in->zf) {
      nl = dl;
    } else {
      i128 acc = 0;
      for (int j = 0; j < ke; j++) {
        nkr_m_fl_t d = out->d[l][j];
        if (fl_zero(d)) continue;
        i128 a = flr128(d.re, W - 18);
        i128 b = flr128(d.im, W - 18);
        int sh = 2 * (emax - d.e);
        acc += flr128(a * a + b * b, sh < 63 ? sh : 63);
      }
      nkr_m_fl_t sq = fl_zero(s) ? zero : nf(acc * s.re, 0, s.e + 2 * (emax + W - 18));
      i128 y = 0;
      if (!fl_zero(sq)) {
        int k = sq.e - dl.e + W;
        if (k > W) k = W;
        if (k >= 0) {
          y = (i128)sq.re << k;
        } else {
          y = flr128(sq.re, -k);
        }
      }
      i128 x = ((i128)dl.re << W) - y;
      i128 xmin = (i128)dl.re << (W - 13);
      if (x < xmin) x = xmin;
      nl = nf(x, 0, dl.e - W);
    }
    (void)have;

    /* Shifts */
    int lam = nl.e + W - 2;
    int num = -4 - 2 * f - lam;
    int wsh = num >= 0 ? num / 2 : -((-num + 1) / 2);
    if (wsh < 0) wsh = 0;
    if (wsh > 63) wsh = 63;
    if (wsh > tl) wsh = tl;
    int gsh = tl - wsh < 127 ? tl - wsh : 127;
    out->wsh[l] = wsh;
    out->gsh[l] = gsh;
    out->csh[l] = c[l];

    /* DL normalization */
    {
      i128 m = nl.re;
      int e = nl.e;
      if (m == ((i128)1 << (W - 2))) {
        m = (i128)1 << (W - 3);
        e += 1;
      }
      int big_e = e + W - 3;
      int par = ((big_e % 2) + 2) % 2;
      i128 y0 = nkr_m_rsqrt_seed((uint32_t)(par * 256 + ((m >> (W - 11)) & 255)));
      i128 u = (m * y0 * y0) << par;
      i128 y1 = y0 * (3 * ((i128)1 << (W + 21)) - u);
      out->beta[l] = scale_from_wide(y1, -W - 34 - (big_e - par) / 2 - (wsh + 18 + f));
    }

    /* Bias and SINR */
    nkr_m_fl_t ss = out->s_sigma;
    nkr_m_fl_t tt = fl_zero(ss) ? zero : nf((i128)ss.re * dl.re, 0, ss.e + dl.e);
    if (in->zf) {
      out->bias[l] = (17u << 18) | (1u << 17);
      if (fl_zero(tt)) {
        out->sinr[l] = 0xFFFFu;
      } else {
        nkr_m_fl_t rt = fl_rcp(tt);
        out->sinr[l] = uf16_from_wide(rt.re, rt.e, 15);
      }
    } else {
      i128 tq;
      if (fl_zero(tt)) {
        tq = 0;
      } else if (tt.e + 30 >= 0) {
        int sh = tt.e + 30 > 40 ? 40 : tt.e + 30;
        tq = (i128)tt.re << sh;
      } else {
        tq = flr128(tt.re, -(tt.e + 30));
      }
      i128 uq = ((i128)1 << 30) - tq;
      if (uq < 1) uq = 1;
      nkr_m_fl_t u = nf(uq, 0, -30);
      nkr_m_fl_t ru = fl_rcp(u);
      out->bias[l] = scale_from_wide(ru.re, ru.e);
      if (fl_zero(tt)) {
        out->sinr[l] = 0xFFFFu;
      } else {
        nkr_m_fl_t rt = fl_rcp(tt);
        out->sinr[l] = uf16_from_wide((i128)u.re * rt.re, u.e + rt.e, 15);
      }
    }
  }

  /* Lower bounds of clamped pivots, for the residual check */
  for (int j = 0; j < ke; j++) {
    if (in->zf) {
      out->lo_mant[j] = zt;
      out->lo_exp[j] = 2 * pk[j] - 16;
    } else if (fl_zero(s)) {
      out->lo_mant[j] = 1;
      out->lo_exp[j] = 2 * pk[j] - 16;
    } else {
      out->lo_mant[j] = 0;
      out->lo_exp[j] = 0;
    }
  }

  out->flags = flags;
}

/* ============================================================================
 * Bounds, section 2
 * ========================================================================= */
static long double d_from_stream(const nkr_m_inv_in_t *in, const nkr_m_inv_out_t *out, int l,
                                 int j, int im)
{
  int r = -(in->f + 18 + out->gsh[l] + out->wsh[l]);
  int32_t m = im ? out->mu_im[l][j] : out->mu_re[l][j];
  return ldexpl((long double)m, r + out->csh[j]);
}

/* A bundle whose row exponents the inverter clamped (WEIGHT_SAT) is exempt */
static int bounds_exempt(const nkr_m_inv_out_t *out)
{
  for (int l = 0; l < out->ke; l++) {
    if (out->t_clamped[l]) return 1;
  }
  return !out->body;
}

double nkr_m_inv_hermitian_ratio(const nkr_m_inv_in_t *in, const nkr_m_inv_out_t *out)
{
  double worst = 0.0;
  if (bounds_exempt(out)) return 0.0;
  for (int l = 0; l < out->ke; l++) {
    for (int j = 0; j < out->ke; j++) {
      int rl = -(in->f + 18 + out->gsh[l] + out->wsh[l]);
      int rj = -(in->f + 18 + out->gsh[j] + out->wsh[j]);
      long double bound = ldexpl(1.0L, rl + out->csh[j]) + ldexpl(1.0L, rj + out->csh[l]);
      long double er = d_from_stream(in, out, l, j, 0) - d_from_stream(in, out, j, l, 0);
      long double ei = d_from_stream(in, out, l, j, 1) + d_from_stream(in, out, j, l, 1);
      double ratio = (double)(fabsl(er) / bound);
      if (ratio > worst) worst = ratio;
      ratio = (double)(fabsl(ei) / bound);
      if (ratio > worst) worst = ratio;
    }
  }
  return worst;
}

double nkr_m_inv_residual_ratio(const nkr_m_inv_in_t *in, const nkr_m_inv_out_t *out)
{
  double worst = 0.0;
  int ke = out->ke;
  if (bounds_exempt(out)) return 0.0;
  long double s = ldexpl((long double)out->s.re, out->s.e);
  for (int l = 0; l < ke; l++) {
    int rl = -(in->f + 18 + out->gsh[l] + out->wsh[l]);
    for (int j = 0; j < ke; j++) {
      long double acc_re = 0.0L;
      long double acc_im = 0.0L;
      long double bound = 0.0L;
      for (int k = 0; k < ke; k++) {
        long double g_re, g_im;
        if (k <= j) {
          g_re = (long double)in->g_re[k][j];
          g_im = (long double)in->g_im[k][j];
        } else {
          g_re = (long double)in->g_re[j][k];
          g_im = -(long double)in->g_im[j][k];
        }
        if (k == j) {
          g_im = 0.0L;
          g_re += s;
        }
        long double d_re = d_from_stream(in, out, l, k, 0);
        long double d_im = d_from_stream(in, out, l, k, 1);
        acc_re += d_re * g_re - d_im * g_im;
        acc_im += d_re * g_im + d_im * g_re;
        bound += (ldexpl(1.0L, rl + out->csh[k]) + ldexpl(sqrtl(d_re * d_re + d_im * d_im), -16)) *
                 sqrtl(g_re * g_re + g_im * g_im);
      }
      if (l == j) acc_re -= 1.0L;
      long double d_re = d_from_stream(in, out, l, j, 0);
      long double d_im = d_from_stream(in, out, l, j, 1);
      bound += ldexpl((long double)out->lo_mant[j], out->lo_exp[j]) *
               sqrtl(d_re * d_re + d_im * d_im);
      bound *= 2.0L;
      long double err = sqrtl(acc_re * acc_re + acc_im * acc_im);
      double ratio = bound > 0.0L ? (double)(err / bound) : (err > 0.0L ? 1e9 : 0.0);
      if (ratio > worst) worst = ratio;
    }
  }
  return worst;
}
