/* Fixed-point radix-4 turbo decoder, max-log-MAP or log-MAP, bit-exact to the code definition */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wk_model.h"
#include "wk_model_int.h"

#define NUM_STATES 8
#define MAX_HALVES 32
#define SPAN_LIMIT 512
#define OUT_RANGE 2048

enum { COPY_A = 0, COPY_B = 1 };

typedef struct {
  int from, u1, c1, mid, u2, c2, to;
} wk_path;

typedef struct {
  wk_dec_cfg cfg;
  int k;
  int nwin;
  int seg;
  int limit;
  int conflict;
  int max_span;

  int8_t *ls;
  int8_t *lp[2];
  int8_t tail[12];
  int *pi;

  int8_t *ext[2];
  uint8_t *dec[2];

  int32_t *beta_bound[2][2];
  int32_t *alpha_bound[2][2];
  int32_t tail_beta[2][NUM_STATES];

  int32_t *beta_work;

  int last_h;
  int16_t *in[4];
  int16_t *out[2];
  uint8_t *hist[MAX_HALVES];

  int where_h;
  int where_t;

  int log_map;
  FILE *trace;
  int trace_h, trace_first, trace_last, trace_state;
  char trace_label[NUM_STATES][4][8];

  /* Double-binary code: N couples, L' couples per window, the value of 11 per step */
  int code;
  int n;
  int16_t *in11;
  int16_t *out11;

  /* Code extrinsics of the soft-output export: the half's own steps, then the planes of the
     last natural (systematic, parity 1) and interleaved (parity 2) halves */
  int16_t *xs_out;
  int16_t *xp_out;
  int8_t *x_sys;
  int8_t *x_par[2];
  int trace_export;
} wk_dec;

static wk_path paths[32];
static int paths_ready;

static void build_paths(void) {
  if (paths_ready) return;
  int n = 0;
  for (int s = 0; s < NUM_STATES; s++)
    for (int u1 = 0; u1 < 2; u1++)
      for (int u2 = 0; u2 < 2; u2++) {
        wk_path *p = &paths[n++];
        p->from = s;
        p->u1 = u1;
        p->c1 = wk_parity(s, u1);
        p->mid = wk_next_state(s, u1);
        p->u2 = u2;
        p->c2 = wk_parity(p->mid, u2);
        p->to = wk_next_state(p->mid, u2);
      }
  paths_ready = 1;
}

static void fail(const wk_dec *d, const char *fmt, ...) {
  va_list args;
  fprintf(stderr, "wk_model: error in decode K=%d h=%d step %d: ", d->k, d->where_h, d->where_t);
  va_start(args, fmt);
  vfprintf(stderr, fmt, args);
  va_end(args);
  fprintf(stderr, "\n");
  exit(2);
}

static int mod1024(int32_t x) { return (int)((uint32_t)x & (WK_METRIC_MOD - 1)); }
static int signed10(int v) { return v >= WK_METRIC_MOD / 2 ? v - WK_METRIC_MOD : v; }
static int sat(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }
static int mod_ge(int x, int y) { return ((x - y) & (WK_METRIC_MOD - 1)) < WK_METRIC_MOD / 2; }

static int scale_apr(int e) {
  int magnitude = (3 * (e < 0 ? -e : e) + 2) / 4;
  return e < 0 ? -magnitude : magnitude;
}

int wk_logmap_correction(int gap) {
  if (gap < 0) gap = -gap;
  if (gap == 0) return 3;
  if (gap <= 3) return 2;
  if (gap <= 8) return 1;
  return 0;
}

int wk_max_star(int x, int y) { return (x > y ? x : y) + wk_logmap_correction(x - y); }

static int correction(const wk_dec *d, int gap) {
  return d->log_map ? wk_logmap_correction(gap) : 0;
}

static int tracing(const wk_dec *d) {
  return d->trace && d->where_h == d->trace_h && d->where_t >= d->trace_first &&
         d->where_t <= d->trace_last;
}

static void trace_metrics(const wk_dec *d, const char *name, int t, const int32_t *metric) {
  fprintf(d->trace, "%s[%d]:", name, t);
  for (int s = 0; s < NUM_STATES; s++) fprintf(d->trace, " %d", (int)metric[s]);
  fprintf(d->trace, "\n");
}

/* Candidate label: the state it comes from or goes to, and its two input bits */
static void set_label(wk_dec *d, int state, int slot, int from, int bits, int to) {
  char *label = d->trace_label[state][slot];
  size_t size = sizeof d->trace_label[state][slot];
  if (from >= 0)
    snprintf(label, size, "%d.%d%d", from & 7, (bits >> 1) & 1, bits & 1);
  else
    snprintf(label, size, "%d%d.%d", (bits >> 1) & 1, bits & 1, to & 7);
}

/* Metrics are kept as exact integers. The 10-bit value is their residue, and
   every compare checks that the exact candidates span less than 512, which is
   when the modulo compares rank the candidates as the exact values do. In
   log-MAP mode the winner takes the correction of its gap to the runner-up. */
static int32_t select_max(wk_dec *d, const int32_t *cand, int n) {
  int32_t hi = cand[0], lo = cand[0];
  int top = 0;
  for (int m = 1; m < n; m++) {
    if (cand[m] > hi) {
      hi = cand[m];
      top = m;
    }
    if (cand[m] < lo) lo = cand[m];
  }
  int span = (int)(hi - lo);
  if (span > d->max_span) d->max_span = span;
  if (span >= SPAN_LIMIT) fail(d, "metric candidates span %d, the modulo compare is wrong", span);

  int best = mod1024(cand[0]);
  for (int m = 1; m < n; m++)
    if (!mod_ge(best, mod1024(cand[m]))) best = mod1024(cand[m]);
  if (best != mod1024(hi)) fail(d, "modulo compare disagrees with the exact maximum");
  if (!d->log_map) return hi;

  /* Runner-up, exact and by modulo compares */
  int32_t second = top ? cand[0] : cand[1];
  for (int m = 0; m < n; m++)
    if (m != top && cand[m] > second) second = cand[m];
  int runner = -1;
  for (int m = 0; m < n; m++)
    if (m != top && (runner < 0 || !mod_ge(runner, mod1024(cand[m])))) runner = mod1024(cand[m]);
  if (runner != mod1024(second)) fail(d, "modulo compare disagrees with the exact runner-up");

  int gap = mod1024(mod1024(hi) - runner);
  int32_t metric = hi + correction(d, gap);
  if (tracing(d)) {
    int state = d->trace_state++ % NUM_STATES;
    fprintf(d->trace, "  state %d:", state);
    for (int m = 0; m < n; m++)
      fprintf(d->trace, "  %s %4d", d->trace_label[state][m], (int)cand[m]);
    fprintf(d->trace, "   max %4d  runner-up %4d  gap %3d  T %d  metric %4d (10-bit %3d)\n",
            (int)hi, (int)second, gap, correction(d, gap), (int)metric, mod1024(metric));
  }
  return metric;
}

