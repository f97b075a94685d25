/* ============================================================================
 * nkr_inv_ref.c  Bit-exact inverter model, from the numerics document
 * ============================================================================
 */
#include "nkr_inv_ref.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

typedef __int128 i128;

static int g_w = 24;
static int g_mu_w = 20;

void nkr_inv_ref_set_mant_w(int w) { g_w = w; }
int nkr_inv_ref_mant_w(void) { return g_w; }
void nkr_inv_ref_set_mu_w(int m) { g_mu_w = m; }
int nkr_inv_ref_mu_w(void) { return g_mu_w; }

/* ----------------------------------------------------------------------------
 * Integer helpers
 * ------------------------------------------------------------------------- */
static int bitlen_u(unsigned __int128 x) {
  int n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

/* Signed bit length: bits of the shortest two's complement form */
static int sbl(i128 x) {
  if (x < 0) x = ~x;
  return bitlen_u((unsigned __int128)x) + 1;
}

/* Round half up right shift by s, or exact left shift for s <= 0 */
static i128 rnd_shift(i128 x, int s) {
  if (s <= 0) return x << (-s);
  if (s > 120) return 0;
  return (x + ((i128)1 << (s - 1))) >> s;
}

/* Floor right shift by s (s >= 0), capped */
static i128 floor_shift(i128 x, int s) {
  if (s > 120) s = 120;
  return x >> s;
}

static int64_t sat_w(i128 x, int w) {
  i128 m = ((i128)1 << (w - 1)) - 1;
  if (x > m) return (int64_t)m;
  if (x < -m) return (int64_t)-m;
  return (int64_t)x;
}

/* ----------------------------------------------------------------------------
 * Seed tables, recomputed from their defining formulas
 * ------------------------------------------------------------------------- */
uint32_t nkr_recip_seed(uint32_t index) {
  uint64_t num = 1ull << 21;                 /* 2^(S+I+1) */
  uint64_t den = 512 + 2 * (uint64_t)index + 1;
  uint64_t seed = (2 * num + den) / (2 * den);
  return seed > 4095 ? 4095 : (uint32_t)seed;
}

static uint64_t isqrt_u64(uint64_t x) {
  uint64_t r = (uint64_t)sqrt((double)x);
  while (r * r > x) r--;
  while ((r + 1) * (r + 1) <= x) r++;
  return r;
}

uint32_t nkr_rsqrt_seed(uint32_t index) {
  uint64_t parity = index >> 8;
  uint64_t fraction = index & 255;
  uint64_t den = (1 + parity) * (512 + 2 * fraction + 1);
  uint64_t twice_sq = (1ull << (2 * 12 + 8 + 3)) / den;
  uint64_t seed = (isqrt_u64(twice_sq) + 1) / 2;
  return seed > 4095 ? 4095 : (uint32_t)seed;
}

/* ----------------------------------------------------------------------------
 * Internal float
 * ------------------------------------------------------------------------- */
static nkr_nf_t nf_zero(void) {
  nkr_nf_t z = {0, 0, NKR_NF_EZERO};
  return z;
}

static int nf_is_zero(nkr_nf_t x) { return x.re == 0 && x.im == 0; }

/* Exact complex value times 2^e, rounded to W bits */
static nkr_nf_t nf_norm(i128 xr, i128 xi, int e) {
  nkr_nf_t r;
  int n, sh;
  if (xr == 0 && xi == 0) return nf_zero();
  n = sbl(xr);
  if (sbl(xi) > n) n = sbl(xi);
  sh = n - (g_w - 1);
  r.re = (int64_t)rnd_shift(xr, sh);
  r.im = (int64_t)rnd_shift(xi, sh);
  r.e = e + sh;
  if (r.e < -511) return nf_zero();
  if (r.e > 511) r.e = 511;
  return r;
}

double nkr_nf_to_double_re(nkr_nf_t x) {
  return nf_is_zero(x) ? 0.0 : ldexp((double)x.re, x.e);
}
double nkr_nf_to_double_im(nkr_nf_t x) {
  return nf_is_zero(x) ? 0.0 : ldexp((double)x.im, x.e);
}

/* a - r * q, the elimination update, diag forces the imaginary part to 0 */
static nkr_nf_t nf_update(nkr_nf_t a, nkr_nf_t r, nkr_nf_t q, int diag) {
  int w = g_w;
  int a_nz = !nf_is_zero(a);
  int p_nz = !nf_is_zero(r) && !nf_is_zero(q);
  i128 ar = 0, ai = 0, pr = 0, pi = 0, sr, si;
  int e_l;
  if (!a_nz && !p_nz) return nf_zero();
  if (p_nz && (!a_nz || r.e + q.e + 2 * w - 3 >= a.e + w - 2)) {
    int e_p = r.e + q.e;
    int k = a.e - e_p;
    e_l = e_p;
    if (a_nz) {
      if (k >= 0) {
        ar = (i128)a.re << k;
        ai = (i128)a.im << k;
      } else {
        int s = -k > 2 * w ? 2 * w : -k;
        ar = floor_shift(a.re, s);
        ai = floor_shift(a.im, s);
      }
    }
    pr = (i128)r.re * q.re - (i128)r.im * q.im;
    pi = (i128)r.re * q.im + (i128)r.im * q.re;
  } else {
    e_l = a.e - (w - 1);
    ar = (i128)a.re << (w - 1);
    ai = (i128)a.im << (w - 1);
    if (p_nz) {
      int d = e_l - (r.e + q.e);
      i128 qr, qi;
      if (d > 2 * w) d = 2 * w;
      qr = floor_shift(q.re, d);
      qi = floor_shift(q.im, d);
      pr = (i128)r.re * qr - (i128)r.im * qi;
      pi = (i128)r.re * qi + (i128)r.im * qr;
    }
  }
  sr = ar - pr;
  si = diag ? 0 : ai - pi;
  return nf_norm(sr, si, e_l);
}

/* Reciprocal of a positive real float: seed table and one Newton step */
static nkr_nf_t nf_recip(nkr_nf_t p) {
  int w = g_w;
  int64_t x = p.re;
  int e_p = p.e;
  uint32_t idx, y0;
  i128 v, e, y1;
  if (x == (1ll << (w - 2))) {
    x >>= 1;
    e_p += 1;
  }
  idx = (uint32_t)((x >> (w - 11)) & 255);
  y0 = nkr_recip_seed(idx);
  v = (i128)x * y0;
  e = ((i128)1 << (w + 10)) - v;
  y1 = (i128)y0 * e;
  return nf_norm(y1, 0, -e_p - 2 * w - 18);
}

/* Exact compare of a real float against Y * 2^ey, Y > 0: 1 if below */
static int nf_below(nkr_nf_t p, i128 y, int ey) {
  int ea, eb;
  if (p.re <= 0 || nf_is_zero(p)) return 1;
  ea = p.e + bitlen_u((unsigned __int128)p.re);
  eb = ey + bitlen_u((unsigned __int128)y);
  if (ea != eb) return ea < eb;
  if (p.e >= ey) return ((i128)p.re << (p.e - ey)) < y;
  return (i128)p.re < (y << (ey - p.e));
}

/* ----------------------------------------------------------------------------
 * UF16 and scale format
 * ------------------------------------------------------------------------- */
/* Positive Y * 2^ey to UF16 with the given bias, round half up */
static uint32_t uf16_from(i128 y, int ey, int bias) {
  int b, ex;
  i128 code;
  if (y <= 0) return 0;
  b = bitlen_u((unsigned __int128)y);
  ex = ey + b - 1 + bias;
  if (ex > 31) return 0xFFFF;
  if (ex >= 1) {
    i128 m12 = rnd_shift(y, b - 12);
    code = (i128)ex * 2048 + (m12 - 2048);
  } else {
    code = rnd_shift(y, -(ey + 10 + bias));
  }
  if (code > 0xFFFF) code = 0xFFFF;
  return (uint32_t)code;
}

/* Positive Y * 2^ey to {exp[23:18], mant[17:0]}, value mant * 2^-exp */
static uint32_t scale_from(i128 y, int ey) {
  int b, ex;
  i128 m;
  if (y <= 0) return 0;
  b = bitlen_u((unsigned __int128)y);
  m = rnd_shift(y, b - 18);
  if (m == (1 << 18)) {
    m = 1 << 17;
    b += 1;
  }
  ex = -(ey + b - 18);
  if (ex < 0) return (0u << 18) | ((1u << 18) - 1);
  if (ex > 63) return 0;
  return ((uint32_t)ex << 18) | (uint32_t)m;
}

double nkr_uf16_value(uint32_t code, int bias) {
  uint32_t ex = (code >> 11) & 31, m = code & 2047;
  if (ex == 0) return ldexp((double)m / 2048.0, 1 - bias);
  return ldexp(1.0 + m / 2048.0, (int)ex - bias);
}

double nkr_scale_value(uint32_t code) {
  return ldexp((double)(code & 0x3FFFF), -(int)((code >> 18) & 63));
}

/* ----------------------------------------------------------------------------
 * Noise variance
 * ------------------------------------------------------------------------- */
static uint32_t noise_uf16(int64_t resid, uint32_t dof, uint32_t floor_code) {
  uint32_t code = 0;
  if (dof != 0 && resid > 0) {
    int bd = bitlen_u(dof);
    uint32_t x = dof << (16 - bd);
    uint32_t y0 = nkr_recip_seed((x >> 7) & 255);
    int64_t v = (int64_t)x * y0;
    int64_t e = (1ll << 28) - v;
    int64_t y1 = (int64_t)y0 * e;
    int64_t q = y1 >> 20;
    i128 prod = (i128)resid * q;
    code = uf16_from(prod, -22 - bd, 0);
  }
  return code > floor_code ? code : floor_code;
}

/* UF16 bias 0 times 2^(2F) as an internal float */
static nkr_nf_t uf16_to_nf(uint32_t code, int two_f) {
  uint32_t ex = (code >> 11) & 31, m = code & 2047;
  if (ex == 0) return nf_norm(m, 0, -10 + two_f);
  return nf_norm(2048 + m, 0, (int)ex - 11 + two_f);
}

/* ----------------------------------------------------------------------------
 * The inverter
 * ------------------------------------------------------------------------- */
static int entry_index(int n, int i, int j) {
  return i * n - i * (i - 1) / 2 + (j - i);
}

static int ceil_half_bitlen(int64_t g) {
  if (g <= 0) return 0;
  return (bitlen_u((unsigned __int128)g) + 1) / 2;
}

static int floor_div2(int x) { return (x >= 0) ? x / 2 : -((-x + 1) / 2); }

void nkr_inv_ref_run(const nkr_inv_in_t *in, nkr_inv_out_t *out) {
  int n = in->n;
  int w = g_w;
  int k_req = (int)(in->snap & 31);
  int f = (int)((in->snap >> 11) & 7);
  int zf = (int)((in->snap >> 14) & 1);
  int k_eff = k_req > n ? n : k_req;
  int pexp[NKR_INV_MAX_N], csh[NKR_INV_MAX_N];
  nkr_nf_t t[NKR_INV_MAX_N][NKR_INV_MAX_N], t2[NKR_INV_MAX_N][NKR_INV_MAX_N];
  int aux[NKR_INV_MAX_N], aux2[NKR_INV_MAX_N];
  nkr_nf_t s_sigma, s;
  uint32_t flags = in->flags;
  int i, j, k, l;

  memset(out, 0, sizeof(*out));
  out->gen = in->gen;
  out->bundle = in->bundle;
  out->snap = in->snap;
  out->k_eff = k_eff;
  out->f_scale = f;
  out->zf = zf;

  /* Invalid or incomplete bundles give a tag beat only */
  if (in->flags & 3u) {
    out->body = 0;
    out->flags = (in->flags | 1u) & 0xFFFF;
    out->noise = 0;
    return;
  }
  out->body = 1;

  /* Noise variance and regularization */
  /* R is the signed residual field of the tag beat */
  out->noise = noise_uf16((int64_t)((uint64_t)in->resid << (64 - NKR_INV_RESID_W)) >>
                              (64 - NKR_INV_RESID_W),
                          in->dof,
                          in->cfg_noise_floor & 0xFFFF);
  s_sigma = uf16_to_nf(out->noise, 2 * f);
  s = zf ? nf_zero() : s_sigma;
  out->s = s;
  out->s_sigma = s_sigma;

  /* Column shifts and pivot scales */
  for (j = 0; j < n; j++) {
    if (j < k_eff) {
      pexp[j] = ceil_half_bitlen(in->g_re[entry_index(n, j, j)]);
      csh[j] = 17 - pexp[j] > 0 ? 17 - pexp[j] : 0;
    } else {
      pexp[j] = 0;
      csh[j] = 0;
    }
  }

  /* Input matrix in the internal float */
  for (i = 0; i < n; i++) {
    aux[i] = pexp[i];
    for (j = i; j < n; j++) {
      int ix = entry_index(n, i, j);
      if (i >= k_eff || j >= k_eff) {
        t[i][j] = (i == j) ? nf_norm(1, 0, 0) : nf_zero();
      } else if (i == j) {
        i128 g = in->g_re[ix];
        if (nf_is_zero(s)) {
          t[i][j] = nf_norm(g, 0, 0);
        } else if (s.e >= 0) {
          t[i][j] = nf_norm(g + ((i128)s.re << s.e), 0, 0);
        } else {
          t[i][j] = nf_norm((g << (-s.e)) + s.re, 0, s.e);
        }
      } else {
        t[i][j] = nf_norm(in->g_re[ix], in->g_im[ix], 0);
      }
    }
  }

  /* N elimination steps, each in the index order of its own stage */
  for (k = 0; k < n; k++) {
    nkr_nf_t p = t[0][0], inv, r[NKR_INV_MAX_N];
    memcpy(out->step[k], t, sizeof(t));
    int pk = aux[0];
    p.im = 0;
    if (k < k_eff) {
      if (zf) {
        int64_t thr = in->cfg_zf_thresh & 0xFFFF;
        if (thr < 1) thr = 1;
        if (nf_below(p, thr, 2 * pk - 16)) {
          p = nf_norm(thr, 0, 2 * pk - 16);
          flags |= 1u << 3;
          out->clamped[k] = 1;
        }
      } else {
        int64_t mth = in->cfg_mmse_thresh & 0xFFFF;
        if (!nf_is_zero(s) && mth != 0 &&
            nf_below(p, (i128)mth * s.re, s.e - 8)) {
          flags |= 1u << 4;
        }
        if (!nf_is_zero(s)) {
          if (nf_below(p, s.re, s.e)) {
            p = s;
            out->clamped[k] = 1;
          }
        } else if (nf_below(p, 1, 2 * pk - 16)) {
          p = nf_norm(1, 0, 2 * pk - 16);
          flags |= 1u << 4;
          out->clamped[k] = 1;
        }
      }
    }
    out->pivot[k] = p;
    inv = nf_recip(p);
    for (i = 1; i < n; i++) {
      nkr_nf_t q = t[0][i];
      r[i] = nf_norm((i128)q.re * inv.re, -(i128)q.im * inv.re, q.e + inv.e);
    }
    for (i = 1; i < n; i++) {
      for (j = i; j < n; j++) {
        t2[i - 1][j - 1] = nf_update(t[i][j], r[i], t[0][j], i == j);
      }
      t2[i - 1][n - 1] = r[i];
      aux2[i - 1] = aux[i];
    }
    t2[n - 1][n - 1].re = -inv.re;
    t2[n - 1][n - 1].im = 0;
    t2[n - 1][n - 1].e = inv.e;
    aux2[n - 1] = pk;
    memcpy(t, t2, sizeof(t));
    memcpy(aux, aux2, sizeof(aux));
  }

  memcpy(out->step[n], t, sizeof(t));

  /* D = -T, full matrix */
  for (i = 0; i < n; i++) {
    for (j = i; j < n; j++) {
      nkr_nf_t d = t[i][j];
      d.re = -d.re;
      d.im = -d.im;
      if (nf_is_zero(d)) d = nf_zero();
      out->d[i][j] = d;
      d.im = -d.im;
      out->d[j][i] = d;
    }
  }

  /* Rows of the output */
  for (l = 0; l < k_eff; l++) {
    nkr_nf_t dll = out->d[l][l];
    nkr_nf_t nrow, tl;
    int rmax = -100000, emax = -100000, r_l, t_l, wsh, gsh;
    for (j = 0; j < k_eff; j++) {
      nkr_nf_t d = out->d[l][j];
      if (nf_is_zero(d)) continue;
      if (d.e - csh[j] > rmax) rmax = d.e - csh[j];
      if (d.e > emax) emax = d.e;
    }
    r_l = rmax + w - 1 - g_mu_w;
    t_l = -(f + r_l + 18);
    if (t_l < 0) {
      r_l = -(f + 18);
      t_l = 0;
      flags |= 1u << 5;
    }
    out->r_row[l] = r_l;
    for (j = 0; j < k_eff; j++) {
      nkr_nf_t d = out->d[l][j];
      int sh = r_l + csh[j] - d.e;
      if (nf_is_zero(d)) continue;
      if (sh < -60) sh = -60;
      out->mu_re[l][j] = (int32_t)sat_w(rnd_shift(d.re, sh), g_mu_w);
      out->mu_im[l][j] = (int32_t)sat_w(rnd_shift(d.im, sh), g_mu_w);
    }

    /* Squared row norm of W */
    if (zf) {
      nrow = dll;
    } else {
      i128 acc = 0, x, y;
      nkr_nf_t ssum;
      int kk;
      for (j = 0; j < k_eff; j++) {
        nkr_nf_t d = out->d[l][j];
        i128 a, b;
        int sh;
        if (nf_is_zero(d)) continue;
        a = floor_shift(d.re, w - 18);
        b = floor_shift(d.im, w - 18);
        sh = 2 * (emax - d.e);
        acc += floor_shift(a * a + b * b, sh > 63 ? 63 : sh);
      }
      ssum = nf_norm(acc * s.re, 0, s.e + 2 * (emax + w - 18));
      x = (i128)dll.re << w;
      kk = nf_is_zero(ssum) ? -1000 : ssum.e - dll.e + w;
      if (kk >= 0) {
        if (kk > w) kk = w;
        y = (i128)ssum.re << kk;
      } else {
        y = floor_shift(ssum.re, -kk);
      }
      x -= y;
      if (x < ((i128)dll.re << (w - 13))) x = (i128)dll.re << (w - 13);
      nrow = nf_norm(x, 0, dll.e - w);
    }

    /* Shifts */
    {
      int lam = nrow.e + w - 2;
      wsh = floor_div2(-4 - 2 * f - lam);
      if (wsh < 0) wsh = 0;
      if (wsh > 63) wsh = 63;
      if (wsh > t_l) wsh = t_l;
      gsh = t_l - wsh;
      if (gsh > 127) gsh = 127;
    }
    out->csh[l] = (uint32_t)csh[l];
    out->gsh[l] = (uint32_t)gsh;
    out->wsh[l] = (uint32_t)wsh;

    /* DL normalization */
    {
      int64_t x = nrow.re;
      int en = nrow.e, ebig, par;
      uint32_t idx, y0;
      i128 u, y1;
      if (x == (1ll << (w - 2))) {
        x >>= 1;
        en += 1;
      }
      ebig = en + w - 3;
      par = ebig & 1;
      idx = ((uint32_t)par << 8) | (uint32_t)((x >> (w - 11)) & 255);
      y0 = nkr_rsqrt_seed(idx);
      u = (i128)x * ((i128)y0 * y0);
      if (par) u <<= 1;
      y1 = (i128)y0 * ((((i128)3) << (w + 21)) - u);
      out->beta[l] = scale_from(y1, -w - 34 - (ebig - par) / 2 -
                                        (wsh + 18 + f));
    }

    /* Bias and SINR */
    tl = nf_is_zero(s_sigma) ? nf_zero()
                             : nf_norm((i128)s_sigma.re * dll.re, 0,
                                       s_sigma.e + dll.e);
    if (zf) {
      out->bias[l] = (17u << 18) | (1u << 17);
      if (nf_is_zero(tl)) {
        out->sinr[l] = 0xFFFF;
      } else {
        nkr_nf_t rt = nf_recip(tl);
        out->sinr[l] = uf16_from(rt.re, rt.e, 15);
      }
    } else {
      i128 tf, uq;
      nkr_nf_t uf, rb;
      if (nf_is_zero(tl)) {
        tf = 0;
      } else if (tl.e + 30 >= 0) {
        int sh = tl.e + 30;
        tf = sh > 40 ? ((i128)1 << 40) : ((i128)tl.re << sh);
      } else {
        tf = floor_shift(tl.re, -(tl.e + 30));
      }
      uq = ((i128)1 << 30) - tf;
      if (uq < 1) uq = 1;
      uf = nf_norm(uq, 0, -30);
      rb = nf_recip(uf);
      out->bias[l] = scale_from(rb.re, rb.e);
      if (nf_is_zero(tl)) {
        out->sinr[l] = 0xFFFF;
      } else {
        nkr_nf_t rt = nf_recip(tl);
        out->sinr[l] = uf16_from((i128)uf.re * rt.re, uf.e + rt.e, 15);
      }
    }
  }
  out->flags = flags & 0xFFFF;
}

/* ----------------------------------------------------------------------------
 * Beat packing
 * ------------------------------------------------------------------------- */
static void put_bits(uint32_t beat[8], int lsb, int width, uint64_t value) {
  int b;
  for (b = 0; b < width; b++) {
    int pos = lsb + b;
    uint32_t bit = (uint32_t)((value >> b) & 1u);
    beat[pos >> 5] = (beat[pos >> 5] & ~(1u << (pos & 31))) |
                     (bit << (pos & 31));
  }
}

int nkr_inv_ref_beats(const nkr_inv_out_t *out, int n, uint32_t beats[][8],
                      int max_beats) {
  int word_w = 2 * g_mu_w, words = 256 / word_w;
  int field_beats = (n + 2) / 3, row_beats = (n + words - 1) / words;
  int count = 0, b, l, j;
  if (max_beats < 1) return 0;
  memset(beats[0], 0, 32);
  put_bits(beats[0], 0, 19, out->gen);
  put_bits(beats[0], 19, 8, out->bundle);
  put_bits(beats[0], 27, 44, out->snap);
  put_bits(beats[0], 71, 16, out->flags);
  put_bits(beats[0], 87, 16, out->noise);
  count = 1;
  if (!out->body) return count;
  for (b = 0; b < field_beats && count < max_beats; b++) {
    memset(beats[count], 0, 32);
    for (l = 3 * b; l < 3 * b + 3 && l < n; l++) {
      int base = 85 * (l - 3 * b);
      put_bits(beats[count], base + 0, 5, out->csh[l]);
      put_bits(beats[count], base + 5, 7, out->gsh[l]);
      put_bits(beats[count], base + 12, 6, out->wsh[l]);
      put_bits(beats[count], base + 18, 24, out->beta[l]);
      put_bits(beats[count], base + 42, 24, out->bias[l]);
      put_bits(beats[count], base + 66, 16, out->sinr[l]);
    }
    count++;
  }
  for (l = 0; l < n; l++) {
    for (b = 0; b < row_beats && count < max_beats; b++) {
      memset(beats[count], 0, 32);
      for (j = words * b; j < words * b + words && j < n; j++) {
        int base = word_w * (j - words * b);
        uint64_t mask = (1ull << g_mu_w) - 1;
        put_bits(beats[count], base, g_mu_w,
                 (uint64_t)(uint32_t)out->mu_re[l][j] & mask);
        put_bits(beats[count], base + g_mu_w, g_mu_w,
                 (uint64_t)(uint32_t)out->mu_im[l][j] & mask);
      }
      count++;
    }
  }
  return count;
}

int nkr_inv_ref_gram_beats(const nkr_inv_in_t *in, uint32_t beats[][8],
                           int max_beats) {
  int n = in->n;
  int entries = n * (n + 1) / 2;
  int body = (2 * entries + 4) / 5;
  int b, i;
  if (max_beats < 1 + body) return 0;
  memset(beats[0], 0, 32);
  put_bits(beats[0], 0, 19, in->gen);
  put_bits(beats[0], 19, 8, in->bundle);
  put_bits(beats[0], 27, 44, in->snap);
  put_bits(beats[0], 71, 16, in->flags);
  put_bits(beats[0], NKR_INV_RESID_LSB, NKR_INV_RESID_W,
           (uint64_t)in->resid & ((1ull << NKR_INV_RESID_W) - 1));
  put_bits(beats[0], NKR_INV_DOF_LSB, 16, in->dof);
  for (b = 0; b < body; b++) {
    memset(beats[1 + b], 0, 32);
    for (i = 0; i < 5; i++) {
      int sc = 5 * b + i;
      int64_t v = 0;
      if (sc < 2 * entries) v = (sc & 1) ? in->g_im[sc >> 1] : in->g_re[sc >> 1];
      put_bits(beats[1 + b], 44 * i, 44, (uint64_t)v & ((1ull << 44) - 1));
    }
  }
  return 1 + body;
}

/* ----------------------------------------------------------------------------
 * Float primitives, for block-level tests
 * ------------------------------------------------------------------------- */
nkr_nf_t nkr_inv_ref_update(nkr_nf_t a, nkr_nf_t r, nkr_nf_t q, int diag) {
  return nf_update(a, r, q, diag);
}

nkr_nf_t nkr_inv_ref_recip(nkr_nf_t p) { return nf_recip(p); }
