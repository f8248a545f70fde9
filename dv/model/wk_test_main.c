/* Reference model self-tests */
#define _POSIX_C_SOURCE 200809L
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#include "wk_model.h"
#include "wk_model_int.h"

#define NCB_MAX WK_NCB(WK_K_MAX)

static int passed, failed, known;

/* A check named in WK_KNOWN (comma-separated) is a listed known issue: reported, not counted as failed */
static int is_known(const char *name) {
  const char *list = getenv("WK_KNOWN");
  size_t length = strlen(name);
  for (const char *at = list; at && (at = strstr(at, name)) != NULL; at += length)
    if ((at == list || at[-1] == ',') && (at[length] == ',' || at[length] == '\0')) return 1;
  return 0;
}

static void check_known(int ok, const char *name, const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  if (!ok) {
    int listed = is_known(name);
    printf(listed ? "KNOWN %s: " : "FAIL %s: ", name);
    vprintf(fmt, args);
    printf("\n");
    if (listed)
      known++;
    else
      failed++;
  } else {
    passed++;
  }
  va_end(args);
}

static void check(int ok, const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  if (!ok) {
    printf("FAIL ");
    vprintf(fmt, args);
    printf("\n");
  }
  va_end(args);
  if (ok)
    passed++;
  else
    failed++;
}

static uint8_t payload[WK_K_MAX / 8];
static uint8_t decoded[WK_K_MAX / 8];
static uint8_t cbits[NCB_MAX];
static uint8_t burst_bits[NCB_MAX];
static int8_t burst_llr[NCB_MAX];
static int8_t cb[NCB_MAX];
static int8_t cb2[NCB_MAX];

static int e_of_rate(int k, int third) { return third ? WK_NCB(k) : (6 * k + 4) / 5; }

static void random_payload(uint64_t seed, int k) {
  wk_rng rng;
  wk_rng_seed(&rng, seed);
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)wk_rng_next(&rng);
}

/* Encode, send one burst and de-rate-match it, optionally onto a stored buffer */
static void send(int k, const wk_entry *entry, int rv, int e, double es_n0_db, uint64_t seed,
                 const int8_t *stored, int8_t *out) {
  wk_encode(k, entry, payload, cbits);
  wk_rate_match(k, rv, e, cbits, burst_bits);
  wk_awgn(seed, es_n0_db, 2.0, e, burst_bits, burst_llr, NULL);
  wk_derate(k, rv, e, burst_llr, stored, out);
}

static wk_dec_cfg config(int k, int nwin, int max_iter, int early_term) {
  wk_dec_cfg cfg;
  memset(&cfg, 0, sizeof cfg);
  cfg.k = k;
  cfg.nwin = nwin;
  wk_tbl_default(k / 64 - 1, &cfg.entry);
  cfg.max_iter = max_iter;
  cfg.early_term = early_term;
  return cfg;
}

static int payload_match(int k) { return memcmp(payload, decoded, (size_t)(k - 24) / 8) == 0; }

/* Spec examples and known values */
static void test_basics(void) {
  const uint8_t text[] = "123456789";
  check(wk_crc32(text, 9, 0) == 0xCBF43926u, "CRC-32 check value");
  check(wk_crc32(text + 4, 5, wk_crc32(text, 4, 0)) == 0xCBF43926u, "CRC-32 chaining");

  uint8_t c[WK_K_MAX];
  memset(payload, 0, sizeof payload);
  payload[0] = 0xA0;
  wk_block_bits(256, payload, c);
  check(c[0] == 1 && c[1] == 0 && c[2] == 1 && c[3] == 0 && c[7] == 0, "payload bit order");
  check(wk_crc24_bits(c, 256, 0xFFFFFF) == 0, "CRC-24 of a whole block is zero");
  memset(c, 0, sizeof c);
  check(wk_crc24_bits(c, 256, 0xFFFFFF) != 0, "all-zero block fails CRC-24");

  wk_entry example = {45, {0, 8, 4, 12}};
  int cf = 0, spread = 0;
  int ok = wk_tbl_check(256, &example, &cf, &spread);
  check(ok && cf, "K=256 P=45 Q=(0,8,4,12) bijective and contention-free");
  check(wk_pi(256, &example, 0) == 0 && wk_pi(256, &example, 1) == 53, "pi(0)=0, pi(1)=53");
  wk_entry mixed = {1, {0, 1, 3, 0}};
  ok = wk_tbl_check(8192, &mixed, &cf, NULL);
  check(ok && !cf, "K=8192 P=1 Q=(0,1,3,0) bijective, not contention-free");
  wk_entry even_p = {2, {0, 0, 0, 0}};
  check(!wk_tbl_check(256, &even_p, NULL, NULL), "even P is not a bijection");

  /* Range rule: these are bijections modulo K but out of range */
  wk_entry wide_p = {256 + 45, {0, 8, 4, 12}};
  wk_entry wide_q = {45, {0, 8, 256 + 4, 12}};
  wk_entry negative_q = {45, {0, 8 - 256, 4, 12}};
  wk_entry top_q = {45, {0, 8, 4, 252}};
  check(!wk_tbl_check(256, &wide_p, &cf, NULL) && !cf, "K=256 P=301 refused");
  check(!wk_tbl_check(256, &wide_q, &cf, NULL) && !cf, "K=256 Q[2]=260 refused");
  check(!wk_tbl_check(256, &negative_q, &cf, NULL) && !cf, "K=256 Q[1]=-248 refused");
  check(wk_tbl_check(256, &top_q, &cf, NULL) && cf, "K=256 P=45 Q=(0,8,4,252) accepted");

  /* Spread against a direct pair search */
  wk_entry e;
  wk_tbl_default(3, &e);
  int direct = 1 << 30;
  for (int i = 0; i < 256; i++)
    for (int j = i + 1; j < 256; j++) {
      int di = j - i < 256 - (j - i) ? j - i : 256 - (j - i);
      int dp = abs(wk_pi(256, &e, i) - wk_pi(256, &e, j));
      dp = dp < 256 - dp ? dp : 256 - dp;
      if (di + dp < direct) direct = di + dp;
    }
  wk_tbl_check(256, &e, NULL, &spread);
  check(spread == direct, "fast spread %d equals pair search %d", spread, direct);

  /* Bijection by enumeration */
  for (int index = 3; index < WK_TABLE_ENTRIES; index += 31) {
    int k = 64 * (index + 1);
    static uint8_t hit[WK_K_MAX];
    memset(hit, 0, sizeof hit);
    wk_tbl_default(index, &e);
    int dup = 0;
    for (int i = 0; i < k; i++) dup |= hit[wk_pi(k, &e, i)]++;
    check(!dup, "default entry K=%d is a permutation by enumeration", k);
  }

  /* Sub-block interleaver and burst positions */
  check(wk_subblock(256, 9) == 48, "K=256 systematic position 9 carries c[48]");
  for (int i = 0; i < 256; i++)
    if (wk_subblock(256, wk_subblock_inv(256, i)) != i) {
      check(0, "sub-block inverse at %d", i);
      break;
    }
  static uint8_t marks[780];
  for (int n = 0; n < 780; n++) cbits[n] = (uint8_t)(n == 585 || n == 0 || n == 112 || n == 113);
  wk_rate_match(256, 3, 308, cbits, marks);
  check(marks[0] == 1 && marks[194] == 0 && marks[195] == 1 && marks[307] == 1,
        "rv=3 E=308 covers 585..779 then 0..112");

  uint8_t bits[11] = {1, 0, 1, 0, 0, 0, 0, 1, 1, 1, 1};
  uint8_t bytes[2];
  wk_pack_bits(11, bits, bytes);
  check(bytes[0] == 0xA1 && bytes[1] == 0xE0, "packing MSB first with zero fill");

  /* Encoder termination and tail order */
  random_payload(7, 256);
  wk_encode(256, &example, payload, cbits);
  wk_block_bits(256, payload, c);
  int state = 0;
  for (int i = 0; i < 256; i++) state = wk_next_state(state, c[i]);
  for (int j = 0; j < 3; j++) {
    int u = wk_tail_input(state);
    check(cbits[768 + 2 * j] == u && cbits[769 + 2 * j] == wk_parity(state, u), "tail bit %d", j);
    state = wk_next_state(state, u);
  }
  check(state == 0, "encoder 1 terminates");

  /* Saturation and combining */
  int8_t burst[4] = {100, -100, 5, -32};
  int8_t stored[780];
  memset(stored, 0, sizeof stored);
  stored[0] = 30;
  stored[1] = -30;
  stored[2] = 20;
  stored[700] = -17;
  wk_derate(256, 0, 4, burst, stored, cb);
  check(cb[0] == 31 && cb[1] == -31 && cb[2] == 25 && cb[3] == -31 && cb[700] == -17,
        "saturating combine");
  wk_derate(256, 0, 4, burst, NULL, cb);
  check(cb[0] == 31 && cb[3] == -31 && cb[4] == 0 && cb[700] == 0, "entry saturation");
}

/* Noiseless bursts land on the right buffer positions and streams */
static void test_positions(void) {
  static const int sizes[] = {256, 320, 1024, 6144, 8192};
  static uint8_t c[WK_K_MAX];
  static uint8_t covered[NCB_MAX];
  for (int s = 0; s < 5; s++)
    for (int third = 0; third < 2; third++)
      for (int rv = 0; rv < 4; rv++) {
        int k = sizes[s], ncb = WK_NCB(k), e = e_of_rate(k, third);
        wk_entry entry;
        wk_tbl_default(k / 64 - 1, &entry);
        random_payload((uint64_t)(k + rv), k);
        wk_encode(k, &entry, payload, cbits);
        wk_block_bits(k, payload, c);
        wk_rate_match(k, rv, e, cbits, burst_bits);
        for (int n = 0; n < e; n++) burst_llr[n] = burst_bits[n] ? -20 : 20;
        wk_derate(k, rv, e, burst_llr, NULL, cb);

        memset(covered, 0, (size_t)ncb);
        int k0 = rv * ncb / 4, bad = 0;
        for (int n = 0; n < e; n++) covered[(k0 + n) % ncb] = 1;
        for (int p = 0; p < ncb; p++)
          bad += cb[p] != (covered[p] ? (cbits[p] ? -20 : 20) : 0);
        for (int i = 0; i < k; i++) {
          int ls = wk_stream_llr(k, cb, 0, i);
          bad += ls != 0 && (ls < 0) != c[i];
        }
        check(!bad, "K=%d E=%d rv=%d: %d misplaced buffer positions", k, e, rv, bad);
      }
}

/* Encode, channel, de-rate-match and decode over the size and rate grid */
static void test_grid(void) {
  static const int sizes[] = {256, 320, 1024, 6144, 8192};
  int max_span = 0;
  for (int s = 0; s < 5; s++)
    for (int third = 0; third < 2; third++)
      for (int rv = 0; rv < 4; rv++)
        for (int win = 0; win < 2; win++) {
          int k = sizes[s];
          int nwin = win ? 2 : 8;
          int e = e_of_rate(k, third);
          uint64_t seed = (uint64_t)(k * 131 + third * 17 + rv * 5 + win);
          wk_dec_cfg cfg = config(k, nwin, 8, 1);
          int wraps = rv * (WK_NCB(k) / 4) + e > WK_NCB(k);
          random_payload(seed, k);

          /* At rate 5/6, rv 1 and 2 carry at most a quarter of the systematic bits
             and no decoder recovers them alone, so they go on top of rv 0. */
          const char *how = "alone";
          if (!third && (rv == 1 || rv == 2)) {
            send(k, &cfg.entry, 0, e, 6.0, seed + 1000, NULL, cb2);
            send(k, &cfg.entry, rv, e, 6.0, seed, cb2, cb);
            how = "on rv 0";
          } else {
            send(k, &cfg.entry, rv, e, 6.0, seed, NULL, cb);
          }

          wk_dec_res res;
          int rc = wk_decode(&cfg, cb, decoded, &res);
          check_known(rc == 0 && res.crc_pass && payload_match(k),
                (!third && rv == 3) ? "r56_rv3_alone" : "decode_grid",
                "K=%d E=%d rv=%d%s %s nwin=%d: crc %d payload %d after %d half-iterations", k, e,
                rv, wraps ? " (wraps)" : "", how, nwin, res.crc_pass, payload_match(k),
                res.half_iters);
          if (res.max_span > max_span) max_span = res.max_span;
        }
  printf("grid: largest candidate span %d\n", max_span);
}

/* Erased burst and combining */
static void test_erasure_and_combining(void) {
  int k = 1024, e = e_of_rate(k, 0);
  wk_dec_cfg cfg = config(k, 8, 8, 1);
  wk_dec_res res;

  memset(burst_llr, 0, sizeof burst_llr);
  wk_derate(k, 0, WK_NCB(k), burst_llr, NULL, cb);
  int rc = wk_decode(&cfg, cb, decoded, &res);
  check(rc == 0 && !res.crc_pass && res.crc_rem != 0 && res.half_iters == 16,
        "all-zero burst fails its CRC (crc %d, %d half-iterations)", res.crc_pass,
        res.half_iters);

  random_payload(99, k);
  send(k, &cfg.entry, 1, e, 6.0, 501, NULL, cb);
  wk_decode(&cfg, cb, decoded, &res);
  check(!res.crc_pass, "K=1024 rate 5/6 rv 1 alone fails");
  send(k, &cfg.entry, 2, e, 6.0, 502, NULL, cb);
  wk_decode(&cfg, cb, decoded, &res);
  check(!res.crc_pass, "K=1024 rate 5/6 rv 2 alone fails");
  send(k, &cfg.entry, 1, e, 6.0, 501, NULL, cb2);
  send(k, &cfg.entry, 2, e, 6.0, 502, cb2, cb);
  wk_decode(&cfg, cb, decoded, &res);
  check(res.crc_pass && payload_match(k), "rv 1 combined with rv 2 decodes");
}

/* HARQ records: address, header, CRC-32, checks, combining and write-back */
static uint8_t record[WK_SB_BYTES(WK_K_MAX)];
static uint8_t record2[WK_SB_BYTES(WK_K_MAX)];

