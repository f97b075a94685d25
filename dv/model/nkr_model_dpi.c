/* ============================================================================
 * nkr_model_dpi.c  DPI glue between the testbench and the model
 * ============================================================================
 */
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

#include "nkr_model.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
#define NKR_DPI extern "C"
#else
#define NKR_DPI
#endif

#define NKR_DPI_HANDLES 8

static nkr_model_t *models[NKR_DPI_HANDLES];
static nkr_gen_t *gens[NKR_DPI_HANDLES];
static nkr_out_re_t last_pop[NKR_DPI_HANDLES];
static uint32_t gen_beats[NKR_DPI_HANDLES][NKR_M_MAX_BEATS][NKR_M_DATA_WORDS];
static uint32_t gen_user[NKR_DPI_HANDLES][NKR_M_IN_WORDS];
static char text[256];

static int handle_ok(int h)
{
  return h >= 0 && h < NKR_DPI_HANDLES;
}

/* ============================================================================
 * Model
 * ========================================================================= */
NKR_DPI int nkr_dpi_model_new(int antennas, int layers, int prbs)
{
  for (int h = 0; h < NKR_DPI_HANDLES; h++) {
    if (!models[h]) {
      models[h] = nkr_model_new(antennas, layers, prbs);
      return h;
    }
  }
  return -1;
}

NKR_DPI void nkr_dpi_model_reset(int h)
{
  if (handle_ok(h) && models[h]) nkr_model_reset(models[h]);
}

NKR_DPI void nkr_dpi_model_verbose(int h, int level)
{
  if (handle_ok(h) && models[h]) nkr_model_verbose(models[h], level);
}

NKR_DPI void nkr_dpi_model_force_timeout(int h, int on)
{
  if (handle_ok(h) && models[h]) nkr_model_force_timeout(models[h], on);
}

NKR_DPI void nkr_dpi_model_merge_timeout(int h, int on)
{
  if (handle_ok(h) && models[h]) nkr_model_merge_timeout(models[h], on);
}

NKR_DPI void nkr_dpi_model_no_slot(int h, int first_bundle)
{
  if (handle_ok(h) && models[h]) nkr_model_no_slot(models[h], first_bundle);
}

NKR_DPI void nkr_dpi_model_apb_write(int h, int addr, int data)
{
  if (handle_ok(h) && models[h]) nkr_model_apb_write(models[h], (uint32_t)addr, (uint32_t)data);
}

NKR_DPI void nkr_dpi_model_ul_beat(int h, const svBitVecVal *data, const svBitVecVal *user,
                                   int last)
{
  uint32_t d[NKR_M_DATA_WORDS];
  uint32_t u[NKR_M_IN_WORDS];
  if (!handle_ok(h) || !models[h]) return;
  for (int i = 0; i < NKR_M_DATA_WORDS; i++) d[i] = data[i];
  for (int i = 0; i < NKR_M_IN_WORDS; i++) u[i] = user[i];
  nkr_model_ul_beat(models[h], d, u, last);
}

NKR_DPI int nkr_dpi_model_ul_pending(int h)
{
  if (!handle_ok(h) || !models[h]) return 0;
  return nkr_model_ul_pending(models[h]);
}

NKR_DPI int nkr_dpi_model_ul_pop(int h, svBitVecVal *data, svBitVecVal *user, int *last,
                                 int *flag_mask, int *zeroed, int *k)
{
  if (!handle_ok(h) || !models[h]) return 0;
  if (!nkr_model_ul_pop(models[h], &last_pop[h])) return 0;
  for (int i = 0; i < NKR_M_DATA_WORDS; i++) data[i] = last_pop[h].data[i];
  for (int i = 0; i < NKR_M_OUT_WORDS; i++) user[i] = last_pop[h].user[i];
  *last = last_pop[h].last;
  *flag_mask = (int)last_pop[h].flag_mask;
  *zeroed = last_pop[h].zeroed;
  *k = last_pop[h].k;
  return 1;
}

/* Metric of an output against the RE popped last */
NKR_DPI void nkr_dpi_model_measure(int h, const svBitVecVal *data, const svBitVecVal *user)
{
  uint32_t d[NKR_M_DATA_WORDS];
  uint32_t u[NKR_M_OUT_WORDS];
  if (!handle_ok(h) || !models[h]) return;
  for (int i = 0; i < NKR_M_DATA_WORDS; i++) d[i] = data[i];
  for (int i = 0; i < NKR_M_OUT_WORDS; i++) u[i] = user[i];
  nkr_model_measure(models[h], &last_pop[h], d, u);
}