static void trace_normalized(const wk_dec *d, int t, const int *an, const int *bn) {
  fprintf(d->trace, "output of step %d, an:", t);
  for (int s = 0; s < NUM_STATES; s++) fprintf(d->trace, " %d", an[s]);
  fprintf(d->trace, ", bn:");
  for (int s = 0; s < NUM_STATES; s++) fprintf(d->trace, " %d", bn[s]);
  fprintf(d->trace, "\n");
}

/* max* of two exact output-stage values */
static int star(const wk_dec *d, int x, int y) { return (x > y ? x : y) + correction(d, x - y); }

/* Group value over the eight start states: the fixed tree of the code definition */
static int group_tree(wk_dec *d, const int *sum, const char *label, int export_group) {
  int level1[4], level2[2];
  for (int s = 0; s < NUM_STATES; s++)
    if (sum[s] < -OUT_RANGE || sum[s] >= OUT_RANGE) fail(d, "path sum %d outside 12 bits", sum[s]);
  for (int n = 0; n < 4; n++) level1[n] = star(d, sum[2 * n], sum[2 * n + 1]);
  for (int n = 0; n < 2; n++) level2[n] = star(d, level1[2 * n], level1[2 * n + 1]);
  int value = star(d, level2[0], level2[1]);
  if (value < -OUT_RANGE || value >= OUT_RANGE) fail(d, "group value %d outside 12 bits", value);
  if (tracing(d) && (!export_group || d->trace_export)) {
    fprintf(d->trace, "  M(%s): P(0..7)", label);
    for (int s = 0; s < NUM_STATES; s++) fprintf(d->trace, " %5d", sum[s]);
    fprintf(d->trace, "   pairs %d %d %d %d   halves %d %d   M %d\n", level1[0], level1[1],
            level1[2], level1[3], level2[0], level2[1], value);
  }
  return value;
}

static int branch_metric(int a, int p, int u, int c) { return (u == 0 ? a : 0) + (c == 0 ? p : 0); }

static void alpha_step(wk_dec *d, const int32_t *alpha, int a0, int p0, int a1, int p1,
                       int32_t *next) {
  int32_t cand[NUM_STATES][4];
  int count[NUM_STATES] = {0};
  for (int n = 0; n < 32; n++) {
    const wk_path *p = &paths[n];
    int slot = count[p->to]++;
    cand[p->to][slot] =
        alpha[p->from] + branch_metric(a0, p0, p->u1, p->c1) + branch_metric(a1, p1, p->u2, p->c2);
    if (tracing(d)) set_label(d, p->to, slot, p->from, 2 * p->u1 + p->u2, -1);
  }
  if (tracing(d)) {
    trace_metrics(d, "alpha", d->where_t, alpha);
    fprintf(d->trace, "alpha[%d], A %d %d, P %d %d, candidates labelled s''.u1u2\n",
            d->where_t + 2, a0, a1, p0, p1);
  }
  for (int s = 0; s < NUM_STATES; s++) next[s] = select_max(d, cand[s], 4);
}

static void beta_step(wk_dec *d, const int32_t *beta, int a0, int p0, int a1, int p1,
                      int32_t *prev) {
  int32_t cand[NUM_STATES][4];
  int count[NUM_STATES] = {0};
  for (int n = 0; n < 32; n++) {
    const wk_path *p = &paths[n];
    int slot = count[p->from]++;
    cand[p->from][slot] =
        branch_metric(a0, p0, p->u1, p->c1) + branch_metric(a1, p1, p->u2, p->c2) + beta[p->to];
    if (tracing(d)) set_label(d, p->from, slot, -1, 2 * p->u1 + p->u2, p->to);
  }
  if (tracing(d)) {
    trace_metrics(d, "beta", d->where_t + 2, beta);
    fprintf(d->trace, "beta[%d], A %d %d, P %d %d, candidates labelled u1u2.s''\n",
            d->where_t, a0, a1, p0, p1);
  }
  for (int s = 0; s < NUM_STATES; s++) prev[s] = select_max(d, cand[s], 4);
}

/* Normalized metric, checked against the exact difference */
static int normalize(wk_dec *d, const int32_t *metric, int s) {
  int v = signed10(mod1024(metric[s] - metric[0]));
  if (v != metric[s] - metric[0]) fail(d, "state metrics spread past 511");
  return v;
}

static void tail_betas(wk_dec *d) {
  for (int code = 0; code < 2; code++) {
    int32_t beta[NUM_STATES];
    for (int s = 0; s < NUM_STATES; s++) beta[s] = s ? -WK_START_PENALTY : 0;
    for (int j = 2; j >= 0; j--) {
      int a = d->tail[6 * code + 2 * j];
      int p = d->tail[6 * code + 2 * j + 1];
      int32_t prev[NUM_STATES];
      d->where_t = d->k + j;
      for (int s = 0; s < NUM_STATES; s++) {
        int32_t cand[2];
        for (int u = 0; u < 2; u++)
          cand[u] = branch_metric(a, p, u, wk_parity(s, u)) + beta[wk_next_state(s, u)];
        prev[s] = select_max(d, cand, 2);
      }
      memcpy(beta, prev, sizeof beta);
    }
    memcpy(d->tail_beta[code], beta, sizeof beta);
  }
}

