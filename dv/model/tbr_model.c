#include <stdlib.h>
#include <string.h>

#include "tbr_shell.h"

/* LIFE CYCLE */
tbr_model *tbr_model_new(int small)
{
  tbr_model *m = (tbr_model *)calloc(1, sizeof(*m));
  if (!m)
    return NULL;
  tbr_build_init(&m->build, small);
  tbr_model_reset(m);
  return m;
}

void tbr_model_free(tbr_model *m)
{
  if (!m)
    return;
  for (int c = 0; c < TBR_CARRIERS_ANY; c++)
    tbr_egr_free(&m->lane[c].egr);
  free(m);
}

void tbr_model_reset(tbr_model *m)
{
  tbr_build build = m->build;
  for (int c = 0; c < TBR_CARRIERS_ANY; c++)
    tbr_egr_free(&m->lane[c].egr);
  memset(m, 0, sizeof(*m));
  m->build = build;
  tbr_ing_reset(&m->ing);
  for (int c = 0; c < TBR_CARRIERS_ANY; c++) {
    tbr_pool_reset(&m->lane[c].pool);
    tbr_egr_init(&m->lane[c].egr);
  }
}

/* STREAMS */
void tbr_model_in_beat(tbr_model *m, const uint32_t tdata[8], int tlast, int tuser)
{
  if (m->beat_seen)
    tbr_cmd_new_cycle(m);
  m->beat_seen = 1;
  tbr_ing_beat(m, tdata, tlast ? 1 : 0, tuser);
}

void tbr_model_clock(tbr_model *m)
{
  tbr_cmd_new_cycle(m);
}

static int carrier_ok(const tbr_model *m, int carrier)
{
  return carrier >= 0 && carrier < m->build.carriers;
}

int tbr_model_out_pending(tbr_model *m, int carrier)
{
  if (!carrier_ok(m, carrier))
    return 0;
  const tbr_egress *e = &m->lane[carrier].egr;
  return (int)(e->beat_count - e->beat_read);
}

int tbr_model_out_pop(tbr_model *m, int carrier, uint32_t tdata[8], uint32_t *tkeep, int *tlast,
                      uint32_t *tuser)
{
  if (!carrier_ok(m, carrier))
    return 0;
  tbr_egress *e = &m->lane[carrier].egr;
  if (e->beat_read == e->beat_count)
    return 0;
  const tbr_beat *beat = &e->beats[e->beat_read++];
  memcpy(tdata, beat->tdata, sizeof(beat->tdata));
  *tkeep = beat->tkeep;
  *tlast = beat->tlast;
  *tuser = beat->tuser;
  return 1;
}

int tbr_model_re_flags(tbr_model *m, int carrier, int index, int *sat, int *rank_first,
                       int *cap_hit, int *last_byte_beat)
{
  if (!carrier_ok(m, carrier))
    return 0;
  const tbr_egress *e = &m->lane[carrier].egr;
  if (index < 0 || index >= e->flag_pending)
    return 0;
  const tbr_re_flag *flag = &e->flags[index];
  *sat = flag->sat;
  *rank_first = flag->rank_first;
  *cap_hit = flag->cap_hit;
  *last_byte_beat = (int)flag->beat;
  return 1;
}

/* DATAPATH */
static void make_tag(const tbr_model *m, const tbr_re *re, tbr_tag *tag)
{
  const tbr_lane *lane = &m->lane[re->job.carrier];
  const tbr_desc *d = &re->job.desc;

  memset(tag, 0, sizeof(*tag));
  tag->carrier = re->job.carrier;
  tag->slot = (int)(lane->re_count % TBR_REORDER_DEPTH);
  tag->symbol = d->symbol;
  tag->sc = re->pos.sc;
  tag->last = re->pos.last;
  tag->grp_first = re->pos.grp_first;
  tag->erased = re->pos.erased;
  tag->sat = re->pos.erased ? 0 : re->pos.sat;
  tag->layers = d->layers;
  tag->qam = d->qam;
  tag->list = d->list;
  tag->llr_shift = d->llr_shift;
  for (int k = 0; k < TBR_MAX_LAYERS_ANY; k++)
    tag->perm[k] = k;
  if (!re->pos.erased)
    for (int k = 0; k < m->build.max_layers; k++) {
      tag->rank[k] = lane->qr.rank[k];
      tag->perm[k] = lane->qr.perm[k];
    }
}

void tbr_model_re(tbr_model *m, const tbr_re *re, const tbr_grp *grp)
{
  const tbr_build *b = &m->build;
  int c = re->job.carrier;
  tbr_lane *lane = &m->lane[c];
  const tbr_desc *d = &re->job.desc;
  int rank_first = 0;
  tbr_tag tag;

  /* GROUP */
  if (!re->pos.erased && re->pos.grp_first) {
    tbr_grp white;
    if (tbr_irc_group(b, grp, &white, &lane->irc))
      tbr_cmd_irq(m, c, TBR_IRQ_PIVOT);
    tbr_qr_group(b, &white, &lane->qr);
    for (int k = 0; k < d->layers; k++)
      rank_first |= lane->qr.rank[k];
  }

  /* WHITENING */
  tbr_re white;
  tbr_irc_re(&lane->irc, re, &white);

  make_tag(m, &white, &tag);
  int slot = tag.slot;
  lane->re_count++;

  /* ERASED */
  if (re->pos.erased) {
    int8_t zero[TBR_MAX_LLR_BYTES] = {0};
    tbr_pool_dispatch(&lane->pool, b, d->symbol, slot, 2 * d->layers, d->cap, 1);
    if (re->pos.last)
      tbr_pool_job_end(&lane->pool);
    tbr_egr_put(m, c, &tag, 0, 0, zero, d->layers * d->qam);
    return;
  }

  /* ROTATION */
  tbr_lat_re lat;
  tbr_rot_re(b, &lane->qr, &white, &lat);

  /* SEARCH */
  tbr_search_job job;
  tbr_result res;
  memset(&job, 0, sizeof(job));
  memset(&res, 0, sizeof(res));
  job.tag = tag;
  job.cap = tbr_pool_dispatch(&lane->pool, b, d->symbol, slot, 2 * d->layers, d->cap, 0);
  if (re->pos.last)
    tbr_pool_job_end(&lane->pool);
  memcpy(job.y_hat_re, lat.y_hat_re, sizeof(job.y_hat_re));
  memcpy(job.y_hat_im, lat.y_hat_im, sizeof(job.y_hat_im));
  memcpy(job.r_diag, lat.r_diag, sizeof(job.r_diag));
  memcpy(job.r_off_re, lat.r_off_re, sizeof(job.r_off_re));
  memcpy(job.r_off_im, lat.r_off_im, sizeof(job.r_off_im));
  tbr_search_re(b, &job, &res);
  tbr_pool_refund(&lane->pool, slot, res.used);

  /* LLR */
  tbr_llr_rec llr;
  memset(&llr, 0, sizeof(llr));
  tbr_llr_re(b, &res, &llr);
  tbr_egr_put(m, c, &tag, res.cap_hit, rank_first, llr.llr, d->layers * d->qam);
}
