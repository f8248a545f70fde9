/* Wakefield-FEC reference model: code, rate matching, decoders and channel */
#ifndef WK_MODEL_H
#define WK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define WK_K_MIN 256
#define WK_K_MAX 8192
#define WK_NCB(k) (3 * (k) + 12)
#define WK_TABLE_ENTRIES 128

typedef struct {
  int p;
  int q[4];
} wk_entry;

/* Interleaver table; wk_tbl_check returns 1 for an entry in range that is a bijection */
int wk_tbl_default(int index, wk_entry *entry);
int wk_tbl_check(int k, const wk_entry *entry, int *contention_free, int *min_spread);
int wk_pi(int k, const wk_entry *entry, int i);

/* CRC-24 over bits (one bit per byte, 0 or 1); returns the remainder */
uint32_t wk_crc24_bits(const uint8_t *bits, int nbits, uint32_t init);
/* CRC-32 of the HARQ record over bytes; start with crc = 0, pass the result to continue */
uint32_t wk_crc32(const uint8_t *bytes, int nbytes, uint32_t crc);

/* Encoder: (k-24)/8 payload bytes to Ncb code bits in circular-buffer order */
void wk_encode(int k, const wk_entry *entry, const uint8_t *payload, uint8_t *cbits);
/* Rate matching: e burst bits from the circular buffer, starting at rv */
void wk_rate_match(int k, int rv, int e, const uint8_t *cbits, uint8_t *bits);
/* Packed burst bytes of an encode job, most significant bit first */
void wk_pack_bits(int nbits, const uint8_t *bits, uint8_t *bytes);

/* BPSK over AWGN at es_n0_db; llr = sat127(round(scale * 2y/sigma^2)) */
void wk_awgn(uint64_t seed, double es_n0_db, double scale, int e, const uint8_t *bits,
             int8_t *llr, double *llr_float);

/* De-rate-matching of a burst into Ncb LLRs, optionally combined with a stored buffer */
void wk_derate(int k, int rv, int e, const int8_t *burst, const int8_t *stored, int8_t *cb);
/* Decoder input i of a stream read from the circular buffer: 0 Ls, 1 Lp1, 2 Lp2, 3 tail */
int wk_stream_llr(int k, const int8_t *cb, int stream, int i);

/* Fixed-point decoder */
typedef struct {
  int k;
  int nwin;          /* 8, or 2 for the reduced build */
  wk_entry entry;
  int max_iter;      /* 1 to 16 */
  int early_term;
  int code;          /* WK_CODE_BINARY or WK_CODE_DB */
  int log_map;       /* 0 max-log-MAP, 1 log-MAP correction (code definition, Log-MAP mode) */
} wk_dec_cfg;

typedef struct {
  int half_iters;
  int crc_pass;
  uint32_t crc_rem;
  int conflict;      /* entry not contention-free: serialized and flagged */
  int max_span;      /* largest candidate span seen by any modulo compare */
} wk_dec_res;

int wk_decode(const wk_dec_cfg *cfg, const int8_t *cb, uint8_t *payload, wk_dec_res *res);

/* Step-level access for the decoder-array testbenches. Half-iterations run in
   order from 0. Code 0 is the natural code, 1 the interleaved one. Tail betas
   are 10-bit values. wk_dec_stop_check returns 1 when the stop rule holds for h. */
enum { WK_IN_SYS = 0, WK_IN_PAR = 1, WK_IN_APR = 2, WK_IN_OTH = 3 };
enum { WK_OUT_EXT = 0, WK_OUT_DEC = 1 };
void *wk_dec_open(const wk_dec_cfg *cfg, const int8_t *cb);
void wk_dec_run_half(void *dec, int h);
int wk_dec_in(void *dec, int field, int t);
int wk_dec_out(void *dec, int field, int t);
int wk_dec_tail_beta(void *dec, int code, int state);
int wk_dec_stop_check(void *dec, int h, int *crc_pass, int *agree);
int wk_dec_limit(void *dec, int *conflict);
int wk_dec_max_span(void *dec);
void wk_dec_close(void *dec);

