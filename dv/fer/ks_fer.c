#include <string.h>

#include "ks_frame.h"

/* bulk copies for the frame-error harness, which would spend most of its time in single-bit calls */

int ks_fer_patterns(int handle, int replica, uint8_t *out) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1) return -1;
  for (int bit = 0; bit < frame->n; bit++) out[bit] = (uint8_t)ks_frame_pattern_of(frame, replica, bit);
  return frame->n;
}

int ks_fer_codeword(int handle, uint8_t *out) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame) return -1;
  memcpy(out, frame->codeword, (size_t)frame->n);
  return frame->n;
}

int ks_fer_decoded(int handle, uint8_t *out) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || !frame->decoded_valid) return -1;
  memcpy(out, frame->decoded, (size_t)frame->n);
  return frame->n;
}

int ks_fer_llr(int handle, int8_t *out) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame) return -1;
  memcpy(out, frame->llr, (size_t)frame->n);
  return frame->n;
}

/* variant min-sum for the floor study, bit-exact with ks_decode at limits 63, 31 and 127 */

typedef struct {
  int min1[KS_MAX_MB][KS_MAX_Z];
  int min2[KS_MAX_MB][KS_MAX_Z];
  int index[KS_MAX_MB][KS_MAX_Z];
  uint8_t product[KS_MAX_MB][KS_MAX_Z];
  uint8_t sign[KS_MAX_E][KS_MAX_Z];
  int q[64][KS_MAX_Z];
  uint8_t hard[64][KS_MAX_Z];
  int seen[KS_MAX_MB];
} variant_state_t;

static variant_state_t variant;
static int variant_posterior[KS_MAX_N];

static inline int saturate(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

static inline int variant_message(int layer, int i, int j, int sign) {
  int m = j == variant.index[layer][i] ? variant.min2[layer][i] : variant.min1[layer][i];
  int magnitude = (m >> 1) + (m >> 2);
  return sign ? -magnitude : magnitude;
}

static int variant_layer(const ks_code_t *code, int layer, int message_limit, int posterior_limit) {
  const int z = code->z;
  const int first = code->layer_start[layer];
  const int degree = code->layer_start[layer + 1] - first;
  int min1[KS_MAX_Z];
  int min2[KS_MAX_Z];
  int index[KS_MAX_Z];
  uint8_t product[KS_MAX_Z];
  uint8_t parity[KS_MAX_Z];
  int clean = 1;

  for (int i = 0; i < z; i++) {
    min1[i] = min2[i] = message_limit;
    index[i] = 0;
    product[i] = parity[i] = 0;
  }

  /* read phase */
  for (int j = 0; j < degree; j++) {
    const int base = code->sched_column[first + j] * z;
    const int shift = code->sched_shift[first + j];
    for (int i = 0; i < z; i++) {
      int p = variant_posterior[base + ((i + shift) & (z - 1))];
      int r = 0;
      if (variant.seen[layer])
        r = variant_message(layer, i, j, variant.product[layer][i] ^ variant.sign[first + j][i]);
      int q = saturate(p - r, posterior_limit);
      int m = q < 0 ? -q : q;
      if (m > message_limit) m = message_limit;
      variant.q[j][i] = q;
      variant.hard[j][i] = (uint8_t)(p < 0);
      parity[i] ^= (uint8_t)(p < 0);
      product[i] ^= (uint8_t)(q < 0);
      if (m < min1[i]) {
        min2[i] = min1[i];
        min1[i] = m;
        index[i] = j;
      } else if (m < min2[i]) {
        min2[i] = m;
      }
    }
  }
  for (int i = 0; i < z; i++)
    if (parity[i]) clean = 0;

  /* write phase */
  for (int i = 0; i < z; i++) {
    variant.min1[layer][i] = min1[i];
    variant.min2[layer][i] = min2[i];
    variant.index[layer][i] = index[i];
    variant.product[layer][i] = product[i];
  }
  variant.seen[layer] = 1;
  for (int j = 0; j < degree; j++) {
    const int base = code->sched_column[first + j] * z;
    const int shift = code->sched_shift[first + j];
    for (int i = 0; i < z; i++) {
      int q = variant.q[j][i];
      int sign = q < 0;
      int p = saturate(q + variant_message(layer, i, j, product[i] ^ sign), posterior_limit);
      if ((p < 0) != variant.hard[j][i]) clean = 0;
      variant_posterior[base + ((i + shift) & (z - 1))] = p;
      variant.sign[first + j][i] = (uint8_t)sign;
    }
  }
  return clean;
}

/*
 * Merges both replicas with die class 0 and the given weight codes, saturating
 * at merge_limit, and decodes. Returns the bit errors against the codeword, or
 * -1, and the iterations used and whether it stopped converged through *result.
 */
int ks_fer_decode_variant(int code_slot, int handle, int budget, int weight_a, int weight_b, int merge_limit,
                          int message_limit, int posterior_limit, int *result) {
  ks_code_t *code = ks_code_get(code_slot);
  ks_frame_t *frame = ks_frame_get(handle);
  if (!code || !code->valid || !frame || budget < 1 || code->nb * code->z != frame->n) return -1;

  const int mb = code->mb;
  int clean_run = 0;
  int layers = 0;
  int converged = 0;
  int errors = 0;

  for (int bit = 0; bit < frame->n; bit++) {
    int a = ks_llr_table_get(0, ks_frame_pattern_of(frame, 0, bit));
    int b = ks_llr_table_get(0, ks_frame_pattern_of(frame, 1, bit));
    variant_posterior[bit] = saturate(ks_weighted(a, weight_a) + ks_weighted(b, weight_b), merge_limit);
  }
  memset(variant.seen, 0, sizeof(variant.seen));

  while (layers < budget * mb) {
    int clean = variant_layer(code, layers % mb, message_limit, posterior_limit);
    layers++;
    clean_run = clean ? clean_run + 1 : 0;
    if (clean_run == mb) {
      converged = 1;
      break;
    }
  }

  for (int bit = 0; bit < frame->n; bit++) errors += (variant_posterior[bit] < 0) != frame->codeword[bit];
  result[0] = (layers + mb - 1) / mb;
  result[1] = converged;
  return errors;
}

/* wrong bits of the last variant decode, returns their count */
int ks_fer_variant_wrong(int handle, int *out, int room) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame) return -1;
  int count = 0;
  for (int bit = 0; bit < frame->n; bit++)
    if ((variant_posterior[bit] < 0) != frame->codeword[bit]) {
      if (count < room) out[count] = bit;
      count++;
    }
  return count;
}

int ks_fer_variant_posterior(int bit) { return bit >= 0 && bit < KS_MAX_N ? variant_posterior[bit] : 0; }
