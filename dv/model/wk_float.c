/* Floating-point log-MAP turbo decoder for the error-rate comparison */
#include <float.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "wk_model.h"
#include "wk_model_int.h"

#define NUM_STATES 8
#define NEG_INF (-1e300)

static double max_star(double a, double b) {
  if (a < b) {
    double t = a;
    a = b;
    b = t;
  }
  if (b <= NEG_INF) return a;
  return a + log1p(exp(b - a));
}

static double branch(double a, double p, int u, int c) { return (u == 0 ? a : 0.0) + (c == 0 ? p : 0.0); }

/* One component decoder over the whole block and its tail */
/* par_llr, when given, gets the a-posteriori LLR of each step's parity bit */
static void log_map(int k, const double *a, const double *p, const double *tail, double *llr,
                    double *par_llr, double *alpha, double *beta) {
  for (int s = 0; s < NUM_STATES; s++) alpha[s] = s ? NEG_INF : 0.0;
  for (int t = 0; t < k; t++) {
    double *now = &alpha[t * NUM_STATES], *next = &alpha[(t + 1) * NUM_STATES];
    for (int s = 0; s < NUM_STATES; s++) next[s] = NEG_INF;
    for (int s = 0; s < NUM_STATES; s++)
      for (int u = 0; u < 2; u++) {
        int to = wk_next_state(s, u);
        next[to] = max_star(next[to], now[s] + branch(a[t], p[t], u, wk_parity(s, u)));
      }
    double norm = next[0];
    for (int s = 0; s < NUM_STATES; s++) next[s] -= norm;
  }

  double end[NUM_STATES];
  for (int s = 0; s < NUM_STATES; s++) end[s] = s ? NEG_INF : 0.0;
  for (int j = 2; j >= 0; j--) {
    double prev[NUM_STATES];
    for (int s = 0; s < NUM_STATES; s++) {
      prev[s] = NEG_INF;
      for (int u = 0; u < 2; u++)
        prev[s] = max_star(prev[s], branch(tail[2 * j], tail[2 * j + 1], u, wk_parity(s, u)) +
                                        end[wk_next_state(s, u)]);
    }
    memcpy(end, prev, sizeof end);
  }
  memcpy(&beta[k * NUM_STATES], end, sizeof end);

  for (int t = k - 1; t >= 0; t--) {
    double *now = &beta[t * NUM_STATES], *next = &beta[(t + 1) * NUM_STATES];
    double zero = NEG_INF, one = NEG_INF, par_zero = NEG_INF, par_one = NEG_INF;
    for (int s = 0; s < NUM_STATES; s++) {
      now[s] = NEG_INF;
      for (int u = 0; u < 2; u++) {
        int to = wk_next_state(s, u), c = wk_parity(s, u);
        double g = branch(a[t], p[t], u, c);
        now[s] = max_star(now[s], g + next[to]);
        double path = alpha[t * NUM_STATES + s] + g + next[to];
        if (u)
          one = max_star(one, path);
        else
          zero = max_star(zero, path);
        if (c)
          par_one = max_star(par_one, path);
        else
          par_zero = max_star(par_zero, path);
      }
    }
    llr[t] = zero - one;
    if (par_llr) par_llr[t] = par_zero - par_one;
    double norm = now[0];
    for (int s = 0; s < NUM_STATES; s++) now[s] -= norm;
  }
}

void wk_derate_float(int k, int rv, int e, const double *burst, double *cb) {
  int ncb = WK_NCB(k);
  int k0 = rv * (ncb / 4);
  for (int p = 0; p < ncb; p++) cb[p] = 0.0;
  for (int n = 0; n < e; n++) cb[(k0 + n) % ncb] += burst[n];
}

/* Code extrinsics in circular-buffer order from the planes in stream order */
static void export_positions(int k, const double *sys, const double *par1, const double *par2,
                             int ncb, double *x) {
  for (int p = 0; p < ncb; p++) x[p] = 0.0;
  for (int i = 0; i < k; i++) {
    int j = wk_subblock_inv(k, i);
    x[j] = sys[i];
    x[k + 2 * j] = par1[i];
    x[k + 2 * j + 1] = par2[i];
  }
}

