#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "tbr_front.h"

#define ROWS (TBR_MAX_RX + TBR_MAX_LAYERS_ANY)
#define MAX_COLS (TBR_MAX_LAYERS_ANY + TBR_MAX_RX)
#define ITERATIONS 14

static int64_t rnd(int64_t x, int n)
{
  return (x + ((int64_t)1 << (n - 1))) >> n;
}

/* micro-rotation term, rounded half up */
static int64_t rs(int64_t x, int i)
{
  return i ? rnd(x, i) : x;
}

static int64_t sat16(int64_t v)
{
  return v < -32768 ? -32768 : v > 32767 ? 32767 : v;
}

static int64_t clamp(int64_t v, int64_t low, int64_t high)
{
  return v < low ? low : v > high ? high : v;
}

/* PER-QAM CONSTANTS */
typedef struct {
  int64_t cm, mc, rth, lth;
} qam_row;

static qam_row qam_constants(int qam)
{
  static const qam_row rows[5] = {{46341, 2896, 68, 98},
                                  {20724, 1295, 30, 79},
                                  {10112, 632, 15, 63},
                                  {5026, 314, 7, 47},
                                  {2510, 157, 4, 31}};
  switch (qam) {
  case 2: return rows[0];
  case 4: return rows[1];
  case 6: return rows[2];
  case 8: return rows[3];
  default: return rows[4];
  }
}

static const int64_t gain_fix[4] = {17823, 19389, 21092, 22945};

static int64_t table_rsqrt(int i)
{
  return (int64_t)floor(16384.0 / sqrt((i + 0.5) / 256.0) + 0.5);
}

static int bit_length(uint64_t v)
{
  int n = 0;
  while (v) {
    v >>= 1;
    n++;
  }
  return n;
}

static int count_leading_zeros(uint32_t v)
{
  int z = 0;
  while (z < 32 && !(v & 0x80000000u)) {
    v <<= 1;
    z++;
  }
  return z;
}

/* MATRIX */
/* Entries are held at full width. The stage formats never overflow, so the
 * RTL gives the same bits, and an overflow there shows as a mismatch. */
typedef struct {
  int64_t re[MAX_COLS][ROWS];
  int64_t im[MAX_COLS][ROWS];
  int cols;
} matrix;

static void phase_level(matrix *a, int pivot, int live)
{
  for (int r = 0; r < live; r++) {
    int64_t x = a->re[pivot][r], y = a->im[pivot][r];
    if (x < 0)
      for (int c = 0; c < a->cols; c++) {
        int64_t re = a->re[c][r], im = a->im[c][r];
        a->re[c][r] = y >= 0 ? im : -im;
        a->im[c][r] = y >= 0 ? -re : re;
      }

    for (int i = 0; i < ITERATIONS; i++) {
      int64_t d = a->im[pivot][r] >= 0 ? 1 : -1;
      for (int c = 0; c < a->cols; c++) {
        int64_t re = a->re[c][r], im = a->im[c][r];
        a->re[c][r] = re + d * rs(im, i);
        a->im[c][r] = im - d * rs(re, i);
      }
    }
  }
}

/* Real level 1, 2 or 3 pairs row r with row r + span, span = 2^(level-1), for
 * r a multiple of 2 span. A pair is used when both rows are live. A live row
 * in no used pair sits the level out and takes the level's gain from four
 * shift-and-add factors instead. */
static void real_level(matrix *a, int pivot, int live, int level)
{
  static const int sit_out_shift[4] = {1, 4, 5, 9};
  const int span = 1 << (level - 1);
  int paired[ROWS] = {0};
  for (int ra = 0; ra + span < live; ra += 2 * span)
    paired[ra] = paired[ra + span] = 1;

  for (int i = 0; i < ITERATIONS; i++) {
    for (int ra = 0; ra + span < live; ra += 2 * span) {
      const int rb = ra + span;
      int64_t d = a->re[pivot][rb] >= 0 ? 1 : -1;
      for (int c = 0; c < a->cols; c++) {
        int64_t u = a->re[c][ra], w = a->re[c][rb];
        a->re[c][ra] = u + d * rs(w, i);
        a->re[c][rb] = w - d * rs(u, i);
        u = a->im[c][ra];
        w = a->im[c][rb];
        a->im[c][ra] = u + d * rs(w, i);
        a->im[c][rb] = w - d * rs(u, i);
      }
    }

    if (i >= 4)
      continue;
    for (int r = 0; r < live; r++) {
      if (paired[r])
        continue;
      for (int c = 0; c < a->cols; c++) {
        a->re[c][r] += rs(a->re[c][r], sit_out_shift[i]);
        a->im[c][r] += rs(a->im[c][r], sit_out_shift[i]);
      }
    }
  }
}