/* ---- Double-binary tail-biting code (code definition, Double-binary tail-biting code) ----
   The metrics are kept in natural double-binary states. The hardware's relabelled slots
   (State relabelling) change no output, and the model test checks the relabelling against
   this trellis. */

enum { DB_E10 = 0, DB_E01 = 1, DB_E11 = 2 };

typedef struct {
  int from, xy, y, w, to;
} wk_db_branch;

static wk_db_branch db_branches[32];
static int db_ready;

static void build_db_branches(void) {
  if (db_ready) return;
  int n = 0;
  for (int s = 0; s < NUM_STATES; s++)
    for (int xy = 0; xy < 4; xy++) {
      wk_db_branch *b = &db_branches[n++];
      int red = wk_db_redundancy(s, xy);
      b->from = s;
      b->xy = xy;
      b->y = red >> 1;
      b->w = red & 1;
      b->to = wk_db_next_state(s, xy);
    }
  db_ready = 1;
}

/* A-priori value of a stored symbol extrinsic: 3/4 scaling, then the clip of the mode */
static int db_apr(const wk_dec *d, int e) {
  return sat(scale_apr(e), d->log_map ? WK_DB_APR_CLIP_LOGMAP : WK_DB_APR_CLIP);
}

/* Branch metric of every transition of one step. g[xy] is G(xy). */
static void db_gammas(const wk_dec *d, int la, int lb, int ly, int lw, const int *apr,
                      int *gamma) {
  int g[4];
  g[0] = la + lb;
  g[1] = la + db_apr(d, apr[DB_E01]);
  g[2] = lb + db_apr(d, apr[DB_E10]);
  g[3] = db_apr(d, apr[DB_E11]);
  for (int n = 0; n < 32; n++) {
    const wk_db_branch *b = &db_branches[n];
    gamma[n] = g[b->xy] + (b->y ? 0 : ly) + (b->w ? 0 : lw);
  }
}

static void db_alpha_step(wk_dec *d, const int32_t *alpha, const int *gamma, int32_t *next) {
  int32_t cand[NUM_STATES][4];
  int count[NUM_STATES] = {0};
  for (int n = 0; n < 32; n++) {
    const wk_db_branch *b = &db_branches[n];
    int slot = count[b->to]++;
    cand[b->to][slot] = alpha[b->from] + gamma[n];
    if (tracing(d)) set_label(d, b->to, slot, b->from, b->xy, -1);
  }
  if (tracing(d)) {
    trace_metrics(d, "alpha", d->where_t, alpha);
    fprintf(d->trace, "alpha[%d], candidates labelled s'.xy\n", d->where_t + 1);
  }
  for (int s = 0; s < NUM_STATES; s++) {
    if (count[s] != 4) fail(d, "double-binary state %d has %d predecessors", s, count[s]);
    next[s] = select_max(d, cand[s], 4);
  }
}

static void db_beta_step(wk_dec *d, const int32_t *beta, const int *gamma, int32_t *prev) {
  int32_t cand[NUM_STATES][4];
  int count[NUM_STATES] = {0};
  for (int n = 0; n < 32; n++) {
    const wk_db_branch *b = &db_branches[n];
    int slot = count[b->from]++;
    cand[b->from][slot] = gamma[n] + beta[b->to];
    if (tracing(d)) set_label(d, b->from, slot, -1, b->xy, b->to);
  }
  if (tracing(d)) {
    trace_metrics(d, "beta", d->where_t + 1, beta);
    fprintf(d->trace, "beta[%d], candidates labelled xy.s'\n", d->where_t);
  }
  for (int s = 0; s < NUM_STATES; s++) prev[s] = select_max(d, cand[s], 4);
}

/* Inputs of step j as the decoder reads them */
typedef struct {
  int la, lb, ly, lw;
  int apr[3];
} db_step_in;

static db_step_in db_inputs(const wk_dec *d, int j) {
  db_step_in in;
  in.la = d->in[WK_IN_SYS][2 * j];
  in.lb = d->in[WK_IN_SYS][2 * j + 1];
  in.ly = d->in[WK_IN_PAR][2 * j];
  in.lw = d->in[WK_IN_PAR][2 * j + 1];
  in.apr[DB_E10] = d->in[WK_IN_APR][2 * j];
  in.apr[DB_E01] = d->in[WK_IN_APR][2 * j + 1];
  in.apr[DB_E11] = d->in11[j];
  return in;
}

