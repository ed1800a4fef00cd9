#include <stdio.h>
#include <string.h>

#include "svdpi.h"
#include "tbr_pack.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint64_t state = 0x2545F4914F6CDD1Dull;
static int failures;
static int probes;

static tbr_grp grp;
static tbr_qr_rec qr;
static tbr_search_job search;
static tbr_result result;
static tbr_llr_rec llr;
static int small_build;

/* Random bits, unpacked and packed again, so every field holds a value in range. */
static void random_bits(uint32_t *words, int width)
{
  for (int i = 0; i < (width + 31) / 32; i++) {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    words[i] = (uint32_t)(state >> 11);
  }
  if (width % 32)
    words[(width - 1) / 32] &= (1u << (width % 32)) - 1u;
}

int tbr_pack_record_width(int small, int record)
{
  tbr_build b;
  tbr_build_init(&b, small);
  return tbr_pack_width(&b, (enum tbr_record)record);
}

#define MAKER(name, var, record) \
  void tbr_pack_make_##name(int small, svBitVecVal *rec) \
  { \
    tbr_build b; \
    uint32_t words[160]; \
    tbr_build_init(&b, small); \
    small_build = small; \
    random_bits(words, tbr_pack_width(&b, record)); \
    tbr_unpack_##name(&b, words, &var); \
    tbr_pack_##name(&b, &var, rec); \
  }

MAKER(grp, grp, TBR_REC_GRP)
MAKER(qr, qr, TBR_REC_QR)
MAKER(search, search, TBR_REC_SEARCH)
MAKER(result, result, TBR_REC_RESULT)
MAKER(llr, llr, TBR_REC_LLR)

static int64_t expected(int field, int *width)
{
  int ml = small_build ? 2 : 4;
  int leaves = small_build ? 8 : 16;
  int pam = small_build ? 5 : 6;
  int idx = small_build ? 1 : 2;
  switch (field) {
  case 0: *width = 1; return grp.job.carrier;
  case 1: *width = 1; return grp.job.job;
  case 2: *width = 7; return grp.job.desc.cap;
  case 3: *width = 3; return grp.job.desc.llr_shift;
  case 4: *width = 4; return grp.group_id;
  case 5: *width = 16; return grp.h_im[3][ml - 1];
  case 6: *width = 16; return grp.h_re[0][0];
  case 7: *width = 16; return grp.h_re[2][1];
  case 8: *width = 32; return grp.cov.diag[3];
  case 9: *width = 32; return grp.cov.diag[0];
  case 10: *width = 32; return grp.cov.off_im[5];
  case 11: *width = 32; return grp.cov.off_re[0];
  case 12: *width = 32; return grp.sigma2;
  case 20: *width = 4; return qr.group_id;
  case 21: *width = 16; return qr.r_diag[0];
  case 22: *width = 16; return qr.r_diag[ml - 1];
  case 23: *width = 16; return qr.r_off_re[0][1];
  case 24: *width = 16; return qr.r_off_im[1][0];
  case 25: *width = 16; return qr.g_im[0][3];
  case 26: *width = 16; return qr.g_re[ml - 1][0];
  case 27: *width = idx; return qr.perm[0];
  case 28: *width = idx; return qr.perm[ml - 1];
  case 29: *width = 1; return qr.rank[0];
  case 30: *width = 1; return qr.rank[ml - 1];
  case 31: *width = 4; return qr.job.desc.symbol;
  case 32: *width = 4; return qr.shift;
  case 40: *width = 1; return search.tag.carrier;
  case 41: *width = 7; return search.tag.slot;
  case 42: *width = 1; return search.tag.rank[0];
  case 43: *width = idx; return search.tag.perm[ml - 1];
  case 44: *width = 3; return search.tag.llr_shift;
  case 45: *width = 7; return search.cap;
  case 46: *width = 16; return search.y_hat_re[0];
  case 47: *width = 16; return search.y_hat_im[ml - 1];
  case 48: *width = 16; return search.r_diag[1];
  case 49: *width = 16; return search.r_off_re[0][ml - 1];
  case 60: *width = 12; return result.tag.sc;
  case 61: *width = small_build ? 4 : 5; return result.count;
  case 62: *width = pam; return result.leaves[0].path[0];
  case 63: *width = pam; return result.leaves[leaves - 1].path[2 * ml - 1];
  case 64: *width = 24; return result.leaves[3].exact;
  case 65: *width = 9; return result.leaves[5].tie;
  case 66: *width = 24; return result.leaves[2].approx;
  case 67: *width = 1; return result.cap_hit;
  case 68: *width = 7; return result.used;
  case 69: *width = 7; return result.cap;
  case 80: *width = 1; return llr.tag.erased;
  case 81: *width = 1; return llr.cap_hit;
  case 82: *width = small_build ? 5 : 6; return llr.nbytes;
  case 83: *width = 8; return llr.llr[0];
  case 84: *width = 8; return llr.llr[(small_build ? 16 : 40) - 1];
  case 85: *width = 8; return llr.llr[7];
  default: *width = 0; return 0;
  }
}

void tbr_pack_probe(int field, long long value)
{
  int width;
  int64_t want = expected(field, &width);
  uint64_t mask = width ? (~0ull >> (64 - width)) : 0;
  probes++;
  if (!width || (((uint64_t)want ^ (uint64_t)value) & mask)) {
    failures++;
    if (failures <= 10)
      printf("field %d: SystemVerilog %lld, C %lld\n", field, value, (long long)want);
  }
}

int tbr_pack_failures(void)
{
  return probes ? failures : -1;
}

#ifdef __cplusplus
}
#endif
