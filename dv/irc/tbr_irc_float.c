#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "tbr_front.h"
#include "tbr_pack.h"

/* Error bound of the whitening note: 1 + 2^-9 g S, g = max(1, 2^-17 M / delta) */
#define BOUND_ABS 1.0
#define BOUND_REL (1.0 / 512.0)
#define BOUND_PIVOT (1.0 / 131072.0)
/* A pivot this far above the floor never loads it, and this far below always does */
#define FLOOR_CLEAR (1.0 / 65536.0)
#define FLOOR_SURE (1.0 / 16777216.0)

enum { KIND_INTERFERER, KIND_TWO_INTERFERERS, KIND_ZERO_PIVOT, KIND_ZERO, KIND_INDEFINITE,
       KIND_TINY, KIND_PLAIN };

/* RANDOM NUMBERS */
static uint64_t state = 88172645463325252ULL;

void tbr_irc_seed(int seed)
{
  state = 88172645463325252ULL ^ ((uint64_t)(uint32_t)seed * 0x9E3779B97F4A7C15ULL);
  if (state == 0)
    state = 1;
}

static uint64_t next64(void)
{
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

static double uniform(void)
{
  return ((double)(next64() >> 11) + 0.5) / 9007199254740992.0;
}

static int below(int n)
{
  return (int)(next64() % (uint64_t)n);
}

static double complex cgauss(void)
{
  double r = sqrt(-2.0 * log(uniform()));
  double a = 2.0 * M_PI * uniform();
  return r * (cos(a) + I * sin(a)) / sqrt(2.0);
}

static int32_t to16(double v)
{
  double r = floor(v + 0.5);
  return r > 32767.0 ? 32767 : r < -32768.0 ? -32768 : (int32_t)r;
}

static const int cov_index[4][4] = {
  {-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};

/* STIMULUS: a group of the given kind. Returns 0 when the covariance does not
 * fit its input format, and the caller draws again. */
static int fill_group(tbr_grp *g, int kind, int rx, double inr_db)
{
  double complex c[4][4];
  double noise, amp;
  int inr_top = kind == KIND_TINY ? 4 : 30;

  memset(c, 0, sizeof(c));
  noise = pow(2.0, uniform() * inr_top);
  if (kind == KIND_TWO_INTERFERERS || kind == KIND_INTERFERER || kind == KIND_TINY ||
      kind == KIND_ZERO_PIVOT) {
    int count = kind == KIND_TWO_INTERFERERS ? 2 : 1;
    for (int n = 0; n < count; n++) {
      double complex a[4];
      double p = noise * pow(10.0, inr_db / 10.0);
      for (int i = 0; i < rx; i++)
        a[i] = cgauss() * sqrt(p);
      for (int i = 0; i < rx; i++)
        for (int j = 0; j < rx; j++)
          c[i][j] += a[i] * conj(a[j]);
    }
    if (kind != KIND_ZERO_PIVOT)
      for (int i = 0; i < rx; i++)
        c[i][i] += noise;
  } else if (kind == KIND_INDEFINITE) {
    for (int i = 0; i < rx; i++) {
      c[i][i] = noise * uniform();
      for (int j = i + 1; j < rx; j++) {
        c[i][j] = cgauss() * noise;
        c[j][i] = conj(c[i][j]);
      }
    }
  } else if (kind == KIND_PLAIN) {
    for (int i = 0; i < rx; i++)
      c[i][i] = noise;
  }

  memset(&g->cov, 0, sizeof(g->cov));
  for (int i = 0; i < rx; i++) {
    double d = floor(creal(c[i][i]) + 0.5);
    if (d > 4294967295.0)
      return 0;
    g->cov.diag[i] = (uint32_t)d;
    for (int j = i + 1; j < rx; j++) {
      double re = floor(creal(c[i][j]) + 0.5), im = floor(cimag(c[i][j]) + 0.5);
      if (fabs(re) > 2147483647.0 || fabs(im) > 2147483647.0)
        return 0;
      g->cov.off_re[cov_index[i][j]] = (int32_t)re;
      g->cov.off_im[cov_index[i][j]] = (int32_t)im;
    }
  }

  amp = pow(2.0, 2.0 + uniform() * 13.0);
  for (int r = 0; r < TBR_MAX_RX; r++)
    for (int l = 0; l < TBR_MAX_LAYERS_ANY; l++) {
      double complex h = r < rx ? cgauss() * amp : 0.0;
      g->h_re[r][l] = to16(creal(h));
      g->h_im[r][l] = to16(cimag(h));
    }
  g->sigma2 = (uint32_t)(next64() >> 32);
  return 1;
}

void tbr_irc_make_group(int small, int kind, int irc, int rx, int inr_db, int carrier,
                        int group_id, svBitVecVal *words)
{
  tbr_build b;
  tbr_grp g;

  tbr_build_init(&b, small);
  memset(&g, 0, sizeof(g));
  g.job.carrier = carrier;
  g.job.desc.rx = rx;
  g.job.desc.layers = 1 + below(rx < b.max_layers ? rx : b.max_layers);
  g.job.desc.qam = 4;
  g.job.desc.group = 4;
  g.job.desc.irc = irc;
  g.group_id = group_id & 15;
  while (!fill_group(&g, kind, rx, inr_db))
    ;
  if (kind == KIND_ZERO)
    memset(&g.cov, 0, sizeof(g.cov));
  if (!irc)
    memset(&g.cov, 0, sizeof(g.cov));
  tbr_pack_grp(&b, &g, words);
}

/* Received samples: the group's channel times random symbols plus the
 * interference and noise the covariance describes, or a full-scale vector. */
void tbr_irc_make_samples(int small, const svBitVecVal *grp_words, int full_scale,
                          svBitVecVal *re_words)
{
  tbr_build b;
  tbr_grp g;
  tbr_re r;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, grp_words, &g);
  tbr_unpack_re(&b, re_words, &r);
  for (int i = 0; i < TBR_MAX_RX; i++) {
    double complex y = 0.0;
    if (i < g.job.desc.rx) {
      if (full_scale) {
        double top = 32768.0 / (double)(1 << below(16));
        y = (2.0 * uniform() - 1.0) * top + I * (2.0 * uniform() - 1.0) * top;
      } else {
        for (int l = 0; l < g.job.desc.layers; l++) {
          double complex s = (below(2) ? 1.0 : -1.0) + I * (below(2) ? 1.0 : -1.0);
          y += (g.h_re[i][l] + I * g.h_im[i][l]) * s * 0.5;
        }
        y += cgauss() * sqrt((double)g.cov.diag[i]);
      }
    }
    r.y_re[i] = to16(creal(y));
    r.y_im[i] = to16(cimag(y));
  }
  tbr_pack_re(&b, &r, re_words);
}

/* FLOAT WHITENING */
typedef struct {
  int R;
  int positive;               /* the float Cholesky found every pivot positive */
  double largest;             /* M */
  double smallest_pivot;      /* delta */
  double smallest_diag;
  double complex inv[4][4];   /* L^-1 */
  double inv_max;             /* largest part of L^-1 */
} float_white;

static void float_factor(const tbr_grp *g, float_white *f)
{
  double complex c[4][4], l[4][4];
  int R = g->job.desc.rx;

  memset(f, 0, sizeof(*f));
  memset(l, 0, sizeof(l));
  f->R = R;
  f->smallest_diag = INFINITY;
  for (int i = 0; i < R; i++) {
    c[i][i] = g->cov.diag[i];
    if (g->cov.diag[i] > f->largest)
      f->largest = g->cov.diag[i];
    if (g->cov.diag[i] < f->smallest_diag)
      f->smallest_diag = g->cov.diag[i];
    for (int j = i + 1; j < R; j++) {
      c[i][j] = g->cov.off_re[cov_index[i][j]] + I * (double)g->cov.off_im[cov_index[i][j]];
      c[j][i] = conj(c[i][j]);
    }
  }
  f->positive = 1;
  f->smallest_pivot = INFINITY;
  for (int j = 0; j < R && f->positive; j++) {
    double complex s = c[j][j];
    for (int k = 0; k < j; k++)
      s -= l[j][k] * conj(l[j][k]);
    if (creal(s) <= 0.0) {
      f->positive = 0;
      f->smallest_pivot = 0.0;
      break;
    }
    if (creal(s) < f->smallest_pivot)
      f->smallest_pivot = creal(s);
    l[j][j] = sqrt(creal(s));
    for (int i = j + 1; i < R; i++) {
      double complex u = c[i][j];
      for (int k = 0; k < j; k++)
        u -= l[i][k] * conj(l[j][k]);
      l[i][j] = u / l[j][j];
    }
  }
  if (!f->positive)
    return;
  for (int j = 0; j < R; j++) {
    f->inv[j][j] = 1.0 / l[j][j];
    for (int i = j + 1; i < R; i++) {
      double complex s = 0.0;
      for (int k = j; k < i; k++)
        s += l[i][k] * f->inv[k][j];
      f->inv[i][j] = -s / l[i][i];
    }
  }
  for (int i = 0; i < R; i++)
    for (int j = 0; j <= i; j++) {
      if (fabs(creal(f->inv[i][j])) > f->inv_max)
        f->inv_max = fabs(creal(f->inv[i][j]));
      if (fabs(cimag(f->inv[i][j])) > f->inv_max)
        f->inv_max = fabs(cimag(f->inv[i][j]));
    }
}

/* Worst error of one whitened vector against its bound, as a ratio; 0 when
 * every part of the reference saturates. */
static double vector_ratio(const float_white *f, double kappa, const int32_t *x_re,
                           const int32_t *x_im, int stride, const int32_t *o_re,
                           const int32_t *o_im, double *worst_abs)
{
  double sum = 0.0, worst = 0.0;
  double g = f->largest * BOUND_PIVOT / f->smallest_pivot;
  if (g < 1.0)
    g = 1.0;
  for (int j = 0; j < f->R; j++)
    sum += fabs((double)x_re[j * stride]) + fabs((double)x_im[j * stride]);
  for (int i = 0; i < f->R; i++) {
    double complex ref = 0.0;
    for (int j = 0; j <= i; j++)
      ref += kappa * f->inv[i][j] * (x_re[j * stride] + I * (double)x_im[j * stride]);
    double parts[2][2] = {{creal(ref), o_re[i * stride]}, {cimag(ref), o_im[i * stride]}};
    for (int p = 0; p < 2; p++) {
      if (fabs(parts[p][0]) > 32767.0)
        continue;
      double err = fabs(parts[p][1] - parts[p][0]);
      double ratio = err / (BOUND_ABS + BOUND_REL * g * sum);
      if (err > *worst_abs)
        *worst_abs = err;
      if (ratio > worst)
        worst = ratio;
    }
  }
  return worst;
}

/* Which q the design chose, from its sigma squared; -99 when it cannot tell. */
static int design_q(uint32_t sigma2)
{
  for (int q = 0; q < 16; q++)
    if (sigma2 == (1u << (2 * q)))
      return q;
  return -99;
}

/* Group check. Returns a bit set of failures: 1 bound, 2 q range, 4 flag,
 * 8 irc=0 record changed. reals: worst ratio, worst absolute error, q range
 * value. ints: bound applied, q checked, flag expected (0 no, 1 yes, 2 either). */
int tbr_irc_check_group(int small, const svBitVecVal *in_words, const svBitVecVal *out_words,
                        int flag, double *reals, int *ints)
{
  tbr_build b;
  tbr_grp in, out;
  float_white f;
  int fail = 0, q;
  double kappa, best = INFINITY, worst_abs = 0.0;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, in_words, &in);
  tbr_unpack_grp(&b, out_words, &out);
  memset(reals, 0, 3 * sizeof(double));
  memset(ints, 0, 3 * sizeof(int));

  if (!in.job.desc.irc) {
    if (memcmp(&in, &out, sizeof(in)) != 0)
      fail |= 8;
    if (flag)
      fail |= 4;
    return fail;
  }

  float_factor(&in, &f);
  if (f.largest == 0.0) {
    ints[2] = 1;
    if (!flag)
      fail |= 4;
    if (out.sigma2 != 0 || memcmp(out.h_re, in.h_re, sizeof(in.h_re)) ||
        memcmp(out.h_im, in.h_im, sizeof(in.h_im)))
      fail |= 8;
    return fail;
  }
  if (!f.positive || f.smallest_pivot < FLOOR_SURE * f.smallest_diag)
    ints[2] = 1;
  else if (f.smallest_pivot > FLOOR_CLEAR * f.smallest_diag)
    ints[2] = 0;
  else
    ints[2] = 2;
  if ((ints[2] == 1 && !flag) || (ints[2] == 0 && flag))
    fail |= 4;
  if (!f.positive || flag)
    return fail;

  /* q from sigma squared, or the best of the neighbours of the float choice
   * when sigma squared is 0 or saturated. The float choice can sit one below
   * the design's when the largest part is close to a power of two. */
  q = design_q(out.sigma2);
  if (q != -99) {
    double top = ldexp(f.inv_max, 15 + q);
    ints[1] = 1;
    reals[2] = top;
    if (top < 16384.0 - 16.0 || top > 32768.0 + 16.0)
      fail |= 2;
  }
  ints[0] = 1;
  int q_float = (int)floor(-log2(f.inv_max)) - 1;
  int q_low = q != -99 ? q : q_float - 1, q_high = q != -99 ? q : q_float + 2;
  for (int cand = q_low; cand <= q_high; cand++) {
    double w = 0.0, a = 0.0;
    kappa = ldexp(1.0, cand);
    for (int l = 0; l < TBR_MAX_LAYERS_ANY; l++) {
      double r = vector_ratio(&f, kappa, &in.h_re[0][l], &in.h_im[0][l], TBR_MAX_LAYERS_ANY,
                              &out.h_re[0][l], &out.h_im[0][l], &a);
      if (r > w)
        w = r;
    }
    if (w < best) {
      best = w;
      worst_abs = a;
    }
  }
  reals[0] = best;
  reals[1] = worst_abs;
  if (best > 1.0)
    fail |= 1;
  return fail;
}

