/* ============================================================================
 * nkr_model_dl.c  Downlink precoding model and leakage meter
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "nkr_model_dl.h"

#define NL NKR_M_MAX_LAYERS
#define NA NKR_M_MAX_ANT
#define DL_SNAPSHOTS 3

typedef __int128 i128;

/* ============================================================================
 * Model state
 * ========================================================================= */
typedef struct {
  int present;
  int valid;
  int32_t a_re[NL][NA];
  int32_t a_im[NL][NA];
  uint32_t beta[NL];
  nkr_cd_t h[NA][NL];
  nkr_cd_t w[NL][NA];
  int k;

  /* Effective layer matrices through the reciprocal channel */
  uint64_t t_stamp;
  nkr_cd_t t[NL][NL];
  nkr_cd_t t_ref[NL][NL];
} dl_bundle_t;

typedef struct {
  int used;
  uint32_t gen;
  nkr_cfg_t cfg;
  int nb;
  uint64_t order;
  dl_bundle_t *b;
} dl_gen_t;

/* One accepted downlink RE and its expected beats */
typedef struct {
  uint32_t tag;
  uint32_t flags;
  int zeroed;
  int snap;
  uint32_t gen;
  int bundle;
  uint64_t symbol;
  int16_t x_re[NL];
  int16_t x_im[NL];
  int64_t s_re[NA];
  int64_t s_im[NA];
  uint32_t cal_in[NA];
  uint64_t cal_writes_in;
  int v_clamp;
  int beat;
  int32_t o_re[NA];
  int32_t o_im[NA];
} dl_re_t;

struct nkr_dl {
  int antennas;
  int layers;
  int prbs;
  int beats;
  int verbose;
  nkr_model_t *ul;

  /* Registers seen by the downlink */
  uint32_t cal[NA];
  int pend_antenna;
  uint32_t pend_data;
  uint64_t cal_writes;
  uint64_t cal_stamp;
  uint32_t err;
  uint64_t cnt_in;
  uint64_t cnt_out;
  uint64_t cnt_sat;
  uint32_t sat_ant[NA];

  /* Completed generations */
  dl_gen_t snaps[DL_SNAPSHOTS];
  uint64_t snap_order;
  int newest;

  /* Symbol binding */
  int have_prev;
  int prev_last;
  uint32_t prev_sym19;
  int bound;
  uint64_t symbol;

  /* Expected queue */
  dl_re_t *q;
  int q_cap;
  int q_head;
  int q_count;

  /* Outcome allowed when a newer pilot overtakes a symbol's intake */
  int tolerate_mism;
  uint64_t tolerated;

  /* Reciprocal channel */
  nkr_cd_t cal_err[NA];

  /* Leakage of the bundle run being measured */
  int run_open;
  uint64_t run_symbol;
  int run_snap;
  int run_bundle;
  double run_err[NL];
  double run_des[NL];

  /* Figures */
  double leak_worst;
  double leak_err_sum;
  double leak_des_sum;
  uint64_t leak_runs;
  int leak_worst_bundle;
  int leak_worst_layer;
};

/* ============================================================================
 * Helpers
 * ========================================================================= */
static int64_t rnd_sh(i128 x, int s)
{
  if (s <= 0) return (int64_t)x;
  return (int64_t)((x + ((i128)1 << (s - 1))) >> s);
}

static int64_t sat_w(int64_t x, int w)
{
  int64_t max = ((int64_t)1 << (w - 1)) - 1;
  if (x > max) return max;
  if (x < -max) return -max;
  return x;
}

static int16_t word_i(const uint32_t *data, int lane)
{
  return (int16_t)(data[lane] & 0xFFFFu);
}

static int16_t word_q(const uint32_t *data, int lane)
{
  return (int16_t)(data[lane] >> 16);
}

static nkr_cd_t cmul(nkr_cd_t a, nkr_cd_t b)
{
  nkr_cd_t r;
  r.re = a.re * b.re - a.im * b.im;
  r.im = a.re * b.im + a.im * b.re;
  return r;
}

static int cfg_nb(const nkr_cfg_t *c)
{
  int nb = c->p > 0 ? c->prb_count / c->p : 1;
  return nb < 1 ? 1 : nb;
}

