#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tbr_back.h"
#include "tbr_ref.h"

static int checks, failures;

#define CHECK(cond, ...)            \
  do {                              \
    checks++;                       \
    if (!(cond)) {                  \
      failures++;                   \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);          \
      printf("\n");                 \
    }                               \
  } while (0)

static tbr_search_job make_job(int layers, int qam, int list, int cap) {
  tbr_search_job job;
  memset(&job, 0, sizeof(job));
  job.tag.layers = layers;
  job.tag.qam = qam;
  job.tag.list = list;
  job.cap = cap;
  for (int k = 0; k < TBR_MAX_LAYERS_ANY; k++) job.tag.perm[k] = k;
  return job;
}

/* METRICS OF A PATH, from the lattice directly */
static uint32_t zero_insert(uint32_t p) {
  uint32_t z = 0;
  for (int n = 0; n < 16; n++)
    if (p & (1u << n)) z += 1u << (2 * n);
  return z;
}

static void path_metrics(const tbr_search_job *job, const int *path, uint32_t *approx,
                         uint32_t *exact) {
  int layers = job->tag.layers;
  double a = 0, x = 0;
  for (int k = layers - 1; k >= 0; k--) {
    long long b_re = job->y_hat_re[k], b_im = job->y_hat_im[k];
    for (int j = k + 1; j < layers; j++) {
      long long re = job->r_off_re[k][j], im = job->r_off_im[k][j];
      b_re -= re * path[2 * j] - im * path[2 * j + 1];
      b_im -= re * path[2 * j + 1] + im * path[2 * j];
    }
    long long r = job->r_diag[k] < 1 ? 1 : job->r_diag[k];
    long long e[2] = {b_re - r * path[2 * k], b_im - r * path[2 * k + 1]};
    for (int part = 0; part < 2; part++) {
      long long p = llabs(e[part]);
      if (p >= 65536) {
        a += 16777215.0;
        x += 16777215.0;
      } else {
        a += (double)(zero_insert((uint32_t)p) >> 8);
        x += (double)((uint64_t)(p * p) >> 8);
      }
    }
  }
  *approx = a > 16777215.0 ? 16777215u : (uint32_t)a;
  *exact = x > 16777215.0 ? 16777215u : (uint32_t)x;
}

static int leaf_before(const tbr_leaf *x, const tbr_leaf *y) {
  return x->approx != y->approx ? x->approx < y->approx : x->tie < y->tie;
}

/* INVARIANTS OF ANY RESULT */
static void check_result(const tbr_build *b, const tbr_search_job *job, const tbr_result *res,
                         const char *name) {
  int levels = 2 * job->tag.layers;
  int top = (1 << (job->tag.qam / 2)) - 1;
  int list = job->tag.list < b->leaf_max ? job->tag.list : b->leaf_max;

  CHECK(res->count >= 1 && res->count <= list, "%s: count %d", name, res->count);
  CHECK(res->used >= 1 && res->used <= job->cap + levels - 1, "%s: used %d, cap %d", name,
        res->used, job->cap);
  CHECK(res->cap_hit ? res->used >= job->cap : res->used <= job->cap,
        "%s: cap_hit %d with used %d of %d", name, res->cap_hit, res->used, job->cap);
  CHECK(res->cap == job->cap, "%s: cap not passed on", name);
  for (int i = 0; i < res->count; i++) {
    const tbr_leaf *leaf = &res->leaves[i];
    int valid = 1;
    for (int l = 0; l < TBR_MAX_LEVELS_ANY; l++) {
      if (l < levels)
        valid &= (leaf->path[l] & 1) && abs(leaf->path[l]) <= top;
      else
        valid &= leaf->path[l] == 0;
    }
    CHECK(valid, "%s: leaf %d has a path outside the alphabet", name, i);
    uint32_t approx, exact;
    path_metrics(job, leaf->path, &approx, &exact);
    CHECK(approx == leaf->approx && exact == leaf->exact,
          "%s: leaf %d metrics %u %u, path gives %u %u", name, i, leaf->approx, leaf->exact,
          approx, exact);
    CHECK((int)leaf->tie < 4 * res->used, "%s: leaf %d tie %u beyond %d expansions", name, i,
          leaf->tie, res->used);
    if (i > 0)
      CHECK(leaf_before(&res->leaves[i - 1], leaf), "%s: leaves %d and %d out of order", name,
            i - 1, i);
    for (int j = 0; j < i; j++)
      CHECK(memcmp(res->leaves[j].path, leaf->path, sizeof(leaf->path)) != 0,
            "%s: leaves %d and %d repeat a path", name, j, i);
  }
  for (int i = res->count; i < TBR_MAX_LEAVES_ANY; i++) {
    static const tbr_leaf zero;
    CHECK(!memcmp(&res->leaves[i], &zero, sizeof(zero)), "%s: leaf %d beyond count not zero",
          name, i);
  }
}

