/* ============================================================================
 * nkr_inv_d_check.c  Bounds on the inverter's own D
 * ============================================================================
 */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
#define NKR_DPI extern "C"
#else
#define NKR_DPI
#endif

#define CHK_MAX_N      16
#define CHK_MAX_BEATS  64
#define CHK_QUEUE      256
#define CHK_INSTANCES  8

/* Bundle flags and stream fields */
#define BF_INVALID     0
#define BF_INCOMPLETE  1
#define BF_ILL_COND    3
#define BF_NEAR_SING   4
#define BF_WEIGHT_SAT  5

#define BT_GEN_LSB     0
#define BT_BUNDLE_LSB  19
#define BT_SNAP_LSB    27
#define BT_FLAGS_LSB   71
#define BT_NOISE_LSB   87

#define SNAP_K_LSB     0
#define SNAP_F_LSB     11
#define SNAP_ZF_LSB    14

#define GRAM_W         44
#define GB_PER_BEAT    5
#define FIELD_W        85
#define FIELDS_PER     3
#define MU_W           20
#define WORDS_PER      6

typedef struct {
  uint32_t w[CHK_MAX_BEATS][8];
  int beats;
  unsigned zf_thresh;
} frame_t;

typedef struct {
  int n;
  char path[160];
  frame_t *queue[CHK_QUEUE];
  int head, tail;
  frame_t gram;
  frame_t inv;
  long inverted, checked, exempt, skipped;
  double herm_max, resid_max;
  char msg[512];
} checker_t;

static checker_t *checkers[CHK_INSTANCES];

static checker_t *get(int id)
{
  if (id < 0 || id >= CHK_INSTANCES) return NULL;
  return checkers[id];
}

/* ============================================================================
 * Fields
 * ========================================================================= */
static int64_t field(const uint32_t *beat, int lsb, int width, int is_signed)
{
  uint64_t v = 0;
  for (int b = 0; b < width; b++) {
    int pos = lsb + b;
    v |= (uint64_t)((beat[pos >> 5] >> (pos & 31)) & 1u) << b;
  }
  if (is_signed && width < 64 && ((v >> (width - 1)) & 1u)) v |= ~0ull << width;
  return (int64_t)v;
}

static int entry_index(int n, int i, int j)
{
  return i * n - i * (i - 1) / 2 + (j - i);
}

static int gram_beats(int n)
{
  return (n * (n + 1) + GB_PER_BEAT - 1) / GB_PER_BEAT;
}

static int field_beats(int n)
{
  return (n + FIELDS_PER - 1) / FIELDS_PER;
}

static int row_beats(int n)
{
  return (n + WORDS_PER - 1) / WORDS_PER;
}

static int bitlen(int64_t x)
{
  int b = 0;
  while (b < 63 && (x >> b) != 0) b++;
  return b;
}

/* ============================================================================
 * Instances
 * ========================================================================= */
NKR_DPI int nkr_inv_d_open(int layers, const char *path)
{
  for (int id = 0; id < CHK_INSTANCES; id++) {
    if (!checkers[id]) {
      checker_t *c = (checker_t *)calloc(1, sizeof(checker_t));
      if (!c) return -1;
      c->n = layers;
      snprintf(c->path, sizeof(c->path), "%s", path);
      checkers[id] = c;
      return id;
    }
  }
  return -1;
}

NKR_DPI void nkr_inv_d_reset(int id)
{
  checker_t *c = get(id);
  if (!c) return;
  while (c->head != c->tail) {
    free(c->queue[c->head]);
    c->head = (c->head + 1) % CHK_QUEUE;
  }
  c->gram.beats = 0;
  c->inv.beats = 0;
}

NKR_DPI const char *nkr_inv_d_message(int id)
{
  checker_t *c = get(id);
  return c ? c->msg : "no such checker";
}

/* Figures at the end of the test: 0 inverted, 1 checked, 2 exempt, 3 skipped */
NKR_DPI int nkr_inv_d_count(int id, int which)
{
  checker_t *c = get(id);
  if (!c) return -1;
  switch (which) {
    case 0: return (int)c->inverted;
    case 1: return (int)c->checked;
    case 2: return (int)c->exempt;
    default: return (int)c->skipped;
  }
}

NKR_DPI double nkr_inv_d_worst(int id, int which)
{
  checker_t *c = get(id);
  if (!c) return -1.0;
  return which ? c->resid_max : c->herm_max;
}

/* ============================================================================
 * Gram frames into inv
 * ========================================================================= */