/* Symbol output of step j from alpha[j] and beta[j+1] */
static void db_output(wk_dec *d, int j, const int32_t *alpha, const int32_t *beta,
                      const db_step_in *in, const int *gamma) {
  int an[NUM_STATES], bn[NUM_STATES];
  for (int s = 0; s < NUM_STATES; s++) {
    an[s] = normalize(d, alpha, s);
    bn[s] = normalize(d, beta, s);
  }
  if (tracing(d)) trace_normalized(d, j, an, bn);

  /* Path sums by couple value and natural start state */
  int sum[4][NUM_STATES];
  for (int n = 0; n < 32; n++) {
    const wk_db_branch *b = &db_branches[n];
    sum[b->xy][b->from] = an[b->from] + gamma[n] + bn[b->to];
  }
  static const char *const labels[4] = {"00", "01", "10", "11"};
  int m[4];
  for (int xy = 0; xy < 4; xy++) m[xy] = group_tree(d, sum[xy], labels[xy], 0);

  int le10 = m[2] - m[0] - db_apr(d, in->apr[DB_E10]) + in->la;
  int le01 = m[1] - m[0] - db_apr(d, in->apr[DB_E01]) + in->lb;
  int le11 = m[3] - m[0] - db_apr(d, in->apr[DB_E11]) + in->la + in->lb;
  d->out[WK_OUT_EXT][2 * j] = (int16_t)sat(le10, WK_EXT_MAX);
  d->out[WK_OUT_EXT][2 * j + 1] = (int16_t)sat(le01, WK_EXT_MAX);
  d->out11[j] = (int16_t)sat(le11, WK_EXT_MAX);
  int a1 = star(d, m[2], m[3]), a0 = star(d, m[0], m[1]);
  int b1 = star(d, m[1], m[3]), b0 = star(d, m[0], m[2]);
  d->out[WK_OUT_DEC][2 * j] = a1 > a0;
  d->out[WK_OUT_DEC][2 * j + 1] = b1 > b0;

  /* Export: bit LLRs of A and B less their channel LLRs */
  d->xs_out[2 * j] = (int16_t)sat(a0 - a1 - in->la, WK_LLR_MAX);
  d->xs_out[2 * j + 1] = (int16_t)sat(b0 - b1 - in->lb, WK_LLR_MAX);

  /* Export: the same path sums grouped by redundancy (Y, W), in branch order */
  int red_sum[4][NUM_STATES], red_count[4] = {0};
  for (int n = 0; n < 32; n++) red_count[2 * db_branches[n].y + db_branches[n].w]++;
  for (int g = 0; g < 4; g++)
    if (red_count[g] != NUM_STATES) fail(d, "redundancy group %d has %d branches", g, red_count[g]);
  memset(red_count, 0, sizeof red_count);
  for (int n = 0; n < 32; n++) {
    const wk_db_branch *b = &db_branches[n];
    int g = 2 * b->y + b->w;
    red_sum[g][red_count[g]++] = sum[b->xy][b->from];
  }
  static const char *const red_labels[4] = {"YW 00", "YW 01", "YW 10", "YW 11"};
  int my[4];
  for (int g = 0; g < 4; g++) my[g] = group_tree(d, red_sum[g], red_labels[g], 1);
  int yp = star(d, my[0], my[1]) - star(d, my[2], my[3]);
  int wp = star(d, my[0], my[2]) - star(d, my[1], my[3]);
  d->xp_out[2 * j] = (int16_t)sat(yp - in->ly, WK_LLR_MAX);
  d->xp_out[2 * j + 1] = (int16_t)sat(wp - in->lw, WK_LLR_MAX);
  if (tracing(d))
    fprintf(d->trace,
            "  LA %d LB %d LY %d LW %d   Lambda(01) %d Lambda(10) %d Lambda(11) %d   La %d %d %d   "
            "Le(01) %d Le(10) %d Le(11) %d   A: %d against %d, B: %d against %d, decisions %d %d\n",
            in->la, in->lb, in->ly, in->lw, m[1] - m[0], m[2] - m[0], m[3] - m[0],
            db_apr(d, in->apr[DB_E01]),
            db_apr(d, in->apr[DB_E10]), db_apr(d, in->apr[DB_E11]), d->out[WK_OUT_EXT][2 * j + 1],
            d->out[WK_OUT_EXT][2 * j], d->out11[j], a1, a0, b1, b0, a1 > a0, b1 > b0);
  if (tracing(d) && d->trace_export)
    fprintf(d->trace,
            "  export: A %d against %d, B %d against %d, XS %d %d   Y %d W %d, XP %d %d\n",
            a0, a1, b0, b1, d->xs_out[2 * j], d->xs_out[2 * j + 1], yp, wp, d->xp_out[2 * j],
            d->xp_out[2 * j + 1]);
}

static void alloc_export(wk_dec *d) {
  size_t k = (size_t)d->k;
  d->xs_out = (int16_t *)calloc(k, sizeof(int16_t));
  d->xp_out = (int16_t *)calloc(k, sizeof(int16_t));
  d->x_sys = (int8_t *)calloc(k, 1);
  d->x_par[0] = (int8_t *)calloc(k, 1);
  d->x_par[1] = (int8_t *)calloc(k, 1);
}

/* Export planes: a natural half writes the systematic and parity-1 planes, an interleaved
   half the parity-2 plane in its own step order, which is the order of Lp2 */
static void store_export(wk_dec *d, int h) {
  for (int t = 0; t < d->k; t++) {
    if (h & 1) {
      d->x_par[1][t] = (int8_t)d->xp_out[t];
    } else {
      d->x_sys[t] = (int8_t)d->xs_out[t];
      d->x_par[0][t] = (int8_t)d->xp_out[t];
    }
  }
}

static void *db_open(const wk_dec_cfg *cfg, const int8_t *cb) {
  int k = cfg->k, n = k / 2;
  if (k < WK_K_MIN || k > WK_K_MAX || k % 64 || n % 7 == 0) return NULL;
  if (cfg->nwin < 1 || n % cfg->nwin || (n / cfg->nwin) % 4) return NULL;
  if (cfg->max_iter < 1 || cfg->max_iter > 16) return NULL;
  if (!wk_db_tbl_check(k, &cfg->entry, NULL)) return NULL;
  build_db_branches();

  wk_dec *d = (wk_dec *)calloc(1, sizeof(wk_dec));
  d->cfg = *cfg;
  d->log_map = cfg->log_map != 0;
  d->code = WK_CODE_DB;
  d->k = k;
  d->n = n;
  d->nwin = cfg->nwin;
  d->seg = n / cfg->nwin;
  d->conflict = 0;
  d->limit = cfg->max_iter;
  d->last_h = -1;

  d->ls = (int8_t *)malloc((size_t)k);
  d->pi = (int *)malloc(sizeof(int) * (size_t)n);
  for (int c = 0; c < 2; c++) {
    d->lp[c] = (int8_t *)malloc((size_t)k);
    d->ext[c] = (int8_t *)calloc(3 * (size_t)n, 1);
    d->dec[c] = (uint8_t *)calloc((size_t)k, 1);
    for (int b = 0; b < 2; b++) {
      d->beta_bound[c][b] = (int32_t *)calloc((size_t)(n / 4 + 1) * NUM_STATES, sizeof(int32_t));
      d->alpha_bound[c][b] = (int32_t *)calloc((size_t)d->nwin * NUM_STATES, sizeof(int32_t));
    }
  }
  for (int f = 0; f < 4; f++) d->in[f] = (int16_t *)calloc((size_t)k, sizeof(int16_t));
  for (int f = 0; f < 2; f++) d->out[f] = (int16_t *)calloc((size_t)k, sizeof(int16_t));
  alloc_export(d);
  d->in11 = (int16_t *)calloc((size_t)n, sizeof(int16_t));
  d->out11 = (int16_t *)calloc((size_t)n, sizeof(int16_t));
  d->beta_work = (int32_t *)malloc(sizeof(int32_t) * (WK_SUB_WINDOW + 1) * NUM_STATES);

  for (int i = 0; i < k; i++) {
    d->ls[i] = (int8_t)sat(wk_stream_llr_code(WK_CODE_DB, k, cb, 0, i), WK_LLR_MAX);
    d->lp[0][i] = (int8_t)sat(wk_stream_llr_code(WK_CODE_DB, k, cb, 1, i), WK_LLR_MAX);
    d->lp[1][i] = (int8_t)sat(wk_stream_llr_code(WK_CODE_DB, k, cb, 2, i), WK_LLR_MAX);
  }
  for (int j = 0; j < n; j++) d->pi[j] = wk_db_pi(k, &cfg->entry, j);
  d->where_h = -1;
  return d;
}

