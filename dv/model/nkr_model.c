/* ============================================================================
 * nkr_model.c  Uplink reference model: registers, bundles and REs
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nkr_model.h"

#define NL NKR_M_MAX_LAYERS
#define NA NKR_M_MAX_ANT

typedef __int128 i128;

/* ============================================================================
 * Bit fields
 * ========================================================================= */
uint32_t nkr_bits_get(const uint32_t *words, int lsb, int width)
{
  uint32_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    v |= ((words[b >> 5] >> (b & 31)) & 1u) << i;
  }
  return v;
}

void nkr_bits_set(uint32_t *words, int lsb, int width, uint32_t value)
{
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t mask = 1u << (b & 31);
    if ((value >> i) & 1u) {
      words[b >> 5] |= mask;
    } else {
      words[b >> 5] &= ~mask;
    }
  }
}

static int16_t lane_i(const uint32_t *data, int lane)
{
  return (int16_t)(data[lane] & 0xFFFFu);
}

static int16_t lane_q(const uint32_t *data, int lane)
{
  return (int16_t)(data[lane] >> 16);
}

static int bitlen64(uint64_t x)
{
  int n = 0;
  while (x != 0) {
    n++;
    x >>= 1;
  }
  return n;
}

static int64_t wrap_signed(int64_t x, int w)
{
  uint64_t mask = (w >= 64) ? ~0ull : ((1ull << w) - 1);
  uint64_t u = (uint64_t)x & mask;
  if (w < 64 && (u >> (w - 1)) & 1u) u |= ~mask;
  return (int64_t)u;
}

/* ============================================================================
 * Model state
 * ========================================================================= */
typedef struct {
  uint32_t gen;
  int bundle;
  nkr_cfg_t cfg;
  int valid;
  uint32_t bflags;
  int nsc;
  int64_t resid;
  uint32_t dof;
  int32_t h_re[NA][NL];
  int32_t h_im[NA][NL];
  nkr_m_inv_in_t inv_in;
  nkr_m_inv_out_t inv;
  int32_t a_re[NL][NA];
  int32_t a_im[NL][NA];
  nkr_ref_bundle_t ref;
  double herm_ratio;
  double resid_ratio;
} bundle_t;

typedef struct {
  int live;
  uint32_t gen;
  nkr_cfg_t cfg;
  int nb;
  bundle_t *b[NKR_M_MAX_BUNDLES];
  uint64_t order;
} gen_t;

/* Pilot bundle being accumulated */
typedef struct {
  int open;
  uint32_t gen;
  int bundle;
  nkr_cfg_t cfg;
  int sc_first;
  int sc_count;
  int received;
  int truncated;
  int pilot_unset;
  int64_t s_re[NA][NL];
  int64_t s_im[NA][NL];
  int64_t zz;
  double sd_re[NA][NL];
  double sd_im[NA][NL];
  double zzd;
} acc_t;

typedef struct {
  uint32_t sym19;
  uint64_t sum;
  uint32_t count;
  int used;
} power_t;

#define NKR_M_POWER_LOG 64

struct nkr_model {
  int antennas;
  int layers;
  int prbs;
  int beats;
  int bundles_max;
  int verbose;

  /* Registers */
  uint32_t role;
  nkr_cfg_t shadow;
  nkr_cfg_t active;
  uint32_t commit;
  uint32_t sched[NKR_M_SLOTS];
  uint32_t pilot[NKR_M_PILOTS];
  uint8_t pilot_written[NKR_M_PILOTS];
  uint32_t err;
  uint32_t irq_en;
  uint64_t cnt[NKR_M_COUNTERS];
  uint32_t sat_cnt[NA];

  /* ing */
  int re_beats;
  int re_extra;
  uint32_t re_data[NKR_M_MAX_BEATS][NKR_M_DATA_WORDS];
  uint32_t re_user[NKR_M_IN_WORDS];
  int have_prev;
  uint32_t prev_slot_key;
  uint32_t prev_sym19;
  int prev_sc;
  int sym_class;
  int sym_has_gen;
  uint32_t sym_gen;
  int slot_has_pilot;
  uint32_t slot_pilot_gen;
  power_t power_cur;
  power_t power_log[NKR_M_POWER_LOG];
  int power_next;

  /* che and the store */
  acc_t acc;
  gen_t gens[NKR_M_MAX_GENS];
  uint64_t gen_order;

  /* Output queue */
  nkr_out_re_t *q;
  int q_cap;
  int q_head;
  int q_count;
  uint64_t seq;

  /* Figures */
  double err_pow[NL];
  double ref_pow[NL];
  double model_err_pow[NL];
  int excluded[NL];
  double sinr_err_worst;
  double model_sinr_err_worst;
  double herm_worst;
  double resid_worst;
  uint64_t bundles_checked;
  uint64_t bound_fail;
  uint64_t re_measured;
  double cond_worst;
  int out_sat_seen;

  /* Bundles closed while set time out before their weights are valid */
  int force_timeout;

  /* Tree merge timeout set by the testbench */
  int merge_timeout;

  /* Bundles from this index on find no free weight-store slot, -1 none */
  int no_slot_from;
};

/* ============================================================================
 * Configuration
 * ========================================================================= */
static void cfg_reset(nkr_cfg_t *c)
{
  c->k = 16;
  c->l = 4;
  c->p = 2;
  c->f = 4;
  c->zf = 0;
  c->prb_first = 0;
  c->prb_count = 273;
  c->id = 0;
  c->gain_ref = 0;
  c->floor = 0x0400; /* 1.0 input LSB^2 in UF16 with bias 0 */
  c->zf_th = 0x0010;
  c->mm_th = 0x4000;
  c->bto = 32768;
  c->cto = 4096;
  c->mto = 4096;
}

int nkr_cfg_legal(const nkr_cfg_t *c, int layers, int prbs)
{
  int bundles_max = prbs / 2;
  int pc = c->p < c->prb_count ? c->p : c->prb_count;
  if (c->k < 1 || c->k > layers || c->k > 12 * pc) return 0;
  if (c->l != 2 && c->l != 4) return 0;
  if (c->p != 1 && c->p != 2 && c->p != 4) return 0;
  if (c->f < 1 || c->f > 6) return 0;
  if (c->prb_count < 1 || c->prb_first + c->prb_count > prbs) return 0;
  int nb = c->p > 0 ? c->prb_count / c->p : 0;
  if (nb < 1) nb = 1;
  if (nb > bundles_max) return 0;
  return 1;
}

/* F from the mean aligned sample power of a pilot symbol, held to the legal
 * range 1 to 6 */
