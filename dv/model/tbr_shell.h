#ifndef TBR_SHELL_H
#define TBR_SHELL_H

#include <stdint.h>

#include "tbr_back.h"
#include "tbr_front.h"
#include "tbr_model.h"
#include "tbr_model_types.h"
#include "tbr_regs.h"

#define TBR_CARRIERS_ANY 2
#define TBR_DESC_DEPTH 8
#define TBR_BEAT_BYTES 32
#define TBR_MAX_SC 3276
#define TBR_MAX_GROUP 16
#define TBR_MAX_CAP 64

/* OUTPUT TUSER */
#define TBR_TUSER(symbol, sc, byte_index, abort_flag) \
  (((uint32_t)(symbol) & 0xFu) | (((uint32_t)(sc) & 0xFFFu) << 4) | \
   (((uint32_t)(byte_index) & 0x3Fu) << 16) | (((uint32_t)(abort_flag) & 1u) << 22))

typedef struct {
  uint32_t tdata[8];
  uint32_t tkeep;
  int tlast;
  uint32_t tuser;
} tbr_beat;

typedef struct {
  uint8_t sat, rank_first, cap_hit;
  int64_t beat;               /* -1 until its last byte is in a beat */
} tbr_re_flag;

/* EGRESS: packing and the output sequence of one carrier */
typedef struct {
  int open;                   /* a beat of the current symbol was output without TLAST */
  int symbol;
  int fill;                   /* bytes in the partial beat */
  uint8_t bytes[TBR_BEAT_BYTES];
  int first_sc, first_index;  /* owner of byte 0 of the partial beat */

  tbr_beat *beats;
  int64_t beat_count, beat_read, beat_cap;

  tbr_re_flag *flags;
  int64_t flag_count, flag_cap;
  int64_t flag_pending;       /* first RE whose last byte is not yet in a beat */
} tbr_egress;

/* INPUT PARSER */
enum tbr_ing_state {
  TBR_ING_IDLE,               /* no open packet */
  TBR_ING_STRAY,              /* beats with no open packet, counted once */
  TBR_ING_DROP,               /* rest of a packet, up to TLAST */
  TBR_ING_OPEN
};

enum tbr_ing_phase { TBR_PH_CH0, TBR_PH_CH1, TBR_PH_COV0, TBR_PH_COV1, TBR_PH_RE };

typedef struct {
  enum tbr_ing_state state;
  tbr_job job;
  int exponent;
  uint32_t sigma2;
  int group;                  /* group index within the symbol */
  enum tbr_ing_phase phase;
  int re_beat;                /* RE beat within the group */
  int next_re;                /* REs of the symbol emitted so far */
  int grp_started;            /* a non-erased RE of the group has gone out */
  tbr_grp grp;
} tbr_ing;

/* PER-CARRIER DATAPATH */
typedef struct {
  tbr_pool pool;
  uint32_t re_count;          /* running count, reorder slot modulo 128 */
  int job_index;
  tbr_irc_state irc;
  tbr_qr_rec qr;              /* decomposition of the current group */
  tbr_egress egr;
} tbr_lane;

struct tbr_model {
  tbr_build build;

  /* REGISTERS */
  uint32_t desc_reg[TBR_CARRIERS_ANY][3];
  int push_status[TBR_CARRIERS_ANY];
  tbr_desc queue[TBR_CARRIERS_ANY][TBR_DESC_DEPTH];
  int queue_count[TBR_CARRIERS_ANY];
  uint32_t irq_status, irq_enable;
  uint32_t cnt_reject[TBR_CARRIERS_ANY];
  uint32_t cnt_framing[TBR_CARRIERS_ANY];
  uint32_t cnt_sat[TBR_CARRIERS_ANY];
  uint32_t cnt_rank[TBR_CARRIERS_ANY];
  uint32_t cnt_cap[TBR_CARRIERS_ANY];
  uint32_t cnt_block;
  uint32_t group_count;       /* group records since reset, both carriers */

  /* CYCLE WINDOW: what happened since the last clock or APB access */
  int abort_window[TBR_CARRIERS_ANY];
  int popped[TBR_CARRIERS_ANY];
  uint32_t irq_set;
  uint32_t framing_new[TBR_CARRIERS_ANY], block_new;
  uint32_t sat_new[TBR_CARRIERS_ANY], rank_new[TBR_CARRIERS_ANY], cap_new[TBR_CARRIERS_ANY];
  int beat_seen;

  tbr_ing ing;
  tbr_lane lane[TBR_CARRIERS_ANY];
};

/* tbr_cmd.c */
int tbr_cmd_check(const tbr_build *b, const tbr_desc *d);
void tbr_cmd_decode(const uint32_t reg[3], tbr_desc *d);
void tbr_cmd_framing(tbr_model *m, int carrier);
void tbr_cmd_block_framing(tbr_model *m);
void tbr_cmd_irq(tbr_model *m, int carrier, int cause);
void tbr_cmd_re_events(tbr_model *m, int carrier, int sat, int rank_first, int cap_hit);
void tbr_cmd_abort(tbr_model *m, int carrier);
void tbr_cmd_new_cycle(tbr_model *m);

/* tbr_ing.c */
void tbr_ing_reset(tbr_ing *ing);
void tbr_ing_beat(tbr_model *m, const uint32_t tdata[8], int tlast, int tuser);
void tbr_ing_abort(tbr_model *m, int carrier);

/* tbr_model.c: one RE through the datapath, in order per carrier */
void tbr_model_re(tbr_model *m, const tbr_re *re, const tbr_grp *grp);

/* tbr_egr.c */
void tbr_egr_init(tbr_egress *e);
void tbr_egr_free(tbr_egress *e);
void tbr_egr_put(tbr_model *m, int carrier, const tbr_tag *tag, int cap_hit, int rank_first,
                 const int8_t *llr, int nbytes);
void tbr_egr_abort(tbr_egress *e);

#endif