static void db_run_half(wk_dec *d, int h) {
  int n = d->n;
  int code = h & 1;
  int iter = h >> 1;
  int rd_bank = (iter + 1) & 1;
  int wr_bank = iter & 1;
  int rd_copy = code ? COPY_B : COPY_A;
  int wr_copy = code ? COPY_A : COPY_B;

  /* Step inputs: decoder 2 reads couple pi(j), with A and B and the values of 10 and 01
     exchanged when j is odd */
  for (int j = 0; j < n; j++) {
    int c = code ? d->pi[j] : j;
    int x = code && (j & 1);
    for (int e = 0; e < 2; e++) {
      d->in[WK_IN_SYS][2 * j + e] = d->ls[2 * c + (e ^ x)];
      d->in[WK_IN_PAR][2 * j + e] = d->lp[code][2 * j + e];
      d->in[WK_IN_APR][2 * j + e] = h ? d->ext[rd_copy][3 * c + (e ^ x)] : 0;
      d->in[WK_IN_OTH][2 * j + e] = h ? d->dec[rd_copy][2 * c + (e ^ x)] : 0;
    }
    d->in11[j] = h ? d->ext[rd_copy][3 * c + DB_E11] : 0;
  }

  for (int w = 0; w < d->nwin; w++) {
    int seg_start = w * d->seg;
    int seg_end = seg_start + d->seg;
    int32_t alpha[NUM_STATES];

    /* Segment start: uniform in iteration 0, else what decoder w-1 (decoder nwin-1 for
       couple 0) reached in the previous iteration */
    for (int s = 0; s < NUM_STATES; s++)
      alpha[s] = iter == 0 ? 0 : d->alpha_bound[code][rd_bank][w * NUM_STATES + s];

    for (int start = seg_start; start < seg_end; start += WK_SUB_WINDOW) {
      int end = start + WK_SUB_WINDOW < seg_end ? start + WK_SUB_WINDOW : seg_end;
      int len = end - start;
      int32_t *beta = d->beta_work;

      /* Sub-window end: beta[N] is the beta[0] of the previous iteration */
      for (int s = 0; s < NUM_STATES; s++)
        beta[len * NUM_STATES + s] =
            iter == 0 ? 0 : d->beta_bound[code][rd_bank][(end % n) / 4 * NUM_STATES + s];

      /* Backward pass */
      for (int m = len - 1; m >= 0; m--) {
        int j = start + m, gamma[32];
        db_step_in in = db_inputs(d, j);
        db_gammas(d, in.la, in.lb, in.ly, in.lw, in.apr, gamma);
        d->where_t = j;
        db_beta_step(d, &beta[(m + 1) * NUM_STATES], gamma, &beta[m * NUM_STATES]);
      }
      memcpy(&d->beta_bound[code][wr_bank][start / 4 * NUM_STATES], beta,
             sizeof(int32_t) * NUM_STATES);

      /* Forward pass and outputs */
      for (int m = 0; m < len; m++) {
        int j = start + m, gamma[32];
        int32_t next[NUM_STATES];
        db_step_in in = db_inputs(d, j);
        db_gammas(d, in.la, in.lb, in.ly, in.lw, in.apr, gamma);
        d->where_t = j;
        db_output(d, j, alpha, &beta[(m + 1) * NUM_STATES], &in, gamma);
        db_alpha_step(d, alpha, gamma, next);
        memcpy(alpha, next, sizeof alpha);
      }
    }

    memcpy(&d->alpha_bound[code][wr_bank][((w + 1) % d->nwin) * NUM_STATES], alpha,
           sizeof alpha);
  }

  /* Symbol extrinsic and decision planes in natural couples */
  if (!d->hist[h]) d->hist[h] = (uint8_t *)calloc(WK_K_MAX, 1);
  for (int j = 0; j < n; j++) {
    int c = code ? d->pi[j] : j;
    int x = code && (j & 1);
    for (int e = 0; e < 2; e++) {
      d->ext[wr_copy][3 * c + (e ^ x)] = (int8_t)d->out[WK_OUT_EXT][2 * j + e];
      d->dec[wr_copy][2 * c + (e ^ x)] = (uint8_t)d->out[WK_OUT_DEC][2 * j + e];
      d->hist[h][2 * c + (e ^ x)] = (uint8_t)d->out[WK_OUT_DEC][2 * j + e];
    }
    d->ext[wr_copy][3 * c + DB_E11] = (int8_t)d->out11[j];
  }
  store_export(d, h);
  d->last_h = h;
}

/* ---- End of the double-binary code ---- */