/* The shift brings every column's key to one scale, 2^-26 lattice units
 * squared, whatever its extra bits. */
static uint64_t column_key(const matrix *a, int c, int extra, int live)
{
  uint64_t key = 0;
  for (int r = 0; r < live; r++) {
    int64_t q_re = clamp(a->re[c][r] >> 9, -32767, 32767);
    int64_t q_im = clamp(a->im[c][r] >> 9, -32767, 32767);
    key += (uint64_t)(q_re * q_re + q_im * q_im);
  }
  return key << (2 * (10 - extra));
}

/* Eight times the bit length plus the three bits below the leading one */
static int64_t log_estimate(uint64_t v)
{
  if (v == 0)
    return 0;
  int b = bit_length(v);
  return 8 * b + (int64_t)(((v << 3) >> (b - 1)) & 7);
}

/* RANK FLAGS from the output R: a strict test against the noise, and a loose
 * test against the column's energy that counts only when two layers pass it */
static void rank_flags(tbr_qr_rec *out, int layers, const qam_row *q)
{
  int loose[TBR_MAX_LAYERS_ANY] = {0};
  int count = 0;
  for (int k = 0; k < layers; k++) {
    uint64_t a = (uint64_t)((int64_t)out->r_diag[k] * out->r_diag[k]);
    uint64_t n = a;
    for (int i = 0; i < k; i++)
      n += (uint64_t)((int64_t)out->r_off_re[i][k] * out->r_off_re[i][k] +
                      (int64_t)out->r_off_im[i][k] * out->r_off_im[i][k]);
    loose[k] = 2 * log_estimate(a) < log_estimate(n) + q->lth;
    count += loose[k];
  }
  for (int k = 0; k < layers; k++)
    out->rank[k] = out->r_diag[k] < q->rth || (loose[k] && count >= 2);
}

static int64_t fix(int64_t v, int k)
{
  return sat16(rnd(v * gain_fix[k], 14));
}