static void random_job(ref_rng *g, tbr_search_job *job, int layers, int qam, int list, int cap,
                       double noise) {
  *job = make_job(layers, qam, list, cap);
  int top = (1 << (qam / 2)) - 1;
  int s[TBR_MAX_LEVELS_ANY];
  for (int l = 0; l < 2 * layers; l++) s[l] = 2 * (int)(ref_rng_next(g) % (uint64_t)(top + 1)) - top;
  for (int k = 0; k < layers; k++) {
    job->r_diag[k] = 20 + (int)(ref_rng_next(g) % 300);
    double re = job->r_diag[k] * s[2 * k], im = job->r_diag[k] * s[2 * k + 1];
    for (int j = k + 1; j < layers; j++) {
      job->r_off_re[k][j] = (int)(ref_rng_next(g) % 401) - 200;
      job->r_off_im[k][j] = (int)(ref_rng_next(g) % 401) - 200;
      re += job->r_off_re[k][j] * s[2 * j] - job->r_off_im[k][j] * s[2 * j + 1];
      im += job->r_off_re[k][j] * s[2 * j + 1] + job->r_off_im[k][j] * s[2 * j];
    }
    double complex n = ref_rng_cgauss(g) * noise * 64;
    job->y_hat_re[k] = (int32_t)lround(re + creal(n));
    job->y_hat_im[k] = (int32_t)lround(im + cimag(n));
  }
}

/* SEARCH */
static void test_children_order(const tbr_build *b) {
  /* 16-QAM, one layer, r = 64: b = 2r is a boundary between 1 and 3 */
  tbr_search_job job = make_job(1, 4, 1, 1);
  job.r_diag[0] = 64;
  job.y_hat_re[0] = 128;
  job.y_hat_im[0] = 0;
  tbr_result res;
  tbr_search_re(b, &job, &res);
  /* root expansion, then greedy: the real level takes 3 (larger |s| on the tie), the
   * imaginary level 1, and the leaves are its four children 1, -1, 3, -3 */
  CHECK(res.used == 2 && res.cap_hit == 1, "boundary: used %d cap_hit %d", res.used, res.cap_hit);
  CHECK(res.count == 1, "boundary: count %d", res.count);
  CHECK(res.leaves[0].path[0] == 3 && res.leaves[0].path[1] == 1, "boundary: path %d %d",
        res.leaves[0].path[0], res.leaves[0].path[1]);

  job.y_hat_re[0] = -128;
  tbr_search_re(b, &job, &res);
  CHECK(res.leaves[0].path[0] == -3, "negative boundary: path %d", res.leaves[0].path[0]);

  /* b = 0 on both parts: positive first */
  job.tag.list = 4;
  job.y_hat_re[0] = 0;
  tbr_search_re(b, &job, &res);
  CHECK(res.count == 4, "zero: count %d", res.count);
  CHECK(res.leaves[0].path[0] == 1 && res.leaves[0].path[1] == 1 && res.leaves[1].path[1] == -1,
        "zero: leaves (%d %d) (%d %d)", res.leaves[0].path[0], res.leaves[0].path[1],
        res.leaves[1].path[0], res.leaves[1].path[1]);
  CHECK(res.leaves[0].tie == 4 && res.leaves[1].tie == 5, "zero: ties %u %u", res.leaves[0].tie,
        res.leaves[1].tie);

  /* a point beyond the outer symbol: 3, 1, -1, -3 */
  job.y_hat_re[0] = 64 * 7;
  job.y_hat_im[0] = -64 * 5;
  tbr_search_re(b, &job, &res);
  CHECK(res.leaves[0].path[0] == 3 && res.leaves[0].path[1] == -3 && res.leaves[1].path[1] == -1 &&
            res.leaves[2].path[1] == 1 && res.leaves[3].path[1] == 3,
        "outer: leaves %d %d %d %d", res.leaves[0].path[1], res.leaves[1].path[1],
        res.leaves[2].path[1], res.leaves[3].path[1]);
}

