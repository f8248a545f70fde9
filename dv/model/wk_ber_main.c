/* Block error rate of the fixed-point and floating-point decoders, and the metric span search */
#define _POSIX_C_SOURCE 200809L
#include <errno.h>
#include <math.h>
#include <poll.h>
#include <pthread.h>
#include <signal.h>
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
#define MAX_POINTS 40
#define MAX_CURVES 8
#define MAX_WORKERS 64
#define PROGRESS_SECONDS 300

/* Decoders a run can compare */
typedef struct {
  const char *name;
  int fixed;
  wk_float_win win;
} decoder;

static const decoder decoders[] = {
    {"fixed", 1, {8, WK_SUB_WINDOW, 0}},
    {"float", 0, {1, 0, 0}},
    {"float-sub32", 0, {8, 32, 0}},
    {"float-sub64", 0, {8, 64, 0}},
    {"float-sub32-warm32", 0, {8, 32, 32}},
    {"float-seg", 0, {8, 0, 0}},
};
#define NUM_DECODERS ((int)(sizeof decoders / sizeof decoders[0]))

typedef struct {
  int code;
  int log_map;
  int k;
  int e;
  int rv;
  wk_entry entry;
  int iterations;
  double scale;
  double start_db[MAX_CURVES];
  double step_db;
  int workers;
  int crossing_optional;
  int show_rank;
  int curves;
  int decoder[MAX_CURVES];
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

/* One block of one decoder at one point: returns 1 on a block error */
static int run_block(const ber_setup *setup, const decoder *dec, double es_n0_db, uint64_t seed) {
  static uint8_t payload[WK_K_MAX / 8], decoded[WK_K_MAX / 8];
  static uint8_t cbits[WK_NCB(WK_K_MAX)], bits[WK_NCB(WK_K_MAX)];
  static int8_t llr[WK_NCB(WK_K_MAX)], cb[WK_NCB(WK_K_MAX)];
  static double llr_float[WK_NCB(WK_K_MAX)], cb_float[WK_NCB(WK_K_MAX)];
  int k = setup->k, e = setup->e, rv = setup->rv;
  wk_entry entry = setup->entry;

  wk_rng rng;
  wk_rng_seed(&rng, seed ^ 0xA5A5A5A5ull);
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)wk_rng_next(&rng);

  /* Double-binary code: the fixed-point decoder and the symbol log-MAP decoder */
  if (setup->code == WK_CODE_DB) {
    wk_encode_code(WK_CODE_DB, k, &entry, payload, cbits);
    wk_rate_match_code(WK_CODE_DB, k, rv, e, cbits, bits);
    if (dec->fixed) {
      wk_awgn(seed, es_n0_db, setup->scale, e, bits, llr, NULL);
      wk_derate_code(WK_CODE_DB, k, rv, e, llr, NULL, cb);
      wk_dec_cfg cfg;
      memset(&cfg, 0, sizeof cfg);
      cfg.k = k;
      cfg.nwin = dec->win.nwin;
      cfg.entry = entry;
      cfg.max_iter = setup->iterations;
      cfg.early_term = 0;
      cfg.code = WK_CODE_DB;
      cfg.log_map = setup->log_map;
      wk_dec_res res;
      if (wk_decode(&cfg, cb, decoded, &res)) {
        fprintf(stderr, "ber: the decoder refused K=%d with this entry\n", k);
        exit(1);
      }
    } else {
      wk_awgn(seed, es_n0_db, 1.0, e, bits, NULL, llr_float);
      wk_derate_float_code(WK_CODE_DB, k, rv, e, llr_float, cb_float);
      wk_db_decode_float(k, &entry, setup->iterations, cb_float, decoded);
    }
    return memcmp(payload, decoded, (size_t)(k - 24) / 8) != 0;
  }

  wk_encode(k, &entry, payload, cbits);
  wk_rate_match(k, rv, e, cbits, bits);

  /* Every decoder sees the same noise for a given seed */
  if (dec->fixed) {
    wk_awgn(seed, es_n0_db, setup->scale, e, bits, llr, NULL);
    wk_derate(k, rv, e, llr, NULL, cb);
    wk_dec_cfg cfg;
    memset(&cfg, 0, sizeof cfg);
    cfg.k = k;
    cfg.nwin = dec->win.nwin;
    cfg.entry = entry;
    cfg.max_iter = setup->iterations;
    cfg.early_term = 0;
    cfg.log_map = setup->log_map;
    wk_dec_res res;
    if (wk_decode(&cfg, cb, decoded, &res)) {
      fprintf(stderr, "ber: the decoder refused K=%d with this entry\n", k);
      exit(1);
    }
  } else {
    wk_awgn(seed, es_n0_db, 1.0, e, bits, NULL, llr_float);
    wk_derate_float(k, rv, e, llr_float, cb_float);
    if (dec->win.nwin == 1 && !dec->win.sub_window)
      wk_decode_float(k, &entry, setup->iterations, cb_float, decoded);
    else if (wk_decode_float_win(k, &entry, setup->iterations, &dec->win, cb_float, decoded) < 0) {
      fprintf(stderr, "ber: %s cannot split K=%d\n", dec->name, k);
      exit(1);
    }
  }
  return memcmp(payload, decoded, (size_t)(k - 24) / 8) != 0;
}

/* Eb counts payload bits: Es/N0 = Eb/N0 + 10 log10((K-24)/E) */
static double es_of_eb(const ber_setup *setup, double eb_n0_db) {
  return eb_n0_db + 10.0 * log10((double)(setup->k - 24) / setup->e);
}

/* Block seed from the point and the block index alone, so that the worker count
   changes nothing */
static uint64_t block_seed(double eb_n0_db, int block) {
  uint64_t index = (uint64_t)(lround(eb_n0_db * 100.0) + 1000);
  return (index << 32) | (uint64_t)block;
}

/* Worker pool */
typedef struct {
  int curve;
  int point;
  int block;
  double eb_n0_db;
} task;

typedef struct {
  int worker;
  int curve;
  int point;
  int block;
  int error;
} result;

typedef struct {
  pid_t pid[MAX_WORKERS];
  int task_fd[MAX_WORKERS];
  int result_fd;
  int busy[MAX_WORKERS];
} pool;

static int read_all(int fd, void *buffer, size_t size) {
  size_t got = 0;
  while (got < size) {
    ssize_t n = read(fd, (char *)buffer + got, size - got);
    if (n < 0 && errno == EINTR) continue;
    if (n <= 0) return 0;
    got += (size_t)n;
  }
  return 1;
}

static int write_all(int fd, const void *buffer, size_t size) {
  size_t put = 0;
  while (put < size) {
    ssize_t n = write(fd, (const char *)buffer + put, size - put);
    if (n < 0 && errno == EINTR) continue;
    if (n <= 0) return 0;
    put += (size_t)n;
  }
  return 1;
}

static void worker_loop(const ber_setup *setup, int id, int task_fd, int result_fd) {
  task job;
  while (read_all(task_fd, &job, sizeof job)) {
    const decoder *dec = &decoders[setup->decoder[job.curve]];
    result out = {id, job.curve, job.point, job.block, 0};
    out.error = run_block(setup, dec, es_of_eb(setup, job.eb_n0_db),
                          block_seed(job.eb_n0_db, job.block));
    if (!write_all(result_fd, &out, sizeof out)) break;
  }
  _exit(0);
}

/* Every result is smaller than PIPE_BUF, so the workers share one result pipe */
static int pool_start(pool *pl, const ber_setup *setup) {
  int results[2];
  memset(pl, 0, sizeof *pl);
  if (pipe(results)) return 0;
  pl->result_fd = results[0];
  for (int w = 0; w < setup->workers; w++) {
    int tasks[2];
    if (pipe(tasks)) return 0;
    pid_t pid = fork();
    if (pid < 0) return 0;
    if (pid == 0) {
      close(tasks[1]);
      close(results[0]);
      for (int v = 0; v < w; v++) close(pl->task_fd[v]);
      worker_loop(setup, w, tasks[0], results[1]);
    }
    close(tasks[0]);
    pl->pid[w] = pid;
    pl->task_fd[w] = tasks[1];
  }
  close(results[1]);
  return 1;
}