/* DECOMPOSITION */
void tbr_qr_group(const tbr_build *b, const tbr_grp *in, tbr_qr_rec *out)
{
  const tbr_desc *d = &in->job.desc;
  const int ML = b->max_layers, MR = TBR_MAX_RX;
  const int L = d->layers < ML ? d->layers : ML, X = d->rx < MR ? d->rx : MR;
  qam_row q = qam_constants(d->qam);

  memset(out, 0, sizeof(*out));
  out->job = in->job;
  out->group_id = in->group_id;

  /* NOISE LEVEL AND SCALE */
  uint32_t s2 = in->sigma2 < 16 ? 16 : in->sigma2;
  int e = count_leading_zeros(s2) >> 1;
  uint64_t m = (uint64_t)s2 << (2 * e);
  int64_t T = table_rsqrt((int)(m >> 24));
  int64_t S16 = rnd(q.cm * T, 16);

  /* EXTRA FRACTION BITS per data column */
  int extra[MAX_COLS] = {0};
  int ns = bit_length((uint64_t)S16);
  for (int l = 0; l < L; l++) {
    uint64_t magnitudes = 0;
    for (int r = 0; r < X; r++)
      magnitudes |= (uint64_t)llabs(in->h_re[r][l]) | (uint64_t)llabs(in->h_im[r][l]);
    int bits = 40 - bit_length(magnitudes) - ns - e;
    if (bits > 10)
      bits = 10;
    if (bits > 17 - e)
      bits = 17 - e;
    extra[l] = bits < 0 ? 0 : bits;
  }

  /* INITIAL MATRIX */
  matrix a;
  memset(&a, 0, sizeof(a));
  a.cols = ML + MR;
  const int64_t limit = ((int64_t)1 << 22) - 1;
  for (int l = 0; l < L; l++) {
    for (int r = 0; r < X; r++) {
      a.re[l][r] = clamp(rnd(in->h_re[r][l] * S16, 18 - e - extra[l]), -limit, limit);
      a.im[l][r] = clamp(rnd(in->h_im[r][l] * S16, 18 - e - extra[l]), -limit, limit);
    }
    a.re[l][MR + l] = q.mc << extra[l];
  }
  for (int r = 0; r < X; r++)
    a.re[ML + r][r] = T << 5;

  /* STEPS on the live rows only, NR - k of them in step k */
  int64_t sv_re[MAX_COLS][TBR_MAX_LAYERS_ANY], sv_im[MAX_COLS][TBR_MAX_LAYERS_ANY];
  int taken[TBR_MAX_LAYERS_ANY] = {0};
  for (int k = 0; k < ML; k++) {
    const int live = MR + ML - k;
    int pivot = -1;
    uint64_t best = 0;
    for (int c = 0; c < ML; c++) {
      if (taken[c])
        continue;
      uint64_t key = c >= L ? ((uint64_t)1 << 54) - 1 : column_key(&a, c, extra[c], live);
      if (pivot < 0 || key < best) {
        pivot = c;
        best = key;
      }
    }
    taken[pivot] = 1;
    out->perm[k] = pivot;

    phase_level(&a, pivot, live);
    for (int level = 1; level <= 3; level++)
      real_level(&a, pivot, live, level);

    for (int c = 0; c < a.cols; c++) {
      for (int r = 0; r < live; r++) {
        a.re[c][r] = rnd(a.re[c][r], 3);
        a.im[c][r] = rnd(a.im[c][r], 3);
      }
      int shift = c < ML ? 6 + extra[c] : 6;
      sv_re[c][k] = sat16(rnd(a.re[c][0], shift));
      sv_im[c][k] = sat16(rnd(a.im[c][0], shift));
      memmove(&a.re[c][0], &a.re[c][1], sizeof(int64_t) * (live - 1));
      memmove(&a.im[c][0], &a.im[c][1], sizeof(int64_t) * (live - 1));
      a.re[c][live - 1] = 0;
      a.im[c][live - 1] = 0;
    }
  }

  /* OUTPUT SCALING */
  for (int k = 0; k < L; k++) {
    out->r_diag[k] = (int32_t)fix(sv_re[out->perm[k]][k], k);
    for (int j = k + 1; j < L; j++) {
      out->r_off_re[k][j] = (int32_t)fix(sv_re[out->perm[j]][k], k);
      out->r_off_im[k][j] = (int32_t)fix(sv_im[out->perm[j]][k], k);
    }
    for (int r = 0; r < X; r++) {
      out->g_re[k][r] = (int32_t)fix(sv_re[ML + r][k], k);
      out->g_im[k][r] = (int32_t)fix(sv_im[ML + r][k], k);
    }
  }
  out->shift = e;
  rank_flags(out, L, &q);
}

/* ROTATION */
void tbr_rot_re(const tbr_build *b, const tbr_qr_rec *qr, const tbr_re *in, tbr_lat_re *out)
{
  memset(out, 0, sizeof(*out));
  out->job = in->job;
  out->pos = in->pos;
  if (in->pos.erased)
    return;

  const int e = qr->shift;
  for (int k = 0; k < b->max_layers; k++) {
    int64_t acc_re = 0, acc_im = 0;
    for (int r = 0; r < TBR_MAX_RX; r++) {
      acc_re += (int64_t)qr->g_re[k][r] * in->y_re[r] - (int64_t)qr->g_im[k][r] * in->y_im[r];
      acc_im += (int64_t)qr->g_re[k][r] * in->y_im[r] + (int64_t)qr->g_im[k][r] * in->y_re[r];
    }
    out->y_hat_re[k] = (int32_t)sat16(rnd(acc_re, 23 - e));
    out->y_hat_im[k] = (int32_t)sat16(rnd(acc_im, 23 - e));
  }

  memcpy(out->r_diag, qr->r_diag, sizeof(out->r_diag));
  memcpy(out->r_off_re, qr->r_off_re, sizeof(out->r_off_re));
  memcpy(out->r_off_im, qr->r_off_im, sizeof(out->r_off_im));
  memcpy(out->perm, qr->perm, sizeof(out->perm));
  memcpy(out->rank, qr->rank, sizeof(out->rank));
}
