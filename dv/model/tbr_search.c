#include <stdint.h>
#include <string.h>

#include "tbr_back.h"

#define METRIC_MAX ((1u << 24) - 1)

typedef struct {
  uint32_t approx;
  uint32_t exact;
  uint32_t tie;
  int depth;
  int path[TBR_MAX_LEVELS_ANY];
} node;

typedef struct {
  int count;
  node entry[TBR_MAX_LEAVES_ANY];
} node_list;

enum { FROM_A, FROM_B, FROM_E, FROM_NONE };

/* TOTAL ORDER */
static int before(const node *x, const node *y) {
  if (x->approx != y->approx) return x->approx < y->approx;
  return x->tie < y->tie;
}

static void list_remove_head(node_list *l) {
  for (int i = 1; i < l->count; i++) l->entry[i - 1] = l->entry[i];
  l->count--;
}

static void list_insert(node_list *l, const node *n, int keep) {
  int pos = l->count;
  while (pos > 0 && before(n, &l->entry[pos - 1])) pos--;
  if (pos >= keep) return;
  int last = l->count < keep ? l->count : keep - 1;
  for (int i = last; i > pos; i--) l->entry[i] = l->entry[i - 1];
  l->entry[pos] = *n;
  if (l->count < keep) l->count++;
}

/* ZERO-INSERTION SQUARE */
static uint64_t zero_insert(uint64_t p) {
  uint64_t z = 0;
  for (int n = 0; n < 32; n++) z |= ((p >> n) & 1u) << (2 * n);
  return z;
}

static uint32_t sat_add(uint32_t a, uint32_t b) {
  uint32_t sum = a + b;
  return sum > METRIC_MAX ? METRIC_MAX : sum;
}

/* EXPANSION */
typedef struct {
  const tbr_search_job *job;
  int layers;
  int pam_count;
  int children;
  int expansions;
} search_ctx;

static int expand(search_ctx *ctx, const node *parent, node *child) {
  const tbr_search_job *job = ctx->job;
  int L = ctx->layers;
  int d = parent->depth;
  int k = L - 1 - d / 2;
  int level = 2 * k + (d & 1);
  int64_t r = job->r_diag[k] > 1 ? job->r_diag[k] : 1;

  /* residual of layer k, units of 2^-6 */
  int64_t b_re = job->y_hat_re[k];
  int64_t b_im = job->y_hat_im[k];
  for (int j = k + 1; j < L; j++) {
    int64_t s_re = parent->path[2 * j];
    int64_t s_im = parent->path[2 * j + 1];
    b_re -= (int64_t)job->r_off_re[k][j] * s_re - (int64_t)job->r_off_im[k][j] * s_im;
    b_im -= (int64_t)job->r_off_re[k][j] * s_im + (int64_t)job->r_off_im[k][j] * s_re;
  }
  int64_t b = (d & 1) ? b_im : b_re;

  /* slicing by comparison */
  int64_t a = b < 0 ? -b : b;
  int neg = b < 0;
  int M = ctx->pam_count;
  int q = 0;
  for (int j = 1; j <= M - 1; j++)
    if (a >= j * r) q++;
  int v0 = 2 * (q / 2) + 1;
  int out = q & 1;

  int folded[4];
  if (M == 2) {
    folded[0] = 1;
    folded[1] = -1;
  } else if (v0 == M - 1) {
    folded[0] = v0;
    folded[1] = v0 - 2;
    folded[2] = v0 - 4;
    folded[3] = v0 - 6;
  } else if (out && v0 + 4 <= M - 1) {
    folded[0] = v0;
    folded[1] = v0 + 2;
    folded[2] = v0 - 2;
    folded[3] = v0 + 4;
  } else if (out) {
    folded[0] = v0;
    folded[1] = v0 + 2;
    folded[2] = v0 - 2;
    folded[3] = v0 - 4;
  } else {
    folded[0] = v0;
    folded[1] = v0 - 2;
    folded[2] = v0 + 2;
    folded[3] = v0 - 4;
  }

  /* children with their increments */
  int index = ctx->expansions++;
  for (int c = 0; c < ctx->children; c++) {
    int s = neg ? -folded[c] : folded[c];
    int64_t e = b - r * s;
    uint64_t p = (uint64_t)(e < 0 ? -e : e);
    uint32_t inc_x = METRIC_MAX, inc_a = METRIC_MAX;
    if (p < (1u << 16)) {
      inc_x = (uint32_t)((p * p) >> 8);
      inc_a = (uint32_t)(zero_insert(p) >> 8);
    }

    node *n = &child[c];
    *n = *parent;
    n->depth = d + 1;
    n->path[level] = s;
    n->approx = sat_add(parent->approx, inc_a);
    n->exact = sat_add(parent->exact, inc_x);
    n->tie = (uint32_t)(4 * index + c);
  }
  return ctx->children;
}

