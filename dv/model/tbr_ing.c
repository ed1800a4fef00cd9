#include <string.h>

#include "tbr_shell.h"

enum { KIND_HEADER, KIND_CHANNEL, KIND_COV, KIND_RE };

static int32_t half(const uint32_t tdata[8], int word, int high)
{
  return (int32_t)(int16_t)(uint16_t)(high ? tdata[word] >> 16 : tdata[word]);
}

/* A value that reaches -32768 exactly through the shift is not clipped. */
int32_t tbr_ing_scale(int32_t sample, int exponent, int *sat)
{
  int64_t v = (int64_t)sample * ((int64_t)1 << exponent);

  *sat = sample == -32768 || sample == 32767;
  if (v > 32767) {
    v = 32767;
    *sat = 1;
  } else if (v < -32768) {
    v = -32768;
    *sat = 1;
  }
  return (int32_t)v;
}

void tbr_ing_reset(tbr_ing *ing)
{
  memset(ing, 0, sizeof(*ing));
  ing->state = TBR_ING_IDLE;
}

/* RE EMISSION */
static void emit_re(tbr_model *m, const tbr_job *job, int index, int group_id, int erased,
                    int grp_first, const int32_t y_re[TBR_MAX_RX], const int32_t y_im[TBR_MAX_RX],
                    int sat, const tbr_grp *grp)
{
  tbr_re re;

  memset(&re, 0, sizeof(re));
  re.job = *job;
  re.pos.sc = job->desc.first_sc + index;
  re.pos.last = index == job->desc.num_re - 1;
  re.pos.grp_first = grp_first;
  re.pos.erased = erased;
  re.pos.sat = sat;
  re.pos.group_id = group_id;
  if (!erased) {
    memcpy(re.y_re, y_re, sizeof(re.y_re));
    memcpy(re.y_im, y_im, sizeof(re.y_im));
  }
  tbr_model_re(m, &re, grp);
}

static void erase_from(tbr_model *m, const tbr_job *job, int index)
{
  for (int i = index; i < job->desc.num_re; i++)
    emit_re(m, job, i, 0, 1, 0, NULL, NULL, 0, NULL);
}

static tbr_job new_job(tbr_model *m, int carrier, const tbr_desc *d)
{
  tbr_lane *lane = &m->lane[carrier];
  tbr_job job;

  job.carrier = carrier;
  job.job = lane->job_index;
  job.desc = *d;
  lane->job_index ^= 1;
  return job;
}

/* Close the open symbol, erasing what is missing. */
static void close_open(tbr_model *m)
{
  tbr_ing *ing = &m->ing;
  erase_from(m, &ing->job, ing->next_re);
  tbr_cmd_framing(m, ing->job.carrier);
}

static void drop(tbr_ing *ing, int tlast)
{
  ing->state = tlast ? TBR_ING_IDLE : TBR_ING_DROP;
}

/* HEADER */
static void header(tbr_model *m, const uint32_t tdata[8], int tlast)
{
  tbr_ing *ing = &m->ing;
  int carrier = tdata[0] & 1;
  int symbol = (tdata[0] >> 4) & 0xF;

  if (ing->state == TBR_ING_OPEN)
    close_open(m);

  if (carrier >= m->build.carriers) {
    tbr_cmd_block_framing(m);
    drop(ing, tlast);
    return;
  }
  if (m->abort_window[carrier]) {
    drop(ing, tlast);
    return;
  }

  int match = -1;
  for (int i = 0; i < m->queue_count[carrier]; i++)
    if (m->queue[carrier][i].symbol == symbol) {
      match = i;
      break;
    }
  if (match < 0) {
    tbr_cmd_framing(m, carrier);
    drop(ing, tlast);
    return;
  }

  /* close out entries ahead of the match */
  for (int i = 0; i < match; i++) {
    tbr_job skipped = new_job(m, carrier, &m->queue[carrier][i]);
    erase_from(m, &skipped, 0);
    tbr_cmd_framing(m, carrier);
  }
  ing->job = new_job(m, carrier, &m->queue[carrier][match]);
  m->queue_count[carrier] -= match + 1;
  m->popped[carrier] += match + 1;
  memmove(&m->queue[carrier][0], &m->queue[carrier][match + 1],
          sizeof(tbr_desc) * (size_t)m->queue_count[carrier]);

  ing->state = TBR_ING_OPEN;
  ing->exponent = (tdata[0] >> 8) & 0xF;
  ing->sigma2 = tdata[1];
  ing->group = 0;
  ing->phase = TBR_PH_CH0;
  ing->re_beat = 0;
  ing->next_re = 0;
  ing->grp_started = 0;

  if (tlast) {
    close_open(m);
    ing->state = TBR_ING_IDLE;
  }
}

/* GROUP BEATS */
static void start_group(tbr_ing *ing)
{
  memset(&ing->grp, 0, sizeof(ing->grp));
  ing->grp.job = ing->job;
  ing->grp.sigma2 = ing->sigma2;
}

/* Entries beyond rx and layers are zeroed. */
static void channel(tbr_ing *ing, const uint32_t tdata[8], int second)
{
  const tbr_desc *d = &ing->job.desc;
  if (!second)
    start_group(ing);
  for (int w = 0; w < 8; w++) {
    int k = 8 * second + w;
    int r = k / 4, l = k % 4;
    if (r >= d->rx || l >= d->layers || l >= TBR_MAX_LAYERS_ANY)
      continue;
    ing->grp.h_re[r][l] = half(tdata, w, 0);
    ing->grp.h_im[r][l] = half(tdata, w, 1);
  }
}