static void test_termination(const tbr_build *b) {
  /* 16-QAM, one layer, r = 64, y = 0 + 64i. Increments: I children 1, -1, 3, -3 give 16, 16,
   * 80, 80 and Q children 1, 3, -1, -3 give 0, 64, 64, 256. Expansion 1 makes the leaves
   * (1,1) 16, (1,3) 80, ... and leaves A = {I3 80}, B = {I-1 16, I-3 80}. Expansion 2 takes
   * I-1, after which the least candidate is I3 at 80. */
  tbr_search_job job = make_job(1, 4, 2, 64);
  job.r_diag[0] = 64;
  job.y_hat_im[0] = 64;
  tbr_result res;

  /* list 2: the worst of the two leaves held before expansion 2 is (1,3) at 80, equal to the
   * least candidate, so the search stops after expansion 2 */
  tbr_search_re(b, &job, &res);
  CHECK(res.used == 3 && !res.cap_hit, "stop on equal metric: used %d cap_hit %d", res.used,
        res.cap_hit);
  CHECK(res.count == 2 && res.leaves[0].tie == 4 && res.leaves[1].tie == 8 &&
            res.leaves[1].path[0] == -1 && res.leaves[1].path[1] == 1,
        "stop on equal metric: leaves tie %u %u", res.leaves[0].tie, res.leaves[1].tie);

  /* list 1: expansion 1 may not stop on its own leaf, expansion 2 does */
  job.tag.list = 1;
  tbr_search_re(b, &job, &res);
  CHECK(res.used == 3 && res.count == 1 && res.leaves[0].tie == 4,
        "test before new leaves: used %d count %d", res.used, res.count);

  /* cap 2 stops after expansion 1, which made leaves, so there is no greedy completion */
  job.cap = 2;
  tbr_search_re(b, &job, &res);
  CHECK(res.used == 2 && res.cap_hit && res.count == 1, "cap after leaves: used %d cap_hit %d",
        res.used, res.cap_hit);
}

static void test_full_enumeration(const tbr_build *b, ref_rng *g) {
  /* A single 16-QAM layer has 16 points, and a full list keeps the best of them by the
   * approximate metric. Two QPSK layers likewise. */
  for (int n = 0; n < 400; n++) {
    int layers = n < 200 ? 1 : 2;
    int qam = n < 200 ? 4 : 2;
    tbr_search_job job;
    random_job(g, &job, layers, qam, b->leaf_max, 64, 1.0);
    tbr_result res;
    tbr_search_re(b, &job, &res);
    check_result(b, &job, &res, "full enumeration");
    CHECK(res.count == b->leaf_max && !res.cap_hit, "full enumeration: %d leaves, cap_hit %d",
          res.count, res.cap_hit);

    /* every point better than the worst leaf is in the list */
    uint32_t worst = res.leaves[res.count - 1].approx;
    int missing = 0;
    for (int v = 0; v < 16; v++) {
      int path[TBR_MAX_LEVELS_ANY] = {0};
      int pam_bits = qam / 2, top = (1 << pam_bits) - 1;
      for (int l = 0; l < 2 * layers; l++)
        path[l] = 2 * ((v >> (l * pam_bits)) & top) - top;
      uint32_t approx, exact;
      path_metrics(&job, path, &approx, &exact);
      int found = 0;
      for (int i = 0; i < res.count; i++)
        found |= !memcmp(res.leaves[i].path, path, sizeof(path));
      missing += approx < worst && !found;
    }
    CHECK(missing == 0, "full enumeration: %d points better than the worst leaf are missing",
          missing);
  }
}