static int decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                        uint8_t *payload, double *x) {
  size_t n = (size_t)k;
  double *work = (double *)calloc(10 * n + 2 * (n + 1) * NUM_STATES, sizeof(double));
  double *x_sys = work + 7 * n + 2 * (n + 1) * NUM_STATES, *x_par1 = x_sys + n, *x_par2 = x_par1 + n;
  double *ls = work, *lp1 = work + n, *lp2 = work + 2 * n;
  double *ext = work + 3 * n, *a = work + 4 * n;
  double *llr = work + 5 * n, *le_nat = work + 6 * n;
  double *alpha = work + 7 * n, *beta = alpha + (n + 1) * NUM_STATES;
  int *pi = (int *)malloc(sizeof(int) * n);
  uint8_t *bits = (uint8_t *)malloc(n);
  double tail[12];

  int ncb = WK_NCB(k);
  for (int i = 0; i < k; i++) {
    int j = wk_subblock_inv(k, i);
    ls[i] = cb_llr[j];
    lp1[i] = cb_llr[k + 2 * j];
    lp2[i] = cb_llr[k + 2 * j + 1];
    pi[i] = wk_pi(k, entry, i);
  }
  for (int m = 0; m < 12; m++) tail[m] = cb_llr[ncb - 12 + m];

  /* le_nat holds the extrinsic of the last decoder in natural order */
  for (int iter = 0; iter < max_iter; iter++) {
    for (int t = 0; t < k; t++) a[t] = ls[t] + le_nat[t];
    log_map(k, a, lp1, tail, llr, x ? x_par1 : NULL, alpha, beta);
    for (int t = 0; t < k; t++) ext[t] = llr[t] - a[t];
    if (x)
      for (int t = 0; t < k; t++) {
        x_sys[t] = llr[t] - ls[t];
        x_par1[t] -= lp1[t];
      }

    for (int t = 0; t < k; t++) a[t] = ls[pi[t]] + ext[pi[t]];
    log_map(k, a, lp2, tail + 6, llr, x ? x_par2 : NULL, alpha, beta);
    if (x)
      for (int t = 0; t < k; t++) x_par2[t] -= lp2[t];
    for (int t = 0; t < k; t++) {
      le_nat[pi[t]] = llr[t] - a[t];
      bits[pi[t]] = llr[t] < 0.0;
    }
  }

  int pass = wk_crc24_bits(bits, k, 0xFFFFFFu) == 0;
  wk_pack_bits(k - 24, bits, payload);
  if (x) export_positions(k, x_sys, x_par1, x_par2, ncb, x);
  free(work);
  free(pi);
  free(bits);
  return pass;
}

int wk_decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                    uint8_t *payload) {
  return decode_float(k, entry, max_iter, cb_llr, payload, NULL);
}

int wk_decode_float_export(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                           uint8_t *payload, double *x) {
  return decode_float(k, entry, max_iter, cb_llr, payload, x);
}

/* Windowed log-MAP, boundaries as in the fixed-point decoder */
typedef struct {
  int k;
  int nwin;
  int seg;
  int sub;
  int warm_up;
  double tail_beta[2][NUM_STATES];
  double *alpha_bound[2][2];
  double *beta_bound[2][2];
  double *beta;
} float_win;

static void normalize_max(double *metric) {
  double top = metric[0];
  for (int s = 1; s < NUM_STATES; s++)
    if (metric[s] > top) top = metric[s];
  for (int s = 0; s < NUM_STATES; s++) metric[s] -= top;
}

static void beta_step_float(double a, double p, const double *next, double *now) {
  for (int s = 0; s < NUM_STATES; s++) {
    now[s] = NEG_INF;
    for (int u = 0; u < 2; u++)
      now[s] = max_star(now[s], branch(a, p, u, wk_parity(s, u)) + next[wk_next_state(s, u)]);
  }
  normalize_max(now);
}

static void tail_beta_float(const double *tail, double *beta) {
  double end[NUM_STATES];
  for (int s = 0; s < NUM_STATES; s++) end[s] = s ? NEG_INF : 0.0;
  for (int j = 2; j >= 0; j--) {
    beta_step_float(tail[2 * j], tail[2 * j + 1], end, beta);
    memcpy(end, beta, sizeof end);
  }
}