static int pool_stop(pool *pl, const ber_setup *setup) {
  int ok = 1;
  for (int w = 0; w < setup->workers; w++) close(pl->task_fd[w]);
  result discard;
  while (read_all(pl->result_fd, &discard, sizeof discard)) {
  }
  close(pl->result_fd);
  for (int w = 0; w < setup->workers; w++) {
    int status = 0;
    if (waitpid(pl->pid[w], &status, 0) != pl->pid[w] || !WIFEXITED(status) ||
        WEXITSTATUS(status))
      ok = 0;
  }
  return ok;
}

/* Sweep state of one curve. A point's block outcomes land in any order and
   are counted in block order, which fixes where the point stops. */
typedef struct {
  ber_curve curve;
  int active;
  int point;
  double eb_n0_db;
  int issued;
  int in_flight;
  int counted;
  int errors;
  int8_t outcome[MAX_BLOCKS];
  time_t begin;
} sweep_state;

static volatile sig_atomic_t stop_requested;

static void request_stop(int signal_number) {
  (void)signal_number;
  stop_requested = 1;
}

static void sweep_open_point(const ber_setup *setup, sweep_state *sw, int index) {
  sw->eb_n0_db = setup->start_db[index] + setup->step_db * sw->point;
  sw->issued = 0;
  sw->counted = 0;
  sw->errors = 0;
  memset(sw->outcome, -1, sizeof sw->outcome);
}

/* Close the point when its count is decided, then open the next one or end the curve */
static void sweep_advance(const ber_setup *setup, sweep_state *sw, int index) {
  while (sw->counted < MAX_BLOCKS && sw->errors < MAX_ERRORS && sw->outcome[sw->counted] >= 0)
    sw->errors += sw->outcome[sw->counted++];
  if (sw->counted < MAX_BLOCKS && sw->errors < MAX_ERRORS) return;

  ber_curve *curve = &sw->curve;
  ber_point pt = {sw->eb_n0_db, sw->counted, sw->errors};
  curve->point[curve->count++] = pt;
  double bler = (double)pt.errors / pt.blocks;
  fprintf(stderr, "%s Eb/N0 %.2f dB: %d errors in %d blocks, BLER %.3g\n",
          decoders[setup->decoder[index]].name, pt.eb_n0_db, pt.errors, pt.blocks, bler);

  int done = 0;
  if (bler < TARGET_BLER) {
    if (sw->point > 0 && pt.errors > 0) {
      ber_point *hi = &curve->point[sw->point - 1];
      double b0 = log10((double)hi->errors / hi->blocks), b1 = log10(bler);
      curve->crossing_db = hi->eb_n0_db + setup->step_db * (b0 - log10(TARGET_BLER)) / (b0 - b1);
    }
    done = 1;
  }
  if (++sw->point == MAX_POINTS) done = 1;
  if (done) {
    sw->active = 0;
    curve->seconds = (long)(time(NULL) - sw->begin);
  } else {
    sweep_open_point(setup, sw, index);
  }
}

/* Counted blocks of the open points, for a long run that is watched or stopped */
static void sweep_progress(const ber_setup *setup, const sweep_state *sweeps, const char *why) {
  for (int c = 0; c < setup->curves; c++)
    if (sweeps[c].active)
      fprintf(stderr, "%s: %s Eb/N0 %.2f dB: %d errors in the first %d blocks\n", why,
              decoders[setup->decoder[c]].name, sweeps[c].eb_n0_db, sweeps[c].errors,
              sweeps[c].counted);
}

/* All curves share the pool. A free worker takes the next block of the
   active curve with the fewest blocks in flight. */
static int sweep_all(const ber_setup *setup, sweep_state *sweeps) {
  pool pl;
  if (!pool_start(&pl, setup)) {
    fprintf(stderr, "ber: cannot start %d workers\n", setup->workers);
    return 0;
  }
  for (int c = 0; c < setup->curves; c++) {
    sweep_state *sw = &sweeps[c];
    memset(&sw->curve, 0, sizeof sw->curve);
    sw->curve.crossing_db = NAN;
    sw->active = 1;
    sw->point = 0;
    sw->in_flight = 0;
    sw->begin = time(NULL);
    sweep_open_point(setup, sw, c);
  }

  int ok = 1, busy = 0;
  time_t last_report = time(NULL);
  for (;;) {
    if (stop_requested) {
      sweep_progress(setup, sweeps, "stopped");
      ok = 0;
      break;
    }
    if (time(NULL) - last_report >= PROGRESS_SECONDS) {
      sweep_progress(setup, sweeps, "progress");
      last_report = time(NULL);
    }

    for (int w = 0; w < setup->workers; w++) {
      if (pl.busy[w]) continue;
      int pick = -1;
      for (int c = 0; c < setup->curves; c++) {
        sweep_state *sw = &sweeps[c];
        if (!sw->active || sw->issued == MAX_BLOCKS) continue;
        if (pick < 0 || sw->in_flight < sweeps[pick].in_flight) pick = c;
      }
      if (pick < 0) break;
      sweep_state *sw = &sweeps[pick];
      task job = {pick, sw->point, sw->issued, sw->eb_n0_db};
      if (!write_all(pl.task_fd[w], &job, sizeof job)) {
        ok = 0;
        break;
      }
      sw->issued++;
      sw->in_flight++;
      pl.busy[w] = 1;
      busy++;
    }
    if (!ok || !busy) break;

    /* A worker that dies would leave its block pending for ever */
    struct pollfd ready = {pl.result_fd, POLLIN, 0};
    int polled = poll(&ready, 1, 1000);
    if (polled < 0 && errno == EINTR) continue;
    if (polled == 0) {
      for (int w = 0; w < setup->workers; w++)
        if (waitpid(pl.pid[w], NULL, WNOHANG) != 0) ok = 0;
      if (!ok) break;
      continue;
    }
    result got;
    if (!read_all(pl.result_fd, &got, sizeof got)) {
      ok = 0;
      break;
    }
    if (got.worker < 0 || got.worker >= setup->workers || got.curve < 0 ||
        got.curve >= setup->curves || !pl.busy[got.worker]) {
      ok = 0;
      break;
    }
    pl.busy[got.worker] = 0;
    busy--;
    sweep_state *sw = &sweeps[got.curve];
    sw->in_flight--;

    /* Blocks of a point that is already closed are dropped */
    if (!sw->active || got.point != sw->point) continue;
    sw->outcome[got.block] = (int8_t)got.error;
    sweep_advance(setup, sw, got.curve);
  }

  if (!pool_stop(&pl, setup)) ok = 0;
  if (!ok && !stop_requested) fprintf(stderr, "ber: a worker failed or the pool lost a result\n");
  for (int c = 0; c < setup->curves; c++)
    if (sweeps[c].active) ok = 0;
  return ok;
}

static void summary(const ber_setup *setup, const char *name, const ber_curve *curve) {
  long blocks = 0;
  for (int n = 0; n < curve->count; n++) blocks += curve->point[n].blocks;
  printf("ber: %s K=%d E=%d rv %d %d iterations: ", name, setup->k, setup->e, setup->rv,
         setup->iterations);
  if (isnan(curve->crossing_db))
    printf("no BLER 1e-2 crossing");
  else
    printf("BLER 1e-2 at Eb/N0 %.3f dB", curve->crossing_db);
  printf(", %d points, %ld blocks, %ld s\n", curve->count, blocks, curve->seconds);
}

/* Rank over GF(2) of the map from the K block bits to the E burst bits. Full
   rank means the burst determines the block, so a failure to decode it at high
   SNR is the decoder's and not the code's. */
