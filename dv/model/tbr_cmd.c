#include <string.h>

#include "tbr_regs.h"
#include "tbr_shell.h"

#define TBR_IRQ_CAUSES 7

static uint32_t build_value(const tbr_build *b)
{
  return (uint32_t)b->engines | ((uint32_t)b->max_layers << 8) | ((uint32_t)b->max_qam << 12) |
         ((uint32_t)b->carriers << 16) | ((uint32_t)b->leaf_max << 18) |
         ((uint32_t)b->list_ab << 24) | ((uint32_t)b->small << 28);
}

static uint32_t irq_mask(const tbr_build *b)
{
  uint32_t mask = TBR_IRQ_BLOCK_FRAMING;
  for (int c = 0; c < b->carriers; c++)
    mask |= ((1u << TBR_IRQ_CAUSES) - 1u) << (8 * c);
  return mask;
}

static uint32_t strobe_mask(uint32_t strb)
{
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strb & (1u << i))
      mask |= 0xFFu << (8 * i);
  return mask;
}

static void count(uint32_t *counter, uint32_t *fresh)
{
  if (*counter != 0xFFFFFFFFu)
    (*counter)++;
  (*fresh)++;
}

/* A cycle ends at a clock call, after an APB access other than an ABORT
 * write, and before a second beat. */
void tbr_cmd_new_cycle(tbr_model *m)
{
  memset(m->abort_window, 0, sizeof(m->abort_window));
  memset(m->popped, 0, sizeof(m->popped));
  memset(m->framing_new, 0, sizeof(m->framing_new));
  memset(m->sat_new, 0, sizeof(m->sat_new));
  memset(m->rank_new, 0, sizeof(m->rank_new));
  memset(m->cap_new, 0, sizeof(m->cap_new));
  m->irq_set = 0;
  m->block_new = 0;
  m->beat_seen = 0;
}

/* DESCRIPTORS */
static const uint32_t desc_field_mask[3] = {0x0FFFFFFFu, 0xF1F1FF77u, 0x0000007Fu};

void tbr_cmd_decode(const uint32_t reg[3], tbr_desc *d)
{
  d->symbol = reg[0] & 0xF;
  d->first_sc = (reg[0] >> 4) & 0xFFF;
  d->num_re = (reg[0] >> 16) & 0xFFF;
  d->layers = reg[1] & 0x7;
  d->rx = (reg[1] >> 4) & 0x7;
  d->qam = (reg[1] >> 8) & 0xF;
  d->group = (reg[1] >> 12) & 0x1F;
  d->list = (reg[1] >> 20) & 0x1F;
  d->llr_shift = (reg[1] >> 28) & 0x7;
  d->irc = (reg[1] >> 31) & 0x1;
  d->cap = reg[2] & 0x7F;
}

int tbr_cmd_check(const tbr_build *b, const tbr_desc *d)
{
  if (d->symbol > 13)
    return TBR_REJ_SYMBOL;
  if (d->num_re == 0 || d->num_re > TBR_MAX_SC)
    return TBR_REJ_NUM_RE;
  if (d->first_sc + d->num_re > TBR_MAX_SC)
    return TBR_REJ_SC_RANGE;
  if (d->layers == 0 || d->layers > b->max_layers)
    return TBR_REJ_LAYERS;
  if (d->rx < 2 || d->rx > TBR_MAX_RX)
    return TBR_REJ_RX;
  if (d->layers > d->rx)
    return TBR_REJ_LAYERS_RX;
  if (d->qam < 2 || d->qam > 10 || (d->qam & 1) || d->qam > b->max_qam)
    return TBR_REJ_QAM;
  if (d->group == 0 || d->group > TBR_MAX_GROUP)
    return TBR_REJ_GROUP;
  if (d->num_re % d->group != 0)
    return TBR_REJ_GROUP_DIV;
  if (d->list == 0 || d->list > b->leaf_max)
    return TBR_REJ_LIST;
  if (d->cap == 0 || d->cap > TBR_MAX_CAP)
    return TBR_REJ_CAP;
  return TBR_REJ_NONE;
}

