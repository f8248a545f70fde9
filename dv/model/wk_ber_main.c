/* Block error rate of the fixed-point and floating-point decoders, and the metric span search */
#define _POSIX_C_SOURCE 200809L
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "wk_model.h"
#include "wk_model_int.h"

#define BER_K 1024
#define BER_ITER 8
#define MAX_ERRORS 100
#define MAX_BLOCKS 20000
#define TARGET_BLER 1e-2
#define STEP_DB 0.1
#define MAX_POINTS 40

typedef struct {
  double eb_n0_db;
  int blocks;
  int errors;
} ber_point;

typedef struct {
  int count;
  ber_point point[MAX_POINTS];
  double crossing_db;
} ber_curve;

/* One block at one point: returns 1 on a block error */
static int run_block(int fixed, double scale, double es_n0_db, uint64_t seed) {
  static uint8_t payload[BER_K / 8], decoded[BER_K / 8], cbits[WK_NCB(BER_K)];
  static int8_t llr[WK_NCB(BER_K)], cb[WK_NCB(BER_K)];
  static double llr_float[WK_NCB(BER_K)], cb_float[WK_NCB(BER_K)];
  int k = BER_K, e = WK_NCB(BER_K);
  wk_entry entry;
  wk_tbl_default(k / 64 - 1, &entry);

  wk_rng rng;
  wk_rng_seed(&rng, seed ^ 0xA5A5A5A5ull);
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)wk_rng_next(&rng);
  wk_encode(k, &entry, payload, cbits);

  /* Rate 1/3 with rv 0 sends the buffer as it is */
  if (fixed) {
    wk_awgn(seed, es_n0_db, scale, e, cbits, llr, NULL);
    wk_derate(k, 0, e, llr, NULL, cb);
    wk_dec_cfg cfg;
    memset(&cfg, 0, sizeof cfg);
    cfg.k = k;
    cfg.nwin = 8;
    cfg.entry = entry;
    cfg.max_iter = BER_ITER;
    cfg.early_term = 0;
    wk_dec_res res;
    wk_decode(&cfg, cb, decoded, &res);
  } else {
    wk_awgn(seed, es_n0_db, 1.0, e, cbits, NULL, llr_float);
    wk_derate_float(k, 0, e, llr_float, cb_float);
    wk_decode_float(k, &entry, BER_ITER, cb_float, decoded);
  }
  return memcmp(payload, decoded, (size_t)(k - 24) / 8) != 0;
}

static double es_of_eb(double eb_n0_db) {
  /* Eb counts payload bits */
  double rate = (double)(BER_K - 24) / WK_NCB(BER_K);
  return eb_n0_db + 10.0 * log10(rate);
}

static ber_point run_point(int fixed, double scale, double eb_n0_db, int index) {
  ber_point pt = {eb_n0_db, 0, 0};
  while (pt.errors < MAX_ERRORS && pt.blocks < MAX_BLOCKS) {
    uint64_t seed = ((uint64_t)index << 32) | (uint64_t)pt.blocks;
    pt.errors += run_block(fixed, scale, es_of_eb(eb_n0_db), seed);
    pt.blocks++;
  }
  return pt;
}

/* Sweep upward until the BLER is under target, then interpolate in log BLER */
static ber_curve sweep(int fixed, double scale, double start_db) {
  ber_curve curve;
  memset(&curve, 0, sizeof curve);
  curve.crossing_db = NAN;
  for (int n = 0; n < MAX_POINTS; n++) {
    double eb = start_db + STEP_DB * n;
    ber_point pt = run_point(fixed, scale, eb, (int)lround(eb * 100.0) + 1000);
    curve.point[curve.count++] = pt;
    double bler = (double)pt.errors / pt.blocks;
    fprintf(stderr, "%s Eb/N0 %.2f dB: %d errors in %d blocks, BLER %.3g\n",
            fixed ? "fixed" : "float", eb, pt.errors, pt.blocks, bler);
    if (bler < TARGET_BLER) {
      if (n == 0 || pt.errors == 0) break;
      ber_point *hi = &curve.point[n - 1];
      double b0 = log10((double)hi->errors / hi->blocks), b1 = log10(bler);
      curve.crossing_db = hi->eb_n0_db + STEP_DB * (b0 - log10(TARGET_BLER)) / (b0 - b1);
      break;
    }
  }
  return curve;
}

