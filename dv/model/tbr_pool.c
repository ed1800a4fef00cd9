#include <string.h>

#include "tbr_back.h"

void tbr_pool_reset(tbr_pool *p) {
  memset(p, 0, sizeof(*p));
}

void tbr_pool_job_end(tbr_pool *p) {
  p->open = 0;
  p->surplus = 0;
  p->index = 0;
}

int tbr_pool_dispatch(tbr_pool *p, const tbr_build *b, int symbol, int slot, int levels,
                      int cap_desc, int erased) {
  /* A change of symbol without a job end can only mean the end was not reported. */
  if (p->open && symbol != p->symbol) tbr_pool_job_end(p);
  p->open = 1;
  p->symbol = symbol;

  int k = slot % TBR_REORDER_DEPTH;
  int cap = 0;
  int reserved = 0;

  if (!erased) {
    int bonus = p->surplus >> b->pool_share;
    if (bonus > b->pool_x_max) bonus = b->pool_x_max;
    cap = b->pool_base - levels - 1 + bonus;
    if (cap > cap_desc) cap = cap_desc;
    reserved = cap + levels + 1;

    int refund = 0;
    if (p->index >= TBR_REORDER_DEPTH) {
      refund = p->reserved[k] - 1 - p->used[k];
      if (refund < 0) refund = 0;
    }

    int surplus = p->surplus + b->pool_base - reserved + refund;
    p->surplus = surplus > b->pool_s_max ? b->pool_s_max : surplus;
  }

  p->reserved[k] = reserved;
  p->index++;
  return cap;
}

void tbr_pool_refund(tbr_pool *p, int slot, int used) {
  p->used[slot % TBR_REORDER_DEPTH] = used;
}
