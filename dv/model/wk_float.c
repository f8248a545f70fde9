/* Floating-point log-MAP turbo decoder for the error-rate comparison */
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
static void log_map(int k, const double *a, const double *p, const double *tail, double *llr,
                    double *alpha, double *beta) {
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
    double zero = NEG_INF, one = NEG_INF;
    for (int s = 0; s < NUM_STATES; s++) {
      now[s] = NEG_INF;
      for (int u = 0; u < 2; u++) {
        int to = wk_next_state(s, u);
        double g = branch(a[t], p[t], u, wk_parity(s, u));
        now[s] = max_star(now[s], g + next[to]);
        double path = alpha[t * NUM_STATES + s] + g + next[to];
        if (u)
          one = max_star(one, path);
        else
          zero = max_star(zero, path);
      }
    }
    llr[t] = zero - one;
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

int wk_decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                    uint8_t *payload) {
  size_t n = (size_t)k;
  double *work = (double *)calloc(7 * n + 2 * (n + 1) * NUM_STATES, sizeof(double));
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
    log_map(k, a, lp1, tail, llr, alpha, beta);
    for (int t = 0; t < k; t++) ext[t] = llr[t] - a[t];

    for (int t = 0; t < k; t++) a[t] = ls[pi[t]] + ext[pi[t]];
    log_map(k, a, lp2, tail + 6, llr, alpha, beta);
    for (int t = 0; t < k; t++) {
      le_nat[pi[t]] = llr[t] - a[t];
      bits[pi[t]] = llr[t] < 0.0;
    }
  }

  int pass = wk_crc24_bits(bits, k, 0xFFFFFFu) == 0;
  wk_pack_bits(k - 24, bits, payload);
  free(work);
  free(pi);
  free(bits);
  return pass;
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
   Each component decoder runs the full trellis of N couples. The circular recursion is
   approximated by a wrap-around pre-run in every half-iteration: alpha[0] is the alpha
   reached after running the last DB_WRAP couples (the whole block when N is smaller) forward
   from uniform metrics, and beta[N] the beta reached after running the first DB_WRAP couples
   backward from uniform metrics. Every sum over paths is an exact log-sum-exp (max* with its
   log correction). Symbol extrinsics pass between the decoders unscaled and unclipped. */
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

/* log(sum exp(v[i])) */
static double log_sum(const double *v, int n) {
  double top = v[0];
  for (int i = 1; i < n; i++)
    if (v[i] > top) top = v[i];
  double sum = 0.0;
  for (int i = 0; i < n; i++) sum += exp(v[i] - top);
  return top + log(sum);
}

/* Step inputs: LA, LB, LY, LW and the a-priori values of 10, 01 and 11 */
typedef struct {
  double la, lb, ly, lw, apr10, apr01, apr11;
} db_in_f;

static void db_gamma_f(const db_in_f *in, double *gamma) {
  double g[4] = {in->la + in->lb, in->la + in->apr01, in->lb + in->apr10, in->apr11};
  for (int n = 0; n < 32; n++) {
    const db_branch_f *b = &db_trellis[n];
    gamma[n] = g[b->xy] + (b->y ? 0.0 : in->ly) + (b->w ? 0.0 : in->lw);
  }
}

static void db_alpha_f(const double *alpha, const double *gamma, double *next) {
  double cand[NUM_STATES][4];
  int count[NUM_STATES] = {0};
  for (int n = 0; n < 32; n++) {
    const db_branch_f *b = &db_trellis[n];
    cand[b->to][count[b->to]++] = alpha[b->from] + gamma[n];
  }
  for (int s = 0; s < NUM_STATES; s++) next[s] = log_sum(cand[s], 4);
  normalize_max(next);
}

static void db_beta_f(const double *beta, const double *gamma, double *prev) {
  double cand[NUM_STATES][4];
  int count[NUM_STATES] = {0};
  for (int n = 0; n < 32; n++) {
    const db_branch_f *b = &db_trellis[n];
    cand[b->from][count[b->from]++] = gamma[n] + beta[b->to];
  }
  for (int s = 0; s < NUM_STATES; s++) prev[s] = log_sum(cand[s], 4);
  normalize_max(prev);
}