static void test_greedy(const tbr_build *b, ref_rng *g) {
  /* cap 1: the root is expanded, then successive cancellation down to the leaves */
  for (int n = 0; n < 200; n++) {
    int qam = 2 + 2 * (int)(ref_rng_next(g) % 5);
    tbr_search_job job;
    random_job(g, &job, 4, qam, 16, 1, 0.3);
    tbr_result res;
    tbr_search_re(b, &job, &res);
    check_result(b, &job, &res, "greedy");
    CHECK(res.cap_hit && res.used == 8, "greedy: used %d, cap_hit %d", res.used, res.cap_hit);

    /* nearest symbol per level by rounding in floating point */
    int top = (1 << (qam / 2)) - 1;
    int path[TBR_MAX_LEVELS_ANY] = {0};
    for (int k = 3; k >= 0; k--) {
      double b_re = job.y_hat_re[k], b_im = job.y_hat_im[k];
      for (int j = k + 1; j < 4; j++) {
        b_re -= (double)job.r_off_re[k][j] * path[2 * j] - (double)job.r_off_im[k][j] * path[2 * j + 1];
        b_im -= (double)job.r_off_re[k][j] * path[2 * j + 1] + (double)job.r_off_im[k][j] * path[2 * j];
      }
      double part[2] = {b_re, b_im};
      for (int i = 0; i < 2; i++) {
        /* nearest symbol, the larger magnitude on a tie, then the positive one */
        int best = 0;
        double best_error = INFINITY;
        for (int s = top; s >= -top; s -= 2) {
          double error = fabs(part[i] - (double)job.r_diag[k] * s);
          if (error < best_error || (error == best_error && abs(s) > abs(best))) {
            best = s;
            best_error = error;
          }
        }
        path[2 * k + i] = best;
      }
    }
    int children = qam == 2 ? 2 : 4;
    CHECK(res.count == children, "greedy: %d leaves", res.count);
    CHECK(!memcmp(res.leaves[0].path, path, sizeof(path)),
          "greedy: first leaf is not the successive cancellation path");
  }
}

static void test_random(const tbr_build *b, ref_rng *g, const char *name) {
  for (int n = 0; n < 3000; n++) {
    int layers = 1 + (int)(ref_rng_next(g) % (uint64_t)b->max_layers);
    int qam = 2 + 2 * (int)(ref_rng_next(g) % (uint64_t)(b->max_qam / 2));
    int list = 1 + (int)(ref_rng_next(g) % (uint64_t)b->leaf_max);
    int cap = 1 + (int)(ref_rng_next(g) % 64);
    double noise = ref_rng_uniform(g) * 3.0;
    tbr_search_job job;
    random_job(g, &job, layers, qam, list, cap, noise);
    if (n % 10 == 0) {
      /* saturated metrics: tiny diagonal, far-off point */
      for (int k = 0; k < layers; k++) {
        job.r_diag[k] = (int)(ref_rng_next(g) % 3) - 1;
        job.y_hat_re[k] = 32767;
        job.y_hat_im[k] = -32768;
      }
    }
    tbr_result res;
    tbr_search_re(b, &job, &res);
    check_result(b, &job, &res, name);
  }
}

