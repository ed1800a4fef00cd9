#ifndef TBR_REF_H
#define TBR_REF_H

#include <complex.h>
#include <stdint.h>

#define REF_MAX_LAYERS 4
#define REF_MAX_RX 4
#define REF_MAX_BITS (REF_MAX_LAYERS * 10)

/* RANDOM NUMBERS */
typedef struct {
  uint64_t state;
} ref_rng;

void ref_rng_seed(ref_rng *g, uint64_t seed);
uint64_t ref_rng_next(ref_rng *g);
double ref_rng_uniform(ref_rng *g);
double complex ref_rng_cgauss(ref_rng *g);   /* unit complex variance */

/* TS 38.211 MAPPING */
int ref_pam_of_bits(const int *axis_bits, int m);   /* odd integer */
double ref_qam_scale(int qam);                      /* c_M */
double complex ref_qam_map(const int *bits, int qam);

/* EXHAUSTIVE ML, 4 layers of 16-QAM, by the triangular form or by H directly */
uint32_t ref_ml16_direct(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx,
                         const double complex *y, double *best_metric);
uint32_t ref_ml16_exhaustive(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx,
                             const double complex *y, double *best_metric);
void ref_ml16_maxlog(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx,
                     const double complex *y, double n0, double *llr);

/* UNBOUNDED BEST-FIRST LIST MAX-LOG */
typedef struct {
  long pops;
  long leaves;
  int complete;   /* every bit found its counter-hypothesis */
} ref_list_stats;

void ref_maxlog_bestfirst(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx, int layers,
                          int qam, const double complex *y, double n0, long max_pops,
                          double *llr, int *hard_bits, ref_list_stats *stats);

/* EXACT MAX-LOG by one depth-first search per bit with the bit held to its counter value */
long ref_maxlog_sphere(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx, int layers,
                       int qam, const double complex *y, double n0, double *llr, int *hard_bits);

/* FLOATING-POINT WHITENING of H and y by the Cholesky factor of c, -1 if c is not
 * positive definite */
int ref_whiten(const double complex c[REF_MAX_RX][REF_MAX_RX], int rx, int layers,
               double complex h[REF_MAX_RX][REF_MAX_LAYERS], double complex *y);

/* EXHAUSTIVE ML by H directly, 1 or 2 layers of 16-QAM */
uint32_t ref_ml16_small(const double complex h[REF_MAX_RX][REF_MAX_LAYERS], int rx, int layers,
                        const double complex *y);

#endif