NKR_DPI const char *nkr_dpi_model_diagnose(int h, const svBitVecVal *data,
                                           const svBitVecVal *user)
{
  uint32_t d[NKR_M_DATA_WORDS];
  uint32_t u[NKR_M_OUT_WORDS];
  text[0] = 0;
  if (!handle_ok(h) || !models[h]) return text;
  for (int i = 0; i < NKR_M_DATA_WORDS; i++) d[i] = data[i];
  for (int i = 0; i < NKR_M_OUT_WORDS; i++) u[i] = user[i];
  nkr_model_diagnose(models[h], &last_pop[h], d, u, text, (int)sizeof(text));
  return text;
}

NKR_DPI void nkr_dpi_model_exclude(int h, int layer, int excluded)
{
  if (handle_ok(h) && models[h]) nkr_model_exclude_layer(models[h], layer, excluded);
}

NKR_DPI void nkr_dpi_model_metrics_clear(int h)
{
  if (handle_ok(h) && models[h]) nkr_model_metrics_clear(models[h]);
}

NKR_DPI double nkr_dpi_model_figure(int h, const char *name)
{
  if (!handle_ok(h) || !models[h]) return -1.0;
  return nkr_model_figure(models[h], name);
}

NKR_DPI long long nkr_dpi_model_reg(int h, int addr)
{
  if (!handle_ok(h) || !models[h]) return -1;
  return (long long)nkr_model_reg_expect(models[h], (uint32_t)addr);
}

NKR_DPI int nkr_dpi_model_power(int h, int sym19, long long *sum, int *count)
{
  uint64_t s = 0;
  uint32_t c = 0;
  if (!handle_ok(h) || !models[h]) return 0;
  int found = nkr_model_power(models[h], (uint32_t)sym19, &s, &c);
  *sum = (long long)s;
  *count = (int)c;
  return found;
}

NKR_DPI int nkr_dpi_f_rule(double p_rms)
{
  return nkr_model_f_rule(p_rms);
}

/* ============================================================================
 * Stimulus generator
 * ========================================================================= */
NKR_DPI int nkr_dpi_gen_new(int antennas, int layers, int seed)
{
  for (int h = 0; h < NKR_DPI_HANDLES; h++) {
    if (!gens[h]) {
      gens[h] = nkr_gen_new(antennas, layers, (uint32_t)seed);
      return h;
    }
  }
  return -1;
}

NKR_DPI int nkr_dpi_gen_set(int g, const char *key, double value)
{
  if (!handle_ok(g) || !gens[g]) return -1;
  int r = nkr_gen_set(gens[g], key, value);
  if (r != 0) fprintf(stderr, "nkr_dpi_gen_set: unknown knob %s\n", key);
  return r;
}

NKR_DPI double nkr_dpi_gen_get(int g, const char *key)
{
  if (!handle_ok(g) || !gens[g]) return 0.0;
  return nkr_gen_get(gens[g], key);
}

NKR_DPI void nkr_dpi_gen_new_slot(int g)
{
  if (handle_ok(g) && gens[g]) nkr_gen_new_slot(gens[g]);
}

NKR_DPI int nkr_dpi_gen_pilot(int g, int sc)
{
  if (!handle_ok(g) || !gens[g]) return 0;
  return (int)nkr_gen_pilot(gens[g], sc);
}

/* Draws one RE and returns its beat count; the beats follow by gen_beat */
NKR_DPI int nkr_dpi_gen_re(int g, int tag, int pilot, svBitVecVal *user)
{
  if (!handle_ok(g) || !gens[g]) return 0;
  int n = nkr_gen_re(gens[g], (uint32_t)tag, pilot, gen_beats[g], gen_user[g]);
  for (int i = 0; i < NKR_M_IN_WORDS; i++) user[i] = gen_user[g][i];
  return n;
}

NKR_DPI void nkr_dpi_gen_beat(int g, int beat, svBitVecVal *data)
{
  if (!handle_ok(g) || !gens[g] || beat < 0 || beat >= NKR_M_MAX_BEATS) return;
  for (int i = 0; i < NKR_M_DATA_WORDS; i++) data[i] = gen_beats[g][beat][i];
}