/* RE check against the group's float whitening. An RE may leave before its
 * group record, so q is taken as the neighbour of the float choice that fits
 * best; the group check pins q itself. Returns 1 on a bound failure, 8 when a
 * record that must pass unchanged changed. */
int tbr_irc_check_re(int small, const svBitVecVal *grp_words, const svBitVecVal *in_words,
                     const svBitVecVal *out_words, double *reals)
{
  tbr_build b;
  tbr_grp g;
  tbr_re in, out;
  float_white f;
  double best = INFINITY, best_abs = 0.0;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, grp_words, &g);
  tbr_unpack_re(&b, in_words, &in);
  tbr_unpack_re(&b, out_words, &out);
  reals[0] = 0.0;
  reals[1] = 0.0;
  float_factor(&g, &f);
  if (in.pos.erased || !g.job.desc.irc || f.largest == 0.0)
    return memcmp(&in, &out, sizeof(in)) != 0 ? 8 : 0;
  /* A clamp of the whitened y or H may set the saturation flag, never clear it */
  if (out.pos.sat < in.pos.sat)
    return 8;
  out.pos.sat = in.pos.sat;
  if (memcmp(&in.job, &out.job, sizeof(in.job)) || memcmp(&in.pos, &out.pos, sizeof(in.pos)))
    return 8;
  if (!f.positive || f.smallest_pivot < FLOOR_CLEAR * f.smallest_diag)
    return 0;
  int q_float = (int)floor(-log2(f.inv_max)) - 1;
  for (int q = q_float - 1; q <= q_float + 2; q++) {
    double a = 0.0;
    double r = vector_ratio(&f, ldexp(1.0, q), in.y_re, in.y_im, 1, out.y_re, out.y_im, &a);
    if (r < best) {
      best = r;
      best_abs = a;
    }
  }
  reals[0] = best > 0.0 ? best : 1e-9;
  reals[1] = best_abs;
  return best > 1.0 ? 1 : 0;
}