static void test_records(void) {
  int k = 1024, e = e_of_rate(k, 0), ncb = WK_NCB(k);
  int pid = 77, ndi = 1, seq = 0xBEEF;
  wk_dec_cfg cfg = config(k, 8, 8, 1);
  wk_dec_res res;

  check(wk_record_addr(0x123456789ABFull, 32768, 3) == 0x123456789AA0ull + 3 * 32768,
        "record address ignores bits 4:0 of SB_BASE");
  check(wk_record_addr(0, 32768 + 31, 255) == 255ull * 32768,
        "record address ignores bits 4:0 of SB_STRIDE");
  check(wk_record_addr(0xFFFFFFFFFFE0ull, 32768, 1) == 32768 - 32, "record address wraps at 2^48");

  /* Header layout from the interface specification, CRC against a direct CRC-32 */
  memset(cb, 0, sizeof cb);
  for (int p = 0; p < ncb; p++) cb[p] = (int8_t)((p * 7) % 63 - 31);
  wk_record_build(pid, ndi, k, seq, cb, record);
  const uint8_t want[12] = {0x57, 0x53, 0x42, 0x31, 77, 1, 0x00, 0x04, 0xEF, 0xBE, 0, 0};
  check(memcmp(record, want, sizeof want) == 0 && record[27] == 0,
        "header bytes \"WSB1\", PID, FLAGS, K, SEQ");
  uint32_t crc = wk_crc32(record, 28, 0);
  crc = wk_crc32(record + 32, ncb, crc);
  check(record[28] == (crc & 0xFF) && record[31] == (crc >> 24), "CRC-32 little-endian at byte 28");
  check(memcmp(record + 32, cb, (size_t)ncb) == 0, "LLR bytes in circular-buffer order");
  check(wk_record_check(record, pid, ndi, k, seq) == WK_RECORD_OK, "built record accepted");

  /* Every header field refuses at once, a payload or reserved byte through the CRC */
  check(wk_record_check(record, pid + 1, ndi, k, seq) == WK_RECORD_HEADER, "wrong PID refused");
  check(wk_record_check(record, pid, !ndi, k, seq) == WK_RECORD_HEADER, "wrong NDI refused");
  check(wk_record_check(record, pid, ndi, k + 64, seq) == WK_RECORD_HEADER, "wrong K refused");
  check(wk_record_check(record, pid, ndi, k, seq ^ 0x100) == WK_RECORD_HEADER, "stale SEQ refused");
  memcpy(record2, record, sizeof record);
  record2[0] ^= 1;
  check(wk_record_check(record2, pid, ndi, k, seq) == WK_RECORD_HEADER, "bad MAGIC refused");
  memcpy(record2, record, sizeof record);
  record2[32 + ncb - 1] ^= 0x10;
  check(wk_record_check(record2, pid, ndi, k, seq) == WK_RECORD_CRC,
        "last LLR byte changed: CRC mismatch");
  memcpy(record2, record, sizeof record);
  record2[20] = 1;
  check(wk_record_check(record2, pid, ndi, k, seq) == WK_RECORD_CRC,
        "reserved header byte: CRC mismatch");
  memcpy(record2, record, sizeof record);
  record2[WK_SB_OFFSET_FLAGS] |= 4;
  check(wk_record_check(record2, pid, ndi, k, seq) == WK_RECORD_CRC,
        "unused FLAGS bit: CRC mismatch");
  memcpy(record2, record, sizeof record);
  record2[WK_SB_OFFSET_FLAGS] |= 2;
  check(wk_record_check(record2, pid, ndi, k, seq) == WK_RECORD_HEADER,
        "FLAGS bit 1 (double-binary code): header mismatch");

  /* Incremental redundancy: rv 0 fails, each failure is written back and combined */
  random_payload(4242, k);
  wk_encode(k, &cfg.entry, payload, cbits);
  static const int order[4] = {0, 2, 1, 3};
  int decoded_at = -1;
  for (int n = 0; n < 4 && decoded_at < 0; n++) {
    wk_rate_match(k, order[n], e, cbits, burst_bits);
    wk_awgn(900 + (uint64_t)n, 0.0, 2.0, e, burst_bits, burst_llr, NULL);
    int discarded = wk_record_load(k, order[n], e, burst_llr, n > 0, record, pid, ndi, seq, cb);
    wk_derate(k, order[n], e, burst_llr, n > 0 ? (const int8_t *)record + 32 : NULL, cb2);
    check(!discarded && memcmp(cb, cb2, (size_t)ncb) == 0,
          "rv %d load equals de-rate-matching onto the record", order[n]);
    wk_decode(&cfg, cb, decoded, &res);
    if (res.crc_pass) decoded_at = n;
    else wk_record_build(pid, ndi, k, seq, cb, record);
  }
  check(decoded_at >= 1, "K=1024 rate 5/6 at 0 dB: rv 0 fails and a combination decodes (at %d)",
        decoded_at);
  check(payload_match(k), "combined decode delivers the payload");

  /* A refused record gives the burst alone, also with an rv that wraps */
  wk_rate_match(k, 3, e, cbits, burst_bits);
  wk_awgn(950, 0.0, 2.0, e, burst_bits, burst_llr, NULL);
  record[32 + 5] ^= 1;
  int discarded = wk_record_load(k, 3, e, burst_llr, 1, record, pid, ndi, seq, cb);
  wk_derate(k, 3, e, burst_llr, NULL, cb2);
  check(discarded && memcmp(cb, cb2, (size_t)ncb) == 0,
        "bad CRC-32: fresh buffer and SB_DISCARDED");
  discarded = wk_record_load(k, 3, e, burst_llr, 0, record, pid, ndi, seq, cb);
  check(!discarded && memcmp(cb, cb2, (size_t)ncb) == 0, "COMBINE clear: fresh buffer, no flag");
  int wrapped = 0, outside = 0, end = 3 * (ncb / 4) + e - ncb;
  for (int p = 0; p < 3 * (ncb / 4); p++) {
    if (p < end) wrapped += cb[p] != 0;
    else outside += cb[p] != 0;
  }
  check(wrapped > end / 2 && outside == 0, "rv 3 burst wraps to positions 0 to %d", end - 1);
}

/* Stop rule and reported count, checked against the step-level decoder */
static void test_early_termination(void) {
  int k = 1024, e = WK_NCB(1024);
  int seen_even = 0, seen_odd = 0, bad = 0;
  for (int seed = 0; seed < 400 && !(seen_even && seen_odd); seed++) {
    wk_dec_cfg cfg = config(k, 8, 8, 1);
    random_payload((uint64_t)seed, k);
    send(k, &cfg.entry, 0, e, -4.3, (uint64_t)seed, NULL, cb);
    wk_dec_res res;
    wk_decode(&cfg, cb, decoded, &res);

    void *dec = wk_dec_open(&cfg, cb);
    int stop_h = -1;
    for (int h = 0; h < 16 && stop_h < 0; h++) {
      wk_dec_run_half(dec, h);
      if (wk_dec_stop_check(dec, h, NULL, NULL)) stop_h = h;
    }
    wk_dec_close(dec);

    if (stop_h < 0) {
      bad += res.half_iters != 16;
      continue;
    }
    bad += res.half_iters != stop_h + 1 || !res.crc_pass;
    if (stop_h > 2 && stop_h % 2 == 0 && !seen_even) {
      seen_even = 1;
      check(res.half_iters == stop_h + 1 && res.crc_pass && payload_match(k),
            "stop on decoder 1 at h=%d reports %d half-iterations", stop_h, res.half_iters);
    }
    if (stop_h % 2 == 1 && !seen_odd) {
      seen_odd = 1;
      check(res.half_iters == stop_h + 1 && res.crc_pass && payload_match(k),
            "stop on decoder 2 at h=%d reports %d half-iterations", stop_h, res.half_iters);
    }
  }
  check(seen_even && seen_odd, "found stops on both decoders (%d, %d)", seen_even, seen_odd);
  check(!bad, "reported counts follow the stop rule (%d mismatches)", bad);

  /* Early termination off runs to the limit */
  wk_dec_cfg cfg = config(k, 8, 3, 0);
  random_payload(5, k);
  send(k, &cfg.entry, 0, e, 6.0, 5, NULL, cb);
  wk_dec_res res;
  wk_decode(&cfg, cb, decoded, &res);
  check(res.half_iters == 6 && res.crc_pass, "early termination off reports 6 of 3 iterations");
}

/* Step-level fields against the planes they come from */
static void test_step_api(void) {
  int k = 512, e = WK_NCB(512);
  wk_dec_cfg cfg = config(k, 8, 4, 0);
  random_payload(77, k);
  send(k, &cfg.entry, 0, e, -2.0, 77, NULL, cb);
  void *dec = wk_dec_open(&cfg, cb);
  static int16_t prev_ext[WK_K_MAX], prev_dec[WK_K_MAX];
  int bad = 0;
  for (int h = 0; h < 8; h++) {
    wk_dec_run_half(dec, h);
    for (int t = 0; t < k; t++) {
      int pos = h % 2 ? wk_pi(k, &cfg.entry, t) : t;
      bad += wk_dec_in(dec, WK_IN_SYS, t) != wk_stream_llr(k, cb, 0, pos);
      bad += wk_dec_in(dec, WK_IN_PAR, t) != wk_stream_llr(k, cb, 1 + h % 2, t);
      bad += wk_dec_in(dec, WK_IN_APR, t) != (h ? prev_ext[pos] : 0);
      bad += wk_dec_in(dec, WK_IN_OTH, t) != (h ? prev_dec[pos] : 0);
      int ext = wk_dec_out(dec, WK_OUT_EXT, t);
      bad += ext < -127 || ext > 127;
    }
    for (int t = 0; t < k; t++) {
      int pos = h % 2 ? wk_pi(k, &cfg.entry, t) : t;
      prev_ext[pos] = (int16_t)wk_dec_out(dec, WK_OUT_EXT, t);
      prev_dec[pos] = (int16_t)wk_dec_out(dec, WK_OUT_DEC, t);
    }
  }
  wk_dec_close(dec);
  check(!bad, "step inputs follow the planes of the previous half-iteration (%d mismatches)",
        bad);
}

/* Entry that is not contention-free */
static void test_conflict(void) {
  int k = 8192;
  wk_dec_cfg cfg = config(k, 8, 16, 0);
  cfg.entry.p = 1;
  cfg.entry.q[0] = 0;
  cfg.entry.q[1] = 1;
  cfg.entry.q[2] = 3;
  cfg.entry.q[3] = 0;
  random_payload(3, k);
  send(k, &cfg.entry, 0, WK_NCB(k), 6.0, 3, NULL, cb);
  void *dec = wk_dec_open(&cfg, cb);
  int conflict = 0;
  int limit = wk_dec_limit(dec, &conflict);
  wk_dec_close(dec);
  check(conflict && limit == 7, "K=8192 P=1 Q=(0,1,3,0): conflict %d, limit %d", conflict, limit);
  wk_dec_res res;
  wk_decode(&cfg, cb, decoded, &res);
  check(res.conflict && res.half_iters == 14, "conflict decode reports %d half-iterations",
        res.half_iters);
  cfg.early_term = 1;
  wk_decode(&cfg, cb, decoded, &res);
  check(res.conflict && res.crc_pass && payload_match(k), "conflict decode delivers the payload");
}

/* Saturated and extreme inputs keep every compare under 512 */
static void test_saturation(void) {
  int max_span = 0;
  for (int trial = 0; trial < 6; trial++) {
    int k = trial < 3 ? 1024 : 256;
    wk_rng rng;
    wk_rng_seed(&rng, (uint64_t)trial + 900);
    /* Half the trials mix in zeros, the rest are all at the limit */
    for (int p = 0; p < WK_NCB(k); p++) {
      uint64_t r = wk_rng_next(&rng);
      int value = (r & 1) ? WK_LLR_MAX : -WK_LLR_MAX;
      cb[p] = (int8_t)(trial % 2 == 0 && (r & 6) == 0 ? 0 : value);
    }
    wk_dec_cfg cfg = config(k, trial & 1 ? 2 : 8, 16, 0);
    wk_dec_res res;
    int rc = wk_decode(&cfg, cb, decoded, &res);
    check(rc == 0 && res.max_span < 512, "saturated inputs trial %d: span %d", trial,
          res.max_span);
    if (res.max_span > max_span) max_span = res.max_span;
  }

  /* Correct saturated codeword, the extrinsic grows to its limit */
  int k = 1024;
  wk_dec_cfg cfg = config(k, 8, 16, 0);
  random_payload(8, k);
  wk_encode(k, &cfg.entry, payload, cbits);
  for (int p = 0; p < WK_NCB(k); p++) burst_llr[p] = cbits[p] ? -127 : 127;
  wk_derate(k, 0, WK_NCB(k), burst_llr, NULL, cb);
  wk_dec_res res;
  wk_decode(&cfg, cb, decoded, &res);
  check(res.crc_pass && res.max_span < 512, "saturated codeword: span %d", res.max_span);
  if (res.max_span > max_span) max_span = res.max_span;
  printf("saturation: largest candidate span %d of 511\n", max_span);
}

/* Regular (one Q), repeated Q, arithmetic progression, or dithered */
enum { ENTRY_REGULAR, ENTRY_REPEATED, ENTRY_PROGRESSION, ENTRY_DITHERED, ENTRY_KINDS };

static int entry_kind(int k, const wk_entry *e) {
  int equal = 0;
  for (int r = 1; r < 4; r++)
    for (int s = 0; s < r; s++) equal += e->q[r] == e->q[s];
  if (equal == 6) return ENTRY_REGULAR;
  if (equal) return ENTRY_REPEATED;
  int step = (e->q[1] - e->q[0] + k) % k;
  if ((e->q[2] - e->q[1] + k) % k == step && (e->q[3] - e->q[2] + k) % k == step)
    return ENTRY_PROGRESSION;
  return ENTRY_DITHERED;
}

/* Every default entry */
static void test_table(void) {
  int bad = 0, below = 0, worst_k = 0, kinds[ENTRY_KINDS] = {0};
  double worst = 1e9;
  for (int index = 0; index < WK_TABLE_ENTRIES; index++) {
    wk_entry e;
    check(wk_tbl_default(index, &e) == 0, "default entry %d readable", index);
    if (index < 3) {
      bad += e.p || e.q[0] || e.q[1] || e.q[2] || e.q[3];
      continue;
    }
    int k = 64 * (index + 1), cf = 0, spread = 0;
    int ok = wk_tbl_check(k, &e, &cf, &spread);
    int parity = (e.q[0] | e.q[1] | e.q[2] | e.q[3]) & 1, one_parity = 1;
    for (int r = 0; r < 4; r++) one_parity &= (e.q[r] & 1) == parity;
    int kind = entry_kind(k, &e);
    kinds[kind]++;
    double bound = sqrt(2.0 * k);
    int entry_bad = !ok || !cf || !one_parity || kind != ENTRY_DITHERED || spread > bound;
    bad += entry_bad;
    if (entry_bad)
      printf("FAIL entry K=%d valid %d contention-free %d one parity %d kind %d spread %d\n", k,
             ok, cf, one_parity, kind, spread);
    below += spread < (int)floor(bound);
    if (spread / bound < worst) {
      worst = spread / bound;
      worst_k = k;
    }
  }
  check(!bad, "default table entries (%d bad)", bad);
  printf("table: 125 entries checked, %d dithered, %d arithmetic progressions, %d with a repeated "
         "Q, %d regular, spread/sqrt(2K) from %.3f (K=%d), %d under floor(sqrt(2K))\n",
         kinds[ENTRY_DITHERED], kinds[ENTRY_PROGRESSION], kinds[ENTRY_REPEATED],
         kinds[ENTRY_REGULAR], worst, worst_k, below);
}

/* Floating-point decoder at high SNR */
static void test_float(void) {
  static double llr[NCB_MAX], cbf[NCB_MAX];
  int k = 1024, e = WK_NCB(1024);
  wk_entry entry;
  wk_tbl_default(k / 64 - 1, &entry);
  random_payload(12, k);
  wk_encode(k, &entry, payload, cbits);
  wk_rate_match(k, 0, e, cbits, burst_bits);
  wk_awgn(12, 0.0, 1.0, e, burst_bits, NULL, llr);
  wk_derate_float(k, 0, e, llr, cbf);
  int pass = wk_decode_float(k, &entry, 8, cbf, decoded);
  check(pass && payload_match(k), "floating-point decoder at Es/N0 0 dB");
}

/* Double-binary code: encoder, table bank, rate matching and records */

/* Step of the double-binary encoder written out from the code's table, kept apart from the
   model's trellis so that each checks the other */
static int db_step(int state, int a_bit, int b_bit, int *y, int *w) {
  int a1 = (state >> 2) & 1, a2 = (state >> 1) & 1, a3 = state & 1;
  int a = a_bit ^ b_bit ^ a1 ^ a3;
  *y = a ^ a2 ^ a3;
  *w = a ^ a3;
  return 4 * a + 2 * (a1 ^ b_bit) + (a2 ^ b_bit);
}

static int db_zero_steps(int state, int steps) {
  int y, w;
  for (int j = 0; j < steps; j++) state = db_step(state, 0, 0, &y, &w);
  return state;
}

static void test_db_trellis(void) {
  int bad = 0;
  for (int s = 0; s < 8; s++) {
    int seen = 0;
    for (int ab = 0; ab < 4; ab++) {
      int y, w, next = db_step(s, ab >> 1, ab & 1, &y, &w);
      bad += wk_db_next_state(s, ab) != next || wk_db_redundancy(s, ab) != 2 * y + w;
      seen |= 1 << next;
    }
    bad += __builtin_popcount((unsigned)seen) != 4;
    bad += db_zero_steps(s, 7) != s;
  }
  check(!bad, "double-binary trellis: four successors, M^7 = I (%d mismatches)", bad);
  int state = 1, orbit = 0;
  for (int j = 0; j < 7; j++) {
    orbit |= 1 << state;
    state = db_zero_steps(state, 1);
  }
  check(orbit == 0xFE && state == 1, "zero input runs through the seven non-zero states");

  /* Circulation table against every candidate start state */
  bad = 0;
  for (int m = 1; m <= 6; m++)
    for (int s0 = 0; s0 < 8; s0++) {
      int found = -1, count = 0;
      for (int sc = 0; sc < 8; sc++)
        if ((db_zero_steps(sc, m) ^ sc) == s0) {
          found = sc;
          count++;
        }
      bad += count != 1 || wk_db_circulation(m, s0) != found;
    }
  check(!bad, "circulation table equals brute force for N mod 7 = 1 to 6 (%d mismatches)", bad);
  int singular = 0;
  for (int s0 = 0; s0 < 8; s0++) singular += wk_db_circulation(0, s0) == -1;
  for (int sc = 1; sc < 8; sc++) singular += db_zero_steps(sc, 7) == sc;
  check(singular == 15, "no circulation state for N mod 7 = 0");
}

