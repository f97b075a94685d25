/* ============================================================================
 * nkr_model.h  Transaction-level reference model of the block
 * ============================================================================
 */
#ifndef NKR_MODEL_H
#define NKR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Sizes
 * ------------------------------------------------------------------------- */
#define NKR_M_LANES        16
#define NKR_M_MAX_ANT      256
#define NKR_M_MAX_BEATS    (NKR_M_MAX_ANT / NKR_M_LANES)
#define NKR_M_MAX_LAYERS   16
#define NKR_M_PILOTS       4096
#define NKR_M_SLOTS        20
#define NKR_M_SYMBOLS      14
#define NKR_M_MAX_BUNDLES  273
#define NKR_M_MAX_GENS     4
#define NKR_M_IN_WORDS     3   /* UL input TUSER, 96 bits */
#define NKR_M_OUT_WORDS    11  /* UL output TUSER, 324 bits */
#define NKR_M_DATA_WORDS   16  /* 512-bit beat */

/* RE flags */
#define NKR_M_FL_NO_WEIGHTS 0
#define NKR_M_FL_INVALID    1
#define NKR_M_FL_GEN_MISM   2
#define NKR_M_FL_FRAMING    3
#define NKR_M_FL_IN_SAT     4
#define NKR_M_FL_ILL_COND   5
#define NKR_M_FL_NEAR_SING  6
#define NKR_M_FL_MERGE_TO   7
#define NKR_M_FL_EST_SAT    8
#define NKR_M_FL_WEIGHT_SAT 9
#define NKR_M_FL_OUT_SAT    10
#define NKR_M_FL_RANGE      11

/* Flags of a zeroed RE, and the bundle flags its output does not define */
#define NKR_M_ZERO_FLAGS \
  ((1u << NKR_M_FL_NO_WEIGHTS) | (1u << NKR_M_FL_INVALID) | \
   (1u << NKR_M_FL_GEN_MISM) | (1u << NKR_M_FL_FRAMING) | (1u << NKR_M_FL_RANGE))
#define NKR_M_BUNDLE_RE_FLAGS \
  ((1u << NKR_M_FL_ILL_COND) | (1u << NKR_M_FL_NEAR_SING) | \
   (1u << NKR_M_FL_EST_SAT) | (1u << NKR_M_FL_WEIGHT_SAT))

/* Bundle flags */
#define NKR_M_BF_INVALID    0
#define NKR_M_BF_INCOMPLETE 1
#define NKR_M_BF_EST_SAT    2
#define NKR_M_BF_ILL_COND   3
#define NKR_M_BF_NEAR_SING  4
#define NKR_M_BF_WEIGHT_SAT 5
#define NKR_M_BF_NO_SLOT    6
#define NKR_M_BF_TIMEOUT    7
#define NKR_M_BF_CFG_MISM   8

/* ERR bits */
#define NKR_M_ERR_FRAMING    0
#define NKR_M_ERR_IN_SAT     1
#define NKR_M_ERR_EST_SAT    2
#define NKR_M_ERR_CFG_ILLEGAL 3
#define NKR_M_ERR_NO_SLOT    4
#define NKR_M_ERR_BUNDLE_TO  5
#define NKR_M_ERR_MERGE_TO   8
#define NKR_M_ERR_ZF_ILL     9
#define NKR_M_ERR_MMSE_SING  10
#define NKR_M_ERR_WEIGHT_SAT 11
#define NKR_M_ERR_GEN_MISM   12
#define NKR_M_ERR_UL_OVF     16
#define NKR_M_ERR_FIFO_OVF   17
#define NKR_M_ERR_NO_WEIGHTS 19
#define NKR_M_ERR_COMMIT     20
#define NKR_M_ERR_CFG_LATE   22
#define NKR_M_ERR_PILOT_UNSET 23

/* Counters */
#define NKR_M_CNT_UL_RE_IN   0
#define NKR_M_CNT_UL_RE_OUT  1
#define NKR_M_CNT_UL_RE_FLAG 2
#define NKR_M_CNT_BUNDLE_OK  3
#define NKR_M_CNT_BUNDLE_BAD 4
#define NKR_M_CNT_EST_SAT    5
#define NKR_M_CNT_WEIGHT_SAT 6
#define NKR_M_CNT_UL_OVF     8
#define NKR_M_CNT_FRAMING    13
#define NKR_M_CNT_FIFO_OVF   14
#define NKR_M_COUNTERS       17

