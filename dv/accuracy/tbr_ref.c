#include "tbr_ref.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

/* RANDOM NUMBERS */
void ref_rng_seed(ref_rng *g, uint64_t seed) {
  g->state = seed ^ 0x9E3779B97F4A7C15ull;
}

uint64_t ref_rng_next(ref_rng *g) {
  uint64_t z = (g->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

double ref_rng_uniform(ref_rng *g) {
  return ((double)(ref_rng_next(g) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

double complex ref_rng_cgauss(ref_rng *g) {
  double u1 = ref_rng_uniform(g);
  double u2 = ref_rng_uniform(g);
  double radius = sqrt(-log(u1));
  const double two_pi = 6.283185307179586;
  return radius * cos(two_pi * u2) + I * radius * sin(two_pi * u2);
}

/* TS 38.211 MAPPING */
int ref_pam_of_bits(const int *axis_bits, int m) {
  int amplitude = 1;
  for (int j = m - 1; j >= 1; j--)
    amplitude = (1 << (m - j)) - (1 - 2 * axis_bits[j]) * amplitude;
  return (1 - 2 * axis_bits[0]) * amplitude;
}

double ref_qam_scale(int qam) {
  int m = qam / 2;
  return 1.0 / sqrt(2.0 * ((double)(1 << (2 * m)) - 1.0) / 3.0);
}

double complex ref_qam_map(const int *bits, int qam) {
  int m = qam / 2;
  int re_bits[5], im_bits[5];
  for (int j = 0; j < m; j++) {
    re_bits[j] = bits[2 * j];
    im_bits[j] = bits[2 * j + 1];
  }
  return ref_qam_scale(qam) * (ref_pam_of_bits(re_bits, m) + I * ref_pam_of_bits(im_bits, m));
}

/* EXHAUSTIVE ML, 4 layers of 16-QAM */
static void ml16_points(double complex point[16]) {
  for (int v = 0; v < 16; v++) {
    int bits[4];
    for (int j = 0; j < 4; j++) bits[j] = (v >> j) & 1;
    point[v] = ref_qam_map(bits, 4);
  }
}

/* Metric of every hypothesis u, layer l in bits [4l+3:4l], b_j of a layer at bit j. */
static void ml16_metrics(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx,
                         const double complex *y, float *metric) {
  double complex point[16];
  ml16_points(point);

  double complex low[256][REF_MAX_RX];
  double complex high[256][REF_MAX_RX];
  for (int a = 0; a < 256; a++) {
    for (int r = 0; r < rx; r++) {
      low[a][r] = y[r] - h[r][0] * point[a & 15] - h[r][1] * point[a >> 4];
      high[a][r] = h[r][2] * point[a & 15] + h[r][3] * point[a >> 4];
    }
  }

  for (int b = 0; b < 256; b++) {
    for (int a = 0; a < 256; a++) {
      double sum = 0.0;
      for (int r = 0; r < rx; r++) {
        double complex e = low[a][r] - high[b][r];
        sum += creal(e) * creal(e) + cimag(e) * cimag(e);
      }
      metric[(b << 8) | a] = (float)sum;
    }
  }
}

uint32_t ref_ml16_direct(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx,
                         const double complex *y, double *best_metric) {
  double complex point[16];
  ml16_points(point);

  double complex low[256][REF_MAX_RX];
  double complex high[256][REF_MAX_RX];
  for (int a = 0; a < 256; a++) {
    for (int r = 0; r < rx; r++) {
      low[a][r] = y[r] - h[r][0] * point[a & 15] - h[r][1] * point[a >> 4];
      high[a][r] = h[r][2] * point[a & 15] + h[r][3] * point[a >> 4];
    }
  }

  double best = INFINITY;
  uint32_t best_u = 0;
  for (int b = 0; b < 256; b++) {
    for (int a = 0; a < 256; a++) {
      double sum = 0.0;
      for (int r = 0; r < rx; r++) {
        double complex e = low[a][r] - high[b][r];
        sum += creal(e) * creal(e) + cimag(e) * cimag(e);
      }
      if (sum < best) {
        best = sum;
        best_u = (uint32_t)((b << 8) | a);
      }
    }
  }
  if (best_metric) *best_metric = best;
  return best_u;
}

void ref_ml16_maxlog(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx,
                     const double complex *y, double n0, double *llr) {
  float *metric = malloc(sizeof(float) * 65536);
  ml16_metrics(h, rx, y, metric);

  double min0[16], min1[16];
  for (int i = 0; i < 16; i++) min0[i] = min1[i] = INFINITY;
  for (int u = 0; u < 65536; u++) {
    for (int i = 0; i < 16; i++) {
      if ((u >> i) & 1) {
        if (metric[u] < min1[i]) min1[i] = metric[u];
      } else if (metric[u] < min0[i]) {
        min0[i] = metric[u];
      }
    }
  }
  for (int i = 0; i < 16; i++) llr[i] = (min1[i] - min0[i]) / n0;
  free(metric);
}

/* UNBOUNDED BEST-FIRST LIST MAX-LOG */
typedef struct {
  int parent;   /* node expanded, -1 for the root */
  int level;
  int count;
  double base;  /* PED of the parent */
  int symbol[32];
  double increment[32];
} bf_expansion;

typedef struct {
  int expansion;
  int rank;
  double ped;
} bf_node;

typedef struct {
  bf_expansion *expansions;
  long expansion_count, expansion_size;
  bf_node *nodes;
  long node_count, node_size;
  long *heap;
  long heap_count, heap_size;
} bf_state;

static long bf_add_node(bf_state *s, int expansion, int rank, double ped) {
  if (s->node_count == s->node_size) {
    s->node_size = s->node_size ? 2 * s->node_size : 4096;
    s->nodes = realloc(s->nodes, sizeof(bf_node) * (size_t)s->node_size);
  }
  s->nodes[s->node_count] = (bf_node){expansion, rank, ped};

  if (s->heap_count == s->heap_size) {
    s->heap_size = s->heap_size ? 2 * s->heap_size : 4096;
    s->heap = realloc(s->heap, sizeof(long) * (size_t)s->heap_size);
  }
  long i = s->heap_count++;
  s->heap[i] = s->node_count;
  while (i > 0) {
    long up = (i - 1) / 2;
    if (s->nodes[s->heap[up]].ped <= ped) break;
    long t = s->heap[up];
    s->heap[up] = s->heap[i];
    s->heap[i] = t;
    i = up;
  }
  return s->node_count++;
}

static long bf_pop(bf_state *s) {
  long top = s->heap[0];
  s->heap[0] = s->heap[--s->heap_count];
  long i = 0;
  for (;;) {
    long left = 2 * i + 1, right = left + 1, best = i;
    if (left < s->heap_count && s->nodes[s->heap[left]].ped < s->nodes[s->heap[best]].ped)
      best = left;
    if (right < s->heap_count && s->nodes[s->heap[right]].ped < s->nodes[s->heap[best]].ped)
      best = right;
    if (best == i) break;
    long t = s->heap[best];
    s->heap[best] = s->heap[i];
    s->heap[i] = t;
    i = best;
  }
  return top;
}

/* Symbols of the levels above a node, by level. */
static int bf_path(const bf_state *s, long node, int *symbol) {
  int depth = 0;
  while (node >= 0) {
    const bf_expansion *e = &s->expansions[s->nodes[node].expansion];
    symbol[e->level] = e->symbol[s->nodes[node].rank];
    node = e->parent;
    depth++;
  }
  return depth;
}

static int cmp_double(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return (x > y) - (x < y);
}

static void qr_complex(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx, int layers,
                       const double complex *y, double complex r[REF_MAX_LAYERS][REF_MAX_LAYERS],
                       double complex *y_hat) {
  double complex q[REF_MAX_RX][REF_MAX_LAYERS];
  for (int i = 0; i < rx; i++)
    for (int k = 0; k < layers; k++) q[i][k] = h[i][k];
  memset(r, 0, sizeof(double complex) * REF_MAX_LAYERS * REF_MAX_LAYERS);

  for (int k = 0; k < layers; k++) {
    for (int j = 0; j < k; j++) {
      double complex dot = 0;
      for (int i = 0; i < rx; i++) dot += conj(q[i][j]) * q[i][k];
      r[j][k] += dot;
      for (int i = 0; i < rx; i++) q[i][k] -= dot * q[i][j];
    }
    double norm = 0;
    for (int i = 0; i < rx; i++) norm += creal(q[i][k] * conj(q[i][k]));
    norm = sqrt(norm);
    r[k][k] = norm;
    for (int i = 0; i < rx; i++) q[i][k] /= norm;
  }
  for (int k = 0; k < layers; k++) {
    y_hat[k] = 0;
    for (int i = 0; i < rx; i++) y_hat[k] += conj(q[i][k]) * y[i];
  }
}

void ref_maxlog_bestfirst(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx, int layers,
                          int qam, const double complex *y, double n0, long max_pops,
                          double *llr, int *hard_bits, ref_list_stats *stats) {
  double complex r[REF_MAX_LAYERS][REF_MAX_LAYERS], y_hat[REF_MAX_LAYERS];
  qr_complex(h, rx, layers, y, r, y_hat);

  int m = qam / 2;
  int pam_count = 1 << m;
  double scale = ref_qam_scale(qam);
  int pam_bits[64][5];   /* axis bits of PAM value s, indexed by (s + 31) */
  for (int v = 0; v < pam_count; v++) {
    int bits[5];
    for (int j = 0; j < m; j++) bits[j] = (v >> j) & 1;
    int s = ref_pam_of_bits(bits, m);
    for (int j = 0; j < m; j++) pam_bits[s + 31][j] = bits[j];
  }

  int levels = 2 * layers;
  int nbits = layers * qam;
  int found[REF_MAX_BITS] = {0};
  int remaining = nbits;
  double best_metric = 0.0;
  int best_bits[REF_MAX_BITS] = {0};
  bf_state s = {0};
  stats->pops = 0;
  stats->leaves = 0;
  stats->complete = 0;

  long parent = -1;
  double base = 0.0;
  for (;;) {
    /* EXPAND */
    int symbol[2 * REF_MAX_LAYERS];
    int level = parent >= 0 ? bf_path(&s, parent, symbol) : 0;
    int layer = layers - 1 - level / 2;
    double complex b = y_hat[layer];
    for (int j = layer + 1; j < layers; j++) {
      int t_re = 2 * (layers - 1 - j);
      b -= r[layer][j] * scale * (symbol[t_re] + I * symbol[t_re + 1]);
    }
    double target = (level & 1) ? cimag(b) : creal(b);
    double diag = creal(r[layer][layer]) * scale;

    if (s.expansion_count == s.expansion_size) {
      s.expansion_size = s.expansion_size ? 2 * s.expansion_size : 1024;
      s.expansions = realloc(s.expansions, sizeof(bf_expansion) * (size_t)s.expansion_size);
    }
    bf_expansion *e = &s.expansions[s.expansion_count];
    e->parent = (int)parent;
    e->level = level;
    e->count = pam_count;
    e->base = base;
    double order[32][2];
    for (int v = 0; v < pam_count; v++) {
      int value = 2 * v - pam_count + 1;
      double err = target - diag * value;
      order[v][0] = err * err;
      order[v][1] = value;
    }
    qsort(order, (size_t)pam_count, sizeof(order[0]), cmp_double);
    for (int v = 0; v < pam_count; v++) {
      e->increment[v] = order[v][0];
      e->symbol[v] = (int)order[v][1];
    }
    bf_add_node(&s, (int)s.expansion_count, 0, base + e->increment[0]);
    s.expansion_count++;

    /* POP UNTIL AN INNER NODE */
    for (;;) {
      if (s.heap_count == 0 || stats->pops >= max_pops) goto done;
      long node = bf_pop(&s);
      stats->pops++;
      bf_node n = s.nodes[node];
      const bf_expansion *ne = &s.expansions[n.expansion];
      if (n.rank + 1 < ne->count)
        bf_add_node(&s, n.expansion, n.rank + 1, ne->base + ne->increment[n.rank + 1]);

      if (ne->level + 1 < levels) {
        parent = node;
        base = n.ped;
        break;
      }

      /* LEAF */
      int path[2 * REF_MAX_LAYERS];
      bf_path(&s, node, path);
      int bits[REF_MAX_BITS];
      for (int k = 0; k < layers; k++) {
        int t_re = 2 * (layers - 1 - k);
        for (int j = 0; j < m; j++) {
          bits[k * qam + 2 * j] = pam_bits[path[t_re] + 31][j];
          bits[k * qam + 2 * j + 1] = pam_bits[path[t_re + 1] + 31][j];
        }
      }
      if (stats->leaves == 0) {
        best_metric = n.ped;
        memcpy(best_bits, bits, sizeof(bits));
      } else {
        for (int i = 0; i < nbits; i++) {
          if (!found[i] && bits[i] != best_bits[i]) {
            found[i] = 1;
            remaining--;
            double diff = (n.ped - best_metric) / n0;
            llr[i] = best_bits[i] ? -diff : diff;
          }
        }
      }
      stats->leaves++;
      if (remaining == 0) {
        stats->complete = 1;
        goto done;
      }
    }
  }

done:
  for (int i = 0; i < nbits; i++) {
    if (!found[i]) llr[i] = best_bits[i] ? -INFINITY : INFINITY;
    if (hard_bits) hard_bits[i] = best_bits[i];
  }
  free(s.expansions);
  free(s.nodes);
  free(s.heap);
}

/* CONSTRAINED DEPTH-FIRST SEARCH */
typedef struct {
  int layers, qam, levels;
  double scale;
  double complex r[REF_MAX_LAYERS][REF_MAX_LAYERS];
  double complex y_hat[REF_MAX_LAYERS];
  int pam_bits[64][5];
  int constraint_level;   /* -1 for none */
  int constraint_index;
  int constraint_label;
  int path[2 * REF_MAX_LAYERS];
  int best_path[2 * REF_MAX_LAYERS];
  double radius;
  long nodes;
} sd_state;

static void sd_descend(sd_state *st, int level, double ped) {
  int layer = st->layers - 1 - level / 2;
  double complex b = st->y_hat[layer];
  for (int j = layer + 1; j < st->layers; j++) {
    int t_re = 2 * (st->layers - 1 - j);
    b -= st->r[layer][j] * st->scale * (st->path[t_re] + I * st->path[t_re + 1]);
  }
  double target = (level & 1) ? cimag(b) : creal(b);
  double diag = creal(st->r[layer][layer]) * st->scale;
  int pam_count = 1 << (st->qam / 2);

  double order[32][2];
  int n = 0;
  for (int v = 0; v < pam_count; v++) {
    int value = 2 * v - pam_count + 1;
    if (level == st->constraint_level &&
        st->pam_bits[value + 31][st->constraint_index] != st->constraint_label)
      continue;
    double err = target - diag * value;
    order[n][0] = err * err;
    order[n][1] = value;
    n++;
  }
  qsort(order, (size_t)n, sizeof(order[0]), cmp_double);

  for (int i = 0; i < n; i++) {
    double child = ped + order[i][0];
    if (child >= st->radius) break;
    st->nodes++;
    st->path[level] = (int)order[i][1];
    if (level + 1 == st->levels) {
      st->radius = child;
      memcpy(st->best_path, st->path, sizeof(st->path));
    } else {
      sd_descend(st, level + 1, child);
    }
  }
}

long ref_maxlog_sphere(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx, int layers,
                       int qam, const double complex *y, double n0, double *llr, int *hard_bits) {
  sd_state st;
  memset(&st, 0, sizeof(st));
  st.layers = layers;
  st.qam = qam;
  st.levels = 2 * layers;
  st.scale = ref_qam_scale(qam);
  qr_complex(h, rx, layers, y, st.r, st.y_hat);

  int m = qam / 2;
  for (int v = 0; v < (1 << m); v++) {
    int bits[5];
    for (int j = 0; j < m; j++) bits[j] = (v >> j) & 1;
    int s = ref_pam_of_bits(bits, m);
    for (int j = 0; j < m; j++) st.pam_bits[s + 31][j] = bits[j];
  }

  /* ML */
  st.constraint_level = -1;
  st.radius = INFINITY;
  sd_descend(&st, 0, 0.0);
  double best = st.radius;
  int best_path[2 * REF_MAX_LAYERS];
  memcpy(best_path, st.best_path, sizeof(best_path));

  /* COUNTER-HYPOTHESIS OF EVERY BIT */
  for (int k = 0; k < layers; k++) {
    for (int j = 0; j < qam; j++) {
      int level = 2 * (layers - 1 - k) + (j & 1);
      int label = st.pam_bits[best_path[level] + 31][j / 2];
      st.constraint_level = level;
      st.constraint_index = j / 2;
      st.constraint_label = !label;
      st.radius = INFINITY;
      sd_descend(&st, 0, 0.0);
      double diff = (st.radius - best) / n0;
      llr[k * qam + j] = label ? -diff : diff;
      if (hard_bits) hard_bits[k * qam + j] = label;
    }
  }
  return st.nodes;
}

/* Every hypothesis through the triangular form, ||y - Hx||^2 less a constant */
uint32_t ref_ml16_exhaustive(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx,
                             const double complex *y, double *best_metric) {
  double complex r[REF_MAX_LAYERS][REF_MAX_LAYERS], y_hat[REF_MAX_LAYERS];
  qr_complex(h, rx, 4, y, r, y_hat);
  double complex point[16];
  ml16_points(point);

  double complex product[4][4][16];   /* r[k][j] x for every point x */
  for (int k = 0; k < 4; k++)
    for (int j = k; j < 4; j++)
      for (int v = 0; v < 16; v++) product[k][j][v] = r[k][j] * point[v];

  double best = INFINITY;
  uint32_t best_u = 0;
  for (int v3 = 0; v3 < 16; v3++) {
    double complex e3 = y_hat[3] - product[3][3][v3];
    double d3 = creal(e3) * creal(e3) + cimag(e3) * cimag(e3);
    double complex b2 = y_hat[2] - product[2][3][v3];
    double complex b1_3 = y_hat[1] - product[1][3][v3];
    double complex b0_3 = y_hat[0] - product[0][3][v3];
    for (int v2 = 0; v2 < 16; v2++) {
      double complex e2 = b2 - product[2][2][v2];
      double d2 = d3 + creal(e2) * creal(e2) + cimag(e2) * cimag(e2);
      double complex b1 = b1_3 - product[1][2][v2];
      double complex b0_2 = b0_3 - product[0][2][v2];
      for (int v1 = 0; v1 < 16; v1++) {
        double complex e1 = b1 - product[1][1][v1];
        double d1 = d2 + creal(e1) * creal(e1) + cimag(e1) * cimag(e1);
        double complex b0 = b0_2 - product[0][1][v1];
        for (int v0 = 0; v0 < 16; v0++) {
          double complex e0 = b0 - product[0][0][v0];
          double d0 = d1 + creal(e0) * creal(e0) + cimag(e0) * cimag(e0);
          if (d0 < best) {
            best = d0;
            best_u = (uint32_t)(v0 | v1 << 4 | v2 << 8 | v3 << 12);
          }
        }
      }
    }
  }
  if (best_metric) *best_metric = best;
  return best_u;
}

/* FLOATING-POINT WHITENING */
int ref_whiten(const double complex c[REF_MAX_RX][REF_MAX_RX], int rx, int layers,
               double complex h[REF_MAX_RX][REF_MAX_LAYERS], double complex *y) {
  double complex l[REF_MAX_RX][REF_MAX_RX];
  memset(l, 0, sizeof(l));
  for (int j = 0; j < rx; j++) {
    double pivot = creal(c[j][j]);
    for (int k = 0; k < j; k++) pivot -= creal(l[j][k] * conj(l[j][k]));
    if (pivot <= 0.0) return -1;
    l[j][j] = sqrt(pivot);
    for (int i = j + 1; i < rx; i++) {
      double complex sum = c[i][j];
      for (int k = 0; k < j; k++) sum -= l[i][k] * conj(l[j][k]);
      l[i][j] = sum / l[j][j];
    }
  }

  /* forward substitution, L x' = x, for y and each column of H */
  for (int i = 0; i < rx; i++) {
    for (int k = 0; k < i; k++) {
      y[i] -= l[i][k] * y[k];
      for (int col = 0; col < layers; col++) h[i][col] -= l[i][k] * h[k][col];
    }
    y[i] /= l[i][i];
    for (int col = 0; col < layers; col++) h[i][col] /= l[i][i];
  }
  return 0;
}

/* EXHAUSTIVE ML by H directly, 1 or 2 layers of 16-QAM */
uint32_t ref_ml16_small(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx, int layers,
                        const double complex *y) {
  double complex point[16];
  ml16_points(point);

  double best = INFINITY;
  uint32_t best_u = 0;
  for (uint32_t u = 0; u < (1u << (4 * layers)); u++) {
    double sum = 0.0;
    for (int r = 0; r < rx; r++) {
      double complex e = y[r];
      for (int k = 0; k < layers; k++) e -= h[r][k] * point[(u >> (4 * k)) & 15];
      sum += creal(e) * creal(e) + cimag(e) * cimag(e);
    }
    if (sum < best) {
      best = sum;
      best_u = u;
    }
  }
  return best_u;
}