/* Returns 1 with the message set when the frame cannot be kept */
NKR_DPI int nkr_inv_d_gram_beat(int id, const svBitVecVal *beat, int last, int zf_thresh)
{
  checker_t *c = get(id);
  if (!c) return 1;
  frame_t *f = &c->gram;
  if (f->beats == 0) f->zf_thresh = (unsigned)zf_thresh;
  if (f->beats < CHK_MAX_BEATS) memcpy(f->w[f->beats], beat, sizeof(f->w[0]));
  f->beats++;
  if (!last) return 0;

  int next = (c->tail + 1) % CHK_QUEUE;
  if (next == c->head) {
    snprintf(c->msg, sizeof(c->msg), "%d Gram frames in flight, none has come out", CHK_QUEUE);
    f->beats = 0;
    return 1;
  }
  frame_t *kept = (frame_t *)malloc(sizeof(frame_t));
  if (!kept) return 1;
  memcpy(kept, f, sizeof(frame_t));
  if ((unsigned)zf_thresh > kept->zf_thresh) kept->zf_thresh = (unsigned)zf_thresh;
  c->queue[c->tail] = kept;
  c->tail = next;
  f->beats = 0;
  return 0;
}

/* ============================================================================
 * Bounds of the numerics document, section 2
 * ========================================================================= */
typedef struct {
  long double re, im;
} cx_t;

static long double cabsl_(cx_t a)
{
  return sqrtl(a.re * a.re + a.im * a.im);
}

/* |a 2^ea - b 2^eb| <= 2^ea + 2^eb on one component, exact */
static int herm_ok(int64_t a, int ea, int64_t b, int eb, double *ratio)
{
  int lo = ea < eb ? ea : eb;
  int da = ea - lo, db = eb - lo;
  if (da > 100) da = 100;
  if (db > 100) db = 100;
  __int128 dev = ((__int128)a << da) - ((__int128)b << db);
  __int128 bound = ((__int128)1 << da) + ((__int128)1 << db);
  if (dev < 0) dev = -dev;
  *ratio = (double)dev / (double)bound;
  return dev <= bound;
}

