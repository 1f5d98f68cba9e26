#ifndef KS_INTERNAL_H
#define KS_INTERNAL_H

#include <stdint.h>

#include "ks_model.h"

#define KS_IMAGE_WORDS 0x1000

typedef struct {
  int valid;
  int encodable;
  int z;
  int mb;
  int nb;
  int count;
  uint32_t image[KS_IMAGE_WORDS];

  /* column view */
  int column_start[KS_MAX_NB + 1];
  uint8_t view_row[KS_MAX_E];
  uint16_t view_shift[KS_MAX_E];

  /* schedule, layer l covers entries layer_start[l] .. layer_start[l + 1] - 1 */
  int layer_start[KS_MAX_MB + 1];
  int layer_row[KS_MAX_MB];
  uint8_t sched_column[KS_MAX_E];
  uint16_t sched_shift[KS_MAX_E];

  /* dual-diagonal encoder */
  int weight3_rows;
  int parity_shift;
  int shift_of[KS_MAX_MB][KS_MAX_NB];
} ks_code_t;

typedef struct {
  uint64_t s[4];
} ks_rng_t;

extern ks_code_t ks_codes[KS_CODE_SLOTS];

ks_code_t *ks_code_get(int slot);
int ks_code_build_default(ks_code_t *code);
int ks_code_from_matrix(ks_code_t *code, int z, int mb, int nb, int shift[KS_MAX_MB][KS_MAX_NB],
                        const int *layer_rows, int order_columns, ks_rng_t *rng);
int ks_code_parse(ks_code_t *code);
int ks_code_views_agree_of(const ks_code_t *code);
int ks_code_syndrome_weight(const ks_code_t *code, const uint8_t *bits);
int ks_code_encode(const ks_code_t *code, uint8_t *bits);

void ks_rng_seed(ks_rng_t *rng, uint64_t seed);
uint64_t ks_rng_next(ks_rng_t *rng);
uint32_t ks_rng_below(ks_rng_t *rng, uint32_t limit);
double ks_rng_uniform(ks_rng_t *rng);
double ks_rng_gauss(ks_rng_t *rng);
uint64_t ks_mix(uint64_t value);

uint32_t ks_crc32c_buffer(uint32_t crc, const uint8_t *bytes, int length);
int ks_key_bit(const uint8_t *locator_key, int n);
uint64_t ks_locator_seed(int channel, int die, int block, int page);
void ks_key_stream(uint64_t seed, uint8_t *key, int n);

#endif