/* POOL */
static void test_pool(const tbr_build *b) {
  tbr_pool p;
  tbr_pool_reset(&p);
  int n = 0;

  /* pure noise: the base cap, S stays 0 */
  CHECK(tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0) == 23, "base cap");
  CHECK(p.surplus == 0, "S after a base RE: %d", p.surplus);

  /* cap 10 saves 32 - 19 = 13 a RE */
  for (int i = 0; i < 5; i++) CHECK(tbr_pool_dispatch(&p, b, 3, n++, 8, 10, 0) == 10, "cap 10");
  CHECK(p.surplus == 65, "S after five saving REs: %d", p.surplus);
  CHECK(tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0) == 24, "bonus of one");
  CHECK(p.surplus == 64, "S after the bonus: %d", p.surplus);
  CHECK(tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0) == 24, "bonus of one again");
  CHECK(p.surplus == 63, "S: %d", p.surplus);
  CHECK(tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0) == 23, "bonus gone");

  /* erased: nothing reserved, S kept */
  CHECK(tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 1) == 0, "erased cap");
  CHECK(p.surplus == 63, "S after an erased RE: %d", p.surplus);

  /* refunds count from the 129th RE of the job, minus the overhead slot */
  for (int i = 0; i < n; i++) tbr_pool_refund(&p, i, 5);
  while (n < 128) {
    tbr_pool_dispatch(&p, b, 3, n, 8, 64, 0);
    tbr_pool_refund(&p, n, 31);
    n++;
  }
  int before = p.surplus;
  CHECK(tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0) == 23, "RE 128 cap");
  /* slot 0 held the first RE: r = 32, used 5, so u = 26 */
  CHECK(p.surplus == before + 26, "refund of slot 0: S %d, was %d", p.surplus, before);
  before = p.surplus;
  tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0);
  /* slot 1: r = 19, used 5, u = 13, and this RE takes the bonus of S >> 6 */
  int bonus = before >> 6 > 12 ? 12 : before >> 6;
  CHECK(p.surplus == before + 32 - (23 + bonus + 9) + 13, "refund of slot 1: S %d", p.surplus);
  while (n < 137) tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0);
  /* slot 9 held the erased RE, which gives no refund */
  before = p.surplus;
  int cap = tbr_pool_dispatch(&p, b, 3, n++, 8, 64, 0);
  CHECK(p.surplus == before + 32 - (cap + 9), "after an erased holder: S %d", p.surplus);

  /* S_MAX */
  tbr_pool_reset(&p);
  for (int i = 0; i < 200; i++) tbr_pool_dispatch(&p, b, 4, i, 2, 1, 0);
  CHECK(p.surplus == b->pool_s_max, "S_MAX: %d", p.surplus);
  CHECK(tbr_pool_dispatch(&p, b, 4, 200, 8, 64, 0) == 23 + b->pool_x_max, "X_MAX");

  /* a job end restarts the pool, also for the same symbol number */
  tbr_pool_job_end(&p);
  CHECK(tbr_pool_dispatch(&p, b, 4, 201, 8, 64, 0) == 23, "after a job end");
  CHECK(p.surplus == 0, "S after a job end: %d", p.surplus);
  for (int i = 0; i < 140; i++) tbr_pool_dispatch(&p, b, 4, 202 + i, 2, 64, 0);
  tbr_pool_job_end(&p);
  for (int i = 0; i < 128; i++) tbr_pool_refund(&p, i, 0);
  tbr_pool_dispatch(&p, b, 4, 342, 2, 64, 0);
  CHECK(p.surplus == 0, "no refund across jobs: S %d", p.surplus);
}