/* ============================================================================
 * Construction and reset
 * ========================================================================= */
nkr_dl_t *nkr_dl_new(int antennas, int layers, int prbs)
{
  nkr_dl_t *d = (nkr_dl_t *)calloc(1, sizeof(nkr_dl_t));
  d->antennas = antennas;
  d->layers = layers;
  d->prbs = prbs;
  d->beats = antennas / NKR_M_LANES;
  d->ul = nkr_model_new(antennas, layers, prbs);
  d->q_cap = 256;
  d->q = (dl_re_t *)calloc((size_t)d->q_cap, sizeof(dl_re_t));
  for (int a = 0; a < NA; a++) {
    d->cal_err[a].re = 1.0;
    d->cal_err[a].im = 0.0;
  }
  nkr_dl_reset(d);
  nkr_dl_metrics_clear(d);
  return d;
}

static void snap_free(dl_gen_t *s)
{
  free(s->b);
  s->b = NULL;
  s->used = 0;
}

void nkr_dl_free(nkr_dl_t *d)
{
  if (!d) return;
  for (int i = 0; i < DL_SNAPSHOTS; i++) snap_free(&d->snaps[i]);
  nkr_model_free(d->ul);
  free(d->q);
  free(d);
}

void nkr_dl_verbose(nkr_dl_t *d, int level)
{
  d->verbose = level;
}

void nkr_dl_reset(nkr_dl_t *d)
{
  nkr_model_reset(d->ul);
  for (int a = 0; a < NA; a++) d->cal[a] = 0x00004000u;
  d->pend_antenna = -1;
  d->cal_writes = 0;
  d->cal_stamp++;
  d->err = 0;
  d->cnt_in = 0;
  d->cnt_out = 0;
  d->cnt_sat = 0;
  memset(d->sat_ant, 0, sizeof(d->sat_ant));
  for (int i = 0; i < DL_SNAPSHOTS; i++) snap_free(&d->snaps[i]);
  d->newest = -1;
  d->have_prev = 0;
  d->prev_last = 0;
  d->bound = -1;
  d->q_head = 0;
  d->q_count = 0;
  d->run_open = 0;
}

void nkr_dl_metrics_clear(nkr_dl_t *d)
{
  d->leak_worst = 0.0;
  d->leak_err_sum = 0.0;
  d->leak_des_sum = 0.0;
  d->leak_runs = 0;
  d->leak_worst_bundle = -1;
  d->leak_worst_layer = -1;
  d->run_open = 0;
}

/* ============================================================================
 * Registers and the uplink side
 * ========================================================================= */
void nkr_dl_apb_write(nkr_dl_t *d, uint32_t addr, uint32_t data)
{
  nkr_model_apb_write(d->ul, addr, data);
  if (addr == 0x44) d->err &= ~data;
  if (addr == 0x80 + 4 * NKR_DL_CNT_RE_IN) d->cnt_in = 0;
  if (addr == 0x80 + 4 * NKR_DL_CNT_RE_OUT) d->cnt_out = 0;
  if (addr == 0x80 + 4 * NKR_DL_CNT_SAT) d->cnt_sat = 0;
  if (addr >= 0x0C00 && addr < 0x0C00u + 4u * (uint32_t)d->antennas && (addr & 3u) == 0) {
    d->sat_ant[(addr - 0x0C00) / 4] = 0;
  }
  if (addr >= 0x8000 && addr < 0x8000u + 4u * (uint32_t)d->antennas && (addr & 3u) == 0) {
    d->cal[(addr - 0x8000) / 4] = data;
    d->pend_antenna = -1;
    d->cal_writes++;
    d->cal_stamp++;
  }
}

/* A CAL write whose APB transfer has started may take effect in the core
 * before its PREADY is seen */
void nkr_dl_apb_pending(nkr_dl_t *d, uint32_t addr, uint32_t data)
{
  if (addr >= 0x8000 && addr < 0x8000u + 4u * (uint32_t)d->antennas && (addr & 3u) == 0) {
    d->pend_antenna = (int)((addr - 0x8000) / 4);
    d->pend_data = data;
  }
}