/* One component decoder: symbol log ratios m[4j + xy] = log P(xy)/P(00) at couple j */
static void db_log_map(int n, const db_in_f *in, double *gamma, double *alpha, double *beta,
                       double *lambda) {
  int wrap = n < DB_WRAP ? n : DB_WRAP;
  for (int j = 0; j < n; j++) db_gamma_f(&in[j], &gamma[32 * j]);

  double start[NUM_STATES], step[NUM_STATES];
  for (int s = 0; s < NUM_STATES; s++) start[s] = 0.0;
  for (int j = n - wrap; j < n; j++) {
    db_alpha_f(start, &gamma[32 * j], step);
    memcpy(start, step, sizeof start);
  }
  memcpy(alpha, start, sizeof start);
  for (int j = 0; j < n; j++) db_alpha_f(&alpha[j * NUM_STATES], &gamma[32 * j], &alpha[(j + 1) * NUM_STATES]);

  for (int s = 0; s < NUM_STATES; s++) start[s] = 0.0;
  for (int j = wrap - 1; j >= 0; j--) {
    db_beta_f(start, &gamma[32 * j], step);
    memcpy(start, step, sizeof start);
  }
  memcpy(&beta[n * NUM_STATES], start, sizeof start);
  for (int j = n - 1; j >= 0; j--) db_beta_f(&beta[(j + 1) * NUM_STATES], &gamma[32 * j], &beta[j * NUM_STATES]);

  for (int j = 0; j < n; j++) {
    double cand[4][8];
    int count[4] = {0, 0, 0, 0};
    for (int t = 0; t < 32; t++) {
      const db_branch_f *b = &db_trellis[t];
      cand[b->xy][count[b->xy]++] =
          alpha[j * NUM_STATES + b->from] + gamma[32 * j + t] + beta[(j + 1) * NUM_STATES + b->to];
    }
    double m[4];
    for (int xy = 0; xy < 4; xy++) m[xy] = log_sum(cand[xy], 8);
    for (int xy = 0; xy < 4; xy++) lambda[4 * j + xy] = m[xy] - m[0];
  }
}

int wk_db_decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                       uint8_t *payload) {
  int n = k / 2;
  db_build_trellis();
  double *ls = (double *)malloc(sizeof(double) * 3 * (size_t)k);
  double *lp[2] = {ls + k, ls + 2 * k};
  db_in_f *in = (db_in_f *)malloc(sizeof(db_in_f) * (size_t)n);
  double *gamma = (double *)malloc(sizeof(double) * 32 * (size_t)n);
  double *alpha = (double *)malloc(sizeof(double) * (size_t)(n + 1) * NUM_STATES);
  double *beta = (double *)malloc(sizeof(double) * (size_t)(n + 1) * NUM_STATES);
  double *lambda = (double *)malloc(sizeof(double) * 4 * (size_t)n);
  /* Symbol extrinsics in natural couples, values of 10, 01 and 11 */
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
      db_log_map(n, in, gamma, alpha, beta, lambda);
      for (int j = 0; j < n; j++) {
        int c = code ? pi[j] : j, x = code && (j & 1);
        const db_in_f *s = &in[j];
        const double *m = &lambda[4 * j];
        out[3 * c + x] = m[2] - s->apr10 + s->la;
        out[3 * c + 1 - x] = m[1] - s->apr01 + s->lb;
        out[3 * c + 2] = m[3] - s->apr11 + s->la + s->lb;
        if (code) {
          /* Bit decisions from the symbol probabilities of decoder 2 */
          double one_a[2] = {m[2], m[3]}, zero_a[2] = {m[0], m[1]};
          double one_b[2] = {m[1], m[3]}, zero_b[2] = {m[0], m[2]};
          int a = log_sum(one_a, 2) > log_sum(zero_a, 2);
          int b = log_sum(one_b, 2) > log_sum(zero_b, 2);
          bits[2 * c + x] = (uint8_t)a;
          bits[2 * c + 1 - x] = (uint8_t)b;
        }
      }
    }
  }

  int pass = wk_crc24_bits(bits, k, 0xFFFFFFu) == 0;
  wk_pack_bits(k - 24, bits, payload);
  free(ls);
  free(in);
  free(gamma);
  free(alpha);
  free(beta);
  free(lambda);
  free(ext1);
  free(ext2);
  free(pi);
  free(bits);
  return pass;
}
