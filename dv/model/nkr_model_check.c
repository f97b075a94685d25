/* ============================================================================
 * nkr_model_check.c  Unit checks of the reference model, case dumps
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nkr_model.h"

static int failures = 0;

#define CHECK(cond, ...)                    \
  do {                                      \
    if (!(cond)) {                          \
      failures++;                           \
      printf("FAIL check: " __VA_ARGS__);   \
      printf("\n");                         \
    }                                       \
  } while (0)

/* ============================================================================
 * Scenario runner: one slot through the model alone
 * ========================================================================= */
typedef struct {
  int antennas;
  int layers;
  int prbs;
  int k;
  int l;
  int p;
  int prb_first;
  int prb_count;
  int zf;
  int f;              /* 0 for the F rule */
  int data_symbols;
  uint32_t seed;
  int chan;
  double cond_db;
  double snr_db;
  double rms_dbfs;
  int mod;
  int twin_a;
  int twin_b;
  int gain_mode;
  uint32_t floor;
  uint32_t mm_th;
} scenario_t;

static void scenario_default(scenario_t *s)
{
  memset(s, 0, sizeof(*s));
  s->antennas = 64;
  s->layers = 16;
  s->prbs = 273;
  s->k = 16;
  s->l = 4;
  s->p = 2;
  s->prb_first = 0;
  s->prb_count = 8;
  s->data_symbols = 2;
  s->seed = 1;
  s->snr_db = 20.0;
  s->rms_dbfs = -18.0;
  s->mod = 4;
  s->twin_a = -1;
  s->twin_b = -1;
  s->floor = 0x0400;
  s->mm_th = 0x4000;
}

typedef struct {
  double err_db;
  double sinr_err_db;
  double herm;
  double resid;
  double bound_fail;
  double cond_db;
  int outputs;
  int flagged;
  uint32_t flags_or;
  int f;
} result_t;

static void feed_re(nkr_model_t *m, nkr_gen_t *g, uint32_t tag, int pilot)
{
  uint32_t beats[NKR_M_MAX_BEATS][NKR_M_DATA_WORDS];
  uint32_t user[NKR_M_IN_WORDS];
  int n = nkr_gen_re(g, tag, pilot, beats, user);
  for (int b = 0; b < n; b++) nkr_model_ul_beat(m, beats[b], user, b == n - 1);
}

static uint32_t make_tag(int sc, int sfn, int slot, int sym)
{
  return ((uint32_t)sc << 19) | ((uint32_t)sfn << 9) | ((uint32_t)slot << 4) | (uint32_t)sym;
}

static void run_scenario(const scenario_t *s, result_t *r)
{
  nkr_model_t *m = nkr_model_new(s->antennas, s->layers, s->prbs);
  nkr_gen_t *g = nkr_gen_new(s->antennas, s->layers, s->seed);
  nkr_gen_set(g, "k", s->k);
  nkr_gen_set(g, "l", s->l);
  nkr_gen_set(g, "p", s->p);
  nkr_gen_set(g, "prb_first", s->prb_first);
  nkr_gen_set(g, "prb_count", s->prb_count);
  nkr_gen_set(g, "chan", s->chan);
  nkr_gen_set(g, "cond_db", s->cond_db);
  nkr_gen_set(g, "snr_db", s->snr_db);
  nkr_gen_set(g, "rms_dbfs", s->rms_dbfs);
  nkr_gen_set(g, "mod", s->mod);
  nkr_gen_set(g, "twin_a", s->twin_a);
  nkr_gen_set(g, "twin_b", s->twin_b);
  nkr_gen_set(g, "gain_mode", s->gain_mode);
  nkr_gen_new_slot(g);
  int f = s->f ? s->f : nkr_model_f_rule(nkr_gen_pilot_power(g));

  /* Registers as software writes them */
  nkr_model_apb_write(m, 0x08, 0x101);
  nkr_model_apb_write(m, 0x10, (uint32_t)s->k);
  nkr_model_apb_write(m, 0x14, (uint32_t)s->prb_first | ((uint32_t)s->prb_count << 16));
  nkr_model_apb_write(m, 0x18, (uint32_t)s->p | ((uint32_t)s->l << 8) | ((uint32_t)s->zf << 16) |
                                   ((uint32_t)f << 24));
  nkr_model_apb_write(m, 0x20, s->floor);
  nkr_model_apb_write(m, 0x28, s->mm_th);
  nkr_model_apb_write(m, 0x3C, 0x80000000u);
  nkr_model_apb_write(m, 0x400, 0x2u | (0x5555554u & ((1u << (2 * (1 + s->data_symbols))) - 1)));
  for (int sc = 0; sc < NKR_M_PILOTS; sc++) nkr_model_apb_write(m, 0x4000 + 4 * sc, nkr_gen_pilot(g, sc));
  if (s->twin_a >= 0) {
    nkr_model_exclude_layer(m, s->twin_a, 1);
    nkr_model_exclude_layer(m, s->twin_b, 1);
  }

  int lo = s->prb_first * 12, hi = (s->prb_first + s->prb_count) * 12;
  for (int sym = 0; sym <= s->data_symbols; sym++) {
    for (int sc = lo; sc < hi; sc++) feed_re(m, g, make_tag(sc, 0, 0, sym), sym == 0);
  }

  memset(r, 0, sizeof(*r));
  nkr_out_re_t re;
  while (nkr_model_ul_pop(m, &re)) {
    nkr_model_measure(m, &re, re.data, re.user);
    r->outputs++;
    if (re.zeroed) r->flagged++;
    r->flags_or |= re.flags;
  }
  r->err_db = nkr_model_figure(m, "err_db");
  r->sinr_err_db = nkr_model_figure(m, "sinr_err_db");
  r->herm = nkr_model_figure(m, "herm_ratio");
  r->resid = nkr_model_figure(m, "resid_ratio");
  r->bound_fail = nkr_model_figure(m, "bound_fail");
  r->cond_db = nkr_gen_slot_cond_db(g);
  r->f = f;
  nkr_gen_free(g);
  nkr_model_free(m);
}

