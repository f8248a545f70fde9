/* HARQ soft-buffer records of the reference model */
#include <stdint.h>
#include <string.h>

#include "wk_model.h"

static void put16(uint8_t *at, unsigned value) {
  at[0] = (uint8_t)value;
  at[1] = (uint8_t)(value >> 8);
}

static void put32(uint8_t *at, uint32_t value) {
  for (int n = 0; n < 4; n++) at[n] = (uint8_t)(value >> (8 * n));
}

static unsigned get16(const uint8_t *at) { return (unsigned)at[0] | ((unsigned)at[1] << 8); }

static uint32_t get32(const uint8_t *at) {
  uint32_t value = 0;
  for (int n = 0; n < 4; n++) value |= (uint32_t)at[n] << (8 * n);
  return value;
}

/* SB_BASE and SB_STRIDE ignore their bits 4:0, and the sum wraps at 2^48 */
uint64_t wk_record_addr(uint64_t sb_base, uint32_t sb_stride, int pid) {
  uint64_t base = sb_base & 0xFFFFFFFFFFE0ull;
  uint64_t stride = sb_stride & 0xFFFFFFE0u;
  return (base + (uint64_t)(pid & 0xFF) * stride) & 0xFFFFFFFFFFFFull;
}

void wk_record_header(int pid, int ndi, int k, int seq, uint8_t *header) {
  memset(header, 0, WK_SB_HEADER);
  put32(header + WK_SB_OFFSET_MAGIC, WK_SB_MAGIC);
  header[WK_SB_OFFSET_PID] = (uint8_t)pid;
  header[WK_SB_OFFSET_FLAGS] = (uint8_t)(ndi & 1);
  put16(header + WK_SB_OFFSET_K, (unsigned)k);
  put16(header + WK_SB_OFFSET_SEQ, (unsigned)seq);
}

/* CRC-32 over header bytes 0 to 27 and then the Ncb LLR bytes */
uint32_t wk_record_crc(int k, const uint8_t *record) {
  uint32_t crc = wk_crc32(record, WK_SB_OFFSET_CRC, 0);
  return wk_crc32(record + WK_SB_HEADER, WK_NCB(k), crc);
}

void wk_record_build(int pid, int ndi, int k, int seq, const int8_t *cb, uint8_t *record) {
  wk_record_header(pid, ndi, k, seq, record);
  memcpy(record + WK_SB_HEADER, cb, (size_t)WK_NCB(k));
  put32(record + WK_SB_OFFSET_CRC, wk_record_crc(k, record));
}

/* The header fields decide at once; the CRC only once the walk has read the LLRs */
int wk_record_check(const uint8_t *record, int pid, int ndi, int k, int seq) {
  return wk_record_check_code(WK_CODE_BINARY, record, pid, ndi, k, seq);
}

/* Input buffer of a decode job; returns 1 when COMBINE was set and the record was refused */
int wk_record_load(int k, int rv, int e, const int8_t *burst, int combine, const uint8_t *record,
                   int pid, int ndi, int seq, int8_t *cb) {
  if (!combine) {
    wk_derate(k, rv, e, burst, NULL, cb);
    return 0;
  }
  if (wk_record_check(record, pid, ndi, k, seq) != WK_RECORD_OK) {
    wk_derate(k, rv, e, burst, NULL, cb);
    return 1;
  }
  wk_derate(k, rv, e, burst, (const int8_t *)(record + WK_SB_HEADER), cb);
  return 0;
}

/* Records of either code. FLAGS bit 1 carries the code, the LLR bytes run over the code's Ncb,
   and a record of the other code is refused with the header, also by a binary job. */
void wk_record_header_code(int code, int pid, int ndi, int k, int seq, uint8_t *header) {
  wk_record_header(pid, ndi, k, seq, header);
  if (code == WK_CODE_DB) header[WK_SB_OFFSET_FLAGS] |= 2u;
}

uint32_t wk_record_crc_code(int code, int k, const uint8_t *record) {
  uint32_t crc = wk_crc32(record, WK_SB_OFFSET_CRC, 0);
  return wk_crc32(record + WK_SB_HEADER, WK_NCB_CODE(code, k), crc);
}

void wk_record_build_code(int code, int pid, int ndi, int k, int seq, const int8_t *cb,
                          uint8_t *record) {
  wk_record_header_code(code, pid, ndi, k, seq, record);
  memcpy(record + WK_SB_HEADER, cb, (size_t)WK_NCB_CODE(code, k));
  put32(record + WK_SB_OFFSET_CRC, wk_record_crc_code(code, k, record));
}

int wk_record_check_code(int code, const uint8_t *record, int pid, int ndi, int k, int seq) {
  unsigned flags = (unsigned)(ndi & 1) | (code == WK_CODE_DB ? 2u : 0u);
  if (get32(record + WK_SB_OFFSET_MAGIC) != WK_SB_MAGIC ||
      record[WK_SB_OFFSET_PID] != (uint8_t)pid || (record[WK_SB_OFFSET_FLAGS] & 3u) != flags ||
      get16(record + WK_SB_OFFSET_K) != (unsigned)k ||
      get16(record + WK_SB_OFFSET_SEQ) != ((unsigned)seq & 0xFFFFu))
    return WK_RECORD_HEADER;
  if (get32(record + WK_SB_OFFSET_CRC) != wk_record_crc_code(code, k, record)) return WK_RECORD_CRC;
  return WK_RECORD_OK;
}

int wk_record_load_code(int code, int k, int rv, int e, const int8_t *burst, int combine,
                        const uint8_t *record, int pid, int ndi, int seq, int8_t *cb) {
  if (!combine) {
    wk_derate_code(code, k, rv, e, burst, NULL, cb);
    return 0;
  }
  if (wk_record_check_code(code, record, pid, ndi, k, seq) != WK_RECORD_OK) {
    wk_derate_code(code, k, rv, e, burst, NULL, cb);
    return 1;
  }
  wk_derate_code(code, k, rv, e, burst, (const int8_t *)(record + WK_SB_HEADER), cb);
  return 0;
}