static void log_map_win(float_win *d, int code, int iter, const double *a, const double *p,
                        double *llr) {
  int k = d->k;
  int rd = (iter + 1) & 1, wr = iter & 1;
  double *beta = d->beta;

  for (int w = 0; w < d->nwin; w++) {
    int seg_start = w * d->seg, seg_end = seg_start + d->seg;
    double alpha[NUM_STATES];
    for (int s = 0; s < NUM_STATES; s++) {
      if (w == 0)
        alpha[s] = s ? NEG_INF : 0.0;
      else if (iter == 0)
        alpha[s] = 0.0;
      else
        alpha[s] = d->alpha_bound[code][rd][w * NUM_STATES + s];
    }

    for (int start = seg_start; start < seg_end; start += d->sub) {
      int end = start + d->sub < seg_end ? start + d->sub : seg_end;
      int len = end - start;
      double *last = &beta[len * NUM_STATES];

      /* Sub-window end */
      if (d->warm_up) {
        int far = end + d->warm_up < k ? end + d->warm_up : k;
        double from[NUM_STATES];
        for (int s = 0; s < NUM_STATES; s++) from[s] = far == k ? d->tail_beta[code][s] : 0.0;
        for (int t = far - 1; t >= end; t--) {
          beta_step_float(a[t], p[t], from, last);
          memcpy(from, last, sizeof from);
        }
        memcpy(last, from, sizeof from);
      } else {
        for (int s = 0; s < NUM_STATES; s++) {
          if (end == k)
            last[s] = d->tail_beta[code][s];
          else if (iter == 0)
            last[s] = 0.0;
          else
            last[s] = d->beta_bound[code][rd][end / 8 * NUM_STATES + s];
        }
      }

      /* Backward pass */
      for (int n = len - 1; n >= 0; n--)
        beta_step_float(a[start + n], p[start + n], &beta[(n + 1) * NUM_STATES],
                        &beta[n * NUM_STATES]);
      memcpy(&d->beta_bound[code][wr][start / 8 * NUM_STATES], beta, sizeof(double) * NUM_STATES);

      /* Forward pass and outputs */
      for (int n = 0; n < len; n++) {
        int t = start + n;
        const double *after = &beta[(n + 1) * NUM_STATES];
        double next[NUM_STATES], zero = NEG_INF, one = NEG_INF;
        for (int s = 0; s < NUM_STATES; s++) next[s] = NEG_INF;
        for (int s = 0; s < NUM_STATES; s++)
          for (int u = 0; u < 2; u++) {
            int to = wk_next_state(s, u);
            double step = alpha[s] + branch(a[t], p[t], u, wk_parity(s, u));
            next[to] = max_star(next[to], step);
            if (u)
              one = max_star(one, step + after[to]);
            else
              zero = max_star(zero, step + after[to]);
          }
        llr[t] = zero - one;
        normalize_max(next);
        memcpy(alpha, next, sizeof alpha);
      }
    }

    if (w + 1 < d->nwin)
      memcpy(&d->alpha_bound[code][wr][(w + 1) * NUM_STATES], alpha, sizeof alpha);
  }
}

