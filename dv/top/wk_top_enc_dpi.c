/* Encode jobs and loopback bursts of the top-level testbench */
#include <stdint.h>
#include <string.h>

#include "wk_model.h"

/* Verilator builds this file as C++, and the DPI imports need C names */
#ifdef __cplusplus
extern "C" {
#endif

#define ENC_MAX_PAYLOAD ((WK_K_MAX - 24) / 8)
#define ENC_MAX_NCB WK_NCB(WK_K_MAX)
#define ENC_MAX_PACKED ((ENC_MAX_NCB + 7) / 8)

enum { RES_HALF_ITERS = 0, RES_CRC_PASS = 1, RES_CRC_REM = 2, RES_CONFLICT = 3 };

static uint8_t enc_payload[ENC_MAX_PAYLOAD];
static uint8_t enc_cbits[ENC_MAX_NCB];
static uint8_t enc_bits[ENC_MAX_NCB];
static uint8_t enc_packed[ENC_MAX_PACKED];
static int8_t loop_llr[ENC_MAX_NCB];
static int8_t loop_cb[ENC_MAX_NCB];
static uint8_t loop_decoded[ENC_MAX_PAYLOAD];
static wk_dec_res loop_result;
static uint64_t enc_rng;

static uint32_t enc_random(void) {
  enc_rng = enc_rng * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(enc_rng >> 33);
}

static int enc_args_ok(int code, int k, int rv, int e) {
  if (code == WK_CODE_DB && k % 448 == 0) return 0;
  return k >= WK_K_MIN && k <= WK_K_MAX && k % 64 == 0 && rv >= 0 && rv <= 3 && e >= 1 &&
         e <= WK_NCB_CODE(code, k);
}

/* Random payload, its encoding in either code, rate matching and packing. Returns the packed
 * byte count, or -1 when the model refuses the job. */
int wk_top_enc_gen_code(int code, int k, int rv, int e, int p, int q0, int q1, int q2, int q3,
                        int seed) {
  wk_entry entry = {p, {q0, q1, q2, q3}};
  int bytes = (k - 24) / 8;

  if (!enc_args_ok(code, k, rv, e)) return -1;
  enc_rng = 0x5bd1e9955bd1e995ULL ^ ((uint64_t)(uint32_t)seed << 20) ^ (uint64_t)k;
  for (int i = 0; i < bytes; i++) enc_payload[i] = (uint8_t)enc_random();

  if (code == WK_CODE_DB) {
    wk_encode_code(WK_CODE_DB, k, &entry, enc_payload, enc_cbits);
    wk_rate_match_code(WK_CODE_DB, k, rv, e, enc_cbits, enc_bits);
  } else {
    wk_encode(k, &entry, enc_payload, enc_cbits);
    wk_rate_match(k, rv, e, enc_cbits, enc_bits);
  }
  wk_pack_bits(e, enc_bits, enc_packed);
  return (e + 7) / 8;
}

int wk_top_enc_gen(int k, int rv, int e, int p, int q0, int q1, int q2, int q3, int seed) {
  return wk_top_enc_gen_code(WK_CODE_BINARY, k, rv, e, p, q0, q1, q2, q3, seed);
}

int wk_top_enc_payload(int index) { return enc_payload[index]; }

int wk_top_enc_packed(int index) { return enc_packed[index]; }

/* Replaces a packed byte, so a loopback can start from the bytes the block wrote */
void wk_top_enc_set_packed(int index, int value) { enc_packed[index] = (uint8_t)value; }

/* Maps the packed burst to BPSK LLRs over the seeded AWGN channel and decodes it in either
 * code. Returns the number of burst bytes, or -1 when the model refuses the job. */
int wk_top_enc_loopback_code(int code, int k, int rv, int e, int p, int q0, int q1, int q2,
                             int q3, double es_n0_db, int seed, int max_iter, int early_term,
                             int nwin) {
  wk_entry entry = {p, {q0, q1, q2, q3}};

  if (!enc_args_ok(code, k, rv, e)) return -1;
  for (int n = 0; n < e; n++) enc_bits[n] = (uint8_t)((enc_packed[n >> 3] >> (7 - (n & 7))) & 1);
  wk_awgn((uint64_t)(uint32_t)seed, es_n0_db, 2.0, e, enc_bits, loop_llr, NULL);
  wk_dec_cfg cfg = {k, nwin, entry, max_iter, early_term, WK_CODE_BINARY};
  if (code == WK_CODE_DB) {
    wk_derate_code(WK_CODE_DB, k, rv, e, loop_llr, NULL, loop_cb);
    cfg.code = WK_CODE_DB;
  } else {
    wk_derate(k, rv, e, loop_llr, NULL, loop_cb);
  }
  memset(&loop_result, 0, sizeof(loop_result));
  if (wk_decode(&cfg, loop_cb, loop_decoded, &loop_result) < 0) return -1;
  return e;
}

int wk_top_enc_loopback(int k, int rv, int e, int p, int q0, int q1, int q2, int q3,
                        double es_n0_db, int seed, int max_iter, int early_term, int nwin) {
  return wk_top_enc_loopback_code(WK_CODE_BINARY, k, rv, e, p, q0, q1, q2, q3, es_n0_db, seed,
                                  max_iter, early_term, nwin);
}

int wk_top_enc_llr(int index) { return loop_llr[index]; }

int wk_top_enc_decoded(int index) { return loop_decoded[index]; }

int wk_top_enc_res(int field) {
  switch (field) {
    case RES_HALF_ITERS:
      return loop_result.half_iters;
    case RES_CRC_PASS:
      return loop_result.crc_pass;
    case RES_CRC_REM:
      return (int)loop_result.crc_rem;
    case RES_CONFLICT:
      return loop_result.conflict;
    default:
      return -1;
  }
}

#ifdef __cplusplus
}
#endif