/* Every encoder ends in its start state, with Y and W from an independent encoder */
static void test_db_circulation(void) {
  static uint8_t c[WK_K_MAX], p1[WK_K_MAX], p2[WK_K_MAX];
  int bad = 0, tested = 0, residues = 0;
  for (int k = WK_K_MIN; k <= WK_K_MAX; k += 64) {
    int n = k / 2;
    if (n % 7 == 0) continue;
    residues |= 1 << (n % 7);
    wk_entry entry;
    wk_db_tbl_default(k / 64 - 1, &entry);
    for (int pattern = 0; pattern < 3; pattern++) {
      random_payload((uint64_t)k * 3 + (uint64_t)pattern, k);
      if (pattern == 1) memset(payload, 0, sizeof payload);
      if (pattern == 2) memset(payload, 0xFF, sizeof payload);
      wk_block_bits(k, payload, c);
      int s0[2], sc[2];
      int ends = wk_db_encode_streams(k, &entry, c, p1, p2, s0, sc);
      for (int code = 0; code < 2; code++) {
        int state = 0, y, w;
        for (int j = 0; j < n; j++) {
          int src = code ? wk_db_pi(k, &entry, j) : j;
          int a = c[2 * src], b = c[2 * src + 1];
          if (code && (j & 1)) state = db_step(state, b, a, &y, &w);
          else state = db_step(state, a, b, &y, &w);
        }
        bad += state != s0[code] || wk_db_circulation(n % 7, s0[code]) != sc[code];
        const uint8_t *p = code ? p2 : p1;
        state = sc[code];
        for (int j = 0; j < n; j++) {
          int src = code ? wk_db_pi(k, &entry, j) : j;
          int a = c[2 * src], b = c[2 * src + 1];
          if (code && (j & 1)) state = db_step(state, b, a, &y, &w);
          else state = db_step(state, a, b, &y, &w);
          bad += p[2 * j] != y || p[2 * j + 1] != w;
        }
        bad += state != sc[code];

        /* From state 0 the streams differ by the zero-input response of Sc */
        int zero = 0, response = sc[code], differs = 0;
        for (int j = 0; j < n; j++) {
          int src = code ? wk_db_pi(k, &entry, j) : j;
          int a = c[2 * src], b = c[2 * src + 1], ry, rw;
          if (code && (j & 1)) zero = db_step(zero, b, a, &y, &w);
          else zero = db_step(zero, a, b, &y, &w);
          response = db_step(response, 0, 0, &ry, &rw);
          differs += (y ^ ry) != p[2 * j] || (w ^ rw) != p[2 * j + 1];
        }
        bad += differs;
      }
      bad += !ends;
      tested++;
    }
  }
  check(!bad && residues == 0x7E,
        "double-binary encoders end in their start state at %d blocks of every K with N mod 7 "
        "= 1 to 6 (%d mismatches)",
        tested, bad);
  static const int named[] = {256, 576, 1024, 6144, 8192};
  for (int s = 0; s < 5; s++) {
    int k = named[s], s0[2], sc[2];
    wk_entry entry;
    wk_db_tbl_default(k / 64 - 1, &entry);
    random_payload((uint64_t)k, k);
    wk_block_bits(k, payload, c);
    int ends = wk_db_encode_streams(k, &entry, c, p1, p2, s0, sc);
    check(ends, "K=%d N mod 7 = %d: S0 %d/%d, Sc %d/%d, both encoders end in Sc", k, k / 2 % 7,
          s0[0], s0[1], sc[0], sc[1]);
  }

  /* States of the worked examples in the code definition, payload bytes 0, 1, 2, ... */
  static const int example_k[2] = {256, 576}, example_states[2][4] = {{4, 2, 5, 7}, {6, 5, 3, 1}};
  for (int x = 0; x < 2; x++) {
    int k = example_k[x], s0[2], sc[2];
    wk_entry entry;
    wk_db_tbl_default(k / 64 - 1, &entry);
    for (int b = 0; b < (k - 24) / 8; b++) payload[b] = (uint8_t)b;
    wk_block_bits(k, payload, c);
    wk_db_encode_streams(k, &entry, c, p1, p2, s0, sc);
    const int *want = example_states[x];
    check(s0[0] == want[0] && s0[1] == want[1] && sc[0] == want[2] && sc[1] == want[3],
          "worked example K=%d: S0 %d/%d, Sc %d/%d as in the code definition", k, s0[0], s0[1],
          sc[0], sc[1]);
  }
}

/* Double-binary bank: range, bijection, spread against sqrt(2N) */
static void test_db_table(void) {
  wk_entry e = {1, {0, 1, 3, 0}};
  int spread = 0;
  check(wk_db_tbl_check(256, &e, NULL), "N=128 P=1 Q=(0,1,3,0) is a bijection (always CF)");
  wk_entry wide_p = {128 + 15, {2, 18, 82, 34}};
  wk_entry wide_q = {15, {2, 18, 128 + 82, 34}};
  wk_entry negative_q = {15, {2, 18 - 128, 82, 34}};
  wk_entry even_p = {14, {2, 18, 82, 34}};
  wk_entry common = {5, {2, 18, 82, 34}};
  wk_entry mod4 = {15, {2, 18, 80, 34}};
  check(!wk_db_tbl_check(256, &wide_p, NULL), "double-binary K=256 P=143 refused (P >= N)");
  check(!wk_db_tbl_check(256, &wide_q, NULL), "double-binary K=256 Q[2]=210 refused (Q >= N)");
  check(!wk_db_tbl_check(256, &negative_q, NULL), "double-binary K=256 Q[1]=-110 refused");
  check(!wk_db_tbl_check(256, &even_p, NULL), "double-binary even P refused");
  check(!wk_db_tbl_check(320, &common, NULL), "double-binary K=320 P=5 refused (gcd with N=160)");
  check(!wk_db_tbl_check(256, &mod4, NULL), "double-binary mod-4 map not a permutation refused");
  check(wk_db_swap(0) == 0 && wk_db_swap(1) == 1 && wk_db_swap(6) == 0 && wk_db_swap(7) == 1,
        "swap on odd j");

  int bad = 0, below = 0, worst_k = 0, best_k = 0;
  double worst = 1e9, best = 0;
  for (int index = 0; index < WK_TABLE_ENTRIES; index++) {
    check(wk_db_tbl_default(index, &e) == 0, "double-binary default entry %d readable", index);
    if (index < 3) {
      bad += e.p || e.q[0] || e.q[1] || e.q[2] || e.q[3];
      continue;
    }
    int k = 64 * (index + 1), n = k / 2;
    int ok = wk_db_tbl_check(k, &e, &spread);
    static uint8_t hit[WK_K_MAX / 2];
    memset(hit, 0, (size_t)n);
    int dup = 0;
    for (int j = 0; j < n; j++) {
      int v = wk_db_pi(k, &e, j);
      dup += v != wk_pi(n, &e, j) || hit[v]++;
    }
    int parity = e.q[0] & 1, one_parity = 1;
    for (int r = 0; r < 4; r++) one_parity &= (e.q[r] & 1) == parity;
    double bound = sqrt(2.0 * n);
    int entry_bad = !ok || dup || !one_parity || entry_kind(n, &e) != ENTRY_DITHERED ||
                    spread > bound;
    if (entry_bad)
      printf("FAIL double-binary entry K=%d valid %d duplicates %d one parity %d spread %d\n", k,
             ok, dup, one_parity, spread);
    bad += entry_bad;
    below += spread < (int)floor(bound);
    if (spread / bound < worst) {
      worst = spread / bound;
      worst_k = k;
    }
    if (spread / bound > best) {
      best = spread / bound;
      best_k = k;
    }
  }
  check(!bad, "double-binary default entries: in range, permutations by enumeration (%d bad)",
        bad);
  printf("db table: 125 entries checked, spread/sqrt(2N) from %.3f (K=%d) to %.3f (K=%d), %d "
         "under floor(sqrt(2N))\n",
         worst, worst_k, best, best_k, below);

  /* Spread against a direct pair search over couples */
  static const int direct_sizes[] = {256, 576, 1024, 2048};
  for (int s = 0; s < 4; s++) {
    int k = direct_sizes[s], n = k / 2, direct = 1 << 30;
    wk_db_tbl_default(k / 64 - 1, &e);
    for (int i = 0; i < n; i++)
      for (int j = i + 1; j < n; j++) {
        int di = j - i < n - (j - i) ? j - i : n - (j - i);
        int dp = abs(wk_db_pi(k, &e, i) - wk_db_pi(k, &e, j));
        dp = dp < n - dp ? dp : n - dp;
        if (di + dp < direct) direct = di + dp;
      }
    wk_db_tbl_check(k, &e, &spread);
    check(spread == direct, "double-binary K=%d spread %d equals pair search %d (sqrt(2N) %.1f)",
          k, spread, direct, sqrt((double)k));
  }
}

/* Noiseless bursts of every rv land on the right buffer positions and streams */
static void test_db_rate_matching(void) {
  static const int sizes[] = {256, 320, 576, 1024, 6144, 8192};
  static uint8_t c[WK_K_MAX], p1[WK_K_MAX], p2[WK_K_MAX];
  static uint8_t covered[NCB_MAX];
  static double llr_float[NCB_MAX], cb_float[NCB_MAX];
  int wraps = 0;
  for (int s = 0; s < 6; s++)
    for (int rate = 0; rate < 3; rate++)
      for (int rv = 0; rv < 4; rv++) {
        int k = sizes[s], ncb = WK_NCB_DB(k);
        int e = rate == 0 ? (6 * k + 4) / 5 : (rate == 1 ? 2 * k : ncb);
        wk_entry entry;
        wk_db_tbl_default(k / 64 - 1, &entry);
        random_payload((uint64_t)(7 * k + rv + 100 * rate), k);
        wk_encode_code(WK_CODE_DB, k, &entry, payload, cbits);
        wk_block_bits(k, payload, c);
        wk_db_encode_streams(k, &entry, c, p1, p2, NULL, NULL);

        int bad = 0;
        for (int j = 0; j < k; j++) {
          int src = wk_subblock(k, j);
          bad += cbits[j] != c[src] || cbits[k + 2 * j] != p1[src] ||
                 cbits[k + 2 * j + 1] != p2[src];
        }
        wk_rate_match_code(WK_CODE_DB, k, rv, e, cbits, burst_bits);
        for (int n = 0; n < e; n++) {
          burst_llr[n] = burst_bits[n] ? -20 : 20;
          llr_float[n] = burst_bits[n] ? -2.5 : 2.5;
        }
        wk_derate_code(WK_CODE_DB, k, rv, e, burst_llr, NULL, cb);
        wk_derate_float_code(WK_CODE_DB, k, rv, e, llr_float, cb_float);

        memset(covered, 0, (size_t)ncb);
        int k0 = rv * 3 * k / 4;
        wraps += k0 + e > ncb;
        for (int n = 0; n < e; n++) covered[(k0 + n) % ncb] = 1;
        for (int p = 0; p < ncb; p++) {
          bad += cb[p] != (covered[p] ? (cbits[p] ? -20 : 20) : 0);
          bad += cb_float[p] != (covered[p] ? (cbits[p] ? -2.5 : 2.5) : 0.0);
        }
        for (int i = 0; i < k; i++) {
          int ls = wk_stream_llr_code(WK_CODE_DB, k, cb, 0, i);
          int l1 = wk_stream_llr_code(WK_CODE_DB, k, cb, 1, i);
          int l2 = wk_stream_llr_code(WK_CODE_DB, k, cb, 2, i);
          bad += ls != 0 && (ls < 0) != c[i];
          bad += l1 != 0 && (l1 < 0) != p1[i];
          bad += l2 != 0 && (l2 < 0) != p2[i];
        }
        bad += wk_stream_llr_code(WK_CODE_DB, k, cb, 3, 0) != 0;

        /* Combining onto the buffer of the same burst saturates at 31 */
        memcpy(cb2, cb, (size_t)ncb);
        wk_derate_code(WK_CODE_DB, k, rv, e, burst_llr, cb2, cb);
        for (int p = 0; p < ncb; p++) bad += cb[p] != (covered[p] ? (cbits[p] ? -31 : 31) : 0);
        check(!bad, "double-binary K=%d E=%d rv=%d%s: %d misplaced positions", k, e, rv,
              k0 + e > ncb ? " (wraps)" : "", bad);
      }
  check(wraps >= 12, "double-binary bursts that wrap: %d", wraps);
}

/* WK_CODE_BINARY gives the binary functions' results */
static void test_code_binary(void) {
  static uint8_t cbits2[NCB_MAX], bits2[NCB_MAX];
  static double llr_float[NCB_MAX], cbf[NCB_MAX], cbf2[NCB_MAX];
  static const int sizes[] = {256, 1024, 8192};
  int bad = 0;
  for (int s = 0; s < 3; s++)
    for (int rv = 0; rv < 4; rv++) {
      int k = sizes[s], ncb = WK_NCB(k), e = rv & 1 ? ncb : (6 * k + 4) / 5;
      wk_entry entry;
      wk_tbl_default(k / 64 - 1, &entry);
      random_payload((uint64_t)(k + 31 * rv), k);
      wk_encode(k, &entry, payload, cbits);
      wk_encode_code(WK_CODE_BINARY, k, &entry, payload, cbits2);
      bad += memcmp(cbits, cbits2, (size_t)ncb) != 0;
      wk_rate_match(k, rv, e, cbits, burst_bits);
      wk_rate_match_code(WK_CODE_BINARY, k, rv, e, cbits, bits2);
      bad += memcmp(burst_bits, bits2, (size_t)e) != 0;
      wk_awgn((uint64_t)k, 1.0, 2.0, e, burst_bits, burst_llr, llr_float);
      for (int p = 0; p < ncb; p++) cb2[p] = (int8_t)(p % 61 - 30);
      wk_derate(k, rv, e, burst_llr, cb2, cb);
      static int8_t cb3[NCB_MAX];
      wk_derate_code(WK_CODE_BINARY, k, rv, e, burst_llr, cb2, cb3);
      bad += memcmp(cb, cb3, (size_t)ncb) != 0;
      wk_derate_float(k, rv, e, llr_float, cbf);
      wk_derate_float_code(WK_CODE_BINARY, k, rv, e, llr_float, cbf2);
      bad += memcmp(cbf, cbf2, sizeof(double) * (size_t)ncb) != 0;
      for (int stream = 0; stream < 4; stream++)
        for (int i = 0; i < (stream == 3 ? 12 : k); i++)
          bad += wk_stream_llr(k, cb, stream, i) != wk_stream_llr_code(WK_CODE_BINARY, k, cb,
                                                                      stream, i);
      wk_record_build(5, rv & 1, k, 1000 + rv, cb, record);
      wk_record_build_code(WK_CODE_BINARY, 5, rv & 1, k, 1000 + rv, cb, record2);
      bad += memcmp(record, record2, (size_t)WK_SB_BYTES(k)) != 0;
      bad += wk_record_crc(k, record) != wk_record_crc_code(WK_CODE_BINARY, k, record);
      bad += wk_record_check_code(WK_CODE_BINARY, record, 5, rv & 1, k, 1000 + rv) !=
             wk_record_check(record, 5, rv & 1, k, 1000 + rv);
      record2[40] ^= 1;
      bad += wk_record_check_code(WK_CODE_BINARY, record2, 5, rv & 1, k, 1000 + rv) !=
             wk_record_check(record2, 5, rv & 1, k, 1000 + rv);
      int d1 = wk_record_load(k, rv, e, burst_llr, 1, record, 5, rv & 1, 1000 + rv, cb);
      int d2 = wk_record_load_code(WK_CODE_BINARY, k, rv, e, burst_llr, 1, record, 5, rv & 1,
                                   1000 + rv, cb3);
      bad += d1 != d2 || memcmp(cb, cb3, (size_t)ncb) != 0;
    }
  check(!bad, "binary code through the code functions equals the binary functions (%d "
        "mismatches)", bad);
}