/* Copies every bundle of a generation whose pilot has just completed */
static void snapshot(nkr_dl_t *d, uint32_t gen)
{
  const nkr_cfg_t *c = nkr_model_active(d->ul);
  int slot = -1;
  uint64_t oldest = ~0ull;
  for (int i = 0; i < DL_SNAPSHOTS; i++) {
    if (d->snaps[i].used && d->snaps[i].gen == gen) return;
  }
  for (int i = 0; i < DL_SNAPSHOTS; i++) {
    if (!d->snaps[i].used) {
      slot = i;
      break;
    }
    if (d->snaps[i].order < oldest && i != d->bound) {
      oldest = d->snaps[i].order;
      slot = i;
    }
  }
  dl_gen_t *s = &d->snaps[slot];
  snap_free(s);
  s->used = 1;
  s->gen = gen;
  s->cfg = *c;
  s->nb = cfg_nb(c);
  s->order = ++d->snap_order;
  s->b = (dl_bundle_t *)calloc((size_t)s->nb, sizeof(dl_bundle_t));
  for (int b = 0; b < s->nb; b++) {
    nkr_m_bundle_view_t v;
    dl_bundle_t *x = &s->b[b];
    if (!nkr_model_bundle_view(d->ul, gen, b, &v)) continue;
    x->present = 1;
    x->valid = v.valid;
    x->k = v.cfg.k;
    if (b == 0) s->cfg = v.cfg;
    memcpy(x->a_re, v.a_re, sizeof(x->a_re));
    memcpy(x->a_im, v.a_im, sizeof(x->a_im));
    memcpy(x->beta, v.beta, sizeof(x->beta));
    memcpy(x->h, v.ref->h, sizeof(x->h));
    memcpy(x->w, v.ref->w, sizeof(x->w));
  }
  d->newest = slot;
  if (d->verbose) fprintf(stderr, "dl model: generation %05x complete, %d bundles\n", gen, s->nb);
}

void nkr_dl_ul_beat(nkr_dl_t *d, const uint32_t *data, const uint32_t *user, int last)
{
  nkr_model_ul_beat(d->ul, data, user, last);
  if (!last) return;

  /* A pilot is complete with the RE of its range's last subcarrier */
  uint32_t role = (uint32_t)nkr_model_reg_expect(d->ul, 0x08);
  if (!((role & 1u) && (role & (1u << 8)))) return;
  uint32_t tag = user[0] & 0x7FFFFFFFu;
  int sc = (int)(tag >> 19);
  int slot = (int)((tag >> 4) & 31u);
  int sym = (int)(tag & 15u);
  if (slot >= NKR_M_SLOTS || sym >= NKR_M_SYMBOLS) return;
  uint32_t sched = (uint32_t)nkr_model_reg_expect(d->ul, 0x400u + 4u * (uint32_t)slot);
  if (((sched >> (2 * sym)) & 3u) != NKR_M_CLASS_PILOT) return;
  const nkr_cfg_t *c = nkr_model_active(d->ul);
  if (sc != (c->prb_first + c->prb_count) * 12 - 1) return;
  snapshot(d, tag & 0x7FFFFu);
}

/* ============================================================================
 * Precoding of one RE
 * ========================================================================= */
static dl_re_t *queue_push(nkr_dl_t *d)
{
  if (d->q_count == d->q_cap) {
    int cap = d->q_cap * 2;
    dl_re_t *q = (dl_re_t *)calloc((size_t)cap, sizeof(dl_re_t));
    for (int i = 0; i < d->q_count; i++) q[i] = d->q[(d->q_head + i) % d->q_cap];
    free(d->q);
    d->q = q;
    d->q_cap = cap;
    d->q_head = 0;
  }
  dl_re_t *re = &d->q[(d->q_head + d->q_count) % d->q_cap];
  d->q_count++;
  memset(re, 0, sizeof(*re));
  return re;
}