int wk_decode_float_win(int k, const wk_entry *entry, int max_iter, const wk_float_win *win,
                        const double *cb_llr, uint8_t *payload) {
  if (win->nwin < 1 || k % win->nwin || (k / win->nwin) % 8 || win->sub_window % 8 ||
      win->sub_window < 0 || win->warm_up < 0)
    return -1;
  size_t n = (size_t)k;
  float_win d;
  memset(&d, 0, sizeof d);
  d.k = k;
  d.nwin = win->nwin;
  d.seg = k / win->nwin;
  d.sub = win->sub_window ? win->sub_window : d.seg;
  d.warm_up = win->warm_up;
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < 2; b++) {
      d.alpha_bound[c][b] = (double *)calloc((size_t)d.nwin * NUM_STATES, sizeof(double));
      d.beta_bound[c][b] = (double *)calloc(n / 8 * NUM_STATES, sizeof(double));
    }
  d.beta = (double *)malloc(sizeof(double) * (size_t)(d.sub + 1) * NUM_STATES);

  double *work = (double *)calloc(7 * n, sizeof(double));
  double *ls = work, *lp1 = work + n, *lp2 = work + 2 * n;
  double *ext = work + 3 * n, *a = work + 4 * n;
  double *llr = work + 5 * n, *le_nat = work + 6 * n;
  int *pi = (int *)malloc(sizeof(int) * n);
  uint8_t *bits = (uint8_t *)malloc(n);

  int ncb = WK_NCB(k);
  for (int i = 0; i < k; i++) {
    int j = wk_subblock_inv(k, i);
    ls[i] = cb_llr[j];
    lp1[i] = cb_llr[k + 2 * j];
    lp2[i] = cb_llr[k + 2 * j + 1];
    pi[i] = wk_pi(k, entry, i);
  }
  tail_beta_float(&cb_llr[ncb - 12], d.tail_beta[0]);
  tail_beta_float(&cb_llr[ncb - 6], d.tail_beta[1]);

  for (int iter = 0; iter < max_iter; iter++) {
    for (int t = 0; t < k; t++) a[t] = ls[t] + le_nat[t];
    log_map_win(&d, 0, iter, a, lp1, llr);
    for (int t = 0; t < k; t++) ext[t] = llr[t] - a[t];

    for (int t = 0; t < k; t++) a[t] = ls[pi[t]] + ext[pi[t]];
    log_map_win(&d, 1, iter, a, lp2, llr);
    for (int t = 0; t < k; t++) {
      le_nat[pi[t]] = llr[t] - a[t];
      bits[pi[t]] = llr[t] < 0.0;
    }
  }

  int pass = wk_crc24_bits(bits, k, 0xFFFFFFu) == 0;
  wk_pack_bits(k - 24, bits, payload);
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < 2; b++) {
      free(d.alpha_bound[c][b]);
      free(d.beta_bound[c][b]);
    }
  free(d.beta);
  free(work);
  free(pi);
  free(bits);
  return pass;
}

/* ---- Double-binary tail-biting code: floating-point symbol log-MAP ----
   Each component decoder runs the full trellis of N couples with exact symbol MAP (log-MAP,
   max* with its log correction). The recursions run on probabilities, each step scaled to
   sum 1, which gives the log-sum-exp over every path without a log and an exp per
   transition. The circular recursion is approximated by a wrap-around pre-run in every
   half-iteration: alpha[0] is the alpha reached after running the last DB_WRAP couples (the
   whole block when N is smaller) forward from uniform metrics, and beta[N] the beta reached
   after running the first DB_WRAP couples backward from uniform metrics. Symbol extrinsics
   pass between the decoders unscaled and unclipped; only a probability below the smallest
   normal double is taken as that value, which bounds a log ratio by about 708. */
#define DB_WRAP 256

typedef struct {
  int from, xy, y, w, to;
} db_branch_f;

static db_branch_f db_trellis[32];
static int db_trellis_ready;

static void db_build_trellis(void) {
  if (db_trellis_ready) return;
  int n = 0;
  for (int s = 0; s < NUM_STATES; s++)
    for (int xy = 0; xy < 4; xy++) {
      db_branch_f *b = &db_trellis[n++];
      int red = wk_db_redundancy(s, xy);
      b->from = s;
      b->xy = xy;
      b->y = red >> 1;
      b->w = red & 1;
      b->to = wk_db_next_state(s, xy);
    }
  db_trellis_ready = 1;
}

/* Step inputs: LA, LB, LY, LW and the a-priori values of 10, 01 and 11 */
typedef struct {
  double la, lb, ly, lw, apr10, apr01, apr11;
} db_in_f;

static void scale_sum(double *metric) {
  double sum = 0.0;
  for (int s = 0; s < NUM_STATES; s++) sum += metric[s];
  for (int s = 0; s < NUM_STATES; s++) metric[s] /= sum;
}

static void db_alpha_p(const double *alpha, const double *e, double *next) {
  for (int s = 0; s < NUM_STATES; s++) next[s] = 0.0;
  for (int t = 0; t < 32; t++) next[db_trellis[t].to] += alpha[db_trellis[t].from] * e[t];
  scale_sum(next);
}

static void db_beta_p(const double *beta, const double *e, double *prev) {
  for (int s = 0; s < NUM_STATES; s++) prev[s] = 0.0;
  for (int t = 0; t < 32; t++) prev[db_trellis[t].from] += e[t] * beta[db_trellis[t].to];
  scale_sum(prev);
}

static double log_floor(double p) { return log(p > DBL_MIN ? p : DBL_MIN); }

