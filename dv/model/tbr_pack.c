#include <string.h>

#include "tbr_pack.h"

enum { MEASURE, PACK, UNPACK };

typedef struct {
  int mode;
  int pos;                    /* bit above the next field */
  uint32_t *out;
  const uint32_t *in;
} cursor;

static int64_t get_bits(const uint32_t *words, int low, int width)
{
  int64_t v = 0;
  for (int i = width - 1; i >= 0; i--)
    v = (v << 1) | ((words[(low + i) / 32] >> ((low + i) % 32)) & 1u);
  return v;
}

static void put_bits(uint32_t *words, int low, int width, int64_t v)
{
  for (int i = 0; i < width; i++)
    if ((v >> i) & 1)
      words[(low + i) / 32] |= 1u << ((low + i) % 32);
}

static int64_t field(cursor *t, int width, int is_signed, int64_t v)
{
  t->pos -= width;
  if (t->mode == PACK) {
    put_bits(t->out, t->pos, width, v);
  } else if (t->mode == UNPACK) {
    v = get_bits(t->in, t->pos, width);
    if (is_signed && ((v >> (width - 1)) & 1))
      v -= (int64_t)1 << width;
  }
  return v;
}

static void f_int(cursor *t, int width, int is_signed, int *v)
{
  *v = (int)field(t, width, is_signed, *v);
}

static void f_i32(cursor *t, int width, int32_t *v)
{
  *v = (int32_t)field(t, width, 1, *v);
}

static void f_u32(cursor *t, int width, uint32_t *v)
{
  *v = (uint32_t)field(t, width, 0, *v);
}

/* BUILD PARAMETERS, as in tbr_pkg */
void tbr_build_init(tbr_build *b, int small)
{
  memset(b, 0, sizeof(*b));
  b->small = small ? 1 : 0;
  b->list_e = 4;
  if (b->small) {
    b->engines = 4;
    b->max_layers = 2;
    b->max_qam = 8;
    b->carriers = 1;
    b->list_ab = 6;
    b->leaf_max = 8;
    b->pool_base = 16;
    b->pool_x_max = 4;
    b->pool_s_max = 128;
    b->pool_share = 4;
  } else {
    b->engines = 16;
    b->max_layers = 4;
    b->max_qam = 10;
    b->carriers = 2;
    b->list_ab = 10;
    b->leaf_max = 16;
    b->pool_base = 32;
    b->pool_x_max = 12;
    b->pool_s_max = 1024;
    b->pool_share = 6;
  }
}

/* BUILD-DEPENDENT WIDTHS */
static int clog2(int n)
{
  int w = 0;
  while ((1 << w) < n)
    w++;
  return w;
}

static int layer_idx_w(const tbr_build *b)
{
  int w = clog2(b->max_layers);
  return w > 0 ? w : 1;
}

static int pam_w(const tbr_build *b) { return b->max_qam / 2 + 1; }
static int leaf_cnt_w(const tbr_build *b) { return clog2(b->leaf_max + 1); }
static int llr_bytes(const tbr_build *b) { return b->max_layers * b->max_qam; }
static int llr_cnt_w(const tbr_build *b) { return clog2(llr_bytes(b) + 1); }

/* SHARED RECORDS */
static void w_desc(cursor *t, tbr_desc *d)
{
  f_int(t, 4, 0, &d->symbol);
  f_int(t, 12, 0, &d->first_sc);
  f_int(t, 12, 0, &d->num_re);
  f_int(t, 3, 0, &d->layers);
  f_int(t, 3, 0, &d->rx);
  f_int(t, 4, 0, &d->qam);
  f_int(t, 5, 0, &d->group);
  f_int(t, 5, 0, &d->list);
  f_int(t, 7, 0, &d->cap);
  f_int(t, 1, 0, &d->irc);
  f_int(t, 3, 0, &d->llr_shift);
}

static void w_job(cursor *t, tbr_job *j)
{
  f_int(t, 1, 0, &j->carrier);
  f_int(t, 1, 0, &j->job);
  w_desc(t, &j->desc);
}

static void w_pos(cursor *t, tbr_re_pos *p)
{
  f_int(t, 12, 0, &p->sc);
  f_int(t, 1, 0, &p->last);
  f_int(t, 1, 0, &p->grp_first);
  f_int(t, 1, 0, &p->erased);
  f_int(t, 1, 0, &p->sat);
  f_int(t, 4, 0, &p->group_id);
}

static void w_cplx(cursor *t, int width, int32_t *re, int32_t *im)
{
  f_i32(t, width, im);
  f_i32(t, width, re);
}