/* Floating-point log-MAP decoder, same iteration limit, no early stop */
int wk_decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                    uint8_t *payload);
/* De-rate-matching of unquantized burst LLRs for the floating-point decoder */
void wk_derate_float(int k, int rv, int e, const double *burst, double *cb);

/* Floating-point log-MAP split like the fixed-point decoder: nwin segments and
   sub-windows whose boundaries come from the previous iteration. A sub_window of
   0 runs each segment whole. A nonzero warm_up starts every beta recursion that
   many steps past its sub-window end from uniform metrics instead. */
typedef struct {
  int nwin;
  int sub_window;
  int warm_up;
} wk_float_win;
int wk_decode_float_win(int k, const wk_entry *entry, int max_iter, const wk_float_win *win,
                        const double *cb_llr, uint8_t *payload);

/* HARQ records: a 32-byte header, then Ncb LLR bytes in circular-buffer order */
#define WK_SB_HEADER 32
#define WK_SB_MAGIC 0x31425357u
#define WK_SB_OFFSET_MAGIC 0
#define WK_SB_OFFSET_PID 4
#define WK_SB_OFFSET_FLAGS 5
#define WK_SB_OFFSET_K 6
#define WK_SB_OFFSET_SEQ 8
#define WK_SB_OFFSET_CRC 28
#define WK_SB_BYTES(k) (WK_SB_HEADER + WK_NCB(k))
enum { WK_RECORD_OK = 0, WK_RECORD_HEADER = 1, WK_RECORD_CRC = 2 };

uint64_t wk_record_addr(uint64_t sb_base, uint32_t sb_stride, int pid);
/* Header with the CRC-32 field zero */
void wk_record_header(int pid, int ndi, int k, int seq, uint8_t *header);
uint32_t wk_record_crc(int k, const uint8_t *record);
/* The record that a failed decode writes back from its input buffer cb */
void wk_record_build(int pid, int ndi, int k, int seq, const int8_t *cb, uint8_t *record);
/* WK_RECORD_HEADER when MAGIC, PID, NDI, K or SEQ differ, WK_RECORD_CRC on a CRC-32 mismatch */
int wk_record_check(const uint8_t *record, int pid, int ndi, int k, int seq);
/* Input buffer of a decode job, combined with the record when COMBINE is set and it is
   accepted; returns 1 when the record was refused (SB_DISCARDED) */
int wk_record_load(int k, int rv, int e, const int8_t *burst, int combine, const uint8_t *record,
                   int pid, int ndi, int seq, int8_t *cb);

/* Double-binary tail-biting code (code definition, Double-binary tail-biting code).
   Functions that take a code accept WK_CODE_BINARY and WK_CODE_DB; with
   WK_CODE_BINARY they give exactly the binary functions above. */
enum { WK_CODE_BINARY = 0, WK_CODE_DB = 1 };
#define WK_NCB_DB(k) (3 * (k))
#define WK_NCB_CODE(code, k) ((code) == WK_CODE_DB ? WK_NCB_DB(k) : WK_NCB(k))
#define WK_DB_APR_CLIP 58
/* Symbol a-priori clip of log-MAP mode */
#define WK_DB_APR_CLIP_LOGMAP 55

/* Double-binary bank: default entry, check over N = k/2 couples (returns 1 for a bijection in
   range, which is always contention-free), couple interleaver and swap of encoder 2's input */
int wk_db_tbl_default(int index, wk_entry *entry);
int wk_db_tbl_check(int k, const wk_entry *entry, int *min_spread);
int wk_db_pi(int k, const wk_entry *entry, int j);
int wk_db_swap(int j);
/* Circulation state from N mod 7 (1 to 6) and S0; -1 for N mod 7 = 0 */
int wk_db_circulation(int n_mod7, int s0);
/* Encoder of either code: payload to WK_NCB_CODE(code, k) bits in circular-buffer order */
void wk_encode_code(int code, int k, const wk_entry *entry, const uint8_t *payload,
                    uint8_t *cbits);