/* MODEL: the reference model's tbr_irc functions for one group and one RE */
int tbr_irc_model_group(int small, const svBitVecVal *in_words, svBitVecVal *out_words)
{
  tbr_build b;
  tbr_grp in, out;
  tbr_irc_state st;
  int flag;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, in_words, &in);
  flag = tbr_irc_group(&b, &in, &out, &st);
  tbr_pack_grp(&b, &out, out_words);
  return flag;
}

void tbr_irc_model_re(int small, const svBitVecVal *grp_words, const svBitVecVal *in_words,
                      svBitVecVal *out_words)
{
  tbr_build b;
  tbr_grp g, og;
  tbr_re in, out;
  tbr_irc_state st;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, grp_words, &g);
  tbr_unpack_re(&b, in_words, &in);
  tbr_irc_group(&b, &g, &og, &st);
  tbr_irc_re(&st, &in, &out);
  tbr_pack_re(&b, &out, out_words);
}

/* REVIEW CASES
 * Covariances and samples of the whitening review, cases W2, W3, W4 and W6.
 * Group index 1 of W3 carries the clipping sample in its H column instead of
 * its RE. */
enum { CASE_W2 = 2, CASE_W3 = 3, CASE_W4 = 4, CASE_W6 = 6 };

static const int32_t w2_y_re[4] = {-2818, -6504, 11884, 15894};
static const int32_t w2_y_im[4] = {11790, -7820, -9727, 2763};

