#ifndef TBR_PACK_H
#define TBR_PACK_H

#include <stdint.h>

#include "tbr_model_types.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Records of tbr_pkg as packed vectors: word 0 holds bits 31 to 0, and the
 * first field of a struct is the most significant. */
enum tbr_record {
  TBR_REC_GRP,
  TBR_REC_RE,
  TBR_REC_QR,
  TBR_REC_LAT,
  TBR_REC_TAG,
  TBR_REC_SEARCH,
  TBR_REC_RESULT,
  TBR_REC_LLR
};

int tbr_pack_width(const tbr_build *b, enum tbr_record record);
int tbr_pack_words(const tbr_build *b, enum tbr_record record);

void tbr_pack_grp(const tbr_build *b, const tbr_grp *v, uint32_t *words);
void tbr_unpack_grp(const tbr_build *b, const uint32_t *words, tbr_grp *v);
void tbr_pack_re(const tbr_build *b, const tbr_re *v, uint32_t *words);
void tbr_unpack_re(const tbr_build *b, const uint32_t *words, tbr_re *v);
void tbr_pack_qr(const tbr_build *b, const tbr_qr_rec *v, uint32_t *words);
void tbr_unpack_qr(const tbr_build *b, const uint32_t *words, tbr_qr_rec *v);
void tbr_pack_lat(const tbr_build *b, const tbr_lat_re *v, uint32_t *words);
void tbr_unpack_lat(const tbr_build *b, const uint32_t *words, tbr_lat_re *v);
void tbr_pack_tag(const tbr_build *b, const tbr_tag *v, uint32_t *words);
void tbr_unpack_tag(const tbr_build *b, const uint32_t *words, tbr_tag *v);
void tbr_pack_search(const tbr_build *b, const tbr_search_job *v, uint32_t *words);
void tbr_unpack_search(const tbr_build *b, const uint32_t *words, tbr_search_job *v);
void tbr_pack_result(const tbr_build *b, const tbr_result *v, uint32_t *words);
void tbr_unpack_result(const tbr_build *b, const uint32_t *words, tbr_result *v);
void tbr_pack_llr(const tbr_build *b, const tbr_llr_rec *v, uint32_t *words);
void tbr_unpack_llr(const tbr_build *b, const uint32_t *words, tbr_llr_rec *v);

#ifdef __cplusplus
}
#endif

#endif