static int check_body(checker_t *c, const frame_t *g, const frame_t *o, unsigned out_flags)
{
  const int n = c->n, fb = field_beats(n), rb = row_beats(n);
  uint64_t snap = (uint64_t)field(o->w[0], BT_SNAP_LSB, 44, 0);
  int k = (int)((snap >> SNAP_K_LSB) & 31), f = (int)((snap >> SNAP_F_LSB) & 7);
  int zf = (int)((snap >> SNAP_ZF_LSB) & 1), ke = k < n ? k : n;
  unsigned noise = (unsigned)field(o->w[0], BT_NOISE_LSB, 16, 0);
  int exempt = (out_flags >> BF_WEIGHT_SAT) & 1;
  int64_t mu_re[CHK_MAX_N][CHK_MAX_N], mu_im[CHK_MAX_N][CHK_MAX_N];
  int csh[CHK_MAX_N], r[CHK_MAX_N];
  long double s = 0.0L, zt = (g->zf_thresh & 0xFFFFu) ? (long double)(g->zf_thresh & 0xFFFFu) : 1.0L;
  cx_t gs[CHK_MAX_N][CHK_MAX_N], d[CHK_MAX_N][CHK_MAX_N];
  int errors = 0;

  /* Regularization from the noise of the tag beat */
  if (!zf) {
    unsigned ex = noise >> 11, mant = noise & 2047u;
    s = ex ? ldexpl((long double)(2048u + mant), (int)ex - 11 + 2 * f)
           : ldexpl((long double)mant, 2 * f - 10);
  }

  /* Row fields and mu */
  for (int l = 0; l < n; l++) {
    const uint32_t *beat = o->w[1 + l / FIELDS_PER];
    int base = FIELD_W * (l % FIELDS_PER);
    int64_t whole_lo = field(beat, base, 64, 0);
    int64_t whole_hi = field(beat, base + 64, FIELD_W - 64, 0);
    csh[l] = (int)field(beat, base + 0, 5, 0);
    r[l] = -(f + 18 + (int)field(beat, base + 5, 7, 0) + (int)field(beat, base + 12, 6, 0));
    if (l >= ke && (whole_lo || whole_hi) && !errors++)
      snprintf(c->msg, sizeof(c->msg), "row %d at or above Ke = %d has nonzero fields", l, ke);
    for (int j = 0; j < n; j++) {
      const uint32_t *mb = o->w[1 + fb + l * rb + j / WORDS_PER];
      int wb = 2 * MU_W * (j % WORDS_PER);
      mu_re[l][j] = field(mb, wb, MU_W, 1);
      mu_im[l][j] = field(mb, wb + MU_W, MU_W, 1);
      if ((l >= ke || j >= ke) && (mu_re[l][j] || mu_im[l][j]) && !errors++)
        snprintf(c->msg, sizeof(c->msg), "mu(%d,%d) outside Ke = %d is %lld%+lldj", l, j, ke,
                 (long long)mu_re[l][j], (long long)mu_im[l][j]);
    }
  }

  /* Gs = G + s I over the layers below Ke, diagonal Q ignored */
  for (int i = 0; i < ke; i++) {
    for (int j = 0; j < ke; j++) {
      int a = i < j ? i : j, b = i < j ? j : i, e = entry_index(n, a, b);
      const uint32_t *re_beat = g->w[1 + (2 * e) / GB_PER_BEAT];
      const uint32_t *im_beat = g->w[1 + (2 * e + 1) / GB_PER_BEAT];
      long double re = (long double)field(re_beat, GRAM_W * ((2 * e) % GB_PER_BEAT), GRAM_W, 1);
      long double im = (long double)field(im_beat, GRAM_W * ((2 * e + 1) % GB_PER_BEAT), GRAM_W, 1);
      if (i == j) {
        gs[i][j].re = re + s;
        gs[i][j].im = 0.0L;
      } else {
        gs[i][j].re = re;
        gs[i][j].im = i < j ? im : -im;
      }
    }
  }

  for (int l = 0; l < ke; l++) {
    for (int j = 0; j < ke; j++) {
      d[l][j].re = ldexpl((long double)mu_re[l][j], r[l] + csh[j]);
      d[l][j].im = ldexpl((long double)mu_im[l][j], r[l] + csh[j]);
    }
  }

  for (int l = 0; l < ke; l++) {
    for (int j = 0; j < ke; j++) {
      /* Hermitian: I and Q of D_lj - conj(D_jl) */
      double hr_re, hr_im;
      int ok_re = herm_ok(mu_re[l][j], r[l] + csh[j], mu_re[j][l], r[j] + csh[l], &hr_re);
      int ok_im = herm_ok(mu_im[l][j], r[l] + csh[j], -mu_im[j][l], r[j] + csh[l], &hr_im);
      double hr = hr_re > hr_im ? hr_re : hr_im;
      if (!exempt && hr > c->herm_max) c->herm_max = hr;
      if (!exempt && !(ok_re && ok_im) && !errors++)
        snprintf(c->msg, sizeof(c->msg),
                 "Hermitian bound broken at (%d,%d): D_lj - conj(D_jl) is %.3f of the bound "
                 "(mu %lld%+lldj and %lld%+lldj, exponents %d and %d)",
                 l, j, hr, (long long)mu_re[l][j], (long long)mu_im[l][j],
                 (long long)mu_re[j][l], (long long)mu_im[j][l], r[l] + csh[j], r[j] + csh[l]);

      /* Residual: |(D Gs - I)_lj| against its bound */
      cx_t acc = {0.0L, 0.0L};
      long double bound = 0.0L, lo = 0.0L;
      for (int m = 0; m < ke; m++) {
        acc.re += d[l][m].re * gs[m][j].re - d[l][m].im * gs[m][j].im;
        acc.im += d[l][m].re * gs[m][j].im + d[l][m].im * gs[m][j].re;
        bound += (ldexpl(1.0L, r[l] + csh[m]) + ldexpl(cabsl_(d[l][m]), -16)) * cabsl_(gs[m][j]);
      }
      if (l == j) acc.re -= 1.0L;
      {
        const uint32_t *dbeat = g->w[1 + (2 * entry_index(n, j, j)) / GB_PER_BEAT];
        int64_t gjj = field(dbeat, GRAM_W * ((2 * entry_index(n, j, j)) % GB_PER_BEAT), GRAM_W, 1);
        int pj = gjj > 0 ? (bitlen(gjj) + 1) / 2 : 0;
        if (zf) lo = zt * ldexpl(1.0L, 2 * pj - 16);
        else if (s == 0.0L) lo = ldexpl(1.0L, 2 * pj - 16);
      }
      bound = 2.0L * (bound + lo * cabsl_(d[l][j]));
      double rr = bound > 0.0L ? (double)(cabsl_(acc) / bound) : (cabsl_(acc) > 0.0L ? 1e30 : 0.0);
      if (!exempt && rr > c->resid_max) c->resid_max = rr;
      if (!exempt && rr > 1.0 && !errors++)
        snprintf(c->msg, sizeof(c->msg),
                 "residual bound broken at (%d,%d): |(D Gs - I)_lj| = %.3Le is %.3f of the bound "
                 "%.3Le",
                 l, j, cabsl_(acc), rr, bound);
    }
  }
  return errors;
}

/* ============================================================================
 * Inverse frames out of inv
 * ========================================================================= */