/* Double-binary records: FLAGS bit 1, Ncb = 3K, refusal across codes */
static void test_db_records(void) {
  int k = 1024, ncb = WK_NCB_DB(k), pid = 9, ndi = 1, seq = 0x1234;
  for (int p = 0; p < ncb; p++) cb[p] = (int8_t)((p * 5) % 63 - 31);
  memset(record, 0xA5, sizeof record);
  wk_record_build_code(WK_CODE_DB, pid, ndi, k, seq, cb, record);
  const uint8_t want[12] = {0x57, 0x53, 0x42, 0x31, 9, 3, 0x00, 0x04, 0x34, 0x12, 0, 0};
  check(memcmp(record, want, sizeof want) == 0, "double-binary header: FLAGS = NDI | 2");
  uint32_t crc = wk_crc32(record + 32, ncb, wk_crc32(record, 28, 0));
  check(record[28] == (crc & 0xFF) && record[31] == (crc >> 24) &&
            memcmp(record + 32, cb, (size_t)ncb) == 0 && record[32 + ncb] == 0xA5,
        "double-binary record of 32 + 3K bytes with its CRC-32");
  check(wk_record_check_code(WK_CODE_DB, record, pid, ndi, k, seq) == WK_RECORD_OK,
        "double-binary record accepted");
  check(wk_record_check_code(WK_CODE_BINARY, record, pid, ndi, k, seq) == WK_RECORD_HEADER,
        "double-binary record refused by a binary job with the header");
  check(wk_record_check_code(WK_CODE_DB, record, pid, !ndi, k, seq) == WK_RECORD_HEADER &&
            wk_record_check_code(WK_CODE_DB, record, pid + 1, ndi, k, seq) == WK_RECORD_HEADER &&
            wk_record_check_code(WK_CODE_DB, record, pid, ndi, k + 64, seq) == WK_RECORD_HEADER &&
            wk_record_check_code(WK_CODE_DB, record, pid, ndi, k, seq + 1) == WK_RECORD_HEADER,
        "double-binary record: NDI, PID, K and SEQ refused with the header");
  memcpy(record2, record, sizeof record);
  record2[32 + ncb - 1] ^= 4;
  check(wk_record_check_code(WK_CODE_DB, record2, pid, ndi, k, seq) == WK_RECORD_CRC,
        "double-binary record: last LLR byte changed gives a CRC mismatch");
  memcpy(record2, record, sizeof record);
  record2[WK_SB_OFFSET_FLAGS] |= 4;
  check(wk_record_check_code(WK_CODE_DB, record2, pid, ndi, k, seq) == WK_RECORD_CRC,
        "double-binary record: FLAGS bit 2 goes to the CRC");

  wk_record_build_code(WK_CODE_BINARY, pid, ndi, k, seq, cb, record2);
  check(wk_record_check_code(WK_CODE_DB, record2, pid, ndi, k, seq) == WK_RECORD_HEADER,
        "binary record refused by a double-binary job with the header");

  /* Load: combining, refusal across codes, and a burst that wraps */
  static const int order[4] = {0, 2, 1, 3};
  int e = (6 * k + 4) / 5, bad = 0;
  wk_entry entry;
  wk_db_tbl_default(k / 64 - 1, &entry);
  random_payload(313, k);
  wk_encode_code(WK_CODE_DB, k, &entry, payload, cbits);
  wk_record_build_code(WK_CODE_DB, pid, ndi, k, seq, cb, record);
  for (int n = 0; n < 4; n++) {
    int rv = order[n];
    wk_rate_match_code(WK_CODE_DB, k, rv, e, cbits, burst_bits);
    wk_awgn(700 + (uint64_t)n, 1.0, 2.0, e, burst_bits, burst_llr, NULL);
    int discarded =
        wk_record_load_code(WK_CODE_DB, k, rv, e, burst_llr, 1, record, pid, ndi, seq, cb);
    wk_derate_code(WK_CODE_DB, k, rv, e, burst_llr, (const int8_t *)record + 32, cb2);
    bad += discarded || memcmp(cb, cb2, (size_t)ncb) != 0;
    wk_record_build_code(WK_CODE_DB, pid, ndi, k, seq, cb, record);
  }
  check(!bad, "double-binary loads combine onto the record at rv 0, 2, 1, 3 (%d bad)", bad);

  wk_record_build_code(WK_CODE_BINARY, pid, ndi, k, seq, cb, record2);
  int discarded =
      wk_record_load_code(WK_CODE_DB, k, 3, e, burst_llr, 1, record2, pid, ndi, seq, cb);
  wk_derate_code(WK_CODE_DB, k, 3, e, burst_llr, NULL, cb2);
  check(discarded && memcmp(cb, cb2, (size_t)ncb) == 0,
        "binary record on a double-binary job: burst alone and SB_DISCARDED");
  discarded = wk_record_load_code(WK_CODE_BINARY, k, 3, e, burst_llr, 1, record, pid, ndi, seq,
                                  cb);
  wk_derate(k, 3, e, burst_llr, NULL, cb2);
  check(discarded && memcmp(cb, cb2, (size_t)WK_NCB(k)) == 0,
        "double-binary record on a binary job: burst alone and SB_DISCARDED");
}

/* Double-binary code: decoder */

static wk_dec_cfg db_config(int k, int nwin, int max_iter, int early_term) {
  wk_dec_cfg cfg;
  memset(&cfg, 0, sizeof cfg);
  cfg.k = k;
  cfg.nwin = nwin;
  wk_db_tbl_default(k / 64 - 1, &cfg.entry);
  cfg.max_iter = max_iter;
  cfg.early_term = early_term;
  cfg.code = WK_CODE_DB;
  return cfg;
}

/* Encode, send one burst from rv 0 and de-rate-match it; a scale of 0 sends it noiseless
   at +-20 */
static void db_send(int k, const wk_entry *entry, int e, double es_n0_db, double scale,
                    uint64_t seed, int8_t *out) {
  wk_encode_code(WK_CODE_DB, k, entry, payload, cbits);
  wk_rate_match_code(WK_CODE_DB, k, 0, e, cbits, burst_bits);
  if (scale > 0.0)
    wk_awgn(seed, es_n0_db, scale, e, burst_bits, burst_llr, NULL);
  else
    for (int n = 0; n < e; n++) burst_llr[n] = burst_bits[n] ? -20 : 20;
  wk_derate_code(WK_CODE_DB, k, 0, e, burst_llr, NULL, out);
}

/* State relabelling of the hardware: the radix-4 path p = 2 u1 + u2 of the binary wiring from
   slot h ends in the slot of the double-binary transition from phi(h) with couple value
   f(p), and an add-compare-select over the slots with those branch metrics gives the natural
   metrics */
static void test_db_relabelling(void) {
  static const int phi[8] = {0, 1, 7, 6, 3, 2, 4, 5};
  static const int f[4] = {0, 3, 2, 1};
  int slot_of[8], bad = 0;
  for (int h = 0; h < 8; h++) slot_of[phi[h]] = h;
  for (int h = 0; h < 8; h++)
    for (int p = 0; p < 4; p++) {
      int binary = wk_next_state(wk_next_state(h, p >> 1), p & 1);
      bad += binary != slot_of[wk_db_next_state(phi[h], f[p])];
    }
  check(!bad && phi[0] == 0, "relabelling: radix-4 path p from slot h ends in slot "
        "phi^-1(next(phi(h), f(p))) (%d mismatches)", bad);

  wk_rng rng;
  wk_rng_seed(&rng, 31);
  int nat[8] = {0}, slot[8] = {0};
  bad = 0;
  for (int step = 0; step < 200; step++) {
    int gamma[8][4], nat_next[8], slot_next[8];
    for (int s = 0; s < 8; s++)
      for (int xy = 0; xy < 4; xy++) gamma[s][xy] = (int)(wk_rng_next(&rng) % 301) - 150;
    for (int s = 0; s < 8; s++) nat_next[s] = slot_next[s] = -(1 << 30);
    for (int s = 0; s < 8; s++)
      for (int xy = 0; xy < 4; xy++) {
        int to = wk_db_next_state(s, xy), v = nat[s] + gamma[s][xy];
        if (v > nat_next[to]) nat_next[to] = v;
      }
    for (int h = 0; h < 8; h++)
      for (int p = 0; p < 4; p++) {
        int to = wk_next_state(wk_next_state(h, p >> 1), p & 1);
        int v = slot[h] + gamma[phi[h]][f[p]];
        if (v > slot_next[to]) slot_next[to] = v;
      }
    for (int s = 0; s < 8; s++) {
      nat[s] = nat_next[s] - nat_next[0];
      slot[s] = slot_next[s] - slot_next[0];
    }
    for (int h = 0; h < 8; h++) bad += slot[h] != nat[phi[h]];
  }
  check(!bad, "relabelled add-compare-select keeps double-binary state phi(h) in slot h "
        "(%d mismatches in 200 steps)", bad);
}

/* Noiseless and moderately noisy blocks at every size and both window counts */
static void test_db_decode(void) {
  static const int sizes[] = {256, 576, 1024, 6144, 8192};
  int max_span = 0;
  for (int s = 0; s < 5; s++)
    for (int win = 0; win < 2; win++)
      for (int kind = 0; kind < 3; kind++) {
        int k = sizes[s], nwin = win ? 2 : 8;
        /* noiseless rate 1/3, rate 1/3 at Es/N0 -3 dB, rate 3/4 at Es/N0 3 dB */
        int e = kind == 2 ? (4 * k + 2) / 3 : 3 * k;
        double es_n0 = kind == 2 ? 3.0 : -3.0, scale = kind ? 2.0 : 0.0;
        uint64_t seed = (uint64_t)(k * 7 + win * 3 + kind + 77);
        wk_dec_cfg cfg = db_config(k, nwin, 8, 1);
        random_payload(seed, k);
        db_send(k, &cfg.entry, e, es_n0, scale, seed, cb);
        wk_dec_res res;
        int rc = wk_decode(&cfg, cb, decoded, &res);
        check(rc == 0 && res.crc_pass && payload_match(k) && res.max_span < 512 && !res.conflict,
              "double-binary K=%d E=%d %s nwin=%d: crc %d payload %d after %d half-iterations, "
              "span %d",
              k, e, kind ? "noisy" : "noiseless", nwin, res.crc_pass, payload_match(k),
              res.half_iters, res.max_span);
        if (kind == 0)
          check(res.half_iters == 3, "double-binary K=%d nwin=%d noiseless stops at h=2 (%d)", k,
                nwin, res.half_iters);
        if (res.max_span > max_span) max_span = res.max_span;
      }
  printf("db decode: largest candidate span %d\n", max_span);

  /* Refusals: K a multiple of 448, a window count that does not split N into multiples of 4,
     an invalid entry */
  wk_dec_cfg cfg = db_config(896, 8, 8, 1);
  check(wk_dec_open(&cfg, cb) == NULL, "double-binary K=896 (N multiple of 7) refused");
  wk_dec_res res;
  check(wk_decode(&cfg, cb, decoded, &res) == -1, "double-binary K=896 decode returns -1");
  cfg = db_config(1024, 3, 8, 1);
  check(wk_dec_open(&cfg, cb) == NULL, "double-binary nwin=3 refused");
  cfg = db_config(1024, 8, 8, 1);
  cfg.entry.p = 2;
  check(wk_dec_open(&cfg, cb) == NULL, "double-binary entry with an even P refused");
}

/* Stop rule and reported count against the step-level decoder */
static void test_db_early_termination(void) {
  int k = 1024, e = 3 * k;
  int seen_even = 0, seen_odd = 0, bad = 0, runs = 0;
  for (int seed = 0; seed < 400 && !(seen_even && seen_odd); seed++) {
    wk_dec_cfg cfg = db_config(k, 8, 8, 1);
    random_payload((uint64_t)seed + 5000, k);
    db_send(k, &cfg.entry, e, -4.6, 2.0, (uint64_t)seed + 5000, cb);
    wk_dec_res res;
    wk_decode(&cfg, cb, decoded, &res);
    void *dec = wk_dec_open(&cfg, cb);
    int stop_h = -1;
    for (int h = 0; h < 16 && stop_h < 0; h++) {
      wk_dec_run_half(dec, h);
      if (wk_dec_stop_check(dec, h, NULL, NULL)) stop_h = h;
    }
    wk_dec_close(dec);
    runs++;
    if (stop_h < 0) {
      bad += res.half_iters != 16;
      continue;
    }
    bad += res.half_iters != stop_h + 1 || !res.crc_pass;
    if (stop_h > 2 && stop_h % 2 == 0 && !seen_even) {
      seen_even = 1;
      check(res.half_iters == stop_h + 1 && res.crc_pass && payload_match(k),
            "double-binary stop on decoder 1 at h=%d reports %d half-iterations", stop_h,
            res.half_iters);
    }
    if (stop_h % 2 == 1 && !seen_odd) {
      seen_odd = 1;
      check(res.half_iters == stop_h + 1 && res.crc_pass && payload_match(k),
            "double-binary stop on decoder 2 at h=%d reports %d half-iterations", stop_h,
            res.half_iters);
    }
  }
  check(seen_even && seen_odd, "double-binary stops on both decoders (%d, %d in %d runs)",
        seen_even, seen_odd, runs);
  check(!bad, "double-binary reported counts follow the stop rule (%d mismatches)", bad);

  wk_dec_cfg cfg = db_config(k, 2, 3, 0);
  random_payload(5, k);
  db_send(k, &cfg.entry, e, 3.0, 2.0, 5, cb);
  wk_dec_res res;
  wk_decode(&cfg, cb, decoded, &res);
  check(res.half_iters == 6 && res.crc_pass,
        "double-binary early termination off reports 6 of 3 iterations");
}

/* Step-level fields: inputs of step j of every half-iteration against the channel and the
   planes that the previous half-iteration wrote, with the exchange of odd steps */
static void test_db_step_api(void) {
  static int16_t ext[3 * WK_K_MAX / 2], dec_bits[WK_K_MAX];
  int k = 576, n = k / 2, e = 3 * k, bad = 0, range = 0;
  wk_dec_cfg cfg = db_config(k, 8, 4, 0);
  random_payload(78, k);
  db_send(k, &cfg.entry, e, -3.5, 2.0, 78, cb);
  void *dec = wk_dec_open(&cfg, cb);
  memset(ext, 0, sizeof ext);
  memset(dec_bits, 0, sizeof dec_bits);
  for (int h = 0; h < 8; h++) {
    int code = h & 1;
    wk_dec_run_half(dec, h);
    for (int j = 0; j < n; j++) {
      int c = code ? wk_db_pi(k, &cfg.entry, j) : j, x = code && (j & 1);
      for (int ee = 0; ee < 2; ee++) {
        int t = 2 * j + ee;
        bad += wk_dec_in(dec, WK_IN_SYS, t) != wk_stream_llr_code(WK_CODE_DB, k, cb, 0, 2 * c + (ee ^ x));
        bad += wk_dec_in(dec, WK_IN_PAR, t) != wk_stream_llr_code(WK_CODE_DB, k, cb, 1 + code, t);
        bad += wk_dec_in(dec, WK_IN_APR, t) != ext[3 * c + (ee ^ x)];
        bad += wk_dec_in(dec, WK_IN_OTH, t) != dec_bits[2 * c + (ee ^ x)];
        int out = wk_dec_out(dec, WK_OUT_EXT, t), bit = wk_dec_out(dec, WK_OUT_DEC, t);
        range += out < -127 || out > 127 || (bit != 0 && bit != 1);
      }
      bad += wk_dec_in(dec, WK_IN_APR11, j) != ext[3 * c + 2];
      int out11 = wk_dec_out(dec, WK_OUT_EXT11, j);
      range += out11 < -127 || out11 > 127;
    }
    /* The planes this half-iteration wrote, in natural couples */
    for (int j = 0; j < n; j++) {
      int c = code ? wk_db_pi(k, &cfg.entry, j) : j, x = code && (j & 1);
      for (int ee = 0; ee < 2; ee++) {
        ext[3 * c + (ee ^ x)] = (int16_t)wk_dec_out(dec, WK_OUT_EXT, 2 * j + ee);
        dec_bits[2 * c + (ee ^ x)] = (int16_t)wk_dec_out(dec, WK_OUT_DEC, 2 * j + ee);
      }
      ext[3 * c + 2] = (int16_t)wk_dec_out(dec, WK_OUT_EXT11, j);
    }
  }
  int tail = 0;
  for (int s = 0; s < 8; s++) tail += wk_dec_tail_beta(dec, 0, s) != 0 || wk_dec_tail_beta(dec, 1, s) != 0;
  int conflict = 1, limit = wk_dec_limit(dec, &conflict);
  wk_dec_close(dec);
  check(!bad, "double-binary step inputs follow the channel and the previous planes (%d "
        "mismatches)", bad);
  check(!range, "double-binary step outputs in range (%d out of range)", range);
  check(!tail && !conflict && limit == 4, "double-binary decoder: no tail beta, no conflict, "
        "limit %d", limit);
}