/* ============================================================================
 * Checks
 * ========================================================================= */
static void check_helpers(void)
{
  CHECK(nkr_m_rnd(5, 1) == 3, "rnd(5,1)");
  CHECK(nkr_m_rnd(-5, 1) == -2, "rnd(-5,1) round half up");
  CHECK(nkr_m_rnd(-6, 2) == -1, "rnd(-6,2)");
  CHECK(nkr_m_rnd(3, 0) == 3, "rnd(x,0)");
  CHECK(nkr_m_sat(40000, 16) == 32767 && nkr_m_sat(-40000, 16) == -32767, "sat_16 symmetric");
  CHECK(nkr_m_che_recip(1) == (1u << 24) && nkr_m_che_recip(3) == 5592405u, "che reciprocal table");
  CHECK(nkr_m_che_recip(84) == 199729u, "che reciprocal 84");
  CHECK(nkr_m_recip_seed(0) == 4088u, "recip seed 0, got %u", nkr_m_recip_seed(0));
  CHECK(nkr_m_recip_seed(255) == 2050u, "recip seed 255, got %u", nkr_m_recip_seed(255));

  /* UF16 */
  CHECK(nkr_m_uf16_from(1, 0, 0) == 0x0400u, "uf16 1.0 bias 0 is denormal 1024, got %04x",
        nkr_m_uf16_from(1, 0, 0));
  CHECK(nkr_m_uf16_from(2, 0, 0) == 0x0800u, "uf16 2.0 bias 0");
  CHECK(nkr_m_uf16_from(1, 0, 15) == (15u << 11), "uf16 1.0 bias 15");
  CHECK(fabs(nkr_m_uf16_value(0x0800, 0) - 2.0) < 1e-12, "uf16 value");
  double worst = 0.0;
  for (int i = 0; i < 20000; i++) {
    int64_t y = 1 + (int64_t)(((uint64_t)i * 2654435761u) % 100000000u);
    int e = (i % 40) - 20;
    double v = ldexp((double)y, e);
    uint32_t c = nkr_m_uf16_from(y, e, 15);
    double back = nkr_m_uf16_value(c, 15);
    if (v >= ldexp(1.0, -14) && v < ldexp(1.0, 16)) {
      double rel = fabs(back - v) / v;
      if (rel > worst) worst = rel;
    }
  }
  CHECK(worst <= ldexp(1.0, -12) * 1.0001, "uf16 round trip %.3g", worst);

  /* Scale format */
  uint32_t s1 = nkr_m_scale_from(1, 0);
  CHECK(s1 == ((17u << 18) | (1u << 17)), "scale 1.0 %06x", s1);
  CHECK(fabs(nkr_m_scale_value(nkr_m_scale_from(3, -1)) - 1.5) < 1e-12, "scale 1.5");
}