int nkr_model_f_rule(double p_rms)
{
  if (!(p_rms > 0.0)) return 6;
  int f = (int)floor(15.0 - log2(p_rms) / 2.0);
  if (f < 1) f = 1;
  if (f > 6) f = 6;
  return f;
}

static int cfg_bundles(const nkr_cfg_t *c)
{
  int nb = c->prb_count / c->p;
  return nb < 1 ? 1 : nb;
}

/* Bundle of a subcarrier, -1 outside the active range */
static int cfg_bundle_of(const nkr_cfg_t *c, int sc, int *first_sc, int *count_sc)
{
  int lo = c->prb_first * 12;
  int hi = (c->prb_first + c->prb_count) * 12;
  if (sc < lo || sc >= hi) return -1;
  int nb = cfg_bundles(c);
  int b = (sc - lo) / (12 * c->p);
  if (b >= nb) b = nb - 1;
  int f = lo + b * 12 * c->p;
  int n = (b == nb - 1) ? hi - f : 12 * c->p;
  if (first_sc) *first_sc = f;
  if (count_sc) *count_sc = n;
  return b;
}

const nkr_cfg_t *nkr_model_active(const nkr_model_t *m)
{
  return &m->active;
}

/* ============================================================================
 * Construction and reset
 * ========================================================================= */
static void gen_free(gen_t *g)
{
  for (int i = 0; i < NKR_M_MAX_BUNDLES; i++) {
    free(g->b[i]);
    g->b[i] = NULL;
  }
  g->live = 0;
}

nkr_model_t *nkr_model_new(int antennas, int layers, int prbs)
{
  nkr_model_t *m = (nkr_model_t *)calloc(1, sizeof(nkr_model_t));
  m->antennas = antennas;
  m->layers = layers;
  m->prbs = prbs;
  m->no_slot_from = -1;
  m->beats = antennas / NKR_M_LANES;
  m->bundles_max = prbs / 2;
  m->q_cap = 1024;
  m->q = (nkr_out_re_t *)calloc((size_t)m->q_cap, sizeof(nkr_out_re_t));
  nkr_model_reset(m);
  return m;
}

void nkr_model_free(nkr_model_t *m)
{
  if (!m) return;
  for (int i = 0; i < NKR_M_MAX_GENS; i++) gen_free(&m->gens[i]);
  free(m->q);
  free(m);
}

void nkr_model_verbose(nkr_model_t *m, int level)
{
  m->verbose = level;
}

void nkr_model_force_timeout(nkr_model_t *m, int on)
{
  m->force_timeout = on;
}

void nkr_model_merge_timeout(nkr_model_t *m, int on)
{
  m->merge_timeout = on;
}

void nkr_model_no_slot(nkr_model_t *m, int first_bundle)
{
  m->no_slot_from = first_bundle;
}

int nkr_model_bundle_view(const nkr_model_t *m, uint32_t gen, int bundle,
                          nkr_m_bundle_view_t *v)
{
  if (bundle < 0 || bundle >= NKR_M_MAX_BUNDLES) return 0;
  for (int i = 0; i < NKR_M_MAX_GENS; i++) {
    const gen_t *g = &m->gens[i];
    if (!g->live || g->gen != gen || !g->b[bundle]) continue;
    const bundle_t *b = g->b[bundle];
    v->gen = b->gen;
    v->valid = b->valid;
    v->bflags = b->bflags;
    v->cfg = b->cfg;
    v->a_re = (const int32_t (*)[NKR_M_MAX_ANT])b->a_re;
    v->a_im = (const int32_t (*)[NKR_M_MAX_ANT])b->a_im;
    v->beta = b->inv.beta;
    v->ref = &b->ref;
    return 1;
  }
  return 0;
}

void nkr_model_reset(nkr_model_t *m)
{
  if (m->verbose) fprintf(stderr, "model: reset\n");
  m->role = 0;
  cfg_reset(&m->shadow);
  cfg_reset(&m->active);
  m->commit = 0;
  memset(m->sched, 0, sizeof(m->sched));
  memset(m->pilot, 0, sizeof(m->pilot));
  memset(m->pilot_written, 0, sizeof(m->pilot_written));
  m->err = 0;
  m->irq_en = 0;
  memset(m->cnt, 0, sizeof(m->cnt));
  memset(m->sat_cnt, 0, sizeof(m->sat_cnt));
  m->re_beats = 0;
  m->re_extra = 0;
  m->have_prev = 0;
  m->sym_class = 0;
  m->sym_has_gen = 0;
  m->slot_has_pilot = 0;
  memset(&m->power_cur, 0, sizeof(m->power_cur));
  memset(m->power_log, 0, sizeof(m->power_log));
  m->power_next = 0;
  m->acc.open = 0;
  for (int i = 0; i < NKR_M_MAX_GENS; i++) gen_free(&m->gens[i]);
  m->q_head = 0;
  m->q_count = 0;
}

/* ============================================================================
 * Registers
 * ========================================================================= */
static uint32_t cfg_reg(const nkr_cfg_t *c, uint32_t addr)
{
  switch (addr) {
    case 0x10: return (uint32_t)c->k & 31u;
    case 0x14: return ((uint32_t)c->prb_first & 511u) | (((uint32_t)c->prb_count & 511u) << 16);
    case 0x18:
      return ((uint32_t)c->p & 7u) | (((uint32_t)c->l & 7u) << 8) | (((uint32_t)c->zf & 1u) << 16) |
             (((uint32_t)c->f & 7u) << 24);
    case 0x1C: return (uint32_t)c->gain_ref & 15u;
    case 0x20: return c->floor & 0xFFFFu;
    case 0x24: return c->zf_th & 0xFFFFu;
    case 0x28: return c->mm_th & 0xFFFFu;
    case 0x2C: return (uint32_t)c->id & 255u;
    case 0x30: return c->bto & 0xFFFFu;
    case 0x34: return c->cto & 0xFFFFu;
    case 0x38: return c->mto & 0xFFFFu;
    default: return 0;
  }
}

static void cfg_write(nkr_cfg_t *c, uint32_t addr, uint32_t d)
{
  switch (addr) {
    case 0x10: c->k = (int)(d & 31u); break;
    case 0x14:
      c->prb_first = (int)(d & 511u);
      c->prb_count = (int)((d >> 16) & 511u);
      break;
    case 0x18:
      c->p = (int)(d & 7u);
      c->l = (int)((d >> 8) & 7u);
      c->zf = (int)((d >> 16) & 1u);
      c->f = (int)((d >> 24) & 7u);
      break;
    case 0x1C: c->gain_ref = (int)(d & 15u); break;
    case 0x20: c->floor = d & 0xFFFFu; break;
    case 0x24: c->zf_th = d & 0xFFFFu; break;
    case 0x28: c->mm_th = d & 0xFFFFu; break;
    case 0x2C: c->id = (int)(d & 255u); break;
    case 0x30: c->bto = d & 0xFFFFu; break;
    case 0x34: c->cto = d & 0xFFFFu; break;
    case 0x38: c->mto = d & 0xFFFFu; break;
    default: break;
  }
}