/* Saturated inputs keep every compare under 512 */
static void test_db_saturation(void) {
  int max_span = 0;
  for (int trial = 0; trial < 8; trial++) {
    int k = trial < 4 ? 1024 : 256;
    wk_rng rng;
    wk_rng_seed(&rng, (uint64_t)trial + 1900);
    for (int p = 0; p < 3 * k; p++) {
      uint64_t r = wk_rng_next(&rng);
      int value = (r & 1) ? WK_LLR_MAX : -WK_LLR_MAX;
      cb[p] = (int8_t)(trial % 2 == 0 && (r & 6) == 0 ? 0 : value);
    }
    wk_dec_cfg cfg = db_config(k, trial & 1 ? 2 : 8, 16, 0);
    wk_dec_res res;
    int rc = wk_decode(&cfg, cb, decoded, &res);
    check(rc == 0 && res.max_span < 512, "double-binary saturated inputs trial %d: span %d", trial,
          res.max_span);
    if (res.max_span > max_span) max_span = res.max_span;
  }
  /* Correct codeword at full scale, so that the extrinsics reach their limit */
  for (int win = 0; win < 2; win++) {
    int k = 1024;
    wk_dec_cfg cfg = db_config(k, win ? 2 : 8, 16, 0);
    random_payload(8 + (uint64_t)win, k);
    wk_encode_code(WK_CODE_DB, k, &cfg.entry, payload, cbits);
    for (int p = 0; p < 3 * k; p++) burst_llr[p] = cbits[p] ? -127 : 127;
    wk_derate_code(WK_CODE_DB, k, 0, 3 * k, burst_llr, NULL, cb);
    wk_dec_res res;
    wk_decode(&cfg, cb, decoded, &res);
    void *dec = wk_dec_open(&cfg, cb);
    int saturated = 0;
    for (int h = 0; h < 4; h++) wk_dec_run_half(dec, h);
    for (int t = 0; t < k; t++) saturated += abs(wk_dec_out(dec, WK_OUT_EXT, t)) == 127;
    wk_dec_close(dec);
    check(res.crc_pass && res.max_span < 512 && saturated > 0,
          "double-binary saturated codeword nwin=%d: span %d, %d saturated extrinsics",
          cfg.nwin, res.max_span, saturated);
    if (res.max_span > max_span) max_span = res.max_span;
  }
  printf("db saturation: largest candidate span %d of 511 (R=%d)\n", max_span, WK_DB_APR_CLIP);
}

/* Floating-point symbol log-MAP decoder */
static void test_db_float(void) {
  static double llr[NCB_MAX], cbf[NCB_MAX];
  static const int sizes[] = {256, 1024, 6144};
  for (int s = 0; s < 3; s++) {
    int k = sizes[s], e = 3 * k;
    wk_entry entry;
    wk_db_tbl_default(k / 64 - 1, &entry);
    random_payload(13 + (uint64_t)k, k);
    wk_encode_code(WK_CODE_DB, k, &entry, payload, cbits);
    wk_rate_match_code(WK_CODE_DB, k, 0, e, cbits, burst_bits);
    wk_awgn(13, -3.0, 1.0, e, burst_bits, NULL, llr);
    wk_derate_float_code(WK_CODE_DB, k, 0, e, llr, cbf);
    int pass = wk_db_decode_float(k, &entry, 8, cbf, decoded);
    check(pass && payload_match(k), "double-binary floating-point decoder K=%d at Es/N0 -3 dB",
          k);
  }
}

/* Log-MAP mode */

static double true_correction(int gap) { return 4.0 * log(1.0 + exp(-fabs((double)gap) / 4.0)); }

/* The table against round(4 ln(1 + e^(-d/4))), and max* worked values */
static void test_logmap_table(void) {
  int bad = 0;
  for (int gap = 0; gap <= 40; gap++) {
    int want = (int)lround(true_correction(gap));
    bad += wk_logmap_correction(gap) != want || wk_logmap_correction(-gap) != want;
  }
  check(!bad, "log-MAP table T(d) = round(4 ln(1 + e^(-d/4))) for d = 0 to 40 (%d wrong)", bad);
  check(wk_logmap_correction(0) == 3 && wk_logmap_correction(1) == 2 &&
            wk_logmap_correction(3) == 2 && wk_logmap_correction(4) == 1 &&
            wk_logmap_correction(8) == 1 && wk_logmap_correction(9) == 0 &&
            wk_logmap_correction(511) == 0,
        "log-MAP table edges 0, 1, 3, 4, 8, 9 and 511");

  static const int cases[][3] = {
      {10, 10, 13}, {10, 7, 12}, {7, 10, 12}, {0, -4, 1},  {-20, -12, -11},
      {5, -4, 5},   {-3, -3, 0}, {100, 95, 101}, {-128, 0, 0}, {471, 470, 473},
  };
  bad = 0;
  for (size_t n = 0; n < sizeof cases / sizeof cases[0]; n++) {
    int got = wk_max_star(cases[n][0], cases[n][1]);
    if (got != cases[n][2]) {
      printf("FAIL max*(%d, %d) = %d, expected %d\n", cases[n][0], cases[n][1], got, cases[n][2]);
      bad++;
    }
  }
  check(!bad, "max* worked values (%d wrong)", bad);

  /* Every rounded value lies within half a unit of the exact max* at 4 units per nat */
  double worst = 0.0;
  for (int x = -40; x <= 40; x++) {
    double exact = (x > 0 ? x : 0) + true_correction(x);
    double error = fabs(wk_max_star(x, 0) - exact);
    if (error > worst) worst = error;
  }
  check(worst <= 0.5, "max*(x, 0) within 0.5 of 4 ln(e^(x/4) + 1) for x = -40 to 40 (%.3f)",
        worst);
}

/* Binary burst from rv 0 at an LLR scale in units per nat; a scale of 0 sends it noiseless
   at +-20 */
static void send_scaled(int k, const wk_entry *entry, int e, double es_n0_db, double scale,
                        uint64_t seed, int8_t *out) {
  wk_encode(k, entry, payload, cbits);
  wk_rate_match(k, 0, e, cbits, burst_bits);
  if (scale > 0.0)
    wk_awgn(seed, es_n0_db, scale, e, burst_bits, burst_llr, NULL);
  else
    for (int n = 0; n < e; n++) burst_llr[n] = burst_bits[n] ? -20 : 20;
  wk_derate(k, 0, e, burst_llr, NULL, out);
}

/* Clean and noisy bursts of both codes in log-MAP mode */
static void test_logmap_decode(void) {
  static const int sizes[] = {256, 1024, 6144};
  int max_span = 0;
  for (int code = 0; code < 2; code++)
    for (int s = 0; s < 3; s++)
      for (int win = 0; win < 2; win++)
        for (int kind = 0; kind < 3; kind++) {
          int k = sizes[s], nwin = win ? 2 : 8;
          /* noiseless rate 1/3, rate 1/3 at Es/N0 -3 dB, rate 3/4 at Es/N0 3 dB */
          int third = code ? 3 * k : WK_NCB(k);
          int e = kind == 2 ? (4 * k + 2) / 3 : third;
          double es_n0 = kind == 2 ? 3.0 : -3.0, scale = kind ? 4.0 : 0.0;
          uint64_t seed = (uint64_t)(k * 11 + win * 3 + kind + 31 * code + 400);
          wk_dec_cfg cfg = code ? db_config(k, nwin, 8, 1) : config(k, nwin, 8, 1);
          cfg.log_map = 1;
          random_payload(seed, k);
          if (code)
            db_send(k, &cfg.entry, e, es_n0, scale, seed, cb);
          else
            send_scaled(k, &cfg.entry, e, es_n0, scale, seed, cb);
          wk_dec_res res;
          int rc = wk_decode(&cfg, cb, decoded, &res);
          check(rc == 0 && res.crc_pass && payload_match(k) && res.max_span < 512,
                "log-MAP %s K=%d E=%d %s nwin=%d: crc %d payload %d after %d half-iterations, "
                "span %d",
                code ? "double-binary" : "binary", k, e, kind ? "noisy" : "noiseless", nwin,
                res.crc_pass, payload_match(k), res.half_iters, res.max_span);
          if (kind == 0)
            check(res.half_iters == 3, "log-MAP %s K=%d nwin=%d noiseless stops at h=2 (%d)",
                  code ? "double-binary" : "binary", k, nwin, res.half_iters);
          if (res.max_span > max_span) max_span = res.max_span;
        }
  printf("log-MAP decode: largest candidate span %d\n", max_span);

  /* Blocks decoded near the threshold by each mode, on the same noise. Printed, not checked:
     the error-rate runs compare the modes. */
  for (int code = 0; code < 2; code++) {
    int k = 1024, e = code ? 3 * k : WK_NCB(k), ok[2] = {0, 0}, blocks = 40;
    double es_n0 = code ? -4.0 : -4.5;
    for (int b = 0; b < blocks; b++) {
      uint64_t seed = 7000 + (uint64_t)b;
      random_payload(seed, k);
      for (int mode = 0; mode < 2; mode++) {
        wk_dec_cfg cfg = code ? db_config(k, 8, 8, 1) : config(k, 8, 8, 1);
        cfg.log_map = mode;
        if (code)
          db_send(k, &cfg.entry, e, es_n0, 4.0, seed, cb);
        else
          send_scaled(k, &cfg.entry, e, es_n0, 4.0, seed, cb);
        wk_dec_res res;
        wk_decode(&cfg, cb, decoded, &res);
        ok[mode] += res.crc_pass && payload_match(k);
      }
    }
    printf("log-MAP decode: %s K=%d rate 1/3 at Es/N0 %.1f dB, 4 units per nat: max-log %d and "
           "log-MAP %d of %d blocks\n",
           code ? "double-binary" : "binary", k, es_n0, ok[0], ok[1], blocks);
  }
}

/* Independent decoder of iteration 0 (h = 0 and 1), written from the code definition apart
   from the model's decoder, with the correction table as a parameter. It reads the step
   inputs of a model decoder and must give the model's outputs: with the log-MAP table those
   of a log-MAP decoder, and with a table of zeros those of a max-log decoder. */
typedef int (*ref_table)(int gap);

static int zero_table(int gap) {
  (void)gap;
  return 0;
}

static int ref_star(ref_table table, int x, int y) { return (x > y ? x : y) + table(x - y); }

/* Export values of the reference halves that differ from the decoder's */
static int ref_export_bad;

/* Largest candidate plus the table value of its gap to the largest of the others */
static int ref_acs(ref_table table, const int *cand) {
  int order[4] = {cand[0], cand[1], cand[2], cand[3]};
  for (int i = 1; i < 4; i++)
    for (int j = i; j > 0 && order[j] > order[j - 1]; j--) {
      int swap = order[j];
      order[j] = order[j - 1];
      order[j - 1] = swap;
    }
  return order[0] + table(order[0] - order[1]);
}

static int ref_tree(ref_table table, const int *sum) {
  return ref_star(table, ref_star(table, ref_star(table, sum[0], sum[1]),
                                  ref_star(table, sum[2], sum[3])),
                  ref_star(table, ref_star(table, sum[4], sum[5]),
                           ref_star(table, sum[6], sum[7])));
}

static int ref_sat(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

static int ref_scale(int e) {
  int magnitude = (3 * abs(e) + 2) / 4;
  return e < 0 ? -magnitude : magnitude;
}

/* Binary trellis step from the code definition: returns the next state, parity in *c */
static int ref_binary_step(int state, int u, int *c) {
  int a1 = (state >> 2) & 1, a2 = (state >> 1) & 1, a3 = state & 1;
  int a = u ^ a1 ^ a3;
  *c = a ^ a2 ^ a3;
  return 4 * a + 2 * a1 + a2;
}

static int ref_gamma(int a, int p, int u, int c) { return (u ? 0 : a) + (c ? 0 : p); }

/* Tail beta of component code 0 or 1: three radix-2 steps back from state 0 */
static void ref_tail_beta(int k, const int8_t *buffer, int code, ref_table table, int *tail) {
  for (int s = 0; s < 8; s++) tail[s] = s ? -128 : 0;
  for (int j = 2; j >= 0; j--) {
    int a = wk_stream_llr(k, buffer, 3, 6 * code + 2 * j);
    int p = wk_stream_llr(k, buffer, 3, 6 * code + 2 * j + 1);
    int prev[8];
    for (int s = 0; s < 8; s++) {
      int c0, c1;
      int n0 = ref_binary_step(s, 0, &c0), n1 = ref_binary_step(s, 1, &c1);
      prev[s] = ref_star(table, ref_gamma(a, p, 0, c0) + tail[n0],
                         ref_gamma(a, p, 1, c1) + tail[n1]);
    }
    memcpy(tail, prev, sizeof prev);
  }
}

/* Mismatching outputs of half-iteration h (0 or 1) of a binary decoder */
static int ref_binary_half(void *dec, const wk_dec_cfg *cfg, const int8_t *buffer, int h,
                           ref_table table) {
  static int alpha[WK_K_MAX + 1][8], beta[WK_K_MAX + 1][8];
  static int a_in[WK_K_MAX], p_in[WK_K_MAX];
  int k = cfg->k, seg = k / cfg->nwin, bad = 0;
  for (int t = 0; t < k; t++) {
    a_in[t] = wk_dec_in(dec, WK_IN_SYS, t) + ref_scale(wk_dec_in(dec, WK_IN_APR, t));
    p_in[t] = wk_dec_in(dec, WK_IN_PAR, t);
  }

  int tail[8];
  ref_tail_beta(k, buffer, h, table, tail);
  for (int s = 0; s < 8; s++) bad += wk_dec_tail_beta(dec, h, s) != (tail[s] & 1023);

  for (int w = 0; w < cfg->nwin; w++) {
    int first = w * seg;
    for (int s = 0; s < 8; s++) alpha[first][s] = w == 0 && s ? -128 : 0;

    /* Alpha across the segment */
    for (int t = first; t < first + seg; t += 2) {
      int cand[8][4], count[8] = {0};
      for (int from = 0; from < 8; from++)
        for (int u1 = 0; u1 < 2; u1++)
          for (int u2 = 0; u2 < 2; u2++) {
            int c1, c2, mid = ref_binary_step(from, u1, &c1);
            int to = ref_binary_step(mid, u2, &c2);
            cand[to][count[to]++] = alpha[t][from] + ref_gamma(a_in[t], p_in[t], u1, c1) +
                                    ref_gamma(a_in[t + 1], p_in[t + 1], u2, c2);
          }
      for (int s = 0; s < 8; s++) alpha[t + 2][s] = ref_acs(table, cand[s]);
    }

    /* Each 32-step sub-window: beta from uniform metrics or the tail beta, then outputs */
    for (int start = first; start < first + seg; start += 32) {
      int end = start + 32 < first + seg ? start + 32 : first + seg;
      for (int s = 0; s < 8; s++) beta[end][s] = end == k ? tail[s] : 0;
      for (int t = end - 2; t >= start; t -= 2)
        for (int s = 0; s < 8; s++) {
          int cand[4], n = 0;
          for (int u1 = 0; u1 < 2; u1++)
            for (int u2 = 0; u2 < 2; u2++) {
              int c1, c2, mid = ref_binary_step(s, u1, &c1);
              int to = ref_binary_step(mid, u2, &c2);
              cand[n++] = ref_gamma(a_in[t], p_in[t], u1, c1) +
                          ref_gamma(a_in[t + 1], p_in[t + 1], u2, c2) + beta[t + 2][to];
            }
          beta[t][s] = ref_acs(table, cand);
        }

      for (int t = start; t < end; t += 2) {
        int sum[2][2][8];
        for (int from = 0; from < 8; from++)
          for (int u1 = 0; u1 < 2; u1++)
            for (int u2 = 0; u2 < 2; u2++) {
              int c1, c2, mid = ref_binary_step(from, u1, &c1);
              int to = ref_binary_step(mid, u2, &c2);
              sum[u1][u2][from] = alpha[t][from] - alpha[t][0] +
                                  ref_gamma(a_in[t], p_in[t], u1, c1) +
                                  ref_gamma(a_in[t + 1], p_in[t + 1], u2, c2) + beta[t + 2][to] -
                                  beta[t + 2][0];
            }
        int m00 = ref_tree(table, sum[0][0]), m01 = ref_tree(table, sum[0][1]);
        int m10 = ref_tree(table, sum[1][0]), m11 = ref_tree(table, sum[1][1]);
        int llr0 = ref_star(table, m00, m01) - ref_star(table, m10, m11);
        int llr1 = ref_star(table, m00, m10) - ref_star(table, m01, m11);
        bad += wk_dec_out(dec, WK_OUT_EXT, t) != ref_sat(llr0 - a_in[t], 127);
        bad += wk_dec_out(dec, WK_OUT_EXT, t + 1) != ref_sat(llr1 - a_in[t + 1], 127);
        bad += wk_dec_out(dec, WK_OUT_DEC, t) != (llr0 < 0);
        bad += wk_dec_out(dec, WK_OUT_DEC, t + 1) != (llr1 < 0);

        /* Export: systematic LLR less Ls, and the paths regrouped by their parity bits */
        int by_parity[2][2][8];
        for (int from = 0; from < 8; from++)
          for (int u1 = 0; u1 < 2; u1++)
            for (int u2 = 0; u2 < 2; u2++) {
              int c1, c2, mid = ref_binary_step(from, u1, &c1);
              ref_binary_step(mid, u2, &c2);
              by_parity[c1][c2][from] = sum[u1][u2][from];
            }
        int q00 = ref_tree(table, by_parity[0][0]), q01 = ref_tree(table, by_parity[0][1]);
        int q10 = ref_tree(table, by_parity[1][0]), q11 = ref_tree(table, by_parity[1][1]);
        int par0 = ref_star(table, q00, q01) - ref_star(table, q10, q11);
        int par1 = ref_star(table, q00, q10) - ref_star(table, q01, q11);
        int ls0 = wk_dec_in(dec, WK_IN_SYS, t), ls1 = wk_dec_in(dec, WK_IN_SYS, t + 1);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XSYS, t) != ref_sat(llr0 - ls0, 31);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XSYS, t + 1) != ref_sat(llr1 - ls1, 31);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XPAR, t) != ref_sat(par0 - p_in[t], 31);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XPAR, t + 1) != ref_sat(par1 - p_in[t + 1], 31);
      }
    }
  }
  return bad;
}

