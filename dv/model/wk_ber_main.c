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

#define MAX_ERRORS 100
#define MAX_BLOCKS 10000
#define TARGET_BLER 1e-2
#define STEP_DB 0.1
#define MAX_POINTS 40

typedef struct {
  int k;
  int e;
  int iterations;
  double scale;
  double start_db;
} ber_setup;

typedef struct {
  double eb_n0_db;
  int blocks;
  int errors;
} ber_point;

typedef struct {
  int count;
  ber_point point[MAX_POINTS];
  double crossing_db;
  long seconds;
} ber_curve;

/* One block at one point, rv 0: returns 1 on a block error */
static int run_block(const ber_setup *setup, int fixed, double es_n0_db, uint64_t seed) {
  static uint8_t payload[WK_K_MAX / 8], decoded[WK_K_MAX / 8];
  static uint8_t cbits[WK_NCB(WK_K_MAX)], bits[WK_NCB(WK_K_MAX)];
  static int8_t llr[WK_NCB(WK_K_MAX)], cb[WK_NCB(WK_K_MAX)];
  static double llr_float[WK_NCB(WK_K_MAX)], cb_float[WK_NCB(WK_K_MAX)];
  int k = setup->k, e = setup->e;
  wk_entry entry;
  wk_tbl_default(k / 64 - 1, &entry);

  wk_rng rng;
  wk_rng_seed(&rng, seed ^ 0xA5A5A5A5ull);
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)wk_rng_next(&rng);
  wk_encode(k, &entry, payload, cbits);
  wk_rate_match(k, 0, e, cbits, bits);

  /* Both decoders see the same noise for a given seed */
  if (fixed) {
    wk_awgn(seed, es_n0_db, setup->scale, e, bits, llr, NULL);
    wk_derate(k, 0, e, llr, NULL, cb);
    wk_dec_cfg cfg;
    memset(&cfg, 0, sizeof cfg);
    cfg.k = k;
    cfg.nwin = 8;
    cfg.entry = entry;
    cfg.max_iter = setup->iterations;
    cfg.early_term = 0;
    wk_dec_res res;
    if (wk_decode(&cfg, cb, decoded, &res)) {
      fprintf(stderr, "ber: the decoder refused K=%d with the default entry\n", k);
      exit(1);
    }
  } else {
    wk_awgn(seed, es_n0_db, 1.0, e, bits, NULL, llr_float);
    wk_derate_float(k, 0, e, llr_float, cb_float);
    wk_decode_float(k, &entry, setup->iterations, cb_float, decoded);
  }
  return memcmp(payload, decoded, (size_t)(k - 24) / 8) != 0;
}

/* Eb counts payload bits: Es/N0 = Eb/N0 + 10 log10((K-24)/E) */
static double es_of_eb(const ber_setup *setup, double eb_n0_db) {
  return eb_n0_db + 10.0 * log10((double)(setup->k - 24) / setup->e);
}

static ber_point run_point(const ber_setup *setup, int fixed, double eb_n0_db, int index) {
  ber_point pt = {eb_n0_db, 0, 0};
  while (pt.errors < MAX_ERRORS && pt.blocks < MAX_BLOCKS) {
    uint64_t seed = ((uint64_t)index << 32) | (uint64_t)pt.blocks;
    pt.errors += run_block(setup, fixed, es_of_eb(setup, eb_n0_db), seed);
    pt.blocks++;
  }
  return pt;
}