void nkr_dl_in_re(nkr_dl_t *d, const uint32_t *data, uint32_t user, int last)
{
  uint32_t tag = user & 0x7FFFFFFFu;
  uint32_t sym19 = tag & 0x7FFFFu;
  int sc = (int)(tag >> 19);

  /* Symbol start binds the newest completed generation */
  if (!d->have_prev || d->prev_last || sym19 != d->prev_sym19) {
    d->bound = d->newest;
    d->symbol++;
    if (d->verbose) {
      fprintf(stderr, "dl model: symbol %05x bound to %s%05x\n", sym19, d->bound < 0 ? "none " : "",
              d->bound < 0 ? 0u : d->snaps[d->bound].gen);
    }
  }
  d->have_prev = 1;
  d->prev_last = last;
  d->prev_sym19 = sym19;
  d->cnt_in++;

  dl_re_t *re = queue_push(d);
  re->tag = tag;
  re->symbol = d->symbol;
  re->snap = d->bound;
  re->gen = d->bound < 0 ? 0u : d->snaps[d->bound].gen;
  re->bundle = -1;
  re->cal_writes_in = d->cal_writes;
  memcpy(re->cal_in, d->cal, sizeof(re->cal_in));
  for (int l = 0; l < NL; l++) {
    re->x_re[l] = word_i(data, l);
    re->x_im[l] = word_q(data, l);
  }

  uint32_t flags = 0;
  const dl_bundle_t *b = NULL;
  if (d->bound < 0) {
    flags |= 1u << NKR_DL_FL_NO_WEIGHTS;
    d->err |= 1u << NKR_DL_ERR_NO_WEIGHTS;
  } else {
    const dl_gen_t *g = &d->snaps[d->bound];
    const nkr_cfg_t *c = &g->cfg;
    int prb = sc / 12;
    if (prb < c->prb_first || prb >= c->prb_first + c->prb_count) {
      flags |= 1u << NKR_DL_FL_FRAMING;
      d->err |= 1u << NKR_DL_ERR_FRAMING;
    } else {
      int bundle = (prb - c->prb_first) / c->p;
      if (bundle > g->nb - 1) bundle = g->nb - 1;
      re->bundle = bundle;
      b = &g->b[bundle];
      if (!b->present || !b->valid) flags |= 1u << NKR_DL_FL_INVALID;
    }
  }
  re->flags = flags;
  re->zeroed = (flags & NKR_DL_ZERO_FLAGS) != 0;
  if (re->zeroed) return;

  /* Layer normalization */
  int64_t v_re[NL], v_im[NL];
  for (int l = 0; l < NL; l++) {
    v_re[l] = 0;
    v_im[l] = 0;
    if (l >= b->k || l >= d->layers) continue;
    int64_t m = b->beta[l] & 0x3FFFFu;
    int e = (int)((b->beta[l] >> 18) & 63u);
    int sh = e - 16 > 0 ? e - 16 : 0;
    int64_t r = rnd_sh((i128)re->x_re[l] * m, sh);
    int64_t i = rnd_sh((i128)re->x_im[l] * m, sh);
    v_re[l] = sat_w(r, 18);
    v_im[l] = sat_w(i, 18);
    if (v_re[l] != r || v_im[l] != i) re->v_clamp = 1;
  }

  /* Lane sums with the detector weights, no conjugate */
  for (int a = 0; a < d->antennas; a++) {
    int64_t sr = 0, si = 0;
    for (int l = 0; l < d->layers; l++) {
      int64_t ar = b->a_re[l][a], ai = b->a_im[l][a];
      sr += ar * v_re[l] - ai * v_im[l];
      si += ar * v_im[l] + ai * v_re[l];
    }
    re->s_re[a] = sr;
    re->s_im[a] = si;
  }
}

int nkr_dl_pending(const nkr_dl_t *d)
{
  int beats = 0;
  for (int i = 0; i < d->q_count; i++) beats += d->beats - d->q[(d->q_head + i) % d->q_cap].beat;
  return beats;
}

/* o = sat_16(rnd(c * s, 30)), 1 when clamped */
static int calibrate(uint32_t cal, int64_t s_re, int64_t s_im, int32_t *o_re, int32_t *o_im)
{
  i128 c_re = (int16_t)(cal & 0xFFFFu);
  i128 c_im = (int16_t)(cal >> 16);
  int64_t r = rnd_sh(c_re * s_re - c_im * s_im, 30);
  int64_t i = rnd_sh(c_re * s_im + c_im * s_re, 30);
  int64_t rs = sat_w(r, 16), is = sat_w(i, 16);
  *o_re = (int32_t)rs;
  *o_im = (int32_t)is;
  return rs != r || is != i;
}

