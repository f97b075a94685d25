/* ============================================================================
 * nkr_inv_ref.h  Bit-exact inverter model interface
 * ============================================================================
 */
#ifndef NKR_INV_REF_H
#define NKR_INV_REF_H

#include <stdint.h>

#define NKR_INV_MAX_N 16
#define NKR_INV_ENTRIES (NKR_INV_MAX_N * (NKR_INV_MAX_N + 1) / 2)

/* Residual energy width and the Gram tag beat fields after it, as in
   nkr_defs.vh (NKR_RESID_W, NKR_BT_RESID_LSB, NKR_BT_DOF_LSB) */
#define NKR_INV_RESID_W 54
#define NKR_INV_RESID_LSB 87
#define NKR_INV_DOF_LSB (NKR_INV_RESID_LSB + NKR_INV_RESID_W)

/* Internal float: complex mantissa and one exponent, value (re + j im) 2^e */
typedef struct {
  int64_t re;
  int64_t im;
  int e;
} nkr_nf_t;

#define NKR_NF_EZERO (-512)

/* One Gram bundle as inv receives it */
typedef struct {
  int n;                 /* NKR_LAYERS of the build */
  uint32_t gen;          /* 19 bits */
  uint32_t bundle;       /* 8 bits */
  uint64_t snap;         /* 44 bits */
  uint32_t flags;        /* 16 bits, NKR_BF_* */
  int64_t resid;         /* NKR_INV_RESID_W-bit signed residual energy */
  uint32_t dof;          /* 16 bits */
  int64_t g_re[NKR_INV_ENTRIES]; /* 44-bit signed, upper triangle row-major */
  int64_t g_im[NKR_INV_ENTRIES];
  uint32_t cfg_noise_floor;      /* UF16 bias 0 */
  uint32_t cfg_zf_thresh;        /* Q0.16 */
  uint32_t cfg_mmse_thresh;      /* Q8.8 */
} nkr_inv_in_t;

/* The inverse bundle, field by field */
typedef struct {
  int body;              /* 0: tag beat only */
  uint32_t gen;
  uint32_t bundle;
  uint64_t snap;
  uint32_t flags;
  uint32_t noise;        /* UF16 bias 0 */
  uint32_t csh[NKR_INV_MAX_N];
  uint32_t gsh[NKR_INV_MAX_N];
  uint32_t wsh[NKR_INV_MAX_N];
  uint32_t beta[NKR_INV_MAX_N];  /* {exp[23:18], mant[17:0]} */
  uint32_t bias[NKR_INV_MAX_N];
  uint32_t sinr[NKR_INV_MAX_N];  /* UF16 bias 15 */
  int32_t mu_re[NKR_INV_MAX_N][NKR_INV_MAX_N];
  int32_t mu_im[NKR_INV_MAX_N][NKR_INV_MAX_N];
  /* Observation for studies and checks, not part of the stream */
  int k_eff;
  int f_scale;
  int zf;
  int r_row[NKR_INV_MAX_N];      /* D_lj = mu_lj 2^(r_l + c_j) */
  nkr_nf_t d[NKR_INV_MAX_N][NKR_INV_MAX_N]; /* D in the internal float */
  nkr_nf_t s;                    /* regularization used in the matrix */
  nkr_nf_t s_sigma;              /* 2^(2F) sigma^2 */
  int clamped[NKR_INV_MAX_N];    /* pivot clamped */
  nkr_nf_t pivot[NKR_INV_MAX_N]; /* pivot after the clamp */
  /* Array at the input of every step, in the index order of that step */
  nkr_nf_t step[NKR_INV_MAX_N + 1][NKR_INV_MAX_N][NKR_INV_MAX_N];
} nkr_inv_out_t;

/* Mantissa width W of the internal float, default 24 */
void nkr_inv_ref_set_mant_w(int w);
int nkr_inv_ref_mant_w(void);

/* Width M of the mu mantissas, 18 in the inverse stream, wider for studies */
void nkr_inv_ref_set_mu_w(int m);
int nkr_inv_ref_mu_w(void);

void nkr_inv_ref_run(const nkr_inv_in_t *in, nkr_inv_out_t *out);

/* Beats of the inverse stream, 256 bits as eight 32-bit words, LSW first,
 * mu words of 2M bits, floor(256 / 2M) a beat. Returns the beat count. */
int nkr_inv_ref_beats(const nkr_inv_out_t *out, int n, uint32_t beats[][8],
                      int max_beats);

/* Gram stream beats from a bundle, for testbenches. Returns the beat count. */
int nkr_inv_ref_gram_beats(const nkr_inv_in_t *in, uint32_t beats[][8],
                           int max_beats);

/* Float primitives, for block-level tests */
nkr_nf_t nkr_inv_ref_update(nkr_nf_t a, nkr_nf_t r, nkr_nf_t q, int diag);
nkr_nf_t nkr_inv_ref_recip(nkr_nf_t p);

/* Helpers shared with the study */
double nkr_nf_to_double_re(nkr_nf_t x);
double nkr_nf_to_double_im(nkr_nf_t x);
uint32_t nkr_recip_seed(uint32_t index);
uint32_t nkr_rsqrt_seed(uint32_t index);
double nkr_uf16_value(uint32_t code, int bias);
double nkr_scale_value(uint32_t code);

#endif