/* Metric span search */
#define NUM_STATES 8
#define TABLE_BITS 20
#define TABLE_SIZE (1u << TABLE_BITS)
#define MAX_VECTORS ((int)(TABLE_SIZE / 2))

typedef struct {
  int16_t m[NUM_STATES];
} vec;

static vec *table;
static uint8_t *used;
static vec *queue;

static uint32_t hash_vec(const vec *v) {
  uint64_t h = 1469598103934665603ull;
  for (int s = 0; s < NUM_STATES; s++) h = (h ^ (uint16_t)v->m[s]) * 1099511628211ull;
  return (uint32_t)(h >> 20) & (TABLE_SIZE - 1);
}

static int insert(const vec *v) {
  uint32_t slot = hash_vec(v);
  while (used[slot]) {
    if (!memcmp(&table[slot], v, sizeof *v)) return 0;
    slot = (slot + 1) & (TABLE_SIZE - 1);
  }
  used[slot] = 1;
  table[slot] = *v;
  return 1;
}

typedef struct {
  int from, u1, c1, u2, c2, to;
} path;

/* Breadth-first search over normalized metric vectors under extreme inputs */
static int span_search(int a_max, int p_max, int backward, int *vectors, int *complete) {
  path paths[32];
  int n = 0;
  for (int s = 0; s < NUM_STATES; s++)
    for (int u1 = 0; u1 < 2; u1++)
      for (int u2 = 0; u2 < 2; u2++) {
        int mid = wk_next_state(s, u1);
        paths[n].from = s;
        paths[n].u1 = u1;
        paths[n].c1 = wk_parity(s, u1);
        paths[n].u2 = u2;
        paths[n].c2 = wk_parity(mid, u2);
        paths[n].to = wk_next_state(mid, u2);
        n++;
      }

  memset(used, 0, TABLE_SIZE);
  int head = 0, tail = 0, worst = 0;
  vec start_zero, start_uniform;
  for (int s = 0; s < NUM_STATES; s++) {
    start_zero.m[s] = (int16_t)(s ? 0 : WK_START_PENALTY);
    start_uniform.m[s] = 0;
  }
  if (insert(&start_zero)) queue[tail++] = start_zero;
  if (insert(&start_uniform)) queue[tail++] = start_uniform;

  *complete = 1;
  while (head < tail) {
    vec v = queue[head++];
    for (int in = 0; in < 16; in++) {
      int a0 = in & 1 ? a_max : -a_max, p0 = in & 2 ? p_max : -p_max;
      int a1 = in & 4 ? a_max : -a_max, p1 = in & 8 ? p_max : -p_max;
      int cand[NUM_STATES][4], count[NUM_STATES] = {0};
      for (int q = 0; q < 32; q++) {
        const path *p = &paths[q];
        int g = (p->u1 ? 0 : a0) + (p->c1 ? 0 : p0) + (p->u2 ? 0 : a1) + (p->c2 ? 0 : p1);
        if (backward)
          cand[p->from][count[p->from]++] = v.m[p->to] + g;
        else
          cand[p->to][count[p->to]++] = v.m[p->from] + g;
      }
      vec next;
      int low = 1 << 30;
      int best[NUM_STATES];
      for (int s = 0; s < NUM_STATES; s++) {
        int hi = cand[s][0], lo = cand[s][0];
        for (int j = 1; j < 4; j++) {
          if (cand[s][j] > hi) hi = cand[s][j];
          if (cand[s][j] < lo) lo = cand[s][j];
        }
        if (hi - lo > worst) worst = hi - lo;
        best[s] = hi;
        if (hi < low) low = hi;
      }
      for (int s = 0; s < NUM_STATES; s++) next.m[s] = (int16_t)(best[s] - low);
      if (tail >= MAX_VECTORS) {
        *complete = 0;
        continue;
      }
      if (insert(&next)) queue[tail++] = next;
    }
  }
  *vectors = tail;
  return worst;
}