void *wk_dec_open(const wk_dec_cfg *cfg, const int8_t *cb) {
  if (cfg->code == WK_CODE_DB) return db_open(cfg, cb);
  if (cfg->code != WK_CODE_BINARY) return NULL;
  int k = cfg->k;
  if (k < WK_K_MIN || k > WK_K_MAX || k % 64) return NULL;
  if (cfg->nwin < 1 || k % cfg->nwin || (k / cfg->nwin) % 8) return NULL;
  if (cfg->max_iter < 1 || cfg->max_iter > 16) return NULL;
  if (!wk_tbl_check(k, &cfg->entry, NULL, NULL)) return NULL;
  build_paths();

  wk_dec *d = (wk_dec *)calloc(1, sizeof(wk_dec));
  d->cfg = *cfg;
  d->log_map = cfg->log_map != 0;
  d->k = k;
  d->nwin = cfg->nwin;
  d->seg = k / cfg->nwin;
  d->conflict = !wk_entry_contention_free(k, &cfg->entry);
  d->limit = cfg->max_iter;
  if (d->conflict && WK_CONFLICT_BUDGET / k < d->limit) d->limit = WK_CONFLICT_BUDGET / k;
  d->last_h = -1;

  d->ls = (int8_t *)malloc((size_t)k);
  d->pi = (int *)malloc(sizeof(int) * (size_t)k);
  for (int c = 0; c < 2; c++) {
    d->lp[c] = (int8_t *)malloc((size_t)k);
    d->ext[c] = (int8_t *)calloc((size_t)k, 1);
    d->dec[c] = (uint8_t *)calloc((size_t)k, 1);
    for (int b = 0; b < 2; b++) {
      d->beta_bound[c][b] = (int32_t *)calloc((size_t)k / 8 * NUM_STATES, sizeof(int32_t));
      d->alpha_bound[c][b] = (int32_t *)calloc((size_t)d->nwin * NUM_STATES, sizeof(int32_t));
    }
  }
  for (int f = 0; f < 4; f++) d->in[f] = (int16_t *)calloc((size_t)k, sizeof(int16_t));
  for (int f = 0; f < 2; f++) d->out[f] = (int16_t *)calloc((size_t)k, sizeof(int16_t));
  alloc_export(d);
  d->beta_work = (int32_t *)malloc(sizeof(int32_t) * (WK_SUB_WINDOW / 2 + 1) * NUM_STATES);

  for (int i = 0; i < k; i++) {
    d->ls[i] = (int8_t)sat(wk_stream_llr(k, cb, 0, i), WK_LLR_MAX);
    d->lp[0][i] = (int8_t)sat(wk_stream_llr(k, cb, 1, i), WK_LLR_MAX);
    d->lp[1][i] = (int8_t)sat(wk_stream_llr(k, cb, 2, i), WK_LLR_MAX);
    d->pi[i] = wk_pi(k, &cfg->entry, i);
  }
  for (int m = 0; m < 12; m++) d->tail[m] = (int8_t)sat(wk_stream_llr(k, cb, 3, m), WK_LLR_MAX);

  d->where_h = -1;
  tail_betas(d);
  return d;
}

void wk_dec_close(void *handle) {
  wk_dec *d = (wk_dec *)handle;
  if (!d) return;
  free(d->ls);
  free(d->pi);
  for (int c = 0; c < 2; c++) {
    free(d->lp[c]);
    free(d->ext[c]);
    free(d->dec[c]);
    for (int b = 0; b < 2; b++) {
      free(d->beta_bound[c][b]);
      free(d->alpha_bound[c][b]);
    }
  }
  for (int f = 0; f < 4; f++) free(d->in[f]);
  for (int f = 0; f < 2; f++) free(d->out[f]);
  for (int h = 0; h < MAX_HALVES; h++) free(d->hist[h]);
  free(d->beta_work);
  free(d->in11);
  free(d->out11);
  free(d->xs_out);
  free(d->xp_out);
  free(d->x_sys);
  free(d->x_par[0]);
  free(d->x_par[1]);
  free(d);
}

/* Step pair output from alpha[t] and beta[t+2] */
static void pair_output(wk_dec *d, int t, const int32_t *alpha, const int32_t *beta,
                        const int *a, const int *p) {
  int an[NUM_STATES], bn[NUM_STATES];
  for (int s = 0; s < NUM_STATES; s++) {
    an[s] = normalize(d, alpha, s);
    bn[s] = normalize(d, beta, s);
  }

  if (tracing(d)) trace_normalized(d, t, an, bn);

  /* Path sums by inputs (u1, u2) and start state */
  int sum[2][2][NUM_STATES];
  for (int n = 0; n < 32; n++) {
    const wk_path *q = &paths[n];
    sum[q->u1][q->u2][q->from] = an[q->from] + branch_metric(a[0], p[0], q->u1, q->c1) +
                                 branch_metric(a[1], p[1], q->u2, q->c2) + bn[q->to];
  }
  static const char *const labels[2][2] = {{"0,0", "0,1"}, {"1,0", "1,1"}};
  int m[2][2];
  for (int u1 = 0; u1 < 2; u1++)
    for (int u2 = 0; u2 < 2; u2++) m[u1][u2] = group_tree(d, sum[u1][u2], labels[u1][u2], 0);

  int llr[2];
  llr[0] = star(d, m[0][0], m[0][1]) - star(d, m[1][0], m[1][1]);
  llr[1] = star(d, m[0][0], m[1][0]) - star(d, m[0][1], m[1][1]);
  for (int j = 0; j < 2; j++) {
    d->out[WK_OUT_EXT][t + j] = (int16_t)sat(llr[j] - a[j], WK_EXT_MAX);
    d->out[WK_OUT_DEC][t + j] = llr[j] < 0;
  }

  /* Export: the same path sums by parity bits (c1, c2), one path per start state */
  int par_sum[2][2][NUM_STATES], par_count[2][2][NUM_STATES];
  memset(par_count, 0, sizeof par_count);
  for (int n = 0; n < 32; n++) {
    const wk_path *q = &paths[n];
    par_sum[q->c1][q->c2][q->from] = sum[q->u1][q->u2][q->from];
    par_count[q->c1][q->c2][q->from]++;
  }
  for (int n = 0; n < 32; n++)
    if (par_count[n >> 4][(n >> 3) & 1][n & 7] != 1)
      fail(d, "parity group %d,%d has %d paths from state %d", n >> 4, (n >> 3) & 1,
           par_count[n >> 4][(n >> 3) & 1][n & 7], n & 7);
  static const char *const par_labels[2][2] = {{"c0,0", "c0,1"}, {"c1,0", "c1,1"}};
  int mp[2][2];
  for (int c1 = 0; c1 < 2; c1++)
    for (int c2 = 0; c2 < 2; c2++)
      mp[c1][c2] = group_tree(d, par_sum[c1][c2], par_labels[c1][c2], 1);
  int par_llr[2];
  par_llr[0] = star(d, mp[0][0], mp[0][1]) - star(d, mp[1][0], mp[1][1]);
  par_llr[1] = star(d, mp[0][0], mp[1][0]) - star(d, mp[0][1], mp[1][1]);
  for (int j = 0; j < 2; j++) {
    d->xs_out[t + j] = (int16_t)sat(llr[j] - d->in[WK_IN_SYS][t + j], WK_LLR_MAX);
    d->xp_out[t + j] = (int16_t)sat(par_llr[j] - p[j], WK_LLR_MAX);
  }
  if (tracing(d))
    fprintf(d->trace, "  LLR[%d] %d  LLR[%d] %d   A %d %d   Le %d %d\n", t, llr[0], t + 1, llr[1],
            a[0], a[1], d->out[WK_OUT_EXT][t], d->out[WK_OUT_EXT][t + 1]);
  if (tracing(d) && d->trace_export)
    fprintf(d->trace, "  export: Ls %d %d, XS %d %d   parity LLR %d %d, P %d %d, XP %d %d\n",
            d->in[WK_IN_SYS][t], d->in[WK_IN_SYS][t + 1], d->xs_out[t], d->xs_out[t + 1],
            par_llr[0], par_llr[1], p[0], p[1], d->xp_out[t], d->xp_out[t + 1]);
}