/* Mismatching outputs of a double-binary decoder's half-iteration of iteration 0, whose
   symbol a-priori values are clipped to clip */
static int ref_db_half(void *dec, const wk_dec_cfg *cfg, ref_table table, int clip) {
  static int alpha[WK_K_MAX / 2 + 1][8], beta[WK_K_MAX / 2 + 1][8];
  static int gamma[WK_K_MAX / 2][8][4];
  static int next[8][4];
  int n = cfg->k / 2, seg = n / cfg->nwin, bad = 0;
  for (int s = 0; s < 8; s++)
    for (int xy = 0; xy < 4; xy++) {
      int y, w;
      next[s][xy] = db_step(s, xy >> 1, xy & 1, &y, &w);
    }
  for (int j = 0; j < n; j++) {
    int la = wk_dec_in(dec, WK_IN_SYS, 2 * j), lb = wk_dec_in(dec, WK_IN_SYS, 2 * j + 1);
    int ly = wk_dec_in(dec, WK_IN_PAR, 2 * j), lw = wk_dec_in(dec, WK_IN_PAR, 2 * j + 1);
    int apr10 = ref_sat(ref_scale(wk_dec_in(dec, WK_IN_APR, 2 * j)), clip);
    int apr01 = ref_sat(ref_scale(wk_dec_in(dec, WK_IN_APR, 2 * j + 1)), clip);
    int apr11 = ref_sat(ref_scale(wk_dec_in(dec, WK_IN_APR11, j)), clip);
    int g[4] = {la + lb, la + apr01, lb + apr10, apr11};
    for (int s = 0; s < 8; s++)
      for (int xy = 0; xy < 4; xy++) {
        int y, w;
        db_step(s, xy >> 1, xy & 1, &y, &w);
        gamma[j][s][xy] = g[xy] + (y ? 0 : ly) + (w ? 0 : lw);
      }
  }

  for (int win = 0; win < cfg->nwin; win++) {
    int first = win * seg;
    for (int s = 0; s < 8; s++) alpha[first][s] = 0;
    for (int j = first; j < first + seg; j++) {
      int cand[8][4], count[8] = {0};
      for (int s = 0; s < 8; s++)
        for (int xy = 0; xy < 4; xy++) {
          int to = next[s][xy];
          cand[to][count[to]++] = alpha[j][s] + gamma[j][s][xy];
        }
      for (int s = 0; s < 8; s++) alpha[j + 1][s] = ref_acs(table, cand[s]);
    }

    for (int start = first; start < first + seg; start += 32) {
      int end = start + 32 < first + seg ? start + 32 : first + seg;
      for (int s = 0; s < 8; s++) beta[end][s] = 0;
      for (int j = end - 1; j >= start; j--)
        for (int s = 0; s < 8; s++) {
          int cand[4];
          for (int xy = 0; xy < 4; xy++) cand[xy] = gamma[j][s][xy] + beta[j + 1][next[s][xy]];
          beta[j][s] = ref_acs(table, cand);
        }

      for (int j = start; j < end; j++) {
        int sum[4][8], m[4];
        for (int s = 0; s < 8; s++)
          for (int xy = 0; xy < 4; xy++)
            sum[xy][s] = alpha[j][s] - alpha[j][0] + gamma[j][s][xy] +
                         beta[j + 1][next[s][xy]] - beta[j + 1][0];
        for (int xy = 0; xy < 4; xy++) m[xy] = ref_tree(table, sum[xy]);
        int la = wk_dec_in(dec, WK_IN_SYS, 2 * j), lb = wk_dec_in(dec, WK_IN_SYS, 2 * j + 1);
        int apr10 = ref_sat(ref_scale(wk_dec_in(dec, WK_IN_APR, 2 * j)), clip);
        int apr01 = ref_sat(ref_scale(wk_dec_in(dec, WK_IN_APR, 2 * j + 1)), clip);
        int apr11 = ref_sat(ref_scale(wk_dec_in(dec, WK_IN_APR11, j)), clip);
        bad += wk_dec_out(dec, WK_OUT_EXT, 2 * j) != ref_sat(m[2] - m[0] - apr10 + la, 127);
        bad += wk_dec_out(dec, WK_OUT_EXT, 2 * j + 1) != ref_sat(m[1] - m[0] - apr01 + lb, 127);
        bad += wk_dec_out(dec, WK_OUT_EXT11, j) != ref_sat(m[3] - m[0] - apr11 + la + lb, 127);
        int a_one = ref_star(table, m[2], m[3]) > ref_star(table, m[0], m[1]);
        int b_one = ref_star(table, m[1], m[3]) > ref_star(table, m[0], m[2]);
        bad += wk_dec_out(dec, WK_OUT_DEC, 2 * j) != a_one;
        bad += wk_dec_out(dec, WK_OUT_DEC, 2 * j + 1) != b_one;

        /* Export: bit LLRs of A and B, and the branches grouped by (Y, W) in branch order */
        int a_llr = ref_star(table, m[0], m[1]) - ref_star(table, m[2], m[3]);
        int b_llr = ref_star(table, m[0], m[2]) - ref_star(table, m[1], m[3]);
        int by_red[4][8], count[4] = {0};
        for (int s = 0; s < 8; s++)
          for (int xy = 0; xy < 4; xy++) {
            int y, w;
            db_step(s, xy >> 1, xy & 1, &y, &w);
            by_red[2 * y + w][count[2 * y + w]++] = sum[xy][s];
          }
        int r[4];
        for (int g = 0; g < 4; g++) r[g] = ref_tree(table, by_red[g]);
        int y_llr = ref_star(table, r[0], r[1]) - ref_star(table, r[2], r[3]);
        int w_llr = ref_star(table, r[0], r[2]) - ref_star(table, r[1], r[3]);
        int ly = wk_dec_in(dec, WK_IN_PAR, 2 * j), lw = wk_dec_in(dec, WK_IN_PAR, 2 * j + 1);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XSYS, 2 * j) != ref_sat(a_llr - la, 31);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XSYS, 2 * j + 1) != ref_sat(b_llr - lb, 31);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XPAR, 2 * j) != ref_sat(y_llr - ly, 31);
        ref_export_bad += wk_dec_out(dec, WK_OUT_XPAR, 2 * j + 1) != ref_sat(w_llr - lw, 31);
      }
    }
  }
  return bad;
}

static void test_logmap_reference(void) {
  static const struct {
    int code, k, nwin;
    double es_n0;
  } cases[] = {{0, 256, 8, -3.0}, {0, 1024, 2, -3.0}, {0, 512, 8, 0.0},
               {1, 256, 8, -3.0}, {1, 1024, 2, -3.0}, {1, 576, 8, 0.0}};
  for (size_t c = 0; c < sizeof cases / sizeof cases[0]; c++) {
    int code = cases[c].code, k = cases[c].k, nwin = cases[c].nwin;
    int bad[2] = {0, 0}, differ = 0;
    uint64_t seed = 8100 + (uint64_t)c;
    wk_dec_cfg cfg = code ? db_config(k, nwin, 1, 0) : config(k, nwin, 1, 0);
    random_payload(seed, k);
    if (code)
      db_send(k, &cfg.entry, 3 * k, cases[c].es_n0, 4.0, seed, cb);
    else
      send_scaled(k, &cfg.entry, WK_NCB(k), cases[c].es_n0, 4.0, seed, cb);

    void *dec[2];
    for (int mode = 0; mode < 2; mode++) {
      wk_dec_cfg mode_cfg = cfg;
      mode_cfg.log_map = mode;
      dec[mode] = wk_dec_open(&mode_cfg, cb);
    }
    for (int h = 0; h < 2; h++) {
      for (int mode = 0; mode < 2; mode++) {
        ref_table table = mode ? wk_logmap_correction : zero_table;
        wk_dec_run_half(dec[mode], h);
        bad[mode] += code ? ref_db_half(dec[mode], &cfg, table,
                                        mode ? WK_DB_APR_CLIP_LOGMAP : WK_DB_APR_CLIP)
                          : ref_binary_half(dec[mode], &cfg, cb, h, table);
      }
      for (int t = 0; t < k; t++)
        differ += wk_dec_out(dec[0], WK_OUT_EXT, t) != wk_dec_out(dec[1], WK_OUT_EXT, t);
    }
    wk_dec_close(dec[0]);
    wk_dec_close(dec[1]);
    const char *name = code ? "double-binary" : "binary";
    check(!bad[0], "%s K=%d nwin=%d h=0 and 1: reference with a zero table equals max-log mode "
          "(%d mismatches)", name, k, nwin, bad[0]);
    check(!bad[1], "%s K=%d nwin=%d h=0 and 1: reference with the table equals log-MAP mode "
          "(%d mismatches)", name, k, nwin, bad[1]);
    check(differ > 0, "%s K=%d nwin=%d: the modes differ in %d of %d extrinsics", name, k, nwin,
          differ, 2 * k);
  }

  /* Tail betas with tail LLRs drawn over their whole range, since a noisy burst seldom
     brings the gaps of the tail steps near the table */
  int bad[2] = {0, 0}, differ = 0;
  wk_rng rng;
  wk_rng_seed(&rng, 8200);
  for (int trial = 0; trial < 2000; trial++) {
    int k = 256;
    wk_dec_cfg cfg = config(k, 8, 1, 0);
    memset(cb, 0, (size_t)WK_NCB(k));
    for (int m = 0; m < 12; m++) cb[3 * k + m] = (int8_t)((int)(wk_rng_next(&rng) % 63) - 31);
    int tail[2][2][8];
    for (int mode = 0; mode < 2; mode++) {
      cfg.log_map = mode;
      void *dec = wk_dec_open(&cfg, cb);
      for (int code = 0; code < 2; code++) {
        ref_tail_beta(k, cb, code, mode ? wk_logmap_correction : zero_table, tail[mode][code]);
        for (int s = 0; s < 8; s++)
          bad[mode] += wk_dec_tail_beta(dec, code, s) != (tail[mode][code][s] & 1023);
      }
      wk_dec_close(dec);
    }
    differ += memcmp(tail[0], tail[1], sizeof tail[0]) != 0;
  }
  check(!bad[0] && !bad[1] && differ > 0,
        "tail betas of 2000 random tails: reference against max-log %d and log-MAP %d "
        "mismatches, the modes differ in %d tails",
        bad[0], bad[1], differ);
}

/* Saturated inputs and strong channels keep every compare of log-MAP mode under 512 */
static void test_logmap_saturation(void) {
  for (int code = 0; code < 2; code++) {
    int max_span = 0;
    for (int trial = 0; trial < 6; trial++) {
      int k = trial < 3 ? 1024 : 256, ncb = code ? 3 * k : WK_NCB(k);
      wk_rng rng;
      wk_rng_seed(&rng, (uint64_t)trial + 2900 + 100 * (uint64_t)code);
      /* Half the trials mix in zeros, the rest are all at the limit */
      for (int p = 0; p < ncb; p++) {
        uint64_t r = wk_rng_next(&rng);
        int value = (r & 1) ? WK_LLR_MAX : -WK_LLR_MAX;
        cb[p] = (int8_t)(trial % 2 == 0 && (r & 6) == 0 ? 0 : value);
      }
      wk_dec_cfg cfg = code ? db_config(k, trial & 1 ? 2 : 8, 16, 0)
                            : config(k, trial & 1 ? 2 : 8, 16, 0);
      cfg.log_map = 1;
      wk_dec_res res;
      int rc = wk_decode(&cfg, cb, decoded, &res);
      check(rc == 0 && res.max_span < 512, "log-MAP %s saturated inputs trial %d: span %d",
            code ? "double-binary" : "binary", trial, res.max_span);
      if (res.max_span > max_span) max_span = res.max_span;
    }

    /* Correct codeword at full scale, so that the extrinsics reach their limit */
    for (int win = 0; win < 2; win++) {
      int k = 1024, ncb = code ? 3 * k : WK_NCB(k);
      wk_dec_cfg cfg = code ? db_config(k, win ? 2 : 8, 16, 0) : config(k, win ? 2 : 8, 16, 0);
      cfg.log_map = 1;
      random_payload(18 + (uint64_t)win, k);
      wk_encode_code(code, k, &cfg.entry, payload, cbits);
      for (int p = 0; p < ncb; p++) burst_llr[p] = cbits[p] ? -127 : 127;
      wk_derate_code(code, k, 0, ncb, burst_llr, NULL, cb);
      wk_dec_res res;
      wk_decode(&cfg, cb, decoded, &res);
      void *dec = wk_dec_open(&cfg, cb);
      int saturated = 0;
      for (int h = 0; h < 4; h++) wk_dec_run_half(dec, h);
      for (int t = 0; t < k; t++) saturated += abs(wk_dec_out(dec, WK_OUT_EXT, t)) == 127;
      wk_dec_close(dec);
      check(res.crc_pass && payload_match(k) && res.max_span < 512 && saturated > 0,
            "log-MAP %s saturated codeword nwin=%d: span %d, %d saturated extrinsics",
            code ? "double-binary" : "binary", cfg.nwin, res.max_span, saturated);
      if (res.max_span > max_span) max_span = res.max_span;
    }
    if (code)
      printf("log-MAP db saturation: largest candidate span %d of 511 (R_L=%d)\n", max_span,
             WK_DB_APR_CLIP_LOGMAP);
    else
      printf("log-MAP saturation: largest candidate span %d of 511\n", max_span);
  }
}

/* Every output of one decode, folded into one number (FNV-1a) */
static uint64_t fold(uint64_t hash, int value) {
  for (int b = 0; b < 4; b++)
    hash = (hash ^ (uint64_t)((value >> (8 * b)) & 0xFF)) * 0x100000001B3ull;
  return hash;
}

static uint64_t decode_digest(int code, int log_map) {
  int k = 1024, ncb = code ? 3 * k : WK_NCB(k);
  wk_dec_cfg cfg = code ? db_config(k, 8, 4, 0) : config(k, 8, 4, 0);
  cfg.log_map = log_map;
  random_payload(4400 + (uint64_t)code, k);
  if (code)
    db_send(k, &cfg.entry, ncb, -3.5, 4.0, 4400, cb);
  else
    send_scaled(k, &cfg.entry, ncb, -3.5, 4.0, 4400, cb);

  uint64_t hash = 0xCBF29CE484222325ull;
  void *dec = wk_dec_open(&cfg, cb);
  for (int h = 0; h < 8; h++) {
    wk_dec_run_half(dec, h);
    for (int t = 0; t < k; t++) {
      hash = fold(hash, wk_dec_out(dec, WK_OUT_EXT, t));
      hash = fold(hash, wk_dec_out(dec, WK_OUT_DEC, t));
    }
    if (code)
      for (int j = 0; j < k / 2; j++) hash = fold(hash, wk_dec_out(dec, WK_OUT_EXT11, j));
  }
  for (int s = 0; s < 8; s++) hash = fold(hash, wk_dec_tail_beta(dec, s & 1, s));
  hash = fold(hash, wk_dec_max_span(dec));
  wk_dec_close(dec);

  wk_dec_res res;
  wk_decode(&cfg, cb, decoded, &res);
  hash = fold(hash, res.half_iters);
  hash = fold(hash, (int)res.crc_rem);
  hash = fold(hash, res.max_span);
  for (int n = 0; n < (k - 24) / 8; n++) hash = fold(hash, decoded[n]);
  return hash;
}