/* ============================================================================
 * Leakage through the reciprocal channel
 * ========================================================================= */
/* T = H_dl * diag(cal) * A^T * diag(beta) for the design's weights and
 * T_ref = H_dl * P_ref for the double-precision precoder with exact
 * calibration, H_dl[l][a] = h[a][l] * e_a */
static void bundle_matrices(nkr_dl_t *d, dl_bundle_t *b)
{
  if (b->t_stamp == d->cal_stamp) return;
  b->t_stamp = d->cal_stamp;
  const int k = b->k;
  double wn[NL];
  for (int m = 0; m < k; m++) {
    double n = 0.0;
    for (int a = 0; a < d->antennas; a++) n += b->w[m][a].re * b->w[m][a].re + b->w[m][a].im * b->w[m][a].im;
    wn[m] = n > 0.0 ? 1.0 / sqrt(n) : 0.0;
  }
  for (int l = 0; l < k; l++) {
    for (int m = 0; m < k; m++) {
      nkr_cd_t acc = {0.0, 0.0}, acc_ref = {0.0, 0.0};
      double beta = nkr_m_scale_value(b->beta[m]);
      for (int a = 0; a < d->antennas; a++) {
        nkr_cd_t hdl = cmul(b->h[a][l], d->cal_err[a]);
        nkr_cd_t c;
        c.re = (int16_t)(d->cal[a] & 0xFFFFu) / 16384.0;
        c.im = (int16_t)(d->cal[a] >> 16) / 16384.0;
        nkr_cd_t w;
        w.re = b->a_re[m][a] * beta;
        w.im = b->a_im[m][a] * beta;
        nkr_cd_t p = cmul(hdl, cmul(c, w));
        acc.re += p.re;
        acc.im += p.im;
        nkr_cd_t pr = cmul(b->h[a][l], b->w[m][a]);
        acc_ref.re += pr.re * wn[m];
        acc_ref.im += pr.im * wn[m];
      }
      b->t[l][m] = acc;
      b->t_ref[l][m] = acc_ref;
    }
  }
}

static void run_close(nkr_dl_t *d)
{
  if (!d->run_open) return;
  d->run_open = 0;
  const dl_gen_t *g = &d->snaps[d->run_snap];
  if (!g->used || !g->b) return;
  const dl_bundle_t *b = &g->b[d->run_bundle];
  for (int l = 0; l < b->k; l++) {
    if (d->run_des[l] <= 0.0) continue;
    double ratio = d->run_err[l] / d->run_des[l];
    d->leak_err_sum += d->run_err[l];
    d->leak_des_sum += d->run_des[l];
    if (ratio > d->leak_worst) {
      d->leak_worst = ratio;
      d->leak_worst_bundle = d->run_bundle;
      d->leak_worst_layer = l;
    }
  }
  d->leak_runs++;
}

/* Received layer signals of one output RE against the reference precoder
 * scaled to the design's own column gains, which removes the power
 * normalization's rounding and leaves leakage and quantization */
static void measure(nkr_dl_t *d, const dl_re_t *re)
{
  if (re->zeroed || re->snap < 0) return;
  dl_gen_t *g = &d->snaps[re->snap];
  if (!g->used || !g->b || g->gen != re->gen) return;
  dl_bundle_t *b = &g->b[re->bundle];
  if (!d->run_open || d->run_symbol != re->symbol || d->run_snap != re->snap ||
      d->run_bundle != re->bundle) {
    run_close(d);
    d->run_open = 1;
    d->run_symbol = re->symbol;
    d->run_snap = re->snap;
    d->run_bundle = re->bundle;
    memset(d->run_err, 0, sizeof(d->run_err));
    memset(d->run_des, 0, sizeof(d->run_des));
  }
  bundle_matrices(d, b);
  const int k = b->k;
  for (int l = 0; l < k; l++) {
    nkr_cd_t r = {0.0, 0.0};
    for (int a = 0; a < d->antennas; a++) {
      nkr_cd_t o = {(double)re->o_re[a], (double)re->o_im[a]};
      nkr_cd_t p = cmul(cmul(b->h[a][l], d->cal_err[a]), o);
      r.re += p.re;
      r.im += p.im;
    }
    nkr_cd_t e = r;
    for (int m = 0; m < k; m++) {
      nkr_cd_t x = {(double)re->x_re[m], (double)re->x_im[m]};
      nkr_cd_t tp = b->t_ref[l][m];
      double gr = b->t_ref[m][m].re, gi = b->t_ref[m][m].im;
      double den = gr * gr + gi * gi;
      if (den > 0.0) {
        nkr_cd_t ratio;
        ratio.re = (b->t[m][m].re * gr + b->t[m][m].im * gi) / den;
        ratio.im = (b->t[m][m].im * gr - b->t[m][m].re * gi) / den;
        tp = cmul(tp, ratio);
      }
      nkr_cd_t p = cmul(tp, x);
      e.re -= p.re;
      e.im -= p.im;
    }
    nkr_cd_t xl = {(double)re->x_re[l], (double)re->x_im[l]};
    nkr_cd_t des = cmul(b->t[l][l], xl);
    d->run_err[l] += e.re * e.re + e.im * e.im;
    d->run_des[l] += des.re * des.re + des.im * des.im;
  }
}

