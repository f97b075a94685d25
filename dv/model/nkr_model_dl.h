/* ============================================================================
 * nkr_model_dl.h  Downlink path of the reference model
 * ============================================================================
 */
#ifndef NKR_MODEL_DL_H
#define NKR_MODEL_DL_H

#include <stdint.h>

#include "nkr_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Downlink flags of the output TUSER */
#define NKR_DL_FL_NO_WEIGHTS 0
#define NKR_DL_FL_INVALID    1
#define NKR_DL_FL_GEN_MISM   2
#define NKR_DL_FL_SAT        3
#define NKR_DL_FL_FRAMING    4
#define NKR_DL_ZERO_FLAGS \
  ((1u << NKR_DL_FL_NO_WEIGHTS) | (1u << NKR_DL_FL_INVALID) | \
   (1u << NKR_DL_FL_GEN_MISM) | (1u << NKR_DL_FL_FRAMING))

/* ERR bits and counters the downlink drives */
#define NKR_DL_ERR_FRAMING    0
#define NKR_DL_ERR_GEN_MISM   12
#define NKR_DL_ERR_DL_SAT     18
#define NKR_DL_ERR_NO_WEIGHTS 19
#define NKR_DL_CNT_RE_IN      11
#define NKR_DL_CNT_RE_OUT     12
#define NKR_DL_CNT_SAT        15

typedef struct nkr_dl nkr_dl_t;

nkr_dl_t *nkr_dl_new(int antennas, int layers, int prbs);
void nkr_dl_free(nkr_dl_t *d);

/* Core reset: uplink state, generations, calibration table and queue */
void nkr_dl_reset(nkr_dl_t *d);

/* Stimulus as the core sees it: completed APB writes, accepted beats */
void nkr_dl_apb_write(nkr_dl_t *d, uint32_t addr, uint32_t data);
void nkr_dl_apb_pending(nkr_dl_t *d, uint32_t addr, uint32_t data);
void nkr_dl_ul_beat(nkr_dl_t *d, const uint32_t *data, const uint32_t *user, int last);
void nkr_dl_in_re(nkr_dl_t *d, const uint32_t *data, uint32_t user, int last);

/* Output beats still expected */
int nkr_dl_pending(const nkr_dl_t *d);

/* Checks one output beat against the head of the queue. Returns 0 on a
 * match, 1 on a mismatch and 2 when nothing was expected, with a text in
 * buf for the last two. Expected data and user go to exp_data, exp_user. */
int nkr_dl_check_beat(nkr_dl_t *d, const uint32_t *data, const uint32_t *user, int last,
                      uint32_t *exp_data, uint32_t *exp_user, char *buf, int len);

/* Per-antenna calibration error of the reciprocal channel, and the CAL
 * code (Q1.14 {Q, I}) that undoes it */
void nkr_dl_set_cal_error(nkr_dl_t *d, int antenna, double re, double im);
uint32_t nkr_dl_cal_code(const nkr_dl_t *d, int antenna);

/* Named figures: cnt11, cnt12, cnt15, err, sat<a> (DL_SAT a), leak_worst_db,
 * leak_mean_db, leak_runs, leak_worst_bundle, leak_worst_layer, tolerated */
double nkr_dl_figure(const nkr_dl_t *d, const char *name);
void nkr_dl_metrics_clear(nkr_dl_t *d);
void nkr_dl_verbose(nkr_dl_t *d, int level);

#ifdef __cplusplus
}
#endif

#endif