static void rsc_column(int k, const uint8_t *c, uint8_t *parity, uint8_t *tail) {
  int state = 0;
  for (int n = 0; n < k; n++) {
    parity[n] = (uint8_t)wk_parity(state, c[n]);
    state = wk_next_state(state, c[n]);
  }
  for (int j = 0; j < 3; j++) {
    int u = wk_tail_input(state);
    tail[2 * j] = (uint8_t)u;
    tail[2 * j + 1] = (uint8_t)wk_parity(state, u);
    state = wk_next_state(state, u);
  }
}

static int burst_rank(const ber_setup *setup) {
  int k = setup->k, e = setup->e, ncb = WK_NCB(k);
  int start = setup->rv * (ncb / 4);
  size_t words = (size_t)(k + 63) / 64;
  uint64_t *rows = (uint64_t *)calloc((size_t)e * words, sizeof(uint64_t));
  uint8_t *c = (uint8_t *)calloc(5 * (size_t)k, 1);
  uint8_t *interleaved = c + k, *p1 = c + 2 * k, *p2 = c + 3 * k;
  uint8_t *buffer = (uint8_t *)malloc((size_t)ncb), tail[12];
  int *pi = (int *)malloc(sizeof(int) * (size_t)k);
  if (!rows || !c || !buffer || !pi) return -1;
  for (int i = 0; i < k; i++) pi[i] = wk_pi(k, &setup->entry, i);

  /* One column per block bit */
  for (int bit = 0; bit < k; bit++) {
    memset(c, 0, (size_t)k);
    c[bit] = 1;
    for (int n = 0; n < k; n++) interleaved[n] = c[pi[n]];
    rsc_column(k, c, p1, tail);
    rsc_column(k, interleaved, p2, tail + 6);
    for (int j = 0; j < k; j++) {
      int from = wk_subblock(k, j);
      buffer[j] = c[from];
      buffer[k + 2 * j] = p1[from];
      buffer[k + 2 * j + 1] = p2[from];
    }
    memcpy(&buffer[3 * k], tail, sizeof tail);
    for (int n = 0; n < e; n++)
      if (buffer[(start + n) % ncb]) rows[(size_t)n * words + bit / 64] |= 1ull << (bit % 64);
  }

  /* Gaussian elimination */
  int rank = 0;
  for (int bit = 0; bit < k && rank < e; bit++) {
    size_t word = (size_t)bit / 64;
    uint64_t mask = 1ull << (bit % 64);
    int pivot = -1;
    for (int r = rank; r < e && pivot < 0; r++)
      if (rows[(size_t)r * words + word] & mask) pivot = r;
    if (pivot < 0) continue;
    for (size_t w = 0; w < words; w++) {
      uint64_t swap = rows[(size_t)pivot * words + w];
      rows[(size_t)pivot * words + w] = rows[(size_t)rank * words + w];
      rows[(size_t)rank * words + w] = swap;
    }
    for (int r = 0; r < e; r++)
      if (r != rank && (rows[(size_t)r * words + word] & mask))
        for (size_t w = word; w < words; w++)
          rows[(size_t)r * words + w] ^= rows[(size_t)rank * words + w];
    rank++;
  }
  free(rows);
  free(c);
  free(buffer);
  free(pi);
  return rank;
}

