/* Decoder calls of the reference model that take the code of a job */
#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "wk_model.h"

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

static wk_dec_cfg make_cfg(int code, int k, int nwin, int p, int q0, int q1, int q2, int q3,
                           int max_iter, int early_term) {
  wk_dec_cfg cfg;
  memset(&cfg, 0, sizeof cfg);
  cfg.k = k;
  cfg.nwin = nwin;
  cfg.entry = make_entry(p, q0, q1, q2, q3);
  cfg.max_iter = max_iter;
  cfg.early_term = early_term;
  cfg.code = code;
  return cfg;
}

/* Whole decode and step-level decoder of either code */
int wk_deccore_decode(int code, int k, int nwin, int p, int q0, int q1, int q2, int q3,
                      int max_iter, int early_term, const svOpenArrayHandle cb,
                      const svOpenArrayHandle payload, int *half_iters, int *crc_pass,
                      int *crc_rem, int *conflict) {
  wk_dec_cfg cfg = make_cfg(code, k, nwin, p, q0, q1, q2, q3, max_iter, early_term);
  wk_dec_res res;
  int rc = wk_decode(&cfg, (const int8_t *)svGetArrayPtr(cb), (uint8_t *)svGetArrayPtr(payload),
                     &res);
  *half_iters = res.half_iters;
  *crc_pass = res.crc_pass;
  *crc_rem = (int)res.crc_rem;
  *conflict = res.conflict;
  return rc;
}

void *wk_deccore_dec_open(int code, int k, int nwin, int p, int q0, int q1, int q2, int q3,
                          int max_iter, const svOpenArrayHandle cb) {
  wk_dec_cfg cfg = make_cfg(code, k, nwin, p, q0, q1, q2, q3, max_iter, 0);
  return wk_dec_open(&cfg, (const int8_t *)svGetArrayPtr(cb));
}

#ifdef __cplusplus
}
#endif