void nkr_dl_set_cal_error(nkr_dl_t *d, int antenna, double re, double im)
{
  if (antenna < 0 || antenna >= NA) return;
  d->cal_err[antenna].re = re;
  d->cal_err[antenna].im = im;
  d->cal_stamp++;
}

uint32_t nkr_dl_cal_code(const nkr_dl_t *d, int antenna)
{
  nkr_cd_t e = d->cal_err[antenna];
  double n = e.re * e.re + e.im * e.im;
  double cr = 16384.0 * e.re / n;
  double ci = -16384.0 * e.im / n;
  long ir = lround(cr), iq = lround(ci);
  if (ir > 32767) ir = 32767;
  if (ir < -32767) ir = -32767;
  if (iq > 32767) iq = 32767;
  if (iq < -32767) iq = -32767;
  return ((uint32_t)(uint16_t)iq << 16) | (uint32_t)(uint16_t)ir;
}

/* ============================================================================
 * Output check
 * ========================================================================= */
int nkr_dl_check_beat(nkr_dl_t *d, const uint32_t *data, const uint32_t *user, int last,
                      uint32_t *exp_data, uint32_t *exp_user, char *buf, int len)
{
  buf[0] = 0;
  memset(exp_data, 0, sizeof(uint32_t) * NKR_M_DATA_WORDS);
  memset(exp_user, 0, sizeof(uint32_t) * 2);
  if (d->q_count == 0) {
    snprintf(buf, (size_t)len, "output beat with no accepted RE");
    return 2;
  }
  dl_re_t *re = &d->q[d->q_head];
  int beat = re->beat;
  int bad = 0;
  int sat = 0;
  int alt_used = 0;

  /* Expected beat. The coefficient in force at the RE's input and that of
   * a CAL write still in its APB transfer are the alternatives. */
  for (int i = 0; i < NKR_M_LANES; i++) {
    int a = beat * NKR_M_LANES + i;
    int32_t o_re = 0, o_im = 0;
    int clamp = 0;
    if (!re->zeroed) {
      clamp = calibrate(d->cal[a], re->s_re[a], re->s_im[a], &o_re, &o_im);
      uint32_t got = data[i];
      uint32_t want = ((uint32_t)(uint16_t)o_im << 16) | (uint32_t)(uint16_t)o_re;
      uint32_t alts[2];
      int n_alt = 0;
      if (re->cal_writes_in != d->cal_writes && re->cal_in[a] != d->cal[a]) alts[n_alt++] = re->cal_in[a];
      if (d->pend_antenna == a) alts[n_alt++] = d->pend_data;
      for (int j = 0; j < n_alt && got != want; j++) {
        int32_t p_re, p_im;
        int c2 = calibrate(alts[j], re->s_re[a], re->s_im[a], &p_re, &p_im);
        uint32_t alt = ((uint32_t)(uint16_t)p_im << 16) | (uint32_t)(uint16_t)p_re;
        if (got == alt) {
          o_re = p_re;
          o_im = p_im;
          clamp = c2;
          alt_used = 1;
          want = alt;
        }
      }
    }
    sat |= clamp;
    if (clamp && d->sat_ant[a] < 0xFFFFu) d->sat_ant[a]++;
    re->o_re[a] = word_i(data, i);
    re->o_im[a] = word_q(data, i);
    exp_data[i] = ((uint32_t)(uint16_t)o_im << 16) | (uint32_t)(uint16_t)o_re;
    if (exp_data[i] != data[i]) bad = 1;
  }
  /* A clamped layer symbol flags every beat of its RE and no antenna */
  sat |= re->v_clamp;
  uint32_t flags = re->flags | (sat ? 1u << NKR_DL_FL_SAT : 0u);
  exp_user[0] = re->tag;
  exp_user[1] = flags & 0xFFu;
  int exp_last = beat == d->beats - 1;
  if (user[0] != exp_user[0] || (user[1] & 0xFFFFu) != exp_user[1]) bad = 1;
  if (last != exp_last) bad = 1;

  /* An RE overtaken by a newer pilot may leave as zeros with GEN_MISM or
   * INVALID, never with another generation's weights */
  if (bad && d->tolerate_mism && !re->zeroed && last == exp_last && user[0] == exp_user[0] &&
      (user[1] & ((1u << NKR_DL_FL_GEN_MISM) | (1u << NKR_DL_FL_INVALID))) != 0) {
    int zero = 1;
    for (int i = 0; i < NKR_M_LANES; i++) zero &= data[i] == 0;
    if (zero) {
      bad = 0;
      sat = 0;
      d->tolerated++;
      if (user[1] & (1u << NKR_DL_FL_GEN_MISM)) d->err |= 1u << NKR_DL_ERR_GEN_MISM;
    }
  }

  if (sat && !bad) {
    d->cnt_sat++;
    d->err |= 1u << NKR_DL_ERR_DL_SAT;
  }
  if (bad) {
    snprintf(buf, (size_t)len,
             "RE sc %u sym19 %05x beat %d: got flags %02x last %d, expected flags %02x last %d%s%s",
             re->tag >> 19, re->tag & 0x7FFFFu, beat, (user[1] >> 0) & 0xFFu, last, exp_user[1],
             exp_last, re->zeroed ? " (zeroed)" : "", alt_used ? " (old CAL on some lanes)" : "");
  }

  re->beat++;
  if (re->beat == d->beats) {
    d->cnt_out++;
    measure(d, re);
    d->q_head = (d->q_head + 1) % d->q_cap;
    d->q_count--;
  }
  return bad;
}