static void case_samples(int which, int index, int re_index, int32_t *y_re, int32_t *y_im)
{
  memset(y_re, 0, TBR_MAX_RX * sizeof(int32_t));
  memset(y_im, 0, TBR_MAX_RX * sizeof(int32_t));
  switch (which) {
  case CASE_W2:
    for (int i = 0; i < 4; i++) {
      y_re[i] = w2_y_re[i];
      y_im[i] = w2_y_im[i];
    }
    break;
  case CASE_W3:
    if (index == 0 && re_index == 0) {
      y_re[0] = -20000;
      y_re[1] = 20000;
    } else {
      y_re[0] = 100;
      y_re[1] = 120;
    }
    break;
  case CASE_W4:
    for (int i = 0; i < 4; i++) {
      y_re[i] = 1000 * (i + 1);
      y_im[i] = -700 * (i + 1);
    }
    break;
  default:
    y_re[0] = 500;
    y_re[1] = 1500;
    y_im[1] = -300;
    break;
  }
}

void tbr_irc_make_case(int small, int which, int index, int group_id, svBitVecVal *words)
{
  tbr_build b;
  tbr_grp g;
  int32_t y_re[TBR_MAX_RX], y_im[TBR_MAX_RX];

  tbr_build_init(&b, small);
  memset(&g, 0, sizeof(g));
  g.job.desc.layers = 1;
  g.job.desc.qam = 4;
  g.job.desc.group = 4;
  g.job.desc.irc = 1;
  g.group_id = group_id & 15;
  g.sigma2 = 12345;
  switch (which) {
  case CASE_W2: {
    static const uint32_t diag[4] = {44529954u, 35195812u, 29626153u, 67319951u};
    static const int32_t off_re[6] = {32206221, -22844753, -525101,
                                      -23826185, -23772991, 4800432};
    static const int32_t off_im[6] = {-14486859, 12058995, 18412053, 10940744, 7335388, 16061429};
    g.job.desc.rx = 4;
    memcpy(g.cov.diag, diag, sizeof(diag));
    memcpy(g.cov.off_re, off_re, sizeof(off_re));
    memcpy(g.cov.off_im, off_im, sizeof(off_im));
    break;
  }
  case CASE_W3:
    g.job.desc.rx = 2;
    g.cov.diag[0] = 1u << 20;
    g.cov.diag[1] = 1u << 20;
    g.cov.off_re[0] = 1038090;
    break;
  case CASE_W4:
    g.job.desc.rx = 4;
    for (int i = 0; i < 4; i++)
      g.cov.diag[i] = 1u << 28;
    g.cov.off_re[5] = (1 << 28) - 1000;
    break;
  default:
    g.job.desc.rx = 2;
    g.cov.diag[0] = 67288484u;
    g.cov.diag[1] = 6083988u;
    g.cov.off_re[0] = 20233092;
    break;
  }

  /* H column 0 repeats the RE's samples, so H meets the same case */
  case_samples(which, index, 0, y_re, y_im);
  if (which == CASE_W3) {
    y_re[0] = index == 1 ? -20000 : 1000;
    y_re[1] = index == 1 ? 20000 : 900;
  }
  for (int r = 0; r < TBR_MAX_RX; r++) {
    g.h_re[r][0] = y_re[r];
    g.h_im[r][0] = y_im[r];
  }
  tbr_pack_grp(&b, &g, words);
}