static void check_inverter(void)
{
  /* Random Gram from 18-bit estimates; D against a double inverse */
  uint64_t st = 12345;
  for (int trial = 0; trial < 40; trial++) {
    int n = 16;
    int k = 1 + trial % 16;
    int zf = trial & 1;
    nkr_m_inv_in_t in;
    nkr_m_inv_out_t out;
    memset(&in, 0, sizeof(in));
    static int32_t hr[64][16], hi[64][16];
    int mag = 200 + (trial * 997) % 30000;
    for (int a = 0; a < 64; a++) {
      for (int l = 0; l < 16; l++) {
        st = st * 6364136223846793005ull + 1442695040888963407ull;
        hr[a][l] = l < k ? (int32_t)((int64_t)((st >> 33) % (2 * mag + 1)) - mag) : 0;
        st = st * 6364136223846793005ull + 1442695040888963407ull;
        hi[a][l] = l < k ? (int32_t)((int64_t)((st >> 33) % (2 * mag + 1)) - mag) : 0;
      }
    }
    for (int i = 0; i < n; i++) {
      for (int j = i; j < n; j++) {
        int64_t gr = 0, gi = 0;
        for (int a = 0; a < 64; a++) {
          gr += (int64_t)hr[a][i] * hr[a][j] + (int64_t)hi[a][i] * hi[a][j];
          gi += (int64_t)hr[a][i] * hi[a][j] - (int64_t)hi[a][i] * hr[a][j];
        }
        in.g_re[i][j] = gr;
        in.g_im[i][j] = gi;
      }
    }
    in.n = n;
    in.k = k;
    in.f = 2 + trial % 5;
    in.zf = zf;
    in.resid = (int64_t)mag * mag * 64 * 10;
    in.dof = 64 * 8;
    in.floor = 0x0400;
    in.zf_th = 0x0010;
    in.mm_th = 0x0200;
    nkr_m_inv_run(&in, &out);
    double h = nkr_m_inv_hermitian_ratio(&in, &out);
    double r = nkr_m_inv_residual_ratio(&in, &out);
    CHECK(out.body == 1, "inverter body");
    CHECK(h <= 1.0, "Hermitian bound trial %d ratio %.3f", trial, h);
    CHECK(r <= 1.0, "residual bound trial %d ratio %.3f", trial, r);
    for (int l = 0; l < n; l++) {
      CHECK(out.wsh[l] >= 0 && out.wsh[l] <= 63 && out.gsh[l] >= 0 && out.gsh[l] <= 127,
            "shift ranges");
      if (l >= k) CHECK(out.mu_re[l][l] == 0 && out.sinr[l] == 0, "rows at or above K zero");
    }
  }

  /* Two identical users: ZF clamps and flags, MMSE stays finite */
  for (int zf = 0; zf < 2; zf++) {
    nkr_m_inv_in_t in;
    nkr_m_inv_out_t out;
    memset(&in, 0, sizeof(in));
    int32_t hr[64][4], hi[64][4];
    for (int a = 0; a < 64; a++) {
      for (int l = 0; l < 4; l++) {
        hr[a][l] = (int32_t)((a * 37 + l * 101) % 2001) - 1000;
        hi[a][l] = (int32_t)((a * 53 + l * 71) % 1999) - 999;
      }
      hr[a][3] = hr[a][1];
      hi[a][3] = hi[a][1];
    }
    for (int i = 0; i < 4; i++) {
      for (int j = i; j < 4; j++) {
        int64_t gr = 0, gi = 0;
        for (int a = 0; a < 64; a++) {
          gr += (int64_t)hr[a][i] * hr[a][j] + (int64_t)hi[a][i] * hi[a][j];
          gi += (int64_t)hr[a][i] * hi[a][j] - (int64_t)hi[a][i] * hr[a][j];
        }
        in.g_re[i][j] = gr;
        in.g_im[i][j] = gi;
      }
    }
    in.n = 16;
    in.k = 4;
    in.f = 4;
    in.zf = zf;
    in.resid = 64 * 100 * 16;
    in.dof = 64 * 20;
    in.floor = 0x0400;
    in.zf_th = 0x0010;
    in.mm_th = 0x0300;
    nkr_m_inv_run(&in, &out);
    if (zf) {
      CHECK(out.flags & (1u << NKR_M_BF_ILL_COND), "ZF twin users flag ILL_COND");
    } else {
      CHECK(out.flags & (1u << NKR_M_BF_NEAR_SING), "MMSE twin users flag NEAR_SING");
    }
    CHECK(nkr_m_inv_residual_ratio(&in, &out) <= 1.0, "twin residual bound zf=%d %.3f", zf,
          nkr_m_inv_residual_ratio(&in, &out));
  }
}