void wk_dec_run_half(void *handle, int h) {
  wk_dec *d = (wk_dec *)handle;
  int k = d->k;
  int code = h & 1;
  int iter = h >> 1;
  int rd_bank = (iter + 1) & 1;
  int wr_bank = iter & 1;
  int rd_copy = code ? COPY_B : COPY_A;
  int wr_copy = code ? COPY_A : COPY_B;

  if (h < 0 || h >= MAX_HALVES || h != d->last_h + 1) {
    d->where_h = h;
    d->where_t = 0;
    fail(d, "half-iterations must run in order from 0");
  }
  d->where_h = h;
  if (d->code == WK_CODE_DB) {
    db_run_half(d, h);
    return;
  }

  /* Step inputs */
  for (int t = 0; t < k; t++) {
    int pos = code ? d->pi[t] : t;
    d->in[WK_IN_SYS][t] = d->ls[pos];
    d->in[WK_IN_PAR][t] = d->lp[code][t];
    d->in[WK_IN_APR][t] = h ? d->ext[rd_copy][pos] : 0;
    d->in[WK_IN_OTH][t] = h ? d->dec[rd_copy][pos] : 0;
  }

  for (int w = 0; w < d->nwin; w++) {
    int seg_start = w * d->seg;
    int seg_end = seg_start + d->seg;
    int32_t alpha[NUM_STATES];

    /* Segment start */
    for (int s = 0; s < NUM_STATES; s++) {
      if (w == 0)
        alpha[s] = s ? -WK_START_PENALTY : 0;
      else if (iter == 0)
        alpha[s] = 0;
      else
        alpha[s] = d->alpha_bound[code][rd_bank][w * NUM_STATES + s];
    }

    for (int start = seg_start; start < seg_end; start += WK_SUB_WINDOW) {
      int end = start + WK_SUB_WINDOW < seg_end ? start + WK_SUB_WINDOW : seg_end;
      int pairs = (end - start) / 2;
      int32_t *beta = d->beta_work;

      /* Sub-window end */
      for (int s = 0; s < NUM_STATES; s++) {
        if (end == k)
          beta[pairs * NUM_STATES + s] = d->tail_beta[code][s];
        else if (iter == 0)
          beta[pairs * NUM_STATES + s] = 0;
        else
          beta[pairs * NUM_STATES + s] = d->beta_bound[code][rd_bank][end / 8 * NUM_STATES + s];
      }

      /* Backward pass */
      for (int n = pairs - 1; n >= 0; n--) {
        int t = start + 2 * n;
        int a[2], p[2];
        for (int j = 0; j < 2; j++) {
          a[j] = d->in[WK_IN_SYS][t + j] + scale_apr(d->in[WK_IN_APR][t + j]);
          p[j] = d->in[WK_IN_PAR][t + j];
        }
        d->where_t = t;
        beta_step(d, &beta[(n + 1) * NUM_STATES], a[0], p[0], a[1], p[1], &beta[n * NUM_STATES]);
      }
      memcpy(&d->beta_bound[code][wr_bank][start / 8 * NUM_STATES], beta,
             sizeof(int32_t) * NUM_STATES);

      /* Forward pass and outputs */
      for (int n = 0; n < pairs; n++) {
        int t = start + 2 * n;
        int a[2], p[2];
        int32_t next[NUM_STATES];
        for (int j = 0; j < 2; j++) {
          a[j] = d->in[WK_IN_SYS][t + j] + scale_apr(d->in[WK_IN_APR][t + j]);
          p[j] = d->in[WK_IN_PAR][t + j];
        }
        d->where_t = t;
        pair_output(d, t, alpha, &beta[(n + 1) * NUM_STATES], a, p);
        alpha_step(d, alpha, a[0], p[0], a[1], p[1], next);
        memcpy(alpha, next, sizeof alpha);
      }
    }

    if (w + 1 < d->nwin)
      memcpy(&d->alpha_bound[code][wr_bank][(w + 1) * NUM_STATES], alpha, sizeof alpha);
  }

  /* Extrinsic and decision planes */
  if (!d->hist[h]) d->hist[h] = (uint8_t *)calloc(WK_K_MAX, 1);
  for (int t = 0; t < k; t++) {
    int pos = code ? d->pi[t] : t;
    d->ext[wr_copy][pos] = (int8_t)d->out[WK_OUT_EXT][t];
    d->dec[wr_copy][pos] = (uint8_t)d->out[WK_OUT_DEC][t];
    d->hist[h][pos] = (uint8_t)d->out[WK_OUT_DEC][t];
  }
  store_export(d, h);
  d->last_h = h;
}

