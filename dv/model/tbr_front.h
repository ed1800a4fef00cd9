#ifndef TBR_FRONT_H
#define TBR_FRONT_H

#include <stdint.h>

#include "tbr_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* WHITENING STATE of the current group, kept for its REs */
typedef struct {
  int active;                 /* irc=1 and not degenerate */
  int rx;
  int h_clamped;              /* a used whitened H column was clamped */
  int32_t w_re[TBR_MAX_RX][TBR_MAX_RX];    /* W, Q.15, lower triangle */
  int32_t w_im[TBR_MAX_RX][TBR_MAX_RX];
} tbr_irc_state;

/* tbr_ing numerics */
int32_t tbr_ing_scale(int32_t sample, int exponent, int *sat);

/* tbr_irc: the group call returns 1 when a pivot was loaded with the floor or
 * the group is degenerate. The RE call sets the RE's sat when its whitened y
 * or its group's used H was clamped. RSQRT takes x in [2^14, 2^16). */
int32_t tbr_irc_rsqrt(int32_t x);
int tbr_irc_group(const tbr_build *b, const tbr_grp *in, tbr_grp *out, tbr_irc_state *st);
void tbr_irc_re(const tbr_irc_state *st, const tbr_re *in, tbr_re *out);

/* tbr_qr and tbr_rot */
void tbr_qr_group(const tbr_build *b, const tbr_grp *in, tbr_qr_rec *out);
void tbr_rot_re(const tbr_build *b, const tbr_qr_rec *qr, const tbr_re *in, tbr_lat_re *out);

#ifdef __cplusplus
}
#endif

#endif
