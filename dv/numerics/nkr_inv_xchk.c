/* ============================================================================
 * nkr_inv_xchk.c  Inverter model against the block reference model
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dv/model/nkr_model.h"
#include "dv/numerics/nkr_inv_ref.h"

#define ANT 64
#define HMAX 131071

/* Random numbers, fixed seed */
static uint64_t rng = 88172645463325252ull;

static uint64_t rnd_next(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return rng;
}

static double rnd_unit(void) { return ((rnd_next() >> 11) + 0.5) / 9007199254740992.0; }

static double rnd_gauss(void) {
  return sqrt(-2.0 * log(rnd_unit())) * cos(2.0 * M_PI * rnd_unit());
}

static long long clip(long long x) { return x > HMAX ? HMAX : (x < -HMAX ? -HMAX : x); }

/* Estimates of one bundle: Rayleigh, correlated, two identical users, a zero
 * antenna, all zero, or full-scale entries */
static void make_estimates(int model, int k, double amp, long long h[ANT][16][2]) {
  static double hr[ANT][16], hi[ANT][16];
  double rho = rnd_unit(), keep = sqrt(1.0 - rho * rho);
  int a, l;
  for (a = 0; a < ANT; a++) {
    for (l = 0; l < k; l++) {
      hr[a][l] = rnd_gauss();
      hi[a][l] = rnd_gauss();
      if (model == 1 && l > 0) {
        hr[a][l] = rho * hr[a][l - 1] + keep * hr[a][l];
        hi[a][l] = rho * hi[a][l - 1] + keep * hi[a][l];
      }
      if (model == 2 && l == 1) {
        hr[a][1] = hr[a][0];
        hi[a][1] = hi[a][0];
      }
      if ((model == 3 && a == 5) || model == 4) {
        hr[a][l] = 0.0;
        hi[a][l] = 0.0;
      }
      h[a][l][0] = clip(llround(hr[a][l] * amp));
      h[a][l][1] = clip(llround(hi[a][l] * amp));
      if (model == 5) {
        h[a][l][0] = (rnd_next() & 1) ? HMAX : -HMAX;
        h[a][l][1] = (rnd_next() & 1) ? HMAX : -HMAX;
      }
    }
  }
}

/* First difference between the two outputs, or an empty string */
static void compare(const nkr_inv_out_t *x, const nkr_m_inv_out_t *y, int n, char *why) {
  int l, j;
  why[0] = 0;
  if (x->body != y->body) {
    sprintf(why, "body %d %d", x->body, y->body);
    return;
  }
  if (x->flags != y->flags || x->noise != y->noise) {
    sprintf(why, "flags %x %x, noise %04x %04x", x->flags, y->flags, x->noise, y->noise);
    return;
  }
  if (!x->body) return;
  for (l = 0; l < n; l++) {
    if (x->csh[l] != (uint32_t)y->csh[l] || x->gsh[l] != (uint32_t)y->gsh[l] ||
        x->wsh[l] != (uint32_t)y->wsh[l]) {
      sprintf(why, "row %d shifts %u %u %u, %d %d %d", l, x->csh[l], x->gsh[l], x->wsh[l],
              y->csh[l], y->gsh[l], y->wsh[l]);
      return;
    }
    if (x->beta[l] != y->beta[l] || x->bias[l] != y->bias[l] || x->sinr[l] != y->sinr[l]) {
      sprintf(why, "row %d beta %06x %06x, bias %06x %06x, sinr %04x %04x", l, x->beta[l],
              y->beta[l], x->bias[l], y->bias[l], x->sinr[l], y->sinr[l]);
      return;
    }
    for (j = 0; j < n; j++) {
      if (x->mu_re[l][j] != y->mu_re[l][j] || x->mu_im[l][j] != y->mu_im[l][j]) {
        sprintf(why, "mu (%d,%d) %d %d, %d %d", l, j, x->mu_re[l][j], x->mu_im[l][j],
                y->mu_re[l][j], y->mu_im[l][j]);
        return;
      }
    }
  }
}

