/* Iterative demapping (BICM-ID) over 16-QAM with the soft-output export as a-priori input */
#define _POSIX_C_SOURCE 200809L
#include <errno.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "wk_model.h"
#include "wk_model_int.h"

#define MAX_PASSES 8
#define MAX_POINTS 40
#define MAX_WORKERS 16
#define ROUND_BLOCKS 240
#define TARGET_BLER 1e-2
#define BURST_MAX WK_NCB(WK_K_MAX)

enum { EXPORT_NONE = 0, EXPORT_OWN = 1, EXPORT_COMBINED = 2 };
enum { LABEL_SP = 0, LABEL_GRAY = 1 };

typedef struct {
  int code;
  int k;
  int e;
  int fixed;
  int passes;
  int iterations;
  int combine;
  int labelling;
  int log_map;
  double apriori_scale;
  double units_per_nat;
  double start_db;
  double step_db;
  int points;
  int workers;
  int min_errors;
  int max_blocks;
  wk_entry entry;
} bicm_setup;

/* 16-QAM: point index 4*iy + ix at ((2ix - 3) + j(2iy - 3)) / sqrt(10) and its label */
static double point_re[16], point_im[16];
static int label[16];
static int *interleaver;

static int gray2(int v) { return v ^ (v >> 1); }

static void build_constellation(int labelling) {
  for (int iy = 0; iy < 4; iy++)
    for (int ix = 0; ix < 4; ix++) {
      int m = 4 * iy + ix;
      point_re[m] = (2 * ix - 3) / sqrt(10.0);
      point_im[m] = (2 * iy - 3) / sqrt(10.0);
      if (labelling == LABEL_GRAY) {
        label[m] = 4 * gray2(ix) + gray2(iy);
      } else {
        /* Set partitioning: each label bit, from the first, halves the subset and raises its
           minimum distance by sqrt(2) */
        int b0 = (ix + iy) & 1;
        int b1 = ix & 1;
        int b2 = ((ix >> 1) + (iy >> 1)) & 1;
        int b3 = (ix >> 1) & 1;
        label[m] = 8 * b0 + 4 * b1 + 2 * b2 + b3;
      }
    }
}

/* Bit interleaver between the burst and the symbols: symbol m carries burst bits
   interleaver[4m] to interleaver[4m+3], first bit as the label's first bit */
static void build_interleaver(int e) {
  interleaver = (int *)malloc(sizeof(int) * (size_t)e);
  for (int n = 0; n < e; n++) interleaver[n] = n;
  wk_rng rng;
  wk_rng_seed(&rng, 0xB1C1Dull);
  for (int n = e - 1; n > 0; n--) {
    int m = (int)(wk_rng_next(&rng) % (uint64_t)(n + 1));
    int swap = interleaver[n];
    interleaver[n] = interleaver[m];
    interleaver[m] = swap;
  }
}

static double uniform(wk_rng *rng) { return ((double)(wk_rng_next(rng) >> 11) + 1.0) * 0x1.0p-53; }

static void modulate(int e, const uint8_t *bits, uint64_t seed, double n0, double *rx) {
  wk_rng rng;
  wk_rng_seed(&rng, seed);
  double sigma = sqrt(n0 / 2.0);
  for (int m = 0; m < e / 4; m++) {
    int bits_of_symbol = 0;
    for (int i = 0; i < 4; i++) bits_of_symbol = 2 * bits_of_symbol + bits[interleaver[4 * m + i]];
    int point = 0;
    while (label[point] != bits_of_symbol) point++;
    double radius = sqrt(-2.0 * log(uniform(&rng)));
    double angle = 2.0 * WK_PI * uniform(&rng);
    rx[2 * m] = point_re[point] + sigma * radius * cos(angle);
    rx[2 * m + 1] = point_im[point] + sigma * radius * sin(angle);
  }
}

/* Max-log demapper: extrinsic LLR of every burst bit in nats, positive for 0, from the
   a-priori LLRs of the other three bits of its symbol */
static void demap(int e, const double *rx, double n0, const double *apriori, double *llr) {
  for (int m = 0; m < e / 4; m++) {
    double metric[16];
    for (int point = 0; point < 16; point++) {
      double dx = rx[2 * m] - point_re[point], dy = rx[2 * m + 1] - point_im[point];
      metric[point] = -(dx * dx + dy * dy) / n0;
    }
    for (int i = 0; i < 4; i++) {
      double best[2] = {-INFINITY, -INFINITY};
      for (int point = 0; point < 16; point++) {
        double value = metric[point];
        for (int other = 0; other < 4; other++)
          if (other != i && !((label[point] >> (3 - other)) & 1))
            value += apriori[interleaver[4 * m + other]];
        int bit = (label[point] >> (3 - i)) & 1;
        if (value > best[bit]) best[bit] = value;
      }
      llr[interleaver[4 * m + i]] = best[0] - best[1];
    }
  }
}

