#include <complex.h>
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tbr_front.h"
#include "tbr_model.h"
#include "tbr_pack.h"
#include "tbr_regs.h"

static int failures;
static int checks;

static void check(int ok, const char *format, ...)
{
  checks++;
  if (ok)
    return;
  failures++;
  va_list args;
  va_start(args, format);
  printf("FAIL ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
}

/* Seeded generator, so every run is the same */
static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint32_t rng(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int rng_range(int low, int high)
{
  return low + (int)(rng() % (uint32_t)(high - low + 1));
}

static double gauss(void)
{
  double u = (rng() + 1.0) / 4294967297.0, v = (rng() + 1.0) / 4294967297.0;
  return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

/* REGISTER HELPERS */
static uint32_t read_reg(tbr_model *m, uint32_t addr)
{
  uint32_t value = 0;
  int error = tbr_model_apb_read(m, addr, &value);
  check(!error, "read %03x gave PSLVERR", addr);
  tbr_model_clock(m);
  return value;
}

static void write_reg(tbr_model *m, uint32_t addr, uint32_t value)
{
  int error = tbr_model_apb_write(m, addr, value, 0xF);
  check(!error, "write %03x gave PSLVERR", addr);
  tbr_model_clock(m);
}

typedef struct {
  int symbol, first_sc, num_re, layers, rx, qam, group, list, cap, irc, llr_shift;
} desc;

static int push(tbr_model *m, int c, const desc *d)
{
  write_reg(m, TBR_DESC0(c), TBR_DESC0_VALUE(d->symbol, d->first_sc, d->num_re));
  write_reg(m, TBR_DESC1(c),
            TBR_DESC1_VALUE(d->layers, d->rx, d->qam, d->group, d->list, d->llr_shift, d->irc));
  write_reg(m, TBR_DESC2(c), TBR_DESC2_VALUE(d->cap));
  write_reg(m, TBR_PUSH(c), 0);
  return (int)read_reg(m, TBR_PUSH_STATUS(c));
}

/* REGISTERS */
static void test_registers(int small)
{
  tbr_model *m = tbr_model_new(small);
  uint32_t value;

  /* header against the register map */
  check(TBR_DESC0(1) == 0x140 && TBR_PUSH(0) == 0x10C && TBR_PUSH_STATUS(0) == 0x110 &&
            TBR_QUEUE(1) == 0x154 && TBR_CNT_REJECT(0) == 0x120 && TBR_CNT_CAP(1) == 0x170 &&
            TBR_IRQ_ENABLE == 0x014 && TBR_CNT_BLOCK == 0x018,
        "register header addresses");
  check(TBR_IRQ_BIT(1, TBR_IRQ_ABORT_DONE) == (1u << 14), "IRQ bit of carrier 1 cause 6");
  check(TBR_DESC1_VALUE(4, 4, 10, 16, 16, 7, 1) == 0xF1010A44u, "DESC1 field packing");

  check(read_reg(m, TBR_ID) == 0x54425231u, "ID");
  check(read_reg(m, TBR_BUILD) == (small ? 0x16218204u : 0x0A42A410u), "BUILD small=%d", small);

  /* unmapped addresses */
  const uint32_t unmapped[] = {0x00C, 0x01C, 0x002, 0x105, 0x118, 0x134, 0x180, 0xFFC};
  for (size_t i = 0; i < sizeof(unmapped) / sizeof(unmapped[0]); i++) {
    value = 0x1234;
    check(tbr_model_apb_read(m, unmapped[i], &value) == 1 && value == 0, "read %03x unmapped",
          unmapped[i]);
    check(tbr_model_apb_write(m, unmapped[i], 0xFFFFFFFFu, 0xF) == 1, "write %03x unmapped",
          unmapped[i]);
  }
  check(tbr_model_apb_read(m, 0x140, &value) == small, "carrier 1 block mapped only in large");

  /* strobes and reserved bits */
  tbr_model_apb_write(m, TBR_DESC1(0), 0xFFFFFFFFu, 0x1);
  check(read_reg(m, TBR_DESC1(0)) == 0x77u, "DESC1 byte 0 only");
  tbr_model_apb_write(m, TBR_DESC1(0), 0xFFFFFFFFu, 0xF);
  check(read_reg(m, TBR_DESC1(0)) == 0xF1F1FF77u, "DESC1 reserved bits");
  write_reg(m, TBR_DESC0(0), 0xFFFFFFFFu);
  check(read_reg(m, TBR_DESC0(0)) == 0x0FFFFFFFu, "DESC0 reserved bits");
  write_reg(m, TBR_DESC2(0), 0xFFFFFFFFu);
  check(read_reg(m, TBR_DESC2(0)) == 0x7Fu, "DESC2 reserved bits");
  write_reg(m, TBR_IRQ_ENABLE, 0xFFFFFFFFu);
  check(read_reg(m, TBR_IRQ_ENABLE) == (small ? 0x1007Fu : 0x17F7Fu), "IRQ_ENABLE fields");
  write_reg(m, TBR_ID, 0);
  check(read_reg(m, TBR_ID) == 0x54425231u, "ID ignores writes");

  /* reject rules in order */
  desc good = {3, 100, 96, small ? 2 : 4, 4, small ? 8 : 10, 4, small ? 8 : 16, 40, 1, 2};
  struct {
    int code;
    desc d;
  } cases[16];
  int n = 0;
  desc d;
#define CASE(expected, field, value) \
  d = good; \
  d.field = value; \
  cases[n].code = expected; \
  cases[n++].d = d;
  CASE(TBR_REJ_SYMBOL, symbol, 14)
  CASE(TBR_REJ_NUM_RE, num_re, 0)
  CASE(TBR_REJ_SC_RANGE, first_sc, 3276 - 95)
  CASE(TBR_REJ_LAYERS, layers, small ? 3 : 5)
  CASE(TBR_REJ_RX, rx, 1)
  CASE(TBR_REJ_RX, rx, 5)
  CASE(TBR_REJ_QAM, qam, 3)
  CASE(TBR_REJ_QAM, qam, small ? 10 : 12)
  CASE(TBR_REJ_GROUP, group, 17)
  CASE(TBR_REJ_GROUP_DIV, group, 5)
  CASE(TBR_REJ_LIST, list, small ? 9 : 17)
  CASE(TBR_REJ_CAP, cap, 65)
  CASE(TBR_REJ_CAP, cap, 0)
#undef CASE
  d = good;
  d.symbol = 14;
  d.num_re = 0;
  cases[n].code = TBR_REJ_SYMBOL;
  cases[n++].d = d;
  d = good;
  d.layers = 3;
  d.rx = 2;
  cases[n].code = small ? TBR_REJ_LAYERS : TBR_REJ_LAYERS_RX;
  cases[n++].d = d;
  for (int i = 0; i < n; i++)
    check(push(m, 0, &cases[i].d) == cases[i].code, "reject case %d code %d", i, cases[i].code);
  check(read_reg(m, TBR_CNT_REJECT(0)) == (uint32_t)n, "CNT_REJECT counts %d", n);
  check(read_reg(m, TBR_IRQ_STATUS) & TBR_IRQ_BIT(0, TBR_IRQ_REJECT), "reject cause");
  check(read_reg(m, TBR_QUEUE(0)) == 0, "nothing queued");

  /* queue full */
  for (int i = 0; i < 8; i++)
    check(push(m, 0, &good) == 0, "push %d queued", i);
  check(read_reg(m, TBR_QUEUE(0)) == 8, "QUEUE reads 8");
  check(push(m, 0, &good) == TBR_REJ_QUEUE_FULL, "ninth push rejected");
  d = good;
  d.cap = 99;
  check(push(m, 0, &d) == TBR_REJ_CAP, "field rules come before the full rule");

  /* any strobe clears a whole counter, and no strobe changes nothing */
  for (int i = 0; i < 300; i++)
    push(m, 0, &d);
  value = read_reg(m, TBR_CNT_REJECT(0));
  check(value == (uint32_t)n + 302, "CNT_REJECT counts past one byte (%u)", value);
  check(tbr_model_apb_write(m, TBR_CNT_REJECT(0), 0xFFFFFFFFu, 0) == 0, "no-strobe write mapped");
  check(read_reg(m, TBR_CNT_REJECT(0)) == value, "CNT_REJECT kept by a write with no strobe");
  tbr_model_apb_write(m, TBR_CNT_REJECT(0), 0, 0x8);
  check(read_reg(m, TBR_CNT_REJECT(0)) == 0, "CNT_REJECT cleared whole by a byte 3 strobe");
  check(tbr_model_apb_write(m, 0x134, 0, 0) == 1, "no-strobe write unmapped");
  tbr_model_apb_write(m, TBR_PUSH(0), 0xFFFFFFFFu, 0);
  check(read_reg(m, TBR_PUSH_STATUS(0)) == TBR_REJ_CAP && read_reg(m, TBR_CNT_REJECT(0)) == 0,
        "PUSH with no strobe does not push");
  tbr_model_apb_write(m, TBR_PUSH(0), 0, 0x4);
  check(read_reg(m, TBR_CNT_REJECT(0)) == 1, "PUSH with one strobe pushes");

  /* clear and interrupt */
  push(m, 0, &d);
  write_reg(m, TBR_CNT_REJECT(0), 0);
  check(read_reg(m, TBR_CNT_REJECT(0)) == 0, "CNT_REJECT cleared");
  write_reg(m, TBR_IRQ_ENABLE, 0);
  check(!tbr_model_irq(m), "no o_irq with causes disabled");
  write_reg(m, TBR_IRQ_ENABLE, TBR_IRQ_BIT(0, TBR_IRQ_REJECT));
  check(tbr_model_irq(m), "o_irq with an enabled cause");
  tbr_model_apb_write(m, TBR_IRQ_STATUS, 0xFFFFFFFFu, 0x2);
  check(read_reg(m, TBR_IRQ_STATUS) & 1u, "W1C needs the strobe of the byte");
  write_reg(m, TBR_IRQ_STATUS, 0xFFFFFFFFu);
  check(read_reg(m, TBR_IRQ_STATUS) == 0 && !tbr_model_irq(m), "W1C clears");

  /* ABORT bits of no built carrier and writes with no strobe abort nothing */
  tbr_model_apb_write(m, TBR_ABORT, 0xFFFFFFFFu, 0);
  tbr_model_apb_write(m, TBR_ABORT, small ? 0xFFFFFFFEu : 0xFFFFFFFCu, 0xF);
  check(read_reg(m, TBR_QUEUE(0)) == 8 && read_reg(m, TBR_IRQ_STATUS) == 0,
        "ABORT bits outside the built carriers ignored");

  /* abort empties the queue and sets cause 6 */
  write_reg(m, TBR_ABORT, 1);
  check(read_reg(m, TBR_QUEUE(0)) == 0, "abort empties the queue");
  check(read_reg(m, TBR_IRQ_STATUS) & TBR_IRQ_BIT(0, TBR_IRQ_ABORT_DONE), "abort done cause");

  tbr_model_reset(m);
  check(read_reg(m, TBR_DESC2(0)) == 0 && read_reg(m, TBR_IRQ_STATUS) == 0, "reset clears");
  tbr_model_free(m);
}

/* PACKING */
static void fill_random(void *p, size_t size)
{
  uint8_t *bytes = p;
  for (size_t i = 0; i < size; i++)
    bytes[i] = (uint8_t)rng();
}

/* Pack a random record, unpack, pack again: both vectors must match, and
 * every bit above the width must stay clear. */
static void round_trip(const tbr_build *b, enum tbr_record record, const char *name)
{
  union {
    tbr_grp grp; tbr_re re; tbr_qr_rec qr; tbr_lat_re lat;
    tbr_tag tag; tbr_search_job search; tbr_result result; tbr_llr_rec llr;
  } first, second;
  uint32_t words_a[160], words_b[160], random[160];
  int width = tbr_pack_width(b, record);
  int nwords = (width + 31) / 32;

  for (int trial = 0; trial < 20; trial++) {
    fill_random(random, sizeof(random));
    random[nwords - 1] &= width % 32 ? (1u << (width % 32)) - 1u : 0xFFFFFFFFu;
    fill_random(&first, sizeof(first));

    switch (record) {
    case TBR_REC_GRP:
      tbr_unpack_grp(b, random, &first.grp); tbr_pack_grp(b, &first.grp, words_a);
      tbr_unpack_grp(b, words_a, &second.grp); tbr_pack_grp(b, &second.grp, words_b);
      break;
    case TBR_REC_RE:
      tbr_unpack_re(b, random, &first.re); tbr_pack_re(b, &first.re, words_a);
      tbr_unpack_re(b, words_a, &second.re); tbr_pack_re(b, &second.re, words_b);
      break;
    case TBR_REC_QR:
      tbr_unpack_qr(b, random, &first.qr); tbr_pack_qr(b, &first.qr, words_a);
      tbr_unpack_qr(b, words_a, &second.qr); tbr_pack_qr(b, &second.qr, words_b);
      break;
    case TBR_REC_LAT:
      tbr_unpack_lat(b, random, &first.lat); tbr_pack_lat(b, &first.lat, words_a);
      tbr_unpack_lat(b, words_a, &second.lat); tbr_pack_lat(b, &second.lat, words_b);
      break;
    case TBR_REC_TAG:
      tbr_unpack_tag(b, random, &first.tag); tbr_pack_tag(b, &first.tag, words_a);
      tbr_unpack_tag(b, words_a, &second.tag); tbr_pack_tag(b, &second.tag, words_b);
      break;
    case TBR_REC_SEARCH:
      tbr_unpack_search(b, random, &first.search); tbr_pack_search(b, &first.search, words_a);
      tbr_unpack_search(b, words_a, &second.search); tbr_pack_search(b, &second.search, words_b);
      break;
    case TBR_REC_RESULT:
      tbr_unpack_result(b, random, &first.result); tbr_pack_result(b, &first.result, words_a);
      tbr_unpack_result(b, words_a, &second.result); tbr_pack_result(b, &second.result, words_b);
      break;
    case TBR_REC_LLR:
      tbr_unpack_llr(b, random, &first.llr); tbr_pack_llr(b, &first.llr, words_a);
      tbr_unpack_llr(b, words_a, &second.llr); tbr_pack_llr(b, &second.llr, words_b);
      break;
    }
    check(memcmp(random, words_a, sizeof(uint32_t) * (size_t)nwords) == 0 &&
              memcmp(words_a, words_b, sizeof(uint32_t) * (size_t)nwords) == 0,
          "%s round trip, small=%d trial %d", name, b->small, trial);
  }
}

/* Widths worked out by hand from tbr_pkg for each build. */
static void test_pack(int small)
{
  tbr_build b;
  tbr_build_init(&b, small);

  const int job = 61, pos = 20;
  const int tag = small ? 48 : 56;
  const int lattice = small ? 32 + 128 : 64 + 512;
  const int perm_rank = small ? 4 : 12;
  const int leaf = small ? 4 * 5 + 57 : 8 * 6 + 57;
  struct {
    enum tbr_record record;
    const char *name;
    int width;
  } widths[] = {
    {TBR_REC_GRP, "grp_rec_t", job + 4 + 4 * b.max_layers * 32 + 4 * 32 + 6 * 64 + 32},
    {TBR_REC_RE, "re_rec_t", job + pos + 4 * 32},
    {TBR_REC_QR, "qr_rec_t", job + 4 + lattice + b.max_layers * 4 * 32 + 4 + perm_rank},
    {TBR_REC_LAT, "lat_rec_t", job + pos + b.max_layers * 32 + lattice + perm_rank},
    {TBR_REC_TAG, "re_tag_t", tag},
    {TBR_REC_SEARCH, "search_t", tag + 7 + b.max_layers * 32 + lattice},
    {TBR_REC_RESULT, "result_t", tag + (small ? 4 : 5) + b.leaf_max * leaf + 1 + 7 + 7},
    {TBR_REC_LLR, "llr_rec_t", tag + 1 + (small ? 5 : 6) + (small ? 16 : 40) * 8},
  };
  for (size_t i = 0; i < sizeof(widths) / sizeof(widths[0]); i++) {
    int got = tbr_pack_width(&b, widths[i].record);
    check(got == widths[i].width, "%s width %d, expected %d (small=%d)", widths[i].name, got,
          widths[i].width, small);
    round_trip(&b, widths[i].record, widths[i].name);
  }

  /* first field most significant: carrier is the top bit of re_tag_t */
  tbr_tag t;
  uint32_t words[4];
  memset(&t, 0, sizeof(t));
  t.carrier = 1;
  t.llr_shift = 5;
  tbr_pack_tag(&b, &t, words);
  check(((words[(tag - 1) / 32] >> ((tag - 1) % 32)) & 1) && (words[0] & 7) == 5,
        "re_tag_t field order (small=%d)", small);

  /* the group shift sits right above perm and rank in qr_rec_t */
  tbr_qr_rec q;
  uint32_t qr_words[160];
  int qr_width = tbr_pack_width(&b, TBR_REC_QR), others = 0;
  memset(&q, 0, sizeof(q));
  q.shift = 9;
  tbr_pack_qr(&b, &q, qr_words);
  for (int i = 0; i < (qr_width + 31) / 32; i++)
    for (int bit = 0; bit < 32; bit++)
      if (i * 32 + bit < perm_rank || i * 32 + bit >= perm_rank + 4)
        others += qr_words[i] >> bit & 1;
  int field = 0;
  for (int bit = 3; bit >= 0; bit--)
    field = field << 1 | (int)(qr_words[(perm_rank + bit) / 32] >> ((perm_rank + bit) % 32) & 1);
  check(field == 9 && others == 0,
        "qr_rec_t shift field at bit %d, read %d, %d stray bits (small=%d)", perm_rank, field,
        others, small);
}

/* FLOATING-POINT REFERENCES */
static const double cm_of_qam[11] = {0, 0, 46341, 0, 20724, 0, 10112, 0, 5026, 0, 2510};

/* Gram-Schmidt on [H c_M / sigma; c_M I] in the model's column order */
static void float_qr(const tbr_grp *g, const int *perm, double sigma, double c_m, int L, int X,
                     double complex r[4][4], double complex q[8][4])
{
  double complex a[8][4];
  memset(a, 0, sizeof(a));
  for (int k = 0; k < L; k++) {
    int l = perm[k];
    for (int row = 0; row < X; row++)
      a[row][k] = (g->h_re[row][l] + I * g->h_im[row][l]) * c_m / sigma;
    a[4 + l][k] = c_m;
  }
  memset(r, 0, sizeof(double complex) * 16);
  for (int k = 0; k < L; k++) {
    double complex v[8];
    for (int row = 0; row < 8; row++)
      v[row] = a[row][k];
    for (int j = 0; j < k; j++) {
      double complex dot = 0;
      for (int row = 0; row < 8; row++)
        dot += conj(q[row][j]) * a[row][k];
      r[j][k] = dot;
      for (int row = 0; row < 8; row++)
        v[row] -= dot * q[row][j];
    }
    double norm = 0;
    for (int row = 0; row < 8; row++)
      norm += creal(v[row] * conj(v[row]));
    r[k][k] = sqrt(norm);
    for (int row = 0; row < 8; row++)
      q[row][k] = v[row] / sqrt(norm);
  }
}

static void test_qr(int small)
{
  tbr_build b;
  tbr_build_init(&b, small);
  const int qams[5] = {2, 4, 6, 8, 10};
  double worst_r = 0, worst_g = 0, worst_y = 0;
  int sorted_ok = 1, checked = 0, lsb_match = 0;

  for (int trial = 0; trial < 400; trial++) {
    tbr_grp g;
    tbr_qr_rec out;
    memset(&g, 0, sizeof(g));
    g.job.desc.layers = rng_range(1, b.max_layers);
    g.job.desc.rx = rng_range(g.job.desc.layers < 2 ? 2 : g.job.desc.layers, 4);
    g.job.desc.qam = qams[rng_range(0, small ? 3 : 4)];
    int L = g.job.desc.layers, X = g.job.desc.rx;
    double amplitude = 200.0 + rng() % 6000;
    for (int r = 0; r < X; r++)
      for (int l = 0; l < L; l++) {
        g.h_re[r][l] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
        g.h_im[r][l] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
      }
    double snr_db = rng_range(0, 45);
    g.sigma2 = (uint32_t)fmax(16.0, amplitude * amplitude * pow(10.0, -snr_db / 10.0));
    tbr_qr_group(&b, &g, &out);

    /* the model's own scale, so the test measures the decomposition */
    uint32_t s2 = g.sigma2;
    int z = 0;
    while (!(s2 << z & 0x80000000u))
      z++;
    int e = z >> 1;
    double t = floor(16384.0 / sqrt((double)(((uint64_t)s2 << 2 * e) >> 24) + 0.5) * 16.0 + 0.5);
    double sigma = pow(2.0, 30 - e) / t;
    double c_m = cm_of_qam[g.job.desc.qam] / 65536.0;
    check(out.shift == e, "group shift %d, expected %d, trial %d", out.shift, e, trial);
    int lsbs = (out.g_re[0][0] & 1) | (out.g_im[0][0] & 1) << 1 | (out.g_re[0][1] & 1) << 2 |
               (out.g_im[0][1] & 1) << 3;
    lsb_match += lsbs == e;

    double complex r[4][4], q[8][4];
    float_qr(&g, out.perm, sigma, c_m, L, X, r, q);

    /* the pivot must have the smallest remaining norm, within rounding */
    for (int k = 0; k < L && sorted_ok; k++) {
      double chosen = creal(r[k][k]) * creal(r[k][k]);
      for (int j = k + 1; j < L; j++) {
        double rest = creal(r[j][j]) * creal(r[j][j]);
        for (int i = k; i < j; i++)
          rest += creal(r[i][j] * conj(r[i][j]));
        /* keys are formed from Q9.6 entries */
        if (sqrt(chosen) > sqrt(rest) * 1.02 + 0.02) {
          sorted_ok = 0;
          printf("unsorted pivot, trial %d step %d: %g over %g\n", trial, k, chosen, rest);
        }
      }
    }

    /* Directions come from the pivot's own bits, so Q is only checked where
     * every pivot is at least 1 lattice unit. */
    int precise = 1;
    for (int k = 0; k < L; k++)
      precise &= creal(r[k][k]) >= 1.0;
    checked += precise;

    for (int k = 0; k < L; k++) {
      double scale = 64.0;
      double err = fabs(out.r_diag[k] - creal(r[k][k]) * scale);
      double allowed = 3.0 + 0.004 * creal(r[k][k]) * scale;
      if (creal(r[k][k]) * scale < 32000)
        worst_r = fmax(worst_r, err / allowed);
      for (int j = k + 1; j < L; j++) {
        double err_re = fabs(out.r_off_re[k][j] - creal(r[k][j]) * scale);
        double err_im = fabs(out.r_off_im[k][j] - cimag(r[k][j]) * scale);
        if (fabs(creal(r[k][j]) * scale) < 32000 && fabs(cimag(r[k][j]) * scale) < 32000)
          worst_r = fmax(worst_r, fmax(err_re, err_im) / allowed);
      }
      double row_norm = 0;
      for (int x = 0; x < X; x++)
        row_norm += creal(q[x][k] * conj(q[x][k]));
      double g_scale = pow(2.0, 29 - e) / sigma;
      for (int x = 0; x < X; x++) {
        double complex want = conj(q[x][k]) * g_scale;
        double err_re = fabs(out.g_re[k][x] - creal(want));
        double err_im = fabs(out.g_im[k][x] - cimag(want));
        double allowed_g = 4.0 + 0.004 * sqrt(row_norm) * g_scale;
        if (precise)
          worst_g = fmax(worst_g, fmax(err_re, err_im) / allowed_g);
      }
    }

    /* rotation of one received vector against Q1^H y / sigma */
    tbr_re re;
    tbr_lat_re lat;
    memset(&re, 0, sizeof(re));
    for (int x = 0; x < X; x++) {
      re.y_re[x] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
      re.y_im[x] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
    }
    tbr_rot_re(&b, &out, &re, &lat);
    for (int k = 0; k < L; k++) {
      double complex want = 0;
      double norm = 0;
      for (int x = 0; x < X; x++) {
        want += conj(q[x][k]) * (re.y_re[x] + I * re.y_im[x]) / sigma * 64.0;
        norm += creal((re.y_re[x] + I * re.y_im[x]) * conj(re.y_re[x] + I * re.y_im[x]));
      }
      if (fabs(creal(want)) > 32000 || fabs(cimag(want)) > 32000 || !precise)
        continue;
      double allowed = 3.0 + 0.004 * sqrt(norm) / sigma * 64.0;
      worst_y = fmax(worst_y, fmax(fabs(lat.y_hat_re[k] - creal(want)),
                                   fabs(lat.y_hat_im[k] - cimag(want))) / allowed);
    }
    for (int k = L; k < b.max_layers; k++)
      check(lat.y_hat_re[k] == 0 && lat.y_hat_im[k] == 0 && out.r_diag[k] == 0 &&
                out.rank[k] == 0 && out.perm[k] == k,
            "unused position %d zero, trial %d", k, trial);
  }
  printf("qr small=%d: worst error over tolerance R %.2f, G %.2f, y-hat %.2f (%d precise groups)\n",
         small, worst_r, worst_g, worst_y, checked);
  check(checked >= 100, "enough precise groups (small=%d)", small);
  /* whole mantissas match the bits of e by chance only, about 1 in 16 */
  check(lsb_match < 100, "G LSBs equal to the shift in %d of 400 groups (small=%d)", lsb_match,
        small);
  check(sorted_ok, "sorted pivot order (small=%d)", small);
  check(worst_r <= 1.0, "R within 3 LSB + 0.4%% of float (small=%d)", small);
  check(worst_g <= 1.0, "G within 4 LSB + 0.4%% of the row norm (small=%d)", small);
  check(worst_y <= 1.0, "y-hat within 3 LSB + 0.4%% of the input norm (small=%d)", small);
}

/* ROTATION of hand-made records, worked out from the rotation formula. Most
 * mantissas are odd, so taking e from mantissa bits, or clearing any of them,
 * changes the result. */
static void test_rotation(int small)
{
  tbr_build b;
  tbr_build_init(&b, small);
  static const struct {
    int k, r, shift;
    int32_t g_re, g_im, y_re, y_im;
    int32_t want_re, want_im;
  } cases[] = {
    {0, 0, 13, 3, 0, 1024, 0, 3, 0},                     /* 3072 / 2^10 */
    {0, 1, 13, 3, 5, 1000, -700, 6, 3},                  /* 6500 and 2900 over 2^10 */
    {0, 0, 13, -1, 1, 512, 0, 0, 1},                     /* -512 rounds up to 0, 512 to 1 */
    {0, 0, 13, -1, 1, 513, 0, -1, 1},                    /* -513 and 513 */
    {0, 1, 13, 16383, -16381, 32767, 32767, 32767, 64},  /* real part saturates */
    {1, 1, 0, 16383, 1, 32767, 0, 64, 0},                /* 536821761 / 2^23 */
    {1, 0, 7, -9000, 7000, -32768, 32767, 1000, -8000},  /* over 2^16 */
    {0, 0, 1, 16383, 16383, -32768, -32768, 0, -256},    /* over 2^22 */
  };
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    if (cases[i].k >= b.max_layers)
      continue;
    tbr_qr_rec qr;
    tbr_re re;
    tbr_lat_re lat;
    memset(&qr, 0, sizeof(qr));
    memset(&re, 0, sizeof(re));
    qr.shift = cases[i].shift;
    qr.g_re[cases[i].k][cases[i].r] = cases[i].g_re;
    qr.g_im[cases[i].k][cases[i].r] = cases[i].g_im;
    re.y_re[cases[i].r] = cases[i].y_re;
    re.y_im[cases[i].r] = cases[i].y_im;
    tbr_rot_re(&b, &qr, &re, &lat);
    int others = 0;
    for (int k = 0; k < b.max_layers; k++)
      if (k != cases[i].k)
        others += lat.y_hat_re[k] != 0 || lat.y_hat_im[k] != 0;
    check(lat.y_hat_re[cases[i].k] == cases[i].want_re &&
              lat.y_hat_im[cases[i].k] == cases[i].want_im && !others,
          "rotation case %d: y-hat (%d, %d), expected (%d, %d) (small=%d)", (int)i,
          lat.y_hat_re[cases[i].k], lat.y_hat_im[cases[i].k], cases[i].want_re,
          cases[i].want_im, small);
  }

  /* two antennas summed before the rounding */
  tbr_qr_rec qr;
  tbr_re re;
  tbr_lat_re lat;
  memset(&qr, 0, sizeof(qr));
  memset(&re, 0, sizeof(re));
  qr.shift = 12;
  qr.g_re[0][0] = 1;
  qr.g_re[0][3] = 1;
  re.y_re[0] = 1023;
  re.y_re[3] = 1;
  tbr_rot_re(&b, &qr, &re, &lat);
  check(lat.y_hat_re[0] == 1, "rotation sums before rounding, y-hat %d (small=%d)", lat.y_hat_re[0],
        small);
}

/* Rank flag: a repeated column makes the second layer rank deficient. */
static void test_rank(void)
{
  tbr_build b;
  tbr_build_init(&b, 0);
  tbr_grp g;
  tbr_qr_rec out;
  memset(&g, 0, sizeof(g));
  g.job.desc.layers = 2;
  g.job.desc.rx = 2;
  g.job.desc.qam = 4;
  g.sigma2 = 0;
  for (int r = 0; r < 2; r++)
    g.h_re[r][0] = g.h_re[r][1] = 3000 + 1000 * r;
  tbr_qr_group(&b, &g, &out);
  check(out.rank[0] == 0 && out.rank[1] == 1, "rank flags %d %d for a repeated column", out.rank[0],
        out.rank[1]);
}

/* Rank rule against its floating-point meaning: a diagonal below 1.5 sigma, or
 * two diagonals whose fourth power is below 2^(1/4) sigma^2 times their column
 * energy. Positions within a factor of 4 of either threshold are not judged,
 * because the rule compares log estimates of rounded R. */
static void test_rank_rule(void)
{
  tbr_build b;
  tbr_build_init(&b, 0);
  int judged = 0, wrong = 0, rank2_flagged = 0, iid_flagged = 0;
  const int trials = 400;

  for (int trial = 0; trial < 2 * trials; trial++) {
    int rank2 = trial < trials;
    tbr_grp g;
    tbr_qr_rec out;
    memset(&g, 0, sizeof(g));
    g.job.desc.layers = 4;
    g.job.desc.rx = 4;
    g.job.desc.qam = 4;
    double amplitude = 1500.0;
    double complex h[4][4], w[2][2];
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++)
        w[i][j] = gauss() + I * gauss();
    for (int r = 0; r < 4; r++) {
      for (int l = 0; l < 4; l++)
        h[r][l] = (gauss() + I * gauss()) * amplitude;
      if (rank2)
        for (int l = 2; l < 4; l++)
          h[r][l] = w[l - 2][0] * h[r][0] + w[l - 2][1] * h[r][1];
      for (int l = 0; l < 4; l++) {
        g.h_re[r][l] = (int32_t)fmax(-32768, fmin(32767, round(creal(h[r][l]))));
        g.h_im[r][l] = (int32_t)fmax(-32768, fmin(32767, round(cimag(h[r][l]))));
      }
    }
    g.sigma2 = (uint32_t)(2.0 * amplitude * amplitude * 0.01);
    tbr_qr_group(&b, &g, &out);

    int flags = 0;
    for (int k = 0; k < 4; k++)
      flags += out.rank[k];
    if (rank2)
      rank2_flagged += flags >= 2;
    else
      iid_flagged += flags > 0;

    double sigma = sqrt((double)g.sigma2), c_m = 1.0 / sqrt(10.0);
    double complex r[4][4], q[8][4];
    float_qr(&g, out.perm, sigma, c_m, 4, 4, r, q);
    int strict[4], strict_clear[4], loose[4], loose_clear[4], loose_count = 0, loose_possible = 0;
    for (int k = 0; k < 4; k++) {
      double diag = creal(r[k][k]), energy = diag * diag;
      for (int i = 0; i < k; i++)
        energy += creal(r[i][k] * conj(r[i][k]));
      double ratio = pow(diag, 4) / (pow(2.0, 0.25) * c_m * c_m * energy);
      strict[k] = diag < 1.5 * c_m / 1.1;
      strict_clear[k] = diag > 1.5 * c_m * 1.1;
      loose[k] = ratio < 0.25;
      loose_clear[k] = ratio > 4.0;
      loose_count += loose[k];
      loose_possible += !loose_clear[k];
    }
    for (int k = 0; k < 4; k++) {
      if (strict[k] || (loose[k] && loose_count >= 2)) {
        judged++;
        wrong += !out.rank[k];
      } else if (strict_clear[k] && (loose_clear[k] || loose_possible < 2)) {
        judged++;
        wrong += out.rank[k];
      }
    }
  }
  printf("rank rule: %d of %d rank-2 groups flag two layers or more, %d of %d i.i.d. groups "
         "flag any, %d of %d clear-cut positions wrong\n",
         rank2_flagged, trials, iid_flagged, trials, wrong, judged);
  check(judged >= 2 * trials, "enough clear-cut rank positions");
  check(wrong == 0, "rank flags agree with the rule's meaning where it is clear-cut");
  check(iid_flagged <= trials / 50, "i.i.d. groups at 20 dB seldom flagged");
}

/* WHITENING against floating point */
static void random_covariance(int R, double complex c[4][4])
{
  double noise = exp(log(2.0) * (3.0 + 24.0 * (rng() % 1000) / 1000.0));
  int interferers = rng_range(0, 2);
  for (int i = 0; i < R; i++)
    for (int j = 0; j < R; j++)
      c[i][j] = i == j ? noise * (0.5 + (rng() % 1000) / 1000.0) : 0.0;
  for (int n = 0; n < interferers; n++) {
    double power = noise * pow(10.0, 4.0 * (rng() % 1000) / 1000.0);
    double complex gain[4];
    for (int i = 0; i < R; i++)
      gain[i] = (gauss() + I * gauss()) * sqrt(power / 2.0);
    for (int i = 0; i < R; i++)
      for (int j = 0; j < R; j++)
        c[i][j] += gain[i] * conj(gain[j]);
  }
}

static int covariance_input(int R, double complex c[4][4], tbr_grp *g)
{
  double largest = 0.0;
  for (int i = 0; i < R; i++)
    largest = fmax(largest, creal(c[i][i]));
  if (largest >= 4294967295.0)
    return 0;
  int n = 0;
  for (int i = 0; i < 4; i++)
    for (int j = i; j < 4; j++) {
      if (i >= R || j >= R) {
        n += j > i;
        continue;
      }
      if (i == j) {
        g->cov.diag[i] = (uint32_t)llround(creal(c[i][i]));
        c[i][i] = g->cov.diag[i];
      } else {
        g->cov.off_re[n] = (int32_t)llround(creal(c[i][j]));
        g->cov.off_im[n] = (int32_t)llround(cimag(c[i][j]));
        c[i][j] = g->cov.off_re[n] + I * g->cov.off_im[n];
        c[j][i] = conj(c[i][j]);
        n++;
      }
    }
  return 1;
}

/* Cholesky factor of c, returns the smallest squared diagonal */
static double float_cholesky(int R, double complex c[4][4], double complex l[4][4])
{
  double smallest = INFINITY;
  memset(l, 0, sizeof(double complex) * 16);
  for (int j = 0; j < R; j++) {
    double pivot = creal(c[j][j]);
    for (int k = 0; k < j; k++)
      pivot -= creal(l[j][k] * conj(l[j][k]));
    smallest = fmin(smallest, pivot);
    l[j][j] = sqrt(fmax(pivot, 1e-300));
    for (int i = j + 1; i < R; i++) {
      double complex v = c[i][j];
      for (int k = 0; k < j; k++)
        v -= l[i][k] * conj(l[j][k]);
      l[i][j] = v / l[j][j];
    }
  }
  return smallest;
}

/* 2^q L^-1 x by forward substitution */
static void float_whiten(int R, double complex l[4][4], int q, const double complex *x,
                         double complex *out)
{
  for (int i = 0; i < R; i++) {
    double complex v = x[i];
    for (int k = 0; k < i; k++)
      v -= l[i][k] * out[k];
    out[i] = v / l[i][i];
  }
  for (int i = 0; i < R; i++)
    out[i] *= pow(2.0, q);
}

static void test_irc(void)
{
  tbr_build b;
  tbr_build_init(&b, 0);
  int compared = 0, floored = 0, over_bound = 0, scale_wrong = 0, values = 0;
  double worst = 0.0;

  for (int trial = 0; trial < 600; trial++) {
    int R = rng_range(2, 4);
    double complex c[4][4];
    tbr_grp g, out;
    tbr_irc_state st;
    memset(&g, 0, sizeof(g));
    random_covariance(R, c);
    if (!covariance_input(R, c, &g))
      continue;
    g.job.desc.rx = R;
    g.job.desc.irc = 1;
    g.job.desc.layers = 4;
    double amplitude = 30.0 + rng() % 8000;
    for (int r = 0; r < 4; r++)
      for (int l = 0; l < 4; l++) {
        g.h_re[r][l] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
        g.h_im[r][l] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
      }
    tbr_re re, white;
    memset(&re, 0, sizeof(re));
    re.job = g.job;
    for (int r = 0; r < 4; r++) {
      re.y_re[r] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
      re.y_im[r] = (int32_t)fmax(-32768, fmin(32767, round(gauss() * amplitude)));
    }
    if (tbr_irc_group(&b, &g, &out, &st)) {
      floored++;
      continue;
    }
    tbr_irc_re(&st, &re, &white);

    int q = 0;
    while (q < 16 && ((uint64_t)1 << (2 * q)) < out.sigma2)
      q++;
    if (out.sigma2 == 0 || q >= 16 || ((uint64_t)1 << (2 * q)) != out.sigma2)
      continue;
    compared++;

    double complex l[4][4];
    double delta = float_cholesky(R, c, l);
    double largest = 0.0;
    for (int i = 0; i < R; i++)
      largest = fmax(largest, creal(c[i][i]));
    double gain = fmax(1.0, largest / 131072.0 / delta);

    /* largest part of 2^(15+q) L^-1 */
    double top = 0.0;
    for (int col = 0; col < R; col++) {
      double complex unit[4] = {0, 0, 0, 0}, w[4];
      unit[col] = 1.0;
      float_whiten(R, l, q + 15, unit, w);
      for (int i = 0; i < R; i++)
        top = fmax(top, fmax(fabs(creal(w[i])), fabs(cimag(w[i]))));
    }
    scale_wrong += top < 16384.0 - 16.0 || top > 32768.0 + 16.0;

    /* every H column and y */
    for (int col = 0; col <= 4; col++) {
      double complex x[4], ref[4];
      double sum = 0.0;
      for (int r = 0; r < R; r++) {
        x[r] = col < 4 ? g.h_re[r][col] + I * g.h_im[r][col] : re.y_re[r] + I * re.y_im[r];
        sum += fabs(creal(x[r])) + fabs(cimag(x[r]));
      }
      float_whiten(R, l, q, x, ref);
      double bound = 1.0 + gain * sum / 512.0;
      for (int r = 0; r < R; r++) {
        int32_t got_re = col < 4 ? out.h_re[r][col] : white.y_re[r];
        int32_t got_im = col < 4 ? out.h_im[r][col] : white.y_im[r];
        double parts[2][2] = {{got_re, creal(ref[r])}, {got_im, cimag(ref[r])}};
        for (int p = 0; p < 2; p++) {
          if (fabs(parts[p][1]) > 32767.0)
            continue;
          values++;
          double error = fabs(parts[p][0] - parts[p][1]);
          worst = fmax(worst, error / bound);
          over_bound += error > bound;
        }
      }
      for (int r = R; r < 4; r++)
        over_bound += col < 4 ? out.h_re[r][col] != g.h_re[r][col] : white.y_re[r] != re.y_re[r];
    }
  }
  printf("irc: %d groups compared (%d floored), %d values, worst error %.2f of the bound, "
         "%d over it, %d groups off scale\n",
         compared, floored, values, worst, over_bound, scale_wrong);
  check(compared >= 400, "enough whitened groups");
  check(over_bound == 0, "whitened H and y within the error bound");
  check(scale_wrong == 0, "largest part of 2^(15+q) L^-1 in its range");

  /* zero covariance is degenerate */
  tbr_grp g, out;
  tbr_irc_state st;
  memset(&g, 0, sizeof(g));
  g.job.desc.rx = 2;
  g.job.desc.irc = 1;
  g.h_re[0][0] = 1234;
  check(tbr_irc_group(&b, &g, &out, &st) == 1 && out.sigma2 == 0 && out.h_re[0][0] == 1234 &&
            !st.active,
        "degenerate covariance");

  /* a singular covariance floors its second pivot */
  g.cov.diag[0] = g.cov.diag[1] = 5000;
  g.cov.off_re[0] = 5000;
  check(tbr_irc_group(&b, &g, &out, &st) == 1 && st.active, "zero pivot loads the floor");

  /* irc=0 passes through */
  g.job.desc.irc = 0;
  g.sigma2 = 777;
  check(tbr_irc_group(&b, &g, &out, &st) == 0 && out.sigma2 == 777 && out.h_re[0][0] == 1234 &&
            !st.active,
        "irc=0 group unchanged");

  /* reciprocal square root */
  double worst_rsqrt = 0;
  for (int32_t x = 1 << 14; x < 1 << 16; x++) {
    double want = 8388608.0 / sqrt((double)x);
    worst_rsqrt = fmax(worst_rsqrt, fabs(tbr_irc_rsqrt(x) - want) / want);
  }
  check(worst_rsqrt <= 1.0 / 8192.0, "RSQRT within 2^-13 (%.2g)", worst_rsqrt);
}

/* STREAM BUILDING */
typedef struct {
  uint32_t data[8];
  int last, user;
} beat;

static beat beats[4096];
static int nbeats;

static void add_beat(const uint32_t data[8], int last, int kind, int group)
{
  memcpy(beats[nbeats].data, data, 32);
  beats[nbeats].last = last;
  beats[nbeats].user = kind | (group % 16) << 2;
  nbeats++;
}

static int pam_value(const int *bits, int p)
{
  int v = 1;
  for (int j = p - 1; j >= 1; j--)
    v = (1 << (p - j)) - (1 - 2 * bits[j]) * v;
  return (1 - 2 * bits[0]) * v;
}

/* One symbol of random bits through H, returning the transmitted bits. */
static void build_symbol(int carrier, const desc *d, int exponent, uint32_t sigma2, double noise,
                         uint8_t *bits)
{
  uint32_t data[8] = {0};
  int p = d->qam / 2;
  double c_m = cm_of_qam[d->qam] / 65536.0;

  data[0] = (uint32_t)carrier | (uint32_t)d->symbol << 4 | (uint32_t)exponent << 8;
  data[1] = sigma2;
  add_beat(data, 0, 0, 0);

  int groups = d->num_re / d->group;
  for (int g = 0; g < groups; g++) {
    int16_t h_re[4][4], h_im[4][4];
    for (int r = 0; r < 4; r++)
      for (int l = 0; l < 4; l++) {
        h_re[r][l] = (int16_t)round((r == l ? 2000.0 : 0.0) + gauss() * 500.0);
        h_im[r][l] = (int16_t)round(gauss() * 500.0);
      }
    for (int half = 0; half < 2; half++) {
      for (int w = 0; w < 8; w++) {
        int k = 8 * half + w;
        data[w] = (uint16_t)h_re[k / 4][k % 4] | (uint32_t)(uint16_t)h_im[k / 4][k % 4] << 16;
      }
      add_beat(data, 0, 1, g);
    }
    if (d->irc) {
      memset(data, 0, 32);
      for (int i = 0; i < 4; i++)
        data[i] = sigma2;
      add_beat(data, 0, 2, g);
      memset(data, 0, 32);
      add_beat(data, 0, 2, g);
    }
    for (int i = 0; i < d->group; i += 2) {
      memset(data, 0, 32);
      for (int j = 0; j < 2 && i + j < d->group; j++) {
        int index = g * d->group + i + j;
        uint8_t *b = bits + index * d->layers * d->qam;
        double complex x[4] = {0};
        for (int l = 0; l < d->layers; l++) {
          int ib[5] = {0}, qb[5] = {0};
          for (int c = 0; c < p; c++) {
            b[l * d->qam + 2 * c] = (uint8_t)(rng() & 1);
            b[l * d->qam + 2 * c + 1] = (uint8_t)(rng() & 1);
            ib[c] = b[l * d->qam + 2 * c];
            qb[c] = b[l * d->qam + 2 * c + 1];
          }
          x[l] = (pam_value(ib, p) + I * pam_value(qb, p)) * c_m;
        }
        for (int r = 0; r < d->rx; r++) {
          double complex y = 0;
          for (int l = 0; l < d->layers; l++)
            y += (h_re[r][l] + I * h_im[r][l]) * x[l];
          y += (gauss() + I * gauss()) * noise;
          y /= (double)(1 << exponent);
          int16_t y_re = (int16_t)fmax(-32767, fmin(32766, round(creal(y))));
          int16_t y_im = (int16_t)fmax(-32767, fmin(32766, round(cimag(y))));
          data[4 * j + r] = (uint16_t)y_re | (uint32_t)(uint16_t)y_im << 16;
        }
      }
      add_beat(data, i + 2 >= d->group && g == groups - 1, 3, g);
    }
  }
}

static void feed(tbr_model *m, int from, int to)
{
  for (int i = from; i < to; i++) {
    tbr_model_in_beat(m, beats[i].data, beats[i].last, beats[i].user);
    tbr_model_clock(m);
  }
}

typedef struct {
  int beats, bytes, lasts, markers;
  uint8_t llr[4 * 3276 * 10];
  int user_ok, keep_ok;
} output;

/* Drain one carrier and check packing against the expected RE layout. */
static void drain(tbr_model *m, int c, output *o, int first_sc, int bytes_per_re, int symbol)
{
  uint32_t data[8], keep, user;
  int last;
  memset(o, 0, sizeof(*o));
  o->user_ok = o->keep_ok = 1;
  while (tbr_model_out_pop(m, c, data, &keep, &last, &user)) {
    if (user >> 22 & 1) {
      o->markers++;
      continue;
    }
    int n = 0;
    while (n < 32 && (keep >> n & 1))
      n++;
    if (keep != (n == 32 ? 0xFFFFFFFFu : (1u << n) - 1u) || n == 0 || (n < 32 && !last))
      o->keep_ok = 0;
    for (int i = n; i < 32; i++)
      if (data[i / 4] >> (8 * (i % 4)) & 0xFF)
        o->keep_ok = 0;
    int re = o->bytes / bytes_per_re;
    if ((int)(user & 0xF) != symbol || (int)(user >> 4 & 0xFFF) != first_sc + re ||
        (int)(user >> 16 & 0x3F) != o->bytes % bytes_per_re)
      o->user_ok = 0;
    for (int i = 0; i < n; i++)
      o->llr[o->bytes + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    o->bytes += n;
    o->beats++;
    o->lasts += last;
  }
}

static uint32_t counter(tbr_model *m, uint32_t addr)
{
  return read_reg(m, addr);
}

static output out;
static uint8_t sent[4 * 3276 * 10];

/* Clean symbols: packing, and LLR signs that decode the bits at high SNR */
static void test_clean(int small)
{
  tbr_model *m = tbr_model_new(small);
  const int qams[4] = {2, 4, 6, 8};
  for (int trial = 0; trial < 8; trial++) {
    int c = small ? 0 : trial % 2;
    desc d = {trial % 14, 100 + trial, 0, rng_range(1, small ? 2 : 4), 4, qams[trial % 4],
              rng_range(1, 8), 4, 40, trial % 3 == 0, 0};
    d.num_re = d.group * rng_range(2, 12);
    check(push(m, c, &d) == 0, "push clean trial %d", trial);
    nbeats = 0;
    /* header noise 30 dB below the signal, actual noise 20 dB below that */
    double signal = 2000.0 * 2000.0 + 2.0 * 500.0 * 500.0 * d.layers;
    build_symbol(c, &d, trial % 3, (uint32_t)(signal / 1000.0), sqrt(signal / 1000.0 / 2.0) / 10.0,
                 sent);
    feed(m, 0, nbeats);
    int bytes_per_re = d.layers * d.qam;
    drain(m, c, &out, d.first_sc, bytes_per_re, d.symbol);
    check(out.bytes == d.num_re * bytes_per_re, "trial %d bytes %d of %d", trial, out.bytes,
          d.num_re * bytes_per_re);
    check(out.beats == (out.bytes + 31) / 32 && out.lasts == 1 && out.markers == 0,
          "trial %d beats %d lasts %d", trial, out.beats, out.lasts);
    check(out.user_ok && out.keep_ok, "trial %d TUSER %d TKEEP %d", trial, out.user_ok, out.keep_ok);
    int wrong = 0, zero = 0;
    for (int i = 0; i < out.bytes; i++) {
      int8_t llr = (int8_t)out.llr[i];
      zero += llr == 0;
      wrong += llr != 0 && (llr < 0) != sent[i];
      if (llr != 0 && (llr < 0) != sent[i] && getenv("TBR_DEBUG"))
        printf("trial %d RE %d byte %d llr %d sent %d group %d\n", trial, i / bytes_per_re,
               i % bytes_per_re, llr, sent[i], i / bytes_per_re / d.group);
    }
    check(wrong == 0 && zero == 0, "trial %d (qam %d, %d layers): %d wrong and %d zero LLR signs",
          trial, d.qam, d.layers, wrong, zero);
    check(counter(m, TBR_CNT_FRAMING(c)) == 0 && counter(m, TBR_CNT_BLOCK) == 0,
          "no framing error on a clean symbol");
  }
  tbr_model_free(m);
}

static int all_zero(const output *o, int from, int to)
{
  for (int i = from; i < to; i++)
    if (o->llr[i])
      return 0;
  return 1;
}

/* Framing cases of the interface note */
static void test_framing(int small)
{
  tbr_model *m = tbr_model_new(small);
  desc d = {5, 0, 8, 1, 2, 2, 2, 4, 20, 0, 0};
  int bytes = d.layers * d.qam;
  int total;

  /* early TLAST: 3 beats of REs missing, erased */
  push(m, 0, &d);
  nbeats = 0;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  total = nbeats;
  beats[total - 4].last = 1;
  feed(m, 0, total - 3);
  drain(m, 0, &out, d.first_sc, bytes, d.symbol);
  check(out.bytes == d.num_re * bytes && out.lasts == 1, "early TLAST keeps num_re");
  check(all_zero(&out, 6 * bytes, 8 * bytes) && !all_zero(&out, 0, 6 * bytes),
        "early TLAST erases the missing REs only");
  check(counter(m, TBR_CNT_FRAMING(0)) == 1, "early TLAST counts once");

  /* stray beats after the packet: block counter once, until TLAST */
  feed(m, total - 3, total);
  check(counter(m, TBR_CNT_BLOCK) == 1 && counter(m, TBR_CNT_FRAMING(0)) == 1,
        "stray beats count once in CNT_BLOCK");

  /* missing TLAST, then excess beats and a header of the next symbol */
  write_reg(m, TBR_CNT_FRAMING(0), 0);
  push(m, 0, &d);
  d.symbol = 6;
  push(m, 0, &d);
  d.symbol = 5;
  nbeats = 0;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  beats[nbeats - 1].last = 0;
  uint32_t junk[8] = {0};
  add_beat(junk, 0, 3, 0);
  add_beat(junk, 0, 3, 0);
  d.symbol = 6;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  feed(m, 0, nbeats);
  drain(m, 0, &out, 0, bytes, 5);
  check(out.lasts == 2 && out.bytes == 2 * d.num_re * bytes, "missing TLAST: both symbols out");
  check(counter(m, TBR_CNT_FRAMING(0)) == 1 && counter(m, TBR_CNT_BLOCK) == 1,
        "missing TLAST counts once, excess not in CNT_BLOCK");

  /* skipped descriptor closed out, unmatched header dropped */
  write_reg(m, TBR_CNT_FRAMING(0), 0);
  d.symbol = 1;
  push(m, 0, &d);
  d.symbol = 2;
  push(m, 0, &d);
  nbeats = 0;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  d.symbol = 9;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  feed(m, 0, nbeats);
  uint32_t data[8], keep, user;
  int last, seen = 0, erased_ok = 1;
  while (tbr_model_out_pop(m, 0, data, &keep, &last, &user)) {
    if (seen < 1 && ((user & 0xF) != 1 || data[0] || data[1]))
      erased_ok = 0;
    seen++;
  }
  check(seen == 2 && erased_ok, "closed-out symbol 1 erased, symbol 2 out, symbol 9 dropped");
  check(counter(m, TBR_CNT_FRAMING(0)) == 2 && counter(m, TBR_QUEUE(0)) == 0,
        "close-out and unmatched header count one each");

  /* wrong kind in the middle drops the rest of the packet */
  write_reg(m, TBR_CNT_FRAMING(0), 0);
  d.symbol = 3;
  push(m, 0, &d);
  nbeats = 0;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  beats[4].user = 3 | (beats[4].user & ~3);
  feed(m, 0, nbeats);
  drain(m, 0, &out, 0, bytes, 3);
  check(out.bytes == d.num_re * bytes && all_zero(&out, 2 * bytes, 8 * bytes) &&
            counter(m, TBR_CNT_FRAMING(0)) == 1 && counter(m, TBR_CNT_BLOCK) == 1,
        "wrong beat kind: rest dropped and erased, one count");

  /* header of a carrier that is not built */
  if (small) {
    nbeats = 0;
    build_symbol(1, &d, 0, 100, 1.0, sent);
    feed(m, 0, nbeats);
    check(counter(m, TBR_CNT_BLOCK) == 2 && tbr_model_out_pending(m, 0) == 0,
          "carrier 1 header in the small build");
  }

  /* a push in the cycle of a pop sees the queue before the pop */
  tbr_model_reset(m);
  for (int i = 0; i < 8; i++) {
    d.symbol = i;
    push(m, 0, &d);
  }
  nbeats = 0;
  d.symbol = 0;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  tbr_model_in_beat(m, beats[0].data, 0, beats[0].user);
  tbr_model_apb_write(m, TBR_PUSH(0), 0, 0xF);
  tbr_model_clock(m);
  check(read_reg(m, TBR_PUSH_STATUS(0)) == TBR_REJ_QUEUE_FULL, "full rule before the pop");
  tbr_model_free(m);
}

/* Abort: marker, prefix, flags, and the other carrier untouched */
static void test_abort(void)
{
  tbr_model *m = tbr_model_new(0), *clean = tbr_model_new(0);
  desc d0 = {4, 0, 64, 2, 2, 4, 4, 4, 20, 0, 0};
  desc d1 = {4, 10, 32, 1, 2, 6, 2, 4, 20, 0, 0};

  push(m, 0, &d0);
  push(m, 1, &d1);
  push(clean, 1, &d1);
  nbeats = 0;
  build_symbol(0, &d0, 0, 100, 1.0, sent);
  int carrier0 = nbeats;
  build_symbol(1, &d1, 0, 100, 1.0, sent);
  feed(m, 0, carrier0 / 2);
  int before = tbr_model_out_pending(m, 0);
  check(before > 0, "carrier 0 has output before the abort");
  write_reg(m, TBR_ABORT, 1);
  feed(m, carrier0 / 2, nbeats);
  feed(clean, carrier0, nbeats);

  uint32_t data[8], keep, user, data_c[8], keep_c, user_c;
  int last, last_c, n = 0, marker_at = -1;
  while (tbr_model_out_pop(m, 0, data, &keep, &last, &user)) {
    if (user >> 22 & 1)
      marker_at = n;
    n++;
  }
  check(marker_at == before && n == before + 1, "abort marker after the %d beats before it", before);
  int flags = 0, sat, rank, cap, beat_pos;
  while (tbr_model_re_flags(m, 0, flags, &sat, &rank, &cap, &beat_pos)) {
    check(beat_pos < before, "RE %d flag beat %d inside the prefix", flags, beat_pos);
    flags++;
  }
  check(flags > 0 && flags < d0.num_re, "flags cover the REs that were output (%d)", flags);

  int same = 1, count = 0;
  while (tbr_model_out_pop(m, 1, data, &keep, &last, &user)) {
    if (!tbr_model_out_pop(clean, 1, data_c, &keep_c, &last_c, &user_c) ||
        memcmp(data, data_c, 32) || keep != keep_c || last != last_c || user != user_c)
      same = 0;
    count++;
  }
  check(same && count > 0 && tbr_model_out_pending(clean, 1) == 0,
        "carrier 1 identical to a clean run");
  check(counter(m, TBR_CNT_FRAMING(0)) == 0 && counter(m, TBR_CNT_BLOCK) == 0,
        "abort drops the packet without a count");

  /* same-cycle header is dropped without a count */
  push(m, 0, &d0);
  nbeats = 0;
  build_symbol(0, &d0, 0, 100, 1.0, sent);
  tbr_model_apb_write(m, TBR_ABORT, 1, 1);
  feed(m, 0, nbeats);
  check(tbr_model_out_pending(m, 0) == 1 && counter(m, TBR_CNT_FRAMING(0)) == 0 &&
            counter(m, TBR_CNT_BLOCK) == 0,
        "header in the abort cycle dropped without a count");
  tbr_model_free(m);
  tbr_model_free(clean);
}

/* Saturation flag and its counter */
static void test_saturation(void)
{
  int sat;
  check(tbr_ing_scale(-16384, 1, &sat) == -32768 && !sat, "-16384 << 1 is not clipped");
  check(tbr_ing_scale(16384, 1, &sat) == 32767 && sat, "16384 << 1 clips");
  check(tbr_ing_scale(32767, 0, &sat) == 32767 && sat, "input at the limit");
  check(tbr_ing_scale(-3, 15, &sat) == -32768 && sat, "clipped by the exponent");

  tbr_model *m = tbr_model_new(1);
  desc d = {2, 0, 4, 1, 2, 2, 2, 4, 20, 0, 0};
  push(m, 0, &d);
  nbeats = 0;
  build_symbol(0, &d, 0, 100, 1.0, sent);
  beats[3].data[0] = 0x7FFF;
  beats[6].data[5] = 0x80000000u;
  feed(m, 0, nbeats);
  drain(m, 0, &out, 0, 2, 2);
  check(counter(m, TBR_CNT_SAT(0)) == 2, "saturated REs counted (%u)", counter(m, TBR_CNT_SAT(0)));
  check(read_reg(m, TBR_IRQ_STATUS) & TBR_IRQ_BIT(0, TBR_IRQ_SAT), "saturation cause");
  tbr_model_free(m);
}

/* Whitened y and H clamped to s16 mark REs as saturated. The covariance has
 * d0 = d1 = 2^20 and b01 = 1,038,090 (correlation 0.99), so W has q = 7 and
 * whitens (-20,000, 20,000) to a y'_1 of about 35,270. */
#define CLAMP_B01 1038090

static void clamp_group(tbr_grp *g, int layers)
{
  memset(g, 0, sizeof(*g));
  g->job.desc.rx = 2;
  g->job.desc.layers = layers;
  g->job.desc.irc = 1;
  g->cov.diag[0] = g->cov.diag[1] = 1u << 20;
  g->cov.off_re[0] = CLAMP_B01;
  for (int r = 0; r < 4; r++)
    for (int l = 0; l < 4; l++)
      g->h_re[r][l] = r == l ? 300 : 0;
}

static int clamp_re(const tbr_grp *g, int y0, int y1, int erased, int32_t *y1_out)
{
  tbr_grp white;
  tbr_irc_state st;
  tbr_re re, out;
  memset(&re, 0, sizeof(re));
  re.job = g->job;
  re.pos.erased = erased;
  re.y_re[0] = y0;
  re.y_re[1] = y1;
  tbr_irc_group(NULL, g, &white, &st);
  tbr_irc_re(&st, &re, &out);
  if (y1_out)
    *y1_out = out.y_re[1];
  return out.pos.sat;
}

static void test_whitened_clamp(void)
{
  tbr_grp g, white;
  tbr_irc_state st;
  int32_t y1;
  int sat;

  /* y clamped */
  clamp_group(&g, 1);
  int floored = tbr_irc_group(NULL, &g, &white, &st);
  check(!floored && white.sigma2 == 1u << 14 && !st.h_clamped,
        "clamp case has q = 7 and no pivot floor (sigma2 %u)", white.sigma2);
  sat = clamp_re(&g, -20000, 20000, 0, &y1);
  check(sat && y1 == 32767, "clamped y'_1 marks the RE (%d)", y1);
  sat = clamp_re(&g, -2000, 2000, 0, &y1);
  check(!sat && y1 > 3000 && y1 < 4000, "y'_1 of %d is not saturated", y1);
  check(!clamp_re(&g, -20000, 20000, 1, NULL), "an erased RE is never saturated");

  /* H column clamped */
  g.h_re[0][0] = -20000;
  g.h_re[1][0] = 20000;
  tbr_irc_group(NULL, &g, &white, &st);
  check(st.h_clamped && white.h_re[1][0] == 32767, "clamped H column 0 marks the group");
  check(clamp_re(&g, -2000, 2000, 0, NULL), "every RE of a clamped group is saturated");
  check(!clamp_re(&g, -2000, 2000, 1, NULL), "an erased RE of a clamped group is not saturated");

  /* only the job's layers count */
  clamp_group(&g, 1);
  g.h_re[0][1] = -20000;
  g.h_re[1][1] = 20000;
  tbr_irc_group(NULL, &g, &white, &st);
  check(!st.h_clamped && white.h_re[1][1] == 32767 && !clamp_re(&g, -2000, 2000, 0, NULL),
        "a clamped H column beyond the layers is ignored");
  g.job.desc.layers = 2;
  tbr_irc_group(NULL, &g, &white, &st);
  check(st.h_clamped && clamp_re(&g, -2000, 2000, 0, NULL), "a clamped H column 1 at 2 layers");

  /* irc=0 passes the vector through */
  clamp_group(&g, 1);
  g.job.desc.irc = 0;
  sat = clamp_re(&g, -20000, 20000, 0, &y1);
  check(!sat && y1 == 20000, "irc=0 never clamps");

  /* through the stream: RE 0 of group 0 and all of group 1 */
  tbr_model *m = tbr_model_new(1);
  desc d = {3, 0, 4, 1, 2, 2, 2, 4, 20, 1, 0};
  push(m, 0, &d);
  nbeats = 0;
  build_symbol(0, &d, 0, 1u << 20, 1.0, sent);
  for (int group = 0; group < 2; group++) {
    int base = 1 + 5 * group;
    beats[base + 2].data[0] = beats[base + 2].data[1] = 1u << 20;
    beats[base + 2].data[4] = CLAMP_B01;
  }
  beats[5].data[0] = (uint16_t)-20000;
  beats[5].data[1] = 20000;
  beats[6].data[0] = (uint16_t)-20000;
  beats[6].data[4] = 20000;
  feed(m, 0, nbeats);
  drain(m, 0, &out, 0, 2, 3);
  int sat_mask = 0, rank, cap, beat_pos;
  for (int i = 0; tbr_model_re_flags(m, 0, i, &sat, &rank, &cap, &beat_pos); i++)
    sat_mask |= sat << i;
  int loudest = 0;
  for (int i = 0; i < out.bytes; i++)
    if (sat_mask >> (i / 2) & 1 && abs((int8_t)out.llr[i]) > loudest)
      loudest = abs((int8_t)out.llr[i]);
  check(out.bytes == 8 && sat_mask == 0xD, "REs 0, 2 and 3 saturated (mask %x)", sat_mask);
  check(counter(m, TBR_CNT_SAT(0)) == 3 &&
            (read_reg(m, TBR_IRQ_STATUS) & TBR_IRQ_BIT(0, TBR_IRQ_SAT)),
        "CNT_SAT %u and cause 2 from whitening", counter(m, TBR_CNT_SAT(0)));
  check(loudest <= 31, "saturated LLRs attenuated (largest %d)", loudest);
  tbr_model_free(m);
}

/* Rank flags, pivot floor and same-cycle clears through the stream */
static void test_events(void)
{
  tbr_model *m = tbr_model_new(0);
  desc d = {7, 0, 8, 2, 2, 4, 4, 4, 20, 1, 0};

  /* irc=1, singular covariance, repeated channel column */
  push(m, 1, &d);
  nbeats = 0;
  build_symbol(1, &d, 0, 1000, 1.0, sent);
  beats[3].data[4] = 1000;
  for (int g = 0; g < 2; g++) {
    int base = 1 + g * 6;
    for (int r = 0; r < 2; r++)
      beats[base].data[4 * r + 1] = beats[base].data[4 * r];
  }
  feed(m, 0, nbeats);
  drain(m, 1, &out, 0, 8, 7);
  check(out.bytes == 64 && out.lasts == 1, "rank-deficient symbol complete");
  uint32_t status = read_reg(m, TBR_IRQ_STATUS);
  check(status & TBR_IRQ_BIT(1, TBR_IRQ_PIVOT), "pivot floor sets cause 5 of carrier 1");
  check(counter(m, TBR_CNT_RANK(1)) == 2, "CNT_RANK counts each group once (%u)",
        counter(m, TBR_CNT_RANK(1)));
  int flags = 0, rank_firsts = 0, sat, rank, cap, beat_pos;
  while (tbr_model_re_flags(m, 1, flags, &sat, &rank, &cap, &beat_pos)) {
    rank_firsts += rank;
    flags++;
  }
  check(flags == 8 && rank_firsts == 2, "per-RE rank flags on first REs only");

  /* a clear in the cycle of an event keeps the event */
  write_reg(m, TBR_IRQ_STATUS, 0xFFFFFFFFu);
  uint32_t stray[8] = {0};
  tbr_model_in_beat(m, stray, 1, 3);
  tbr_model_apb_write(m, TBR_CNT_BLOCK, 0, 0xF);
  tbr_model_clock(m);
  check(counter(m, TBR_CNT_BLOCK) == 1, "CNT_BLOCK cleared in its event cycle keeps the event");
  tbr_model_in_beat(m, stray, 1, 3);
  tbr_model_apb_write(m, TBR_IRQ_STATUS, TBR_IRQ_BLOCK_FRAMING, 0xF);
  tbr_model_clock(m);
  check(read_reg(m, TBR_IRQ_STATUS) & TBR_IRQ_BLOCK_FRAMING, "IRQ bit set and cleared stays set");
  tbr_model_in_beat(m, stray, 1, 3);
  tbr_model_clock(m);
  tbr_model_apb_write(m, TBR_CNT_BLOCK, 0, 0xF);
  tbr_model_clock(m);
  check(counter(m, TBR_CNT_BLOCK) == 0, "a clear in a later cycle drops the count");
  tbr_model_in_beat(m, stray, 1, 3);
  tbr_model_clock(m);
  tbr_model_in_beat(m, stray, 1, 3);
  tbr_model_apb_write(m, TBR_CNT_BLOCK, 0, 0x2);
  tbr_model_clock(m);
  check(counter(m, TBR_CNT_BLOCK) == 1, "a partial clear in an event cycle keeps the event only");
  tbr_model_in_beat(m, stray, 1, 3);
  tbr_model_apb_write(m, TBR_CNT_BLOCK, 0, 0);
  tbr_model_clock(m);
  check(counter(m, TBR_CNT_BLOCK) == 2, "a write with no strobe clears nothing");

  /* header with TLAST: job popped, closed with num_re erased REs */
  write_reg(m, TBR_CNT_FRAMING(0), 0);
  d.irc = 0;
  push(m, 0, &d);
  nbeats = 0;
  build_symbol(0, &d, 0, 1000, 1.0, sent);
  beats[0].last = 1;
  feed(m, 0, 1);
  drain(m, 0, &out, 0, 8, 7);
  check(out.bytes == 64 && all_zero(&out, 0, 64) && counter(m, TBR_CNT_FRAMING(0)) == 1 &&
            counter(m, TBR_QUEUE(0)) == 0,
        "header with TLAST closes the job erased");
  tbr_model_free(m);
}

/* Random traffic with framing faults and aborts: every packet must have its
 * descriptor's length, and without an abort every queued descriptor must give
 * exactly one packet. Descriptors are told apart by first_sc. */
static void test_random(int small, int with_aborts)
{
  tbr_model *m = tbr_model_new(small);
  int carriers = small ? 1 : 2;
  desc jobs[2][400];
  int produced[2][400] = {{0}}, queued[2][400] = {{0}}, njobs[2] = {0};
  int bad_length = 0, duplicate = 0, unknown = 0;
  uint32_t data[8], keep, user;
  int last;
  int open_bytes[2] = {0}, open_job[2] = {-1, -1};

  for (int step = 0; step < 300; step++) {
    int c = rng_range(0, carriers - 1);
    desc d = {rng_range(0, 13), 0, 0, rng_range(1, small ? 2 : 4), 4, 2 * rng_range(1, small ? 4 : 5),
              rng_range(1, 6), rng_range(1, small ? 8 : 16), rng_range(1, 64), (int)(rng() & 1), rng_range(0, 7)};
    d.num_re = d.group * rng_range(1, 6);
    d.first_sc = njobs[c] * 8;
    d.rx = rng_range(d.layers < 2 ? 2 : d.layers, 4);
    jobs[c][njobs[c]] = d;
    queued[c][njobs[c]] = push(m, c, &d) == 0;
    njobs[c]++;

    nbeats = 0;
    build_symbol(c, &d, rng_range(0, 3), (uint32_t)rng_range(16, 100000), 20.0, sent);
    int fault = rng_range(0, 9);
    if (fault == 0)
      beats[rng_range(1, nbeats - 1)].last = 1;
    else if (fault == 1)
      beats[nbeats - 1].last = 0;
    else if (fault == 2)
      beats[rng_range(1, nbeats - 1)].user ^= 1 << rng_range(0, 5);
    else if (fault == 3)
      beats[0].data[0] ^= 0x10;
    int cut = fault == 4 ? rng_range(1, nbeats) : nbeats;
    if (with_aborts && rng_range(0, 7) == 0) {
      feed(m, 0, cut / 2);
      write_reg(m, TBR_ABORT, 1u << rng_range(0, carriers - 1));
      feed(m, cut / 2, cut);
    } else {
      feed(m, 0, cut);
    }

    for (int k = 0; k < carriers; k++)
      while (tbr_model_out_pop(m, k, data, &keep, &last, &user)) {
        if (user >> 22 & 1) {
          open_job[k] = -1;
          continue;
        }
        int n = 0;
        while (n < 32 && (keep >> n & 1))
          n++;
        if (open_job[k] < 0) {
          int sc = (int)(user >> 4 & 0xFFF);
          open_job[k] = sc % 8 == 0 && sc / 8 < njobs[k] ? sc / 8 : -2;
          open_bytes[k] = 0;
          if (open_job[k] == -2)
            unknown++;
          else if (produced[k][open_job[k]]++)
            duplicate++;
        }
        open_bytes[k] += n;
        if (last) {
          if (open_job[k] >= 0) {
            const desc *j = &jobs[k][open_job[k]];
            bad_length += open_bytes[k] != j->num_re * j->layers * j->qam;
          }
          open_job[k] = -1;
        }
      }
  }

  int missing = 0, extra = 0;
  for (int k = 0; k < carriers; k++)
    for (int i = 0; i < njobs[k]; i++) {
      missing += queued[k][i] && !produced[k][i];
      extra += !queued[k][i] && produced[k][i];
    }
  check(!bad_length && !duplicate && !unknown && !extra && (with_aborts || !missing),
        "random traffic small=%d aborts=%d: %d bad lengths, %d duplicates, %d unknown, %d extra, "
        "%d missing",
        small, with_aborts, bad_length, duplicate, unknown, extra, missing);
  tbr_model_free(m);
}

int main(void)
{
  for (int small = 0; small < 2; small++) {
    test_registers(small);
    test_pack(small);
    test_qr(small);
    test_rotation(small);
    test_clean(small);
    test_framing(small);
    test_random(small, 0);
    test_random(small, 1);
  }
  test_rank();
  test_irc();
  test_abort();
  test_saturation();
  test_events();
  test_rank_rule();
  test_whitened_clamp();

  printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