static int run_ber(const ber_setup *setup) {
  time_t begin = time(NULL);
  printf("ber: %sK=%d, E=%d (rate %.3f), rv %d, %d iterations, early termination off, BPSK over "
         "AWGN, fixed-point LLR scale %.2f, at most %d errors or %d blocks a point, %d workers\n",
         setup->code == WK_CODE_DB ? "double-binary code, " : "", setup->k, setup->e,
         (double)setup->k / setup->e, setup->rv, setup->iterations, setup->scale, MAX_ERRORS,
         MAX_BLOCKS, setup->workers);
  for (int c = 0; c < setup->curves; c++)
    if (decoders[setup->decoder[c]].fixed) {
      printf("ber: fixed-point decoder in %s mode\n", setup->log_map ? "log-MAP" : "max-log-MAP");
      break;
    }
  if (setup->code == WK_CODE_DB)
    printf("ber: a-priori clip R=%d, floating point is the symbol log-MAP decoder\n",
           setup->log_map ? WK_DB_APR_CLIP_LOGMAP : WK_DB_APR_CLIP);
  printf("ber: table entry P=%d Q=(%d, %d, %d, %d)\n", setup->entry.p, setup->entry.q[0],
         setup->entry.q[1], setup->entry.q[2], setup->entry.q[3]);
  if (setup->show_rank) {
    int rank = burst_rank(setup);
    if (rank < 0) {
      printf("ber: FAIL, out of memory for the rank of the burst map\n");
      return 0;
    }
    printf("ber: the burst map from %d block bits to %d burst bits has rank %d over GF(2)\n",
           setup->k, setup->e, rank);
  }
  fflush(stdout);

  static sweep_state sweeps[MAX_CURVES];
  if (!sweep_all(setup, sweeps)) {
    printf("ber: FAIL, the run %s\n", stop_requested ? "was stopped" : "did not finish");
    return 0;
  }

  printf("%-20s %8s %8s %8s %10s\n", "decoder", "Eb/N0", "blocks", "errors", "BLER");
  for (int c = 0; c < setup->curves; c++)
    for (int n = 0; n < sweeps[c].curve.count; n++) {
      const ber_point *pt = &sweeps[c].curve.point[n];
      printf("%-20s %8.2f %8d %8d %10.3g\n", decoders[setup->decoder[c]].name, pt->eb_n0_db,
             pt->blocks, pt->errors, (double)pt->errors / pt->blocks);
    }
  int crossed = 1;
  for (int c = 0; c < setup->curves; c++) {
    summary(setup, decoders[setup->decoder[c]].name, &sweeps[c].curve);
    if (isnan(sweeps[c].curve.crossing_db)) crossed = 0;
  }
  if (setup->curves == 2 && crossed)
    printf("ber: gap %.3f dB (%s minus %s), %ld s\n",
           sweeps[0].curve.crossing_db - sweeps[1].curve.crossing_db,
           decoders[setup->decoder[0]].name, decoders[setup->decoder[1]].name,
           (long)(time(NULL) - begin));
  else
    printf("ber: %ld s\n", (long)(time(NULL) - begin));
  if (!crossed)
    printf("ber: %sa curve has no 1e-2 crossing within %d points of %.2f dB\n",
           setup->crossing_optional ? "" : "FAIL, ", MAX_POINTS, setup->step_db);
  return crossed || setup->crossing_optional;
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

/* Metric span proof of both codes (code definition, Span bound of each code, and Log-MAP
   mode, Span bound).

   Every path metric is a sum of step inputs, each with the coefficient 0 or 1, so the
   difference of two candidates of one compare is a difference of two maxima of such sums,
   which is monotone in every single input. Its largest value over the input ranges is
   therefore taken with every input at one of its ends. A binary radix-4 step has 16 such
   combinations of A and P over its two steps, with |A| up to 31 plus the a-priori limit, and
   a double-binary step 128 of LA, LB, LY, LW at +-31 and the three a-priori values at +-R.

   Upper bound. Every metric vector of the decoder is a start vector taken through t steps,
   counted across iterations through the saved boundaries: the uniform start, and for the
   binary code the state-0 start of alpha and the tail beta. For t >= k, the survivor of a
   state passes through some state r at time t-k, and when every state is reached from r in
   k steps, each candidate difference at time t is at most the same difference for the
   vector that starts at r alone and takes the same k steps. B(k) is the largest span over
   those vectors, for every r and every input sequence. The compares at t < k are enumerated
   from the starts.

   In log-MAP mode every state of every step adds a correction of 0 to 3. We take each one as
   a free term in [0, 3], which keeps the metrics maxima of sums with coefficients 0 or 1.
   The larger candidate of a difference gains at most 3 for each step it has passed and the
   smaller one loses nothing, so the bound becomes B(k) + 3k, and the span of a start after t
   steps plus 3t (plus 9 after the three radix-2 steps of the binary tail beta). We take the
   k that gives the smallest bound. The real table is one choice of the free terms, so the
   bound holds for it.

   Lower bound. A beam search from the starts keeps the metric vectors with the largest next
   span at every depth, with the real correction in log-MAP mode. A span it finds is reached
   by a real input sequence.

   A limit passes when its bound is under 512 and fails when a reached span is 512 or more.
   Otherwise it is undecided, which counts as not passing. The same argument bounds the
   difference of two metrics of one time, which the output stage normalizes. */
#define SP_NEG (-30000)
#define SP_LIMIT 512
#define SP_BEAM_WIDTH 5000
#define SP_BEAM_DEPTH 24
#define SP_MAX_DEPTH 6
#define SP_TERM_MAX 3
#define SP_TAIL_STEPS 3
#define SP_TAIL_VECTORS 64
#define SP_GROUPS 2
#define SP_APR_BINARY ((3 * WK_EXT_MAX + 2) / 4)
/* Output stage: 12-bit path sums, three levels of a group tree and the pair of an LLR or a
   decision */
#define SP_PATH_MAX 2047
#define SP_TREE_LEVELS 4

typedef struct {
  int16_t m[NUM_STATES];
} sp_vec;

typedef struct {
  sp_vec *v;
  uint32_t *slot;
  uint64_t cap, n;
} sp_set;

typedef struct {
  int inputs;
  int gamma[128][32];
  int gamma_max;
  int cand_state[NUM_STATES][4];
  int cand_branch[NUM_STATES][4];
  int pair_bound[NUM_STATES][4][4];
} sp_trellis;

static uint64_t sp_hash(const sp_vec *v) {
  uint64_t a, b;
  memcpy(&a, v, 8);
  memcpy(&b, (const char *)v + 8, 8);
  uint64_t h = a * 0x9E3779B97F4A7C15ull ^ (b + 0x632BE59BD9B4E019ull) * 0xC2B2AE3D27D4EB4Full;
  return h ^ (h >> 29);
}

static int sp_set_init(sp_set *s) {
  s->cap = 1u << 16;
  s->n = 0;
  s->v = (sp_vec *)malloc(sizeof(sp_vec) * (s->cap / 2));
  s->slot = (uint32_t *)malloc(sizeof(uint32_t) * s->cap);
  if (!s->v || !s->slot) return 0;
  memset(s->slot, 0xFF, sizeof(uint32_t) * s->cap);
  return 1;
}

static void sp_set_free(sp_set *s) {
  free(s->v);
  free(s->slot);
  s->v = NULL;
  s->slot = NULL;
  s->n = 0;
}

static int sp_set_grow(sp_set *s) {
  uint64_t cap = s->cap * 2;
  uint32_t *slot = (uint32_t *)malloc(sizeof(uint32_t) * cap);
  sp_vec *v = (sp_vec *)realloc(s->v, sizeof(sp_vec) * (cap / 2));
  if (!slot || !v) return 0;
  memset(slot, 0xFF, sizeof(uint32_t) * cap);
  for (uint64_t i = 0; i < s->n; i++) {
    uint64_t h = sp_hash(&v[i]) & (cap - 1);
    while (slot[h] != 0xFFFFFFFFu) h = (h + 1) & (cap - 1);
    slot[h] = (uint32_t)i;
  }
  free(s->slot);
  s->slot = slot;
  s->v = v;
  s->cap = cap;
  return 1;
}

/* Returns 0 when out of memory */
static int sp_set_insert(sp_set *s, const sp_vec *v) {
  if (2 * (s->n + 1) >= s->cap && !sp_set_grow(s)) return 0;
  uint64_t h = sp_hash(v) & (s->cap - 1);
  while (s->slot[h] != 0xFFFFFFFFu) {
    if (!memcmp(&s->v[s->slot[h]], v, sizeof *v)) return 1;
    h = (h + 1) & (s->cap - 1);
  }
  s->v[s->n] = *v;
  s->slot[h] = (uint32_t)s->n++;
  return 1;
}

/* Candidates of every compare (predecessors for alpha, successors for beta), and the largest
   branch metric difference of every pair of them */
static void sp_trellis_finish(sp_trellis *tr, const int *from, const int *to, int backward) {
  int count[NUM_STATES] = {0};
  tr->gamma_max = 0;
  for (int c = 0; c < tr->inputs; c++)
    for (int t = 0; t < 32; t++)
      if (abs(tr->gamma[c][t]) > tr->gamma_max) tr->gamma_max = abs(tr->gamma[c][t]);
  for (int t = 0; t < 32; t++) {
    int s = backward ? from[t] : to[t];
    tr->cand_state[s][count[s]] = backward ? to[t] : from[t];
    tr->cand_branch[s][count[s]++] = t;
  }

  /* The next step's input is free, so the span of a compare splits into metric differences
     plus the largest branch metric difference of the two candidates */
  for (int s = 0; s < NUM_STATES; s++)
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++) {
        int best = -(1 << 30);
        for (int c = 0; c < tr->inputs; c++) {
          int d = tr->gamma[c][tr->cand_branch[s][i]] - tr->gamma[c][tr->cand_branch[s][j]];
          if (d > best) best = d;
        }
        tr->pair_bound[s][i][j] = best;
      }
}

/* Binary radix-4 step pairs, path q = 4 * state + 2 * u1 + u2 */
static void sp_trellis_binary(int apr, int backward, sp_trellis *tr) {
  int from[32], to[32];
  int a_max = WK_LLR_MAX + apr, p_max = WK_LLR_MAX;
  tr->inputs = 16;
  for (int q = 0; q < 32; q++) {
    int s = q / 4, u1 = q / 2 % 2, u2 = q % 2, mid = wk_next_state(s, u1);
    int c1 = wk_parity(s, u1), c2 = wk_parity(mid, u2);
    from[q] = s;
    to[q] = wk_next_state(mid, u2);
    for (int c = 0; c < 16; c++) {
      int a0 = c & 1 ? a_max : -a_max, p0 = c & 2 ? p_max : -p_max;
      int a1 = c & 4 ? a_max : -a_max, p1 = c & 8 ? p_max : -p_max;
      tr->gamma[c][q] = (u1 ? 0 : a0) + (c1 ? 0 : p0) + (u2 ? 0 : a1) + (c2 ? 0 : p1);
    }
  }
  sp_trellis_finish(tr, from, to, backward);
}

/* Double-binary steps, transition t = 4 * state + couple value */
static void sp_trellis_db(int r, int backward, sp_trellis *tr) {
  int from[32], to[32];
  tr->inputs = 128;
  for (int c = 0; c < 128; c++) {
    int la = c & 1 ? WK_LLR_MAX : -WK_LLR_MAX, lb = c & 2 ? WK_LLR_MAX : -WK_LLR_MAX;
    int ly = c & 4 ? WK_LLR_MAX : -WK_LLR_MAX, lw = c & 8 ? WK_LLR_MAX : -WK_LLR_MAX;
    int a01 = c & 16 ? r : -r, a10 = c & 32 ? r : -r, a11 = c & 64 ? r : -r;
    int g[4] = {la + lb, la + a01, lb + a10, a11};
    for (int t = 0; t < 32; t++) {
      int s = t / 4, xy = t % 4, red = wk_db_redundancy(s, xy);
      from[t] = s;
      to[t] = wk_db_next_state(s, xy);
      tr->gamma[c][t] = g[xy] + (red & 2 ? 0 : ly) + (red & 1 ? 0 : lw);
    }
  }
  sp_trellis_finish(tr, from, to, backward);
}

/* Log-MAP correction of a gap between two metrics (code definition, Log-MAP mode) */
static int sp_correction(int gap) {
  if (gap == 0) return 3;
  if (gap <= 3) return 2;
  if (gap <= 8) return 1;
  return 0;
}

/* One step, normalized to a largest metric of 0; SP_NEG stands for minus infinity. In
   log-MAP mode the largest candidate takes the correction of its gap to the second. */
