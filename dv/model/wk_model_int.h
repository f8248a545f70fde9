/* Reference model internals shared by its sources and programs */
#ifndef WK_MODEL_INT_H
#define WK_MODEL_INT_H

#include <stdint.h>
#include <stdio.h>

#include "wk_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define WK_CRC24_POLY 0x864CFBu
#define WK_LLR_MAX 31
#define WK_EXT_MAX 127
#define WK_METRIC_MOD 1024
#define WK_START_PENALTY 128
#define WK_SUB_WINDOW 32
#define WK_CONFLICT_BUDGET 64000
#define WK_PI 3.14159265358979323846

typedef struct {
  uint64_t s[4];
} wk_rng;

void wk_rng_seed(wk_rng *rng, uint64_t seed);
uint64_t wk_rng_next(wk_rng *rng);

int wk_next_state(int state, int u);
int wk_parity(int state, int u);
int wk_tail_input(int state);
int wk_br5(int column);
int wk_subblock(int k, int j);
int wk_subblock_inv(int k, int i);
void wk_block_bits(int k, const uint8_t *payload, uint8_t *c);

int wk_entry_bijective(int k, const wk_entry *entry);
int wk_entry_contention_free(int k, const wk_entry *entry);
int wk_spread(int k, const wk_entry *entry, int bound);

/* Double-binary trellis with couple value ab = 2A + B; the redundancy comes as 2Y + W */
int wk_db_next_state(int state, int ab);
int wk_db_redundancy(int state, int ab);
/* Both encoders from the block bits: Y of couple j at 2j and W at 2j+1 of p1 and p2, and S0
   and Sc of encoder 1 then encoder 2. Returns 1 when both end in their Sc. */
int wk_db_encode_streams(int k, const wk_entry *entry, const uint8_t *c, uint8_t *p1,
                         uint8_t *p2, int *s0, int *sc);

/* Log-MAP mode: correction T of a metric gap and max*(x, y) = max(x, y) + T(|x - y|) */
int wk_logmap_correction(int gap);
int wk_max_star(int x, int y);
/* Prints the compares and output trees of steps first to last of half-iteration h */
void wk_dec_trace(void *dec, FILE *out, int h, int first, int last);
/* Adds the export's parity trees and values to the trace */
void wk_dec_trace_export(void *dec, int on);

#ifdef __cplusplus
}
#endif

#endif
