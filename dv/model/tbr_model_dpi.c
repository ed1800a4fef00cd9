#include <string.h>

#include "svdpi.h"
#include "tbr_back.h"
#include "tbr_front.h"
#include "tbr_model.h"
#include "tbr_pack.h"

#ifdef __cplusplus
extern "C" {
#endif

/* UNIT BENCHES */
void tbr_dpi_qr(int small, const svBitVecVal *grp, svBitVecVal *qr)
{
  tbr_build b;
  tbr_grp in;
  tbr_qr_rec out;

  tbr_build_init(&b, small);
  tbr_unpack_grp(&b, grp, &in);
  tbr_qr_group(&b, &in, &out);
  tbr_pack_qr(&b, &out, qr);
}

void tbr_dpi_search(int small, const svBitVecVal *job, svBitVecVal *res)
{
  tbr_build b;
  tbr_search_job in;
  tbr_result out;

  tbr_build_init(&b, small);
  tbr_unpack_search(&b, job, &in);
  memset(&out, 0, sizeof(out));
  tbr_search_re(&b, &in, &out);
  tbr_pack_result(&b, &out, res);
}

void tbr_dpi_llr(int small, const svBitVecVal *res, svBitVecVal *llr)
{
  tbr_build b;
  tbr_result in;
  tbr_llr_rec out;

  tbr_build_init(&b, small);
  tbr_unpack_result(&b, res, &in);
  memset(&out, 0, sizeof(out));
  tbr_llr_re(&b, &in, &out);
  tbr_pack_llr(&b, &out, llr);
}

/* TOP-LEVEL MODEL */
void *tbr_dpi_model_new(int small)
{
  return tbr_model_new(small);
}

void tbr_dpi_model_free(void *m)
{
  tbr_model_free((tbr_model *)m);
}

void tbr_dpi_model_reset(void *m)
{
  tbr_model_reset((tbr_model *)m);
}

int tbr_dpi_model_apb_write(void *m, int addr, int data, int strb)
{
  return tbr_model_apb_write((tbr_model *)m, (uint32_t)addr, (uint32_t)data, (uint32_t)strb);
}

int tbr_dpi_model_apb_read(void *m, int addr, int *rdata)
{
  uint32_t value = 0;
  int error = tbr_model_apb_read((tbr_model *)m, (uint32_t)addr, &value);
  *rdata = (int)value;
  return error;
}

void tbr_dpi_model_in_beat(void *m, const svBitVecVal *tdata, int tlast, int tuser)
{
  uint32_t words[8];
  for (int i = 0; i < 8; i++)
    words[i] = tdata[i];
  tbr_model_in_beat((tbr_model *)m, words, tlast, tuser);
}

void tbr_dpi_model_clock(void *m)
{
  tbr_model_clock((tbr_model *)m);
}

int tbr_dpi_model_irq(void *m)
{
  return tbr_model_irq((tbr_model *)m);
}

int tbr_dpi_model_out_pending(void *m, int carrier)
{
  return tbr_model_out_pending((tbr_model *)m, carrier);
}

int tbr_dpi_model_out_pop(void *m, int carrier, svBitVecVal *tdata, int *tkeep, int *tlast,
                          int *tuser)
{
  uint32_t words[8] = {0}, keep = 0, user = 0;
  int last = 0;
  int found = tbr_model_out_pop((tbr_model *)m, carrier, words, &keep, &last, &user);
  for (int i = 0; i < 8; i++)
    tdata[i] = words[i];
  *tkeep = (int)keep;
  *tlast = last;
  *tuser = (int)user;
  return found;
}

int tbr_dpi_model_re_flags(void *m, int carrier, int index, int *sat, int *rank_first,
                           int *cap_hit, int *last_byte_beat)
{
  *sat = *rank_first = *cap_hit = *last_byte_beat = 0;
  return tbr_model_re_flags((tbr_model *)m, carrier, index, sat, rank_first, cap_hit, last_byte_beat);
}

#ifdef __cplusplus
}
#endif
