#ifndef KS_FRAME_H
#define KS_FRAME_H

#include "ks_internal.h"

typedef struct {
  int code_slot;
  int z;
  int mb;
  int nb;
  int n;
  int k;
  unsigned int seed;
  int locator[2][4];
  uint8_t *key[2];
  uint8_t *codeword;
  uint8_t *plane[2][3];
  int8_t *llr;

  /* decode results */
  int16_t *posterior;
  uint8_t *decoded;
  int decoded_valid;
  int converged;
  int layers;
  int iterations;
} ks_frame_t;

ks_frame_t *ks_frame_get(int handle);
void ks_frame_seal_crc(ks_frame_t *frame);
int ks_frame_data_byte_of(const uint8_t *bits, int index);
int ks_frame_pattern_of(const ks_frame_t *frame, int replica, int bit);

#endif
