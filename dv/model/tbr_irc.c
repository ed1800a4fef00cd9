#include <math.h>
#include <string.h>

#include "tbr_front.h"

#define A_LIMIT ((1LL << 30) - 1)

static int64_t sat16(int64_t v)
{
  return v < -32768 ? -32768 : v > 32767 ? 32767 : v;
}

static int64_t clamp_a(int64_t v)
{
  return v < -A_LIMIT ? -A_LIMIT : v > A_LIMIT ? A_LIMIT : v;
}

static int64_t rnd(int64_t v, int n)
{
  return (v + ((int64_t)1 << (n - 1))) >> n;
}

static int bitlen(uint64_t v)
{
  int n = 0;
  while (v) {
    v >>= 1;
    n++;
  }
  return n;
}

static int64_t magnitude(int64_t v)
{
  return v < 0 ? -v : v;
}

/* RECIPROCAL SQUARE ROOT */
static int64_t table_rsqrt(int i)
{
  return (int64_t)floor(524288.0 / sqrt((double)(2 * i + 1)) + 0.5);
}

int32_t tbr_irc_rsqrt(int32_t x)
{
  int64_t y0 = table_rsqrt(x >> 9);
  int64_t s = (y0 * y0) >> 16;
  int64_t u = ((int64_t)x * s) >> 14;
  int64_t v = 3 * 65536 - u;
  int64_t y1 = (y0 * v) >> 17;
  return (int32_t)(y1 > 65535 ? 65535 : y1);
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

/* p x - y, shifted and clamped per part */
static cplx scaled_update(int64_t p, cplx x, cplx y, int s)
{
  cplx r = {clamp_a((p * x.re - y.re) >> s), clamp_a((p * x.im - y.im) >> s)};
  return r;
}

/* Returns 1 when a part was clamped to s16 */
static int whiten(const tbr_irc_state *st, const int32_t *x_re, const int32_t *x_im, int stride,
                  int32_t *out_re, int32_t *out_im)
{
  int clamped = 0;
  int32_t in_re[TBR_MAX_RX], in_im[TBR_MAX_RX];
  for (int k = 0; k < st->rx; k++) {
    in_re[k] = x_re[k * stride];
    in_im[k] = x_im[k * stride];
  }
  for (int i = 0; i < st->rx; i++) {
    cplx sum = {0, 0};
    for (int k = 0; k <= i; k++) {
      cplx w = {st->w_re[i][k], st->w_im[i][k]};
      cplx x = {in_re[k], in_im[k]};
      cplx p = mul(w, x);
      sum.re += p.re;
      sum.im += p.im;
    }
    int64_t part_re = rnd(sum.re, 15), part_im = rnd(sum.im, 15);
    clamped |= part_re != sat16(part_re) || part_im != sat16(part_im);
    out_re[i * stride] = (int32_t)sat16(part_re);
    out_im[i * stride] = (int32_t)sat16(part_im);
  }
  return clamped;
}

/* Every layer column of H is whitened, but only a clamp in the job's own
 * layers marks the group's REs as saturated. */
static int whiten_channel(const tbr_irc_state *st, const tbr_grp *in, tbr_grp *out)
{
  int clamped = 0;
  for (int l = 0; l < TBR_MAX_LAYERS_ANY; l++) {
    int column = whiten(st, &in->h_re[0][l], &in->h_im[0][l], TBR_MAX_LAYERS_ANY,
                        &out->h_re[0][l], &out->h_im[0][l]);
    if (l < in->job.desc.layers)
      clamped |= column;
  }
  return clamped;
}

/* GROUP */
static const int cov_index[4][4] = {
  {-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};

static int64_t normalize(int64_t v, int t)
{
  return t >= 0 ? v >> (2 * t) : v * ((int64_t)1 << (-2 * t));
}

int tbr_irc_group(const tbr_build *b, const tbr_grp *in, tbr_grp *out, tbr_irc_state *st)
{
  (void)b;
  const tbr_desc *d = &in->job.desc;
  int R = d->rx < TBR_MAX_RX ? d->rx : TBR_MAX_RX;
  int pivot_flag = 0;

  *out = *in;
  memset(st, 0, sizeof(*st));
  st->rx = R;
  if (!d->irc)
    return 0;

  /* NORMALIZATION */
  uint32_t largest = 0;
  for (int i = 0; i < R; i++)
    if (in->cov.diag[i] > largest)
      largest = in->cov.diag[i];
  if (largest == 0) {
    out->sigma2 = 0;
    return 1;
  }
  st->active = 1;

  int z = bitlen(largest) - 1;
  int t = z >= 28 ? (z - 28) / 2 : -((29 - z) / 2);   /* floor((z - 28) / 2) */
  cplx a[TBR_MAX_RX][TBR_MAX_RX];   /* lower triangle */
  memset(a, 0, sizeof(a));
  int64_t noise = 0;
  for (int i = 0; i < R; i++) {
    a[i][i].re = normalize(in->cov.diag[i], t);
    if (i == 0 || a[i][i].re < noise)
      noise = a[i][i].re;
    for (int j = 0; j < i; j++) {
      int n = cov_index[j][i];
      a[i][j].re = clamp_a(normalize(in->cov.off_re[n], t));
      a[i][j].im = clamp_a(-normalize(in->cov.off_im[n], t));
    }
  }
  int64_t floor_level = noise >> 20 > 1 ? noise >> 20 : 1;

  cplx e[TBR_MAX_RX][TBR_MAX_RX];
  memset(e, 0, sizeof(e));
  for (int i = 0; i < R; i++)
    e[i][i].re = 1 << 20;

  /* ELIMINATION */
  int64_t pivot[TBR_MAX_RX];
  for (int j = 0; j < R; j++) {
    pivot[j] = a[j][j].re;
    if (pivot[j] < floor_level) {
      pivot[j] = floor_level;
      pivot_flag = 1;
    }
    if (j == R - 1)
      break;

    int s = bitlen((uint64_t)pivot[j]);
    cplx a_next[TBR_MAX_RX][TBR_MAX_RX], e_next[TBR_MAX_RX][TBR_MAX_RX];
    memcpy(a_next, a, sizeof(a));
    memcpy(e_next, e, sizeof(e));
    for (int i = j + 1; i < R; i++) {
      for (int k = j + 1; k <= i; k++)
        a_next[i][k] = scaled_update(pivot[j], a[i][k], mul_conj(a[i][j], a[k][j]), s);
      for (int k = 0; k <= j; k++)
        e_next[i][k] = scaled_update(pivot[j], e[i][k], mul(a[i][j], e[j][k]), s);
      cplx none = {0, 0};
      e_next[i][i] = scaled_update(pivot[j], e[i][i], none, s);
    }
    memcpy(a, a_next, sizeof(a));
    memcpy(e, e_next, sizeof(e));
  }

  /* WHITENING MATRIX */
  int exponent[TBR_MAX_RX], e_min = 0;
  int64_t row_scale[TBR_MAX_RX];
  for (int i = 0; i < R; i++) {
    uint64_t P = (uint64_t)pivot[i] * (uint64_t)e[i][i].re;
    exponent[i] = (bitlen(P) - 1) / 2;
    uint64_t m = 2 * exponent[i] >= 30 ? P >> (2 * exponent[i] - 30) : P << (30 - 2 * exponent[i]);
    row_scale[i] = tbr_irc_rsqrt((int32_t)(m >> 16));
    if (i == 0 || exponent[i] < e_min)
      e_min = exponent[i];
  }

  cplx v[TBR_MAX_RX][TBR_MAX_RX];
  uint64_t bits = 0;
  for (int i = 0; i < R; i++)
    for (int k = 0; k <= i; k++) {
      v[i][k].re = (e[i][k].re * row_scale[i]) >> (exponent[i] - e_min);
      v[i][k].im = (e[i][k].im * row_scale[i]) >> (exponent[i] - e_min);
      bits |= (uint64_t)magnitude(v[i][k].re) | (uint64_t)magnitude(v[i][k].im);
    }
  int width = bitlen(bits);
  int h = width - 15;
  for (int i = 0; i < R; i++)
    for (int k = 0; k <= i; k++) {
      st->w_re[i][k] = (int32_t)sat16(rnd(v[i][k].re, h));
      st->w_im[i][k] = (int32_t)sat16(rnd(v[i][k].im, h));
    }

  int q = t + 26 + e_min - width;
  out->sigma2 = q < 0 ? 0 : q >= 16 ? 0xFFFFFFFFu : (uint32_t)1 << (2 * q);

  st->h_clamped = whiten_channel(st, in, out);
  return pivot_flag;
}

void tbr_irc_re(const tbr_irc_state *st, const tbr_re *in, tbr_re *out)
{
  *out = *in;
  if (!st->active || in->pos.erased)
    return;
  if (whiten(st, in->y_re, in->y_im, 1, out->y_re, out->y_im) || st->h_clamped)
    out->pos.sat = 1;
}
