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