/* LLR */
static void test_llr(const tbr_build *b) {
  tbr_result res;
  memset(&res, 0, sizeof(res));
  res.tag.layers = 1;
  res.tag.qam = 2;
  res.count = 2;
  res.cap_hit = 1;
  res.leaves[0].path[0] = 1;
  res.leaves[0].path[1] = 1;
  res.leaves[0].exact = 160;
  res.leaves[1].path[0] = -1;
  res.leaves[1].path[1] = 1;
  res.leaves[1].exact = 480;
  res.leaves[1].tie = 1;

  /* m = 16 exact - 256, d = 5120: (5120 + 8) >> 4 = 320, clipped */
  tbr_llr_rec out;
  tbr_llr_re(b, &res, &out);
  CHECK(out.nbytes == 2 && out.llr[0] == 127 && out.llr[1] == 127 && out.cap_hit == 1,
        "QPSK shift 0: %d %d (%d bytes)", out.llr[0], out.llr[1], out.nbytes);

  /* (5120 + 64) >> 7 = 40, and the bit without a counter-hypothesis clips */
  res.tag.llr_shift = 3;
  tbr_llr_re(b, &res, &out);
  CHECK(out.llr[0] == 40 && out.llr[1] == 127, "QPSK shift 3: %d %d", out.llr[0], out.llr[1]);

  /* the rescoring can reorder: the second leaf is nearer in the ML metric */
  res.leaves[0].path[0] = 1;
  res.leaves[0].path[1] = 1;
  res.leaves[0].exact = 100;
  res.leaves[1].path[0] = 3;
  res.leaves[1].path[1] = -1;
  res.leaves[1].exact = 102;
  res.tag.qam = 4;
  res.tag.llr_shift = 0;
  /* norm 2 and 10, K 6554: corr 51 and 256, m 1549 and 1376, d = 173, (173 + 8) >> 4 = 11 */
  tbr_llr_re(b, &res, &out);
  CHECK(out.llr[0] == 127 && out.llr[1] == -11 && out.llr[2] == -11 && out.llr[3] == 127,
        "16-QAM rescored: %d %d %d %d", out.llr[0], out.llr[1], out.llr[2], out.llr[3]);

  /* saturated RE, rank-flagged layer and permutation */
  res.tag.sat = 1;
  tbr_llr_re(b, &res, &out);
  CHECK(out.llr[0] == 31 && out.llr[1] == -2 && out.llr[2] == -2, "saturated: %d %d %d",
        out.llr[0], out.llr[1], out.llr[2]);
  res.tag.sat = 0;
  res.tag.layers = 2;
  res.tag.perm[0] = 1;
  res.tag.perm[1] = 0;
  res.tag.rank[1] = 1;
  res.leaves[0].path[2] = 1;
  res.leaves[0].path[3] = 1;
  res.leaves[1].path[2] = 1;
  res.leaves[1].path[3] = 1;
  tbr_llr_re(b, &res, &out);
  CHECK(out.nbytes == 8 && out.llr[4] == 127 && out.llr[5] == -11 && out.llr[6] == -11 &&
            out.llr[0] == 0 && out.llr[3] == 0,
        "permuted: %d %d %d %d", out.llr[4], out.llr[5], out.llr[6], out.llr[0]);

  /* erased */
  res.tag.erased = 1;
  tbr_llr_re(b, &res, &out);
  int zero = 1;
  for (int i = 0; i < TBR_MAX_LLR_BYTES; i++) zero &= out.llr[i] == 0;
  CHECK(zero && out.nbytes == 8 && out.cap_hit == 0, "erased");

  /* labels against the TS 38.211 mapping */
  for (int qam = 2; qam <= 10; qam += 2) {
    int m = qam / 2, wrong = 0;
    for (int v = 0; v < (1 << m); v++) {
      int bits[5];
      for (int j = 0; j < m; j++) bits[j] = (v >> j) & 1;
      int s = ref_pam_of_bits(bits, m);
      for (int j = 0; j < m; j++) wrong += tbr_llr_label(s, m, j) != bits[j];
    }
    CHECK(wrong == 0, "labels of qam %d: %d wrong", qam, wrong);
  }
}

int main(void) {
  for (int small = 0; small <= 1; small++) {
    tbr_build b;
    tbr_build_init(&b, small);
    ref_rng g;
    ref_rng_seed(&g, 11 + small);
    test_children_order(&b);
    test_termination(&b);
    test_full_enumeration(&b, &g);
    test_random(&b, &g, small ? "random small" : "random large");
    test_llr(&b);
    if (!small) {
      test_greedy(&b, &g);
      test_pool(&b);
    }
  }
  printf("back end: %d passed, %d failed\n", checks - failures, failures);
  return failures != 0;
}
