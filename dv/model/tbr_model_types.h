/* Records of the Tiburon-MIMO reference model, mirroring the RTL package. */
#ifndef TBR_MODEL_TYPES_H
#define TBR_MODEL_TYPES_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TBR_MAX_LAYERS_ANY 4
#define TBR_MAX_LEVELS_ANY 8
#define TBR_MAX_RX 4
#define TBR_MAX_LEAVES_ANY 16
#define TBR_MAX_LLR_BYTES 40

/* BUILD */
typedef struct {
  int small;         /* 0 large, 1 small */
  int engines;
  int max_layers;
  int max_qam;       /* bits per QAM symbol */
  int carriers;
  int list_ab;
  int list_e;
  int leaf_max;
  int pool_base;
  int pool_x_max;
  int pool_s_max;
  int pool_share;
} tbr_build;

void tbr_build_init(tbr_build *b, int small);

/* DESCRIPTOR AND JOB */
typedef struct {
  int symbol, first_sc, num_re, layers, rx, qam, group, list, cap, irc, llr_shift;
} tbr_desc;

typedef struct {
  int carrier;
  int job;
  tbr_desc desc;
} tbr_job;

typedef struct {
  int sc;
  int last;
  int grp_first;
  int erased;
  int sat;
  int group_id;
} tbr_re_pos;

/* LATTICE RE: output of the front end, Q9.6 values */
typedef struct {
  tbr_job job;
  tbr_re_pos pos;
  int32_t y_hat_re[TBR_MAX_LAYERS_ANY], y_hat_im[TBR_MAX_LAYERS_ANY];
  int32_t r_diag[TBR_MAX_LAYERS_ANY];
  int32_t r_off_re[TBR_MAX_LAYERS_ANY][TBR_MAX_LAYERS_ANY];  /* [k][j], j > k */
  int32_t r_off_im[TBR_MAX_LAYERS_ANY][TBR_MAX_LAYERS_ANY];
  int perm[TBR_MAX_LAYERS_ANY];   /* original layer of sorted position k */
  int rank[TBR_MAX_LAYERS_ANY];   /* by sorted position */
} tbr_lat_re;

/* TAG of a dispatched RE */
typedef struct {
  int carrier, stale, slot, symbol, sc, last, grp_first, erased, sat;
  int rank[TBR_MAX_LAYERS_ANY];
  int perm[TBR_MAX_LAYERS_ANY];
  int layers, qam, list, llr_shift;
} tbr_tag;

/* SEARCH JOB AND RESULT */
typedef struct {
  tbr_tag tag;
  int cap;
  int32_t y_hat_re[TBR_MAX_LAYERS_ANY], y_hat_im[TBR_MAX_LAYERS_ANY];
  int32_t r_diag[TBR_MAX_LAYERS_ANY];
  int32_t r_off_re[TBR_MAX_LAYERS_ANY][TBR_MAX_LAYERS_ANY];
  int32_t r_off_im[TBR_MAX_LAYERS_ANY][TBR_MAX_LAYERS_ANY];
} tbr_search_job;

typedef struct {
  int path[TBR_MAX_LEVELS_ANY];   /* odd-integer PAM by real level */
  uint32_t approx;
  uint32_t exact;
  uint32_t tie;
} tbr_leaf;

typedef struct {
  tbr_tag tag;
  int count;
  tbr_leaf leaves[TBR_MAX_LEAVES_ANY];   /* sorted by approx, then tie */
  int cap_hit;
  int used;
  int cap;
} tbr_result;

/* LLRs of one RE in output order */
typedef struct {
  tbr_tag tag;
  int cap_hit;
  int nbytes;
  int8_t llr[TBR_MAX_LLR_BYTES];
} tbr_llr_rec;

/* INPUT RECORDS: grp_rec_t and re_rec_t */
typedef struct {
  uint32_t diag[TBR_MAX_RX];                    /* unsigned */
  int32_t off_re[6], off_im[6];                 /* (0,1) (0,2) (0,3) (1,2) (1,3) (2,3) */
} tbr_cov;

typedef struct {
  tbr_job job;
  int group_id;
  int32_t h_re[TBR_MAX_RX][TBR_MAX_LAYERS_ANY];   /* h[rx][layer], s16 */
  int32_t h_im[TBR_MAX_RX][TBR_MAX_LAYERS_ANY];
  tbr_cov cov;
  uint32_t sigma2;
} tbr_grp;

typedef struct {
  tbr_job job;
  tbr_re_pos pos;
  int32_t y_re[TBR_MAX_RX], y_im[TBR_MAX_RX];     /* s16 */
} tbr_re;

/* SORTED DECOMPOSITION: qr_rec_t */
typedef struct {
  tbr_job job;
  int group_id;
  int32_t r_diag[TBR_MAX_LAYERS_ANY];
  int32_t r_off_re[TBR_MAX_LAYERS_ANY][TBR_MAX_LAYERS_ANY];  /* [k][j], j > k */
  int32_t r_off_im[TBR_MAX_LAYERS_ANY][TBR_MAX_LAYERS_ANY];
  int32_t g_re[TBR_MAX_LAYERS_ANY][TBR_MAX_RX];             /* g[k][rx] */
  int32_t g_im[TBR_MAX_LAYERS_ANY][TBR_MAX_RX];
  int shift;                                                 /* group shift e of G */
  int perm[TBR_MAX_LAYERS_ANY];
  int rank[TBR_MAX_LAYERS_ANY];
} tbr_qr_rec;

#ifdef __cplusplus
}
#endif

#endif
