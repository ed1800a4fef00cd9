#include <complex.h>
#include <math.h>
#include <string.h>

#include "svdpi.h"
#include "tbr_front.h"
#include "tbr_pack.h"

#define ROWS (TBR_MAX_RX + TBR_MAX_LAYERS_ANY)
#define SIGMA2_FLOOR 16.0
#define LSB 64.0            /* Q9.6 */
#define CLIP_LATTICE 1024.0 /* input entries beyond this are clipped by design */
#define R_TOL_REL_RANK 0.01
#define ORDER_GAP 0.05
#define KAPPA_MAX 256.0
#define BWD_TOL_REL 0.01

typedef struct {
  int forward, backward;          /* which checks applied */
  double r_err, r_scale;          /* forward: worst R error and largest R, LSBs */
  double r_ratio;                 /* forward: worst R error against its tolerance */
  double g_err, g_ratio;          /* forward: worst sigma G error, and against its tolerance */
  double bwd_ratio;               /* backward: worst error against its tolerance */
  int rank_miss, rank_checked, order_same, order_clear;
} tbr_qr_accuracy;
/* R tolerance in Q9.6 LSBs: an absolute part, 1% of the largest entry, and
 * for row k the largest entry times the G conditioning part below, because
 * the row is q_k^H times the columns and q_k carries that error. */
#define R_TOL_ABS 4.0
#define R_TOL_REL 0.01
/* G tolerance on sigma times G: an absolute part, and a part that grows with
 * the conditioning of rows 0 to k (largest R entry over the smallest of their
 * diagonals). A row is formed from a residual that is that much smaller than
 * the columns, and row k is orthogonalized against the rows above it, so it
 * inherits their error. */
#define G_TOL_ABS 0.01
#define G_TOL_COND (1.0 / 4096.0)
#define RANK_MARGIN 1.5     /* Q9.6 LSBs around the threshold left unchecked */
#define RANK_STRICT 1.5     /* strict rank test, r/sigma */
#define RANK_LOOSE_EIGHTHS 2.0 /* loose rank test, 8 log2 of the factor on sigma^2 n^2 */

static double qam_scale(int qam)
{
  switch (qam) {
  case 2: return 1.0 / sqrt(2.0);
  case 4: return 1.0 / sqrt(10.0);
  case 6: return 1.0 / sqrt(42.0);
  case 8: return 1.0 / sqrt(170.0);
  default: return 1.0 / sqrt(682.0);
  }
}

/* Sorted MGS on [H; sigma I]. With perm_in given, that column order is used;
 * otherwise the least remaining norm is taken, ties to the lowest index. */
static void float_qr(const tbr_grp *g, int max_layers, const int *perm_in, int *perm_out,
                     double complex r[4][4], double complex gq[4][4], double *sigma,
                     double *min_gap)
{
  const int L = g->job.desc.layers, X = g->job.desc.rx;
  double s2 = g->sigma2 < SIGMA2_FLOOR ? SIGMA2_FLOOR : (double)g->sigma2;
  double complex v[TBR_MAX_LAYERS_ANY][ROWS];
  int taken[TBR_MAX_LAYERS_ANY] = {0};

  *sigma = sqrt(s2);
  *min_gap = INFINITY;
  memset(v, 0, sizeof(v));
  memset(r, 0, sizeof(double complex) * 16);
  memset(gq, 0, sizeof(double complex) * 16);
  for (int l = 0; l < L; l++) {
    for (int x = 0; x < X; x++)
      v[l][x] = g->h_re[x][l] + I * g->h_im[x][l];
    v[l][TBR_MAX_RX + l] = *sigma;
  }

  for (int k = 0; k < L; k++) {
    int p = -1;
    if (perm_in) {
      p = perm_in[k];
    } else {
      double best = 0.0, second = INFINITY;
      for (int c = 0; c < L; c++) {
        double n = 0.0;
        if (taken[c])
          continue;
        for (int row = 0; row < ROWS; row++)
          n += creal(v[c][row] * conj(v[c][row]));
        if (p < 0 || n < best) {
          second = p < 0 ? INFINITY : best;
          p = c;
          best = n;
        } else if (n < second) {
          second = n;
        }
      }
      if (second < INFINITY && (second - best) / second < *min_gap)
        *min_gap = (second - best) / second;
    }
    perm_out[k] = p;
    taken[p] = 1;

    double norm = 0.0;
    for (int row = 0; row < ROWS; row++)
      norm += creal(v[p][row] * conj(v[p][row]));
    norm = sqrt(norm);
    double complex q[ROWS];
    for (int row = 0; row < ROWS; row++)
      q[row] = norm > 0.0 ? v[p][row] / norm : 0.0;
    r[k][k] = norm;
    for (int x = 0; x < X; x++)
      gq[k][x] = conj(q[x]);
    for (int j = k + 1; j < L; j++) {
      int c = perm_in ? perm_in[j] : -1;
      if (!perm_in)
        continue;
      double complex dot = 0.0;
      for (int row = 0; row < ROWS; row++)
        dot += conj(q[row]) * v[c][row];
      r[k][j] = dot;
      for (int row = 0; row < ROWS; row++)
        v[c][row] -= dot * q[row];
    }
    if (!perm_in) {
      for (int c = 0; c < L; c++) {
        if (taken[c])
          continue;
        double complex dot = 0.0;
        for (int row = 0; row < ROWS; row++)
          dot += conj(q[row]) * v[c][row];
        for (int row = 0; row < ROWS; row++)
          v[c][row] -= dot * q[row];
      }
    }
  }
  (void)max_layers;
}