static void check_scenarios(void)
{
  static const struct {
    const char *name;
    int k, zf, chan;
    double cond, snr, rms;
    int twin;
  } cases[] = {
      {"rayleigh_mmse_k16", 16, 0, 0, 0.0, 20.0, -18.0, 0},
      {"rayleigh_zf_k16", 16, 1, 0, 0.0, 20.0, -18.0, 0},
      {"kronecker_mmse", 16, 0, 1, 0.0, 20.0, -18.0, 0},
      {"cond30_mmse", 16, 0, 0, 30.0, 30.0, -18.0, 0},
      {"cond30_zf", 16, 1, 0, 30.0, 30.0, -18.0, 0},
      {"rms6_mmse", 16, 0, 0, 20.0, 20.0, -6.0, 0},
      {"rms42_mmse", 16, 0, 0, 30.0, 25.0, -42.0, 0},
      {"rms42_zf", 16, 1, 0, 30.0, 25.0, -42.0, 0},
      {"k4_mmse", 4, 0, 0, 0.0, 10.0, -24.0, 0},
      {"twin_mmse", 8, 0, 0, 0.0, 40.0, -18.0, 1},
      {"twin_zf", 8, 1, 0, 0.0, 40.0, -18.0, 1},
  };
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    scenario_t s;
    result_t r;
    scenario_default(&s);
    s.k = cases[i].k;
    s.zf = cases[i].zf;
    s.chan = cases[i].chan;
    s.cond_db = cases[i].cond;
    s.snr_db = cases[i].snr;
    s.rms_dbfs = cases[i].rms;
    s.seed = 100 + (uint32_t)i;
    if (cases[i].twin) {
      s.twin_a = 1;
      s.twin_b = 5;
      s.mm_th = 0x4000;
    }
    run_scenario(&s, &r);
    printf("model %-18s F %d cond %6.1f dB  err %7.1f dB  sinr err %.3f dB  bounds %.2f %.2f"
           "  outputs %d flags %03x\n",
           cases[i].name, r.f, r.cond_db, r.err_db, r.sinr_err_db, r.herm, r.resid, r.outputs,
           r.flags_or);
    CHECK(r.err_db < -45.0, "%s output error %.1f dB", cases[i].name, r.err_db);
    CHECK(r.sinr_err_db <= 0.2, "%s SINR error %.3f dB", cases[i].name, r.sinr_err_db);
    CHECK(r.bound_fail == 0.0, "%s inverse bounds", cases[i].name);
    CHECK(r.outputs == 2 * 8 * 12, "%s output count %d", cases[i].name, r.outputs);
    if (cases[i].twin) {
      CHECK(r.flags_or & (1u << (s.zf ? NKR_M_FL_ILL_COND : NKR_M_FL_NEAR_SING)),
            "%s flag raised", cases[i].name);
    }
  }
}

/* ============================================================================
 * Case dump for check_numpy.py: the double-precision path of one bundle
 * ========================================================================= */
