/* Default interleaver table generator */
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

/* Almost regular permutation as in Classical turbo codes and interleaver design, section 3.4.2:
   Q[r] = 4*(alpha[r]*P + beta[r]) mod K with alpha and beta from 0 to 8. Every Q is a multiple
   of 4, so an odd P coprime with K always gives a contention-free bijection. The search takes
   Q[0] = 0 because a common shift keeps the spread. */
#define FIRST_INDEX 3
#define CYCLE 4
#define DITHER_MAX 8
#define SHIFTS ((DITHER_MAX + 1) * (DITHER_MAX + 1))

/* Punctured bursts keep the parity of steps 0 mod 4 first (sub-block columns 0, 16, 8, 24, 4
   and 20), in both codes. Adding 2 to every Q, which keeps the spread, makes those steps of the
   interleaved code carry block bits 2 mod 4 instead of the bits already covered by code 1. */
#define OFFSET 2
#define WORKERS 2

/* Double-binary bank: the same search over the N = K/2 couples, with the spread taken modulo N
   against sqrt(2N). A rate-5/6 burst from rv 0 keeps Y of the couples 0 mod 4 first in both
   codes, so the same offset of 2 moves those steps of encoder 2 to couples 2 mod 4. Every
   double-binary bijection is contention-free, and the Q keep one parity only because the
   search is shared. A K that is a multiple of 448 (N mod 7 = 0) has no circulation state and
   no job uses its entry. It still gets the searched entry, so that committing the default or
   reading it back shows a valid bijection like every other entry. */
#define DB_OFFSET 2
#define BANKS 2

static const char *program = "dv/model/wk_tablegen_main.c";

typedef struct {
  wk_entry entry;
  int spread;
  int order;
} candidate;

typedef struct {
  int p;
  int bound;
} multiplier;

typedef struct {
  int k;
  int p;
  int q[4];
  int partial[4];
  int order;
  candidate *best;
} walk;

static int gcd(int a, int b) {
  while (b) {
    int t = a % b;
    a = b;
    b = t;
  }
  return a;
}

/* Smallest d + |P*d + dq| over d = first, first+4, ... below limit. It stops early once
   the value drops under need, because the caller only needs to know that. */
static int pair_spread(int k, int p, int first, int dq, int limit, int need) {
  int x = (int)(((long)p * first + dq) % k), step = (int)((long)CYCLE * p % k);
  if (x < 0) x += k;
  for (int d = first; d < limit; d += CYCLE) {
    int v = d + (x > k - x ? k - x : x);
    if (v < limit) {
      limit = v;
      if (limit < need) break;
    }
    x += step;
    if (x >= k) x -= k;
  }
  return limit;
}

/* Pairs of two positions with the same residue see only P */
static int same_class_spread(int k, int p) { return pair_spread(k, p, CYCLE, 0, k / 2 + 1, 0); }

static int arithmetic(int k, const int *q) {
  int step = (q[1] - q[0] + k) % k;
  return (q[2] - q[1] + k) % k == step && (q[3] - q[2] + k) % k == step;
}

static int distinct(const int *q) {
  for (int r = 1; r < 4; r++)
    for (int s = 0; s < r; s++)
      if (q[r] == q[s]) return 0;
  return 1;
}

/* Ties go to the smaller P, then to the earlier (alpha, beta) in search order */
static int threshold(const walk *w) {
  const candidate *b = w->best;
  if (b->spread < 0) return 0;
  return w->p < b->entry.p ? b->spread : b->spread + 1;
}

/* Depth-first over Q[1], Q[2], Q[3]. Each level adds the pairs between the new residue and the
   ones above it, so a branch is cut as soon as its partial spread cannot win. */
