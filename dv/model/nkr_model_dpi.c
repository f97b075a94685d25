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