/* COMMIT target field {slot, sfn} of a slot key {sfn, slot} */
static uint32_t slot_target(uint32_t slot_key)
{
  return ((slot_key & 31u) << 10) | ((slot_key >> 5) & 1023u);
}

void nkr_model_apb_write(nkr_model_t *m, uint32_t addr, uint32_t data)
{
  if (addr == 0x08) {
    m->role = data & 0x30Fu;
    if (m->verbose) fprintf(stderr, "model: ROLE 0x%03x\n", m->role);
  } else if (addr >= 0x10 && addr <= 0x38 && (addr & 3u) == 0) {
    cfg_write(&m->shadow, addr, data);
  } else if (addr == 0x3C) {
    m->commit = data & 0x80007FFFu;

    /* A target equal to the slot in progress is refused at the write */
    if ((m->commit >> 31) && m->have_prev && (m->commit & 0x7FFFu) == slot_target(m->prev_slot_key)) {
      m->commit &= 0x7FFFu;
      m->err |= 1u << NKR_M_ERR_CFG_LATE;
      if (m->verbose) fprintf(stderr, "model: late COMMIT 0x%08x refused\n", data);
    }
    if (m->verbose) fprintf(stderr, "model: COMMIT 0x%08x\n", m->commit);
  } else if (addr == 0x44) {
    m->err &= ~data;
  } else if (addr == 0x48) {
    m->irq_en = data & 0x1FFFFFFu;
  } else if (addr >= 0x80 && addr < 0x80 + 4 * NKR_M_COUNTERS && (addr & 3u) == 0) {
    m->cnt[(addr - 0x80) / 4] = 0;
  } else if (addr >= 0x400 && addr < 0x400 + 4 * NKR_M_SLOTS && (addr & 3u) == 0) {
    m->sched[(addr - 0x400) / 4] = data & 0x0FFFFFFFu;
  } else if (addr >= 0x800 && addr < 0x800u + 4u * (uint32_t)m->antennas && (addr & 3u) == 0) {
    m->sat_cnt[(addr - 0x800) / 4] = 0;
  } else if (addr >= 0x4000 && addr < 0x8000 && (addr & 3u) == 0) {
    m->pilot[(addr - 0x4000) / 4] = data;
    m->pilot_written[(addr - 0x4000) / 4] = 1;
  }
}

int64_t nkr_model_reg_expect(const nkr_model_t *m, uint32_t addr)
{
  if (addr == 0x00) return 0x4E4B5231;
  if (addr == 0x04)
    return (int64_t)(((uint32_t)m->antennas & 255u) | (((uint32_t)m->layers & 31u) << 8) |
                     (((uint32_t)m->prbs & 511u) << 16));
  if (addr == 0x08) return m->role;
  if (addr >= 0x10 && addr <= 0x38 && (addr & 3u) == 0) return cfg_reg(&m->shadow, addr);
  if (addr == 0x3C) return m->commit;
  if (addr == 0x40) return (int64_t)(((m->commit >> 31) & 1u) << 8);
  if (addr == 0x44) return m->err;
  if (addr == 0x48) return m->irq_en;
  if (addr == 0x4C) return m->err & m->irq_en;
  if (addr >= 0x80 && addr < 0x80 + 4 * NKR_M_COUNTERS && (addr & 3u) == 0) {
    uint64_t c = m->cnt[(addr - 0x80) / 4];
    return c > 0xFFFFFFFFull ? 0xFFFFFFFFll : (int64_t)c;
  }
  if (addr >= 0x110 && addr <= 0x138 && (addr & 3u) == 0) return cfg_reg(&m->active, addr - 0x100);
  if (addr >= 0x400 && addr < 0x400 + 4 * NKR_M_SLOTS && (addr & 3u) == 0)
    return m->sched[(addr - 0x400) / 4];
  if (addr >= 0x800 && addr < 0x800u + 4u * (uint32_t)m->antennas && (addr & 3u) == 0) {
    uint32_t c = m->sat_cnt[(addr - 0x800) / 4];
    return c > 0xFFFFu ? 0xFFFF : c;
  }
  if (addr >= 0x4000 && addr < 0x8000 && (addr & 3u) == 0) return m->pilot[(addr - 0x4000) / 4];
  return -1;
}

/* ============================================================================
 * Output queue
 * ========================================================================= */
static nkr_out_re_t *queue_push(nkr_model_t *m)
{
  if (m->q_count == m->q_cap) {
    int cap = m->q_cap * 2;
    nkr_out_re_t *q = (nkr_out_re_t *)calloc((size_t)cap, sizeof(nkr_out_re_t));
    for (int i = 0; i < m->q_count; i++) q[i] = m->q[(m->q_head + i) % m->q_cap];
    free(m->q);
    m->q = q;
    m->q_cap = cap;
    m->q_head = 0;
  }
  nkr_out_re_t *re = &m->q[(m->q_head + m->q_count) % m->q_cap];
  m->q_count++;
  memset(re, 0, sizeof(*re));
  return re;
}

int nkr_model_ul_pending(const nkr_model_t *m)
{
  return m->q_count;
}

int nkr_model_ul_pop(nkr_model_t *m, nkr_out_re_t *re)
{
  if (m->q_count == 0) return 0;
  *re = m->q[m->q_head];
  m->q_head = (m->q_head + 1) % m->q_cap;
  m->q_count--;
  return 1;
}

/* ============================================================================
 * Generations and the bundle store
 * ========================================================================= */
static gen_t *gen_find(nkr_model_t *m, uint32_t gen)
{
  for (int i = 0; i < NKR_M_MAX_GENS; i++) {
    if (m->gens[i].live && m->gens[i].gen == gen) return &m->gens[i];
  }
  return NULL;
}

/* First bundle of a generation: every older generation is superseded. A
 * transaction-level reader retires at once, so its slots are free. */
static gen_t *gen_open(nkr_model_t *m, uint32_t gen, const nkr_cfg_t *cfg)
{
  gen_t *g = gen_find(m, gen);
  if (g) return g;
  for (int i = 0; i < NKR_M_MAX_GENS; i++) gen_free(&m->gens[i]);
  g = &m->gens[0];
  g->live = 1;
  g->gen = gen;
  g->cfg = *cfg;
  g->nb = cfg_bundles(cfg);
  g->order = ++m->gen_order;
  return g;
}