static void descend(walk *w, int r) {
  int k = w->k, p = w->p;
  for (int shift = 0; shift < SHIFTS; shift++) {
    int alpha = shift / (DITHER_MAX + 1), beta = shift % (DITHER_MAX + 1);
    w->q[r] = (int)((CYCLE * ((long)alpha * p + beta)) % k);
    int need = threshold(w), spread = w->partial[r - 1];
    for (int s = 0; s < r && spread >= need; s++) {
      spread = pair_spread(k, p, (r - s) & 3, w->q[r] - w->q[s], spread, need);
      if (spread >= need) spread = pair_spread(k, p, (s - r) & 3, w->q[s] - w->q[r], spread, need);
    }
    if (spread < need) continue;
    w->partial[r] = spread;

    if (r < 3) {
      int saved = w->order;
      w->order = w->order * SHIFTS + shift;
      descend(w, r + 1);
      w->order = saved;
      continue;
    }
    if (!distinct(w->q) || arithmetic(k, w->q)) continue;
    candidate *b = w->best;
    b->entry.p = p;
    memcpy(b->entry.q, w->q, sizeof w->q);
    b->spread = spread;
    b->order = w->order * SHIFTS + shift;
  }
}

static int by_bound(const void *a, const void *b) {
  const multiplier *x = (const multiplier *)a, *y = (const multiplier *)b;
  if (x->bound != y->bound) return y->bound - x->bound;
  return x->p - y->p;
}

/* Search over modulus k (K for the binary bank, N = K/2 for the double-binary bank) */
static candidate search(int k, int offset) {
  static multiplier list[WK_K_MAX / 2];
  int count = 0;
  for (int p = 1; p < k; p += 2) {
    if (gcd(p, k) != 1) continue;
    list[count].p = p;
    list[count].bound = same_class_spread(k, p);
    count++;
  }
  qsort(list, (size_t)count, sizeof list[0], by_bound);

  /* The same-residue pairs bound the spread from above, so the walk ends at the first P whose
     bound falls under the best spread found */
  candidate best;
  memset(&best, 0, sizeof best);
  best.spread = -1;
  walk w;
  memset(&w, 0, sizeof w);
  w.k = k;
  w.best = &best;
  for (int n = 0; n < count; n++) {
    if (list[n].bound < best.spread) break;
    if (list[n].bound == best.spread && list[n].p > best.entry.p) continue;
    w.p = list[n].p;
    w.partial[0] = list[n].bound;
    w.order = 0;
    descend(&w, 1);
  }
  for (int r = 0; r < 4; r++) best.entry.q[r] = (best.entry.q[r] + offset) % k;
  return best;
}

static void write_sv_bank(FILE *f, const char *name, const wk_entry *table) {
  fprintf(f, "  localparam il_entry_t %s[TableEntries] = '{\n", name);
  for (int n = 0; n < WK_TABLE_ENTRIES; n++) {
    const wk_entry *e = &table[n];
    fprintf(f,
            "      '{p: 13'd%d, q: {13'd%d, 13'd%d, 13'd%d, 13'd%d}}%s\n", e->p, e->q[3], e->q[2],
            e->q[1], e->q[0], n + 1 < WK_TABLE_ENTRIES ? "," : "");
  }
  fprintf(f, "  };\n\n");
}

static int write_sv(const char *path, const wk_entry table[BANKS][WK_TABLE_ENTRIES]) {
  FILE *f = fopen(path, "w");
  if (!f) return -1;
  fprintf(f, "// Generated by %s, do not edit\n", program);
  fprintf(f, "package wk_il_default_pkg;\n\n");
  fprintf(f, "  import wk_pkg::*;\n\n");
  write_sv_bank(f, "DefaultTable", table[0]);
  fprintf(f, "  // Double-binary bank: entry K/64-1 holds P and Q for N = K/2 couples\n");
  write_sv_bank(f, "DbDefaultTable", table[1]);
  fprintf(f, "endpackage\n");
  return fclose(f);
}