int main(int argc, char **argv) {
  double scale = argc > 1 ? atof(argv[1]) : 4.0;
  double start_db = argc > 2 ? atof(argv[2]) : 0.7;
  const char *mode = argc > 3 ? argv[3] : "all";
  time_t begin = time(NULL);
  int ber_ok = 1;
  if (strcmp(mode, "span")) {

  printf("ber: K=%d, E=%d, %d iterations, early termination off, BPSK over AWGN, "
         "fixed-point LLR scale %.2f\n",
         BER_K, WK_NCB(BER_K), BER_ITER, scale);

  /* Two processes: floating point in the child */
  int fds[2];
  if (pipe(fds)) return 1;
  pid_t child = fork();
  if (child < 0) return 1;
  if (child == 0) {
    close(fds[0]);
    ber_curve curve = sweep(0, 1.0, start_db);
    ssize_t written = write(fds[1], &curve, sizeof curve);
    _exit(written == (ssize_t)sizeof curve ? 0 : 1);
  }
  close(fds[1]);
  ber_curve fixed = sweep(1, scale, start_db);
  ber_curve flt;
  ssize_t got = read(fds[0], &flt, sizeof flt);
  int status = 0;
  waitpid(child, &status, 0);
  if (got != (ssize_t)sizeof flt || status != 0) {
    printf("ber: FAIL, the floating-point run did not finish\n");
    return 1;
  }

  const ber_curve *curves[2] = {&fixed, &flt};
  const char *names[2] = {"fixed", "float"};
  printf("%-6s %8s %8s %8s %10s\n", "model", "Eb/N0", "blocks", "errors", "BLER");
  for (int c = 0; c < 2; c++)
    for (int n = 0; n < curves[c]->count; n++) {
      const ber_point *pt = &curves[c]->point[n];
      printf("%-6s %8.2f %8d %8d %10.3g\n", names[c], pt->eb_n0_db, pt->blocks, pt->errors,
             (double)pt->errors / pt->blocks);
    }
  printf("ber: BLER 1e-2 at Eb/N0 %.3f dB (fixed) and %.3f dB (float), gap %.3f dB, %ld s\n",
         fixed.crossing_db, flt.crossing_db, fixed.crossing_db - flt.crossing_db,
         (long)(time(NULL) - begin));
  ber_ok = !isnan(fixed.crossing_db) && !isnan(flt.crossing_db);
  }
  if (!strcmp(mode, "ber")) return ber_ok ? 0 : 1;

  /* Metric spans under extreme inputs */
  table = (vec *)malloc(sizeof(vec) * TABLE_SIZE);
  used = (uint8_t *)malloc(TABLE_SIZE);
  queue = (vec *)malloc(sizeof(vec) * MAX_VECTORS);
  static const int a_limits[2] = {126, 158};
  for (int l = 0; l < 2; l++)
    for (int backward = 0; backward < 2; backward++) {
      int vectors = 0, complete = 0;
      int worst = span_search(a_limits[l], WK_LLR_MAX, backward, &vectors, &complete);
      printf("span: |A| %d, |P| %d, %s: largest radix-4 candidate span %d over %d metric "
             "vectors (%s)\n",
             a_limits[l], WK_LLR_MAX, backward ? "beta" : "alpha", worst, vectors,
             complete ? "search complete" : "search cut at the vector limit");
    }
  return ber_ok ? 0 : 1;
}