/* ============================================================================
 * Estimation, Gram, inverse and weights of a closed pilot bundle
 * ========================================================================= */
static void bundle_close(nkr_model_t *m, acc_t *acc)
{
  const nkr_cfg_t *c = &acc->cfg;
  const int na = m->antennas;
  const int k = c->k;
  const int l_cov = c->l;
  const int groups = (k + l_cov - 1) / l_cov;
  gen_t *g = gen_find(m, acc->gen);
  acc->open = 0;
  if (!g) return;

  bundle_t *b = (bundle_t *)calloc(1, sizeof(bundle_t));
  b->gen = acc->gen;
  b->bundle = acc->bundle;
  b->cfg = *c;
  b->nsc = acc->received;
  free(g->b[acc->bundle]);
  g->b[acc->bundle] = b;

  if (m->no_slot_from >= 0 && acc->bundle >= m->no_slot_from) {
    b->valid = 0;
    b->resid = 0;
    b->dof = 0;
    b->bflags = (1u << NKR_M_BF_INVALID) | (1u << NKR_M_BF_NO_SLOT);
    m->err |= 1u << NKR_M_ERR_NO_SLOT;
    m->cnt[NKR_M_CNT_BUNDLE_BAD]++;
    if (m->verbose) fprintf(stderr, "model: gen %05x bundle %d no slot\n", b->gen, b->bundle);
    return;
  }

  if (acc->truncated || acc->pilot_unset) {
    b->valid = 0;
    b->resid = 0;
    b->dof = 0;
    b->bflags = 1u << NKR_M_BF_INVALID;
    m->cnt[NKR_M_CNT_BUNDLE_BAD]++;
    if (m->verbose) fprintf(stderr, "model: gen %05x bundle %d truncated\n", b->gen, b->bundle);
    return;
  }

  /* Block counts of the groups */
  int blocks = acc->sc_count / l_cov;
  int ng[NL];
  for (int gi = 0; gi < groups; gi++) ng[gi] = 0;
  for (int j = 0; j < blocks; j++) ng[j % groups]++;

  /* Estimates and residual */
  uint32_t bflags = 0;
  int64_t proj = 0;
  uint64_t est_sat = 0;
  for (int a = 0; a < na; a++) {
    for (int l = 0; l < NL; l++) {
      b->h_re[a][l] = 0;
      b->h_im[a][l] = 0;
      if (l >= k) continue;
      int n = l_cov * ng[l / l_cov];
      i128 recip = nkr_m_che_recip(n);
      int64_t hr = nkr_m_rnd((i128)acc->s_re[a][l] * recip, 26 - c->f);
      int64_t hi = nkr_m_rnd((i128)acc->s_im[a][l] * recip, 26 - c->f);
      int64_t hr_s = nkr_m_sat(hr, 18);
      int64_t hi_s = nkr_m_sat(hi, 18);
      if (hr_s != hr || hi_s != hi) {
        bflags |= 1u << NKR_M_BF_EST_SAT;
        est_sat++;
      }
      b->h_re[a][l] = (int32_t)hr_s;
      b->h_im[a][l] = (int32_t)hi_s;
      i128 mag = (i128)acc->s_re[a][l] * acc->s_re[a][l] + (i128)acc->s_im[a][l] * acc->s_im[a][l];
      proj += nkr_m_rnd(mag * recip, 24);
    }
  }
  b->resid = wrap_signed(acc->zz - proj, 54);
  {
    int d = acc->received - k;
    if (d < 0) d = 0;
    b->dof = (uint32_t)(na * d) & 0xFFFFu;
  }
  if (est_sat) {
    m->err |= 1u << NKR_M_ERR_EST_SAT;
    m->cnt[NKR_M_CNT_EST_SAT] += 1;
  }

  /* Gram */
  nkr_m_inv_in_t *in = &b->inv_in;
  memset(in, 0, sizeof(*in));
  in->n = m->layers;
  in->k = k;
  in->f = c->f;
  in->zf = c->zf;
  in->flags = bflags;
  in->resid = b->resid;
  in->dof = b->dof;
  in->floor = m->active.floor;
  in->zf_th = m->active.zf_th;
  in->mm_th = m->active.mm_th;
  for (int i = 0; i < m->layers; i++) {
    for (int j = i; j < m->layers; j++) {
      int64_t gr = 0;
      int64_t gi = 0;
      for (int a = 0; a < na; a++) {
        int64_t xr = b->h_re[a][i], xi = -(int64_t)b->h_im[a][i];
        int64_t yr = b->h_re[a][j], yi = b->h_im[a][j];
        gr += xr * yr - xi * yi;
        gi += xr * yi + xi * yr;
      }
      in->g_re[i][j] = gr;
      in->g_im[i][j] = gi;
    }
  }

  /* Inverse */
  nkr_m_inv_run(in, &b->inv);
  bflags = b->inv.flags;
  if (bflags & (1u << NKR_M_BF_ILL_COND)) m->err |= 1u << NKR_M_ERR_ZF_ILL;
  if (bflags & (1u << NKR_M_BF_NEAR_SING)) m->err |= 1u << NKR_M_ERR_MMSE_SING;

  /* Weights, in place of the estimates */
  uint64_t w_sat = 0;
  if (b->inv.body) {
    for (int a = 0; a < na; a++) {
      int64_t u_re[NL], u_im[NL];
      for (int j = 0; j < m->layers; j++) {
        int64_t sh = b->inv.csh[j];
        u_re[j] = nkr_m_sat((int64_t)b->h_re[a][j] * ((int64_t)1 << sh), 18);
        u_im[j] = nkr_m_sat(-(int64_t)b->h_im[a][j] * ((int64_t)1 << sh), 18);
      }
      for (int l = 0; l < m->layers; l++) {
        i128 tr = 0, ti = 0;
        for (int j = 0; j < m->layers; j++) {
          int64_t mr = b->inv.mu_re[l][j], mi = b->inv.mu_im[l][j];
          tr += (i128)mr * u_re[j] - (i128)mi * u_im[j];
          ti += (i128)mr * u_im[j] + (i128)mi * u_re[j];
        }
        int64_t ar = nkr_m_rnd(tr, b->inv.gsh[l]);
        int64_t ai = nkr_m_rnd(ti, b->inv.gsh[l]);
        int64_t ar_s = nkr_m_sat(ar, 18);
        int64_t ai_s = nkr_m_sat(ai, 18);
        if (ar_s != ar || ai_s != ai) w_sat++;
        b->a_re[l][a] = (int32_t)ar_s;
        b->a_im[l][a] = (int32_t)ai_s;
      }
    }
  }
  if (w_sat) {
    bflags |= 1u << NKR_M_BF_WEIGHT_SAT;
    m->cnt[NKR_M_CNT_WEIGHT_SAT] += 1;
  }
  if (bflags & (1u << NKR_M_BF_WEIGHT_SAT)) m->err |= 1u << NKR_M_ERR_WEIGHT_SAT;
  b->bflags = bflags;
  b->valid = b->inv.body && !(bflags & (1u << NKR_M_BF_INVALID));
  if (b->valid && m->force_timeout) {
    b->valid = 0;
    b->bflags |= (1u << NKR_M_BF_TIMEOUT) | (1u << NKR_M_BF_INVALID);
    m->err |= 1u << NKR_M_ERR_BUNDLE_TO;
  }
  if (b->valid) {
    m->cnt[NKR_M_CNT_BUNDLE_OK]++;
  } else {
    m->cnt[NKR_M_CNT_BUNDLE_BAD]++;
  }

  /* Bounds of the numerics document */
  b->herm_ratio = nkr_m_inv_hermitian_ratio(in, &b->inv);
  b->resid_ratio = nkr_m_inv_residual_ratio(in, &b->inv);
  if (b->herm_ratio > m->herm_worst) m->herm_worst = b->herm_ratio;
  if (b->resid_ratio > m->resid_worst) m->resid_worst = b->resid_ratio;
  if (b->herm_ratio > 1.0 || b->resid_ratio > 1.0) m->bound_fail++;
  m->bundles_checked++;

  /* Double-precision path on the same input */
  nkr_ref_bundle_t *r = &b->ref;
  r->antennas = na;
  r->k = k;
  r->zf = c->zf;
  double zzd = acc->zzd;
  double projd = 0.0;
  for (int a = 0; a < na; a++) {
    for (int l = 0; l < k; l++) {
      double n = (double)(l_cov * ng[l / l_cov]);
      r->h[a][l].re = acc->sd_re[a][l] / n;
      r->h[a][l].im = acc->sd_im[a][l] / n;
      projd += (acc->sd_re[a][l] * acc->sd_re[a][l] + acc->sd_im[a][l] * acc->sd_im[a][l]) / n;
    }
  }
  {
    double floor_v = nkr_m_uf16_value(m->active.floor, 0);
    double sigma2 = b->dof > 0 ? (zzd - projd) / (double)b->dof : 0.0;
    r->sigma2 = sigma2 > floor_v ? sigma2 : floor_v;
  }
  nkr_ref_weights(r, m->active.zf_th);
  if (r->cond_db > m->cond_worst && r->cond_db < 999.0) m->cond_worst = r->cond_db;

  if (m->verbose) {
    fprintf(stderr,
            "model: gen %05x bundle %d nsc %d resid %lld dof %u noise %04x flags %03x "
            "cond %.1f dB herm %.3f resid %.3f\n",
            b->gen, b->bundle, b->nsc, (long long)b->resid, b->dof, b->inv.noise, bflags,
            r->cond_db, b->herm_ratio, b->resid_ratio);
  }
}