static int sat(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

/* One block: the first pass after which the payload is decoded, or 0 */
static int run_block(const bicm_setup *setup, double es_n0_db, uint64_t seed) {
  static uint8_t payload[WK_K_MAX / 8], decoded[WK_K_MAX / 8];
  static uint8_t cbits[BURST_MAX], bits[2][BURST_MAX];
  static double rx[2][BURST_MAX], llr[2][BURST_MAX], apriori[2][BURST_MAX];
  static double cb_float[BURST_MAX], x_float[BURST_MAX];
  static int8_t burst[2][BURST_MAX], cb[BURST_MAX], xcb[BURST_MAX], soft[BURST_MAX];
  int code = setup->code, k = setup->k, e = setup->e;
  int ncb = WK_NCB_CODE(code, k), k0_step = ncb / 4;
  int bursts = setup->combine == EXPORT_NONE ? 1 : 2;
  double n0 = pow(10.0, -es_n0_db / 10.0);

  wk_rng rng;
  wk_rng_seed(&rng, seed ^ 0x5A5A5A5Aull);
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)wk_rng_next(&rng);
  wk_encode_code(code, k, &setup->entry, payload, cbits);
  for (int b = 0; b < bursts; b++) {
    wk_rate_match_code(code, k, 2 * b, e, cbits, bits[b]);
    modulate(e, bits[b], seed * 2 + (uint64_t)b, n0, rx[b]);
    for (int n = 0; n < e; n++) apriori[b][n] = 0.0;
  }

  wk_dec_cfg cfg;
  memset(&cfg, 0, sizeof cfg);
  cfg.k = k;
  cfg.nwin = 8;
  cfg.entry = setup->entry;
  cfg.max_iter = setup->iterations;
  cfg.code = code;
  cfg.log_map = setup->log_map;

  for (int pass = 1; pass <= setup->passes; pass++) {
    for (int b = 0; b < bursts; b++) demap(e, rx[b], n0, apriori[b], llr[b]);

    if (setup->fixed) {
      for (int b = 0; b < bursts; b++)
        for (int n = 0; n < e; n++)
          burst[b][n] = (int8_t)sat((int)lround(setup->units_per_nat * llr[b][n]), 127);
      wk_derate_code(code, k, 0, e, burst[0], NULL, cb);
      if (bursts == 2) {
        memcpy(soft, cb, (size_t)ncb);
        wk_derate_code(code, k, 2, e, burst[1], soft, cb);
      }
      wk_dec_res res;
      if (wk_decode_export(&cfg, cb, decoded, &res, xcb)) {
        fprintf(stderr, "bicm: the decoder refused K=%d\n", k);
        exit(1);
      }
    } else {
      for (int p = 0; p < ncb; p++) cb_float[p] = 0.0;
      for (int b = 0; b < bursts; b++)
        for (int n = 0; n < e; n++) cb_float[(2 * b * k0_step + n) % ncb] += llr[b][n];
      if (code == WK_CODE_DB)
        wk_db_decode_float_export(k, &setup->entry, setup->iterations, cb_float, decoded,
                                  x_float);
      else
        wk_decode_float_export(k, &setup->entry, setup->iterations, cb_float, decoded, x_float);
    }
    if (memcmp(payload, decoded, (size_t)(k - 24) / 8) == 0) return pass;

    /* A-priori input of the next pass, against the burst's own LLR or the decoder's */
    for (int b = 0; b < bursts; b++) {
      int k0 = 2 * b * k0_step;
      if (setup->fixed && setup->combine != EXPORT_COMBINED)
        wk_export_bytes(code, k, 2 * b, e, xcb, cb, burst[b], soft);
      for (int n = 0; n < e; n++) {
        int p = (k0 + n) % ncb;
        if (code != WK_CODE_DB && p >= 3 * k)
          apriori[b][n] = 0.0;
        else if (setup->fixed)
          apriori[b][n] = setup->apriori_scale *
                          (setup->combine == EXPORT_COMBINED ? xcb[p] : soft[n]) /
                          setup->units_per_nat;
        else
          apriori[b][n] = setup->apriori_scale * (setup->combine == EXPORT_COMBINED
                                                      ? x_float[p]
                                                      : x_float[p] + cb_float[p] - llr[b][n]);
      }
    }
  }
  return 0;
}