void tbr_irc_make_case_samples(int small, int which, int index, int re_index,
                               svBitVecVal *re_words)
{
  tbr_build b;
  tbr_re r;

  tbr_build_init(&b, small);
  tbr_unpack_re(&b, re_words, &r);
  case_samples(which, index, re_index, r.y_re, r.y_im);
  tbr_pack_re(&b, &r, re_words);
}

/* Pivot flag that the floor rule of the whitening note gives when it is
 * applied to the exact Cholesky pivots of the normalized covariance. */
int tbr_irc_exact_flag(int small, const svBitVecVal *grp_words)
{
  tbr_build b;
  tbr_grp g;
  float_white f;
  double complex c[4][4], l[4][4];

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, grp_words, &g);
  float_factor(&g, &f);
  if (f.largest == 0.0)
    return 1;
  int z = (int)floor(log2(f.largest));
  int t = (int)floor((z - 28) / 2.0);
  double scale = ldexp(1.0, -2 * t);
  double floor_level = fmax(floor(f.smallest_diag * scale / 1048576.0), 1.0);

  memset(l, 0, sizeof(l));
  for (int i = 0; i < f.R; i++) {
    c[i][i] = g.cov.diag[i];
    for (int j = i + 1; j < f.R; j++) {
      c[i][j] = g.cov.off_re[cov_index[i][j]] + I * (double)g.cov.off_im[cov_index[i][j]];
      c[j][i] = conj(c[i][j]);
    }
  }
  for (int j = 0; j < f.R; j++) {
    double complex s = c[j][j];
    for (int k = 0; k < j; k++)
      s -= l[j][k] * conj(l[j][k]);
    if (creal(s) * scale < floor_level)
      return 1;
    l[j][j] = sqrt(creal(s));
    for (int i = j + 1; i < f.R; i++) {
      double complex u = c[i][j];
      for (int k = 0; k < j; k++)
        u -= l[i][k] * conj(l[j][k]);
      l[i][j] = u / l[j][j];
    }
  }
  return 0;
}