static int dump_case(int argc, char **argv)
{
  if (argc < 9) {
    fprintf(stderr, "dump: seed antennas k zf chan cond_db snr_db rms_dbfs\n");
    return 2;
  }
  scenario_t s;
  scenario_default(&s);
  s.seed = (uint32_t)atoi(argv[1]);
  s.antennas = atoi(argv[2]);
  s.k = atoi(argv[3]);
  s.zf = atoi(argv[4]);
  s.chan = atoi(argv[5]);
  s.cond_db = atof(argv[6]);
  s.snr_db = atof(argv[7]);
  s.rms_dbfs = atof(argv[8]);
  s.prb_count = 2;
  s.p = 2;

  nkr_gen_t *g = nkr_gen_new(s.antennas, 16, s.seed);
  nkr_gen_set(g, "k", s.k);
  nkr_gen_set(g, "l", s.l);
  nkr_gen_set(g, "p", s.p);
  nkr_gen_set(g, "prb_count", s.prb_count);
  nkr_gen_set(g, "chan", s.chan);
  nkr_gen_set(g, "cond_db", s.cond_db);
  nkr_gen_set(g, "snr_db", s.snr_db);
  nkr_gen_set(g, "rms_dbfs", s.rms_dbfs);
  nkr_gen_new_slot(g);

  /* Pilot REs and one data RE of bundle 0, raw samples (gain 0) */
  const int nsc = 24;
  const int na = s.antennas;
  printf("case antennas %d k %d l %d zf %d nsc %d floor %.17g\n", na, s.k, s.l, s.zf, nsc,
         nkr_m_uf16_value(s.floor, 0));
  static nkr_ref_bundle_t ref;
  memset(&ref, 0, sizeof(ref));
  double zz = 0.0;
  static double sd_re[NKR_M_MAX_ANT][NKR_M_MAX_LAYERS], sd_im[NKR_M_MAX_ANT][NKR_M_MAX_LAYERS];
  memset(sd_re, 0, sizeof(sd_re));
  memset(sd_im, 0, sizeof(sd_im));
  int groups = (s.k + s.l - 1) / s.l;
  for (int sc = 0; sc < nsc; sc++) {
    uint32_t beats[NKR_M_MAX_BEATS][NKR_M_DATA_WORDS];
    uint32_t user[NKR_M_IN_WORDS];
    nkr_gen_re(g, make_tag(sc, 0, 0, 0), 1, beats, user);
    uint32_t pv = nkr_gen_pilot(g, sc);
    double pr = (int16_t)(pv & 0xFFFFu) / 16384.0, pi = (int16_t)(pv >> 16) / 16384.0;
    printf("pilot %d %.17g %.17g", sc, pr, pi);
    int blk = sc / s.l, i = sc % s.l, grp = blk % groups;
    for (int a = 0; a < na; a++) {
      int32_t yr = (int16_t)(beats[a / 16][a % 16] & 0xFFFFu);
      int32_t yi = (int16_t)(beats[a / 16][a % 16] >> 16);
      printf(" %d %d", yr, yi);
      double zr = pr * yr + pi * yi, zi = pr * yi - pi * yr;
      zz += zr * zr + zi * zi;
      for (int c = 0; c < s.l; c++) {
        int l = grp * s.l + c;
        if (l >= s.k) break;
        int w = (__builtin_popcount((unsigned)(c & i)) & 1) ? -1 : 1;
        sd_re[a][l] += w * zr;
        sd_im[a][l] += w * zi;
      }
    }
    printf("\n");
  }
  int blocks = nsc / s.l;
  int ng[16] = {0};
  for (int j = 0; j < blocks; j++) ng[j % groups]++;
  double proj = 0.0;
  ref.antennas = na;
  ref.k = s.k;
  ref.zf = s.zf;
  for (int a = 0; a < na; a++) {
    for (int l = 0; l < s.k; l++) {
      double n = (double)(s.l * ng[l / s.l]);
      ref.h[a][l].re = sd_re[a][l] / n;
      ref.h[a][l].im = sd_im[a][l] / n;
      proj += (sd_re[a][l] * sd_re[a][l] + sd_im[a][l] * sd_im[a][l]) / n;
    }
  }
  int dof = na * (nsc - s.k);
  double sigma2 = dof > 0 ? (zz - proj) / dof : 0.0;
  double floor_v = nkr_m_uf16_value(s.floor, 0);
  ref.sigma2 = sigma2 > floor_v ? sigma2 : floor_v;
  nkr_ref_weights(&ref, 0x0010);
  printf("sigma2 %.17g\n", ref.sigma2);

  for (int d = 0; d < 4; d++) {
    uint32_t beats[NKR_M_MAX_BEATS][NKR_M_DATA_WORDS];
    uint32_t user[NKR_M_IN_WORDS];
    nkr_gen_re(g, make_tag(d, 0, 0, 1), 0, beats, user);
    nkr_cd_t y[NKR_M_MAX_ANT], x[NKR_M_MAX_LAYERS];
    printf("data %d", d);
    for (int a = 0; a < na; a++) {
      y[a].re = (int16_t)(beats[a / 16][a % 16] & 0xFFFFu);
      y[a].im = (int16_t)(beats[a / 16][a % 16] >> 16);
      printf(" %d %d", (int)y[a].re, (int)y[a].im);
    }
    printf("\n");
    nkr_ref_detect(&ref, y, x);
    printf("x %d", d);
    for (int l = 0; l < s.k; l++) printf(" %.17g %.17g", x[l].re, x[l].im);
    printf("\n");
  }
  printf("sinr");
  for (int l = 0; l < s.k; l++) printf(" %.17g", ref.sinr[l]);
  printf("\n");
  printf("bias");
  for (int l = 0; l < s.k; l++) printf(" %.17g", ref.bias[l]);
  printf("\nend\n");
  nkr_gen_free(g);
  return 0;
}

