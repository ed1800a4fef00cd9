#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "tbr_regs.h"

#define STIM_AMP 2048.0 /* input LSB per unit channel gain */
#define STIM_RX 4
#define STIM_LAYERS 4

/* SOURCE QUEUE */
typedef struct {
  uint32_t data[8];
  int last;
  int user;
  int carrier;
  int res; /* REs carried, for latency */
} stim_beat;

static stim_beat *queue;
static long queue_head, queue_tail, queue_cap;

static void push_beat(const stim_beat *b) {
  if (queue_tail == queue_cap) {
    if (queue_head > 0) {
      memmove(queue, queue + queue_head, (size_t)(queue_tail - queue_head) * sizeof(*queue));
      queue_tail -= queue_head;
      queue_head = 0;
    }
    if (queue_tail == queue_cap) {
      queue_cap = queue_cap ? 2 * queue_cap : 4096;
      queue = realloc(queue, (size_t)queue_cap * sizeof(*queue));
      if (!queue) abort();
    }
  }
  queue[queue_tail++] = *b;
}

/* RANDOM NUMBERS */
static uint64_t rng_state = 1;

static uint64_t rng_next(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double rng_uniform(void) { return (double)(rng_next() >> 11) * (1.0 / 9007199254740992.0); }

static double rng_gauss(void) {
  double u1 = rng_uniform(), u2 = rng_uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* Complex normal with unit variance */
static void rng_cn(double *re, double *im) {
  *re = rng_gauss() * M_SQRT1_2;
  *im = rng_gauss() * M_SQRT1_2;
}

/* OPTIONS */
static struct {
  double snr_db;
  double sat_frac;   /* REs forced to full scale */
  double rank2_frac; /* groups with a rank-2 channel */
  int low_rank;      /* layers from this one up get a zero channel column, 0 for none */
  int sigma2_zero;
  int noise_only;    /* received samples carry no signal */
  int boundary;      /* identity channel, points on decision boundaries */
  int exponent;
  double interferer; /* power of one colored interferer, irc=1 only */
  double inr_db;     /* interferer over the white noise, overrides interferer above -100 */
  int zero_pivot;    /* covariance row and column cleared, antenna + 1, 0 for none */
  int noise_from;    /* RE index in the packet from which REs are pure noise, 0 for none */
  int junk;          /* random bits and full-scale samples in every ignored field */
  double channel_lsb; /* channel parts drawn with this deviation in LSB, 0 for STIM_AMP */
  double noise_lsb;   /* pure-noise sample parts drawn with this deviation in LSB, 0 for none */
  double sigma2;      /* header noise variance in squared LSB, 0 to take it from snr_db */
} opt;

static int packet_re; /* RE index within the packet being built */
static int packet_irc;

/* GRAY-MAPPED QAM, TS 38.211 Section 5.1 */
static int pam_level(const int *bits, int m) {
  int value = 1;
  for (int k = m - 1; k >= 1; k--) value = (1 << (m - k)) - (1 - 2 * bits[k]) * value;
  return (1 - 2 * bits[0]) * value;
}

static double qam_norm(int qam) {
  switch (qam) {
    case 2: return 1.0 / sqrt(2.0);
    case 4: return 1.0 / sqrt(10.0);
    case 6: return 1.0 / sqrt(42.0);
    case 8: return 1.0 / sqrt(170.0);
    default: return 1.0 / sqrt(682.0);
  }
}

/* Bits b0 b2 ... give I, b1 b3 ... give Q */
static void qam_symbol(int qam, double *re, double *im, int *pam_i, int *pam_q) {
  int even[5], odd[5], m = qam / 2;
  for (int k = 0; k < m; k++) {
    even[k] = (int)(rng_next() & 1);
    odd[k] = (int)(rng_next() & 1);
  }
  *pam_i = pam_level(even, m);
  *pam_q = pam_level(odd, m);
  *re = *pam_i * qam_norm(qam);
  *im = *pam_q * qam_norm(qam);
}

static int16_t sat16(double v) {
  double r = floor(v + 0.5);
  if (r > 32767.0) return 32767;
  if (r < -32768.0) return -32768;
  return (int16_t)r;
}

static uint32_t pack_iq(int16_t i, int16_t q) { return (uint32_t)(uint16_t)i | ((uint32_t)(uint16_t)q << 16); }

/* A sample word for an ignored position, full scale half of the time */
static uint32_t junk_sample(void) {
  if (rng_next() & 1) return (uint32_t)rng_next();
  return (rng_next() & 1) ? pack_iq(32767, -32768) : pack_iq(-32768, 32767);
}

static int32_t sat32(double v) {
  double r = floor(v + 0.5);
  if (r > 2147483647.0) return 2147483647;
  if (r < -2147483648.0) return INT32_MIN;
  return (int32_t)r;
}

/* PACKET BUILDER */
typedef struct {
  double h_re[STIM_RX][STIM_LAYERS], h_im[STIM_RX][STIM_LAYERS];
  double g_re[STIM_RX], g_im[STIM_RX]; /* interferer direction */
  double g_power;                      /* interferer power per antenna */
  double n0;                           /* white noise per complex sample */
} stim_group;

static void make_group(stim_group *g, int layers, int rx, int rank2) {
  memset(g, 0, sizeof(*g));
  if (opt.boundary) {
    for (int r = 0; r < rx; r++)
      for (int l = 0; l < layers; l++) g->h_re[r][l] = (r == l) ? 1.0 : 0.0;
  } else if (opt.low_rank > 0 && opt.low_rank < layers) {
    for (int r = 0; r < rx; r++)
      for (int l = 0; l < opt.low_rank; l++) rng_cn(&g->h_re[r][l], &g->h_im[r][l]);
  } else if (rank2) {
    double a_re[STIM_RX][2], a_im[STIM_RX][2], b_re[2][STIM_LAYERS], b_im[2][STIM_LAYERS];
    for (int r = 0; r < rx; r++)
      for (int k = 0; k < 2; k++) rng_cn(&a_re[r][k], &a_im[r][k]);
    for (int k = 0; k < 2; k++)
      for (int l = 0; l < layers; l++) rng_cn(&b_re[k][l], &b_im[k][l]);
    for (int r = 0; r < rx; r++)
      for (int l = 0; l < layers; l++)
        for (int k = 0; k < 2; k++) {
          g->h_re[r][l] += (a_re[r][k] * b_re[k][l] - a_im[r][k] * b_im[k][l]) * M_SQRT1_2;
          g->h_im[r][l] += (a_re[r][k] * b_im[k][l] + a_im[r][k] * b_re[k][l]) * M_SQRT1_2;
        }
  } else {
    for (int r = 0; r < rx; r++)
      for (int l = 0; l < layers; l++) rng_cn(&g->h_re[r][l], &g->h_im[r][l]);
  }
  if (opt.channel_lsb > 0.0)
    for (int r = 0; r < rx; r++)
      for (int l = 0; l < layers; l++) {
        g->h_re[r][l] *= M_SQRT2 * opt.channel_lsb / STIM_AMP;
        g->h_im[r][l] *= M_SQRT2 * opt.channel_lsb / STIM_AMP;
      }
  g->n0 = opt.boundary ? 0.0 : pow(10.0, -opt.snr_db / 10.0);
  g->g_power = opt.inr_db > -100.0 ? g->n0 * pow(10.0, opt.inr_db / 10.0) : opt.interferer;
  if (g->g_power > 0.0)
    for (int r = 0; r < rx; r++) {
      rng_cn(&g->g_re[r], &g->g_im[r]);
      g->g_re[r] *= sqrt(g->g_power);
      g->g_im[r] *= sqrt(g->g_power);
    }
}

static void emit(uint32_t *data, int last, int kind, int group_index, int carrier, int res) {
  stim_beat b;
  memcpy(b.data, data, sizeof(b.data));
  b.last = last;
  b.user = (kind & 3) | ((group_index & 15) << 2);
  b.carrier = carrier;
  b.res = res;
  push_beat(&b);
}

static void channel_beats(const stim_group *g, int layers, int rx, int group_index, int carrier) {
  uint32_t words[16] = {0};
  for (int r = 0; r < STIM_RX; r++)
    for (int l = 0; l < STIM_LAYERS; l++)
      words[4 * r + l] = opt.junk && (r >= rx || l >= layers)
                             ? junk_sample()
                             : pack_iq(sat16(STIM_AMP * g->h_re[r][l]), sat16(STIM_AMP * g->h_im[r][l]));
  emit(words, 0, 1, group_index, carrier, 0);
  emit(words + 8, 0, 1, group_index, carrier, 0);
}

/* Upper triangle of n0 I + g g^H in squared input LSB after the block
 * exponent, like sigma squared in the header. The zero_pivot option clears
 * one antenna's row and column, so that its Cholesky pivot is exactly zero
 * whatever the arithmetic. */
static void covariance_beats(const stim_group *g, int rx, int group_index, int carrier) {
  static const int pairs[6][2] = {{0, 1}, {0, 2}, {0, 3}, {1, 2}, {1, 3}, {2, 3}};
  double scale = STIM_AMP * STIM_AMP;
  uint32_t words[16] = {0};
  int cleared = opt.zero_pivot - 1;
  for (int r = 0; r < STIM_RX; r++) {
    double d = (r < rx && r != cleared && !opt.sigma2_zero)
                   ? g->n0 + g->g_re[r] * g->g_re[r] + g->g_im[r] * g->g_im[r]
                   : 0.0;
    words[r] = opt.junk && r >= rx ? (uint32_t)rng_next() : (uint32_t)sat32(scale * d);
  }
  for (int p = 0; p < 6; p++) {
    int i = pairs[p][0], j = pairs[p][1];
    double re = 0.0, im = 0.0;
    if (!opt.sigma2_zero && i < rx && j < rx && i != cleared && j != cleared) {
      re = g->g_re[i] * g->g_re[j] + g->g_im[i] * g->g_im[j];
      im = g->g_im[i] * g->g_re[j] - g->g_re[i] * g->g_im[j];
    }
    words[4 + 2 * p] = (uint32_t)sat32(scale * re);
    words[5 + 2 * p] = (uint32_t)sat32(scale * im);
    if (opt.junk && j >= rx) {
      words[4 + 2 * p] = (uint32_t)rng_next();
      words[5 + 2 * p] = (uint32_t)rng_next();
    }
  }
  emit(words, 0, 2, group_index, carrier, 0);
  emit(words + 8, 0, 2, group_index, carrier, 0);
}

/* One received vector at the antennas, before the block exponent */
static void make_re(const stim_group *g, int layers, int rx, int qam, int irc, uint32_t *words) {
  double x_re[STIM_LAYERS] = {0}, x_im[STIM_LAYERS] = {0};
  int pam_i[STIM_LAYERS], pam_q[STIM_LAYERS];
  for (int l = 0; l < layers; l++) qam_symbol(qam, &x_re[l], &x_im[l], &pam_i[l], &pam_q[l]);

  /* Boundary points sit half-way between two neighbouring levels in both
   * dimensions, so the engine sees exact ties. */
  if (opt.boundary) {
    int top = (1 << (qam / 2)) - 1;
    for (int l = 0; l < layers; l++) {
      int di = pam_i[l] >= top ? -1 : 1, dq = pam_q[l] >= top ? -1 : 1;
      x_re[l] = (pam_i[l] + di) * qam_norm(qam);
      x_im[l] = (pam_q[l] + dq) * qam_norm(qam);
    }
  }

  double s_re = 0.0, s_im = 0.0;
  int noise_only = opt.noise_only || (opt.noise_from > 0 && packet_re >= opt.noise_from);
  packet_re++;
  if (irc && g->g_power > 0.0) rng_cn(&s_re, &s_im);
  int saturate = opt.sat_frac > 0.0 && rng_uniform() < opt.sat_frac;
  for (int r = 0; r < STIM_RX; r++) {
    double y_re = 0.0, y_im = 0.0;
    if (r < rx) {
      if (noise_only && opt.noise_lsb > 0.0) {
        y_re = rng_gauss() * opt.noise_lsb / STIM_AMP;
        y_im = rng_gauss() * opt.noise_lsb / STIM_AMP;
      } else if (noise_only) {
        rng_cn(&y_re, &y_im);
        y_re *= sqrt(layers);
        y_im *= sqrt(layers);
      } else {
        for (int l = 0; l < layers; l++) {
          y_re += g->h_re[r][l] * x_re[l] - g->h_im[r][l] * x_im[l];
          y_im += g->h_re[r][l] * x_im[l] + g->h_im[r][l] * x_re[l];
        }
        double n_re, n_im;
        rng_cn(&n_re, &n_im);
        y_re += sqrt(g->n0) * n_re + g->g_re[r] * s_re - g->g_im[r] * s_im;
        y_im += sqrt(g->n0) * n_im + g->g_re[r] * s_im + g->g_im[r] * s_re;
      }
    }
    int16_t i = sat16(STIM_AMP * y_re / (double)(1 << opt.exponent));
    int16_t q = sat16(STIM_AMP * y_im / (double)(1 << opt.exponent));
    if (saturate && r == 0) i = (rng_next() & 1) ? 32767 : -32768;
    words[r] = opt.junk && r >= rx ? junk_sample() : pack_iq(i, q);
  }
}

/* Header beat, [0] carrier, [7:4] symbol, [11:8] exponent, [63:32] sigma2 */
static void header_beat(int carrier, int symbol) {
  uint32_t words[8] = {0};
  double n0 = pow(10.0, -opt.snr_db / 10.0);
  double sigma2 = (opt.sigma2_zero || opt.boundary) ? 0.0 : STIM_AMP * STIM_AMP * n0;
  if (opt.sigma2 > 0.0) sigma2 = opt.sigma2;
  int group_index = 0;
  words[0] = (uint32_t)(carrier & 1) | ((uint32_t)(symbol & 15) << 4) | ((uint32_t)(opt.exponent & 15) << 8);
  words[1] = sigma2 > 4294967295.0 ? 0xFFFFFFFFu : (uint32_t)floor(sigma2 + 0.5);
  if (opt.junk) {
    words[0] |= (uint32_t)rng_next() & 0xFFFFF00Eu;
    if (packet_irc) words[1] = (uint32_t)rng_next();
    for (int w = 2; w < 8; w++) words[w] = (uint32_t)rng_next();
    group_index = (int)(rng_next() & 15);
  }
  emit(words, 0, 0, group_index, carrier, 0);
}

/* Errors a packet can carry */
enum {
  ERR_NONE = 0,
  ERR_TRUNCATE = 1,   /* TLAST after err_arg RE beats */
  ERR_OVERLONG = 2,   /* err_arg extra RE beats, TLAST on the last one */
  ERR_NO_TLAST = 3,   /* last RE beat without TLAST, nothing after it */
  ERR_BAD_INDEX = 4,  /* group index off by one at channel beat err_arg */
  ERR_BAD_KIND = 5,   /* an RE beat where channel beat err_arg belongs */
  ERR_NO_HEADER = 6   /* header left out */
};

/* Appends one packet to the source queue, returns its beat count. With
 * no_tlast the final beat goes out without TLAST, so only the next header
 * can end the packet. */
int tb_stim_packet(int carrier, int symbol, int num_re, int layers, int rx, int qam, int group,
                   int irc, int err, int err_arg, int no_tlast) {
  long before = queue_tail - queue_head;
  int groups = num_re / group, re_beats_sent = 0, channel_seen = 0;
  int total_re_beats = groups * ((group + 1) / 2);
  int stop = 0;

  packet_re = 0;
  packet_irc = irc;
  if (err != ERR_NO_HEADER) header_beat(carrier, symbol);
  for (int gi = 0; gi < groups && !stop; gi++) {
    stim_group g;
    int rank2 = layers == 4 && opt.rank2_frac > 0.0 && rng_uniform() < opt.rank2_frac;
    make_group(&g, layers, rx, rank2);

    if (err == ERR_BAD_INDEX && channel_seen == err_arg) {
      channel_beats(&g, layers, rx, gi + 1, carrier);
    } else if (err == ERR_BAD_KIND && channel_seen == err_arg) {
      uint32_t words[8] = {0};
      emit(words, 0, 3, gi, carrier, 0);
      emit(words, 0, 3, gi, carrier, 0);
    } else {
      channel_beats(&g, layers, rx, gi, carrier);
    }
    channel_seen++;
    if (irc) covariance_beats(&g, rx, gi, carrier);

    for (int k = 0; k < group; k += 2) {
      uint32_t words[8] = {0};
      int res = (k + 1 < group) ? 2 : 1;
      make_re(&g, layers, rx, qam, irc, words);
      if (res == 2) make_re(&g, layers, rx, qam, irc, words + 4);
      else if (opt.junk)
        for (int w = 4; w < 8; w++) words[w] = junk_sample();
      re_beats_sent++;
      int last = re_beats_sent == total_re_beats;
      if (err == ERR_TRUNCATE && re_beats_sent == err_arg) {
        emit(words, 1, 3, gi, carrier, res);
        stop = 1;
        break;
      }
      if (last && (err == ERR_OVERLONG || err == ERR_NO_TLAST)) last = 0;
      emit(words, last, 3, gi, carrier, res);
    }
  }
  if (err == ERR_OVERLONG) {
    stim_group g;
    make_group(&g, layers, rx, 0);
    for (int k = 0; k < err_arg; k++) {
      uint32_t words[8] = {0};
      make_re(&g, layers, rx, qam, irc, words);
      emit(words, k == err_arg - 1, 3, groups, carrier, 0);
    }
  }
  if (no_tlast && queue_tail > queue_head) queue[queue_tail - 1].last = 0;
  return (int)(queue_tail - queue_head - before);
}

/* WHITENED SAMPLES THAT CLIP
 * Two irc=1 groups of one layer on two antennas. The covariance d0 = d1 = 2^20,
 * b01 = 1,038,090 (correlation 0.99) whitens (-20,000, 20,000) to a second
 * part of about 35,270, which tbr_irc clamps. The first group carries that
 * vector as its first RE and the second group as H column 0, so REs 0 and
 * group to 2 group - 1 are saturated after whitening and none at the input. */
#define CLAMP_D 1048576u
#define CLAMP_B01 1038090u
#define CLAMP_Y 20000

int tb_stim_clamp_packet(int carrier, int symbol, int qam, int group) {
  long before = queue_tail - queue_head;
  int beats_per_group = (group + 1) / 2;

  packet_re = 0;
  packet_irc = 1;
  header_beat(carrier, symbol);
  for (int gi = 0; gi < 2; gi++) {
    stim_group g;
    uint32_t words[16] = {0};
    make_group(&g, 1, 2, 0);
    if (gi == 1) {
      g.h_re[0][0] = -CLAMP_Y / STIM_AMP;
      g.h_re[1][0] = CLAMP_Y / STIM_AMP;
      g.h_im[0][0] = g.h_im[1][0] = 0.0;
    }
    channel_beats(&g, 1, 2, gi, carrier);

    words[0] = words[1] = CLAMP_D;
    words[4] = CLAMP_B01;
    emit(words, 0, 2, gi, carrier, 0);
    emit(words + 8, 0, 2, gi, carrier, 0);

    for (int k = 0; k < beats_per_group; k++) {
      uint32_t re_words[8] = {0};
      int res = 2 * k + 1 < group ? 2 : 1;
      make_re(&g, 1, 2, qam, 1, re_words);
      if (res == 2) make_re(&g, 1, 2, qam, 1, re_words + 4);
      if (gi == 0 && k == 0) {
        re_words[0] = pack_iq(-CLAMP_Y, 0);
        re_words[1] = pack_iq(CLAMP_Y, 0);
      }
      emit(re_words, gi == 1 && k == beats_per_group - 1, 3, gi, carrier, res);
    }
  }
  return (int)(queue_tail - queue_head - before);
}

/* SATURATION CORNERS
 * Packets on the covariance above, with antennas 2 and 3 correlated like 0
 * and 1 when rx is 4. The testbench sets single sample parts of y or of an H
 * column before the packet is built. Every other sample is drawn as in
 * tb_stim_packet, and the mode draws no random numbers, so one seed gives the
 * same samples with irc=0 and irc=1. */
#define CORNER_PUTS 64
#define CORNER_X0 16000

typedef struct {
  int channel; /* 1 for H column `column` of group `index`, 0 for y of RE `index` */
  int index;
  int column;
  int antenna;
  int imag;
  int value;
} corner_put;

static corner_put corner[CORNER_PUTS];
static int corner_count;

void tb_stim_corner_clear(void) { corner_count = 0; }

int tb_stim_corner_put(int channel, int index, int column, int antenna, int imag, int value) {
  if (corner_count == CORNER_PUTS || antenna < 0 || antenna >= STIM_RX || column < 0 ||
      column >= STIM_LAYERS || value < -32768 || value > 32767)
    return 0;
  corner_put p = {channel != 0, index, column, antenna, imag != 0, value};
  corner[corner_count++] = p;
  return 1;
}

static int corner_bitlen(uint64_t v) {
  int n = 0;
  for (; v; v >>= 1) n++;
  return n;
}

static int64_t corner_rnd(int64_t v, int n) { return (v + ((int64_t)1 << (n - 1))) >> n; }

static int64_t corner_limit(int64_t v, int64_t low, int64_t high) {
  return v < low ? low : v > high ? high : v;
}

static int64_t corner_rsqrt(int64_t x) {
  int64_t y0 = (int64_t)floor(524288.0 / sqrt((double)(2 * (x >> 9) + 1)) + 0.5);
  int64_t v = 3 * 65536 - ((x * ((y0 * y0) >> 16)) >> 14);
  return corner_limit((y0 * v) >> 17, 0, 65535);
}

/* W00, W10 and W11 of the covariance of antennas 0 and 1, worked through the
 * whitening note for this real covariance alone, so that an aim does not rest
 * on the model. W is real, so each part of a whitened vector comes from the
 * same part of the input. */
static void corner_white(int64_t w[3]) {
  const int64_t a_max = ((int64_t)1 << 30) - 1;
  int z = corner_bitlen(CLAMP_D) - 1;
  int t = z >= 28 ? (z - 28) / 2 : -((29 - z) / 2);
  int64_t d = t >= 0 ? (int64_t)CLAMP_D >> (2 * t) : (int64_t)CLAMP_D << (-2 * t);
  int64_t b = t >= 0 ? (int64_t)CLAMP_B01 >> (2 * t) : (int64_t)CLAMP_B01 << (-2 * t);
  b = corner_limit(b, -a_max, a_max);
  int64_t phi = d >> 20 > 1 ? d >> 20 : 1;

  /* Elimination of column 0 */
  int64_t p0 = d < phi ? phi : d;
  int s0 = corner_bitlen((uint64_t)p0);
  int64_t a11 = corner_limit((p0 * d - b * b) >> s0, -a_max, a_max);
  int64_t e10 = corner_limit((-b * ((int64_t)1 << 20)) >> s0, -a_max, a_max);
  int64_t e11 = corner_limit((p0 << 20) >> s0, -a_max, a_max);
  int64_t p1 = a11 < phi ? phi : a11;

  /* Row scales */
  int64_t big[2] = {p0 << 20, p1 * e11}, scale[2];
  int exponent[2];
  for (int i = 0; i < 2; i++) {
    exponent[i] = (corner_bitlen((uint64_t)big[i]) - 1) / 2;
    int64_t m = 2 * exponent[i] >= 30 ? big[i] >> (2 * exponent[i] - 30)
                                      : big[i] << (30 - 2 * exponent[i]);
    scale[i] = corner_rsqrt(m >> 16);
  }
  int e_min = exponent[0] < exponent[1] ? exponent[0] : exponent[1];
  int64_t v[3] = {(((int64_t)1 << 20) * scale[0]) >> (exponent[0] - e_min),
                  (e10 * scale[1]) >> (exponent[1] - e_min),
                  (e11 * scale[1]) >> (exponent[1] - e_min)};
  uint64_t bits = 0;
  for (int k = 0; k < 3; k++) bits |= (uint64_t)(v[k] < 0 ? -v[k] : v[k]);
  int h = corner_bitlen(bits) - 15;
  for (int k = 0; k < 3; k++) w[k] = corner_limit(corner_rnd(v[k], h), -32768, 32767);
}

/* Sets antennas 0 and 1 of one part of y or of an H column so that part 1 of
 * its whitened vector, rnd(W10 x0 + W11 x1, 15), equals target. x0 is fixed
 * and opposes the sign of the target, and x1 is the smallest value that
 * reaches it. Returns 0 when the aim misses or needs a sample at the input
 * rule. */
int tb_stim_corner_aim(int channel, int index, int column, int imag, int target) {
  int64_t w[3];
  corner_white(w);
  int64_t x0 = target < 0 ? CORNER_X0 : -CORNER_X0;
  int64_t low = (int64_t)target * 32768 - 16384 - w[1] * x0;
  if (w[2] <= 0) return 0;
  int64_t x1 = low >= 0 ? (low + w[2] - 1) / w[2] : -((-low) / w[2]);
  if (corner_rnd(w[1] * x0 + w[2] * x1, 15) != target || x1 <= -32768 || x1 >= 32767) return 0;
  return tb_stim_corner_put(channel, index, column, 0, imag, (int)x0) &&
         tb_stim_corner_put(channel, index, column, 1, imag, (int)x1);
}

static void corner_apply_y(int re, uint32_t *words) {
  for (int k = 0; k < corner_count; k++) {
    const corner_put *p = &corner[k];
    if (p->channel || p->index != re) continue;
    uint32_t part = (uint32_t)(uint16_t)(int16_t)p->value;
    uint32_t *word = &words[p->antenna];
    *word = p->imag ? (*word & 0xFFFFu) | (part << 16) : (*word & 0xFFFF0000u) | part;
  }
}

int tb_stim_corner_packet(int carrier, int symbol, int num_re, int layers, int rx, int qam, int group,
                          int irc) {
  long before = queue_tail - queue_head;
  int groups = num_re / group;

  packet_re = 0;
  packet_irc = irc;
  header_beat(carrier, symbol);
  for (int gi = 0; gi < groups; gi++) {
    stim_group g;
    make_group(&g, layers, rx, 0);
    for (int k = 0; k < corner_count; k++) {
      const corner_put *p = &corner[k];
      if (!p->channel || p->index != gi) continue;
      if (p->imag) g.h_im[p->antenna][p->column] = p->value / STIM_AMP;
      else g.h_re[p->antenna][p->column] = p->value / STIM_AMP;
    }
    channel_beats(&g, layers, rx, gi, carrier);

    if (irc) {
      uint32_t words[16] = {0};
      for (int r = 0; r < rx; r++) words[r] = CLAMP_D;
      words[4] = CLAMP_B01;
      if (rx == 4) words[14] = CLAMP_B01;
      emit(words, 0, 2, gi, carrier, 0);
      emit(words + 8, 0, 2, gi, carrier, 0);
    }

    for (int k = 0; k < group; k += 2) {
      uint32_t words[8] = {0};
      int res = k + 1 < group ? 2 : 1;
      for (int j = 0; j < res; j++) {
        make_re(&g, layers, rx, qam, irc, words + 4 * j);
        corner_apply_y(gi * group + k + j, words + 4 * j);
      }
      emit(words, gi == groups - 1 && k + 2 >= group, 3, gi, carrier, res);
    }
  }
  return (int)(queue_tail - queue_head - before);
}

/* RE beats with no header, the last one with TLAST if asked */
int tb_stim_junk(int carrier, int beats, int tlast) {
  for (int k = 0; k < beats; k++) {
    uint32_t words[8];
    for (int w = 0; w < 8; w++) words[w] = (uint32_t)rng_next();
    emit(words, tlast && k == beats - 1, 3, k, carrier, 0);
  }
  return beats;
}

/* A lone header beat, with TLAST if asked */
int tb_stim_header(int carrier, int symbol, int tlast) {
  packet_irc = 0;
  header_beat(carrier, symbol);
  queue[queue_tail - 1].last = tlast != 0;
  return 1;
}

/* CONTROL FROM THE TESTBENCH */
void tb_stim_seed(long long seed) {
  rng_state = (uint64_t)seed * 0x2545F4914F6CDD1Dull + 1;
  memset(&opt, 0, sizeof(opt));
  opt.snr_db = 30.0;
  opt.inr_db = -1000.0;
}

void tb_stim_option(const char *name, double value) {
  if (!strcmp(name, "snr_db")) opt.snr_db = value;
  else if (!strcmp(name, "sat_frac")) opt.sat_frac = value;
  else if (!strcmp(name, "rank2_frac")) opt.rank2_frac = value;
  else if (!strcmp(name, "sigma2_zero")) opt.sigma2_zero = value != 0.0;
  else if (!strcmp(name, "noise_only")) opt.noise_only = value != 0.0;
  else if (!strcmp(name, "boundary")) opt.boundary = value != 0.0;
  else if (!strcmp(name, "exponent")) opt.exponent = (int)value;
  else if (!strcmp(name, "interferer")) opt.interferer = value;
  else if (!strcmp(name, "inr_db")) opt.inr_db = value;
  else if (!strcmp(name, "zero_pivot")) opt.zero_pivot = value < 0.0 ? 0 : (int)value + 1;
  else if (!strcmp(name, "noise_from")) opt.noise_from = (int)value;
  else if (!strcmp(name, "junk")) opt.junk = value != 0.0;
  else if (!strcmp(name, "low_rank")) opt.low_rank = (int)value;
  else if (!strcmp(name, "channel_lsb")) opt.channel_lsb = value;
  else if (!strcmp(name, "noise_lsb")) opt.noise_lsb = value;
  else if (!strcmp(name, "sigma2")) opt.sigma2 = value;
  else abort();
}

int tb_stim_random(int range) { return range > 0 ? (int)(rng_next() % (uint64_t)range) : 0; }

/* Handshake timing draws from its own stream, so that stimulus never
 * depends on how the design stalls */
static uint64_t timing_state = 7;

int tb_timing_random(int range) {
  uint64_t z = (timing_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  z ^= z >> 31;
  return range > 0 ? (int)(z % (uint64_t)range) : 0;
}

void tb_timing_seed(long long seed) { timing_state = (uint64_t)seed * 0x9E3779B97F4A7C15ull + 7; }

int tb_src_pending(void) { return (int)(queue_tail - queue_head); }

int tb_src_pop(svBitVecVal *data, int *last, int *user, int *carrier, int *res) {
  if (queue_head == queue_tail) return 0;
  stim_beat *b = &queue[queue_head++];
  for (int w = 0; w < 8; w++) data[w] = b->data[w];
  *last = b->last;
  *user = b->user;
  *carrier = b->carrier;
  *res = b->res;
  return 1;
}

void tb_src_clear(void) { queue_head = queue_tail = 0; }

/* REGISTER ADDRESSES, taken from the C header so that it is tested too */
int tb_reg_addr(const char *name, int c) {
  static const struct {
    const char *name;
    uint32_t global;
    int per_carrier;
  } regs[] = {
      {"ID", TBR_ID, 0},
      {"BUILD", TBR_BUILD, 0},
      {"ABORT", TBR_ABORT, 0},
      {"IRQ_STATUS", TBR_IRQ_STATUS, 0},
      {"IRQ_ENABLE", TBR_IRQ_ENABLE, 0},
      {"CNT_BLOCK", TBR_CNT_BLOCK, 0},
      {"DESC0", TBR_DESC0(0), 1},
      {"DESC1", TBR_DESC1(0), 1},
      {"DESC2", TBR_DESC2(0), 1},
      {"PUSH", TBR_PUSH(0), 1},
      {"PUSH_STATUS", TBR_PUSH_STATUS(0), 1},
      {"QUEUE", TBR_QUEUE(0), 1},
      {"CNT_REJECT", TBR_CNT_REJECT(0), 1},
      {"CNT_FRAMING", TBR_CNT_FRAMING(0), 1},
      {"CNT_SAT", TBR_CNT_SAT(0), 1},
      {"CNT_RANK", TBR_CNT_RANK(0), 1},
      {"CNT_CAP", TBR_CNT_CAP(0), 1},
  };
  for (size_t k = 0; k < sizeof(regs) / sizeof(regs[0]); k++)
    if (!strcmp(regs[k].name, name))
      return (int)(regs[k].per_carrier ? regs[k].global - TBR_CARRIER_BASE(0) + TBR_CARRIER_BASE(c)
                                       : regs[k].global);
  abort();
}

int tb_reg_desc0(int symbol, int first_sc, int num_re) { return (int)TBR_DESC0_VALUE(symbol, first_sc, num_re); }

int tb_reg_desc1(int layers, int rx, int qam, int group, int list, int llr_shift, int irc) {
  return (int)TBR_DESC1_VALUE(layers, rx, qam, group, list, llr_shift, irc);
}

int tb_reg_desc2(int cap) { return (int)TBR_DESC2_VALUE(cap); }

int tb_reg_irq_bit(int c, int cause) { return (int)TBR_IRQ_BIT(c, cause); }

int tb_reg_id_value(void) { return (int)TBR_ID_VALUE; }