/* ============================================================================
 * Figures
 * ========================================================================= */
static double db10(double x)
{
  return x > 0.0 ? 10.0 * log10(x) : -999.0;
}

double nkr_dl_figure(const nkr_dl_t *d, const char *name)
{
  nkr_dl_t *dm = (nkr_dl_t *)d;
  if (strcmp(name, "cnt11") == 0) return (double)d->cnt_in;
  if (strcmp(name, "cnt12") == 0) return (double)d->cnt_out;
  if (strcmp(name, "cnt15") == 0) return (double)d->cnt_sat;
  if (strcmp(name, "err") == 0) return (double)d->err;
  if (strncmp(name, "sat", 3) == 0) {
    int a = atoi(name + 3);
    return a >= 0 && a < NA ? (double)d->sat_ant[a] : -1.0;
  }
  run_close(dm);
  if (strcmp(name, "leak_worst_db") == 0) return d->leak_runs ? db10(d->leak_worst) : -999.0;
  if (strcmp(name, "leak_mean_db") == 0) return db10(d->leak_des_sum > 0.0 ? d->leak_err_sum / d->leak_des_sum : 0.0);
  if (strcmp(name, "leak_runs") == 0) return (double)d->leak_runs;
  if (strcmp(name, "leak_worst_bundle") == 0) return d->leak_worst_bundle;
  if (strcmp(name, "leak_worst_layer") == 0) return d->leak_worst_layer;
  if (strcmp(name, "tolerated") == 0) return (double)d->tolerated;
  return -1.0;
}

/* ============================================================================
 * DPI
 * ========================================================================= */
#ifdef __cplusplus
#define NKR_DL_DPI extern "C"
#else
#define NKR_DL_DPI
#endif

#define DL_HANDLES 4

static nkr_dl_t *dl_models[DL_HANDLES];
static char dl_text[512];