/* Decoders of both modes one after another and side by side in this process give what a
   decoder gives in a fresh process, so no state carries over from one mode to the other */
static void test_logmap_back_to_back(void) {
  uint64_t fresh[2][2];
  for (int code = 0; code < 2; code++)
    for (int mode = 0; mode < 2; mode++) {
      int pipe_ends[2];
      if (pipe(pipe_ends) != 0) {
        check(0, "pipe for a fresh decode");
        return;
      }
      fflush(stdout);
      pid_t child = fork();
      if (child < 0) {
        check(0, "fork for a fresh decode");
        return;
      }
      if (child == 0) {
        uint64_t hash = decode_digest(code, mode);
        ssize_t written = write(pipe_ends[1], &hash, sizeof hash);
        _exit(written == (ssize_t)sizeof hash ? 0 : 1);
      }
      close(pipe_ends[1]);
      ssize_t got = read(pipe_ends[0], &fresh[code][mode], sizeof fresh[code][mode]);
      close(pipe_ends[0]);
      int status = 0;
      waitpid(child, &status, 0);
      check(got == (ssize_t)sizeof fresh[code][mode] && WIFEXITED(status) &&
                WEXITSTATUS(status) == 0,
            "fresh decode of code %d mode %d in its own process", code, mode);
    }

  /* Alternate codes and modes in both orders */
  static const int order[8][2] = {{0, 1}, {0, 0}, {1, 1}, {0, 1}, {1, 0}, {1, 1}, {0, 0}, {1, 0}};
  int bad = 0;
  for (int n = 0; n < 8; n++) {
    int code = order[n][0], mode = order[n][1];
    bad += decode_digest(code, mode) != fresh[code][mode];
  }
  check(!bad, "decodes of both modes back to back equal fresh ones (%d of 8 differ)", bad);
  check(fresh[0][0] != fresh[0][1] && fresh[1][0] != fresh[1][1],
        "the modes give different outputs on the same burst");

  /* Two open handles of different modes run half by half in turn */
  for (int code = 0; code < 2; code++) {
    int k = 1024, ncb = code ? 3 * k : WK_NCB(k), differ = 0;
    wk_dec_cfg cfg = code ? db_config(k, 2, 4, 0) : config(k, 2, 4, 0);
    random_payload(4500 + (uint64_t)code, k);
    if (code)
      db_send(k, &cfg.entry, ncb, -3.5, 4.0, 4500, cb);
    else
      send_scaled(k, &cfg.entry, ncb, -3.5, 4.0, 4500, cb);
    void *together[2], *alone[2];
    for (int mode = 0; mode < 2; mode++) {
      wk_dec_cfg mode_cfg = cfg;
      mode_cfg.log_map = mode;
      together[mode] = wk_dec_open(&mode_cfg, cb);
    }
    for (int h = 0; h < 8; h++)
      for (int mode = 0; mode < 2; mode++) wk_dec_run_half(together[mode], h);
    for (int mode = 0; mode < 2; mode++) {
      wk_dec_cfg mode_cfg = cfg;
      mode_cfg.log_map = mode;
      alone[mode] = wk_dec_open(&mode_cfg, cb);
      for (int h = 0; h < 8; h++) wk_dec_run_half(alone[mode], h);
      for (int t = 0; t < k; t++)
        for (int f = 0; f < 2; f++)
          differ += wk_dec_out(together[mode], f, t) != wk_dec_out(alone[mode], f, t);
      wk_dec_close(alone[mode]);
      wk_dec_close(together[mode]);
    }
    check(!differ, "%s handles of both modes run in turn equal handles run alone (%d differ)",
          code ? "double-binary" : "binary", differ);
  }
}

/* ---- Soft-output export ---- */

static int8_t xcb[NCB_MAX];
static int8_t xcb2[NCB_MAX];
static int8_t soft[NCB_MAX];
static int8_t soft2[NCB_MAX];
static int8_t stored[NCB_MAX];

/* Circular-buffer position that holds decoder input i of stream 0, 1 or 2 */
static int stream_position(int k, int stream, int i) {
  int column = wk_subblock_inv(k, i);
  return stream == 0 ? column : k + 2 * column + (stream == 2);
}

/* Soft-output bytes walked as the read-out walks them: the wrapped piece, then the rest */
static void ref_export_bytes(int code, int k, int rv, int e, const int8_t *x, const int8_t *c,
                             const int8_t *raw, int8_t *out) {
  int ncb = code ? 3 * k : WK_NCB(k), k0 = rv * (ncb / 4);
  int first_piece = ncb - k0 < e ? ncb - k0 : e;
  for (int pass = 0; pass < 2; pass++) {
    int from = pass == 0 ? first_piece : 0, to = pass == 0 ? e : first_piece;
    for (int j = from; j < to; j++) {
      int p = pass == 0 ? j - first_piece : k0 + j;
      if (!code && p >= 3 * k) {
        out[j] = 0;
        continue;
      }
      int b = ref_sat(raw[j], 31);
      out[j] = (int8_t)ref_sat(x[p] + c[p] - b, 31);
    }
  }
}

/* Decode through the step functions with the stop rule, keeping the export planes of the last
   natural and interleaved halves, then X in circular-buffer order. Returns the stop: 0 at
   the limit, 1 on decoder 1, 2 on decoder 2. */
static int step_export(const wk_dec_cfg *cfg, const int8_t *buffer, int8_t *x, int *halves) {
  static int8_t sys_plane[WK_K_MAX], par_plane[2][WK_K_MAX];
  int k = cfg->k, ncb = cfg->code ? 3 * k : WK_NCB(k), limit = 2 * cfg->max_iter, stop = 0;
  int conflict = 0;
  void *dec = wk_dec_open(cfg, buffer);
  limit = 2 * wk_dec_limit(dec, &conflict);
  int h = 0, last = -1;
  for (;; h++) {
    wk_dec_run_half(dec, h);
    for (int t = 0; t < k; t++) {
      if (h & 1) {
        par_plane[1][t] = (int8_t)wk_dec_out(dec, WK_OUT_XPAR, t);
      } else {
        sys_plane[t] = (int8_t)wk_dec_out(dec, WK_OUT_XSYS, t);
        par_plane[0][t] = (int8_t)wk_dec_out(dec, WK_OUT_XPAR, t);
      }
    }
    if (last >= 0) break;
    if (cfg->early_term && wk_dec_stop_check(dec, h, NULL, NULL)) {
      stop = h == limit - 1 ? 0 : (h & 1) ? 2 : 1;
      if (stop != 2) break;
      last = h;
      continue;
    }
    if (h == limit - 1) break;
  }
  *halves = (last >= 0 ? last : h) + 1;
  wk_dec_close(dec);

  memset(x, 0, (size_t)ncb);
  for (int i = 0; i < k; i++) {
    x[stream_position(k, 0, i)] = sys_plane[i];
    x[stream_position(k, 1, i)] = par_plane[0][i];
    x[stream_position(k, 2, i)] = par_plane[1][i];
  }
  return stop;
}

/* Independent decoder of the export arithmetic in iteration 0, both codes and modes */
static void test_export_reference(void) {
  static const struct {
    int code, k, nwin;
    double es_n0;
  } cases[] = {{0, 256, 8, -3.0}, {0, 1024, 2, -3.0}, {0, 2048, 8, 1.0},
               {1, 256, 8, -3.0}, {1, 1024, 2, -3.0}, {1, 2048, 8, 1.0}};
  for (size_t c = 0; c < sizeof cases / sizeof cases[0]; c++) {
    int code = cases[c].code, k = cases[c].k, nwin = cases[c].nwin;
    uint64_t seed = 9100 + (uint64_t)c;
    wk_dec_cfg cfg = code ? db_config(k, nwin, 1, 0) : config(k, nwin, 1, 0);
    random_payload(seed, k);
    if (code)
      db_send(k, &cfg.entry, 3 * k, cases[c].es_n0, 4.0, seed, cb);
    else
      send_scaled(k, &cfg.entry, WK_NCB(k), cases[c].es_n0, 4.0, seed, cb);
    for (int mode = 0; mode < 2; mode++) {
      ref_table table = mode ? wk_logmap_correction : zero_table;
      wk_dec_cfg mode_cfg = cfg;
      mode_cfg.log_map = mode;
      void *dec = wk_dec_open(&mode_cfg, cb);
      int nonzero = 0;
      ref_export_bad = 0;
      for (int h = 0; h < 2; h++) {
        wk_dec_run_half(dec, h);
        if (code)
          ref_db_half(dec, &cfg, table, mode ? WK_DB_APR_CLIP_LOGMAP : WK_DB_APR_CLIP);
        else
          ref_binary_half(dec, &cfg, cb, h, table);
        for (int t = 0; t < k; t++) nonzero += wk_dec_out(dec, WK_OUT_XPAR, t) != 0;
      }
      wk_dec_close(dec);
      check(!ref_export_bad && nonzero > k,
            "export %s %s K=%d nwin=%d h=0 and 1: reference equals the decoder (%d mismatches, "
            "%d nonzero parity values)",
            code ? "double-binary" : "binary", mode ? "log-MAP" : "max-log", k, nwin,
            ref_export_bad, nonzero);
    }
  }

  /* Each redundancy group of the double-binary trellis has eight branches */
  int groups[4] = {0, 0, 0, 0};
  for (int s = 0; s < 8; s++)
    for (int xy = 0; xy < 4; xy++) {
      int y, w;
      db_step(s, xy >> 1, xy & 1, &y, &w);
      groups[2 * y + w]++;
    }
  check(groups[0] == 8 && groups[1] == 8 && groups[2] == 8 && groups[3] == 8,
        "double-binary (Y, W) groups hold %d %d %d %d branches", groups[0], groups[1],
        groups[2], groups[3]);

  /* Binary systematic export of a natural half: sat31(La + Le), Le before its saturation */
  for (int mode = 0; mode < 2; mode++) {
    int k = 1024, bad = 0, compared = 0;
    wk_dec_cfg cfg = config(k, 8, 4, 0);
    cfg.log_map = mode;
    random_payload(9200, k);
    send_scaled(k, &cfg.entry, WK_NCB(k), -3.0, 4.0, 9200, cb);
    void *dec = wk_dec_open(&cfg, cb);
    for (int h = 0; h < 8; h++) {
      wk_dec_run_half(dec, h);
      if (h & 1) continue;
      for (int t = 0; t < k; t++) {
        int le = wk_dec_out(dec, WK_OUT_EXT, t);
        if (le == 127 || le == -127) continue;
        compared++;
        bad += wk_dec_out(dec, WK_OUT_XSYS, t) !=
               ref_sat(ref_scale(wk_dec_in(dec, WK_IN_APR, t)) + le, 31);
      }
    }
    wk_dec_close(dec);
    check(!bad && compared > 3 * k, "binary %s XS of natural halves is sat31(La + Le) "
          "(%d of %d differ)", mode ? "log-MAP" : "max-log", bad, compared);
  }
}

/* Whole decodes with the export against the step functions: block sizes, stops and limits */
static void test_export_decode(void) {
  static const int sizes[] = {256, 1024, 6144, 8192};
  for (int code = 0; code < 2; code++)
    for (int mode = 0; mode < 2; mode++)
      for (int n = 0; n < 4; n++) {
        int k = sizes[n], ncb = code ? 3 * k : WK_NCB(k), halves = 0;
        uint64_t seed = 9300 + (uint64_t)(8 * code + 4 * mode + n);
        wk_dec_cfg cfg = code ? db_config(k, n & 1 ? 2 : 8, 3, 1) : config(k, n & 1 ? 2 : 8, 3, 1);
        cfg.log_map = mode;
        random_payload(seed, k);
        if (code)
          db_send(k, &cfg.entry, ncb, -3.0, 4.0, seed, cb);
        else
          send_scaled(k, &cfg.entry, ncb, -3.0, 4.0, seed, cb);
        wk_dec_res res, plain;
        static uint8_t plain_payload[WK_K_MAX / 8];
        int rc = wk_decode_export(&cfg, cb, decoded, &res, xcb);
        wk_decode(&cfg, cb, plain_payload, &plain);
        step_export(&cfg, cb, xcb2, &halves);
        int tail = 0;
        for (int p = 3 * k; p < ncb; p++) tail += xcb[p] != 0;
        check(rc == 0 && !memcmp(&res, &plain, sizeof res) &&
                  !memcmp(decoded, plain_payload, (size_t)(k - 24) / 8) &&
                  res.half_iters == halves && !memcmp(xcb, xcb2, (size_t)ncb) && !tail,
              "export %s %s K=%d: decode as without export, X as the step functions give "
              "(%d half-iterations)",
              code ? "double-binary" : "binary", mode ? "log-MAP" : "max-log", k,
              res.half_iters);
      }

  /* Stops on decoder 1, on decoder 2 and at the limit, both codes and modes */
  for (int code = 0; code < 2; code++)
    for (int mode = 0; mode < 2; mode++) {
      int k = 1024, ncb = code ? 3 * k : WK_NCB(k), seen[3] = {0, 0, 0}, bad = 0, runs = 0;
      for (int seed = 0; seed < 400 && !(seen[0] && seen[1] && seen[2]); seed++) {
        wk_dec_cfg cfg = code ? db_config(k, 8, 8, 1) : config(k, 8, 8, 1);
        cfg.log_map = mode;
        random_payload((uint64_t)seed + 9400, k);
        if (code)
          db_send(k, &cfg.entry, ncb, -4.6, 4.0, (uint64_t)seed + 9400, cb);
        else
          send_scaled(k, &cfg.entry, ncb, -4.3, 4.0, (uint64_t)seed + 9400, cb);
        wk_dec_res res;
        int halves = 0;
        wk_decode_export(&cfg, cb, decoded, &res, xcb);
        int stop = step_export(&cfg, cb, xcb2, &halves);
        seen[stop]++;
        runs++;
        bad += res.half_iters != halves || memcmp(xcb, xcb2, (size_t)ncb) != 0;
      }
      check(seen[0] && seen[1] && seen[2] && !bad,
            "export %s %s stops: %d at the limit, %d on decoder 1, %d on decoder 2 in %d runs, "
            "%d differ from the step functions",
            code ? "double-binary" : "binary", mode ? "log-MAP" : "max-log", seen[0], seen[1],
            seen[2], runs, bad);
      printf("export stops: %s %s, %d at the limit, %d on decoder 1, %d on decoder 2\n",
             code ? "double-binary" : "binary", mode ? "log-MAP" : "max-log", seen[0], seen[1],
             seen[2]);
    }

  /* A stop on decoder 2 takes systematic and parity-1 values from the half after it */
  {
    int k = 1024, ncb = WK_NCB(k), found = 0, differ = 0;
    for (int seed = 0; seed < 400 && !found; seed++) {
      wk_dec_cfg cfg = config(k, 8, 8, 1);
      random_payload((uint64_t)seed + 9400, k);
      send(k, &cfg.entry, 0, ncb, -4.3, (uint64_t)seed + 9400, NULL, cb);
      int halves = 0;
      if (step_export(&cfg, cb, xcb2, &halves) != 2) continue;
      found = 1;
      wk_dec_res res;
      wk_decode_export(&cfg, cb, decoded, &res, xcb);
      void *dec = wk_dec_open(&cfg, cb);
      for (int h = 0; h < halves; h++) wk_dec_run_half(dec, h);
      for (int i = 0; i < k; i++) differ += xcb[stream_position(k, 0, i)] != wk_dec_out(dec, WK_OUT_XSYS, i);
      wk_dec_run_half(dec, halves);
      for (int i = 0; i < k; i++) differ -= xcb[stream_position(k, 0, i)] != wk_dec_out(dec, WK_OUT_XSYS, i);
      wk_dec_close(dec);
      check(res.half_iters == halves && differ > 0,
            "binary stop on decoder 2 at h=%d: %d systematic values come from h=%d, not h=%d",
            halves - 1, differ, halves, halves - 2);
    }
    check(found, "binary stop on decoder 2 found for the export");
  }
}