/* 1 when float whitening with the model's q takes a part of the RE's samples,
 * or of a used H column of its group, beyond the s16 range. */
int tbr_irc_float_clips(int small, const svBitVecVal *grp_words, const svBitVecVal *re_words)
{
  tbr_build b;
  tbr_grp g, white;
  tbr_re r;
  tbr_irc_state st;
  float_white f;
  int q, clips = 0;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, grp_words, &g);
  tbr_unpack_re(&b, re_words, &r);
  float_factor(&g, &f);
  if (!g.job.desc.irc || !f.positive || r.pos.erased)
    return 0;
  tbr_irc_group(&b, &g, &white, &st);
  q = design_q(white.sigma2);
  if (q == -99)
    return 0;
  for (int v = -1; v < g.job.desc.layers; v++)
    for (int i = 0; i < f.R; i++) {
      double complex ref = 0.0;
      for (int j = 0; j <= i; j++) {
        double complex x = v < 0 ? r.y_re[j] + I * (double)r.y_im[j]
                                 : g.h_re[j][v] + I * (double)g.h_im[j][v];
        ref += ldexp(1.0, q) * f.inv[i][j] * x;
      }
      if (fabs(creal(ref)) > 32767.5 || fabs(cimag(ref)) > 32767.5)
        clips = 1;
    }
  return clips;
}