/* Returns 1 when the group was checked, 0 when an input entry is beyond the
 * clip level, where the design departs from the exact QR on purpose. */
/* Two kinds of check. The forward check compares R and G with the float QR
 * entry by entry, and applies only where the group is well conditioned
 * (largest R entry at most KAPPA_MAX times the smallest diagonal), because
 * elsewhere the exact rows are not determined to the design's word length.
 * The backward check applies to every group without saturated R entries and
 * tests that R and G are an exact decomposition of the group's own matrix:
 * R^H R equals the scaled Gram matrix of [H; sigma I], and R^H (sigma G)
 * equals the scaled H^H. */
static int float_check(int small, const svBitVecVal *grp, const svBitVecVal *qr,
                       tbr_qr_accuracy *acc)
{
  tbr_build b;
  tbr_grp g;
  tbr_qr_rec out;
  double complex r[4][4], gq[4][4], r2[4][4], gq2[4][4];
  int perm[4], perm_own[4];
  double sigma;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, grp, &g);
  tbr_unpack_qr(&b, qr, &out);

  const int L = g.job.desc.layers, X = g.job.desc.rx;
  const double cm = qam_scale(g.job.desc.qam);

  memset(acc, 0, sizeof(*acc));
  acc->order_same = 1;

  double gap, unused_gap;
  float_qr(&g, b.max_layers, out.perm, perm, r, gq, &sigma, &unused_gap);
  float_qr(&g, b.max_layers, NULL, perm_own, r2, gq2, &sigma, &gap);
  /* The order is clear when every step's two smallest norms differ by 5% and
   * every diagonal is at least one lattice unit. */
  acc->order_clear = gap > ORDER_GAP;
  for (int k = 0; k < L; k++)
    if (perm_own[k] != out.perm[k])
      acc->order_same = 0;

  for (int x = 0; x < X; x++)
    for (int l = 0; l < L; l++)
      if (fabs(g.h_re[x][l]) * cm / sigma > CLIP_LATTICE ||
          fabs(g.h_im[x][l]) * cm / sigma > CLIP_LATTICE)
        return 0;

  for (int k = 0; k < L; k++)
    if (creal(r2[k][k]) * cm / sigma < 1.0)
      acc->order_clear = 0;

  /* design outputs as complex numbers: R in Q9.6 LSBs, G as sigma times G */
  double complex ro[4][4], go[4][4];
  int saturated = 0;
  double ro_max = 0.0;
  memset(ro, 0, sizeof(ro));
  memset(go, 0, sizeof(go));
  for (int k = 0; k < L; k++) {
    ro[k][k] = out.r_diag[k];
    for (int j = k + 1; j < L; j++)
      ro[k][j] = out.r_off_re[k][j] + I * out.r_off_im[k][j];
    for (int j = k; j < L; j++) {
      if (fabs(creal(ro[k][j])) >= 32767.0 || fabs(cimag(ro[k][j])) >= 32767.0)
        saturated = 1;
      if (cabs(ro[k][j]) > ro_max)
        ro_max = cabs(ro[k][j]);
    }
    for (int x = 0; x < X; x++)
      go[k][x] = (out.g_re[k][x] + I * out.g_im[k][x]) * ldexp(1.0, out.shift - 29) * sigma;
  }

  /* forward check */
  double r_max = 0.0, r_min = INFINITY;
  for (int k = 0; k < L; k++) {
    if (creal(r[k][k]) < r_min)
      r_min = creal(r[k][k]);
    for (int j = k; j < L; j++)
      if (cabs(r[k][j]) > r_max)
        r_max = cabs(r[k][j]);
  }
  acc->forward = !saturated && r_max <= KAPPA_MAX * r_min;
  if (acc->forward) {
    double r_low = INFINITY;
    for (int k = 0; k < L; k++) {
      if (creal(r[k][k]) < r_low)
        r_low = creal(r[k][k]);
      for (int j = k; j < L; j++) {
        double ref = cabs(r[k][j]) * cm / sigma * LSB;
        double tol = R_TOL_ABS + (R_TOL_REL + G_TOL_COND * r_max / r_low) * r_max * cm / sigma * LSB;
        if (ref > acc->r_scale)
          acc->r_scale = ref;
        double d = cabs(ro[k][j] - r[k][j] * cm / sigma * LSB);
        if (d > acc->r_err)
          acc->r_err = d;
        if (d / tol > acc->r_ratio)
          acc->r_ratio = d / tol;
      }
    }
    r_low = INFINITY;
    for (int k = 0; k < L; k++) {
      if (creal(r[k][k]) < r_low)
        r_low = creal(r[k][k]);
      for (int x = 0; x < X; x++) {
        double d = cabs(go[k][x] - gq[k][x]);
        double tol = G_TOL_ABS + G_TOL_COND * r_max / r_low;
        if (d > acc->g_err)
          acc->g_err = d;
        if (d / tol > acc->g_ratio)
          acc->g_ratio = d / tol;
      }
    }
  }

  /* backward check */
  acc->backward = !saturated;
  if (acc->backward) {
    const double scale = LSB * cm / sigma;
    double norm[4];
    for (int k = 0; k < L; k++) {
      norm[k] = 0.0;
      for (int i = 0; i <= k; i++)
        norm[k] += creal(ro[i][k] * conj(ro[i][k]));
      norm[k] = sqrt(norm[k]);
    }
    for (int k = 0; k < L; k++)
      for (int j = k; j < L; j++) {
        const double gram_tol =
            2.0 * BWD_TOL_REL * norm[k] * norm[j] + 16.0 * (norm[k] + norm[j]) + 64.0;
        double complex have = 0.0, want = 0.0;
        for (int i = 0; i <= k; i++)
          have += conj(ro[i][k]) * ro[i][j];
        for (int x = 0; x < X; x++)
          want += (g.h_re[x][out.perm[k]] - I * g.h_im[x][out.perm[k]]) *
                  (g.h_re[x][out.perm[j]] + I * g.h_im[x][out.perm[j]]);
        if (k == j)
          want += sigma * sigma;
        want *= scale * scale;
        if (cabs(have - want) / gram_tol > acc->bwd_ratio)
          acc->bwd_ratio = cabs(have - want) / gram_tol;
      }
    for (int k = 0; k < L; k++)
      for (int x = 0; x < X; x++) {
        const double rg_tol = BWD_TOL_REL * norm[k] + 4.0;
        double complex have = 0.0;
        for (int i = 0; i <= k; i++)
          have += conj(ro[i][k]) * go[i][x];
        double complex want = (g.h_re[x][out.perm[k]] - I * g.h_im[x][out.perm[k]]) * scale;
        if (cabs(have - want) / rg_tol > acc->bwd_ratio)
          acc->bwd_ratio = cabs(have - want) / rg_tol;
      }
  }

  /* Rank flags. The strict test is checked where r_kk is clear of RTH by the
   * margin below, which also allows for the residual's precision, 2^-12 of
   * the largest entry. The loose test is checked where its log-domain margin
   * is clear of both the threshold and the log estimate's error, which lies
   * between 0 and 1.7 eighths of an octave for each operand. Saturated R
   * entries make the column energy too small, so the loose test is left
   * unchecked in those groups. */
  const double sigma_lsb = cm * LSB;
  const double rth = floor(RANK_STRICT * sigma_lsb + 0.5);
  const double lth = floor(8.0 * log2(sigma_lsb * sigma_lsb) + 8.0 + RANK_LOOSE_EIGHTHS + 0.5);
  int strict[4], loose[4], count_min = 0, count_max = 0;
  for (int k = 0; k < L; k++) {
    double r_lsb = creal(r[k][k]) * cm / sigma * LSB;
    double r_tol = RANK_MARGIN + 0.01 * rth + R_TOL_REL_RANK * r_lsb +
                   G_TOL_COND * r_max * cm / sigma * LSB;
    strict[k] = fabs(r_lsb - rth) < r_tol ? -1 : r_lsb < rth;
    double energy = sigma * sigma;
    for (int x = 0; x < X; x++)
      energy += g.h_re[x][out.perm[k]] * (double)g.h_re[x][out.perm[k]] +
                g.h_im[x][out.perm[k]] * (double)g.h_im[x][out.perm[k]];
    double n_lsb = energy * (cm / sigma * LSB) * (cm / sigma * LSB);
    double a_lsb = r_lsb * r_lsb;
    double z = 16.0 * log2(a_lsb > 0.0 ? a_lsb : 1e-30) - 8.0 * log2(n_lsb) - lth + 8.0;
    double rel = r_lsb > 0.0 ? r_tol / r_lsb : 1.0;
    double z_tol = rel < 0.5 ? 32.0 * log2(1.0 + 2.0 * rel) + 16.0 * log2(1.02) : INFINITY;
    if (saturated || (z > -1.7 - z_tol && z < 3.4 + z_tol))
      loose[k] = -1;
    else
      loose[k] = z < 0.0;
    count_min += loose[k] == 1;
    count_max += loose[k] != 0;
  }
  for (int k = 0; k < L; k++) {
    int want = -1;
    if (strict[k] == 1)
      want = 1;
    else if (strict[k] == 0 && loose[k] == 0)
      want = 0;
    else if (strict[k] == 0 && loose[k] == 1 && count_min >= 2)
      want = 1;
    else if (strict[k] == 0 && count_max < 2)
      want = 0;
    if (want >= 0)
      acc->rank_checked++;
    if (want >= 0 && want != (out.rank[k] != 0))
      acc->rank_miss++;
  }
  return 1;
}