/* One array of 2 x 128 rows: the binary bank, then the double-binary bank */
static int write_inc(const char *path, const wk_entry table[BANKS][WK_TABLE_ENTRIES]) {
  FILE *f = fopen(path, "w");
  if (!f) return -1;
  fprintf(f, "/* Generated by %s, do not edit. One row per entry: P, Q[0..3] */\n", program);
  for (int bank = 0; bank < BANKS; bank++) {
    if (bank) fprintf(f, "/* Double-binary bank: P and Q of entry K/64-1 for N = K/2 couples */\n");
    for (int n = 0; n < WK_TABLE_ENTRIES; n++) {
      const wk_entry *e = &table[bank][n];
      fprintf(f, "{%d, %d, %d, %d, %d},\n", e->p, e->q[0], e->q[1], e->q[2], e->q[3]);
    }
  }
  return fclose(f);
}

/* Worker w searches the entries whose index is w modulo WORKERS, in both banks */
static void generate(int worker, candidate result[BANKS][WK_TABLE_ENTRIES]) {
  for (int index = FIRST_INDEX; index < WK_TABLE_ENTRIES; index++)
    if (index % WORKERS == worker) {
      result[0][index] = search(64 * (index + 1), OFFSET);
      result[1][index] = search(32 * (index + 1), DB_OFFSET);
    }
}

/* Worked examples of the double-binary code for the code definition, as reStructuredText:
   payload bytes 0, 1, 2, ..., the default entry, the states and the first couples */
#define EXAMPLE_COUPLES 8

static void example(int k) {
  int n = k / 2, index = k / 64 - 1, bytes = (k - 24) / 8;
  uint8_t payload[WK_K_MAX / 8];
  static uint8_t c[WK_K_MAX], p1[WK_K_MAX], p2[WK_K_MAX], cbits[WK_NCB_DB(WK_K_MAX)];
  for (int b = 0; b < bytes; b++) payload[b] = (uint8_t)b;
  wk_entry entry;
  wk_db_tbl_default(index, &entry);
  wk_block_bits(k, payload, c);
  uint32_t crc = 0;
  for (int b = 0; b < 24; b++) crc = (crc << 1) | c[k - 24 + b];
  int s0[2], sc[2], spread = 0;
  int ends = wk_db_encode_streams(k, &entry, c, p1, p2, s0, sc);
  wk_db_tbl_check(k, &entry, &spread);
  wk_encode_code(WK_CODE_DB, k, &entry, payload, cbits);

  printf("For K=%d, N = %d and N mod 7 = %d. The payload is the %d bytes 0x00, 0x01, ..., "
         "0x%02X, and its CRC-24 is 0x%06X. Entry %d of the double-binary bank is P=%d, "
         "Q=(%d, %d, %d, %d), with a minimum spread of %d against sqrt(2N) = %.1f. Both "
         "encoders end in the state they start from:\n\n",
         k, n, n % 7, bytes, bytes - 1, crc, index, entry.p, entry.q[0], entry.q[1], entry.q[2],
         entry.q[3], spread, sqrt(2.0 * n));
  printf("=======  ==  ==  ===================\n");
  printf("encoder  S0  Sc  state after N steps\n");
  printf("=======  ==  ==  ===================\n");
  for (int code = 0; code < 2; code++) {
    int state = sc[code];
    for (int j = 0; j < n; j++) {
      int src = code ? wk_db_pi(k, &entry, j) : j;
      int a = c[2 * src], b = c[2 * src + 1];
      int ab = code && wk_db_swap(j) ? 2 * b + a : 2 * a + b;
      state = wk_db_next_state(state, ab);
    }
    printf("%d        %d   %d   %d\n", code + 1, s0[code], sc[code], state);
  }
  printf("=======  ==  ==  ===================\n\n");
  if (!ends) printf("(an encoder did not end in its circulation state)\n\n");

  printf("The first %d couples, and the couple pi(j) that encoder 2 reads at step j:\n\n",
         EXAMPLE_COUPLES);
  printf("==  =  =  ==  ==  =====  ====  ==  ==  ==  ==\n");
  printf("j   A  B  Y1  W1  pi(j)  swap  A'  B'  Y2  W2\n");
  printf("==  =  =  ==  ==  =====  ====  ==  ==  ==  ==\n");
  for (int j = 0; j < EXAMPLE_COUPLES; j++) {
    int src = wk_db_pi(k, &entry, j), swap = wk_db_swap(j);
    int a2 = swap ? c[2 * src + 1] : c[2 * src], b2 = swap ? c[2 * src] : c[2 * src + 1];
    printf("%-2d  %d  %d  %-2d  %-2d  %-5d  %-4d  %-2d  %-2d  %-2d  %d\n", j, c[2 * j],
           c[2 * j + 1], p1[2 * j], p1[2 * j + 1], src, swap, a2, b2, p2[2 * j], p2[2 * j + 1]);
  }
  printf("==  =  =  ==  ==  =====  ====  ==  ==  ==  ==\n\n");

  int ncb = WK_NCB_DB(k), rows = k / 32, e = (6 * k + 4) / 5, rv = 3;
  int k0 = rv * (ncb / 4), end = k0 + e - ncb, column = ((k0 - k) / 2) / rows;
  int first = wk_subblock(k, (k0 - k) / 2);
  printf("Ncb = %d and R = %d. Redundancy version %d starts at k0 = %d, so a burst of E = %d "
         "covers positions %d to %d and then 0 to %d. Its first position, %d = K + 2*%d, "
         "carries v_p1[%d]. That is row %d of column BR5(%d) = %d, so the bit is p1[%d] = "
         "%s1[%d] = %d.\n\n",
         ncb, rows, rv, k0, e, k0, ncb - 1, end - 1, k0, (k0 - k) / 2, (k0 - k) / 2,
         ((k0 - k) / 2) % rows, column, wk_br5(column), first, first & 1 ? "W" : "Y",
         first / 2, cbits[k0]);
}