/* ============================================================================
 * MMSE near-singularity threshold study
 * ========================================================================= */
/* Bundles of one slot whose data REs carry NEAR_SING, for CFG_MM_TH = mm_th */
static int near_sing_bundles(const scenario_t *base, uint32_t mm_th, int *bundles)
{
  scenario_t s = *base;
  s.mm_th = mm_th;
  nkr_model_t *m = nkr_model_new(s.antennas, s.layers, s.prbs);
  nkr_gen_t *g = nkr_gen_new(s.antennas, s.layers, s.seed);
  nkr_gen_set(g, "k", s.k);
  nkr_gen_set(g, "l", s.l);
  nkr_gen_set(g, "p", s.p);
  nkr_gen_set(g, "prb_first", s.prb_first);
  nkr_gen_set(g, "prb_count", s.prb_count);
  nkr_gen_set(g, "chan", s.chan);
  nkr_gen_set(g, "cond_db", s.cond_db);
  nkr_gen_set(g, "snr_db", s.snr_db);
  nkr_gen_set(g, "rms_dbfs", s.rms_dbfs);
  nkr_gen_set(g, "twin_a", s.twin_a);
  nkr_gen_set(g, "twin_b", s.twin_b);
  nkr_gen_new_slot(g);
  int f = nkr_model_f_rule(nkr_gen_pilot_power(g));
  nkr_model_apb_write(m, 0x08, 0x101);
  nkr_model_apb_write(m, 0x10, (uint32_t)s.k);
  nkr_model_apb_write(m, 0x14, (uint32_t)s.prb_first | ((uint32_t)s.prb_count << 16));
  nkr_model_apb_write(m, 0x18, (uint32_t)s.p | ((uint32_t)s.l << 8) | ((uint32_t)f << 24));
  nkr_model_apb_write(m, 0x20, s.floor);
  nkr_model_apb_write(m, 0x28, s.mm_th);
  nkr_model_apb_write(m, 0x3C, 0x80000000u);
  nkr_model_apb_write(m, 0x400, 0x6u);
  for (int sc = 0; sc < NKR_M_PILOTS; sc++) nkr_model_apb_write(m, 0x4000 + 4 * sc, nkr_gen_pilot(g, sc));

  /* Pilot symbol, then the first RE of every bundle in a data symbol */
  int lo = s.prb_first * 12, hi = (s.prb_first + s.prb_count) * 12;
  for (int sc = lo; sc < hi; sc++) feed_re(m, g, make_tag(sc, 0, 0, 0), 1);
  for (int sc = lo; sc < hi; sc += 12 * s.p) feed_re(m, g, make_tag(sc, 0, 0, 1), 0);

  int count = 0;
  nkr_out_re_t re;
  while (nkr_model_ul_pop(m, &re)) {
    if (re.flags & (1u << NKR_M_FL_NEAR_SING)) count++;
    (*bundles)++;
  }
  nkr_gen_free(g);
  nkr_model_free(m);
  return count;
}

typedef struct {
  scenario_t s[64];
  int n;
} scenario_set_t;

static int set_flagged(const scenario_set_t *set, uint32_t mm_th, int *bundles)
{
  int flagged = 0;
  *bundles = 0;
  for (int i = 0; i < set->n; i++) flagged += near_sing_bundles(&set->s[i], mm_th, bundles);
  return flagged;
}