/* Returns 1 with the message set on a violation */
NKR_DPI int nkr_inv_d_inv_beat(int id, const svBitVecVal *beat, int last, int zf_thresh)
{
  checker_t *c = get(id);
  if (!c) return 1;
  frame_t *o = &c->inv;
  if (o->beats < CHK_MAX_BEATS) memcpy(o->w[o->beats], beat, sizeof(o->w[0]));
  o->beats++;
  if (!last) return 0;

  const int n = c->n, body_beats = field_beats(n) + n * row_beats(n);
  unsigned gen = (unsigned)field(o->w[0], BT_GEN_LSB, 19, 0);
  unsigned bundle = (unsigned)field(o->w[0], BT_BUNDLE_LSB, 8, 0);
  uint64_t snap = (uint64_t)field(o->w[0], BT_SNAP_LSB, 44, 0);
  unsigned out_flags = (unsigned)field(o->w[0], BT_FLAGS_LSB, 16, 0);
  int beats = o->beats, err = 0;
  o->beats = 0;

  if (c->head == c->tail) {
    if (out_flags & (1u << BF_INVALID)) {
      c->skipped++;
      return 0;
    }
    c->inverted++;
    snprintf(c->msg, sizeof(c->msg),
             "inverse of generation %05x bundle %u has no Gram frame at the input", gen, bundle);
    return 1;
  }
  frame_t *g = c->queue[c->head];
  c->head = (c->head + 1) % CHK_QUEUE;

  unsigned in_gen = (unsigned)field(g->w[0], BT_GEN_LSB, 19, 0);
  unsigned in_bundle = (unsigned)field(g->w[0], BT_BUNDLE_LSB, 8, 0);
  uint64_t in_snap = (uint64_t)field(g->w[0], BT_SNAP_LSB, 44, 0);
  unsigned in_flags = (unsigned)field(g->w[0], BT_FLAGS_LSB, 16, 0);
  int well_formed = g->beats == 1 + gram_beats(n);
  int undefined = !well_formed || (in_flags & ((1u << BF_INVALID) | (1u << BF_INCOMPLETE)));
  unsigned added = (1u << BF_ILL_COND) | (1u << BF_NEAR_SING) | (1u << BF_WEIGHT_SAT);
  if ((unsigned)zf_thresh > g->zf_thresh) g->zf_thresh = (unsigned)zf_thresh;

  if (gen != in_gen || bundle != in_bundle || (well_formed && snap != in_snap)) {
    snprintf(c->msg, sizeof(c->msg),
             "inverse of generation %05x bundle %u snapshot %011llx follows the Gram frame of "
             "generation %05x bundle %u snapshot %011llx",
             gen, bundle, (unsigned long long)snap, in_gen, in_bundle,
             (unsigned long long)in_snap);
    err = 1;
  } else if (undefined) {
    /* D is not defined: a tag beat alone with INVALID */
    c->skipped++;
    if (!(out_flags & (1u << BF_INVALID)) || beats != 1) {
      snprintf(c->msg, sizeof(c->msg),
               "generation %05x bundle %u: Gram frame of %d beats with flags %04x gave %d beats "
               "with flags %04x, expected the tag beat alone with INVALID",
               gen, bundle, g->beats, in_flags, beats, out_flags);
      err = 1;
    }
  } else {
    c->inverted++;
    if (out_flags & (1u << BF_INVALID)) {
      snprintf(c->msg, sizeof(c->msg),
               "generation %05x bundle %u: valid Gram frame gave INVALID (flags %04x)", gen,
               bundle, out_flags);
      err = 1;
    } else if (beats != 1 + body_beats) {
      snprintf(c->msg, sizeof(c->msg), "generation %05x bundle %u: %d beats, expected %d", gen,
               bundle, beats, 1 + body_beats);
      err = 1;
    } else if ((out_flags & ~added) != in_flags) {
      snprintf(c->msg, sizeof(c->msg),
               "generation %05x bundle %u: flags %04x out of Gram flags %04x", gen, bundle,
               out_flags, in_flags);
      err = 1;
    } else {
      char where[128];
      snprintf(where, sizeof(where), "generation %05x bundle %u flags %04x: ", gen, bundle,
               out_flags);
      if (check_body(c, g, o, out_flags)) {
        size_t len = strlen(where);
        memmove(c->msg + len, c->msg, sizeof(c->msg) - len - 1);
        memcpy(c->msg, where, len);
        c->msg[sizeof(c->msg) - 1] = 0;
        err = 1;
      } else if ((out_flags >> BF_WEIGHT_SAT) & 1) {
        c->exempt++;
      } else {
        c->checked++;
      }
    }
  }
  free(g);
  return err;
}