/* Symbol classes */
#define NKR_M_CLASS_NONE  0
#define NKR_M_CLASS_DATA  1
#define NKR_M_CLASS_PILOT 2
#define NKR_M_CLASS_DL    3

/* ----------------------------------------------------------------------------
 * Small types
 * ------------------------------------------------------------------------- */
typedef struct {
  int64_t re;
  int64_t im;
} nkr_m_c64_t;

typedef struct {
  double re;
  double im;
} nkr_cd_t;

/* Internal float of the inverter, value (re + j im) * 2^e */
typedef struct {
  int64_t re;
  int64_t im;
  int e;
} nkr_m_fl_t;

/* One configuration set, register fields decoded */
typedef struct {
  int k;
  int l;
  int p;
  int f;
  int zf;
  int prb_first;
  int prb_count;
  int id;
  int gain_ref;
  uint32_t floor;
  uint32_t zf_th;
  uint32_t mm_th;
  uint32_t bto;
  uint32_t cto;
  uint32_t mto;
} nkr_cfg_t;

/* ----------------------------------------------------------------------------
 * Inverter
 * ------------------------------------------------------------------------- */
typedef struct {
  int n;                          /* NKR_LAYERS */
  int k;                          /* snapshot K */
  int f;
  int zf;
  uint32_t flags;                 /* bundle flags of the tag beat */
  int64_t resid;                  /* 54-bit signed */
  uint32_t dof;
  int64_t g_re[NKR_M_MAX_LAYERS][NKR_M_MAX_LAYERS]; /* upper triangle used */
  int64_t g_im[NKR_M_MAX_LAYERS][NKR_M_MAX_LAYERS];
  uint32_t floor;
  uint32_t zf_th;
  uint32_t mm_th;
} nkr_m_inv_in_t;

typedef struct {
  int body;                       /* 0 for a tag beat alone */
  uint32_t flags;
  uint32_t noise;                 /* UF16 bias 0 */
  int csh[NKR_M_MAX_LAYERS];
  int gsh[NKR_M_MAX_LAYERS];
  int wsh[NKR_M_MAX_LAYERS];
  uint32_t beta[NKR_M_MAX_LAYERS];
  uint32_t bias[NKR_M_MAX_LAYERS];
  uint32_t sinr[NKR_M_MAX_LAYERS];
  int32_t mu_re[NKR_M_MAX_LAYERS][NKR_M_MAX_LAYERS];
  int32_t mu_im[NKR_M_MAX_LAYERS][NKR_M_MAX_LAYERS];
  /* Observation for the bound checks, not part of the stream */
  int ke;
  int t_clamped[NKR_M_MAX_LAYERS];
  int lo_exp[NKR_M_MAX_LAYERS];   /* lo_j = lo_mant[j] * 2^lo_exp[j] */
  int64_t lo_mant[NKR_M_MAX_LAYERS];
  nkr_m_fl_t s;                     /* regularization of the matrix */
  nkr_m_fl_t s_sigma;
  nkr_m_fl_t d[NKR_M_MAX_LAYERS][NKR_M_MAX_LAYERS];
} nkr_m_inv_out_t;

void nkr_m_inv_run(const nkr_m_inv_in_t *in, nkr_m_inv_out_t *out);

/* Bound checks of the numerics document, section 2. Return the worst ratio
 * of the error to its bound over the bundle (at most 1 passes). */
double nkr_m_inv_hermitian_ratio(const nkr_m_inv_in_t *in, const nkr_m_inv_out_t *out);
double nkr_m_inv_residual_ratio(const nkr_m_inv_in_t *in, const nkr_m_inv_out_t *out);

/* Conversions and tables shared by the model parts */
uint32_t nkr_m_recip_seed(uint32_t index);
uint32_t nkr_m_rsqrt_seed(uint32_t index);
uint32_t nkr_m_uf16_from(int64_t y_mant, int y_exp, int bias);
double nkr_m_uf16_value(uint32_t code, int bias);
uint32_t nkr_m_scale_from(int64_t y_mant, int y_exp);
double nkr_m_scale_value(uint32_t code);
nkr_m_fl_t nkr_m_fl_round(__int128 x_re, __int128 x_im, int e);
double nkr_m_fl_value_re(nkr_m_fl_t x);
double nkr_m_fl_value_im(nkr_m_fl_t x);