static void sp_step(const sp_trellis *tr, const sp_vec *v, int c, int log_map, sp_vec *next) {
  int best[NUM_STATES], top = SP_NEG;
  for (int s = 0; s < NUM_STATES; s++) {
    int hi = SP_NEG, second = SP_NEG;
    for (int i = 0; i < 4; i++) {
      int m = v->m[tr->cand_state[s][i]];
      if (m == SP_NEG) continue;
      int x = m + tr->gamma[c][tr->cand_branch[s][i]];
      if (x > hi) {
        second = hi;
        hi = x;
      } else if (x > second) {
        second = x;
      }
    }
    if (log_map && second != SP_NEG) hi += sp_correction(hi - second);
    best[s] = hi;
    if (hi > top) top = hi;
  }
  for (int s = 0; s < NUM_STATES; s++)
    next->m[s] = (int16_t)(best[s] == SP_NEG ? SP_NEG : best[s] - top);
}

/* Largest candidate span of the next compare from v (finite), over every input */
static int sp_next_span(const sp_trellis *tr, const sp_vec *v) {
  int best = 0;
  for (int s = 0; s < NUM_STATES; s++)
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++) {
        if (i == j) continue;
        int x = v->m[tr->cand_state[s][i]] - v->m[tr->cand_state[s][j]] + tr->pair_bound[s][i][j];
        if (x > best) best = x;
      }
  return best;
}

/* Largest metric difference of one vector (its largest metric is 0) */
static int sp_spread(const sp_vec *v) {
  int low = 0;
  for (int s = 0; s < NUM_STATES; s++)
    if (v->m[s] < low) low = v->m[s];
  return -low;
}

static int sp_all_reached(const sp_vec *v) {
  for (int s = 0; s < NUM_STATES; s++)
    if (v->m[s] == SP_NEG) return 0;
  return 1;
}

/* Binary tail beta at step K for each of the 64 input ends of its three radix-2 steps
   (A and P at +-31, no a-priori value), and the largest compare span of each of those steps */
static void sp_tail(int log_map, sp_vec *out, int *span) {
  for (int j = 0; j < SP_TAIL_STEPS; j++) span[j] = 0;
  for (int c = 0; c < SP_TAIL_VECTORS; c++) {
    int m[NUM_STATES];
    for (int s = 0; s < NUM_STATES; s++) m[s] = s ? -WK_START_PENALTY : 0;
    for (int j = 0; j < SP_TAIL_STEPS; j++) {
      int a = c >> (2 * j) & 1 ? WK_LLR_MAX : -WK_LLR_MAX;
      int p = c >> (2 * j + 1) & 1 ? WK_LLR_MAX : -WK_LLR_MAX;
      int next[NUM_STATES], top = SP_NEG;
      for (int s = 0; s < NUM_STATES; s++) {
        int x[2];
        for (int u = 0; u < 2; u++)
          x[u] = (u ? 0 : a) + (wk_parity(s, u) ? 0 : p) + m[wk_next_state(s, u)];
        int gap = abs(x[0] - x[1]);
        if (gap > span[j]) span[j] = gap;
        next[s] = (x[0] > x[1] ? x[0] : x[1]) + (log_map ? sp_correction(gap) : 0);
        if (next[s] > top) top = next[s];
      }
      for (int s = 0; s < NUM_STATES; s++) m[s] = next[s] - top;
    }
    for (int s = 0; s < NUM_STATES; s++) out[c].m[s] = (int16_t)m[s];
  }
}

/* Start vectors of one direction. A group's vectors have already taken its radix-2 tail
   steps, each with a correction in log-MAP mode. */
typedef struct {
  const char *name;
  int count;
  int tail_steps;
  sp_vec v[SP_TAIL_VECTORS];
} sp_start;

/* Returns the number of groups; tail_span gets the compare spans of the tail steps */
static int sp_starts(int binary, int backward, int log_map, sp_start *group, int *tail_span) {
  memset(group, 0, sizeof(sp_start) * SP_GROUPS);
  for (int j = 0; j < SP_TAIL_STEPS; j++) tail_span[j] = -1;
  group[0].name = "uniform";
  group[0].count = 1;
  if (!binary) return 1;
  if (backward) {
    group[1].name = "tail beta";
    group[1].count = SP_TAIL_VECTORS;
    group[1].tail_steps = SP_TAIL_STEPS;
    sp_tail(log_map, group[1].v, tail_span);
  } else {
    group[1].name = "state 0";
    group[1].count = 1;
    for (int s = 1; s < NUM_STATES; s++) group[1].v[0].m[s] = -WK_START_PENALTY;
  }
  return 2;
}

/* Vectors after one more step, max-log, at every input end */
static int sp_set_advance(const sp_trellis *tr, sp_set *cur) {
  sp_set next;
  if (!sp_set_init(&next)) return 0;
  for (uint64_t q = 0; q < cur->n; q++)
    for (int c = 0; c < tr->inputs; c++) {
      sp_vec v;
      sp_step(tr, &cur->v[q], c, 0, &v);
      if (!sp_set_insert(&next, &v)) {
        sp_set_free(&next);
        return 0;
      }
    }
  sp_set_free(cur);
  *cur = next;
  return 1;
}

typedef struct {
  const sp_trellis *tr;
  const sp_set *level;
  uint64_t first, last;
  int worst;
  int spread;
  long unreached;
} sp_job;

static void *sp_bound_worker(void *arg) {
  sp_job *job = (sp_job *)arg;
  job->worst = 0;
  job->spread = 0;
  job->unreached = 0;
  for (uint64_t q = job->first; q < job->last; q++)
    for (int c = 0; c < job->tr->inputs; c++) {
      sp_vec v;
      sp_step(job->tr, &job->level->v[q], c, 0, &v);
      if (!sp_all_reached(&v)) {
        job->unreached++;
        continue;
      }
      int span = sp_next_span(job->tr, &v);
      if (span > job->worst) job->worst = span;
      if (sp_spread(&v) > job->spread) job->spread = sp_spread(&v);
    }
  return NULL;
}

/* Span and metric difference bounds over the vectors one step past the stored level; 0 when
   some state is not reached from a single state */
static int sp_window_level(const sp_trellis *tr, const sp_set *level, int threads, int *span,
                           int *spread) {
  sp_job jobs[MAX_WORKERS];
  pthread_t id[MAX_WORKERS];
  int started[MAX_WORKERS];
  for (int w = 0; w < threads; w++) {
    jobs[w].tr = tr;
    jobs[w].level = level;
    jobs[w].first = level->n * (uint64_t)w / (uint64_t)threads;
    jobs[w].last = level->n * (uint64_t)(w + 1) / (uint64_t)threads;
    started[w] = pthread_create(&id[w], NULL, sp_bound_worker, &jobs[w]) == 0;
    if (!started[w]) sp_bound_worker(&jobs[w]);
  }
  long unreached = 0;
  *span = 0;
  *spread = 0;
  for (int w = 0; w < threads; w++) {
    if (started[w]) pthread_join(id[w], NULL);
    if (jobs[w].worst > *span) *span = jobs[w].worst;
    if (jobs[w].spread > *spread) *spread = jobs[w].spread;
    unreached += jobs[w].unreached;
  }
  return unreached == 0;
}

/* Beam search from the starts: the largest span it reaches and the largest difference of two
   metrics of one time on the way */
typedef struct {
  sp_vec v;
  int span;
} sp_beam_entry;

static int sp_beam_cmp(const void *a, const void *b) {
  const sp_beam_entry *x = (const sp_beam_entry *)a, *y = (const sp_beam_entry *)b;
  if (x->span != y->span) return y->span - x->span;
  return memcmp(&x->v, &y->v, sizeof x->v);
}

