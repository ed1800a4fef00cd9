#ifndef TBR_REGS_H
#define TBR_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define TBR_ID                 0x000u
#define TBR_BUILD              0x004u
#define TBR_ABORT              0x008u
#define TBR_IRQ_STATUS         0x010u
#define TBR_IRQ_ENABLE         0x014u
#define TBR_CNT_BLOCK          0x018u

#define TBR_ID_VALUE           0x54425231u

/* BUILD fields */
#define TBR_BUILD_ENGINES(v)   ((v) & 0xFFu)
#define TBR_BUILD_LAYERS(v)    (((v) >> 8) & 0x7u)
#define TBR_BUILD_QAM(v)       (((v) >> 12) & 0xFu)
#define TBR_BUILD_CARRIERS(v)  (((v) >> 16) & 0x3u)
#define TBR_BUILD_LEAVES(v)    (((v) >> 18) & 0x1Fu)
#define TBR_BUILD_LIST_AB(v)   (((v) >> 24) & 0xFu)
#define TBR_BUILD_SMALL(v)     (((v) >> 28) & 0xFu)

/* IRQ_STATUS and IRQ_ENABLE causes */
#define TBR_IRQ_REJECT         0u
#define TBR_IRQ_FRAMING        1u
#define TBR_IRQ_SAT            2u
#define TBR_IRQ_RANK           3u
#define TBR_IRQ_CAP            4u
#define TBR_IRQ_PIVOT          5u
#define TBR_IRQ_ABORT_DONE     6u
#define TBR_IRQ_BIT(c, cause)  (1u << (8u * (c) + (cause)))
#define TBR_IRQ_BLOCK_FRAMING  (1u << 16)

/* PER-CARRIER REGISTERS */
#define TBR_CARRIER_BASE(c)    (0x100u + 0x40u * (c))
#define TBR_DESC0(c)           (TBR_CARRIER_BASE(c) + 0x00u)
#define TBR_DESC1(c)           (TBR_CARRIER_BASE(c) + 0x04u)
#define TBR_DESC2(c)           (TBR_CARRIER_BASE(c) + 0x08u)
#define TBR_PUSH(c)            (TBR_CARRIER_BASE(c) + 0x0Cu)
#define TBR_PUSH_STATUS(c)     (TBR_CARRIER_BASE(c) + 0x10u)
#define TBR_QUEUE(c)           (TBR_CARRIER_BASE(c) + 0x14u)
#define TBR_CNT_REJECT(c)      (TBR_CARRIER_BASE(c) + 0x20u)
#define TBR_CNT_FRAMING(c)     (TBR_CARRIER_BASE(c) + 0x24u)
#define TBR_CNT_SAT(c)         (TBR_CARRIER_BASE(c) + 0x28u)
#define TBR_CNT_RANK(c)        (TBR_CARRIER_BASE(c) + 0x2Cu)
#define TBR_CNT_CAP(c)         (TBR_CARRIER_BASE(c) + 0x30u)

/* DESC0 fields */
#define TBR_DESC0_VALUE(symbol, first_sc, num_re) \
  (((uint32_t)(symbol) & 0xFu) | (((uint32_t)(first_sc) & 0xFFFu) << 4) | \
   (((uint32_t)(num_re) & 0xFFFu) << 16))

/* DESC1 fields */
#define TBR_DESC1_VALUE(layers, rx, qam, group, list, llr_shift, irc) \
  (((uint32_t)(layers) & 0x7u) | (((uint32_t)(rx) & 0x7u) << 4) | \
   (((uint32_t)(qam) & 0xFu) << 8) | (((uint32_t)(group) & 0x1Fu) << 12) | \
   (((uint32_t)(list) & 0x1Fu) << 20) | (((uint32_t)(llr_shift) & 0x7u) << 28) | \
   (((uint32_t)(irc) & 0x1u) << 31))

/* DESC2 fields */
#define TBR_DESC2_VALUE(cap)   ((uint32_t)(cap) & 0x7Fu)

/* Reject codes in PUSH_STATUS */
enum tbr_reject {
  TBR_REJ_NONE = 0,
  TBR_REJ_QUEUE_FULL = 1,
  TBR_REJ_SYMBOL = 2,
  TBR_REJ_NUM_RE = 3,
  TBR_REJ_SC_RANGE = 4,
  TBR_REJ_LAYERS = 5,
  TBR_REJ_RX = 6,
  TBR_REJ_LAYERS_RX = 7,
  TBR_REJ_QAM = 8,
  TBR_REJ_GROUP = 9,
  TBR_REJ_GROUP_DIV = 10,
  TBR_REJ_LIST = 11,
  TBR_REJ_CAP = 12
};

#endif
