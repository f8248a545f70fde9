/* DPI-C layer of the reference model */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "wk_model.h"
#include "wk_model_int.h"

#ifdef __cplusplus
extern "C" {
#endif

static wk_entry make_entry(int p, int q0, int q1, int q2, int q3) {
  wk_entry entry;
  entry.p = p;
  entry.q[0] = q0;
  entry.q[1] = q1;
  entry.q[2] = q2;
  entry.q[3] = q3;
  return entry;
}

static uint8_t *bytes_of(const svOpenArrayHandle array) { return (uint8_t *)svGetArrayPtr(array); }

int wk_dpi_tbl_default(int index, int *p, int *q0, int *q1, int *q2, int *q3) {
  wk_entry entry = make_entry(0, 0, 0, 0, 0);
  int rc = wk_tbl_default(index, &entry);
  *p = entry.p;
  *q0 = entry.q[0];
  *q1 = entry.q[1];
  *q2 = entry.q[2];
  *q3 = entry.q[3];
  return rc;
}

int wk_dpi_tbl_check(int k, int p, int q0, int q1, int q2, int q3, int *contention_free,
                     int *min_spread) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  return wk_tbl_check(k, &entry, contention_free, min_spread);
}

int wk_dpi_pi(int k, int p, int q0, int q1, int q2, int q3, int i) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  return wk_pi(k, &entry, i);
}

void wk_dpi_encode(int k, int p, int q0, int q1, int q2, int q3, const svOpenArrayHandle payload,
                   const svOpenArrayHandle cbits) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  wk_encode(k, &entry, bytes_of(payload), bytes_of(cbits));
}

void wk_dpi_rate_match(int k, int rv, int e, const svOpenArrayHandle cbits,
                       const svOpenArrayHandle bits) {
  wk_rate_match(k, rv, e, bytes_of(cbits), bytes_of(bits));
}

void wk_dpi_pack_bits(int nbits, const svOpenArrayHandle bits, const svOpenArrayHandle bytes) {
  wk_pack_bits(nbits, bytes_of(bits), bytes_of(bytes));
}

void wk_dpi_awgn(uint64_t seed, double es_n0_db, double scale, int e,
                 const svOpenArrayHandle bits, const svOpenArrayHandle llr) {
  wk_awgn(seed, es_n0_db, scale, e, bytes_of(bits), (int8_t *)svGetArrayPtr(llr), NULL);
}

void wk_dpi_derate(int k, int rv, int e, const svOpenArrayHandle burst,
                   const svOpenArrayHandle stored, int combine, const svOpenArrayHandle cb) {
  wk_derate(k, rv, e, (const int8_t *)svGetArrayPtr(burst),
            combine ? (const int8_t *)svGetArrayPtr(stored) : NULL, (int8_t *)svGetArrayPtr(cb));
}

int wk_dpi_stream_llr(int k, const svOpenArrayHandle cb, int stream, int i) {
  return wk_stream_llr(k, (const int8_t *)svGetArrayPtr(cb), stream, i);
}

static wk_dec_cfg make_cfg(int k, int nwin, int p, int q0, int q1, int q2, int q3, int max_iter,
                           int early_term) {
  wk_dec_cfg cfg;
  memset(&cfg, 0, sizeof cfg);
  cfg.k = k;
  cfg.nwin = nwin;
  cfg.entry = make_entry(p, q0, q1, q2, q3);
  cfg.max_iter = max_iter;
  cfg.early_term = early_term;
  return cfg;
}