/* One component decoder: symbol log ratios lambda[4j + xy] = log P(xy)/P(00) of couple j.
   e[32j + t] is the branch probability exp(gamma) of transition t, with gamma as in the
   fixed-point decoder, scaled per couple so that its largest factor is 1. */
static void db_map(int n, const db_in_f *in, double *e, double *alpha, double *beta,
                   double *lambda, double *bit_llr) {
  int wrap = n < DB_WRAP ? n : DB_WRAP;
  for (int j = 0; j < n; j++) {
    const db_in_f *s = &in[j];
    double g[4] = {s->la + s->lb, s->la + s->apr01, s->lb + s->apr10, s->apr11};
    double top = g[0], gx[4], ty[2], tw[2];
    for (int xy = 1; xy < 4; xy++)
      if (g[xy] > top) top = g[xy];
    for (int xy = 0; xy < 4; xy++) gx[xy] = exp(g[xy] - top);
    double ymax = s->ly > 0.0 ? s->ly : 0.0, wmax = s->lw > 0.0 ? s->lw : 0.0;
    ty[0] = exp(s->ly - ymax);
    ty[1] = exp(-ymax);
    tw[0] = exp(s->lw - wmax);
    tw[1] = exp(-wmax);
    for (int t = 0; t < 32; t++) {
      const db_branch_f *b = &db_trellis[t];
      e[32 * j + t] = gx[b->xy] * ty[b->y] * tw[b->w];
    }
  }

  double start[NUM_STATES], step[NUM_STATES];
  for (int s = 0; s < NUM_STATES; s++) start[s] = 1.0 / NUM_STATES;
  for (int j = n - wrap; j < n; j++) {
    db_alpha_p(start, &e[32 * j], step);
    memcpy(start, step, sizeof start);
  }
  memcpy(alpha, start, sizeof start);
  for (int j = 0; j < n; j++)
    db_alpha_p(&alpha[j * NUM_STATES], &e[32 * j], &alpha[(j + 1) * NUM_STATES]);

  for (int s = 0; s < NUM_STATES; s++) start[s] = 1.0 / NUM_STATES;
  for (int j = wrap - 1; j >= 0; j--) {
    db_beta_p(start, &e[32 * j], step);
    memcpy(start, step, sizeof start);
  }
  memcpy(&beta[n * NUM_STATES], start, sizeof start);
  for (int j = n - 1; j >= 0; j--)
    db_beta_p(&beta[(j + 1) * NUM_STATES], &e[32 * j], &beta[j * NUM_STATES]);

  for (int j = 0; j < n; j++) {
    double p[4] = {0.0, 0.0, 0.0, 0.0};
    const double *a = &alpha[j * NUM_STATES], *b = &beta[(j + 1) * NUM_STATES];
    for (int t = 0; t < 32; t++) {
      const db_branch_f *br = &db_trellis[t];
      p[br->xy] += a[br->from] * e[32 * j + t] * b[br->to];
    }
    double l0 = log_floor(p[0]);
    for (int xy = 0; xy < 4; xy++) lambda[4 * j + xy] = log_floor(p[xy]) - l0;

    /* A-posteriori LLRs of A, B, Y and W */
    if (bit_llr) {
      double q[4] = {0.0, 0.0, 0.0, 0.0};
      for (int t = 0; t < 32; t++) {
        const db_branch_f *br = &db_trellis[t];
        q[2 * br->y + br->w] += a[br->from] * e[32 * j + t] * b[br->to];
      }
      double *out = &bit_llr[4 * j];
      out[0] = log_floor(p[0] + p[1]) - log_floor(p[2] + p[3]);
      out[1] = log_floor(p[0] + p[2]) - log_floor(p[1] + p[3]);
      out[2] = log_floor(q[0] + q[1]) - log_floor(q[2] + q[3]);
      out[3] = log_floor(q[0] + q[2]) - log_floor(q[1] + q[3]);
    }
  }
}