/* ============================================================================
 * Detection and output of a data RE with valid weights
 * ========================================================================= */
static uint32_t bundle_re_flags(uint32_t bflags)
{
  uint32_t f = 0;
  if (bflags & (1u << NKR_M_BF_EST_SAT)) f |= 1u << NKR_M_FL_EST_SAT;
  if (bflags & (1u << NKR_M_BF_ILL_COND)) f |= 1u << NKR_M_FL_ILL_COND;
  if (bflags & (1u << NKR_M_BF_NEAR_SING)) f |= 1u << NKR_M_FL_NEAR_SING;
  if (bflags & (1u << NKR_M_BF_WEIGHT_SAT)) f |= 1u << NKR_M_FL_WEIGHT_SAT;
  return f;
}

static void detect(const nkr_model_t *m, const bundle_t *b, const int32_t *y_re,
                   const int32_t *y_im, nkr_out_re_t *re)
{
  const int k = b->cfg.k;
  int64_t q_re[NL], q_im[NL];
  int e_l[NL];
  int big_e = 0;

  for (int l = 0; l < m->layers; l++) {
    uint32_t part_re = 0, part_im = 0;
    for (int beat = 0; beat < m->beats; beat++) {
      i128 sr = 0, si = 0;
      for (int i = 0; i < NKR_M_LANES; i++) {
        int a = beat * NKR_M_LANES + i;
        int64_t ar = b->a_re[l][a], ai = b->a_im[l][a];
        sr += (i128)ar * y_re[a] - (i128)ai * y_im[a];
        si += (i128)ar * y_im[a] + (i128)ai * y_re[a];
      }
      part_re += (uint32_t)nkr_m_rnd(sr, b->inv.wsh[l]);
      part_im += (uint32_t)nkr_m_rnd(si, b->inv.wsh[l]);
    }
    int64_t p_re = wrap_signed((int64_t)(part_re & 0xFFFFFFu), 24);
    int64_t p_im = wrap_signed((int64_t)(part_im & 0xFFFFFFu), 24);
    uint32_t bias = b->inv.bias[l];
    int64_t mant = bias & 0x3FFFFu;
    e_l[l] = (int)((bias >> 18) & 63u);
    q_re[l] = p_re * mant;
    q_im[l] = p_im * mant;
    if (l < k) {
      int nr = bitlen64((uint64_t)(q_re[l] < 0 ? -q_re[l] : q_re[l]));
      int ni = bitlen64((uint64_t)(q_im[l] < 0 ? -q_im[l] : q_im[l]));
      int n = nr > ni ? nr : ni;
      int el = n - e_l[l] - 18;
      if (el > big_e) big_e = el;
    }
  }
  if (big_e > 15) big_e = 15;

  uint32_t flags = re->flags;
  for (int l = 0; l < k && l < m->layers; l++) {
    int sh = big_e + 3 + e_l[l];
    int64_t o_re = nkr_m_rnd(q_re[l], sh);
    int64_t o_im = nkr_m_rnd(q_im[l], sh);
    int64_t s_re = nkr_m_sat(o_re, 16);
    int64_t s_im = nkr_m_sat(o_im, 16);
    if (s_re != o_re || s_im != o_im) flags |= 1u << NKR_M_FL_OUT_SAT;
    re->data[l] = ((uint32_t)(uint16_t)s_im << 16) | (uint32_t)(uint16_t)s_re;
  }
  flags |= bundle_re_flags(b->bflags);
  re->flags = flags;
  nkr_bits_set(re->user, 32, 4, (uint32_t)big_e);
  nkr_bits_set(re->user, 52, 16, b->inv.noise);
  for (int l = 0; l < k && l < m->layers; l++) {
    nkr_bits_set(re->user, 68 + 16 * l, 16, b->inv.sinr[l]);
  }

  /* Double-precision reference */
  nkr_cd_t y[NA];
  nkr_cd_t x[NL];
  for (int a = 0; a < m->antennas; a++) {
    y[a].re = y_re[a];
    y[a].im = y_im[a];
  }
  nkr_ref_detect(&b->ref, y, x);
  for (int l = 0; l < k; l++) {
    re->x_ref[l] = x[l];
    re->sinr_ref[l] = b->ref.sinr[l];
  }
  re->measured = 1;
}

