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

static int32_t quantize(double x, double amplitude) {
  double q = floor(x * amplitude + 0.5);
  if (q > 32767) q = 32767;
  if (q < -32768) q = -32768;
  return (int32_t)q;
}

static void model_input(const vector *v, tbr_chain_input *in) {
  memset(in, 0, sizeof(*in));
  for (int r = 0; r < RX; r++) {
    for (int l = 0; l < LAYERS; l++) {
      in->h_re[r][l] = quantize(creal(v->h[r][l]), AMPLITUDE);
      in->h_im[r][l] = quantize(cimag(v->h[r][l]), AMPLITUDE);
    }
    in->y_re[r] = quantize(creal(v->y[r]), AMPLITUDE);
    in->y_im[r] = quantize(cimag(v->y[r]), AMPLITUDE);
  }
  in->sigma2 = (uint32_t)floor(v->n0 * AMPLITUDE * AMPLITUDE + 0.5);
}

static void chain_setup(tbr_chain *c, int layers, int qam, int shift, int list, int irc) {
  tbr_desc desc;
  memset(&desc, 0, sizeof(desc));
  desc.num_re = 3276;
  desc.layers = layers;
  desc.rx = RX;
  desc.qam = qam;
  desc.group = 1;
  desc.list = list;
  desc.cap = 64;
  desc.llr_shift = shift;
  desc.irc = irc;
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

/* Lattice path of hypothesis u (layer l in bits [4l+3:4l]) by sorted position */
static void path_of(const tbr_tag *tag, uint32_t u, int *path) {
  for (int k = 0; k < tag->layers; k++) {
    int nibble = (int)(u >> (4 * tag->perm[k])) & 15;
    int re_bits[2] = {nibble & 1, (nibble >> 2) & 1};
    int im_bits[2] = {(nibble >> 1) & 1, (nibble >> 3) & 1};
    path[2 * k] = ref_pam_of_bits(re_bits, 2);
    path[2 * k + 1] = ref_pam_of_bits(im_bits, 2);
  }
}

static int leaf_holds(const tbr_result *res, const int *path) {
  for (int i = 0; i < res->count; i++)
    if (!memcmp(res->leaves[i].path, path, sizeof(int) * 2 * res->tag.layers)) return 1;
  return 0;
}

/* EXACT METRICS ON THE MODEL'S OWN LATTICE
 *
 * The lattice comes from the augmented QR, so its metric carries the MMSE term
 * c_M^2 |s|^2. It is taken off with tbr_llr's constant for 16-QAM (6554, that
 * is 2^16 c_M^2), in units of 2^-16. Every layer adds 18 x 6554, the largest
 * term, to keep the partial metrics non-decreasing for the pruning. */
#define MMSE_K16 6554

static void residual(const tbr_search_job *job, int k, const int *path, int64_t *b_re,
                     int64_t *b_im) {
  *b_re = job->y_hat_re[k];
  *b_im = job->y_hat_im[k];
  for (int j = k + 1; j < job->tag.layers; j++) {
    *b_re -= (int64_t)job->r_off_re[k][j] * path[2 * j] - (int64_t)job->r_off_im[k][j] * path[2 * j + 1];
    *b_im -= (int64_t)job->r_off_re[k][j] * path[2 * j + 1] + (int64_t)job->r_off_im[k][j] * path[2 * j];
  }
}

static int64_t layer_term(const tbr_search_job *job, int k, const int *path) {
  int64_t b_re, b_im, r = job->r_diag[k] > 1 ? job->r_diag[k] : 1;
  residual(job, k, path, &b_re, &b_im);
  int64_t e_re = b_re - r * path[2 * k], e_im = b_im - r * path[2 * k + 1];
  int64_t norm = path[2 * k] * path[2 * k] + path[2 * k + 1] * path[2 * k + 1];
  return 16 * (e_re * e_re + e_im * e_im) + MMSE_K16 * (18 - norm);
}

static int64_t lattice_metric(const tbr_search_job *job, const int *path) {
  int64_t sum = 0;
  for (int k = 0; k < job->tag.layers; k++) sum += layer_term(job, k, path);
  return sum;
}

static void lattice_descend(const tbr_search_job *job, int k, int64_t ped, int *path,
                            int64_t *best) {
  for (int v = 0; v < 16; v++) {
    path[2 * k] = 2 * (v & 3) - 3;
    path[2 * k + 1] = 2 * (v >> 2) - 3;
    int64_t next = ped + layer_term(job, k, path);
    if (next >= *best) continue;
    if (k == 0)
      *best = next;
    else
      lattice_descend(job, k - 1, next, path, best);
  }
}

static int64_t lattice_best(const tbr_search_job *job) {
  int path[TBR_MAX_LEVELS_ANY];
  int64_t best = INT64_MAX;
  lattice_descend(job, job->tag.layers - 1, 0, path, &best);
  return best;
}

/* HARD VECTOR ERROR RATE, 4x4 16-QAM
 *
 * A vector that the model gets wrong and ML gets right is put down to the
 * first of these causes that applies: a rank-flagged layer; the ML point no
 * longer the best on the model's own R and y-hat (rounding); the ML point not
 * among the leaves after a cap hit (cap) or without one (ordering); the ML
 * point among the leaves but not chosen (rescoring). */
static int run_ver(double snr_db, long count, uint64_t seed, int list) {
  ref_rng g;
  ref_rng_seed(&g, seed);
  tbr_chain chain;
  chain_setup(&chain, LAYERS, 4, 0, list, 0);
  chain_stats st = {0};
  long model_errors = 0, ml_errors = 0;
  long extra_rank = 0, extra_rounding = 0, extra_cap = 0, extra_ordering = 0, extra_rescoring = 0;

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

    if (model_wrong && !ml_wrong) {
      int rank = 0, path[TBR_MAX_LEVELS_ANY];
      for (int k = 0; k < LAYERS; k++) rank |= res.tag.rank[k];
      path_of(&res.tag, u, path);
      if (rank)
        extra_rank++;
      else if (lattice_metric(&chain.job, path) > lattice_best(&chain.job))
        extra_rounding++;
      else if (leaf_holds(&res, path))
        extra_rescoring++;
      else if (res.cap_hit)
        extra_cap++;
      else
        extra_ordering++;
    }
  }
  printf("ver snr=%.2f vectors=%ld model=%ld ml=%ld rank=%ld cap=%ld used=%.2f extra_rank=%ld "
         "extra_rounding=%ld extra_cap=%ld extra_ordering=%ld extra_rescoring=%ld\n",
         snr_db, count, model_errors, ml_errors, st.rank_flagged, st.cap_hits,
         (double)st.used / count, extra_rank, extra_rounding, extra_cap, extra_ordering,
         extra_rescoring);
  return 0;
}

