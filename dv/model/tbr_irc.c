#include <math.h>
#include <string.h>

#include "tbr_front.h"

static int64_t sat16(int64_t v)
{
  return v < -32768 ? -32768 : v > 32767 ? 32767 : v;
}

static int floor_log2(uint64_t v)
{
  int e = -1;
  while (v) {
    v >>= 1;
    e++;
  }
  return e;
}

/* Arithmetic shift with floor, left for a negative count. */
static int64_t normalize(int64_t v, int sh)
{
  return sh >= 0 ? v >> sh : v * ((int64_t)1 << -sh);
}

/* SEED TABLES */
static int64_t table_recip(int i)
{
  int64_t d = 2 * i + 1;
  return ((1LL << 24) + d) / (2 * d);
}

static int64_t table_rsqrt(int i)
{
  return (int64_t)floor(524288.0 / sqrt((double)(2 * i + 1)) + 0.5);
}

int32_t tbr_irc_recip(int32_t x)
{
  int64_t y0 = table_recip(x >> 9);
  int64_t t = ((int64_t)x * y0) & 0xFFFFFFFFLL;
  int64_t e = ((1LL << 32) - t) >> 16;
  int64_t r = (y0 * e) >> 15;
  return (int32_t)(r > 65535 ? 65535 : r);
}

int32_t tbr_irc_rsqrt(int32_t p)
{
  int k = floor_log2((uint64_t)p) / 2 - 7;
  int64_t m = (int64_t)p >> (2 * k);
  int64_t y0 = table_rsqrt((int)(m >> 9));
  int64_t s = (y0 * y0) >> 16;
  int64_t t = (m * s) >> 14;
  int64_t e = 3 * 65536 - t;
  int64_t y1 = (y0 * e) >> 17;
  int64_t r = y1 >> (k - 1);
  return (int32_t)(r > 32767 ? 32767 : r);
}

/* COMPLEX HELPERS */
typedef struct {
  int64_t re, im;
} cplx;

static cplx mul(cplx a, cplx b)
{
  cplx p = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  return p;
}