/* ============================================================================
 * ing: beats, REs, symbols and slots
 * ========================================================================= */
static void power_publish(nkr_model_t *m)
{
  if (!m->power_cur.used) return;
  m->power_log[m->power_next] = m->power_cur;
  m->power_next = (m->power_next + 1) % NKR_M_POWER_LOG;
  memset(&m->power_cur, 0, sizeof(m->power_cur));
}

int nkr_model_power(const nkr_model_t *m, uint32_t sym19, uint64_t *sum, uint32_t *count)
{
  for (int i = 0; i < NKR_M_POWER_LOG; i++) {
    const power_t *p = &m->power_log[i];
    if (p->used && p->sym19 == sym19) {
      *sum = p->sum;
      *count = p->count;
      return 1;
    }
  }
  return 0;
}

static void slot_start(nkr_model_t *m, uint32_t sfn, uint32_t slot)
{
  m->slot_has_pilot = 0;
  if (m->verbose > 1) fprintf(stderr, "model: slot start sfn %u slot %u\n", sfn, slot);
  if (!(m->commit >> 31)) return;
  uint32_t t_sfn = m->commit & 1023u;
  uint32_t t_slot = (m->commit >> 10) & 31u;
  if (t_sfn != sfn || t_slot != slot) return;
  if (nkr_cfg_legal(&m->shadow, m->layers, m->prbs)) {
    m->active = m->shadow;
    m->err |= 1u << NKR_M_ERR_COMMIT;
    if (m->verbose) fprintf(stderr, "model: commit at sfn %u slot %u\n", sfn, slot);
  } else {
    m->err |= 1u << NKR_M_ERR_CFG_ILLEGAL;
    if (m->verbose) fprintf(stderr, "model: illegal commit at sfn %u slot %u\n", sfn, slot);
  }
  m->commit &= 0x7FFFFFFFu;
}

static void close_open_bundle(nkr_model_t *m, int truncated)
{
  if (!m->acc.open) return;
  if (truncated) m->acc.truncated = 1;
  bundle_close(m, &m->acc);
}

static void first_beat(nkr_model_t *m, const uint32_t *user)
{
  uint32_t tag = user[0] & 0x7FFFFFFFu;
  uint32_t sym19 = tag & 0x7FFFFu;
  uint32_t slot_key = sym19 >> 4;
  uint32_t sfn = (tag >> 9) & 1023u;
  uint32_t slot = (tag >> 4) & 31u;
  uint32_t sym = tag & 15u;

  if (m->verbose > 2) fprintf(stderr, "model: RE tag %08x\n", tag);
  if (!m->have_prev || slot_key != m->prev_slot_key) slot_start(m, sfn, slot);

  if (!m->have_prev || sym19 != m->prev_sym19) {
    close_open_bundle(m, 1);
    power_publish(m);
    m->power_cur.used = 1;
    m->power_cur.sym19 = sym19;
    m->sym_class = slot < NKR_M_SLOTS && sym < NKR_M_SYMBOLS
                       ? (int)((m->sched[slot] >> (2 * sym)) & 3u)
                       : NKR_M_CLASS_NONE;
    m->prev_sc = -1;
    if (m->sym_class == NKR_M_CLASS_PILOT) {
      m->slot_has_pilot = 1;
      m->slot_pilot_gen = sym19;
    }
    m->sym_has_gen = 0;
    if (m->sym_class == NKR_M_CLASS_DATA && m->slot_has_pilot) {
      m->sym_has_gen = 1;
      m->sym_gen = m->slot_pilot_gen;
    }
  }
  m->have_prev = 1;
  m->prev_slot_key = slot_key;
  m->prev_sym19 = sym19;
}