/* Sweep upward until the BLER is under target, then interpolate in log BLER */
static ber_curve sweep(const ber_setup *setup, int fixed) {
  ber_curve curve;
  memset(&curve, 0, sizeof curve);
  curve.crossing_db = NAN;
  time_t begin = time(NULL);
  for (int n = 0; n < MAX_POINTS; n++) {
    double eb = setup->start_db + STEP_DB * n;
    ber_point pt = run_point(setup, fixed, eb, (int)lround(eb * 100.0) + 1000);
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
  curve.seconds = (long)(time(NULL) - begin);
  return curve;
}

static void summary(const ber_setup *setup, const char *name, const ber_curve *curve) {
  long blocks = 0;
  for (int n = 0; n < curve->count; n++) blocks += curve->point[n].blocks;
  printf("ber: %s K=%d E=%d %d iterations: BLER 1e-2 at Eb/N0 %.3f dB, %d points, %ld blocks, "
         "%ld s\n",
         name, setup->k, setup->e, setup->iterations, curve->crossing_db, curve->count, blocks,
         curve->seconds);
}

static int run_ber(const ber_setup *setup) {
  time_t begin = time(NULL);
  printf("ber: K=%d, E=%d (rate %.3f), rv 0, %d iterations, early termination off, BPSK over "
         "AWGN, fixed-point LLR scale %.2f, at most %d errors or %d blocks a point\n",
         setup->k, setup->e, (double)setup->k / setup->e, setup->iterations, setup->scale,
         MAX_ERRORS, MAX_BLOCKS);

  /* Two processes: floating point in the child */
  int fds[2];
  if (pipe(fds)) return 0;
  pid_t child = fork();
  if (child < 0) return 0;
  if (child == 0) {
    close(fds[0]);
    ber_curve curve = sweep(setup, 0);
    ssize_t written = write(fds[1], &curve, sizeof curve);
    _exit(written == (ssize_t)sizeof curve ? 0 : 1);
  }
  close(fds[1]);
  ber_curve fixed = sweep(setup, 1);
  ber_curve flt;
  size_t got = 0;
  for (ssize_t n; got < sizeof flt; got += (size_t)n)
    if ((n = read(fds[0], (char *)&flt + got, sizeof flt - got)) <= 0) break;
  int status = 0;
  waitpid(child, &status, 0);
  if (got != sizeof flt || !WIFEXITED(status) || WEXITSTATUS(status)) {
    printf("ber: FAIL, the floating-point run did not finish\n");
    return 0;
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
  summary(setup, "fixed", &fixed);
  summary(setup, "float", &flt);
  int ok = !isnan(fixed.crossing_db) && !isnan(flt.crossing_db);
  if (ok)
    printf("ber: gap %.3f dB (fixed minus float), %ld s\n", fixed.crossing_db - flt.crossing_db,
           (long)(time(NULL) - begin));
  else
    printf("ber: FAIL, a curve has no 1e-2 crossing between %.2f and %.2f dB\n", setup->start_db,
           setup->start_db + STEP_DB * (MAX_POINTS - 1));
  return ok;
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

/* Metric spans under extreme inputs */
static int run_span(void) {
  table = (vec *)malloc(sizeof(vec) * TABLE_SIZE);
  used = (uint8_t *)malloc(TABLE_SIZE);
  queue = (vec *)malloc(sizeof(vec) * MAX_VECTORS);
  if (!table || !used || !queue) {
    printf("span: FAIL, out of memory\n");
    return 0;
  }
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
  return 1;
}

static void usage(const char *program) {
  fprintf(stderr, "usage: %s ber K E ITERATIONS [SCALE [START_DB]]\n       %s span\n", program,
          program);
}

int main(int argc, char **argv) {
  if (argc >= 2 && !strcmp(argv[1], "span")) return run_span() ? 0 : 1;
  if (argc < 5 || argc > 7 || strcmp(argv[1], "ber")) {
    usage(argv[0]);
    return 2;
  }
  ber_setup setup;
  setup.k = atoi(argv[2]);
  setup.e = atoi(argv[3]);
  setup.iterations = atoi(argv[4]);
  setup.scale = argc > 5 ? atof(argv[5]) : 4.0;
  setup.start_db = argc > 6 ? atof(argv[6]) : 0.5;
  int k = setup.k;
  if (k < WK_K_MIN || k > WK_K_MAX || k % 64 || setup.e < (6 * k + 4) / 5 || setup.e > WK_NCB(k) ||
      setup.iterations < 1 || setup.iterations > 16 || !(setup.scale > 0.0)) {
    fprintf(stderr, "ber: K, E or the iteration count out of range\n");
    return 2;
  }
  return run_ber(&setup) ? 0 : 1;
}