static int examples(void) {
  example(256);
  example(576);
  return 0;
}

int main(int argc, char **argv) {
  if (argc == 2 && strcmp(argv[1], "--examples") == 0) return examples();
  if (argc != 3) {
    fprintf(stderr, "usage: %s SV_PACKAGE C_INCLUDE | --examples\n", argv[0]);
    return 2;
  }
  time_t begin = time(NULL);

  static candidate result[WORKERS][BANKS][WK_TABLE_ENTRIES];
  pid_t child[WORKERS];
  int fds[WORKERS][2];
  for (int w = 1; w < WORKERS; w++) {
    if (pipe(fds[w])) return 1;
    child[w] = fork();
    if (child[w] < 0) return 1;
    if (child[w] == 0) {
      close(fds[w][0]);
      generate(w, result[w]);
      ssize_t size = (ssize_t)sizeof result[w];
      _exit(write(fds[w][1], result[w], sizeof result[w]) == size ? 0 : 1);
    }
    close(fds[w][1]);
  }
  generate(0, result[0]);
  int failed = 0;
  for (int w = 1; w < WORKERS; w++) {
    size_t got = 0;
    char *at = (char *)result[w];
    for (ssize_t n; got < sizeof result[w]; got += (size_t)n)
      if ((n = read(fds[w][0], at + got, sizeof result[w] - got)) <= 0) break;
    int status = 0;
    waitpid(child[w], &status, 0);
    if (got != sizeof result[w] || !WIFEXITED(status) || WEXITSTATUS(status)) {
      fprintf(stderr, "tablegen: worker %d did not finish\n", w);
      failed = 1;
    }
  }
  if (failed) return 1;

  static wk_entry table[BANKS][WK_TABLE_ENTRIES];
  memset(table, 0, sizeof table);
  int below = 0, worst_k = 0;
  double worst_ratio = 1e9;
  for (int index = FIRST_INDEX; index < WK_TABLE_ENTRIES; index++) {
    int k = 64 * (index + 1);
    const candidate *c = &result[index % WORKERS][0][index];
    table[0][index] = c->entry;

    int cf = 0, spread = 0;
    if (c->spread < 0 || !wk_tbl_check(k, &c->entry, &cf, &spread) || !cf ||
        spread != c->spread) {
      fprintf(stderr, "tablegen: K=%d has no entry, or its entry fails the check\n", k);
      return 1;
    }
    double bound = sqrt(2.0 * k), ratio = spread / bound;
    if (ratio < worst_ratio) {
      worst_ratio = ratio;
      worst_k = k;
    }
    below += spread < (int)floor(bound);

    /* Recover (alpha, beta) of Q[1..3] from the search order */
    int shift[4] = {0, c->order / (SHIFTS * SHIFTS), c->order / SHIFTS % SHIFTS, c->order % SHIFTS};
    printf("K=%-5d P=%-5d Q=(%d,%d,%d,%d) alpha=(0,%d,%d,%d) beta=(0,%d,%d,%d) spread %d bound %.1f\n",
           k, c->entry.p, c->entry.q[0], c->entry.q[1], c->entry.q[2], c->entry.q[3],
           shift[1] / (DITHER_MAX + 1), shift[2] / (DITHER_MAX + 1), shift[3] / (DITHER_MAX + 1),
           shift[1] % (DITHER_MAX + 1), shift[2] % (DITHER_MAX + 1), shift[3] % (DITHER_MAX + 1),
           spread, bound);
  }

  int db_below = 0, db_worst_k = 0;
  double db_worst_ratio = 1e9;
  for (int index = FIRST_INDEX; index < WK_TABLE_ENTRIES; index++) {
    int k = 64 * (index + 1), n = k / 2;
    const candidate *c = &result[index % WORKERS][1][index];
    table[1][index] = c->entry;

    int spread = 0;
    if (c->spread < 0 || !wk_db_tbl_check(k, &c->entry, &spread) || spread != c->spread) {
      fprintf(stderr, "tablegen: double-binary K=%d has no entry, or its entry fails the check\n",
              k);
      return 1;
    }
    double bound = sqrt(2.0 * n), ratio = spread / bound;
    if (ratio < db_worst_ratio) {
      db_worst_ratio = ratio;
      db_worst_k = k;
    }
    db_below += spread < (int)floor(bound);

    int shift[4] = {0, c->order / (SHIFTS * SHIFTS), c->order / SHIFTS % SHIFTS, c->order % SHIFTS};
    printf("double-binary K=%-5d N=%-5d P=%-5d Q=(%d,%d,%d,%d) alpha=(0,%d,%d,%d) "
           "beta=(0,%d,%d,%d) spread %d bound %.1f%s\n",
           k, n, c->entry.p, c->entry.q[0], c->entry.q[1], c->entry.q[2], c->entry.q[3],
           shift[1] / (DITHER_MAX + 1), shift[2] / (DITHER_MAX + 1), shift[3] / (DITHER_MAX + 1),
           shift[1] % (DITHER_MAX + 1), shift[2] % (DITHER_MAX + 1), shift[3] % (DITHER_MAX + 1),
           spread, bound, n % 7 == 0 ? " (no circulation state, never used)" : "");
  }

  if (write_sv(argv[1], (const wk_entry(*)[WK_TABLE_ENTRIES])table) ||
      write_inc(argv[2], (const wk_entry(*)[WK_TABLE_ENTRIES])table)) {
    fprintf(stderr, "tablegen: cannot write the table files\n");
    return 1;
  }
  printf("tablegen: %d dithered entries, worst spread/sqrt(2K) %.3f at K=%d, %d below "
         "floor(sqrt(2K))\n",
         WK_TABLE_ENTRIES - FIRST_INDEX, worst_ratio, worst_k, below);
  printf("tablegen: %d double-binary dithered entries, worst spread/sqrt(2N) %.3f at K=%d, %d "
         "below floor(sqrt(2N)), %ld s\n",
         WK_TABLE_ENTRIES - FIRST_INDEX, db_worst_ratio, db_worst_k, db_below,
         (long)(time(NULL) - begin));
  return 0;
}
