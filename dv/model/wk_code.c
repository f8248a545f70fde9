/* Code, rate matching and channel of the reference model */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "wk_model.h"
#include "wk_model_int.h"

/* CRC-24, direct form, bits in order */
uint32_t wk_crc24_bits(const uint8_t *bits, int nbits, uint32_t init) {
  uint32_t reg = init & 0xFFFFFFu;
  for (int n = 0; n < nbits; n++) {
    uint32_t feedback = ((reg >> 23) ^ bits[n]) & 1u;
    reg = (reg << 1) & 0xFFFFFFu;
    if (feedback) reg ^= WK_CRC24_POLY;
  }
  return reg;
}

/* CRC-32, reflected, chained like zlib: start with crc = 0 */
uint32_t wk_crc32(const uint8_t *bytes, int nbytes, uint32_t crc) {
  crc = ~crc;
  for (int n = 0; n < nbytes; n++) {
    crc ^= bytes[n];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

/* Trellis of the 15/13 code */
int wk_next_state(int state, int u) {
  int a1 = (state >> 2) & 1, a2 = (state >> 1) & 1, a3 = state & 1;
  int a = u ^ a1 ^ a3;
  return 4 * a + 2 * a1 + a2;
}

int wk_parity(int state, int u) {
  int a1 = (state >> 2) & 1, a2 = (state >> 1) & 1, a3 = state & 1;
  int a = u ^ a1 ^ a3;
  return a ^ a2 ^ a3;
}

int wk_tail_input(int state) { return ((state >> 2) ^ state) & 1; }

/* Block bits from payload bytes plus CRC */
void wk_block_bits(int k, const uint8_t *payload, uint8_t *c) {
  for (int n = 0; n < k - 24; n++) c[n] = (payload[n >> 3] >> (7 - (n & 7))) & 1;
  uint32_t crc = wk_crc24_bits(c, k - 24, 0xFFFFFFu);
  for (int n = 0; n < 24; n++) c[k - 24 + n] = (crc >> (23 - n)) & 1;
}

static void rsc_encode(int k, const uint8_t *in, uint8_t *parity, uint8_t *tail) {
  int state = 0;
  for (int n = 0; n < k; n++) {
    parity[n] = (uint8_t)wk_parity(state, in[n]);
    state = wk_next_state(state, in[n]);
  }
  for (int j = 0; j < 3; j++) {
    int u = wk_tail_input(state);
    tail[2 * j] = (uint8_t)u;
    tail[2 * j + 1] = (uint8_t)wk_parity(state, u);
    state = wk_next_state(state, u);
  }
}

int wk_br5(int column) {
  int r = 0;
  for (int b = 0; b < 5; b++) r |= ((column >> b) & 1) << (4 - b);
  return r;
}

/* Sub-block interleaver: output j carries input wk_subblock(k, j) */
int wk_subblock(int k, int j) {
  int rows = k / 32;
  return (j % rows) * 32 + wk_br5(j / rows);
}

/* Inverse: input i lands on output j */
int wk_subblock_inv(int k, int i) {
  int rows = k / 32;
  return wk_br5(i % 32) * rows + i / 32;
}

void wk_encode(int k, const wk_entry *entry, const uint8_t *payload, uint8_t *cbits) {
  uint8_t *c = (uint8_t *)calloc(4, (size_t)k);
  uint8_t *ci = c + k;
  uint8_t *p1 = c + 2 * k;
  uint8_t *p2 = c + 3 * k;
  uint8_t tail[12];

  wk_block_bits(k, payload, c);
  for (int n = 0; n < k; n++) ci[n] = c[wk_pi(k, entry, n)];
  rsc_encode(k, c, p1, tail);
  rsc_encode(k, ci, p2, tail + 6);

  for (int j = 0; j < k; j++) {
    int src = wk_subblock(k, j);
    cbits[j] = c[src];
    cbits[k + 2 * j] = p1[src];
    cbits[k + 2 * j + 1] = p2[src];
  }
  for (int m = 0; m < 12; m++) cbits[3 * k + m] = tail[m];

  free(c);
}

void wk_rate_match(int k, int rv, int e, const uint8_t *cbits, uint8_t *bits) {
  wk_rate_match_code(WK_CODE_BINARY, k, rv, e, cbits, bits);
}

void wk_pack_bits(int nbits, const uint8_t *bits, uint8_t *bytes) {
  memset(bytes, 0, (size_t)((nbits + 7) / 8));
  for (int n = 0; n < nbits; n++)
    if (bits[n] & 1) bytes[n >> 3] |= (uint8_t)(0x80u >> (n & 7));
}

static int sat(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

void wk_derate(int k, int rv, int e, const int8_t *burst, const int8_t *stored, int8_t *cb) {
  wk_derate_code(WK_CODE_BINARY, k, rv, e, burst, stored, cb);
}

int wk_stream_llr(int k, const int8_t *cb, int stream, int i) {
  if (stream == 3) return cb[3 * k + i];
  int j = wk_subblock_inv(k, i);
  if (stream == 0) return cb[j];
  return cb[k + 2 * j + (stream == 2)];
}

/* xoshiro256** seeded by splitmix64 */
static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int s) { return (x << s) | (x >> (64 - s)); }

void wk_rng_seed(wk_rng *rng, uint64_t seed) {
  for (int n = 0; n < 4; n++) rng->s[n] = splitmix64(&seed);
}

uint64_t wk_rng_next(wk_rng *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

/* Uniform in (0, 1] */
static double rng_uniform(wk_rng *rng) { return ((double)(wk_rng_next(rng) >> 11) + 1.0) * 0x1.0p-53; }

void wk_awgn(uint64_t seed, double es_n0_db, double scale, int e, const uint8_t *bits,
             int8_t *llr, double *llr_float) {
  wk_rng rng;
  wk_rng_seed(&rng, seed);
  double es_n0 = pow(10.0, es_n0_db / 10.0);
  double sigma = sqrt(1.0 / (2.0 * es_n0));
  double gain = 2.0 / (sigma * sigma);

  for (int n = 0; n < e; n += 2) {
    /* Box-Muller, both outputs used */
    double radius = sqrt(-2.0 * log(rng_uniform(&rng)));
    double angle = 2.0 * WK_PI * rng_uniform(&rng);
    double noise[2] = {radius * cos(angle), radius * sin(angle)};
    for (int m = 0; m < 2 && n + m < e; m++) {
      double y = (bits[n + m] ? -1.0 : 1.0) + sigma * noise[m];
      double value = gain * y;
      if (llr_float) llr_float[n + m] = value;
      if (llr) {
        double q = round(scale * value);
        llr[n + m] = (int8_t)(q > 127.0 ? 127 : (q < -127.0 ? -127 : (int)q));
      }
    }
  }
}

/* Double-binary tail-biting code */

/* Couple value ab = 2A + B from state S = 4*a1 + 2*a2 + a3 */
int wk_db_next_state(int state, int ab) {
  int a1 = (state >> 2) & 1, a2 = (state >> 1) & 1, a3 = state & 1;
  int x = (ab >> 1) & 1, y = ab & 1;
  int a = x ^ y ^ a1 ^ a3;
  return 4 * a + 2 * (a1 ^ y) + (a2 ^ y);
}

/* Redundancy as 2Y + W */
int wk_db_redundancy(int state, int ab) {
  int a1 = (state >> 2) & 1, a2 = (state >> 1) & 1, a3 = state & 1;
  int a = ((ab >> 1) ^ ab ^ a1 ^ a3) & 1;
  return 2 * (a ^ a2 ^ a3) + (a ^ a3);
}

/* Sc = (I + M^N)^-1 S0 for N mod 7 = 1..6, rows indexed by S0 */
static const int8_t circulation_table[6][8] = {
    {0, 6, 4, 2, 7, 1, 3, 5},
    {0, 3, 7, 4, 5, 6, 2, 1},
    {0, 5, 3, 6, 2, 7, 1, 4},
    {0, 4, 1, 5, 6, 2, 7, 3},
    {0, 2, 5, 7, 1, 3, 4, 6},
    {0, 7, 6, 1, 3, 4, 5, 2},
};

int wk_db_circulation(int n_mod7, int s0) {
  if (n_mod7 < 1 || n_mod7 > 6 || s0 < 0 || s0 > 7) return -1;
  return circulation_table[n_mod7 - 1][s0];
}

/* Component encoder: a pass from state 0 gives S0, and a second pass from Sc writes Y and W.
   Without a circulation state (n mod 7 = 0, a job that is refused) the second pass starts in
   state 0, so that the model still gives a defined result. */
static int db_rsc(int n, const uint8_t *ab, uint8_t *stream, int *s0_out, int *sc_out) {
  int state = 0;
  for (int j = 0; j < n; j++) state = wk_db_next_state(state, ab[j]);
  int s0 = state, sc = wk_db_circulation(n % 7, s0);
  if (sc < 0) sc = 0;
  state = sc;
  for (int j = 0; j < n; j++) {
    int yw = wk_db_redundancy(state, ab[j]);
    stream[2 * j] = (uint8_t)(yw >> 1);
    stream[2 * j + 1] = (uint8_t)(yw & 1);
    state = wk_db_next_state(state, ab[j]);
  }
  if (s0_out) *s0_out = s0;
  if (sc_out) *sc_out = sc;
  return state;
}

int wk_db_encode_streams(int k, const wk_entry *entry, const uint8_t *c, uint8_t *p1,
                         uint8_t *p2, int *s0, int *sc) {
  int n = k / 2;
  uint8_t *ab = (uint8_t *)malloc(2 * (size_t)n);
  uint8_t *ab2 = ab + n;
  int s0_local[2], sc_local[2];
  if (!s0) s0 = s0_local;
  if (!sc) sc = sc_local;
  for (int j = 0; j < n; j++) {
    ab[j] = (uint8_t)(2 * c[2 * j] + c[2 * j + 1]);
    int src = wk_db_pi(k, entry, j);
    uint8_t a = c[2 * src], b = c[2 * src + 1];
    ab2[j] = (uint8_t)(wk_db_swap(j) ? 2 * b + a : 2 * a + b);
  }
  int end1 = db_rsc(n, ab, p1, &s0[0], &sc[0]);
  int end2 = db_rsc(n, ab2, p2, &s0[1], &sc[1]);
  free(ab);
  return end1 == sc[0] && end2 == sc[1];
}

void wk_encode_code(int code, int k, const wk_entry *entry, const uint8_t *payload,
                    uint8_t *cbits) {
  if (code != WK_CODE_DB) {
    wk_encode(k, entry, payload, cbits);
    return;
  }
  uint8_t *c = (uint8_t *)calloc(3, (size_t)k);
  uint8_t *p1 = c + k;
  uint8_t *p2 = c + 2 * k;
  wk_block_bits(k, payload, c);
  wk_db_encode_streams(k, entry, c, p1, p2, NULL, NULL);
  for (int j = 0; j < k; j++) {
    int src = wk_subblock(k, j);
    cbits[j] = c[src];
    cbits[k + 2 * j] = p1[src];
    cbits[k + 2 * j + 1] = p2[src];
  }
  free(c);
}

void wk_rate_match_code(int code, int k, int rv, int e, const uint8_t *cbits, uint8_t *bits) {
  int ncb = WK_NCB_CODE(code, k);
  int k0 = rv * (ncb / 4);
  for (int n = 0; n < e; n++) bits[n] = cbits[(k0 + n) % ncb];
}

void wk_derate_code(int code, int k, int rv, int e, const int8_t *burst, const int8_t *stored,
                    int8_t *cb) {
  int ncb = WK_NCB_CODE(code, k);
  int k0 = rv * (ncb / 4);
  for (int p = 0; p < ncb; p++) cb[p] = stored ? (int8_t)sat(stored[p], WK_LLR_MAX) : 0;
  for (int n = 0; n < e; n++) {
    int p = (k0 + n) % ncb;
    int value = sat(burst[n], WK_LLR_MAX);
    cb[p] = (int8_t)(stored ? sat(cb[p] + value, WK_LLR_MAX) : value);
  }
}

void wk_derate_float_code(int code, int k, int rv, int e, const double *burst, double *cb) {
  int ncb = WK_NCB_CODE(code, k);
  int k0 = rv * (ncb / 4);
  for (int p = 0; p < ncb; p++) cb[p] = 0.0;
  for (int n = 0; n < e; n++) cb[(k0 + n) % ncb] += burst[n];
}

/* The double-binary code has no stream 3 (tail): it reads as 0 */
int wk_stream_llr_code(int code, int k, const int8_t *cb, int stream, int i) {
  if (code == WK_CODE_DB && (stream < 0 || stream > 2)) return 0;
  return wk_stream_llr(k, cb, stream, i);
}