static void process_re(nkr_model_t *m, int beats_seen)
{
  const nkr_cfg_t *c = &m->active;
  const int na = m->antennas;
  uint32_t tag = m->re_user[0] & 0x7FFFFFFFu;
  int sc = (int)(tag >> 19);
  uint32_t flags = 0;
  int framing = 0;

  m->cnt[NKR_M_CNT_UL_RE_IN]++;

  /* Framing and range */
  if (beats_seen != m->beats) framing = 1;
  if (m->prev_sc >= 0 && sc <= m->prev_sc) framing = 1;
  m->prev_sc = sc;
  int sc_first = 0, sc_count = 0;
  int bundle = cfg_bundle_of(c, sc, &sc_first, &sc_count);
  int range = bundle < 0;

  int cls = m->sym_class;
  int uplink = cls == NKR_M_CLASS_DATA || cls == NKR_M_CLASS_PILOT;

  /* ing checks, aligns and counts every RE; classes 0 and 3 stop after it */
  if (framing) flags |= 1u << NKR_M_FL_FRAMING;
  if (range) flags |= 1u << NKR_M_FL_RANGE;
  if (framing || range) {
    m->err |= 1u << NKR_M_ERR_FRAMING;
    m->cnt[NKR_M_CNT_FRAMING]++;
  }

  /* Gain alignment, saturation and power */
  int32_t y_re[NA], y_im[NA];
  int any_sat = 0;
  for (int a = 0; a < na; a++) {
    int beat = a / NKR_M_LANES;
    int lane = a % NKR_M_LANES;
    int gain = (int)((m->re_user[1 + lane / 8] >> (4 * (lane % 8))) & 15u);
    int sat = 0;
    int32_t comp[2];
    for (int q = 0; q < 2; q++) {
      int32_t raw = 0;
      if (beat < beats_seen && beat < m->beats) {
        raw = q ? lane_q(m->re_data[beat], lane) : lane_i(m->re_data[beat], lane);
      }
      int64_t v;
      if (gain >= c->gain_ref) {
        v = (int64_t)raw * ((int64_t)1 << (gain - c->gain_ref));
      } else {
        v = nkr_m_rnd(raw, c->gain_ref - gain);
      }
      int64_t s = nkr_m_sat(v, 16);
      if (s != v || raw == -32768 || raw == 32767) sat = 1;
      comp[q] = (int32_t)s;
    }
    y_re[a] = comp[0];
    y_im[a] = comp[1];
    if (sat) {
      any_sat = 1;
      m->sat_cnt[a]++;
    }
    m->power_cur.sum += (uint64_t)((int64_t)comp[0] * comp[0] + (int64_t)comp[1] * comp[1]);
    m->power_cur.count++;
  }
  if (any_sat) {
    flags |= 1u << NKR_M_FL_IN_SAT;
    m->err |= 1u << NKR_M_ERR_IN_SAT;
  }
  if (!uplink) return;

  /* Pilot: che */
  if (cls == NKR_M_CLASS_PILOT) {
    if (framing) {
      close_open_bundle(m, 1);
      return;
    }
    if (range) return;
    int is_first = sc == sc_first;
    int is_last = sc == sc_first + sc_count - 1;
    uint32_t gen = tag & 0x7FFFFu;
    if (is_first) {
      close_open_bundle(m, 1);
      gen_open(m, gen, c);
      acc_t *acc = &m->acc;
      memset(acc, 0, sizeof(*acc));
      acc->open = 1;
      acc->gen = gen;
      acc->bundle = bundle;
      acc->cfg = *c;
      acc->sc_first = sc_first;
      acc->sc_count = sc_count;
    }
    if (!m->acc.open || m->acc.bundle != bundle || m->acc.gen != gen) return;

    acc_t *acc = &m->acc;
    int pos = sc - acc->sc_first;
    int l_cov = c->l;
    int groups = (c->k + l_cov - 1) / l_cov;
    int block = pos / l_cov;
    int i = pos % l_cov;
    int g = block % groups;
    uint32_t pv = m->pilot[sc & (NKR_M_PILOTS - 1)];
    if (!m->pilot_written[sc & (NKR_M_PILOTS - 1)]) {
      acc->pilot_unset = 1;
      m->err |= 1u << NKR_M_ERR_PILOT_UNSET;
    }
    int64_t p_re = (int16_t)(pv & 0xFFFFu);
    int64_t p_im = (int16_t)(pv >> 16);
    for (int a = 0; a < na; a++) {
      /* z = sat_19(rnd(conj(p) * y, 12)) */
      int64_t zr = nkr_m_sat(nkr_m_rnd(p_re * y_re[a] + p_im * y_im[a], 12), 19);
      int64_t zi = nkr_m_sat(nkr_m_rnd(p_re * y_im[a] - p_im * y_re[a], 12), 19);
      double dzr = ((double)p_re * y_re[a] + (double)p_im * y_im[a]) / 16384.0;
      double dzi = ((double)p_re * y_im[a] - (double)p_im * y_re[a]) / 16384.0;
      acc->zz += zr * zr + zi * zi;
      acc->zzd += dzr * dzr + dzi * dzi;
      for (int cc = 0; cc < l_cov; cc++) {
        int l = g * l_cov + cc;
        if (l >= c->k) break;
        int w = (__builtin_popcount((unsigned)(cc & i)) & 1) ? -1 : 1;
        acc->s_re[a][l] += w * zr;
        acc->s_im[a][l] += w * zi;
        acc->sd_re[a][l] += w * dzr;
        acc->sd_im[a][l] += w * dzi;
      }
    }
    acc->received++;
    if (is_last) close_open_bundle(m, 0);
    return;
  }

  /* Data: generation binding and detection */
  nkr_out_re_t *re = queue_push(m);
  re->tag = tag;
  re->seq = m->seq++;
  re->gen = m->sym_has_gen ? (int)m->sym_gen : -1;
  re->bundle = bundle;
  re->k = c->k;
  re->last = sc == (c->prb_first + c->prb_count) * 12 - 1;
  nkr_bits_set(re->user, 0, 31, tag);
  if (!m->sym_has_gen) {
    flags |= 1u << NKR_M_FL_NO_WEIGHTS;
    m->err |= 1u << NKR_M_ERR_NO_WEIGHTS;
  }

  re->has_y = 1;
  memcpy(re->y_re, y_re, sizeof(int32_t) * (size_t)na);
  memcpy(re->y_im, y_im, sizeof(int32_t) * (size_t)na);
  if (!(flags & NKR_M_ZERO_FLAGS)) {
    gen_t *g = gen_find(m, m->sym_gen);
    bundle_t *b = g ? g->b[bundle] : NULL;
    if (!g) {
      flags |= 1u << NKR_M_FL_GEN_MISM;
      m->err |= 1u << NKR_M_ERR_GEN_MISM;
    } else if (!b || !b->valid) {
      flags |= 1u << NKR_M_FL_INVALID;
    } else {
      re->flags = flags;
      re->k = b->cfg.k;
      detect(m, b, y_re, y_im, re);
      flags = re->flags;
    }
  }
  /* Tree merge: a missing child leaves zero partials and MERGE_TO */
  if (m->merge_timeout) {
    flags |= 1u << NKR_M_FL_MERGE_TO;
    flags &= ~(1u << NKR_M_FL_OUT_SAT);
    m->err |= 1u << NKR_M_ERR_MERGE_TO;
  }
  if (m->merge_timeout || (flags & NKR_M_ZERO_FLAGS)) {
    memset(re->data, 0, sizeof(re->data));
    nkr_bits_set(re->user, 32, 4, 0);
  }
  re->flags = flags;
  re->zeroed = m->merge_timeout || (flags & NKR_M_ZERO_FLAGS) != 0;
  re->flag_mask = 0xFFFFu;
  if (re->zeroed) re->flag_mask &= ~NKR_M_BUNDLE_RE_FLAGS;
  if (flags & ((1u << NKR_M_FL_FRAMING) | (1u << NKR_M_FL_RANGE))) {
    re->flag_mask &= ~((1u << NKR_M_FL_INVALID) | (1u << NKR_M_FL_GEN_MISM));
  }
  nkr_bits_set(re->user, 36, 16, flags);
  m->cnt[NKR_M_CNT_UL_RE_OUT]++;
  if (flags & ((1u << 0) | (1u << 1) | (1u << 2) | (1u << 3) | (1u << 7) | (1u << 11))) {
    m->cnt[NKR_M_CNT_UL_RE_FLAG]++;
  }
}