static const int cov_col[6] = {1, 2, 3, 2, 3, 3};

static void cov_entry(tbr_cov *cov, int rx, int i, uint32_t re, uint32_t im)
{
  if (cov_col[i] >= rx)
    return;
  cov->off_re[i] = (int32_t)re;
  cov->off_im[i] = (int32_t)im;
}

static void covariance(tbr_ing *ing, const uint32_t tdata[8], int second)
{
  tbr_cov *cov = &ing->grp.cov;
  int rx = ing->job.desc.rx;
  if (!second) {
    for (int i = 0; i < rx; i++)
      cov->diag[i] = tdata[i];
    for (int i = 0; i < 2; i++)
      cov_entry(cov, rx, i, tdata[4 + 2 * i], tdata[5 + 2 * i]);
  } else {
    for (int i = 0; i < 4; i++)
      cov_entry(cov, rx, 2 + i, tdata[2 * i], tdata[2 * i + 1]);
  }
}

static void re_beat(tbr_model *m, const uint32_t tdata[8])
{
  tbr_ing *ing = &m->ing;
  const tbr_desc *d = &ing->job.desc;
  int in_group = d->group - 2 * ing->re_beat;
  int count = in_group < 2 ? in_group : 2;

  for (int j = 0; j < count; j++) {
    int32_t y_re[TBR_MAX_RX] = {0}, y_im[TBR_MAX_RX] = {0};
    int sat = 0;
    for (int r = 0; r < d->rx; r++) {
      int s_re = 0, s_im = 0;
      y_re[r] = tbr_ing_scale(half(tdata, 4 * j + r, 0), ing->exponent, &s_re);
      y_im[r] = tbr_ing_scale(half(tdata, 4 * j + r, 1), ing->exponent, &s_im);
      sat |= s_re | s_im;
    }
    int first = !ing->grp_started;
    if (first) {
      ing->grp.group_id = (int)(m->group_count % 16);
      m->group_count++;
    }
    emit_re(m, &ing->job, ing->next_re, ing->grp.group_id, 0, first, y_re, y_im, sat,
            first ? &ing->grp : NULL);
    ing->grp_started = 1;
    ing->next_re++;
  }
}

static int expected_kind(enum tbr_ing_phase phase)
{
  switch (phase) {
  case TBR_PH_CH0:
  case TBR_PH_CH1:
    return KIND_CHANNEL;
  case TBR_PH_COV0:
  case TBR_PH_COV1:
    return KIND_COV;
  default:
    return KIND_RE;
  }
}

static void advance(tbr_ing *ing)
{
  const tbr_desc *d = &ing->job.desc;
  switch (ing->phase) {
  case TBR_PH_CH0:
    ing->phase = TBR_PH_CH1;
    break;
  case TBR_PH_CH1:
    ing->phase = d->irc ? TBR_PH_COV0 : TBR_PH_RE;
    break;
  case TBR_PH_COV0:
    ing->phase = TBR_PH_COV1;
    break;
  case TBR_PH_COV1:
    ing->phase = TBR_PH_RE;
    break;
  case TBR_PH_RE:
    ing->re_beat++;
    if (2 * ing->re_beat >= d->group) {
      ing->group++;
      ing->phase = TBR_PH_CH0;
      ing->re_beat = 0;
      ing->grp_started = 0;
    }
    break;
  }
}

static void body(tbr_model *m, const uint32_t tdata[8], int tlast, int kind, int group_index)
{
  tbr_ing *ing = &m->ing;

  if (kind != expected_kind(ing->phase) || group_index != ing->group % 16) {
    close_open(m);
    drop(ing, tlast);
    return;
  }

  switch (ing->phase) {
  case TBR_PH_CH0: channel(ing, tdata, 0); break;
  case TBR_PH_CH1: channel(ing, tdata, 1); break;
  case TBR_PH_COV0: covariance(ing, tdata, 0); break;
  case TBR_PH_COV1: covariance(ing, tdata, 1); break;
  case TBR_PH_RE: re_beat(m, tdata); break;
  }
  advance(ing);

  if (ing->next_re == ing->job.desc.num_re) {
    if (tlast) {
      ing->state = TBR_ING_IDLE;
    } else {
      tbr_cmd_framing(m, ing->job.carrier);
      drop(ing, 0);
    }
  } else if (tlast) {
    close_open(m);
    ing->state = TBR_ING_IDLE;
  }
}

void tbr_ing_beat(tbr_model *m, const uint32_t tdata[8], int tlast, int tuser)
{
  tbr_ing *ing = &m->ing;
  int kind = tuser & 3;
  int group_index = (tuser >> 2) & 0xF;

  if (kind == KIND_HEADER) {
    header(m, tdata, tlast);
    return;
  }

  switch (ing->state) {
  case TBR_ING_IDLE:
    tbr_cmd_block_framing(m);
    if (!tlast)
      ing->state = TBR_ING_STRAY;
    break;
  case TBR_ING_STRAY:
  case TBR_ING_DROP:
    if (tlast)
      ing->state = TBR_ING_IDLE;
    break;
  case TBR_ING_OPEN:
    body(m, tdata, tlast, kind, group_index);
    break;
  }
}

/* The rest of an aborted packet is dropped without a framing error. */
void tbr_ing_abort(tbr_model *m, int carrier)
{
  tbr_ing *ing = &m->ing;
  if (ing->state == TBR_ING_OPEN && ing->job.carrier == carrier)
    ing->state = TBR_ING_DROP;
}