static void push(tbr_model *m, int c)
{
  tbr_desc d;
  tbr_cmd_decode(m->desc_reg[c], &d);
  int code = tbr_cmd_check(&m->build, &d);

  /* the full rule sees the queue before this cycle's pops */
  if (code == TBR_REJ_NONE && m->queue_count[c] + m->popped[c] >= TBR_DESC_DEPTH)
    code = TBR_REJ_QUEUE_FULL;

  m->push_status[c] = code;
  if (code != TBR_REJ_NONE) {
    uint32_t unused = 0;
    count(&m->cnt_reject[c], &unused);
    tbr_cmd_irq(m, c, TBR_IRQ_REJECT);
    return;
  }
  m->queue[c][m->queue_count[c]++] = d;
}

/* EVENTS */
void tbr_cmd_irq(tbr_model *m, int carrier, int cause)
{
  m->irq_status |= TBR_IRQ_BIT(carrier, cause);
  m->irq_set |= TBR_IRQ_BIT(carrier, cause);
}

void tbr_cmd_framing(tbr_model *m, int carrier)
{
  count(&m->cnt_framing[carrier], &m->framing_new[carrier]);
  tbr_cmd_irq(m, carrier, TBR_IRQ_FRAMING);
}

void tbr_cmd_block_framing(tbr_model *m)
{
  count(&m->cnt_block, &m->block_new);
  m->irq_status |= TBR_IRQ_BLOCK_FRAMING;
  m->irq_set |= TBR_IRQ_BLOCK_FRAMING;
}

void tbr_cmd_re_events(tbr_model *m, int carrier, int sat, int rank_first, int cap_hit)
{
  if (sat) {
    count(&m->cnt_sat[carrier], &m->sat_new[carrier]);
    tbr_cmd_irq(m, carrier, TBR_IRQ_SAT);
  }
  if (rank_first) {
    count(&m->cnt_rank[carrier], &m->rank_new[carrier]);
    tbr_cmd_irq(m, carrier, TBR_IRQ_RANK);
  }
  if (cap_hit) {
    count(&m->cnt_cap[carrier], &m->cap_new[carrier]);
    tbr_cmd_irq(m, carrier, TBR_IRQ_CAP);
  }
}

/* The abort is over at once in the model, so cause 6 sets with the write. */
void tbr_cmd_abort(tbr_model *m, int c)
{
  tbr_lane *lane = &m->lane[c];

  lane->re_count = 0;
  m->queue_count[c] = 0;
  tbr_ing_abort(m, c);
  tbr_egr_abort(&lane->egr);
  tbr_pool_reset(&lane->pool);
  m->abort_window[c] = 1;
  tbr_cmd_irq(m, c, TBR_IRQ_ABORT_DONE);
}

/* APB4 */
static int carrier_of(const tbr_model *m, uint32_t addr, uint32_t *offset)
{
  if (addr < 0x100u)
    return -1;
  uint32_t c = (addr - 0x100u) / 0x40u;
  if (c >= (uint32_t)m->build.carriers)
    return -1;
  *offset = (addr - 0x100u) % 0x40u;
  return (int)c;
}

static int known_offset(uint32_t offset)
{
  switch (offset) {
  case 0x00: case 0x04: case 0x08: case 0x0C: case 0x10: case 0x14:
  case 0x20: case 0x24: case 0x28: case 0x2C: case 0x30:
    return 1;
  default:
    return 0;
  }
}

/* Clears keep the events of their own cycle. A write with no strobe set
 * changes nothing, so it neither pushes nor clears. Any strobe clears a
 * whole counter. */