void nkr_model_ul_beat(nkr_model_t *m, const uint32_t *data, const uint32_t *user, int last)
{
  if (!((m->role & 1u) && (m->role & (1u << 8)))) return;
  if (m->re_beats == 0 && m->re_extra == 0) {
    memcpy(m->re_user, user, sizeof(m->re_user));
    first_beat(m, user);
  }
  if (m->re_beats < m->beats) {
    memcpy(m->re_data[m->re_beats], data, sizeof(uint32_t) * NKR_M_DATA_WORDS);
    m->re_beats++;
  } else {
    m->re_extra++;
  }
  if (last) {
    int seen = m->re_beats + m->re_extra;
    process_re(m, seen);
    m->re_beats = 0;
    m->re_extra = 0;
  }
}

/* ============================================================================
 * Measurement against the double-precision path
 * ========================================================================= */
void nkr_model_exclude_layer(nkr_model_t *m, int layer, int excluded)
{
  if (layer >= 0 && layer < NL) m->excluded[layer] = excluded;
}

void nkr_model_metrics_clear(nkr_model_t *m)
{
  memset(m->err_pow, 0, sizeof(m->err_pow));
  memset(m->ref_pow, 0, sizeof(m->ref_pow));
  memset(m->model_err_pow, 0, sizeof(m->model_err_pow));
  m->sinr_err_worst = 0.0;
  m->model_sinr_err_worst = 0.0;
  m->re_measured = 0;
  m->out_sat_seen = 0;
}

static double sinr_db(double v)
{
  if (!(v > 0.0)) return -99.0;
  if (!isfinite(v)) return 999.0;
  return 10.0 * log10(v);
}

static void measure_one(nkr_model_t *m, const nkr_out_re_t *e, const uint32_t *data,
                        const uint32_t *user, double *err_pow, double *sinr_worst, int add_ref)
{
  int big_e = (int)nkr_bits_get(user, 32, 4);
  for (int l = 0; l < e->k; l++) {
    if (m->excluded[l]) continue;
    double o_re = ldexp((double)lane_i(data, l), big_e - 15);
    double o_im = ldexp((double)lane_q(data, l), big_e - 15);
    double dr = o_re - e->x_ref[l].re;
    double di = o_im - e->x_ref[l].im;
    err_pow[l] += dr * dr + di * di;
    if (add_ref) m->ref_pow[l] += e->x_ref[l].re * e->x_ref[l].re + e->x_ref[l].im * e->x_ref[l].im;
    double ref_db = sinr_db(e->sinr_ref[l]);
    if (ref_db <= 30.0) {
      double got = sinr_db(nkr_m_uf16_value(nkr_bits_get(user, 68 + 16 * l, 16), 15));
      double d = fabs(got - ref_db);
      if (d > *sinr_worst) *sinr_worst = d;
    }
  }
}

void nkr_model_measure(nkr_model_t *m, const nkr_out_re_t *expected, const uint32_t *data,
                       const uint32_t *user)
{
  if (!expected->measured || expected->zeroed) return;
  measure_one(m, expected, data, user, m->err_pow, &m->sinr_err_worst, 1);
  measure_one(m, expected, expected->data, expected->user, m->model_err_pow,
              &m->model_sinr_err_worst, 0);
  if (nkr_bits_get(user, 36, 16) & (1u << NKR_M_FL_OUT_SAT)) m->out_sat_seen = 1;
  m->re_measured++;
}

static double worst_err_db(const nkr_model_t *m, const double *err)
{
  double worst = -999.0;
  for (int l = 0; l < NL; l++) {
    if (m->ref_pow[l] <= 0.0 || m->excluded[l]) continue;
    double db = err[l] > 0.0 ? 10.0 * log10(err[l] / m->ref_pow[l]) : -300.0;
    if (db > worst) worst = db;
  }
  return worst;
}

/* ============================================================================
 * Diagnosis of a mismatch
 * ========================================================================= */
int nkr_model_diagnose(nkr_model_t *m, const nkr_out_re_t *expected, const uint32_t *data,
                       const uint32_t *user, char *buf, int len)
{
  (void)user;
  buf[0] = 0;
  if (!expected->has_y) return 0;
  for (int gi = 0; gi < NKR_M_MAX_GENS; gi++) {
    const gen_t *g = &m->gens[gi];
    if (!g->live) continue;
    for (int bi = 0; bi < g->nb; bi++) {
      const bundle_t *b = g->b[bi];
      if (!b || !b->valid) continue;
      nkr_out_re_t trial;
      memset(&trial, 0, sizeof(trial));
      detect(m, b, expected->y_re, expected->y_im, &trial);
      if (memcmp(trial.data, data, sizeof(trial.data)) == 0) {
        int own = (int)b->gen == expected->gen && bi == expected->bundle;
        snprintf(buf, (size_t)len, "layer data equal to detection with bundle %d of generation %05x%s",
                 bi, b->gen, own ? " (its own weights)" : " (weights of another bundle or generation)");
        return 1;
      }
    }
  }
  snprintf(buf, (size_t)len, "layer data match no stored bundle");
  return 0;
}

/* ============================================================================
 * Figures
 * ========================================================================= */
double nkr_model_figure(const nkr_model_t *m, const char *name)
{
  if (strncmp(name, "cnt", 3) == 0) {
    int n = atoi(name + 3);
    if (n >= 0 && n < NKR_M_COUNTERS) return (double)m->cnt[n];
    return -1.0;
  }
  if (strcmp(name, "err") == 0) return (double)m->err;
  if (strcmp(name, "err_db") == 0) return worst_err_db(m, m->err_pow);
  if (strcmp(name, "model_err_db") == 0) return worst_err_db(m, m->model_err_pow);
  if (strcmp(name, "sinr_err_db") == 0) return m->sinr_err_worst;
  if (strcmp(name, "model_sinr_err_db") == 0) return m->model_sinr_err_worst;
  if (strcmp(name, "herm_ratio") == 0) return m->herm_worst;
  if (strcmp(name, "resid_ratio") == 0) return m->resid_worst;
  if (strcmp(name, "bound_fail") == 0) return (double)m->bound_fail;
  if (strcmp(name, "bundles") == 0) return (double)m->bundles_checked;
  if (strcmp(name, "re_measured") == 0) return (double)m->re_measured;
  if (strcmp(name, "cond_db") == 0) return m->cond_worst;
  if (strcmp(name, "out_sat") == 0) return (double)m->out_sat_seen;
  if (strncmp(name, "sat", 3) == 0) {
    int a = atoi(name + 3);
    if (a >= 0 && a < NA) return (double)m->sat_cnt[a];
  }
  return -1.0;
}