static int sp_beam(const sp_trellis *tr, const sp_start *group, int groups, int log_map,
                   int *at_depth, int *spread) {
  int count = 0;
  for (int g = 0; g < groups; g++) count += group[g].count;
  sp_beam_entry *cur = (sp_beam_entry *)malloc(sizeof(sp_beam_entry) * (size_t)count);
  sp_beam_entry *next =
      (sp_beam_entry *)malloc(sizeof(sp_beam_entry) * (size_t)(SP_BEAM_WIDTH + count) * 128);
  if (!cur || !next) {
    free(cur);
    free(next);
    return -1;
  }
  int best = 0;
  count = 0;
  *at_depth = 0;
  *spread = 0;
  for (int g = 0; g < groups; g++)
    for (int q = 0; q < group[g].count; q++) {
      cur[count].v = group[g].v[q];
      cur[count].span = sp_next_span(tr, &cur[count].v);
      if (cur[count].span > best) best = cur[count].span;
      if (sp_spread(&cur[count].v) > *spread) *spread = sp_spread(&cur[count].v);
      count++;
    }

  for (int depth = 1; depth <= SP_BEAM_DEPTH; depth++) {
    int n = 0;
    for (int q = 0; q < count; q++)
      for (int c = 0; c < tr->inputs; c++) {
        sp_step(tr, &cur[q].v, c, log_map, &next[n].v);
        next[n].span = sp_next_span(tr, &next[n].v);
        if (sp_spread(&next[n].v) > *spread) *spread = sp_spread(&next[n].v);
        n++;
      }
    qsort(next, (size_t)n, sizeof *next, sp_beam_cmp);
    int kept = 0;
    for (int q = 0; q < n && kept < SP_BEAM_WIDTH; q++)
      if (!kept || memcmp(&next[q].v, &next[kept - 1].v, sizeof next[q].v)) next[kept++] = next[q];
    free(cur);
    cur = (sp_beam_entry *)malloc(sizeof(sp_beam_entry) * (size_t)kept);
    if (!cur) {
      free(next);
      return -1;
    }
    memcpy(cur, next, sizeof(sp_beam_entry) * (size_t)kept);
    count = kept;
    if (cur[0].span > best) {
      best = cur[0].span;
      *at_depth = depth;
    }
  }
  free(cur);
  free(next);
  return best;
}

/* Settings of one search */
typedef struct {
  const char *prefix;
  int log_map;
  int max_depth;
  int threads;
  int all_depths;
} sp_run;

/* Figures of one direction at one limit */
typedef struct {
  int reached;        /* largest span the beam reaches, at reached_depth */
  int reached_depth;
  int reached_spread; /* largest difference of two metrics of one time in the beam */
  int upper;          /* smallest bound over k, at depth k */
  int k;
  int window;         /* B(k) */
  long vectors;       /* vectors of the deepest stored window level */
  int starts;         /* bound of the compares at t < k, with the tail steps */
  int spread;         /* smallest bound of the difference of two metrics of one time */
  int gamma_max;
} sp_bound;

enum { SP_PASS, SP_FAIL, SP_UNDECIDED, SP_ERROR };

static int sp_direction(const sp_run *run, const sp_trellis *tr, int binary, int backward,
                        sp_bound *out) {
  static sp_start group[SP_GROUPS], beam_group[SP_GROUPS];
  int term = run->log_map ? SP_TERM_MAX : 0;
  int tail_span[SP_TAIL_STEPS], beam_tail_span[SP_TAIL_STEPS];
  memset(out, 0, sizeof *out);
  out->gamma_max = tr->gamma_max;
  out->upper = out->spread = 1 << 20;

  /* Lower bound, real table */
  int groups = sp_starts(binary, backward, run->log_map, beam_group, beam_tail_span);
  out->reached = sp_beam(tr, beam_group, groups, run->log_map, &out->reached_depth,
                         &out->reached_spread);
  if (out->reached < 0) return SP_ERROR;
  for (int j = 0; j < SP_TAIL_STEPS; j++)
    if (beam_tail_span[j] > out->reached) out->reached = beam_tail_span[j];
  if (out->reached >= SP_LIMIT) return SP_FAIL;

  /* Start levels t < k, max-log vectors plus the free terms */
  sp_starts(binary, backward, 0, group, tail_span);
  sp_set start_level[SP_GROUPS], level;
  int start_depth = 0, start_bound = 0, start_spread = 0;
  for (int j = 0; j < SP_TAIL_STEPS; j++)
    if (tail_span[j] >= 0 && tail_span[j] + term * j > start_bound)
      start_bound = tail_span[j] + term * j;
  for (int g = 0; g < groups; g++) {
    if (!sp_set_init(&start_level[g])) return SP_ERROR;
    for (int q = 0; q < group[g].count; q++)
      if (!sp_set_insert(&start_level[g], &group[g].v[q])) return SP_ERROR;
  }

  /* Window levels from every single state */
  if (!sp_set_init(&level)) return SP_ERROR;
  for (int r = 0; r < NUM_STATES; r++) {
    sp_vec v;
    for (int s = 0; s < NUM_STATES; s++) v.m[s] = (int16_t)(s == r ? 0 : SP_NEG);
    if (!sp_set_insert(&level, &v)) return SP_ERROR;
  }

  int status = SP_UNDECIDED;
  for (int stored = 1; stored < run->max_depth; stored++) {
    if (!sp_set_advance(tr, &level)) {
      status = SP_ERROR;
      break;
    }
    int k = stored + 1, window = 0, window_spread = 0;
    int reached_all = sp_window_level(tr, &level, run->threads, &window, &window_spread);
    for (; start_depth < k; start_depth++) {
      for (int g = 0; g < groups; g++) {
        int extra = term * (group[g].tail_steps + start_depth);
        if (start_depth && !sp_set_advance(tr, &start_level[g])) return SP_ERROR;
        for (uint64_t q = 0; q < start_level[g].n; q++) {
          int span = sp_next_span(tr, &start_level[g].v[q]) + extra;
          int spread = sp_spread(&start_level[g].v[q]) + extra;
          if (span > start_bound) start_bound = span;
          if (spread > start_spread) start_spread = spread;
        }
      }
    }
    if (!reached_all) {
      printf("%s: B(%d) not used, not every state is reached from a single state in %d steps\n",
             run->prefix, k, k);
      continue;
    }
    int upper = window + term * k > start_bound ? window + term * k : start_bound;
    int spread = window_spread + term * k > start_spread ? window_spread + term * k : start_spread;
    if (upper < out->upper) {
      out->upper = upper;
      out->k = k;
      out->window = window;
      out->vectors = (long)level.n;
      out->starts = start_bound;
    }
    if (spread < out->spread) out->spread = spread;
    if (out->upper < SP_LIMIT) status = SP_PASS;
    if (status == SP_PASS && !run->all_depths) break;
  }
  sp_set_free(&level);
  for (int g = 0; g < groups; g++) sp_set_free(&start_level[g]);
  return status;
}

/* Both directions of one limit; the a-priori limit of the binary code or the clip R of the
   double-binary code */