static int mm_threshold_study(uint32_t seed_base, int p)
{
  static scenario_set_t twins, uc1;
  const int ks[] = {4, 8, p == 1 ? 11 : 16};
  static const double snrs[] = {10.0, 20.0, 30.0, 40.0};
  static const double levels[] = {-18.0, -42.0};
  static const double conds[] = {0.0, 10.0, 20.0, 30.0};
  uint32_t seed = seed_base;

  /* Two identical users over K, SNR, level and channel model, full carrier */
  twins.n = 0;
  for (int ki = 0; ki < 3; ki++) {
    for (int si = 0; si < 4; si++) {
      for (int li = 0; li < 2; li++) {
        scenario_t *s = &twins.s[twins.n++];
        scenario_default(s);
        s->k = ks[ki];
        s->p = p;
        s->prb_count = p == 1 ? 136 : 273;
        s->chan = (si + li) & 1;
        s->snr_db = snrs[si];
        s->rms_dbfs = levels[li];
        s->twin_a = 1;
        s->twin_b = ks[ki] - 1;
        s->seed = seed++;
      }
    }
  }

  /* Use case 1: K = 16, Rayleigh and Kronecker, condition to 30 dB */
  uc1.n = 0;
  for (int chan = 0; chan < 2; chan++) {
    for (int ci = 0; ci < 4; ci++) {
      for (int si = 1; si < 4; si++) {
        scenario_t *s = &uc1.s[uc1.n++];
        scenario_default(s);
        s->prb_count = 273;
        s->chan = chan;
        s->cond_db = conds[ci];
        s->snr_db = snrs[si];
        s->rms_dbfs = levels[(ci + si) & 1];
        s->seed = seed++;
      }
    }
  }

  /* Coarse sweep, then bisection of the Q8.8 code between the last
   * candidate that missed a twin bundle and the first that flagged all */
  static const uint32_t coarse[] = {0x0200, 0x0300, 0x0400, 0x0600, 0x0800, 0x0C00, 0x1000,
                                    0x1800, 0x2000, 0x3000, 0x4000, 0x6000, 0x8000, 0xC000,
                                    0xFFFF};
  int tb = 0, ub = 0;
  uint32_t miss = 0, hit = 0;
  printf("mmth  threshold  twin flagged  uc1 false flags\n");
  for (size_t i = 0; i < sizeof(coarse) / sizeof(coarse[0]); i++) {
    int tf = set_flagged(&twins, coarse[i], &tb);
    int uf = set_flagged(&uc1, coarse[i], &ub);
    printf("mmth  %9.3f  %5d / %5d  %5d / %5d\n", coarse[i] / 256.0, tf, tb, uf, ub);
    if (tf < tb) miss = coarse[i];
    if (tf == tb && !hit) hit = coarse[i];
  }
  if (!hit) {
    printf("mmth  no candidate flags every twin bundle\n");
    return 1;
  }
  uint32_t lo = miss, hi = hit;
  while (hi - lo > 1) {
    uint32_t mid = (lo + hi) / 2;
    if (set_flagged(&twins, mid, &tb) == tb) hi = mid;
    else lo = mid;
  }
  int tf = set_flagged(&twins, hi, &tb);
  int uf = set_flagged(&uc1, hi, &ub);

  /* Smallest code that flags every twin bundle of each K */
  for (int ki = 0; ki < 3; ki++) {
    scenario_set_t one;
    one.n = 0;
    for (int i = 0; i < twins.n; i++) {
      if (twins.s[i].k == ks[ki]) one.s[one.n++] = twins.s[i];
    }
    uint32_t a = 0x0100, z = hi;
    int nb = 0;
    while (z - a > 1) {
      uint32_t mid = (a + z) / 2;
      if (set_flagged(&one, mid, &nb) == nb) z = mid;
      else a = mid;
    }
    printf("mmth  K = %2d: smallest 0x%04x (%.3f sigma^2)\n", ks[ki], z, z / 256.0);
  }
  printf("mmth  smallest 0x%04x (%.3f sigma^2): twin %d / %d flagged, uc1 %d / %d falsely flagged\n",
         hi, hi / 256.0, tf, tb, uf, ub);
  return 0;
}

int main(int argc, char **argv)
{
  if (argc > 1 && strcmp(argv[1], "dump") == 0) return dump_case(argc - 1, argv + 1);
  if (argc > 1 && strcmp(argv[1], "mmth") == 0)
    return mm_threshold_study(argc > 2 ? (uint32_t)atoi(argv[2]) : 500u, argc > 3 ? atoi(argv[3]) : 2);
  check_helpers();
  check_inverter();
  check_scenarios();
  if (failures) {
    printf("FAIL model checks: %d failed\n", failures);
    return 1;
  }
  printf("PASS model checks\n");
  return 0;
}