static nkr_dl_t *dl_at(int h)
{
  return (h >= 0 && h < DL_HANDLES) ? dl_models[h] : NULL;
}

NKR_DL_DPI int nkr_dpi_dl_new(int antennas, int layers, int prbs)
{
  for (int h = 0; h < DL_HANDLES; h++) {
    if (!dl_models[h]) {
      dl_models[h] = nkr_dl_new(antennas, layers, prbs);
      return h;
    }
  }
  return -1;
}

NKR_DL_DPI void nkr_dpi_dl_reset(int h)
{
  if (dl_at(h)) nkr_dl_reset(dl_at(h));
}

NKR_DL_DPI void nkr_dpi_dl_verbose(int h, int level)
{
  if (dl_at(h)) nkr_dl_verbose(dl_at(h), level);
}

NKR_DL_DPI void nkr_dpi_dl_apb_write(int h, int addr, int data)
{
  if (dl_at(h)) nkr_dl_apb_write(dl_at(h), (uint32_t)addr, (uint32_t)data);
}

NKR_DL_DPI void nkr_dpi_dl_apb_pending(int h, int addr, int data)
{
  if (dl_at(h)) nkr_dl_apb_pending(dl_at(h), (uint32_t)addr, (uint32_t)data);
}

NKR_DL_DPI void nkr_dpi_dl_ul_beat(int h, const svBitVecVal *data, const svBitVecVal *user,
                                   int last)
{
  if (dl_at(h)) nkr_dl_ul_beat(dl_at(h), (const uint32_t *)data, (const uint32_t *)user, last);
}

NKR_DL_DPI void nkr_dpi_dl_in_re(int h, const svBitVecVal *data, const svBitVecVal *user,
                                 int last)
{
  if (dl_at(h)) nkr_dl_in_re(dl_at(h), (const uint32_t *)data, ((const uint32_t *)user)[0], last);
}

NKR_DL_DPI int nkr_dpi_dl_pending(int h)
{
  return dl_at(h) ? nkr_dl_pending(dl_at(h)) : 0;
}

NKR_DL_DPI int nkr_dpi_dl_check_beat(int h, const svBitVecVal *data, const svBitVecVal *user,
                                     int last, svBitVecVal *exp_data, svBitVecVal *exp_user)
{
  uint32_t ed[NKR_M_DATA_WORDS], eu[2];
  if (!dl_at(h)) return 2;
  int r = nkr_dl_check_beat(dl_at(h), (const uint32_t *)data, (const uint32_t *)user, last, ed, eu,
                            dl_text, (int)sizeof(dl_text));
  memcpy(exp_data, ed, sizeof(ed));
  exp_user[0] = eu[0];
  exp_user[1] = eu[1] & 0xFFFFu;
  return r;
}

NKR_DL_DPI const char *nkr_dpi_dl_text(void)
{
  return dl_text;
}

NKR_DL_DPI void nkr_dpi_dl_set_cal_error(int h, int antenna, double re, double im)
{
  if (dl_at(h)) nkr_dl_set_cal_error(dl_at(h), antenna, re, im);
}

NKR_DL_DPI int nkr_dpi_dl_cal_code(int h, int antenna)
{
  return dl_at(h) ? (int)nkr_dl_cal_code(dl_at(h), antenna) : 0x4000;
}

NKR_DL_DPI double nkr_dpi_dl_figure(int h, const char *name)
{
  return dl_at(h) ? nkr_dl_figure(dl_at(h), name) : -1.0;
}

NKR_DL_DPI void nkr_dpi_dl_tolerate_mism(int h, int on)
{
  if (dl_at(h)) dl_at(h)->tolerate_mism = on;
}

NKR_DL_DPI void nkr_dpi_dl_metrics_clear(int h)
{
  if (dl_at(h)) nkr_dl_metrics_clear(dl_at(h));
}

/* Drops the shadow model's expected uplink outputs, which the uplink
 * scoreboard checks against its own model */
NKR_DL_DPI void nkr_dpi_dl_trim(int h)
{
  nkr_out_re_t re;
  if (!dl_at(h)) return;
  while (nkr_model_ul_pop(dl_at(h)->ul, &re)) {
  }
}
