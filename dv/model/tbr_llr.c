#include <stdint.h>
#include <string.h>

#include "tbr_back.h"

#define NORM_MASK ((1u << 14) - 1)
#define PROD_MASK ((1u << 30) - 1)
#define CORR_MASK ((1u << 21) - 1)
#define DIFF_MAX ((1 << 18) - 1)
#define ATT_SHIFT 2
#define LLR_MAG_MAX 127

static const uint32_t rescore_k[11] = {0, 0, 32768, 0, 6554, 0, 1560, 0, 386, 0, 96};

/* PAM LABELS */
int tbr_llr_label(int value, int pam_bits, int index) {
  if (index == 0) return value < 0;
  int a = value < 0 ? -value : value;
  int c = 0;
  for (int j = 1; j <= index; j++) {
    int t = 1 << (pam_bits - j);
    c = a > t;
    a = a > t ? a - t : t - a;
  }
  return c;
}

static int pam_field(int value, const tbr_build *b) {
  int width = b->max_qam / 2 + 1;
  int mask = (1 << width) - 1;
  int raw = value & mask;
  return raw & (1 << (width - 1)) ? raw - (1 << width) : raw;
}

/* RESCORED METRIC in units of 2^-8 */
static int64_t rescore(const tbr_build *b, const tbr_leaf *leaf, int levels, int qam) {
  uint32_t norm = 0;
  for (int l = 0; l < levels; l++) {
    int s = pam_field(leaf->path[l], b);
    norm += (uint32_t)(s * s);
  }
  norm &= NORM_MASK;

  uint32_t prod = (norm * rescore_k[qam]) & PROD_MASK;
  uint32_t corr = ((prod + 128u) >> 8) & CORR_MASK;
  uint32_t exact = leaf->exact & 0xFFFFFFu;
  return (int64_t)exact * 16 - (int64_t)corr;
}

static int before(int64_t m_a, uint32_t tie_a, int index_a, int64_t m_b, uint32_t tie_b,
                  int index_b) {
  if (m_a != m_b) return m_a < m_b;
  if (tie_a != tie_b) return tie_a < tie_b;
  return index_a < index_b;
}

void tbr_llr_re(const tbr_build *b, const tbr_result *res, tbr_llr_rec *out) {
  const tbr_tag *tag = &res->tag;
  int layers = tag->layers;
  int qam = tag->qam;
  int pam_bits = qam / 2;

  memset(out, 0, sizeof(*out));
  out->tag = *tag;
  out->nbytes = layers * qam;
  out->cap_hit = tag->erased ? 0 : res->cap_hit;

  int count = res->count < b->leaf_max ? res->count : b->leaf_max;
  if (tag->erased || count <= 0) return;
  if (layers < 1 || layers > TBR_MAX_LAYERS_ANY || qam < 2 || qam > 10 || (qam & 1)) return;

  /* BEST LEAF */
  int64_t m[TBR_MAX_LEAVES_ANY];
  int best = 0;
  for (int i = 0; i < count; i++) {
    m[i] = rescore(b, &res->leaves[i], 2 * layers, qam);
    if (i > 0 && before(m[i], res->leaves[i].tie, i, m[best], res->leaves[best].tie, best))
      best = i;
  }

  int32_t diff[TBR_MAX_LEAVES_ANY];
  for (int i = 0; i < count; i++) {
    int64_t d = m[i] - m[best];
    diff[i] = d > DIFF_MAX ? DIFF_MAX : (int32_t)d;
  }

  /* PER BIT */
  for (int k = 0; k < layers; k++) {
    for (int j = 0; j < qam; j++) {
      int level = 2 * k + (j & 1);
      int label_index = j / 2;
      int best_label =
          tbr_llr_label(pam_field(res->leaves[best].path[level], b), pam_bits, label_index);

      int32_t distance = DIFF_MAX;
      for (int i = 0; i < count; i++) {
        int label = tbr_llr_label(pam_field(res->leaves[i].path[level], b), pam_bits, label_index);
        if (label != best_label && diff[i] < distance) distance = diff[i];
      }

      int shift = tag->llr_shift;
      int mag = (distance + (1 << (3 + shift))) >> (4 + shift);
      if (mag > LLR_MAG_MAX) mag = LLR_MAG_MAX;
      if (tag->sat) mag >>= ATT_SHIFT;
      int llr = best_label ? -mag : mag;
      if (tag->rank[k]) llr = 0;

      int layer = tag->perm[k];
      if (layer >= 0 && layer < layers) out->llr[layer * qam + j] = (int8_t)llr;
    }
  }
}