/* LLR SIGNS, 4x4 64-QAM */
static int run_sign(double snr_db, long count, uint64_t seed, int shift) {
  ref_rng g;
  ref_rng_seed(&g, seed);
  tbr_chain chain;
  chain_setup(&chain, LAYERS, 6, shift, 16, 0);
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

/* WHITENING, 2 layers of 16-QAM and one 16-QAM interferer on 4 antennas */
#define WHITE_LAYERS 2
#define WHITE_RMS 4096.0   /* input LSB of the received power, per antenna */

typedef struct {
  double complex h[REF_MAX_RX][REF_MAX_LAYERS];
  double complex y[REF_MAX_RX];
  double complex c[REF_MAX_RX][REF_MAX_RX];   /* interference plus noise */
  int bits[REF_MAX_BITS];
} white_vector;

static void draw_white(ref_rng *g, double snr_db, double inr_db, white_vector *v) {
  double n0 = pow(10.0, -snr_db / 10.0);
  double power = n0 * pow(10.0, inr_db / 10.0);
  double complex gain[REF_MAX_RX];
  int interferer_bits[4];
  memset(v, 0, sizeof(*v));
  for (int r = 0; r < RX; r++) {
    for (int l = 0; l < WHITE_LAYERS; l++) v->h[r][l] = ref_rng_cgauss(g);
    gain[r] = sqrt(power) * ref_rng_cgauss(g);
  }
  for (int i = 0; i < WHITE_LAYERS * 4; i++) v->bits[i] = (int)(ref_rng_next(g) & 1);
  for (int i = 0; i < 4; i++) interferer_bits[i] = (int)(ref_rng_next(g) & 1);
  double complex interferer = ref_qam_map(interferer_bits, 4);
  for (int r = 0; r < RX; r++) {
    v->y[r] = sqrt(n0) * ref_rng_cgauss(g) + gain[r] * interferer;
    for (int l = 0; l < WHITE_LAYERS; l++) v->y[r] += v->h[r][l] * ref_qam_map(v->bits + 4 * l, 4);
    for (int j = 0; j < RX; j++) v->c[r][j] = gain[r] * conj(gain[j]) + (r == j ? n0 : 0.0);
  }
}

static int32_t quantize32(double x) {
  double q = floor(x + 0.5);
  if (q > 2147483647.0) q = 2147483647.0;
  if (q < -2147483648.0) q = -2147483648.0;
  return (int32_t)q;
}

/* Returns 1 when a received sample clips */
static int white_input(const white_vector *v, double amplitude, tbr_chain_input *in) {
  static const int pair[6][2] = {{0, 1}, {0, 2}, {0, 3}, {1, 2}, {1, 3}, {2, 3}};
  double scale = amplitude * amplitude, trace = 0.0;
  int clipped = 0;
  memset(in, 0, sizeof(*in));
  for (int r = 0; r < RX; r++) {
    for (int l = 0; l < WHITE_LAYERS; l++) {
      in->h_re[r][l] = quantize(creal(v->h[r][l]), amplitude);
      in->h_im[r][l] = quantize(cimag(v->h[r][l]), amplitude);
    }
    in->y_re[r] = quantize(creal(v->y[r]), amplitude);
    in->y_im[r] = quantize(cimag(v->y[r]), amplitude);
    clipped |= abs(in->y_re[r]) >= 32767 || abs(in->y_im[r]) >= 32767;
    double d = floor(creal(v->c[r][r]) * scale + 0.5);
    in->cov.diag[r] = d > 4294967295.0 ? 4294967295u : (uint32_t)d;
    trace += in->cov.diag[r];
  }
  for (int n = 0; n < 6; n++) {
    double complex c = v->c[pair[n][0]][pair[n][1]] * scale;
    in->cov.off_re[n] = quantize32(creal(c));
    in->cov.off_im[n] = quantize32(cimag(c));
  }
  in->sigma2 = (uint32_t)floor(trace / RX + 0.5);
  return clipped;
}

static int hard_wrong(const tbr_llr_rec *llr, const int *bits, int count) {
  int wrong = 0;
  for (int i = 0; i < count; i++) wrong |= (llr->llr[i] < 0) != bits[i];
  return wrong;
}

/* The model runs with irc=1 and irc=0 on the same vectors. Without irc the
 * header carries the mean of the covariance diagonal as sigma squared, as a
 * receiver that estimates one noise level would. */
static int run_white(double snr_db, double inr_db, long count, uint64_t seed) {
  ref_rng g;
  ref_rng_seed(&g, seed);
  tbr_chain with_irc, without_irc;
  chain_setup(&with_irc, WHITE_LAYERS, 4, 0, 16, 1);
  chain_setup(&without_irc, WHITE_LAYERS, 4, 0, 16, 0);
  double n0 = pow(10.0, -snr_db / 10.0);
  double amplitude = WHITE_RMS / sqrt(WHITE_LAYERS + n0 * (1.0 + pow(10.0, inr_db / 10.0)));
  long ref_errors = 0, irc_errors = 0, plain_errors = 0, pivots = 0, clipped = 0, failed = 0;

  for (long n = 0; n < count; n++) {
    white_vector v;
    draw_white(&g, snr_db, inr_db, &v);

    tbr_chain_input in;
    tbr_llr_rec llr;
    tbr_result res;
    clipped += white_input(&v, amplitude, &in);
    tbr_chain_re(&with_irc, &in, &res, &llr);
    irc_errors += hard_wrong(&llr, v.bits, WHITE_LAYERS * 4);
    pivots += with_irc.pivot_flag;
    tbr_chain_re(&without_irc, &in, &res, &llr);
    plain_errors += hard_wrong(&llr, v.bits, WHITE_LAYERS * 4);

    if (ref_whiten(v.c, RX, WHITE_LAYERS, v.h, v.y)) {
      failed++;
      ref_errors++;
      continue;
    }
    uint32_t u = ref_ml16_small(v.h, RX, WHITE_LAYERS, v.y);
    int wrong = 0;
    for (int i = 0; i < WHITE_LAYERS * 4; i++) wrong |= (int)((u >> i) & 1) != v.bits[i];
    ref_errors += wrong;
  }
  printf("white snr=%.2f inr=%.2f vectors=%ld ref=%ld irc1=%ld irc0=%ld pivot=%ld clipped=%ld "
         "singular=%ld\n", snr_db, inr_db, count, ref_errors, irc_errors, plain_errors, pivots,
         clipped, failed);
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
  /* 2-layer ML against the search, and W C W^H against the identity */
  long bad_small16 = 0, bad_white = 0;
  for (long n = 0; n < count; n++) {
    white_vector v;
    draw_white(&g, 10.0, 20.0, &v);
    double sphere[8];
    int hard[8];
    uint32_t u = ref_ml16_small(v.h, RX, WHITE_LAYERS, v.y);
    ref_maxlog_sphere(v.h, RX, WHITE_LAYERS, 4, v.y, 0.1, sphere, hard);
    int wrong = 0;
    for (int i = 0; i < 8; i++) wrong |= (int)((u >> i) & 1) != hard[i];
    bad_small16 += wrong;

    double complex x[REF_MAX_RX][REF_MAX_LAYERS], xt[REF_MAX_RX][REF_MAX_LAYERS], y[REF_MAX_RX] = {0};
    for (int r = 0; r < RX; r++)
      for (int j = 0; j < RX; j++) x[r][j] = v.c[r][j];
    int singular = ref_whiten(v.c, RX, RX, x, y);
    for (int r = 0; r < RX; r++)
      for (int j = 0; j < RX; j++) xt[r][j] = conj(x[j][r]);
    singular |= ref_whiten(v.c, RX, RX, xt, y);
    double off = 0.0;
    for (int r = 0; r < RX; r++)
      for (int j = 0; j < RX; j++) off = fmax(off, cabs(xt[r][j] - (r == j ? 1.0 : 0.0)));
    bad_white += singular || off > 1e-6;
  }
  printf("selfcheck vectors=%ld llr16=%ld hard16=%ld llr64=%ld direct16=%ld small16=%ld white=%ld\n",
         count, bad_llr16, bad_hard16, bad_llr64, bad_direct16, bad_small16, bad_white);
  return bad_llr16 || bad_hard16 || bad_llr64 || bad_direct16 || bad_small16 || bad_white;
}

int main(int argc, char **argv) {
  if (argc >= 5 && !strcmp(argv[1], "ver"))
    return run_ver(atof(argv[2]), atol(argv[3]), strtoull(argv[4], NULL, 0),
                   argc >= 6 ? atoi(argv[5]) : 16);
  if (argc >= 6 && !strcmp(argv[1], "sign"))
    return run_sign(atof(argv[2]), atol(argv[3]), strtoull(argv[4], NULL, 0), atoi(argv[5]));
  if (argc >= 6 && !strcmp(argv[1], "white"))
    return run_white(atof(argv[2]), atof(argv[3]), atol(argv[4]), strtoull(argv[5], NULL, 0));
  if (argc >= 4 && !strcmp(argv[1], "selfcheck"))
    return run_selfcheck(atol(argv[2]), strtoull(argv[3], NULL, 0));
  fprintf(stderr, "usage: %s ver SNR VECTORS SEED [LIST] | sign SNR VECTORS SEED SHIFT | "
                  "white SNR INR VECTORS SEED | selfcheck VECTORS SEED\n", argv[0]);
  return 2;
}
