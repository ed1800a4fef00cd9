#include "tbr_chain.h"

#include <string.h>

void tbr_chain_init(tbr_chain *c, int small, const tbr_desc *desc) {
  memset(c, 0, sizeof(*c));
  tbr_build_init(&c->build, small);
  tbr_pool_reset(&c->pool);
  c->desc = *desc;
  c->desc.group = 1;
  c->next_sc = desc->first_sc;
}

void tbr_chain_re(tbr_chain *c, const tbr_chain_input *in, tbr_result *res, tbr_llr_rec *llr) {
  const tbr_desc *d = &c->desc;
  int index = c->next_sc - d->first_sc;
  int levels = 2 * d->layers;
  int slot = (int)(c->re_count % TBR_REORDER_DEPTH);

  /* GROUP */
  tbr_grp grp;
  memset(&grp, 0, sizeof(grp));
  grp.job.carrier = 0;
  grp.job.desc = *d;
  grp.group_id = index & 15;
  memcpy(grp.h_re, in->h_re, sizeof(grp.h_re));
  memcpy(grp.h_im, in->h_im, sizeof(grp.h_im));
  grp.sigma2 = in->sigma2;
  if (d->irc) grp.cov = in->cov;

  tbr_grp white_grp;
  tbr_qr_rec qr;
  c->pivot_flag = tbr_irc_group(&c->build, &grp, &white_grp, &c->irc);
  tbr_qr_group(&c->build, &white_grp, &qr);

  /* RE */
  tbr_re re;
  memset(&re, 0, sizeof(re));
  re.job = grp.job;
  re.pos.sc = c->next_sc;
  re.pos.last = index == d->num_re - 1;
  re.pos.grp_first = 1;
  re.pos.group_id = grp.group_id;
  for (int r = 0; r < TBR_MAX_RX; r++) {
    re.y_re[r] = in->y_re[r];
    re.y_im[r] = in->y_im[r];
    int sat_re = 0, sat_im = 0;
    tbr_ing_scale(in->y_re[r], 0, &sat_re);
    tbr_ing_scale(in->y_im[r], 0, &sat_im);
    if (r < d->rx && (sat_re || sat_im)) re.pos.sat = 1;
  }

  tbr_re white_re;
  tbr_lat_re lat;
  tbr_irc_re(&c->irc, &re, &white_re);
  tbr_rot_re(&c->build, &qr, &white_re, &lat);

  /* DISPATCH */
  tbr_search_job job;
  memset(&job, 0, sizeof(job));
  job.tag.carrier = 0;
  job.tag.slot = slot;
  job.tag.symbol = d->symbol;
  job.tag.sc = lat.pos.sc;
  job.tag.last = lat.pos.last;
  job.tag.grp_first = lat.pos.grp_first;
  job.tag.sat = lat.pos.sat;
  for (int k = 0; k < TBR_MAX_LAYERS_ANY; k++) {
    job.tag.rank[k] = lat.rank[k];
    job.tag.perm[k] = lat.perm[k];
  }
  job.tag.layers = d->layers;
  job.tag.qam = d->qam;
  job.tag.list = d->list;
  job.tag.llr_shift = d->llr_shift;
  job.cap = tbr_pool_dispatch(&c->pool, &c->build, d->symbol, slot, levels, d->cap, 0);
  memcpy(job.y_hat_re, lat.y_hat_re, sizeof(job.y_hat_re));
  memcpy(job.y_hat_im, lat.y_hat_im, sizeof(job.y_hat_im));
  memcpy(job.r_diag, lat.r_diag, sizeof(job.r_diag));
  memcpy(job.r_off_re, lat.r_off_re, sizeof(job.r_off_re));
  memcpy(job.r_off_im, lat.r_off_im, sizeof(job.r_off_im));

  /* SEARCH AND LLRS */
  c->job = job;
  tbr_search_re(&c->build, &job, res);
  tbr_pool_refund(&c->pool, slot, res->used);
  if (job.tag.last) tbr_pool_job_end(&c->pool);
  tbr_llr_re(&c->build, res, llr);

  c->re_count++;
  c->next_sc++;
  if (c->next_sc - d->first_sc == d->num_re) {
    c->next_sc = d->first_sc;
    c->desc.symbol = (d->symbol + 1) % 14;
  }
}