static int db_decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                           uint8_t *payload, double *x) {
  int n = k / 2;
  double *bit_llr = x ? (double *)malloc(sizeof(double) * 4 * (size_t)n) : NULL;
  double *planes = x ? (double *)malloc(sizeof(double) * 3 * (size_t)k) : NULL;
  db_build_trellis();
  double *ls = (double *)malloc(sizeof(double) * 3 * (size_t)k);
  double *lp[2] = {ls + k, ls + 2 * k};
  db_in_f *in = (db_in_f *)malloc(sizeof(db_in_f) * (size_t)n);
  double *e = (double *)malloc(sizeof(double) * 32 * (size_t)n);
  double *alpha = (double *)malloc(sizeof(double) * (size_t)(n + 1) * NUM_STATES);
  double *beta = (double *)malloc(sizeof(double) * (size_t)(n + 1) * NUM_STATES);
  double *lambda = (double *)malloc(sizeof(double) * 4 * (size_t)n);
  /* Symbol extrinsics in natural couples: the values of 10, 01 and 11 */
  double *ext1 = (double *)calloc(3 * (size_t)n, sizeof(double));
  double *ext2 = (double *)calloc(3 * (size_t)n, sizeof(double));
  int *pi = (int *)malloc(sizeof(int) * (size_t)n);
  uint8_t *bits = (uint8_t *)calloc((size_t)k, 1);

  for (int i = 0; i < k; i++) {
    int j = wk_subblock_inv(k, i);
    ls[i] = cb_llr[j];
    lp[0][i] = cb_llr[k + 2 * j];
    lp[1][i] = cb_llr[k + 2 * j + 1];
  }
  for (int j = 0; j < n; j++) pi[j] = wk_db_pi(k, entry, j);

  /* Decoder 2 reads couple pi(j), with A and B and the values of 10 and 01 exchanged for
     an odd j, as the fixed-point decoder does */
  for (int iter = 0; iter < max_iter; iter++) {
    for (int code = 0; code < 2; code++) {
      const double *apr = code ? ext1 : ext2;
      double *out = code ? ext2 : ext1;
      for (int j = 0; j < n; j++) {
        int c = code ? pi[j] : j, x = code && (j & 1);
        db_in_f *s = &in[j];
        s->la = ls[2 * c + x];
        s->lb = ls[2 * c + 1 - x];
        s->ly = lp[code][2 * j];
        s->lw = lp[code][2 * j + 1];
        s->apr10 = apr[3 * c + x];
        s->apr01 = apr[3 * c + 1 - x];
        s->apr11 = apr[3 * c + 2];
      }
      db_map(n, in, e, alpha, beta, lambda, bit_llr);
      for (int j = 0; x && j < n; j++) {
        const db_in_f *s = &in[j];
        const double *out = &bit_llr[4 * j];
        if (!code) {
          planes[2 * j] = out[0] - s->la;
          planes[2 * j + 1] = out[1] - s->lb;
        }
        planes[k * (1 + code) + 2 * j] = out[2] - s->ly;
        planes[k * (1 + code) + 2 * j + 1] = out[3] - s->lw;
      }
      for (int j = 0; j < n; j++) {
        int c = code ? pi[j] : j, x = code && (j & 1);
        const db_in_f *s = &in[j];
        const double *m = &lambda[4 * j];
        out[3 * c + x] = m[2] - s->apr10 + s->la;
        out[3 * c + 1 - x] = m[1] - s->apr01 + s->lb;
        out[3 * c + 2] = m[3] - s->apr11 + s->la + s->lb;
        if (code) {
          /* Bit decisions from decoder 2's symbol probabilities, P(A=1) against P(A=0) */
          bits[2 * c + x] = (uint8_t)(max_star(m[2], m[3]) > max_star(m[0], m[1]));
          bits[2 * c + 1 - x] = (uint8_t)(max_star(m[1], m[3]) > max_star(m[0], m[2]));
        }
      }
    }
  }

  int pass = wk_crc24_bits(bits, k, 0xFFFFFFu) == 0;
  wk_pack_bits(k - 24, bits, payload);
  if (x) export_positions(k, planes, planes + k, planes + 2 * k, 3 * k, x);
  free(bit_llr);
  free(planes);
  free(ls);
  free(in);
  free(e);
  free(alpha);
  free(beta);
  free(lambda);
  free(ext1);
  free(ext2);
  free(pi);
  free(bits);
  return pass;
}

int wk_db_decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                       uint8_t *payload) {
  return db_decode_float(k, entry, max_iter, cb_llr, payload, NULL);
}

int wk_db_decode_float_export(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                              uint8_t *payload, double *x) {
  return db_decode_float(k, entry, max_iter, cb_llr, payload, x);
}
