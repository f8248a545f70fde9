/* Interleaver entries: permutation, validity and spread */
#include <stdint.h>
#include <stdlib.h>

#include "wk_model.h"
#include "wk_model_int.h"

static int gcd(int a, int b) {
  while (b) {
    int t = a % b;
    a = b;
    b = t;
  }
  return a;
}

static int cyclic(int x, int k) {
  x %= k;
  if (x < 0) x += k;
  return x > k - x ? k - x : x;
}

int wk_pi(int k, const wk_entry *entry, int i) {
  int64_t v = (int64_t)entry->p * i + entry->q[i & 3];
  return (int)(v % k);
}

int wk_entry_bijective(int k, const wk_entry *entry) {
  if (entry->p <= 0 || gcd(entry->p, k) != 1) return 0;
  int seen = 0;
  for (int r = 0; r < 4; r++) seen |= 1 << ((entry->p * r + entry->q[r]) & 3);
  return seen == 0xF;
}

int wk_entry_contention_free(int k, const wk_entry *entry) {
  return wk_entry_bijective(k, entry) && ((entry->q[0] ^ entry->q[1]) & 1) == 0 &&
         ((entry->q[2] ^ entry->q[3]) & 1) == 0;
}

/* Minimum spread. pi(i+d) - pi(i) depends only on d and i mod 4, and a pair at
   index distance d costs at least d, so the search ends once d reaches the best
   value. It also ends as soon as the best drops to bound or below. */
int wk_spread(int k, const wk_entry *entry, int bound) {
  int best = k;
  int p = entry->p % k;
  for (int d = 1; d <= k / 2 && d < best; d++) {
    int64_t step = (int64_t)p * d;
    for (int r = 0; r < 4; r++) {
      int64_t diff = step + entry->q[(r + d) & 3] - entry->q[r];
      int v = d + cyclic((int)(diff % k), k);
      if (v < best) {
        best = v;
        if (best <= bound) return best;
      }
    }
  }
  return best;
}

/* P in 1..K-1 and every Q in 0..K-1 */
static int in_range(int k, const wk_entry *entry) {
  if (entry->p < 1 || entry->p >= k) return 0;
  for (int r = 0; r < 4; r++)
    if (entry->q[r] < 0 || entry->q[r] >= k) return 0;
  return 1;
}

int wk_tbl_check(int k, const wk_entry *entry, int *contention_free, int *min_spread) {
  int ok = in_range(k, entry) && wk_entry_bijective(k, entry);
  if (contention_free) *contention_free = ok && wk_entry_contention_free(k, entry);
  if (min_spread) *min_spread = wk_spread(k, entry, 0);
  return ok;
}

/* Double-binary tail-biting code: the bank's entries permute the N = K/2 couples. Every
   bijection is contention-free (code definition, Couple interleaver). */
int wk_db_pi(int k, const wk_entry *entry, int j) { return wk_pi(k / 2, entry, j); }

int wk_db_swap(int j) { return j & 1; }

int wk_db_tbl_check(int k, const wk_entry *entry, int *min_spread) {
  int n = k / 2;
  int ok = in_range(n, entry) && wk_entry_bijective(n, entry);
  if (min_spread) *min_spread = wk_spread(n, entry, 0);
  return ok;
}