static cplx mul_conj(cplx a, cplx b)
{
  cplx p = {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
  return p;
}

static void whiten(const tbr_irc_state *st, const int32_t *x_re, const int32_t *x_im, int stride,
                   int32_t *out_re, int32_t *out_im)
{
  int32_t in_re[TBR_MAX_RX], in_im[TBR_MAX_RX];
  for (int j = 0; j < st->rx; j++) {
    in_re[j] = x_re[j * stride];
    in_im[j] = x_im[j * stride];
  }
  for (int i = 0; i < st->rx; i++) {
    cplx sum = {0, 0};
    for (int j = 0; j <= i; j++) {
      cplx w = {st->w_re[i][j], st->w_im[i][j]};
      cplx x = {in_re[j], in_im[j]};
      cplx p = mul(w, x);
      sum.re += p.re;
      sum.im += p.im;
    }
    out_re[i * stride] = (int32_t)sat16((sum.re + 512) >> 10);
    out_im[i * stride] = (int32_t)sat16((sum.im + 512) >> 10);
  }
}

/* Every layer column of H, unused ones included */
static void whiten_channel(const tbr_irc_state *st, const tbr_grp *in, tbr_grp *out)
{
  for (int l = 0; l < TBR_MAX_LAYERS_ANY; l++)
    whiten(st, &in->h_re[0][l], &in->h_im[0][l], TBR_MAX_LAYERS_ANY, &out->h_re[0][l],
           &out->h_im[0][l]);
}

/* GROUP */
static const int64_t level_k[5] = {0, 0, 32768, 21846, 16384};
static const int cov_index[4][4] = {
  {-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};

int tbr_irc_group(const tbr_build *b, const tbr_grp *in, tbr_grp *out, tbr_irc_state *st)
{
  (void)b;
  const tbr_desc *d = &in->job.desc;
  int R = d->rx;
  int pivot_flag = 0;

  *out = *in;
  memset(st, 0, sizeof(*st));
  st->rx = R;
  st->active = d->irc;
  if (!d->irc)
    return 0;

  for (int i = 0; i < R; i++)
    st->w_re[i][i] = 1024;

  /* LEVEL AND NORMALIZATION */
  uint64_t S = 0;
  for (int i = 0; i < R; i++)
    S += in->cov.diag[i];
  if (S == 0) {
    out->sigma2 = 0;
    whiten_channel(st, in, out);
    return 1;
  }

  int sh = floor_log2(S) - 15;
  int64_t S_n = normalize((int64_t)S, sh);
  int64_t a[TBR_MAX_RX], b_re[6], b_im[6];
  for (int i = 0; i < R; i++)
    a[i] = normalize(in->cov.diag[i], sh);
  for (int i = 0; i < 6; i++) {
    b_re[i] = sat16(normalize(in->cov.off_re[i], sh));
    b_im[i] = sat16(normalize(in->cov.off_im[i], sh));
  }

  int64_t lam_n = (S_n * level_k[R]) >> 16;
  if (sh >= 0) {
    int64_t level = lam_n << sh;
    out->sigma2 = (uint32_t)(level > 0xFFFFFFFFLL ? 0xFFFFFFFFLL : level);
  } else {
    out->sigma2 = (uint32_t)(lam_n >> -sh);
  }

  /* UNIT-MEAN COVARIANCE, Q.14, c[i][j] for any i, j */
  int64_t q = tbr_irc_recip((int32_t)S_n);
  cplx c[TBR_MAX_RX][TBR_MAX_RX];
  memset(c, 0, sizeof(c));
  for (int i = 0; i < R; i++) {
    int64_t v = (R * a[i] * q) >> 17;
    c[i][i].re = v > 65535 ? 65535 : v;
  }
  for (int i = 0; i < R; i++)
    for (int j = i + 1; j < R; j++) {
      int n = cov_index[i][j];
      c[i][j].re = sat16((R * b_re[n] * q) >> 17);
      c[i][j].im = sat16((R * b_im[n] * q) >> 17);
      c[j][i].re = c[i][j].re;
      c[j][i].im = -c[i][j].im;
    }

  /* CHOLESKY */
  cplx l[TBR_MAX_RX][TBR_MAX_RX];
  int64_t r[TBR_MAX_RX];
  memset(l, 0, sizeof(l));
  for (int j = 0; j < R; j++) {
    int64_t sum = 0;
    for (int k = 0; k < j; k++)
      sum += l[j][k].re * l[j][k].re + l[j][k].im * l[j][k].im;
    int64_t P = (c[j][j].re << 14) - sum;
    if (P < (1 << 18)) {
      P = 1 << 18;
      pivot_flag = 1;
    }
    r[j] = tbr_irc_rsqrt((int32_t)P);

    for (int i = j + 1; i < R; i++) {
      cplx acc = {c[i][j].re * 16384, c[i][j].im * 16384};
      for (int k = 0; k < j; k++) {
        cplx p = mul_conj(l[i][k], l[j][k]);
        acc.re -= p.re;
        acc.im -= p.im;
      }
      int64_t a_re = sat16((acc.re + 8192) >> 14);
      int64_t a_im = sat16((acc.im + 8192) >> 14);
      l[i][j].re = sat16((a_re * r[j] + 512) >> 10);
      l[i][j].im = sat16((a_im * r[j] + 512) >> 10);
    }
  }

  /* WHITENING MATRIX */
  for (int j = 0; j < R; j++) {
    st->w_re[j][j] = (int32_t)r[j];
    st->w_im[j][j] = 0;
    for (int i = j + 1; i < R; i++) {
      cplx sum = {0, 0};
      for (int k = j; k < i; k++) {
        cplx w = {st->w_re[k][j], st->w_im[k][j]};
        cplx p = mul(l[i][k], w);
        sum.re += p.re;
        sum.im += p.im;
      }
      int64_t t_re = sat16((sum.re + 8192) >> 14);
      int64_t t_im = sat16((sum.im + 8192) >> 14);
      st->w_re[i][j] = (int32_t)sat16(-((r[i] * t_re + 512) >> 10));
      st->w_im[i][j] = (int32_t)sat16(-((r[i] * t_im + 512) >> 10));
    }
  }
  whiten_channel(st, in, out);
  return pivot_flag;
}

void tbr_irc_re(const tbr_irc_state *st, const tbr_re *in, tbr_re *out)
{
  *out = *in;
  if (!st->active || in->pos.erased)
    return;
  whiten(st, in->y_re, in->y_im, 1, out->y_re, out->y_im);
}
