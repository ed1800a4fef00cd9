#include <stdio.h>
#include <string.h>

#include "tbr_chain.h"

/* Line protocol on stdin:
 *   map QAM
 *   llr SMALL QAM SHIFT LIST CAP SIGMA2 H0_RE H0_IM H1_RE H1_IM Y0_RE Y0_IM Y1_RE Y1_IM
 * Replies with one line: the labels c_0.. of every PAM value, or the LLR bytes, then per bit
 * 1 when the leaf list holds leaves of both labels, then count, used, cap_hit and rank. */

static void reply_map(int qam) {
  int pam_bits = qam / 2;
  int top = (1 << pam_bits) - 1;
  for (int v = -top; v <= top; v += 2) {
    printf("%d", v);
    for (int j = 0; j < pam_bits; j++) printf(" %d", tbr_llr_label(v, pam_bits, j));
    printf(v < top ? " ; " : "\n");
  }
}

static void reply_llr(int small, int qam, int shift, int list, int cap, unsigned sigma2,
                      const int *h, const int *y) {
  tbr_desc desc = {0};
  desc.num_re = 1;
  desc.layers = 1;
  desc.rx = 2;
  desc.qam = qam;
  desc.group = 1;
  desc.list = list;
  desc.cap = cap;
  desc.llr_shift = shift;

  tbr_chain chain;
  tbr_chain_init(&chain, small, &desc);

  tbr_chain_input in;
  memset(&in, 0, sizeof(in));
  for (int r = 0; r < 2; r++) {
    in.h_re[r][0] = h[2 * r];
    in.h_im[r][0] = h[2 * r + 1];
    in.y_re[r] = y[2 * r];
    in.y_im[r] = y[2 * r + 1];
  }
  in.sigma2 = sigma2;

  tbr_result res;
  tbr_llr_rec llr;
  tbr_chain_re(&chain, &in, &res, &llr);

  for (int j = 0; j < qam; j++) printf("%d ", llr.llr[j]);
  printf(";");
  for (int j = 0; j < qam; j++) {
    int seen[2] = {0, 0};
    for (int i = 0; i < res.count; i++)
      seen[tbr_llr_label(res.leaves[i].path[j & 1], qam / 2, j / 2)] = 1;
    printf(" %d", seen[0] && seen[1]);
  }
  printf(" ; %d %d %d %d\n", res.count, res.used, res.cap_hit, res.tag.rank[0]);
}

int main(void) {
  char line[512];
  while (fgets(line, sizeof(line), stdin)) {
    int qam, small, shift, list, cap;
    unsigned sigma2;
    int h[4], y[4];
    if (sscanf(line, "map %d", &qam) == 1) {
      reply_map(qam);
    } else if (sscanf(line, "llr %d %d %d %d %d %u %d %d %d %d %d %d %d %d", &small, &qam, &shift,
                      &list, &cap, &sigma2, &h[0], &h[1], &h[2], &h[3], &y[0], &y[1], &y[2],
                      &y[3]) == 14) {
      reply_llr(small, qam, shift, list, cap, sigma2, h, y);
    } else {
      printf("error\n");
    }
    fflush(stdout);
  }
  return 0;
}