/* Eb counts payload bits over every burst of the block */
static double es_of_eb(const bicm_setup *setup, double eb_n0_db) {
  int bursts = setup->combine == EXPORT_NONE ? 1 : 2;
  return eb_n0_db + 10.0 * log10(4.0 * (setup->k - 24) / ((double)bursts * setup->e));
}

static uint64_t block_seed(double eb_n0_db, int block) {
  uint64_t index = (uint64_t)(lround(eb_n0_db * 100.0) + 1000);
  return (index << 32) | (uint64_t)block;
}

/* One round of blocks split over the workers, each writing its outcomes to a pipe */
static int run_round(const bicm_setup *setup, double eb_n0_db, int first, int count,
                     int8_t *outcome) {
  int pipes[MAX_WORKERS][2];
  pid_t pid[MAX_WORKERS];
  int workers = setup->workers;
  for (int w = 0; w < workers; w++) {
    if (pipe(pipes[w])) return 0;
    pid[w] = fork();
    if (pid[w] < 0) return 0;
    if (pid[w] == 0) {
      close(pipes[w][0]);
      for (int n = w; n < count; n += workers) {
        int8_t pass = (int8_t)run_block(setup, es_of_eb(setup, eb_n0_db),
                                        block_seed(eb_n0_db, first + n));
        if (write(pipes[w][1], &pass, 1) != 1) _exit(1);
      }
      _exit(0);
    }
    close(pipes[w][1]);
  }
  int ok = 1;
  for (int w = 0; w < workers; w++) {
    for (int n = w; n < count; n += workers) {
      ssize_t got;
      do got = read(pipes[w][0], &outcome[n], 1);
      while (got < 0 && errno == EINTR);
      if (got != 1) ok = 0;
    }
    close(pipes[w][0]);
    int status = 0;
    if (waitpid(pid[w], &status, 0) != pid[w] || !WIFEXITED(status) || WEXITSTATUS(status))
      ok = 0;
  }
  return ok;
}

typedef struct {
  double eb_n0_db;
  int blocks;
  int errors[MAX_PASSES + 1];
} bicm_point;

static double crossing(const bicm_point *point, int count, int pass) {
  for (int n = 1; n < count; n++) {
    double hi = (double)point[n - 1].errors[pass] / point[n - 1].blocks;
    double lo = (double)point[n].errors[pass] / point[n].blocks;
    if (hi >= TARGET_BLER && lo < TARGET_BLER && lo > 0.0)
      return point[n - 1].eb_n0_db + (point[n].eb_n0_db - point[n - 1].eb_n0_db) *
                                         (log10(hi) - log10(TARGET_BLER)) /
                                         (log10(hi) - log10(lo));
  }
  return NAN;
}

static void usage(void) {
  fprintf(stderr,
          "usage: wk_bicm [-x binary|db] [-k K] [-d fixed|float] [-c none|own|combined]\n"
          "               [-l sp|gray] [-p passes] [-i iterations] [-b start dB] [-t step dB]\n"
          "               [-n points] [-j workers] [-m errors] [-M blocks] [-L]\n"
          "               [-a a-priori scale] [-s units per nat]\n");
  exit(2);
}

