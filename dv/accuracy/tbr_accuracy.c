#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tbr_chain.h"
#include "tbr_ref.h"

#define AMPLITUDE 2048.0   /* input LSB per unit of H and y */
#define LAYERS 4
#define RX 4

typedef struct {
  double complex h[REF_MAX_RX][REF_MAX_LAYERS];
  double complex y[REF_MAX_RX];
  int bits[REF_MAX_BITS];
  double n0;
} vector;

/* CHANNEL AND NOISE */
static void draw_vector(ref_rng *g, int qam, double snr_db, vector *v) {
  v->n0 = pow(10.0, -snr_db / 10.0);
  for (int r = 0; r < RX; r++)
    for (int l = 0; l < LAYERS; l++) v->h[r][l] = ref_rng_cgauss(g);
  for (int i = 0; i < LAYERS * qam; i++) v->bits[i] = (int)(ref_rng_next(g) & 1);
  for (int r = 0; r < RX; r++) {
    v->y[r] = sqrt(v->n0) * ref_rng_cgauss(g);
    for (int l = 0; l < LAYERS; l++) v->y[r] += v->h[r][l] * ref_qam_map(v->bits + l * qam, qam);
  }
}

static int32_t quantize(double x) {
  double q = floor(x * AMPLITUDE + 0.5);
  if (q > 32767) q = 32767;
  if (q < -32768) q = -32768;
  return (int32_t)q;
}

static void model_input(const vector *v, tbr_chain_input *in) {
  memset(in, 0, sizeof(*in));
  for (int r = 0; r < RX; r++) {
    for (int l = 0; l < LAYERS; l++) {
      in->h_re[r][l] = quantize(creal(v->h[r][l]));
      in->h_im[r][l] = quantize(cimag(v->h[r][l]));
    }
    in->y_re[r] = quantize(creal(v->y[r]));
    in->y_im[r] = quantize(cimag(v->y[r]));
  }
  in->sigma2 = (uint32_t)floor(v->n0 * AMPLITUDE * AMPLITUDE + 0.5);
}

static void chain_setup(tbr_chain *c, int qam, int shift, int list) {
  tbr_desc desc;
  memset(&desc, 0, sizeof(desc));
  desc.num_re = 3276;
  desc.layers = LAYERS;
  desc.rx = RX;
  desc.qam = qam;
  desc.group = 1;
  desc.list = list;
  desc.cap = 64;
  desc.llr_shift = shift;
  tbr_chain_init(c, 0, &desc);
}

typedef struct {
  long vectors, rank_flagged, cap_hits, used;
} chain_stats;

static void run_model(tbr_chain *c, const vector *v, tbr_llr_rec *llr, tbr_result *res_out,
                      chain_stats *st) {
  tbr_chain_input in;
  tbr_result res;
  model_input(v, &in);
  tbr_chain_re(c, &in, &res, llr);
  if (res_out) *res_out = res;
  st->vectors++;
  st->cap_hits += res.cap_hit;
  st->used += res.used;
  for (int k = 0; k < LAYERS; k++)
    if (res.tag.rank[k]) {
      st->rank_flagged++;
      break;
    }
}

/* Whether the leaf list holds the hypothesis u, layer l in bits [4l+3:4l] */
static int leaf_holds(const tbr_result *res, uint32_t u) {
  for (int i = 0; i < res->count; i++) {
    int match = 1;
    for (int k = 0; k < LAYERS; k++) {
      int nibble = (int)(u >> (4 * res->tag.perm[k])) & 15;
      int re_bits[2] = {nibble & 1, (nibble >> 2) & 1};
      int im_bits[2] = {(nibble >> 1) & 1, (nibble >> 3) & 1};
      match &= res->leaves[i].path[2 * k] == ref_pam_of_bits(re_bits, 2);
      match &= res->leaves[i].path[2 * k + 1] == ref_pam_of_bits(im_bits, 2);
    }
    if (match) return 1;
  }
  return 0;
}

/* HARD VECTOR ERROR RATE, 4x4 16-QAM */
static int run_ver(double snr_db, long count, uint64_t seed, int list) {
  ref_rng g;
  ref_rng_seed(&g, seed);
  tbr_chain chain;
  chain_setup(&chain, 4, 0, list);
  chain_stats st = {0};
  long model_errors = 0, ml_errors = 0;
  long extra_rank = 0, extra_missing_cap = 0, extra_missing = 0, extra_held = 0;

  for (long n = 0; n < count; n++) {
    vector v;
    draw_vector(&g, 4, snr_db, &v);

    tbr_llr_rec llr;
    tbr_result res;
    run_model(&chain, &v, &llr, &res, &st);
    int model_wrong = 0;
    for (int i = 0; i < LAYERS * 4; i++) model_wrong |= (llr.llr[i] < 0) != v.bits[i];
    model_errors += model_wrong;

    uint32_t u = ref_ml16_exhaustive(v.h, RX, v.y, NULL);
    int ml_wrong = 0;
    for (int i = 0; i < LAYERS * 4; i++) ml_wrong |= (int)((u >> i) & 1) != v.bits[i];
    ml_errors += ml_wrong;

    /* errors of the model alone, by cause */
    if (model_wrong && !ml_wrong) {
      int rank = 0;
      for (int k = 0; k < LAYERS; k++) rank |= res.tag.rank[k];
      if (rank)
        extra_rank++;
      else if (leaf_holds(&res, u))
        extra_held++;
      else if (res.cap_hit)
        extra_missing_cap++;
      else
        extra_missing++;
    }
  }
  printf("ver snr=%.2f vectors=%ld model=%ld ml=%ld rank=%ld cap=%ld used=%.2f extra_rank=%ld "
         "extra_missing_cap=%ld extra_missing=%ld extra_held=%ld\n",
         snr_db, count, model_errors, ml_errors, st.rank_flagged, st.cap_hits,
         (double)st.used / count, extra_rank, extra_missing_cap, extra_missing, extra_held);
  return 0;
}

