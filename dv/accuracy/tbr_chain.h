#ifndef TBR_CHAIN_H
#define TBR_CHAIN_H

#include "tbr_back.h"
#include "tbr_front.h"
#include "tbr_model_types.h"

/* One symbol of one carrier, every RE with its own channel (group of 1) */
typedef struct {
  tbr_build build;
  tbr_pool pool;
  tbr_irc_state irc;
  tbr_desc desc;
  uint32_t re_count;
  int next_sc;
  int pivot_flag;             /* of the last RE's group */
  tbr_search_job job;         /* of the last RE */
} tbr_chain;

typedef struct {
  int32_t h_re[TBR_MAX_RX][TBR_MAX_LAYERS_ANY], h_im[TBR_MAX_RX][TBR_MAX_LAYERS_ANY];
  int32_t y_re[TBR_MAX_RX], y_im[TBR_MAX_RX];
  uint32_t sigma2;
  tbr_cov cov;                /* used when the descriptor has irc=1 */
} tbr_chain_input;

void tbr_chain_init(tbr_chain *c, int small, const tbr_desc *desc);
void tbr_chain_re(tbr_chain *c, const tbr_chain_input *in, tbr_result *res, tbr_llr_rec *llr);

#endif