int main(int argc, char **argv) {
  bicm_setup setup;
  memset(&setup, 0, sizeof setup);
  setup.k = 1024;
  setup.fixed = 1;
  setup.passes = 4;
  setup.iterations = 4;
  setup.start_db = 3.0;
  setup.step_db = 0.1;
  setup.points = 20;
  setup.workers = 3;
  setup.min_errors = 100;
  setup.max_blocks = 60000;
  setup.apriori_scale = 1.0;
  setup.units_per_nat = 4.0;

  int opt;
  while ((opt = getopt(argc, argv, "x:k:d:c:l:p:i:b:t:n:j:m:M:La:s:")) != -1) {
    switch (opt) {
      case 'x': setup.code = strcmp(optarg, "db") == 0 ? WK_CODE_DB : WK_CODE_BINARY; break;
      case 'k': setup.k = atoi(optarg); break;
      case 'd': setup.fixed = strcmp(optarg, "float") != 0; break;
      case 'c':
        setup.combine = strcmp(optarg, "own") == 0        ? EXPORT_OWN
                        : strcmp(optarg, "combined") == 0 ? EXPORT_COMBINED
                                                          : EXPORT_NONE;
        break;
      case 'l': setup.labelling = strcmp(optarg, "gray") == 0 ? LABEL_GRAY : LABEL_SP; break;
      case 'p': setup.passes = atoi(optarg); break;
      case 'i': setup.iterations = atoi(optarg); break;
      case 'b': setup.start_db = atof(optarg); break;
      case 't': setup.step_db = atof(optarg); break;
      case 'n': setup.points = atoi(optarg); break;
      case 'j': setup.workers = atoi(optarg); break;
      case 'm': setup.min_errors = atoi(optarg); break;
      case 'M': setup.max_blocks = atoi(optarg); break;
      case 'L': setup.log_map = 1; break;
      case 'a': setup.apriori_scale = atof(optarg); break;
      case 's': setup.units_per_nat = atof(optarg); break;
      default: usage();
    }
  }
  if (setup.passes < 1 || setup.passes > MAX_PASSES || setup.workers < 1 ||
      setup.workers > MAX_WORKERS || setup.points < 1 || setup.points > MAX_POINTS ||
      !(setup.units_per_nat > 0.0))
    usage();
  setup.e = 2 * setup.k;
  int index = setup.k / 64 - 1;
  if (setup.code == WK_CODE_DB ? wk_db_tbl_default(index, &setup.entry)
                               : wk_tbl_default(index, &setup.entry)) {
    fprintf(stderr, "bicm: no default entry for K=%d\n", setup.k);
    return 1;
  }
  build_constellation(setup.labelling);
  build_interleaver(setup.e);

  static const char *const export_names[3] = {"one burst", "two bursts, export against the burst",
                                              "two bursts, export against the combined LLR"};
  char mode[48];
  if (setup.fixed)
    snprintf(mode, sizeof mode, "%s, %.3g units per nat", setup.log_map ? "log-MAP" : "max-log",
             setup.units_per_nat);
  else
    snprintf(mode, sizeof mode, "log-MAP");
  printf("bicm: %s code K=%d E=%d, 16-QAM %s labelling, %s decoder (%s), %d passes of %d "
         "iterations, %s, %d workers\n",
         setup.code ? "double-binary" : "binary", setup.k, setup.e,
         setup.labelling == LABEL_GRAY ? "Gray" : "set-partitioning",
         setup.fixed ? "fixed-point" : "floating-point", mode, setup.passes, setup.iterations,
         export_names[setup.combine], setup.workers);
  if (setup.apriori_scale != 1.0)
    printf("bicm: the demapper scales its a-priori input by %.3g\n", setup.apriori_scale);
  fflush(stdout);

  static bicm_point point[MAX_POINTS];
  static int8_t outcome[ROUND_BLOCKS];
  int count = 0;
  time_t begin = time(NULL);
  for (int n = 0; n < setup.points; n++) {
    bicm_point *pt = &point[count++];
    memset(pt, 0, sizeof *pt);
    pt->eb_n0_db = setup.start_db + setup.step_db * n;

    /* Count until the curve still above the target has its errors: the last pass first,
       then the first pass once the last is below 1e-2 */
    int watch = setup.passes;
    if (count > 1 && (double)point[count - 2].errors[setup.passes] / point[count - 2].blocks <
                         TARGET_BLER)
      watch = 1;
    while (pt->blocks < setup.max_blocks && pt->errors[watch] < setup.min_errors) {
      if (!run_round(&setup, pt->eb_n0_db, pt->blocks, ROUND_BLOCKS, outcome)) {
        fprintf(stderr, "bicm: a worker failed\n");
        return 1;
      }
      for (int b = 0; b < ROUND_BLOCKS; b++)
        for (int pass = 1; pass <= setup.passes; pass++)
          pt->errors[pass] += outcome[b] == 0 || outcome[b] > pass;
      pt->blocks += ROUND_BLOCKS;
    }
    printf("bicm: Eb/N0 %.2f dB, %d blocks, block errors after passes 1 to %d:", pt->eb_n0_db,
           pt->blocks, setup.passes);
    for (int pass = 1; pass <= setup.passes; pass++) printf(" %d", pt->errors[pass]);
    printf("\n");
    fflush(stdout);
    if ((double)pt->errors[1] / pt->blocks < TARGET_BLER) break;
  }

  for (int pass = 1; pass <= setup.passes; pass++) {
    double at = crossing(point, count, pass);
    if (isnan(at))
      printf("bicm: after %d passes: no BLER 1e-2 crossing in the sweep\n", pass);
    else
      printf("bicm: after %d passes: BLER 1e-2 at Eb/N0 %.3f dB\n", pass, at);
  }
  printf("bicm: %ld s\n", (long)(time(NULL) - begin));
  return 0;
}
