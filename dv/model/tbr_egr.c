#include <stdlib.h>
#include <string.h>

#include "tbr_shell.h"

static void *grow(void *array, int64_t *capacity, int64_t need, size_t size)
{
  if (need <= *capacity)
    return array;
  int64_t next = *capacity ? *capacity : 256;
  while (next < need)
    next *= 2;
  void *bigger = realloc(array, (size_t)next * size);
  if (!bigger)
    abort();
  *capacity = next;
  return bigger;
}

void tbr_egr_init(tbr_egress *e)
{
  memset(e, 0, sizeof(*e));
}

void tbr_egr_free(tbr_egress *e)
{
  free(e->beats);
  free(e->flags);
  memset(e, 0, sizeof(*e));
}

static void append(tbr_egress *e, const tbr_beat *beat)
{
  e->beats = (tbr_beat *)grow(e->beats, &e->beat_cap, e->beat_count + 1, sizeof(tbr_beat));
  e->beats[e->beat_count++] = *beat;
}

/* Output the partial beat, which holds the last byte of every pending RE
 * below index through. */
static void emit(tbr_model *m, int carrier, int tlast, int64_t through)
{
  tbr_egress *e = &m->lane[carrier].egr;
  tbr_beat beat;

  memset(&beat, 0, sizeof(beat));
  for (int i = 0; i < e->fill; i++)
    beat.tdata[i / 4] |= (uint32_t)e->bytes[i] << (8 * (i % 4));
  beat.tkeep = e->fill == TBR_BEAT_BYTES ? 0xFFFFFFFFu : (1u << e->fill) - 1u;
  beat.tlast = tlast;
  beat.tuser = TBR_TUSER(e->symbol, e->first_sc, e->first_index, 0);

  for (int64_t i = e->flag_pending; i < through; i++) {
    tbr_re_flag *flag = &e->flags[i];
    flag->beat = e->beat_count;
    tbr_cmd_re_events(m, carrier, flag->sat, flag->rank_first, flag->cap_hit);
  }
  e->flag_pending = through;

  append(e, &beat);
  e->fill = 0;
  e->open = !tlast;
}

void tbr_egr_put(tbr_model *m, int carrier, const tbr_tag *tag, int cap_hit, int rank_first,
                 const int8_t *llr, int nbytes)
{
  tbr_egress *e = &m->lane[carrier].egr;

  e->flags = (tbr_re_flag *)grow(e->flags, &e->flag_cap, e->flag_count + 1, sizeof(tbr_re_flag));
  tbr_re_flag *flag = &e->flags[e->flag_count++];
  flag->sat = (uint8_t)(tag->sat && !tag->erased);
  flag->rank_first = (uint8_t)(rank_first && !tag->erased);
  flag->cap_hit = (uint8_t)(cap_hit && !tag->erased);
  flag->beat = -1;

  e->symbol = tag->symbol;
  for (int i = 0; i < nbytes; i++) {
    if (e->fill == TBR_BEAT_BYTES)
      emit(m, carrier, 0, e->flag_count - 1);
    if (e->fill == 0) {
      e->first_sc = tag->sc;
      e->first_index = i;
    }
    e->bytes[e->fill++] = tag->erased ? 0 : (uint8_t)llr[i];
  }

  if (tag->last)
    emit(m, carrier, 1, e->flag_count);
  else if (e->fill == TBR_BEAT_BYTES)
    emit(m, carrier, 0, e->flag_count);
}

/* Drop the partial beat and its REs, then mark the abort point. */
void tbr_egr_abort(tbr_egress *e)
{
  tbr_beat marker;

  memset(&marker, 0, sizeof(marker));
  marker.tlast = 1;
  marker.tuser = TBR_TUSER(e->open ? e->symbol : 0, 0, 0, 1);
  append(e, &marker);

  e->flag_count = e->flag_pending;
  e->fill = 0;
  e->open = 0;
}
