/* Job generation and expected results for the top-level testbench */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "wk_model.h"

/* Verilator builds this file as C++, and the DPI imports need C names */
#ifdef __cplusplus
extern "C" {
#endif

#define TOP_MAX_PAYLOAD ((WK_K_MAX - 24) / 8)
#define TOP_MAX_NCB WK_NCB(WK_K_MAX)

enum { CHAN_AWGN = 0, CHAN_RANDOM = 1, CHAN_SATURATED = 2, CHAN_ZERO = 3 };
enum { RES_HALF_ITERS = 0, RES_CRC_PASS = 1, RES_CRC_REM = 2, RES_CONFLICT = 3 };

static uint8_t payload[TOP_MAX_PAYLOAD];
static uint8_t cbits[TOP_MAX_NCB];
static uint8_t burst_bits[TOP_MAX_NCB];
static int8_t burst_llr[TOP_MAX_NCB];
static double burst_float[TOP_MAX_NCB];
static int8_t cb_llr[TOP_MAX_NCB];
static uint8_t decoded[TOP_MAX_PAYLOAD];
static wk_dec_res result;
static uint64_t rng_state;

static uint32_t next_random(void) {
  rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(rng_state >> 33);
}

int wk_top_tbl_default(int index, int *p, int *q0, int *q1, int *q2, int *q3) {
  wk_entry entry;
  int rc = wk_tbl_default(index, &entry);
  *p = entry.p;
  *q0 = entry.q[0];
  *q1 = entry.q[1];
  *q2 = entry.q[2];
  *q3 = entry.q[3];
  return rc;
}

int wk_top_tbl_check(int k, int p, int q0, int q1, int q2, int q3, int *contention_free) {
  wk_entry entry = {p, {q0, q1, q2, q3}};
  return wk_tbl_check(k, &entry, contention_free, NULL);
}

/* Builds one decode job: payload, encoding, burst and channel, then the expected decode.
 * Returns the number of burst bytes, or -1 when the model refuses the job. */
int wk_top_gen(int k, int rv, int e, int p, int q0, int q1, int q2, int q3, int channel,
               double es_n0_db, int seed, int max_iter, int early_term, int nwin) {
  wk_entry entry = {p, {q0, q1, q2, q3}};
  int bytes = (k - 24) / 8;

  if (k < WK_K_MIN || k > WK_K_MAX || e < 1 || e > WK_NCB(k)) return -1;
  rng_state = 0x9e3779b97f4a7c15ULL ^ ((uint64_t)(uint32_t)seed << 16) ^ (uint64_t)k;
  for (int i = 0; i < bytes; i++) payload[i] = (uint8_t)next_random();

  wk_encode(k, &entry, payload, cbits);
  wk_rate_match(k, rv, e, cbits, burst_bits);

  switch (channel) {
    case CHAN_AWGN:
      wk_awgn((uint64_t)(uint32_t)seed, es_n0_db, 2.0, e, burst_bits, burst_llr, burst_float);
      break;
    case CHAN_RANDOM:
      for (int i = 0; i < e; i++) burst_llr[i] = (int8_t)next_random();
      break;
    case CHAN_SATURATED:
      /* Full-scale bytes of both signs, including -128, with a few wrong signs */
      for (int i = 0; i < e; i++) {
        int wrong = (next_random() % 16) == 0;
        int zero = burst_bits[i] ^ wrong;
        burst_llr[i] = zero ? 127 : ((next_random() & 1) ? -128 : -127);
      }
      break;
    default:
      memset(burst_llr, 0, (size_t)e);
      break;
  }

  wk_derate(k, rv, e, burst_llr, NULL, cb_llr);
  wk_dec_cfg cfg = {k, nwin, entry, max_iter, early_term};
  memset(&result, 0, sizeof(result));
  if (wk_decode(&cfg, cb_llr, decoded, &result) < 0) return -1;
  return e;
}

int wk_top_llr(int index) { return burst_llr[index]; }

int wk_top_decoded(int index) { return decoded[index]; }

int wk_top_res(int field) {
  switch (field) {
    case RES_HALF_ITERS:
      return result.half_iters;
    case RES_CRC_PASS:
      return result.crc_pass;
    case RES_CRC_REM:
      return (int)result.crc_rem;
    case RES_CONFLICT:
      return result.conflict;
    default:
      return -1;
  }
}

#ifdef __cplusplus
}
#endif