static int apb_write(tbr_model *m, uint32_t addr, uint32_t data, uint32_t keep)
{
  uint32_t offset;

  /* GLOBAL */
  switch (addr) {
  case TBR_ID:
  case TBR_BUILD:
    return 0;
  case TBR_ABORT:
    for (int c = 0; c < m->build.carriers; c++)
      if (data & keep & (1u << c))
        tbr_cmd_abort(m, c);
    return 0;
  case TBR_IRQ_STATUS:
    m->irq_status = (m->irq_status & ~(data & keep)) | m->irq_set;
    return 0;
  case TBR_IRQ_ENABLE:
    m->irq_enable = ((m->irq_enable & ~keep) | (data & keep)) & irq_mask(&m->build);
    return 0;
  case TBR_CNT_BLOCK:
    if (keep)
      m->cnt_block = m->block_new;
    return 0;
  default:
    break;
  }

  /* PER CARRIER */
  int c = carrier_of(m, addr, &offset);
  if (c < 0 || !known_offset(offset))
    return 1;
  if (keep == 0)
    return 0;
  switch (offset) {
  case 0x00:
  case 0x04:
  case 0x08: {
    uint32_t *reg = &m->desc_reg[c][offset / 4];
    *reg = ((*reg & ~keep) | (data & keep)) & desc_field_mask[offset / 4];
    break;
  }
  case 0x0C:
    push(m, c);
    break;
  case 0x20: m->cnt_reject[c] = 0; break;
  case 0x24: m->cnt_framing[c] = m->framing_new[c]; break;
  case 0x28: m->cnt_sat[c] = m->sat_new[c]; break;
  case 0x2C: m->cnt_rank[c] = m->rank_new[c]; break;
  case 0x30: m->cnt_cap[c] = m->cap_new[c]; break;
  default:
    break;
  }
  return 0;
}

/* An ABORT write opens its cycle, and any other access closes it. */
int tbr_model_apb_write(tbr_model *m, uint32_t addr, uint32_t data, uint32_t strb)
{
  addr &= 0xFFFu;
  if (addr == TBR_ABORT) {
    tbr_cmd_new_cycle(m);
    return apb_write(m, addr, data, strobe_mask(strb));
  }
  int error = apb_write(m, addr, data, strobe_mask(strb));
  tbr_cmd_new_cycle(m);
  return error;
}

static int apb_read(tbr_model *m, uint32_t addr, uint32_t *rdata)
{
  uint32_t offset;

  *rdata = 0;

  /* GLOBAL */
  switch (addr) {
  case TBR_ID:
    *rdata = TBR_ID_VALUE;
    return 0;
  case TBR_BUILD:
    *rdata = build_value(&m->build);
    return 0;
  case TBR_ABORT:
    return 0;
  case TBR_IRQ_STATUS:
    *rdata = m->irq_status;
    return 0;
  case TBR_IRQ_ENABLE:
    *rdata = m->irq_enable;
    return 0;
  case TBR_CNT_BLOCK:
    *rdata = m->cnt_block;
    return 0;
  default:
    break;
  }

  /* PER CARRIER */
  int c = carrier_of(m, addr, &offset);
  if (c < 0 || !known_offset(offset))
    return 1;
  switch (offset) {
  case 0x00: case 0x04: case 0x08: *rdata = m->desc_reg[c][offset / 4]; break;
  case 0x10: *rdata = (uint32_t)m->push_status[c]; break;
  case 0x14: *rdata = (uint32_t)m->queue_count[c]; break;
  case 0x20: *rdata = m->cnt_reject[c]; break;
  case 0x24: *rdata = m->cnt_framing[c]; break;
  case 0x28: *rdata = m->cnt_sat[c]; break;
  case 0x2C: *rdata = m->cnt_rank[c]; break;
  case 0x30: *rdata = m->cnt_cap[c]; break;
  default: break;
  }
  return 0;
}

int tbr_model_apb_read(tbr_model *m, uint32_t addr, uint32_t *rdata)
{
  int error = apb_read(m, addr & 0xFFFu, rdata);
  tbr_cmd_new_cycle(m);
  return error;
}

int tbr_model_irq(const tbr_model *m)
{
  return (m->irq_status & m->irq_enable) != 0;
}