static int sp_limit(const sp_run *run, int binary, int limit, sp_bound *bound) {
  static const char *const names[4] = {"passes", "fails", "is undecided", "ran out of memory"};
  static sp_trellis tr;
  time_t begin = time(NULL);
  const char *code = binary ? "binary |La|" : "double-binary R";
  int verdict = SP_PASS;
  for (int backward = 0; backward < 2 && verdict != SP_FAIL && verdict != SP_ERROR; backward++) {
    const char *dir = backward ? "beta" : "alpha";
    sp_bound *b = &bound[backward];
    if (binary)
      sp_trellis_binary(limit, backward, &tr);
    else
      sp_trellis_db(limit, backward, &tr);
    int status = sp_direction(run, &tr, binary, backward, b);
    if (status == SP_ERROR) {
      printf("%s: %s=%d %s: out of memory\n", run->prefix, code, limit, dir);
      verdict = SP_ERROR;
    } else if (status == SP_FAIL) {
      printf("%s: %s=%d %s: span %d reached at depth %d\n", run->prefix, code, limit, dir,
             b->reached, b->reached_depth);
      verdict = SP_FAIL;
    } else if (b->k == 0) {
      printf("%s: %s=%d %s: largest span from %d (reached at depth %d), no window bound\n",
             run->prefix, code, limit, dir, b->reached, b->reached_depth);
      verdict = SP_UNDECIDED;
    } else {
      char term[32] = "";
      if (run->log_map) snprintf(term, sizeof term, " + %d", SP_TERM_MAX * b->k);
      printf("%s: %s=%d %s: largest span from %d (reached at depth %d) to %d (B(%d) %d%s from "
             "%ld vectors at depth %d, starts %d at t < %d); metrics of one time differ by %d "
             "reached, at most %d\n",
             run->prefix, code, limit, dir, b->reached, b->reached_depth, b->upper, b->k,
             b->window, term, b->vectors, b->k - 1, b->starts, b->k, b->reached_spread,
             b->spread);
      if (status != SP_PASS) verdict = SP_UNDECIDED;
    }
    fflush(stdout);
  }
  printf("%s: %s=%d %s, %ld s\n", run->prefix, code, limit, names[verdict],
         (long)(time(NULL) - begin));
  fflush(stdout);
  return verdict;
}

/* Largest limit that passes between first, which must pass, and last, which must not; -1
   otherwise. best gets the figures of that limit. */
static int sp_bisect(const sp_run *run, int binary, int first, int last, sp_bound *best,
                     int *last_failed) {
  sp_bound bound[2];
  int verdict = sp_limit(run, binary, first, best);
  if (verdict != SP_PASS) {
    printf("%s: FAIL, %d does not pass\n", run->prefix, first);
    return -1;
  }
  verdict = sp_limit(run, binary, last, bound);
  if (verdict == SP_PASS) {
    printf("%s: FAIL, %d passes, so the range does not bound the limit\n", run->prefix, last);
    return -1;
  }
  if (verdict == SP_ERROR) return -1;
  int lo = first, hi = last;
  *last_failed = verdict == SP_FAIL;
  while (hi - lo > 1) {
    int mid = (lo + hi) / 2;
    verdict = sp_limit(run, binary, mid, bound);
    if (verdict == SP_ERROR) return -1;
    if (verdict == SP_PASS) {
      lo = mid;
      memcpy(best, bound, sizeof bound);
    } else {
      hi = mid;
      *last_failed = verdict == SP_FAIL;
    }
  }
  return lo;
}

static void sp_header(const sp_run *run, const char *what) {
  printf("%s: %s, channel LLRs +-%d, limit %d, windows up to %d steps%s, %d threads, beam of %d "
         "vectors over %d steps\n",
         run->prefix, what, WK_LLR_MAX, SP_LIMIT, run->max_depth,
         run->all_depths ? " (all depths)" : "", run->threads, SP_BEAM_WIDTH, SP_BEAM_DEPTH);
  fflush(stdout);
}

/* Max-log clip R of the double-binary code */
static int run_span_db(const sp_run *run, int first, int last) {
  time_t begin = time(NULL);
  sp_bound best[2];
  int last_failed = 0;
  sp_header(run, "double-binary metric span, max-log, a-priori values +-R");
  int r = sp_bisect(run, 0, first, last, best, &last_failed);
  if (r < 0) return 0;
  printf("span-db: R=%d is the largest a-priori clip that keeps every span under %d; R=%d %s, "
         "%ld s\n",
         r, SP_LIMIT, r + 1, last_failed ? "fails" : "is undecided", (long)(time(NULL) - begin));
  if (r != WK_DB_APR_CLIP)
    printf("span-db: FAIL, the model's WK_DB_APR_CLIP is %d\n", WK_DB_APR_CLIP);
  return r == WK_DB_APR_CLIP;
}

/* Ranges of the output stage at the proven limit of one code */
static int sp_output_ranges(const sp_run *run, const char *code, const sp_bound *bound) {
  int path = bound[0].spread + bound[1].spread + bound[0].gamma_max;
  int tree = path + (run->log_map ? SP_TERM_MAX * SP_TREE_LEVELS : 0);
  int exact = bound[0].spread < SP_LIMIT && bound[1].spread < SP_LIMIT;
  printf("%s: %s output stage: normalized alpha within %d and beta within %d (%s in 10 bits), "
         "path sums within %d, tree values from %d to %d (%s 12 bits)\n",
         run->prefix, code, bound[0].spread, bound[1].spread, exact ? "exact" : "FAIL, not exact",
         path, -path, tree, tree <= SP_PATH_MAX ? "within" : "FAIL, beyond");
  return exact && tree <= SP_PATH_MAX;
}

/* Log-MAP mode: the binary a-priori limit of 95 and the largest double-binary clip R_L */
static int run_span_logmap(const sp_run *run, int first, int last, int rtl_clip) {
  time_t begin = time(NULL);
  sp_bound binary[2], db[2];
  int ok = 1, last_failed = 0;

  sp_run deep = *run;
  deep.all_depths = 1;
  sp_header(run, "log-MAP mode, correction 0 to 3 per state and step");

  /* Binary limit of the a-priori scaling */
  int verdict = sp_limit(run, 1, SP_APR_BINARY, binary);
  int apr = SP_APR_BINARY;
  if (verdict == SP_PASS) {
    printf("%s: binary |La| <= %d passes\n", run->prefix, SP_APR_BINARY);
  } else {
    apr = sp_bisect(run, 1, 0, SP_APR_BINARY, binary, &last_failed);
    printf("%s: FAIL, the binary a-priori values reach %d and the largest limit that passes is "
           "%d\n",
           run->prefix, SP_APR_BINARY, apr);
    ok = 0;
  }

  /* Double-binary clip */
  int r = sp_bisect(run, 0, first, last, db, &last_failed);
  if (r < 0) {
    ok = 0;
  } else {
    printf("%s: R_L=%d is the largest double-binary a-priori clip that keeps every span under "
           "%d; R_L=%d %s\n",
           run->prefix, r, SP_LIMIT, r + 1, last_failed ? "fails" : "is undecided");
  }

  /* Smallest bounds at the proven limits, over every window depth */
  if (!run->all_depths) printf("%s: proven limits again over every window depth\n", run->prefix);
  if (apr >= 0 && !run->all_depths) ok &= sp_limit(&deep, 1, apr, binary) == SP_PASS;
  if (apr >= 0) ok &= sp_output_ranges(run, "binary", binary);
  if (r >= 0 && !run->all_depths) ok &= sp_limit(&deep, 0, r, db) == SP_PASS;
  if (r >= 0) {
    ok &= sp_output_ranges(run, "double-binary", db);
    if (r != WK_DB_APR_CLIP_LOGMAP) {
      printf("%s: FAIL, the model's WK_DB_APR_CLIP_LOGMAP is %d\n", run->prefix,
             WK_DB_APR_CLIP_LOGMAP);
      ok = 0;
    }
    if (r != rtl_clip) {
      printf("%s: FAIL, the package's DbAprClipLogMap is %d\n", run->prefix, rtl_clip);
      ok = 0;
    }
  }
  printf("%s: %s, %ld s\n", run->prefix, ok ? "PASS" : "FAIL", (long)(time(NULL) - begin));
  return ok;
}

static void span_usage(const char *program) {
  fprintf(stderr,
          "usage: %s span-db [-r R_FIRST,R_LAST] [-k MAX_DEPTH] [-j THREADS] [-a]\n"
          "       %s span-logmap [-r R_FIRST,R_LAST] [-k MAX_DEPTH] [-j THREADS] [-a] -c RTL_CLIP\n"
          "-a takes every window depth up to MAX_DEPTH, -c gives the package's DbAprClipLogMap\n",
          program, program);
}