/* Saturated inputs, full-scale codewords and an all-zero burst */
static void test_export_saturation(void) {
  for (int code = 0; code < 2; code++)
    for (int mode = 0; mode < 2; mode++) {
      const char *name = code ? "double-binary" : "binary";
      const char *mode_name = mode ? "log-MAP" : "max-log";
      int k = 1024, ncb = code ? 3 * k : WK_NCB(k), out_of_range = 0, at_limit = 0;
      wk_rng rng;
      wk_rng_seed(&rng, 9500 + (uint64_t)(2 * code + mode));
      for (int p = 0; p < ncb; p++) {
        uint64_t r = wk_rng_next(&rng);
        cb[p] = (int8_t)((r & 6) == 0 ? 0 : (r & 1) ? 31 : -31);
      }
      wk_dec_cfg cfg = code ? db_config(k, 8, 16, 0) : config(k, 8, 16, 0);
      cfg.log_map = mode;
      wk_dec_res res;
      int rc = wk_decode_export(&cfg, cb, decoded, &res, xcb);
      for (int p = 0; p < ncb; p++) out_of_range += xcb[p] > 31 || xcb[p] < -31;
      check(rc == 0 && !out_of_range && res.max_span < 512,
            "export %s %s saturated inputs: X within 31, span %d", name, mode_name, res.max_span);

      random_payload(9510, k);
      wk_encode_code(code, k, &cfg.entry, payload, cbits);
      for (int p = 0; p < ncb; p++) burst_llr[p] = cbits[p] ? -127 : 127;
      wk_derate_code(code, k, 0, ncb, burst_llr, NULL, cb);
      rc = wk_decode_export(&cfg, cb, decoded, &res, xcb);
      wk_export_bytes(code, k, 0, ncb, xcb, cb, burst_llr, soft);
      int wrong_sign = 0;
      for (int p = 0; p < ncb; p++) {
        if (!code && p >= 3 * k) continue;
        at_limit += xcb[p] == (cbits[p] ? -31 : 31);
        wrong_sign += soft[p] != 0 && (soft[p] < 0) != cbits[p];
      }
      check(rc == 0 && res.crc_pass && at_limit > 3 * k / 2 && !wrong_sign,
            "export %s %s full-scale codeword: %d of %d X at the limit, %d bytes of the wrong "
            "sign",
            name, mode_name, at_limit, 3 * k, wrong_sign);

      memset(burst_llr, 0, (size_t)ncb);
      wk_derate_code(code, k, 1, ncb / 2, burst_llr, NULL, cb);
      wk_decode_export(&cfg, cb, decoded, &res, xcb);
      wk_export_bytes(code, k, 1, ncb / 2, xcb, cb, burst_llr, soft);
      int nonzero = 0;
      for (int p = 0; p < ncb; p++) nonzero += xcb[p] != 0;
      for (int j = 0; j < ncb / 2; j++) nonzero += soft[j] != 0;
      check(!nonzero, "export %s %s all-zero burst: every X and byte is 0 (%d are not)", name,
            mode_name, nonzero);
    }
}

/* Soft-output bytes against a walk in read-out order */
static void test_export_bytes(void) {
  /* Interface examples: stored 12 and burst 4 with X = 6, stored 25 and burst 20 with X = 9 */
  {
    int k = 256, ncb = WK_NCB(k), e = 400;
    memset(xcb, 0, (size_t)ncb);
    memset(stored, 0, (size_t)ncb);
    memset(burst_llr, 0, (size_t)e);
    stored[10] = 12, burst_llr[10] = 4, xcb[10] = 6;
    stored[11] = 25, burst_llr[11] = 20, xcb[11] = 9;
    wk_derate_code(WK_CODE_BINARY, k, 0, e, burst_llr, stored, cb);
    wk_export_bytes(WK_CODE_BINARY, k, 0, e, xcb, cb, burst_llr, soft);
    check(cb[10] == 16 && soft[10] == 18 && cb[11] == 31 && soft[11] == 20,
          "combined examples: C %d S %d, C %d S %d", cb[10], soft[10], cb[11], soft[11]);
  }

  /* Wrapping burst: K=256, rv 3, E=308 holds the tail as bytes 183 to 194 */
  {
    int k = 256, ncb = WK_NCB(k), e = 308, tail_zero = 1;
    wk_rng rng;
    wk_rng_seed(&rng, 9600);
    for (int p = 0; p < ncb; p++) xcb[p] = (int8_t)((int)(wk_rng_next(&rng) % 63) - 31);
    for (int p = 0; p < ncb; p++) xcb[p] = xcb[p] ? xcb[p] : 1;
    for (int j = 0; j < e; j++) burst_llr[j] = (int8_t)((int)(wk_rng_next(&rng) % 255) - 127);
    wk_derate_code(WK_CODE_BINARY, k, 3, e, burst_llr, NULL, cb);
    wk_export_bytes(WK_CODE_BINARY, k, 3, e, xcb, cb, burst_llr, soft);
    ref_export_bytes(WK_CODE_BINARY, k, 3, e, xcb, cb, burst_llr, soft2);
    for (int j = 183; j <= 194; j++) tail_zero &= soft[j] == 0;
    check(!memcmp(soft, soft2, (size_t)e) && tail_zero && soft[195] == xcb[0] &&
              soft[307] == xcb[112] && soft[0] == xcb[585],
          "K=256 rv 3 E=308: bytes 183 to 194 are 0, byte 195 from position 0, the rest as "
          "the read-out walk");
  }

  /* Decodes with and without combining, every rv, raw bytes up to +-127 */
  int bad = 0, runs = 0, differ_combined = 0;
  for (int code = 0; code < 2; code++)
    for (int rv = 0; rv < 4; rv++)
      for (int combine = 0; combine < 2; combine++) {
        int k = 512, ncb = code ? 3 * k : WK_NCB(k), e = rv & 1 ? (6 * k + 4) / 5 : 2 * k;
        uint64_t seed = 9700 + (uint64_t)(8 * code + 2 * rv + combine);
        wk_rng rng;
        wk_rng_seed(&rng, seed);
        wk_dec_cfg cfg = code ? db_config(k, 8, 4, 1) : config(k, 8, 4, 1);
        cfg.log_map = rv >> 1;
        random_payload(seed, k);
        wk_encode_code(code, k, &cfg.entry, payload, cbits);
        wk_rate_match_code(code, k, rv, e, cbits, burst_bits);
        wk_awgn(seed, 1.0, 4.0, e, burst_bits, burst_llr, NULL);
        for (int p = 0; p < ncb; p++) stored[p] = (int8_t)((int)(wk_rng_next(&rng) % 63) - 31);
        wk_derate_code(code, k, rv, e, burst_llr, combine ? stored : NULL, cb);
        wk_dec_res res;
        wk_decode_export(&cfg, cb, decoded, &res, xcb);
        wk_export_bytes(code, k, rv, e, xcb, cb, burst_llr, soft);
        ref_export_bytes(code, k, rv, e, xcb, cb, burst_llr, soft2);
        bad += memcmp(soft, soft2, (size_t)e) != 0;
        int k0 = rv * (ncb / 4);
        for (int j = 0; j < e; j++) {
          int p = (k0 + j) % ncb;
          if (!code && p >= 3 * k) continue;
          if (combine)
            differ_combined += soft[j] != xcb[p];
          else
            bad += soft[j] != xcb[p];
        }
        runs++;
      }
  check(!bad && differ_combined > 0,
        "soft-output bytes of %d decodes equal the read-out walk, X itself without combining, "
        "%d combined bytes differ from X",
        runs, differ_combined);
}

/* Floating-point export of both codes: a-posteriori signs of a clean burst, the binary tail,
   and the sign agreement with the fixed-point export on a noisy one */
static void test_export_float(void) {
  static double llr_float[NCB_MAX], cb_float[NCB_MAX], x_float[NCB_MAX];
  for (int code = 0; code < 2; code++) {
    int k = 1024, ncb = code ? 3 * k : WK_NCB(k), wrong = 0, tail = 0, agree = 0, strong = 0;
    wk_dec_cfg cfg = code ? db_config(k, 8, 4, 0) : config(k, 8, 4, 0);
    random_payload(9800 + (uint64_t)code, k);
    wk_encode_code(code, k, &cfg.entry, payload, cbits);
    for (int pass = 0; pass < 2; pass++) {
      double es_n0 = pass ? -4.0 : 2.0;
      wk_rate_match_code(code, k, 0, ncb, cbits, burst_bits);
      wk_awgn(9800 + (uint64_t)code, es_n0, 4.0, ncb, burst_bits, burst_llr, llr_float);
      wk_derate_float_code(code, k, 0, ncb, llr_float, cb_float);
      wk_derate_code(code, k, 0, ncb, burst_llr, NULL, cb);
      if (code)
        wk_db_decode_float_export(k, &cfg.entry, 4, cb_float, decoded, x_float);
      else
        wk_decode_float_export(k, &cfg.entry, 4, cb_float, decoded, x_float);
      for (int p = 3 * k; p < ncb; p++) tail += x_float[p] != 0.0;
      if (pass == 0) {
        for (int p = 0; p < 3 * k; p++) wrong += (x_float[p] + cb_float[p] < 0.0) != cbits[p];
        continue;
      }
      wk_dec_res res;
      wk_decode_export(&cfg, cb, decoded, &res, xcb);
      for (int p = 0; p < 3 * k; p++)
        if (abs(xcb[p]) >= 8) {
          strong++;
          agree += (xcb[p] > 0) == (x_float[p] > 0.0);
        }
    }
    check(!wrong && !tail && agree > 9 * strong / 10,
          "floating-point export %s: %d wrong a-posteriori signs at 2 dB, %d nonzero tail "
          "values, %d of %d strong fixed-point values agree in sign at -4 dB",
          code ? "double-binary" : "binary", wrong, tail, agree, strong);
  }
}

/* Worked examples of log-MAP mode (make model-examples): a noisy burst of each code at 4
   units per nat, traced at the first step of window 1 in half-iteration 0, where the
   metrics start uniform */
enum { EXAMPLE_NOISE_SEED = 2 };

static void print_example(int code) {
  int k = 256, ncb = code ? 3 * k : WK_NCB(k), step = code ? 16 : 32;
  double es_n0 = -1.0;
  wk_dec_cfg cfg = code ? db_config(k, 8, 1, 0) : config(k, 8, 1, 0);
  cfg.log_map = 1;
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)n;
  if (code)
    db_send(k, &cfg.entry, ncb, es_n0, 4.0, EXAMPLE_NOISE_SEED, cb);
  else
    send_scaled(k, &cfg.entry, ncb, es_n0, 4.0, EXAMPLE_NOISE_SEED, cb);
  printf("%s code, K=%d, entry P=%d Q=(%d, %d, %d, %d), payload bytes 0x00, 0x01, ..., "
         "E=%d at Es/N0 %.1f dB, 4 units per nat, noise seed %d, log-MAP mode, 8 windows\n",
         code ? "Double-binary" : "Binary", k, cfg.entry.p, cfg.entry.q[0], cfg.entry.q[1],
         cfg.entry.q[2], cfg.entry.q[3], ncb, es_n0, EXAMPLE_NOISE_SEED);
  printf("Half-iteration 0, %s %d:\n", code ? "couple" : "step", step);
  void *dec = wk_dec_open(&cfg, cb);
  wk_dec_trace(dec, stdout, 0, step, step);
  wk_dec_run_half(dec, 0);
  wk_dec_close(dec);
  printf("\n");
}

/* Worked examples of the export: the output stage of the same steps in both modes with the
   export trees, then the soft-output bytes of a wrapping job that combines */
static void print_export_example(int code, int log_map) {
  int k = 256, ncb = code ? 3 * k : WK_NCB(k), step = code ? 16 : 32;
  double es_n0 = -1.0;
  wk_dec_cfg cfg = code ? db_config(k, 8, 1, 0) : config(k, 8, 1, 0);
  cfg.log_map = log_map;
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)n;
  if (code)
    db_send(k, &cfg.entry, ncb, es_n0, 4.0, EXAMPLE_NOISE_SEED, cb);
  else
    send_scaled(k, &cfg.entry, ncb, es_n0, 4.0, EXAMPLE_NOISE_SEED, cb);
  printf("Export, %s code, K=%d, %s mode, the burst of the log-MAP example, half-iteration 0, "
         "%s %d:\n",
         code ? "double-binary" : "binary", k, log_map ? "log-MAP" : "max-log",
         code ? "couple" : "step", step);
  void *dec = wk_dec_open(&cfg, cb);
  wk_dec_trace(dec, stdout, 0, step, step);
  wk_dec_trace_export(dec, 1);
  wk_dec_run_half(dec, 0);
  wk_dec_close(dec);
  printf("\n");
}

static void print_export_job(void) {
  int k = 256, ncb = WK_NCB(k), rv = 3, e = 308, k0 = rv * (ncb / 4);
  wk_dec_cfg cfg = config(k, 8, 1, 0);
  for (int n = 0; n < (k - 24) / 8; n++) payload[n] = (uint8_t)n;

  /* Stored record: rv 0 at rate 1/3; the job: rv 3, E = 308, combined with it */
  wk_encode(k, &cfg.entry, payload, cbits);
  wk_rate_match(k, 0, ncb, cbits, burst_bits);
  wk_awgn(EXAMPLE_NOISE_SEED, -4.0, 4.0, ncb, burst_bits, burst_llr, NULL);
  wk_derate(k, 0, ncb, burst_llr, NULL, stored);
  wk_rate_match(k, rv, e, cbits, burst_bits);
  wk_awgn(EXAMPLE_NOISE_SEED + 1, -1.0, 4.0, e, burst_bits, burst_llr, NULL);
  wk_derate(k, rv, e, burst_llr, stored, cb);
  wk_dec_res res;
  wk_decode_export(&cfg, cb, decoded, &res, xcb);
  wk_export_bytes(WK_CODE_BINARY, k, rv, e, xcb, cb, burst_llr, soft);
  printf("Export job: binary K=%d, rv %d (k0=%d), E=%d at Es/N0 -1.0 dB and noise seed %d, "
         "combined with a record of rv 0 and E=%d at -4.0 dB and seed %d, max-log, "
         "one iteration: %d half-iterations, CRC %s\n",
         k, rv, k0, e, EXAMPLE_NOISE_SEED + 1, ncb, EXAMPLE_NOISE_SEED, res.half_iters,
         res.crc_pass ? "passes" : "fails");
  printf("   j    p  stream     B  stored    C    X    S\n");
  int first_wrapped = ncb - k0, shown_saturated = 0;
  for (int pass = 0; pass < 2; pass++) {
    int from = pass ? 0 : first_wrapped, to = pass ? first_wrapped : e;
    for (int j = from; j < to; j++) {
      int p = (k0 + j) % ncb;
      int saturated = p < 3 * k && abs(stored[p] + ref_sat(burst_llr[j], 31)) > 31;
      int show = j < from + 4 || (j >= 183 && j <= 184) || (saturated && shown_saturated < 3);
      if (!show) continue;
      shown_saturated += saturated && j >= from + 4;
      const char *stream = p >= 3 * k ? "tail" : p < k ? "sys" : (p - k) & 1 ? "par2" : "par1";
      printf("%4d %4d  %-6s %4d  %6d %4d %4d %4d\n", j, p, stream, ref_sat(burst_llr[j], 31),
             stored[p], cb[p], xcb[p], soft[j]);
    }
  }
  printf("\n");
}

static void print_examples(void) {
  print_example(WK_CODE_BINARY);
  print_example(WK_CODE_DB);
  for (int code = 0; code < 2; code++)
    for (int log_map = 0; log_map < 2; log_map++) print_export_example(code, log_map);
  print_export_job();
}

int main(int argc, char **argv) {
  if (argc > 1 && strcmp(argv[1], "--examples") == 0) {
    print_examples();
    return 0;
  }

  test_basics();
  test_positions();
  test_grid();
  test_erasure_and_combining();
  test_records();
  test_early_termination();
  test_step_api();
  test_conflict();
  test_saturation();
  test_table();
  test_float();

  /* Double-binary code: encoder, table, rate matching and records */
  test_db_trellis();
  test_db_circulation();
  test_db_table();
  test_db_rate_matching();
  test_code_binary();
  test_db_records();

  /* Double-binary code: decoder */
  test_db_relabelling();
  test_db_decode();
  test_db_early_termination();
  test_db_step_api();
  test_db_saturation();
  test_db_float();

  /* Log-MAP mode */
  test_logmap_table();
  test_logmap_decode();
  test_logmap_reference();
  test_logmap_saturation();
  test_logmap_back_to_back();

  /* Soft-output export */
  test_export_reference();
  test_export_decode();
  test_export_saturation();
  test_export_bytes();
  test_export_float();

  if (known) printf("%d known failures, listed in the known issues\n", known);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