/* ============================================================================
 * Downlink beats of one RE for the tree tests
 * ========================================================================= */
/* Precodes the layer symbols of one RE with the stored bundle of generation
 * gen, with every calibration coefficient at 1.0. Returns the beat count, or
 * 0 when the bundle is not stored valid or the subcarrier lies outside the
 * generation's range. The beats follow by dl_beat. */
static uint32_t dl_beats[NKR_DPI_HANDLES][NKR_M_MAX_BEATS][NKR_M_DATA_WORDS];
static int dl_sat[NKR_DPI_HANDLES][NKR_M_MAX_BEATS];

static int64_t dl_rnd_sat(__int128 x, int s, int w)
{
  return nkr_m_sat(nkr_m_rnd(x, s), w);
}

NKR_DPI int nkr_dpi_model_dl_expect(int h, int gen, int sc, const svBitVecVal *layers,
                                    int antennas)
{
  nkr_m_bundle_view_t v;
  if (!handle_ok(h) || !models[h] || antennas > NKR_M_MAX_ANT) return 0;
  const nkr_model_t *m = models[h];

  /* Bundle of the generation's layout */
  int prb = sc / 12;
  int first = 0, count = 0, p = 1;
  if (!nkr_model_bundle_view(m, (uint32_t)gen, 0, &v)) return 0;
  first = v.cfg.prb_first;
  count = v.cfg.prb_count;
  p = v.cfg.p;
  if (prb < first || prb >= first + count) return 0;
  int nb = count / p < 1 ? 1 : count / p;
  int bundle = (prb - first) / p;
  if (bundle > nb - 1) bundle = nb - 1;
  if (!nkr_model_bundle_view(m, (uint32_t)gen, bundle, &v) || !v.valid) return 0;

  /* Normalized layer symbols */
  int64_t v_re[NKR_M_MAX_LAYERS], v_im[NKR_M_MAX_LAYERS];
  for (int l = 0; l < NKR_M_MAX_LAYERS; l++) {
    v_re[l] = 0;
    v_im[l] = 0;
    if (l >= v.cfg.k) continue;
    int64_t x_re = (int16_t)(layers[l] & 0xFFFFu);
    int64_t x_im = (int16_t)(layers[l] >> 16);
    int64_t mant = v.beta[l] & 0x3FFFFu;
    int e = (int)((v.beta[l] >> 18) & 63u);
    int s = e > 16 ? e - 16 : 0;
    v_re[l] = dl_rnd_sat((__int128)x_re * mant, s, 18);
    v_im[l] = dl_rnd_sat((__int128)x_im * mant, s, 18);
  }

  /* Array sum and calibration of 1.0 (Q1.14) */
  int beats = antennas / NKR_M_LANES;
  for (int b = 0; b < beats; b++) {
    dl_sat[h][b] = 0;
    for (int i = 0; i < NKR_M_LANES; i++) {
      int a = b * NKR_M_LANES + i;
      __int128 s_re = 0, s_im = 0;
      for (int l = 0; l < v.cfg.k; l++) {
        int64_t ar = v.a_re[l][a], ai = v.a_im[l][a];
        s_re += (__int128)ar * v_re[l] - (__int128)ai * v_im[l];
        s_im += (__int128)ar * v_im[l] + (__int128)ai * v_re[l];
      }
      __int128 c_re = 16384;
      int64_t o_re = nkr_m_rnd(c_re * s_re, 30);
      int64_t o_im = nkr_m_rnd(c_re * s_im, 30);
      int64_t q_re = nkr_m_sat(o_re, 16);
      int64_t q_im = nkr_m_sat(o_im, 16);
      if (q_re != o_re || q_im != o_im) dl_sat[h][b] = 1;
      dl_beats[h][b][i] = ((uint32_t)(uint16_t)q_im << 16) | (uint32_t)(uint16_t)q_re;
    }
  }
  return beats;
}

NKR_DPI int nkr_dpi_model_dl_beat(int h, int beat, svBitVecVal *data)
{
  if (!handle_ok(h) || beat < 0 || beat >= NKR_M_MAX_BEATS) return 0;
  for (int i = 0; i < NKR_M_DATA_WORDS; i++) data[i] = dl_beats[h][beat][i];
  return dl_sat[h][beat];
}