/* LLR SIGNS, 4x4 64-QAM */
static int run_sign(double snr_db, long count, uint64_t seed, int shift) {
  ref_rng g;
  ref_rng_seed(&g, seed);
  tbr_chain chain;
  chain_setup(&chain, 6, shift, 16);
  chain_stats st = {0};
  long counted = 0, agree = 0, zero = 0;

  for (long n = 0; n < count; n++) {
    vector v;
    draw_vector(&g, 6, snr_db, &v);

    tbr_llr_rec llr;
    run_model(&chain, &v, &llr, NULL, &st);
    double ref[REF_MAX_BITS];
    ref_maxlog_sphere(v.h, RX, LAYERS, 6, v.y, v.n0, ref, NULL);

    for (int i = 0; i < LAYERS * 6; i++) {
      if (fabs(ref[i]) <= 1.0) continue;
      counted++;
      zero += llr.llr[i] == 0;
      agree += (llr.llr[i] > 0 && ref[i] > 0) || (llr.llr[i] < 0 && ref[i] < 0);
    }
  }
  printf("sign snr=%.2f vectors=%ld counted=%ld agree=%ld zero=%ld rank=%ld cap=%ld used=%.2f\n",
         snr_db, count, counted, agree, zero, st.rank_flagged, st.cap_hits,
         (double)st.used / count);
  return 0;
}

/* REFERENCES AGAINST EACH OTHER */
static int run_selfcheck(long count, uint64_t seed) {
  ref_rng g;
  ref_rng_seed(&g, seed);
  long bad_llr16 = 0, bad_hard16 = 0, bad_llr64 = 0, bad_direct16 = 0;

  for (long n = 0; n < count; n++) {
    vector v;
    draw_vector(&g, 4, 14.0, &v);
    double exhaustive[16], sphere[16];
    int hard[16];
    ref_ml16_maxlog(v.h, RX, v.y, v.n0, exhaustive);
    ref_maxlog_sphere(v.h, RX, LAYERS, 4, v.y, v.n0, sphere, hard);
    uint32_t u = ref_ml16_exhaustive(v.h, RX, v.y, NULL);
    bad_direct16 += u != ref_ml16_direct(v.h, RX, v.y, NULL);
    for (int i = 0; i < 16; i++) {
      bad_llr16 += fabs(exhaustive[i] - sphere[i]) > 1e-3 * fmax(1.0, fabs(exhaustive[i]));
      bad_hard16 += (int)((u >> i) & 1) != hard[i];
    }
  }

  for (long n = 0; n < count / 4; n++) {
    vector v;
    draw_vector(&g, 6, 24.0, &v);
    double bestfirst[24], sphere[24];
    ref_list_stats st;
    ref_maxlog_sphere(v.h, RX, LAYERS, 6, v.y, v.n0, sphere, NULL);
    ref_maxlog_bestfirst(v.h, RX, LAYERS, 6, v.y, v.n0, 100000000, bestfirst, NULL, &st);
    for (int i = 0; i < 24; i++)
      bad_llr64 += !st.complete || fabs(bestfirst[i] - sphere[i]) > 1e-6 * fmax(1.0, fabs(sphere[i]));
  }
  printf("selfcheck vectors=%ld llr16=%ld hard16=%ld llr64=%ld direct16=%ld\n", count, bad_llr16,
         bad_hard16, bad_llr64, bad_direct16);
  return bad_llr16 || bad_hard16 || bad_llr64 || bad_direct16;
}

int main(int argc, char **argv) {
  if (argc >= 5 && !strcmp(argv[1], "ver"))
    return run_ver(atof(argv[2]), atol(argv[3]), strtoull(argv[4], NULL, 0),
                   argc >= 6 ? atoi(argv[5]) : 16);
  if (argc >= 6 && !strcmp(argv[1], "sign"))
    return run_sign(atof(argv[2]), atol(argv[3]), strtoull(argv[4], NULL, 0), atoi(argv[5]));
  if (argc >= 4 && !strcmp(argv[1], "selfcheck"))
    return run_selfcheck(atol(argv[2]), strtoull(argv[3], NULL, 0));
  fprintf(stderr, "usage: %s ver SNR VECTORS SEED [LIST] | sign SNR VECTORS SEED SHIFT | "
                  "selfcheck VECTORS SEED\n", argv[0]);
  return 2;
}