/* ----------------------------------------------------------------------------
 * Integer helpers of the architecture document, section 3
 * ------------------------------------------------------------------------- */
int64_t nkr_m_rnd(__int128 x, int s);
int64_t nkr_m_sat(int64_t x, int w);
uint32_t nkr_m_che_recip(int n);

/* ----------------------------------------------------------------------------
 * Double-precision path
 * ------------------------------------------------------------------------- */
typedef struct {
  int antennas;
  int k;
  int zf;
  double sigma2;                  /* noise variance, input LSB^2 */
  nkr_cd_t h[NKR_M_MAX_ANT][NKR_M_MAX_LAYERS];     /* LS estimate, input LSB */
  nkr_cd_t w[NKR_M_MAX_LAYERS][NKR_M_MAX_ANT];     /* symbol per input LSB */
  double bias[NKR_M_MAX_LAYERS];  /* mu_l, the MMSE bias */
  double sinr[NKR_M_MAX_LAYERS];
  int clamped[NKR_M_MAX_LAYERS];
  double cond_db;                 /* Gram condition number */
} nkr_ref_bundle_t;

/* Weights, bias and SINR from h and sigma2 (h, antennas, k, zf, sigma2 set
 * by the caller). zf_th is Q0.16 of the equilibrated diagonal, as in the
 * bit-exact path. */
void nkr_ref_weights(nkr_ref_bundle_t *b, uint32_t zf_th);

/* Unbiased detection of one RE */
void nkr_ref_detect(const nkr_ref_bundle_t *b, const nkr_cd_t *y, nkr_cd_t *x);

/* Small dense complex solver, A is n x n row-major, B n x m, in place */
int nkr_ref_solve(int n, int m, nkr_cd_t *a, nkr_cd_t *b);
double nkr_ref_cond_db(int n, const nkr_cd_t *g);

/* ----------------------------------------------------------------------------
 * Bundle store and the uplink model
 * ------------------------------------------------------------------------- */
typedef struct nkr_model nkr_model_t;

/* One expected uplink output RE */
typedef struct {
  uint32_t data[NKR_M_DATA_WORDS];
  uint32_t user[NKR_M_OUT_WORDS];
  int last;
  uint32_t tag;
  uint32_t flags;
  uint32_t flag_mask;             /* flag bits the specification defines */
  int zeroed;                     /* output defined as zeros */
  int k;
  int gen;
  int bundle;
  int measured;                   /* double-precision reference present */
  nkr_cd_t x_ref[NKR_M_MAX_LAYERS];
  double sinr_ref[NKR_M_MAX_LAYERS];
  uint64_t seq;                   /* input order of the data RE */
  int has_y;                      /* aligned input kept for diagnosis */
  int32_t y_re[NKR_M_MAX_ANT];
  int32_t y_im[NKR_M_MAX_ANT];
} nkr_out_re_t;

nkr_model_t *nkr_model_new(int antennas, int layers, int prbs);
void nkr_model_free(nkr_model_t *m);

/* Core reset: configuration, tables, generations and queues */
void nkr_model_reset(nkr_model_t *m);

/* A completed APB write as the core sees it */
void nkr_model_apb_write(nkr_model_t *m, uint32_t addr, uint32_t data);

/* One accepted uplink input beat */
void nkr_model_ul_beat(nkr_model_t *m, const uint32_t *data, const uint32_t *user,
                       int last);

/* Expected output queue */
int nkr_model_ul_pending(const nkr_model_t *m);
int nkr_model_ul_pop(nkr_model_t *m, nkr_out_re_t *re);

/* Metric of one output against its expected RE. Error power and reference
 * power of each layer are added to the run totals unless the layer is
 * excluded. */
void nkr_model_measure(nkr_model_t *m, const nkr_out_re_t *expected,
                       const uint32_t *data, const uint32_t *user);