void wk_rate_match_code(int code, int k, int rv, int e, const uint8_t *cbits, uint8_t *bits);
void wk_derate_code(int code, int k, int rv, int e, const int8_t *burst, const int8_t *stored,
                    int8_t *cb);
void wk_derate_float_code(int code, int k, int rv, int e, const double *burst, double *cb);
/* Decoder input position i of a stream (0 Ls, 1 Lp1, 2 Lp2) */
int wk_stream_llr_code(int code, int k, const int8_t *cb, int stream, int i);

/* The fixed-point decoder takes the code in wk_dec_cfg.code (zero is the binary code).
   Step-level access for a double-binary decoder: t = 2j + e addresses member e of step j
   in the half-iteration's own step order (e = 0 for A, Y, the value of 10 and the A
   decision; e = 1 for B, W, the value of 01 and the B decision), and the value of 11
   has fields of its own addressed by the step j. WK_IN_APR fields return the stored
   values as the decoder reads them, after the exchange of odd steps. */
enum { WK_IN_APR11 = 4 };
enum { WK_OUT_EXT11 = 2 };
/* Decoder side of the double-binary code (model decoder): WK_IN_OTH returns the decisions of
   the copy that the half-iteration reads, after the exchange of odd steps like WK_IN_APR.
   WK_OUT fields are the step's own values before the exchange that the write applies
   (e = 0 is the value of 10 and the decision of the step's A). wk_dec_tail_beta returns 0,
   and a decode whose N = K/2 is a multiple of 7 is refused (wk_dec_open gives NULL,
   wk_decode -1). The decoder is always contention-free, so conflict is 0. */

/* Soft-output export (code definition, Soft-output export). wk_dec_out with WK_OUT_XSYS and
   WK_OUT_XPAR gives the systematic and parity code extrinsics of step t of the half-iteration
   just run, in that half's own step order (double-binary t = 2j + e), for both decoders; the
   interleaved half's systematic values are never exported. */
enum { WK_OUT_XSYS = 3, WK_OUT_XPAR = 4 };
/* Whole decode with the export: xcb gets the Ncb code extrinsics X[p] in circular-buffer
   order, 0 at the binary tail. Same return value and res as wk_decode. */
int wk_decode_export(const wk_dec_cfg *cfg, const int8_t *cb, uint8_t *payload,
                     wk_dec_res *res, int8_t *xcb);
/* Soft-output bytes of a job from X, the decoder's input buffer cb and the raw burst bytes */
void wk_export_bytes(int code, int k, int rv, int e, const int8_t *xcb, const int8_t *cb,
                     const int8_t *burst, int8_t *out);

/* Floating-point symbol log-MAP decoder of the double-binary code, no early stop */
int wk_db_decode_float(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                       uint8_t *payload);

/* Floating-point log-MAP decoders of both codes with the export: x gets, for every
   circular-buffer position, the a-posteriori LLR of the last half-iteration of the decoder
   that owns the position less the LLR the decoder read there (0 at the binary tail) */
int wk_decode_float_export(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                           uint8_t *payload, double *x);
int wk_db_decode_float_export(int k, const wk_entry *entry, int max_iter, const double *cb_llr,
                              uint8_t *payload, double *x);

/* HARQ records of either code; the header carries the code in FLAGS bit 1. A record of the
   other code is refused with the header, also by a binary job (wk_record_check). */
void wk_record_header_code(int code, int pid, int ndi, int k, int seq, uint8_t *header);
uint32_t wk_record_crc_code(int code, int k, const uint8_t *record);
void wk_record_build_code(int code, int pid, int ndi, int k, int seq, const int8_t *cb,
                          uint8_t *record);
int wk_record_check_code(int code, const uint8_t *record, int pid, int ndi, int k, int seq);
int wk_record_load_code(int code, int k, int rv, int e, const int8_t *burst, int combine,
                        const uint8_t *record, int pid, int ndi, int seq, int8_t *cb);

#ifdef __cplusplus
}
#endif

#endif