int main(int argc, char **argv) {
  static nkr_inv_in_t in_a;
  static nkr_inv_out_t out_a;
  static nkr_m_inv_in_t in_b;
  static nkr_m_inv_out_t out_b;
  static long long h[ANT][16][2];
  int trials = 2000, mu_w = 20, differ = 0, t, i, j, m, ix;
  char why[256];

  for (t = 1; t < argc; t++) {
    if (!strcmp(argv[t], "--trials") && t + 1 < argc) trials = atoi(argv[++t]);
    else if (!strcmp(argv[t], "--mu") && t + 1 < argc) mu_w = atoi(argv[++t]);
  }
  nkr_inv_ref_set_mu_w(mu_w);

  for (t = 0; t < trials; t++) {
    int n = 16, k = 1 + (int)(rnd_next() % 16), f = 1 + (int)(rnd_next() % 6);
    int zf = (int)(rnd_next() & 1), model = (int)(rnd_next() % 6);
    double amp = pow(2.0, 4.0 + 12.0 * rnd_unit()), snr = (double)(rnd_next() % 50);

    make_estimates(model, k, amp, h);
    memset(&in_a, 0, sizeof(in_a));
    memset(&in_b, 0, sizeof(in_b));
    in_a.n = in_b.n = n;
    in_b.k = k;
    in_b.f = f;
    in_b.zf = zf;
    in_a.snap = (uint64_t)k | (4ull << 5) | (2ull << 8) | ((uint64_t)f << 11) |
                ((uint64_t)zf << 14);
    in_a.dof = in_b.dof = (rnd_next() % 8 == 0) ? 0 : (uint32_t)(1 + rnd_next() % 65535);
    in_a.resid = (int64_t)(amp * amp * pow(10.0, -snr / 10.0) * 16.0 * in_a.dof);
    if (rnd_next() % 10 == 0) in_a.resid = -(int64_t)(rnd_next() % 1000);
    in_b.resid = in_a.resid;
    in_a.cfg_noise_floor = (rnd_next() % 4 == 0) ? (uint32_t)(rnd_next() & 0xFFFF) : 0x0800;
    in_a.cfg_zf_thresh = (rnd_next() % 4 == 0) ? (uint32_t)(rnd_next() & 0xFFFF) : 0x0010;
    in_a.cfg_mmse_thresh = (rnd_next() % 4 == 0) ? (uint32_t)(rnd_next() & 0xFFFF) : 0x0200;
    in_a.flags = (rnd_next() % 20 == 0) ? (1u << (rnd_next() % 3)) : 0;
    in_b.floor = in_a.cfg_noise_floor;
    in_b.zf_th = in_a.cfg_zf_thresh;
    in_b.mm_th = in_a.cfg_mmse_thresh;
    in_b.flags = in_a.flags;

    ix = 0;
    for (i = 0; i < n; i++) {
      for (j = i; j < n; j++) {
        long long gr = 0, gi = 0;
        for (m = 0; m < ANT && i < k && j < k; m++) {
          gr += h[m][i][0] * h[m][j][0] + h[m][i][1] * h[m][j][1];
          gi += h[m][i][0] * h[m][j][1] - h[m][i][1] * h[m][j][0];
        }
        in_a.g_re[ix] = in_b.g_re[i][j] = gr;
        in_a.g_im[ix] = in_b.g_im[i][j] = gi;
        ix++;
      }
    }

    nkr_inv_ref_run(&in_a, &out_a);
    nkr_m_inv_run(&in_b, &out_b);
    compare(&out_a, &out_b, n, why);
    if (why[0]) {
      differ++;
      if (differ <= 10) {
        printf("bundle %d, model %d, K %d, F %d, %s: %s\n", t, model, k, f, zf ? "ZF" : "MMSE",
               why);
      }
    }
  }
  printf("%d of %d bundles differ, M = %d\n", differ, trials, mu_w);
  return differ != 0;
}