int wk_dpi_decode(int k, int nwin, int p, int q0, int q1, int q2, int q3, int max_iter,
                  int early_term, const svOpenArrayHandle cb, const svOpenArrayHandle payload,
                  int *half_iters, int *crc_pass, int *crc_rem, int *conflict) {
  wk_dec_cfg cfg = make_cfg(k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  wk_dec_res res;
  int rc = wk_decode(&cfg, (const int8_t *)svGetArrayPtr(cb), bytes_of(payload), &res);
  *half_iters = res.half_iters;
  *crc_pass = res.crc_pass;
  *crc_rem = (int)res.crc_rem;
  *conflict = res.conflict;
  return rc;
}

void *wk_dpi_dec_open(int k, int nwin, int p, int q0, int q1, int q2, int q3, int max_iter,
                      int early_term, const svOpenArrayHandle cb) {
  wk_dec_cfg cfg = make_cfg(k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  return wk_dec_open(&cfg, (const int8_t *)svGetArrayPtr(cb));
}

void wk_dpi_dec_run_half(void *dec, int h) { wk_dec_run_half(dec, h); }
int wk_dpi_dec_in(void *dec, int field, int t) { return wk_dec_in(dec, field, t); }
int wk_dpi_dec_out(void *dec, int field, int t) { return wk_dec_out(dec, field, t); }
int wk_dpi_dec_tail_beta(void *dec, int code, int state) { return wk_dec_tail_beta(dec, code, state); }

int wk_dpi_dec_stop_check(void *dec, int h, int *crc_pass, int *agree) {
  return wk_dec_stop_check(dec, h, crc_pass, agree);
}

int wk_dpi_dec_limit(void *dec, int *conflict) { return wk_dec_limit(dec, conflict); }
void wk_dpi_dec_close(void *dec) { wk_dec_close(dec); }

/* Decoder of either code (WK_CODE_BINARY or WK_CODE_DB): the binary functions above with
   the code as first argument. The double-binary step fields are addressed as wk_model.h
   states, and its decoder has no tail beta. */
int wk_dpi_decode_code(int code, int k, int nwin, int p, int q0, int q1, int q2, int q3,
                       int max_iter, int early_term, const svOpenArrayHandle cb,
                       const svOpenArrayHandle payload, int *half_iters, int *crc_pass,
                       int *crc_rem, int *conflict) {
  wk_dec_cfg cfg = make_cfg(k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  cfg.code = code;
  wk_dec_res res;
  int rc = wk_decode(&cfg, (const int8_t *)svGetArrayPtr(cb), bytes_of(payload), &res);
  *half_iters = res.half_iters;
  *crc_pass = res.crc_pass;
  *crc_rem = (int)res.crc_rem;
  *conflict = res.conflict;
  return rc;
}

void *wk_dpi_dec_open_code(int code, int k, int nwin, int p, int q0, int q1, int q2, int q3,
                           int max_iter, int early_term, const svOpenArrayHandle cb) {
  wk_dec_cfg cfg = make_cfg(k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  cfg.code = code;
  return wk_dec_open(&cfg, (const int8_t *)svGetArrayPtr(cb));
}

int wk_dpi_dec_max_span(void *dec) { return wk_dec_max_span(dec); }

/* Decoder of either code in either mode: the *_code functions with log_map after the code
   (0 max-log-MAP, 1 log-MAP). The step-level functions take a handle of either mode. */
int wk_dpi_decode_mode(int code, int log_map, int k, int nwin, int p, int q0, int q1, int q2,
                       int q3, int max_iter, int early_term, const svOpenArrayHandle cb,
                       const svOpenArrayHandle payload, int *half_iters, int *crc_pass,
                       int *crc_rem, int *conflict) {
  wk_dec_cfg cfg = make_cfg(k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  cfg.code = code;
  cfg.log_map = log_map;
  wk_dec_res res;
  int rc = wk_decode(&cfg, (const int8_t *)svGetArrayPtr(cb), bytes_of(payload), &res);
  *half_iters = res.half_iters;
  *crc_pass = res.crc_pass;
  *crc_rem = (int)res.crc_rem;
  *conflict = res.conflict;
  return rc;
}

void *wk_dpi_dec_open_mode(int code, int log_map, int k, int nwin, int p, int q0, int q1, int q2,
                           int q3, int max_iter, int early_term, const svOpenArrayHandle cb) {
  wk_dec_cfg cfg = make_cfg(k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  cfg.code = code;
  cfg.log_map = log_map;
  return wk_dec_open(&cfg, (const int8_t *)svGetArrayPtr(cb));
}

/* Soft-output export: wk_dpi_decode_mode with the code extrinsics X in circular-buffer order,
   and the soft-output bytes of a job from X, its input buffer and its raw burst */
int wk_dpi_decode_export(int code, int log_map, int k, int nwin, int p, int q0, int q1, int q2,
                         int q3, int max_iter, int early_term, const svOpenArrayHandle cb,
                         const svOpenArrayHandle payload, int *half_iters, int *crc_pass,
                         int *crc_rem, int *conflict, const svOpenArrayHandle xcb) {
  wk_dec_cfg cfg = make_cfg(k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  cfg.code = code;
  cfg.log_map = log_map;
  wk_dec_res res;
  int rc = wk_decode_export(&cfg, (const int8_t *)svGetArrayPtr(cb), bytes_of(payload), &res,
                            (int8_t *)svGetArrayPtr(xcb));
  *half_iters = res.half_iters;
  *crc_pass = res.crc_pass;
  *crc_rem = (int)res.crc_rem;
  *conflict = res.conflict;
  return rc;
}

void wk_dpi_export_bytes(int code, int k, int rv, int e, const svOpenArrayHandle xcb,
                         const svOpenArrayHandle cb, const svOpenArrayHandle burst,
                         const svOpenArrayHandle out) {
  wk_export_bytes(code, k, rv, e, (const int8_t *)svGetArrayPtr(xcb),
                  (const int8_t *)svGetArrayPtr(cb), (const int8_t *)svGetArrayPtr(burst),
                  (int8_t *)svGetArrayPtr(out));
}

uint32_t wk_dpi_crc32(const svOpenArrayHandle bytes, int nbytes, uint32_t crc) {
  return wk_crc32(bytes_of(bytes), nbytes, crc);
}

uint64_t wk_dpi_record_addr(uint64_t sb_base, uint32_t sb_stride, int pid) {
  return wk_record_addr(sb_base, sb_stride, pid);
}

void wk_dpi_record_build(int pid, int ndi, int k, int seq, const svOpenArrayHandle cb,
                         const svOpenArrayHandle record) {
  wk_record_build(pid, ndi, k, seq, (const int8_t *)svGetArrayPtr(cb), bytes_of(record));
}

int wk_dpi_record_check(const svOpenArrayHandle record, int pid, int ndi, int k, int seq) {
  return wk_record_check(bytes_of(record), pid, ndi, k, seq);
}

int wk_dpi_record_load(int k, int rv, int e, const svOpenArrayHandle burst, int combine,
                       const svOpenArrayHandle record, int pid, int ndi, int seq,
                       const svOpenArrayHandle cb) {
  return wk_record_load(k, rv, e, (const int8_t *)svGetArrayPtr(burst), combine, bytes_of(record),
                        pid, ndi, seq, (int8_t *)svGetArrayPtr(cb));
}

/* Double-binary code and the code-selected encode side. Code 0 is the binary code, 1 the
   double-binary code, as wk_pkg::code_e. */
int wk_dpi_db_tbl_default(int index, int *p, int *q0, int *q1, int *q2, int *q3) {
  wk_entry entry = make_entry(0, 0, 0, 0, 0);
  int rc = wk_db_tbl_default(index, &entry);
  *p = entry.p;
  *q0 = entry.q[0];
  *q1 = entry.q[1];
  *q2 = entry.q[2];
  *q3 = entry.q[3];
  return rc;
}

int wk_dpi_db_tbl_check(int k, int p, int q0, int q1, int q2, int q3, int *min_spread) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  return wk_db_tbl_check(k, &entry, min_spread);
}

int wk_dpi_db_pi(int k, int p, int q0, int q1, int q2, int q3, int j) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  return wk_db_pi(k, &entry, j);
}

int wk_dpi_db_swap(int j) { return wk_db_swap(j); }
int wk_dpi_db_circulation(int n_mod7, int s0) { return wk_db_circulation(n_mod7, s0); }

/* S0 and Sc of encoders 1 and 2; returns 1 when both end in their Sc */
int wk_dpi_db_encode_states(int k, int p, int q0, int q1, int q2, int q3,
                            const svOpenArrayHandle payload, int *s0_1, int *sc_1, int *s0_2,
                            int *sc_2) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  uint8_t *c = (uint8_t *)malloc(3 * (size_t)k);
  int s0[2], sc[2];
  wk_block_bits(k, bytes_of(payload), c);
  int ends = wk_db_encode_streams(k, &entry, c, c + k, c + 2 * k, s0, sc);
  free(c);
  *s0_1 = s0[0];
  *sc_1 = sc[0];
  *s0_2 = s0[1];
  *sc_2 = sc[1];
  return ends;
}

void wk_dpi_encode_code(int code, int k, int p, int q0, int q1, int q2, int q3,
                        const svOpenArrayHandle payload, const svOpenArrayHandle cbits) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  wk_encode_code(code, k, &entry, bytes_of(payload), bytes_of(cbits));
}

void wk_dpi_rate_match_code(int code, int k, int rv, int e, const svOpenArrayHandle cbits,
                            const svOpenArrayHandle bits) {
  wk_rate_match_code(code, k, rv, e, bytes_of(cbits), bytes_of(bits));
}

/* Encode and rate-match: the E burst bits of an encode job, one per byte */
void wk_dpi_encode_burst_code(int code, int k, int p, int q0, int q1, int q2, int q3, int rv,
                              int e, const svOpenArrayHandle payload,
                              const svOpenArrayHandle bits) {
  wk_entry entry = make_entry(p, q0, q1, q2, q3);
  uint8_t *cbits = (uint8_t *)malloc((size_t)WK_NCB_CODE(code, k));
  wk_encode_code(code, k, &entry, bytes_of(payload), cbits);
  wk_rate_match_code(code, k, rv, e, cbits, bytes_of(bits));
  free(cbits);
}

void wk_dpi_derate_code(int code, int k, int rv, int e, const svOpenArrayHandle burst,
                        const svOpenArrayHandle stored, int combine, const svOpenArrayHandle cb) {
  wk_derate_code(code, k, rv, e, (const int8_t *)svGetArrayPtr(burst),
                 combine ? (const int8_t *)svGetArrayPtr(stored) : NULL,
                 (int8_t *)svGetArrayPtr(cb));
}

int wk_dpi_stream_llr_code(int code, int k, const svOpenArrayHandle cb, int stream, int i) {
  return wk_stream_llr_code(code, k, (const int8_t *)svGetArrayPtr(cb), stream, i);
}

void wk_dpi_record_build_code(int code, int pid, int ndi, int k, int seq,
                              const svOpenArrayHandle cb, const svOpenArrayHandle record) {
  wk_record_build_code(code, pid, ndi, k, seq, (const int8_t *)svGetArrayPtr(cb),
                       bytes_of(record));
}

int wk_dpi_record_check_code(int code, const svOpenArrayHandle record, int pid, int ndi, int k,
                             int seq) {
  return wk_record_check_code(code, bytes_of(record), pid, ndi, k, seq);
}

int wk_dpi_record_load_code(int code, int k, int rv, int e, const svOpenArrayHandle burst,
                            int combine, const svOpenArrayHandle record, int pid, int ndi,
                            int seq, const svOpenArrayHandle cb) {
  return wk_record_load_code(code, k, rv, e, (const int8_t *)svGetArrayPtr(burst), combine,
                             bytes_of(record), pid, ndi, seq, (int8_t *)svGetArrayPtr(cb));
}

#ifdef __cplusplus
}
#endif
