/* Job generation and expected results for the top-level testbench */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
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
/* Channel LLR units per nat of the AWGN bursts */
static double llr_scale = 2.0;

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

/* Builds one decode job of either code: payload, encoding, burst and channel, then the
 * expected decode. Returns the number of burst bytes, or -1 when the model refuses the job. */
int wk_top_gen_code(int code, int k, int rv, int e, int p, int q0, int q1, int q2, int q3,
                    int channel, double es_n0_db, int seed, int max_iter, int early_term,
                    int nwin) {
  wk_entry entry = {p, {q0, q1, q2, q3}};
  int bytes = (k - 24) / 8;
  int db = code == WK_CODE_DB;

  if (k < WK_K_MIN || k > WK_K_MAX || e < 1 || e > WK_NCB_CODE(code, k)) return -1;
  if (db && k % 448 == 0) return -1;
  rng_state = 0x9e3779b97f4a7c15ULL ^ ((uint64_t)(uint32_t)seed << 16) ^ (uint64_t)k;
  for (int i = 0; i < bytes; i++) payload[i] = (uint8_t)next_random();

  if (db) {
    wk_encode_code(WK_CODE_DB, k, &entry, payload, cbits);
    wk_rate_match_code(WK_CODE_DB, k, rv, e, cbits, burst_bits);
  } else {
    wk_encode(k, &entry, payload, cbits);
    wk_rate_match(k, rv, e, cbits, burst_bits);
  }

  switch (channel) {
    case CHAN_AWGN:
      wk_awgn((uint64_t)(uint32_t)seed, es_n0_db, llr_scale, e, burst_bits, burst_llr,
              burst_float);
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

  wk_dec_cfg cfg = {k, nwin, entry, max_iter, early_term, WK_CODE_BINARY};
  if (db) {
    wk_derate_code(WK_CODE_DB, k, rv, e, burst_llr, NULL, cb_llr);
    cfg.code = WK_CODE_DB;
  } else {
    wk_derate(k, rv, e, burst_llr, NULL, cb_llr);
  }
  memset(&result, 0, sizeof(result));
  if (wk_decode(&cfg, cb_llr, decoded, &result) < 0) return -1;
  return e;
}

void wk_top_llr_scale(double scale) { llr_scale = scale; }

int wk_top_gen(int k, int rv, int e, int p, int q0, int q1, int q2, int q3, int channel,
               double es_n0_db, int seed, int max_iter, int early_term, int nwin) {
  return wk_top_gen_code(WK_CODE_BINARY, k, rv, e, p, q0, q1, q2, q3, channel, es_n0_db, seed,
                         max_iter, early_term, nwin);
}

int wk_top_llr(int index) { return burst_llr[index]; }

/* Circular buffer of the last job built, for a decode in another mode */
void wk_top_cb_copy(const svOpenArrayHandle cb) {
  size_t bytes = (size_t)svSize(cb, 1);
  memcpy(svGetArrayPtr(cb), cb_llr, bytes < sizeof cb_llr ? bytes : sizeof cb_llr);
}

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

/* Double-binary bank */
int wk_top_db_tbl_default(int index, int *p, int *q0, int *q1, int *q2, int *q3) {
  wk_entry entry = {0, {0, 0, 0, 0}};
  int rc = wk_db_tbl_default(index, &entry);
  *p = entry.p;
  *q0 = entry.q[0];
  *q1 = entry.q[1];
  *q2 = entry.q[2];
  *q3 = entry.q[3];
  return rc;
}

int wk_top_db_tbl_check(int k, int p, int q0, int q1, int q2, int q3) {
  wk_entry entry = {p, {q0, q1, q2, q3}};
  return wk_db_tbl_check(k, &entry, NULL);
}

/* HARQ steps of either code on the testbench's byte arrays. The binary code goes through the
 * binary functions, so its results are those of the model's own DPI layer. */
static uint8_t *hq_bytes(const svOpenArrayHandle array) {
  return (uint8_t *)svGetArrayPtr(array);
}

static int8_t *hq_llrs(const svOpenArrayHandle array) { return (int8_t *)svGetArrayPtr(array); }

void wk_top_hq_encode(int code, int k, int p, int q0, int q1, int q2, int q3,
                      const svOpenArrayHandle payload_bytes, const svOpenArrayHandle code_bits) {
  wk_entry entry = {p, {q0, q1, q2, q3}};
  if (code == WK_CODE_DB) {
    wk_encode_code(WK_CODE_DB, k, &entry, hq_bytes(payload_bytes), hq_bytes(code_bits));
  } else {
    wk_encode(k, &entry, hq_bytes(payload_bytes), hq_bytes(code_bits));
  }
}

void wk_top_hq_rate_match(int code, int k, int rv, int e, const svOpenArrayHandle code_bits,
                          const svOpenArrayHandle bits) {
  if (code == WK_CODE_DB) {
    wk_rate_match_code(WK_CODE_DB, k, rv, e, hq_bytes(code_bits), hq_bytes(bits));
  } else {
    wk_rate_match(k, rv, e, hq_bytes(code_bits), hq_bytes(bits));
  }
}

void wk_top_hq_derate(int code, int k, int rv, int e, const svOpenArrayHandle burst,
                      const svOpenArrayHandle stored, int combine, const svOpenArrayHandle cb) {
  const int8_t *old = combine ? hq_llrs(stored) : NULL;
  if (code == WK_CODE_DB) {
    wk_derate_code(WK_CODE_DB, k, rv, e, hq_llrs(burst), old, hq_llrs(cb));
  } else {
    wk_derate(k, rv, e, hq_llrs(burst), old, hq_llrs(cb));
  }
}

int wk_top_hq_decode(int code, int k, int nwin, int p, int q0, int q1, int q2, int q3,
                     int max_iter, int early_term, const svOpenArrayHandle cb,
                     const svOpenArrayHandle payload_bytes, int *half_iters, int *crc_pass,
                     int *crc_rem, int *conflict) {
  wk_dec_cfg cfg;
  wk_dec_res res;
  int rc;
  memset(&cfg, 0, sizeof cfg);
  memset(&res, 0, sizeof res);
  cfg.k = k;
  cfg.nwin = nwin;
  cfg.entry.p = p;
  cfg.entry.q[0] = q0;
  cfg.entry.q[1] = q1;
  cfg.entry.q[2] = q2;
  cfg.entry.q[3] = q3;
  cfg.max_iter = max_iter;
  cfg.early_term = early_term;
  cfg.code = code == WK_CODE_DB ? WK_CODE_DB : WK_CODE_BINARY;
  rc = wk_decode(&cfg, hq_llrs(cb), hq_bytes(payload_bytes), &res);
  *half_iters = res.half_iters;
  *crc_pass = res.crc_pass;
  *crc_rem = (int)res.crc_rem;
  *conflict = res.conflict;
  return rc;
}

void wk_top_hq_record_build(int code, int pid, int ndi, int k, int seq,
                            const svOpenArrayHandle cb, const svOpenArrayHandle record) {
  if (code == WK_CODE_DB) {
    wk_record_build_code(WK_CODE_DB, pid, ndi, k, seq, hq_llrs(cb), hq_bytes(record));
  } else {
    wk_record_build(pid, ndi, k, seq, hq_llrs(cb), hq_bytes(record));
  }
}

int wk_top_hq_record_check(int code, const svOpenArrayHandle record, int pid, int ndi, int k,
                           int seq) {
  if (code == WK_CODE_DB) {
    return wk_record_check_code(WK_CODE_DB, hq_bytes(record), pid, ndi, k, seq);
  }
  return wk_record_check(hq_bytes(record), pid, ndi, k, seq);
}

int wk_top_hq_record_load(int code, int k, int rv, int e, const svOpenArrayHandle burst,
                          int combine, const svOpenArrayHandle record, int pid, int ndi, int seq,
                          const svOpenArrayHandle cb) {
  if (code == WK_CODE_DB) {
    return wk_record_load_code(WK_CODE_DB, k, rv, e, hq_llrs(burst), combine, hq_bytes(record),
                               pid, ndi, seq, hq_llrs(cb));
  }
  return wk_record_load(k, rv, e, hq_llrs(burst), combine, hq_bytes(record), pid, ndi, seq,
                        hq_llrs(cb));
}

/* Decode of one export job in its own mode, with its expected soft-output bytes. cb is the
 * buffer that the decoder reads (combined when the job combines), burst the raw burst bytes. */
int wk_top_se_expect(int code, int log_map, int k, int nwin, int p, int q0, int q1, int q2,
                     int q3, int max_iter, int early_term, int rv, int e,
                     const svOpenArrayHandle cb, const svOpenArrayHandle burst,
                     const svOpenArrayHandle payload_bytes, const svOpenArrayHandle soft_bytes,
                     int *half_iters, int *crc_pass, int *crc_rem, int *conflict) {
  static int8_t xcb[TOP_MAX_NCB];
  wk_dec_cfg cfg;
  wk_dec_res res;
  int rc;
  memset(&cfg, 0, sizeof cfg);
  memset(&res, 0, sizeof res);
  memset(xcb, 0, sizeof xcb);
  cfg.k = k;
  cfg.nwin = nwin;
  cfg.entry.p = p;
  cfg.entry.q[0] = q0;
  cfg.entry.q[1] = q1;
  cfg.entry.q[2] = q2;
  cfg.entry.q[3] = q3;
  cfg.max_iter = max_iter;
  cfg.early_term = early_term;
  cfg.code = code == WK_CODE_DB ? WK_CODE_DB : WK_CODE_BINARY;
  cfg.log_map = log_map != 0;
  rc = wk_decode_export(&cfg, hq_llrs(cb), hq_bytes(payload_bytes), &res, xcb);
  *half_iters = res.half_iters;
  *crc_pass = res.crc_pass;
  *crc_rem = (int)res.crc_rem;
  *conflict = res.conflict;
  if (rc < 0) return rc;
  wk_export_bytes(cfg.code, k, rv, e, xcb, hq_llrs(cb), hq_llrs(burst), hq_llrs(soft_bytes));
  return rc;
}

#ifdef __cplusplus
}
#endif