static void w_lattice(const tbr_build *b, cursor *t, int32_t *r_diag,
                      int32_t r_off_re[][TBR_MAX_LAYERS_ANY], int32_t r_off_im[][TBR_MAX_LAYERS_ANY])
{
  int layers = b->max_layers;
  for (int k = layers - 1; k >= 0; k--)
    f_i32(t, 16, &r_diag[k]);
  for (int k = layers - 1; k >= 0; k--)
    for (int j = layers - 1; j >= 0; j--)
      w_cplx(t, 16, &r_off_re[k][j], &r_off_im[k][j]);
}

static void w_perm_rank(const tbr_build *b, cursor *t, int *perm, int *rank)
{
  for (int k = b->max_layers - 1; k >= 0; k--)
    f_int(t, layer_idx_w(b), 0, &perm[k]);
  for (int k = b->max_layers - 1; k >= 0; k--)
    f_int(t, 1, 0, &rank[k]);
}

static void w_yhat(const tbr_build *b, cursor *t, int32_t *y_re, int32_t *y_im)
{
  for (int k = b->max_layers - 1; k >= 0; k--)
    w_cplx(t, 16, &y_re[k], &y_im[k]);
}

/* RECORDS */
static void w_grp(const tbr_build *b, cursor *t, tbr_grp *g)
{
  w_job(t, &g->job);
  f_int(t, 4, 0, &g->group_id);
  for (int r = TBR_MAX_RX - 1; r >= 0; r--)
    for (int l = b->max_layers - 1; l >= 0; l--)
      w_cplx(t, 16, &g->h_re[r][l], &g->h_im[r][l]);
  for (int i = 3; i >= 0; i--)
    f_u32(t, 32, &g->cov.diag[i]);
  for (int i = 5; i >= 0; i--)
    w_cplx(t, 32, &g->cov.off_re[i], &g->cov.off_im[i]);
  f_u32(t, 32, &g->sigma2);
}

static void w_re(const tbr_build *b, cursor *t, tbr_re *v)
{
  (void)b;
  w_job(t, &v->job);
  w_pos(t, &v->pos);
  for (int r = TBR_MAX_RX - 1; r >= 0; r--)
    w_cplx(t, 16, &v->y_re[r], &v->y_im[r]);
}

static void w_qr(const tbr_build *b, cursor *t, tbr_qr_rec *q)
{
  int layers = b->max_layers;
  w_job(t, &q->job);
  f_int(t, 4, 0, &q->group_id);
  w_lattice(b, t, q->r_diag, q->r_off_re, q->r_off_im);
  for (int k = layers - 1; k >= 0; k--)
    for (int r = TBR_MAX_RX - 1; r >= 0; r--)
      w_cplx(t, 16, &q->g_re[k][r], &q->g_im[k][r]);
  f_int(t, 4, 0, &q->shift);
  w_perm_rank(b, t, q->perm, q->rank);
}

static void w_lat(const tbr_build *b, cursor *t, tbr_lat_re *v)
{
  w_job(t, &v->job);
  w_pos(t, &v->pos);
  w_yhat(b, t, v->y_hat_re, v->y_hat_im);
  w_lattice(b, t, v->r_diag, v->r_off_re, v->r_off_im);
  w_perm_rank(b, t, v->perm, v->rank);
}

static void w_tag(const tbr_build *b, cursor *t, tbr_tag *g)
{
  f_int(t, 1, 0, &g->carrier);
  f_int(t, 1, 0, &g->stale);
  f_int(t, 7, 0, &g->slot);
  f_int(t, 4, 0, &g->symbol);
  f_int(t, 12, 0, &g->sc);
  f_int(t, 1, 0, &g->last);
  f_int(t, 1, 0, &g->grp_first);
  f_int(t, 1, 0, &g->erased);
  f_int(t, 1, 0, &g->sat);
  for (int k = b->max_layers - 1; k >= 0; k--)
    f_int(t, 1, 0, &g->rank[k]);
  for (int k = b->max_layers - 1; k >= 0; k--)
    f_int(t, layer_idx_w(b), 0, &g->perm[k]);
  f_int(t, 3, 0, &g->layers);
  f_int(t, 4, 0, &g->qam);
  f_int(t, 5, 0, &g->list);
  f_int(t, 3, 0, &g->llr_shift);
}

static void w_search(const tbr_build *b, cursor *t, tbr_search_job *s)
{
  w_tag(b, t, &s->tag);
  f_int(t, 7, 0, &s->cap);
  w_yhat(b, t, s->y_hat_re, s->y_hat_im);
  w_lattice(b, t, s->r_diag, s->r_off_re, s->r_off_im);
}

static void w_result(const tbr_build *b, cursor *t, tbr_result *r)
{
  w_tag(b, t, &r->tag);
  f_int(t, leaf_cnt_w(b), 0, &r->count);
  for (int i = b->leaf_max - 1; i >= 0; i--) {
    tbr_leaf *leaf = &r->leaves[i];
    for (int l = 2 * b->max_layers - 1; l >= 0; l--)
      f_int(t, pam_w(b), 1, &leaf->path[l]);
    f_u32(t, 24, &leaf->approx);
    f_u32(t, 24, &leaf->exact);
    f_u32(t, 9, &leaf->tie);
  }
  f_int(t, 1, 0, &r->cap_hit);
  f_int(t, 7, 0, &r->used);
  f_int(t, 7, 0, &r->cap);
}