static int span_main(int argc, char **argv, int log_map) {
  sp_run run = {log_map ? "span-logmap" : "span-db", log_map, 4, 2, 0};
  int first = log_map ? 46 : 31, last = log_map ? 58 : 62, rtl_clip = -1, opt;
  optind = 2;
  while ((opt = getopt(argc, argv, "r:k:j:c:a")) != -1) {
    char extra;
    switch (opt) {
      case 'r':
        if (sscanf(optarg, "%d,%d%c", &first, &last, &extra) != 2) first = -1;
        break;
      case 'k': run.max_depth = atoi(optarg); break;
      case 'j': run.threads = atoi(optarg); break;
      case 'c':
        if (sscanf(optarg, "%d%c", &rtl_clip, &extra) != 1) rtl_clip = -1;
        break;
      case 'a': run.all_depths = 1; break;
      default: span_usage(argv[0]); return 2;
    }
  }
  if (log_map && rtl_clip < 0) printf("span-logmap: FAIL, no package clip (-c) given\n");
  if (optind != argc || first < 1 || last <= first || last > 127 || run.max_depth < 2 ||
      run.max_depth > SP_MAX_DEPTH || run.threads < 1 || run.threads > MAX_WORKERS ||
      (log_map && rtl_clip < 0)) {
    span_usage(argv[0]);
    return 2;
  }
  if (log_map) return run_span_logmap(&run, first, last, rtl_clip) ? 0 : 1;
  return run_span_db(&run, first, last) ? 0 : 1;
}

static void usage(const char *program) {
  fprintf(stderr,
          "usage: %s ber [-k K] [-e E] [-r RV] [-i ITERATIONS] [-s SCALE] [-b START_DB[,...]] "
          "[-t STEP_DB] [-j WORKERS] [-d DECODER,...] [-p P,Q0,Q1,Q2,Q3] [-c] [-g] [-x CODE] "
          "[-m MODE]\n"
          "       %s span\n       %s span-db [-r R_FIRST,R_LAST] [-k MAX_DEPTH] [-j THREADS]\n"
          "codes: binary (default), db (only the decoders fixed and float)\n"
          "modes of the fixed-point decoder: maxlog (default), logmap\ndecoders:",
          program, program, program);
  for (int n = 0; n < NUM_DECODERS; n++) fprintf(stderr, " %s", decoders[n].name);
  fprintf(stderr, "\n");
}

static int parse_decoders(char *list, ber_setup *setup) {
  setup->curves = 0;
  for (char *name = strtok(list, ","); name; name = strtok(NULL, ",")) {
    int found = -1;
    for (int n = 0; n < NUM_DECODERS; n++)
      if (!strcmp(name, decoders[n].name)) found = n;
    if (found < 0 || setup->curves == MAX_CURVES) return 0;
    setup->decoder[setup->curves++] = found;
  }
  return setup->curves > 0;
}

int main(int argc, char **argv) {
  if (argc >= 2 && !strcmp(argv[1], "span")) return run_span() ? 0 : 1;
  if (argc >= 2 && !strcmp(argv[1], "span-db")) return span_main(argc, argv, 0);
  if (argc >= 2 && !strcmp(argv[1], "span-logmap")) return span_main(argc, argv, 1);
  if (argc < 2 || strcmp(argv[1], "ber")) {
    usage(argv[0]);
    return 2;
  }
  ber_setup setup;
  memset(&setup, 0, sizeof setup);
  setup.k = 1024;
  setup.e = 0;
  setup.iterations = 8;
  setup.scale = 4.0;
  const char *start_text = "0.5";
  setup.step_db = 0.1;
  long cores = sysconf(_SC_NPROCESSORS_ONLN);
  setup.workers = cores > 0 ? (int)cores : 1;
  char default_list[] = "fixed,float";
  char *list = default_list;
  const char *entry_text = NULL;

  int opt;
  optind = 2;
  const char *code_text = "binary";
  const char *mode_text = "maxlog";
  while ((opt = getopt(argc, argv, "k:e:r:i:s:b:t:j:d:p:cgx:m:")) != -1) {
    switch (opt) {
      case 'k': setup.k = atoi(optarg); break;
      case 'e': setup.e = atoi(optarg); break;
      case 'r': setup.rv = atoi(optarg); break;
      case 'i': setup.iterations = atoi(optarg); break;
      case 's': setup.scale = atof(optarg); break;
      case 'b': start_text = optarg; break;
      case 't': setup.step_db = atof(optarg); break;
      case 'j': setup.workers = atoi(optarg); break;
      case 'd': list = optarg; break;
      case 'c': setup.crossing_optional = 1; break;
      case 'g': setup.show_rank = 1; break;
      case 'p': entry_text = optarg; break;
      case 'x': code_text = optarg; break;
      case 'm': mode_text = optarg; break;
      default: usage(argv[0]); return 2;
    }
  }
  int k = setup.k;
  if (!strcmp(code_text, "db"))
    setup.code = WK_CODE_DB;
  else if (strcmp(code_text, "binary")) {
    usage(argv[0]);
    return 2;
  }
  if (!strcmp(mode_text, "logmap"))
    setup.log_map = 1;
  else if (strcmp(mode_text, "maxlog")) {
    usage(argv[0]);
    return 2;
  }
  int ncb = WK_NCB_CODE(setup.code, k);
  if (!setup.e) setup.e = ncb;
  if (optind != argc || !parse_decoders(list, &setup)) {
    usage(argv[0]);
    return 2;
  }
  if (setup.code == WK_CODE_DB) {
    for (int c = 0; c < setup.curves; c++)
      if (strcmp(decoders[setup.decoder[c]].name, "fixed") &&
          strcmp(decoders[setup.decoder[c]].name, "float")) {
        fprintf(stderr, "ber: the double-binary code runs the decoders fixed and float only\n");
        return 2;
      }
    if (setup.show_rank || (k / 2) % 7 == 0) {
      fprintf(stderr, "ber: no rank for the double-binary code, and no K that is a multiple of 448\n");
      return 2;
    }
  }
  if (k < WK_K_MIN || k > WK_K_MAX || k % 64 || setup.e < (6 * k + 4) / 5 || setup.e > ncb ||
      setup.rv < 0 || setup.rv > 3 || setup.iterations < 1 || setup.iterations > 16 ||
      !(setup.scale > 0.0) || !(setup.step_db > 0.0) || setup.workers < 1 ||
      setup.workers > MAX_WORKERS) {
    fprintf(stderr, "ber: K, E, rv, iterations, scale, step or workers out of range\n");
    return 2;
  }

  /* One first point for every curve, or one for each */
  int starts = 0;
  for (const char *at = start_text; at && starts < MAX_CURVES; starts++) {
    setup.start_db[starts] = atof(at);
    at = strchr(at, ',');
    if (at) at++;
  }
  if (starts != 1 && starts != setup.curves) {
    fprintf(stderr, "ber: give one first point or one for each decoder\n");
    return 2;
  }
  for (int c = starts; c < setup.curves; c++) setup.start_db[c] = setup.start_db[0];

  /* Default table entry unless one is given */
  if (setup.code == WK_CODE_DB)
    wk_db_tbl_default(k / 64 - 1, &setup.entry);
  else
    wk_tbl_default(k / 64 - 1, &setup.entry);
  if (entry_text) {
    char extra;
    wk_entry *en = &setup.entry;
    if (sscanf(entry_text, "%d,%d,%d,%d,%d%c", &en->p, &en->q[0], &en->q[1], &en->q[2], &en->q[3],
               &extra) != 5 ||
        !(setup.code == WK_CODE_DB ? wk_db_tbl_check(k, en, NULL) : wk_tbl_check(k, en, NULL, NULL))) {
      fprintf(stderr, "ber: table entry %s is not valid for K=%d\n", entry_text, k);
      return 2;
    }
  }
  signal(SIGPIPE, SIG_IGN);
  struct sigaction action;
  memset(&action, 0, sizeof action);
  action.sa_handler = request_stop;
  sigaction(SIGTERM, &action, NULL);
  sigaction(SIGINT, &action, NULL);
  return run_ber(&setup) ? 0 : 1;
}