int wk_dec_in(void *handle, int field, int t) {
  wk_dec *d = (wk_dec *)handle;
  if (d->code == WK_CODE_DB && field == WK_IN_APR11) return t >= 0 && t < d->n ? d->in11[t] : 0;
  if (field < 0 || field > 3 || t < 0 || t >= d->k) return 0;
  return d->in[field][t];
}

int wk_dec_out(void *handle, int field, int t) {
  wk_dec *d = (wk_dec *)handle;
  if (d->code == WK_CODE_DB && field == WK_OUT_EXT11) return t >= 0 && t < d->n ? d->out11[t] : 0;
  if (t < 0 || t >= d->k) return 0;
  if (field == WK_OUT_XSYS) return d->xs_out[t];
  if (field == WK_OUT_XPAR) return d->xp_out[t];
  if (field < 0 || field > 1) return 0;
  return d->out[field][t];
}

/* The double-binary code has no tail: 0 */
int wk_dec_tail_beta(void *handle, int code, int state) {
  wk_dec *d = (wk_dec *)handle;
  if (d->code == WK_CODE_DB) return 0;
  if (code < 0 || code > 1 || state < 0 || state >= NUM_STATES) return 0;
  return mod1024(d->tail_beta[code][state]);
}

/* Agreement at h = 0 compares with the zero decisions that the memories
   return before anything was written. */
int wk_dec_stop_check(void *handle, int h, int *crc_pass, int *agree) {
  wk_dec *d = (wk_dec *)handle;
  if (h < 0 || h > d->last_h) {
    if (crc_pass) *crc_pass = 0;
    if (agree) *agree = 0;
    return 0;
  }
  int pass = wk_crc24_bits(d->hist[h], d->k, 0xFFFFFFu) == 0;
  int same = 1;
  for (int i = 0; i < d->k && same; i++) same = d->hist[h][i] == (h ? d->hist[h - 1][i] : 0);
  if (crc_pass) *crc_pass = pass;
  if (agree) *agree = same;
  return h >= 2 && pass && same;
}

int wk_dec_limit(void *handle, int *conflict) {
  wk_dec *d = (wk_dec *)handle;
  if (conflict) *conflict = d->conflict;
  return d->limit;
}

/* X in circular-buffer order: the inverse of the read-back of the decoder inputs */
static void export_planes(const wk_dec *d, int8_t *xcb) {
  int k = d->k, ncb = WK_NCB_CODE(d->code, k);
  for (int p = 0; p < ncb; p++) {
    if (p < k) {
      xcb[p] = d->x_sys[wk_subblock(k, p)];
    } else if (p < 3 * k) {
      int column = (p - k) / 2;
      xcb[p] = d->x_par[(p - k) & 1][wk_subblock(k, column)];
    } else {
      xcb[p] = 0;
    }
  }
}

static int decode(const wk_dec_cfg *cfg, const int8_t *cb, uint8_t *payload, wk_dec_res *res,
                  int8_t *xcb) {
  memset(res, 0, sizeof *res);
  wk_dec *d = (wk_dec *)wk_dec_open(cfg, cb);
  if (!d) return -1;

  int h = 0;
  for (;; h++) {
    wk_dec_run_half(d, h);
    if (cfg->early_term && wk_dec_stop_check(d, h, NULL, NULL)) break;
    if (h == 2 * d->limit - 1) break;
  }

  /* A stop on decoder 2 is taken at the end of the natural half after it. That half does
     not count, but its systematic and parity-1 exports stand. At the limit there is none. */
  if (xcb) {
    if ((h & 1) && h < 2 * d->limit - 1) wk_dec_run_half(d, h + 1);
    export_planes(d, xcb);
  }

  const uint8_t *bits = d->hist[h];
  res->half_iters = h + 1;
  res->crc_rem = wk_crc24_bits(bits, d->k, 0xFFFFFFu);
  res->crc_pass = res->crc_rem == 0;
  res->conflict = d->conflict;
  res->max_span = d->max_span;
  wk_pack_bits(d->k - 24, bits, payload);

  wk_dec_close(d);
  return 0;
}

int wk_decode(const wk_dec_cfg *cfg, const int8_t *cb, uint8_t *payload, wk_dec_res *res) {
  return decode(cfg, cb, payload, res, NULL);
}

int wk_decode_export(const wk_dec_cfg *cfg, const int8_t *cb, uint8_t *payload,
                     wk_dec_res *res, int8_t *xcb) {
  return decode(cfg, cb, payload, res, xcb);
}

static int sat_byte(int x) { return sat(x, WK_LLR_MAX); }

void wk_export_bytes(int code, int k, int rv, int e, const int8_t *xcb, const int8_t *cb,
                     const int8_t *burst, int8_t *out) {
  int ncb = WK_NCB_CODE(code, k);
  int k0 = rv * (ncb / 4);
  for (int j = 0; j < e; j++) {
    int p = (k0 + j) % ncb;
    if (code != WK_CODE_DB && p >= 3 * k)
      out[j] = 0;
    else
      out[j] = (int8_t)sat_byte(xcb[p] + sat_byte(cb[p]) - sat_byte(burst[j]));
  }
}

int wk_dec_max_span(void *handle) { return ((wk_dec *)handle)->max_span; }

void wk_dec_trace(void *handle, FILE *out, int h, int first, int last) {
  wk_dec *d = (wk_dec *)handle;
  d->trace = out;
  d->trace_h = h;
  d->trace_first = first;
  d->trace_last = last;
}

void wk_dec_trace_export(void *handle, int on) { ((wk_dec *)handle)->trace_export = on; }