static void w_llr(const tbr_build *b, cursor *t, tbr_llr_rec *v)
{
  w_tag(b, t, &v->tag);
  f_int(t, 1, 0, &v->cap_hit);
  f_int(t, llr_cnt_w(b), 0, &v->nbytes);
  for (int i = llr_bytes(b) - 1; i >= 0; i--) {
    int byte = v->llr[i];
    f_int(t, 8, 1, &byte);
    v->llr[i] = (int8_t)byte;
  }
}

/* DRIVERS */
static void walk(const tbr_build *b, enum tbr_record record, cursor *t, void *v)
{
  switch (record) {
  case TBR_REC_GRP: w_grp(b, t, (tbr_grp *)v); break;
  case TBR_REC_RE: w_re(b, t, (tbr_re *)v); break;
  case TBR_REC_QR: w_qr(b, t, (tbr_qr_rec *)v); break;
  case TBR_REC_LAT: w_lat(b, t, (tbr_lat_re *)v); break;
  case TBR_REC_TAG: w_tag(b, t, (tbr_tag *)v); break;
  case TBR_REC_SEARCH: w_search(b, t, (tbr_search_job *)v); break;
  case TBR_REC_RESULT: w_result(b, t, (tbr_result *)v); break;
  case TBR_REC_LLR: w_llr(b, t, (tbr_llr_rec *)v); break;
  }
}

static size_t record_size(enum tbr_record record)
{
  switch (record) {
  case TBR_REC_GRP: return sizeof(tbr_grp);
  case TBR_REC_RE: return sizeof(tbr_re);
  case TBR_REC_QR: return sizeof(tbr_qr_rec);
  case TBR_REC_LAT: return sizeof(tbr_lat_re);
  case TBR_REC_TAG: return sizeof(tbr_tag);
  case TBR_REC_SEARCH: return sizeof(tbr_search_job);
  case TBR_REC_RESULT: return sizeof(tbr_result);
  case TBR_REC_LLR: return sizeof(tbr_llr_rec);
  }
  return 0;
}

int tbr_pack_width(const tbr_build *b, enum tbr_record record)
{
  union {
    tbr_grp grp; tbr_re re; tbr_qr_rec qr; tbr_lat_re lat;
    tbr_tag tag; tbr_search_job search; tbr_result result; tbr_llr_rec llr;
  } scratch;
  cursor t = {MEASURE, 0, NULL, NULL};

  memset(&scratch, 0, sizeof(scratch));
  walk(b, record, &t, &scratch);
  return -t.pos;
}

int tbr_pack_words(const tbr_build *b, enum tbr_record record)
{
  return (tbr_pack_width(b, record) + 31) / 32;
}

static void pack(const tbr_build *b, enum tbr_record record, const void *v, uint32_t *words)
{
  union {
    tbr_grp grp; tbr_re re; tbr_qr_rec qr; tbr_lat_re lat;
    tbr_tag tag; tbr_search_job search; tbr_result result; tbr_llr_rec llr;
  } copy;
  int width = tbr_pack_width(b, record);
  cursor t = {PACK, width, words, NULL};

  memcpy(&copy, v, record_size(record));
  memset(words, 0, sizeof(uint32_t) * (size_t)((width + 31) / 32));
  walk(b, record, &t, &copy);
}

static void unpack(const tbr_build *b, enum tbr_record record, const uint32_t *words, void *v)
{
  cursor t = {UNPACK, tbr_pack_width(b, record), NULL, words};

  memset(v, 0, record_size(record));
  walk(b, record, &t, v);
}

#define TBR_PACKER(name, type, record) \
  void tbr_pack_##name(const tbr_build *b, const type *v, uint32_t *words) \
  { \
    pack(b, record, v, words); \
  } \
  void tbr_unpack_##name(const tbr_build *b, const uint32_t *words, type *v) \
  { \
    unpack(b, record, words, v); \
  }

TBR_PACKER(grp, tbr_grp, TBR_REC_GRP)
TBR_PACKER(re, tbr_re, TBR_REC_RE)
TBR_PACKER(qr, tbr_qr_rec, TBR_REC_QR)
TBR_PACKER(lat, tbr_lat_re, TBR_REC_LAT)
TBR_PACKER(tag, tbr_tag, TBR_REC_TAG)
TBR_PACKER(search, tbr_search_job, TBR_REC_SEARCH)
TBR_PACKER(result, tbr_result, TBR_REC_RESULT)
TBR_PACKER(llr, tbr_llr_rec, TBR_REC_LLR)