/* Results for the bench: reals are the forward R error, the largest R entry,
 * the forward sigma G error, that error against its tolerance, the backward
 * error against its tolerance and the forward R error against its tolerance. Ints are the forward and backward
 * flags, rank misses, same order, clear order and rank flags checked. */
int tbr_qr_float_check(int small, const svBitVecVal *grp, const svBitVecVal *qr, double *reals,
                       int *ints)
{
  tbr_qr_accuracy acc;
  int checked = float_check(small, grp, qr, &acc);
  reals[0] = acc.r_err;
  reals[1] = acc.r_scale;
  reals[2] = acc.g_err;
  reals[3] = acc.g_ratio;
  reals[4] = acc.bwd_ratio;
  reals[5] = acc.r_ratio;
  ints[0] = acc.forward;
  ints[1] = acc.backward;
  ints[2] = acc.rank_miss;
  ints[3] = acc.order_same;
  ints[4] = acc.order_clear;
  ints[5] = acc.rank_checked;
  return checked;
}

void tbr_qr_dpi_rot(int small, const svBitVecVal *qr, const svBitVecVal *re, svBitVecVal *lat)
{
  tbr_build b;
  tbr_qr_rec q;
  tbr_re in;
  tbr_lat_re out;

  tbr_build_init(&b, small);
  tbr_unpack_qr(&b, qr, &q);
  tbr_unpack_re(&b, re, &in);
  tbr_rot_re(&b, &q, &in, &out);
  tbr_pack_lat(&b, &out, lat);
}
