#ifndef TBR_BACK_H
#define TBR_BACK_H

#include "tbr_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

#define TBR_REORDER_DEPTH 128

/* EXPANSION POOL, one per carrier */
typedef struct {
  int open;                             /* a job has dispatched an RE */
  int symbol;                           /* symbol of that job */
  int surplus;                          /* S */
  int index;                            /* j, RE index within the job */
  int reserved[TBR_REORDER_DEPTH];      /* res[k] */
  int used[TBR_REORDER_DEPTH];          /* used[k], as refunded */
} tbr_pool;

/* Also on an abort of the carrier */
void tbr_pool_reset(tbr_pool *p);

/* Returns the cap of the RE, 0 for an erased RE. levels is 2 x layers. */
int tbr_pool_dispatch(tbr_pool *p, const tbr_build *b, int symbol, int slot, int levels,
                      int cap_desc, int erased);

/* Call after dispatching an RE that carries last, erased or not. The pool restarts
 * after every job even when the next job has the same symbol number. */
void tbr_pool_job_end(tbr_pool *p);

void tbr_pool_refund(tbr_pool *p, int slot, int used);

/* SEARCH AND LLRS */
void tbr_search_re(const tbr_build *b, const tbr_search_job *job, tbr_result *res);

/* res->count is 0 and res->tag.erased is set for an erased RE. */
void tbr_llr_re(const tbr_build *b, const tbr_result *res, tbr_llr_rec *out);

/* Label c_index of PAM value v on an axis of pam_bits bits */
int tbr_llr_label(int value, int pam_bits, int index);

#ifdef __cplusplus
}
#endif

#endif