void nkr_model_exclude_layer(nkr_model_t *m, int layer, int excluded);
void nkr_model_metrics_clear(nkr_model_t *m);

/* Explains an output that did not match: which stored bundle of which live
 * generation reproduces its layer data. Writes a text into buf and returns 1
 * when one does. */
int nkr_model_diagnose(nkr_model_t *m, const nkr_out_re_t *expected,
                       const uint32_t *data, const uint32_t *user, char *buf,
                       int len);

/* Named figures: counters, ERR, worst metrics and invariant ratios */
double nkr_model_figure(const nkr_model_t *m, const char *name);

/* Power meter record of a symbol {sfn, slot, symbol}, 1 when known */
int nkr_model_power(const nkr_model_t *m, uint32_t sym19, uint64_t *sum,
                    uint32_t *count);

/* Register value the model expects for a plain readable register, or -1 */
int64_t nkr_model_reg_expect(const nkr_model_t *m, uint32_t addr);

/* Configuration in force and the F rule */
const nkr_cfg_t *nkr_model_active(const nkr_model_t *m);
int nkr_model_f_rule(double p_rms);
int nkr_cfg_legal(const nkr_cfg_t *c, int layers, int prbs);

/* Log of model events to stderr when level > 0 */
void nkr_model_verbose(nkr_model_t *m, int level);

/* Timing the model does not predict: while on, every bundle that closes
 * valid is taken as timed out (CFG_BTO below the weight-ready time) */
void nkr_model_force_timeout(nkr_model_t *m, int on);

/* Tree merge the model does not predict from timing: while on, every data
 * RE is taken as incomplete at the root (zero partials, its own flags and
 * MERGE_TO) */
void nkr_model_merge_timeout(nkr_model_t *m, int on);

/* Weight-store slots the model does not count: while first_bundle >= 0,
 * every bundle of that index or above that closes is refused a slot
 * (invalid, NO_SLOT) */
void nkr_model_no_slot(nkr_model_t *m, int first_bundle);

/* Read access to a stored bundle */
typedef struct {
  uint32_t gen;
  int valid;
  uint32_t bflags;
  nkr_cfg_t cfg;                              /* snapshot of the pilot */
  const int32_t (*a_re)[NKR_M_MAX_ANT];       /* [layer][antenna] */
  const int32_t (*a_im)[NKR_M_MAX_ANT];
  const uint32_t *beta;                       /* [layer], scale format */
  const nkr_ref_bundle_t *ref;
} nkr_m_bundle_view_t;

/* 1 when generation gen is live and its bundle has closed */
int nkr_model_bundle_view(const nkr_model_t *m, uint32_t gen, int bundle,
                          nkr_m_bundle_view_t *v);

/* ----------------------------------------------------------------------------
 * Stimulus generator
 * ------------------------------------------------------------------------- */
typedef struct nkr_gen nkr_gen_t;

nkr_gen_t *nkr_gen_new(int antennas, int layers, uint32_t seed);
void nkr_gen_free(nkr_gen_t *g);

/* Scenario knobs by name, see nkr_model_gen.c */
int nkr_gen_set(nkr_gen_t *g, const char *key, double value);
double nkr_gen_get(const nkr_gen_t *g, const char *key);

/* Draws the channels of a new slot */
void nkr_gen_new_slot(nkr_gen_t *g);

/* Pilot value of subcarrier sc, {Q, I} Q1.14 */
uint32_t nkr_gen_pilot(nkr_gen_t *g, int sc);

/* Samples of one RE: raw input beats and TUSER. Returns the beat count. */
int nkr_gen_re(nkr_gen_t *g, uint32_t tag, int pilot, uint32_t beats[][NKR_M_DATA_WORDS],
               uint32_t *user);

/* Mean aligned sample power of the last pilot symbol drawn, input LSB^2 */
double nkr_gen_pilot_power(const nkr_gen_t *g);
double nkr_gen_slot_cond_db(const nkr_gen_t *g);

/* ----------------------------------------------------------------------------
 * Bit fields of the stream words
 * ------------------------------------------------------------------------- */
uint32_t nkr_bits_get(const uint32_t *words, int lsb, int width);
void nkr_bits_set(uint32_t *words, int lsb, int width, uint32_t value);

#ifdef __cplusplus
}
#endif

#endif