/* SEARCH */
void tbr_search_re(const tbr_build *b, const tbr_search_job *job, tbr_result *res) {
  memset(res, 0, sizeof(*res));
  res->tag = job->tag;
  res->cap = job->cap;

  /* A malformed job gives no leaf rather than reading outside the records. */
  int qam = job->tag.qam;
  if (job->tag.layers < 1 || job->tag.layers > TBR_MAX_LAYERS_ANY || qam < 2 || qam > 10 ||
      (qam & 1) || job->tag.list < 1)
    return;

  search_ctx ctx;
  ctx.job = job;
  ctx.layers = job->tag.layers;
  ctx.pam_count = 1 << (job->tag.qam / 2);
  ctx.children = ctx.pam_count == 2 ? 2 : 4;
  ctx.expansions = 0;

  int levels = 2 * ctx.layers;
  int list = job->tag.list;
  int keep = list < b->leaf_max ? list : b->leaf_max;
  int list_ab = b->list_ab;

  node_list la = {0}, lb = {0}, le = {0}, leaves = {0};
  node root;
  memset(&root, 0, sizeof(root));
  le.entry[0] = root;
  le.count = 1;

  int source = FROM_E;
  int cap_hit = 0;
  int stop = 0;
  node child[4];

  while (!stop) {
    /* CURRENT BEST */
    node cb = source == FROM_A ? la.entry[0] : source == FROM_B ? lb.entry[0] : le.entry[0];
    int i = ctx.expansions;
    int count = expand(&ctx, &cb, child);

    /* MERGES INTO A AND B */
    if (source == FROM_A) list_remove_head(&la);
    if (source == FROM_B) list_remove_head(&lb);
    for (int e = 0; e < le.count; e++) {
      if (e == 0 && source == FROM_E) continue;
      list_insert((e & 1) ? &lb : &la, &le.entry[e], list_ab);
    }

    /* NEW E OR NEW LEAVES */
    int made_leaves = cb.depth + 1 == levels;
    le.count = 0;
    if (!made_leaves) {
      for (int c = 0; c < count; c++) le.entry[c] = child[c];
      le.count = count;
    }

    /* NEXT BEST */
    source = FROM_NONE;
    const node *next = NULL;
    if (la.count) {
      next = &la.entry[0];
      source = FROM_A;
    }
    if (lb.count && (!next || before(&lb.entry[0], next))) {
      next = &lb.entry[0];
      source = FROM_B;
    }
    if (le.count && (!next || before(&le.entry[0], next))) {
      next = &le.entry[0];
      source = FROM_E;
    }

    /* TERMINATION, on the leaf list before this expansion */
    if (!next) {
      stop = 1;
    } else if (leaves.count >= list && next->approx >= leaves.entry[list - 1].approx) {
      stop = 1;
    } else if (i + 1 >= job->cap) {
      stop = 1;
      cap_hit = 1;
    }

    if (made_leaves)
      for (int c = 0; c < count; c++) list_insert(&leaves, &child[c], keep);
  }

  /* GREEDY COMPLETION */
  if (cap_hit && leaves.count == 0) {
    node current = source == FROM_A ? la.entry[0] : source == FROM_B ? lb.entry[0] : le.entry[0];
    for (;;) {
      int count = expand(&ctx, &current, child);
      if (current.depth + 1 == levels) {
        for (int c = 0; c < count && c < keep; c++) leaves.entry[leaves.count++] = child[c];
        break;
      }
      current = child[0];
    }
  }

  /* RESULT */
  res->count = leaves.count;
  for (int n = 0; n < leaves.count; n++) {
    for (int l = 0; l < levels; l++) res->leaves[n].path[l] = leaves.entry[n].path[l];
    res->leaves[n].approx = leaves.entry[n].approx;
    res->leaves[n].exact = leaves.entry[n].exact;
    res->leaves[n].tie = leaves.entry[n].tie;
  }
  res->cap_hit = cap_hit;
  res->used = ctx.expansions;
}
